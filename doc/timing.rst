Synthesis and static timing
===========================

Each unit is synthesized on its own for ASAP7 and timed at the slow corner
against the product clock of 480.77 MHz (2080 ps). The 52-lane block is
several million cells and cannot be synthesized on the project machines, so
the datapath units are taken at 4 lanes (``ZR_CFG_LANES=4``) with the
reference tap table. Where a unit is still too large at 4 lanes, its repeated
tile is synthesized instead, with the tile module as the top and its
parameters set as the parent sets them. These runs find the long paths inside
a unit. They do not measure the paths that grow with the lane count (tap
distribution and update-lane gather), which are budgeted by fixed register
stages.

Synthesis uses the synthesis step of the OpenROAD flow scripts, which reads
the RTL with the slang front end of Yosys and maps it with ABC to the RVT
cells of the slow corner. OpenSTA then times the mapped netlist with the slow-corner RVT Liberty files (SS,
0.63 V, 100 C).

Running the flow
----------------

The targets are not part of the regression. They need ``FLOW_HOME`` set to
the OpenROAD flow scripts, and ``yosys``, ``openroad``, ``sta`` and
``python3`` on the path.

=================== =========================================================
Target              Action
=================== =========================================================
``syn-<unit>``      Synthesize one unit into ``build/syn/<unit>``
``sta-<unit>``      Synthesize one unit, then time it at the slow corner
``syn-all``         Time every unit and write ``build/syn/summary.txt``
``syn-summary``     Write the summary from unit folders that are already built
``time-<unit>``     Time a unit that is already synthesized, without running
                    synthesis again
=================== =========================================================

``<unit>`` is one of ``csr``, ``fe``, ``tr``, ``win``, ``mimo``, ``err``,
``upd``, ``foe``, ``cpr``, ``dmap`` and ``mon``. Five further targets,
``sta-mimo-lane``, ``sta-upd-slice``, ``sta-cpr-metric``, ``sta-cpr-search``
and ``sta-cpr-unwrap``, take the other tiles described below. ``SYN_LANES`` sets the lane count and ``SYN_TIMEOUT`` the limit on one
synthesis in seconds (3600 by default).

``SYN_TAPS`` selects the tap table of a run: ``ref`` (the default), ``prod``
or ``test``. It passes ``ZR_CFG_TAPS_REF``, ``ZR_CFG_TAPS_PROD`` or
``ZR_CFG_TAPS_TEST`` to the front end, so the choice holds whichever table
``zr_taps.vh`` selects by default, and the tile targets take their
parameters from the same table.
``sta-mimo-lane`` sums the stored widths of that table into ``TAPS_W`` and
``PAIR_X_W`` (``syn/lane_params.py``), and ``sta-upd`` times the widest tap of
that table (``syn/coef_params.py``).
``SYN_DEFINES`` adds further defines (``-DNAME=VALUE``) to the front end.

Every run writes to ``$(SYN_BUILD)/<unit>``, which is ``build/syn/<unit>``
unless you set ``SYN_BUILD``. Give each tap table and lane count its own
folder when you keep several runs of one unit, for example::

    make sta-mimo SYN_TAPS=prod SYN_BUILD=build/syn-prod
    make sta-upd SYN_LANES=8 SYN_BUILD=build/syn-l8

``make syn-summary`` tabulates the units of ``SYN_SUMMARY_UNITS`` (every unit
by default) from the folders under ``SYN_BUILD`` without running them again,
and fails when a folder has no reports.

``SYN_STAGES_<unit>`` lists the register name prefixes of the pipeline
stages of a tile (``mimo`` and ``upd``). Their timing step then also prints
the worst slack into each stage and fails when no register matches a
prefix. ``sta-upd-reinit`` times the Y reinit engine, and
``sta-mimo-select`` times the alternate-window selection of zr_mimo against
a model of its lanes (see zr_mimo below).

The synthesis runs under ``syn/watch.py``. It samples the memory of the whole
run (Yosys and ABC) every 10 s and stops the run when it goes past
``SYN_MEMORY`` (8192 MB by default) or ``SYN_TIMEOUT``. A stopped run fails
its target. The samples, with the pass that was running, are written to
``memory.txt`` in the unit folder, so you can see where a long run spends
its time.

Synthesis runs in one thread, and ABC takes most of the time. A unit of
70,000 cells takes about 10 minutes, one of 220,000 cells about 27 minutes,
and zr_fe with 340,000 cells 52 minutes. You can run two units at once with ``make -j2 syn-all``. More
than two will slow other builds on the machine.

By default a unit is flattened before ABC maps it. ``SYN_KEEP_<unit>`` lists
module names whose instances keep their own hierarchy, so that ABC maps each
of them alone and OpenSTA times the hierarchical netlist, paths across the
module boundaries included. Slang elaborates every instance as a module of
its own, so ``syn/dedupe.py`` first maps the instances of a listed module onto
one module when their elaborated logic is identical apart from the instance
path. It writes one line per instance into the canonicalization log, and an
instance that differs stays a module of its own. ``cpr``, ``fe`` and ``tr``
use this (see their sections below).

``sta-<unit>`` fails when synthesis or timing fails or times out, when a
report is missing, or when the worst setup slack is negative. ``syn-all``
carries on past a failing unit and fails at the end if any unit did. It also
writes ``build/syn/summary.rst``, which contains the figures of the tables
below. Every unit folder contains the following files.

=============================================== ==================================
File                                            Contents
=============================================== ==================================
``synth.log``                                   Output of the synthesis run
``reports/asap7/<unit>/base/synth_stat.txt``    Cell count and area
``results/asap7/<unit>/base/1_2_yosys.v``       Mapped netlist
``memory.txt``                                  Memory samples of the synthesis run
``config.txt``                                  Lane count, tap table, defines and
                                                the commit that was synthesized
``sta.rpt``                                     Five worst setup paths, TNS and WNS
``violators.rpt``                               Every endpoint with negative slack
``timing.txt``                                  Worst slack, start and end points,
                                                and the worst slack into each kept
                                                module
=============================================== ==================================

Constraints
-----------

The constraints are in ``syn/constraints.sdc``. A fifth of the period is left
on each side of the unit for the logic in the neighbouring unit.

========================== ===============================================
Constraint                 Value
========================== ===============================================
Clock ``clk``              2080 ps, ideal
Input delay                416 ps on every input but ``clk``
Output delay               416 ps on every output
Input drive                ``BUFx2_ASAP7_75t_R``
Output load                None
``rst_n``                  False path
Wires                      No parasitics
========================== ===============================================

The reset is a false path because it is not buffered before placement, so
only data pins are timed. Hold is not checked because the clock is ideal.

The worst path of a unit often starts at an input port, where the 416 ps
budget can be larger than the delay in front of that port in the block. Each
table therefore also gives the worst slack between two registers of the
unit.

Results
-------

Every figure below was produced at 4 lanes by the target named in its
table, unless its section gives another lane count. Each section names the
commit whose RTL was timed, and where it names none, the RTL is that of
commit c26c8e5.

``make -j5 syn-all SYN_TIMEOUT=5400`` was run on commit 3206ee3 with the
reference table (the default of ``SYN_TAPS``, the larger case for the
zr_mimo and zr_upd tiles), starting the longest units first. Ten units
finished and met 2,080 ps, with the figures of their sections below:

======= ========== ============ ============== ================ =========
Unit    Cells      Area (um2)   Worst slack    Between          Failing
                                (ps)           registers (ps)
======= ========== ============ ============== ================ =========
zr_csr  8,994      1300.6       667.5          920.4            0
zr_fe   1,502,590  184094.4     143.7          143.7            0
zr_tr   884,215    109178.7     124.7          140.7            0
zr_win  27,273     3552.2       453.7          1206.6           0
zr_mimo 117,820    14299.4      306.9          838.3            0
zr_err  67,148     8369.3       51.8           300.9            0
zr_foe  169,433    21058.7      318.6          352.7            0
zr_upd  23,568     2868.2       538.8          538.8            0
zr_dmap 29,605     3575.7       287.0          287.0            0
zr_mon  85,168     10818.8      240.7          412.0            0
======= ========== ============ ============== ================ =========

The rows of zr_mimo and zr_upd are their tiles. zr_foe took 48 minutes of
synthesis on a machine that was also running the regression. zr_cpr was
still in technology mapping after 72 minutes when this document was
written, so the run gives no figure for it, and its figures below come from
its own targets.

zr_csr
~~~~~~

============================== =============================================
Configuration                  zr_csr, 4 lanes
Target                         ``sta-csr``
Cells                          8,994
Area                           1300.6 um2
Flip-flops                     1,565
Worst setup slack              667.5 ps (met)
Failing endpoints              0
Start point                    ``mon_los``
End point                      ``u_mon.g_count[1].u_count.high_q[31]``
Worst slack between registers  920.4 ps
============================== =============================================

The monitor registers and their 64-bit counters almost doubled the unit. The
worst path is the carry into the high word of a 64-bit event counter, which
starts at the event input. Between registers the worst path is the carry of
the 64-bit input symbol index (``u_seq.u_in_idx``).

Since then only the reset value of the zr_foe smoothing weight in the
register bank has changed. ``make sta-csr`` on commit 5186b09 gave exactly
these figures, with 2 minutes of synthesis.

zr_fe
~~~~~

zr_fe contains the lane gain, the fractional skew, the Gram-Schmidt
correction and the dual path. It is synthesized with its lane and
Gram-Schmidt modules and the three slot modules of the dual path as their own
hierarchy (``SYN_KEEP_fe`` in ``mk/syn.mk``). The RTL that was timed is that
of commit a18293b.

============================== ===========================================
Configuration                  zr_fe, 4 lanes, hierarchical
Target                         ``sta-fe``
Cells                          1,502,590
Area                           184094.4 um2
Flip-flops                     51,345
Worst setup slack              143.7 ps (met)
Failing endpoints              0
Start point                    ``fe_qhit_s5``
End point                      ``g_lane[0].u_skew.prod_s6[0][53]``
Worst slack between registers  143.7 ps
============================== ===========================================

The skew coefficients of the active and the shadow setting are now read from
the table a cycle before the old/new selection, so the path from the skew
setting ends at a coefficient register and the multiply starts from one. The
skew filter of the main path, which missed by 52.2 ps in the earlier flat run
without the dual path, meets with 143.7 ps of slack, and the lane gain
with 180.7 ps. In both, the worst path starts at the switch flag of the
beat (``fe_qhit_s5`` and ``fe_qhit_s2``).

At 4 lanes the dual path is most of the unit, because its 32 slots per lane
are four times the beat. The flat run of the unit with the dual path was
stopped after 40 minutes in technology mapping. Every slot is now an
instance of one of three small modules (``zr_fe_dual_smp``,
``zr_fe_dual_tap`` and ``zr_fe_dual_gs``), which ``syn/dedupe.py`` maps onto
one copy each. A first run of that structure, in which the slots used the
shared dual-path settings directly, missed by 2,658.3 ps on 9,036 endpoints.
Each bit of a shared setting drove every multiplier of the 29 to 32 slots of
a lane through one unbuffered inverter, because the flow times the netlist
before placement and ABC does not buffer a net that leaves the module it
maps. Each slot now copies the gain and the skew coefficients as its sample
passes, a cycle or more before its first product, so a shared setting drives
one flop per slot.

The unit meets 2,080 ps. The tightest dual-path paths run from the
Gram-Schmidt coefficients of the main path (``u_gs_x.gs_gq_s7``) into the
products of the 58 Gram-Schmidt slots, with 156.1 ps of slack, because those
coefficients change per block and each slot multiplies by them in the cycle
of its beat. The other slot modules meet with more than 700 ps. The cells
are counted once per instance, and the 302 slot instances are 1,140,628 of
them.

Synthesis took 28 minutes with a peak of 3.4 GB.

zr_tr
~~~~~

zr_tr contains the Farrow interpolator, the Gardner detector, the PI loop and
the dual path. Each slot of the dual path is an instance of
``zr_tr_dual_slot``, and the slot module and the Gardner detector keep their
own hierarchy (``SYN_KEEP_tr``). The Farrow filters of the main path are
mapped flat with the rest of the unit. The RTL that was timed is that of
commit a18293b.

============================== =================================
Configuration                  zr_tr, 4 lanes, hierarchical
Target                         ``sta-tr``
Cells                          884,215
Area                           109178.7 um2
Flip-flops                     32,195
Worst setup slack              124.7 ps (met)
Failing endpoints              0
Start point                    ``csr_tr_kp[0]``
End point                      ``u_loop.tr_prop_s9[11]``
Worst slack between registers  140.7 ps
============================== =================================

A first run that also kept the Farrow filters as modules, with the dual-path
slots multiplying by the shared interpolator weights, missed by 3,091.5 ps on
15,444 endpoints. Each bit of the weight register ``u_coef.coef_c6`` drove
924 multiplier inputs of the Farrow filters and the 100 slots through one
unbuffered inverter. Each slot now copies the weights of its beat and
multiplies a cycle later, which the held slots of zr_fe allow, and the Farrow
filters are mapped flat so that ABC buffers their weights.

The unit meets 2,080 ps. The worst path runs from the loop gain
``csr_tr_kp`` into the proportional term of the loop. Between registers it
runs from the interpolator weights (``u_coef.coef_c6``) into the products of
``u_farrow_xi``. Every dual-path slot meets with at least 418.0 ps, on the
path from its input ``fe_dual_*``. The 100 slots are 660,200 of the 884,215 cells,
which are counted once per instance.

Synthesis took 37 minutes with a peak of 2.1 GB.

zr_win
~~~~~~

============================== ===============
Configuration                  zr_win, 4 lanes
Target                         ``sta-win``
Cells                          27,273
Area                           3552.2 um2
Worst setup slack              453.7 ps (met)
Failing endpoints              0
Start point                    ``tr_sb[9]``
End point                      ``win_alt_xi[312]``
Worst slack between registers  1206.6 ps
============================== ===============

The alternate window of sample-domain commits raised the cell count from
2,557 to 27,273, of which 3,318 are flip-flops. The rest is mostly
multiplexing: the slot multiplexer of the alternate stream and the choice
between the main and the alternate window. The worst path runs from the
sideband through that multiplexer and the 4-lane pass-through to
``win_alt_*``.

Below five lanes the window takes its last samples straight from ``tr_*``
through the valid gate, so at 4 lanes there is a path from input to output
through one AND gate. That path does not exist at 8 lanes and more. At 4
lanes it adds about 130 ps in front of the zr_mimo multipliers. For this
reason 4 lanes is a test configuration of zr_win (doc/units/zr_win.rst), and
``make pnr`` must take zr_win, and any chain that contains it, at 8 lanes or
more. The figures above are from a 4-lane run and were not repeated at 8
lanes.

``make sta-win`` was run again on commit 5186b09, whose zr_win has not
changed since it gained the dual path, and gave exactly these figures. The
synthesis took 4 minutes with a peak of 289 MB.

zr_mimo
~~~~~~~

The unit at 4 lanes is far too large for one run. Its lane, zr_mimo_lane with
``TAPS_W`` 2688 and ``PAIR_X_W`` 1344 as zr_mimo passes them for the
reference table, was tried with the earlier grouped sums (``sta-mimo-lane``)
and did not finish, because ABC was still mapping about 550,000 generic gates
when the 60-minute limit ended it. It was not tried again. The tile timed
here is therefore one output component of a lane, zr_mimo_dot with
``FILT_PAIR`` 0 and ``IMAG`` 0 (the in-phase part of output X). A lane
contains four of them. The tile has three stages (doc/units/zr_mimo.rst). The
first forms the half products, the second holds ten levels of 3:2
compressors, and the third two levels, the carry-propagate adder, rounding
and saturation.

Both tap tables were run on the RTL of commit 5186b09. The tile source has
not changed since the previous reference-table run, which this run repeats
to the last cell. The taps of filter pair 0 take 538 stored bits in the
product table, against 1,344 in the reference table, so the product-table
tile has less than half the cells. In the product table the two filter pairs
differ, so its tile of pair 1 (``FILT_PAIR`` 1, 612 stored bits) was timed
as well. The two pairs of the reference table are alike.

============================== ============================================ ============================================ ============================================
Configuration                  Reference table, pair 0                      Product table, pair 0                        Product table, pair 1
Target                         ``sta-mimo``                                 ``sta-mimo``                                 ``sta-mimo``
Variables                      none                                         ``SYN_TAPS=prod``                            ``SYN_TAPS=prod``
                                                                                                                         ``SYN_PARAMS_mimo="echo FILT_PAIR 1 IMAG 0"``
Cells                          117,820                                      51,910                                       59,208
Area                           14299.4 um2                                  6417.3 um2                                   7253.7 um2
Flip-flops                     3,837                                        2,208                                        2,357
Worst setup slack              306.9 ps (met)                               582.7 ps (met)                               535.3 ps (met)
Failing endpoints              0                                            0                                            0
Start point                    ``dot_xq[40]``                               ``dot_yq[76]``                               ``dot_xi[243]``
End point                      ``g_level[0].g_node[70].g_reg.value_q[21]``  ``g_level[0].g_node[142].g_reg.value_q[17]`` ``g_level[0].g_node[0].g_reg.value_q[18]``
Worst slack between registers  838.3 ps                                     995.6 ps                                     999.9 ps
============================== ============================================ ============================================ ============================================

All three runs are at 4 lanes. ``sta-mimo`` prints the worst slack into the
registers of each stage.

===== ========================================================== ========== ========== ==========
Stage Logic                                                      Ref., 0    Prod., 0   Prod., 1
===== ========================================================== ========== ========== ==========
1     Half products and their adders, from the sample inputs     306.9 ps   582.7 ps   535.3 ps
2     Ten levels of 3:2 compressors                              991.8 ps   1005.0 ps  999.9 ps
3     Two levels, carry-propagate adder, rounding, saturation    838.3 ps   995.6 ps   1042.3 ps
===== ========================================================== ========== ========== ==========

With the reference table the worst path runs from a sample input through a
half-product multiplier and its carry-propagate adder into the first
register of the tree. It arrives 1,338 ps after the 416 ps input budget,
which leaves 306.9 ps. That is 14.8 % of the period, 5.1 ps short of a 15 %
margin. A second synthesis with the ABC delay target set to 1,352 ps
(``ABC_CLOCK_PERIOD_IN_PS``, the period less the input budget and a 15 %
margin) gave the same netlist, so the margin needs a shorter first stage,
for example half products with a carry-save output instead of their own
adders. With the product table the same stage leaves 582.7 ps (28.0 %) in
pair 0 and 535.3 ps (25.7 %) in pair 1.

A second search gave a product table of 956 fractional bits (804 stored
bits per part), whose taps of filter pair 0 take 756 stored bits and those of
pair 1 852. Its tiles were run with that table copied over
``rtl/include/zr_taps_prod.vh`` for the run only, on the RTL of commit
5186b09 otherwise (``sta-mimo SYN_TAPS=prod``, the pair 1 tile with
``SYN_PARAMS_mimo="echo FILT_PAIR 1 IMAG 0"``).

============================== ============================================ ============================================
Configuration                  Second product table, pair 0                 Second product table, pair 1
Cells                          71,024                                       79,555
Area                           8675.5 um2                                   9691.1 um2
Flip-flops                     2,645                                        2,842
Worst setup slack              510.9 ps (met)                               568.8 ps (met)
Failing endpoints              0                                            0
Start point                    ``dot_xi[195]``                              ``dot_yq[147]``
End point                      ``g_level[0].g_node[16].g_reg.value_q[17]``  ``g_level[0].g_node[118].g_reg.value_q[19]``
Worst slack into stage 2       995.4 ps                                     1009.5 ps
Worst slack into stage 3       849.6 ps                                     994.4 ps
============================== ============================================ ============================================

Both tiles took about 10 minutes of synthesis with at most 563 MB.

Alternate-window selection
^^^^^^^^^^^^^^^^^^^^^^^^^^

The dual path added a selection in zr_mimo in front of the lanes, outside
the tile. On the commit beat every lane from the commit offset on takes its
samples from ``win_alt_*`` instead of ``win_*``, so each lane decodes the
commit flag and offset of ``win_sb`` and switches the 1,008 sample bits that
feed its four tiles. ``make sta-mimo-select`` times this selection. It
synthesizes zr_mimo with its lanes left as black boxes and times the
netlist against a Liberty model of the lane, written from the timed tile of
the same tap table (``syn/tile_io.tcl`` and ``syn/block_model.py``). Every
sample input of the model carries a setup of the period less the 416 ps
input budget and less the worst slack of the tile from its sample inputs,
and four times the largest load of one tile input. A negative slack at a
lane input is therefore a first tile stage that misses with the selection in
front of it. You must run ``sta-mimo`` with the same ``SYN_TAPS`` and
``SYN_LANES`` first.

============================== ================================== ================================== ==================================
Configuration                  Reference table, pair 0 tiles      Product table, pair 0 tiles        Product table, pair 1 tiles
Target                         ``sta-mimo-select``                ``sta-mimo-select``                ``sta-mimo-select``
Variables                      none                               ``SYN_TAPS=prod``                  ``SYN_TAPS=prod``, ``SYN_BUILD``
                                                                                                      with the pair 1 tile
Lane model                     1357.1 ps setup, 17.25 fF          1081.3 ps setup, 17.67 fF          1128.7 ps setup, 17.93 fF
Cells                          12,801                             11,263                             11,263
Area                           1934.8 um2                         1374.2 um2                         1374.2 um2
Flip-flops                     2,751                              1,213                              1,213
Worst setup slack              -86.5 ps (missed)                  186.6 ps (met)                     137.6 ps (met)
Failing endpoints              4,032                              0                                  0
Start point                    ``win_sb[3]``                      ``win_sb[3]``                      ``win_sb[3]``
End point                      ``g_lane[2].u_lane/lane_xi[151]``  ``g_lane[2].u_lane/lane_xi[151]``  ``g_lane[2].u_lane/lane_xi[151]``
Worst slack between registers  1950.8 ps                          1950.8 ps                          1950.8 ps
============================== ================================== ================================== ==================================

The cells and flip-flops are those of zr_mimo without its lanes, at 4 lanes.

With the reference table zr_mimo misses 2,080 ps at every sample input of
every lane. The worst path starts at bit 1 of the commit offset in
``win_sb``. It takes 232 ps after the port to decode the lane select and
buffer it to the multiplexers of the lane, and 142.5 ps in the last
multiplexer, an AO21x1 that drives the inputs of four tiles (17.3 fF, 248 ps
slew). The selection costs the first tile stage 393 ps with the reference
table and 396 ps with the product table, which is left with 186.6 ps (9.0 %
of the period), or 137.6 ps (6.6 %) when the lane is modelled on the slower
tile of pair 1. With the second product table the selection leaves 114.3 ps
(5.5 %) with the pair 0 tile as the model and 171.6 ps with the pair 1 tile
(``sta-mimo-select SYN_TAPS=prod``, same table copy).

These figures are pessimistic. ABC does not see the load of a black box, so
it leaves the last multiplexer at its smallest size, which a resizer would
change after placement. The model also counts the drive of the tile's input
buffer on top of that multiplexer. Above all, ``win_sb`` leaves zr_win from
a flip-flop, so in the block the select starts at a clock-to-output delay
rather than after the 416 ps budget, and the window does the same from 8
lanes on. How much of the miss these effects give back was not measured.
zr_win has the commit offset in
``beat_sb_q`` while it loads its output registers, so it could deliver the
selected window as a further output and take the selection off this path,
at the cost of one more window register. The selection runs took 1 minute
each.

Earlier tile versions
^^^^^^^^^^^^^^^^^^^^^

A third version fed the tree with the 12 partial products of each product
(the tap gated by each sample bit) instead of the half products, with the
first register after the seventh compressor level. Its tile met 2,080 ps
with 910.2 ps of slack from the ports (43.8 % of the period), 1294.4 ps in
the middle stage and 1193.7 ps in the last, with 88,831 cells, 11275.3 um2
and 1,888 flip-flops (``sta-mimo``, 36 minutes of synthesis). It passed
``test-mimo-l4-ref``, ``test-mimo-l4-test`` and the top-level lockstep runs.
It was not kept, because its tree has about six times as many nodes, the
Verilator model of zr_mimo at 8 lanes grew from 22 MB to 159 MB of C++, and
``make lint`` at 52 lanes was killed for lack of memory on the shared
machine. A version that keeps the model small, for example with the tree
written as loops over arrays or with sample thirds, was not synthesized.

The reference-table tile took 20 minutes of synthesis with a peak of
732 MB, and each product-table tile 8 minutes with at most 469 MB.

zr_err
~~~~~~

The figures are from the RTL of commit 5186b09, in which a preload commit
also restarts the mode ladder, the step ladder and the amplitude loop.

============================== ====================================
Configuration                  zr_err, 4 lanes
Target                         ``sta-err``
Cells                          67,148
Area                           8369.3 um2
Flip-flops                     2,959
Worst setup slack              51.8 ps (met)
Failing endpoints              0
Start point                    ``csr_fmt``
End point                      ``g_slot[2].s3_ydist[22]``
Worst slack between registers  300.9 ps
============================== ====================================

The amplitude offset is a third operand of the radius subtraction in stage
3, which brought the worst slack down from 278.6 ps before the amplitude
loop. The worst path runs from the format setting through the selection of
the slot's settings on the commit beat, the choice between the QPSK and the
CMA radius, and the three-operand subtraction into ``s3_ydist``. It is the
same path as in the previous run, which left 22.9 ps. A change of this size
is within what the mapping alone moves between runs (see zr_upd). The path
leaves 2.5 % of the period, which placement will not keep. The settings cannot
change while a commit is in flight, so the selection can move one stage
earlier and be registered per slot, with the active copy forwarded from a
commit that is in stage 2. That takes the settings off this path without
changing a result. Between registers the worst path is in the Y amplitude
loop, from ``u_amp_y.s5_shift`` into ``u_amp_y.alpha``. The synthesis took
17 minutes with a peak of 636 MB on a loaded machine.

zr_upd
~~~~~~

The unit at 4 lanes is far too large for one run. Its filter slice,
zr_upd_slice with ``FILT`` 0, was tried first (``sta-upd-slice``) on an
earlier version. That run did not finish, because ABC was still mapping
about 630,000 generic gates when the 60-minute limit ended it. The tile
timed here is one tap of the slice, zr_upd_coef with ``SPIKE`` 0 and the
``BW`` and ``D`` of the widest tap of the tap table (``syn/coef_params.py``):
``BW`` 15 and ``D`` 0 with the reference table, ``BW`` 15 and ``D`` 1 with
the product table. A slice contains 21 of them. Because the update-lane count
is 4 at 4 lanes and 8 from 8 lanes on, the tile is also timed at 8 lanes,
which is the update path of the product.

All four runs below were made on the RTL of commit 5186b09. The tile source
has not changed since the previous reference-table runs, which these runs
repeat to the last cell. The alternate-window selection of the dual path is
in zr_upd_slice, in front of the tile (see below).

============================== ====================== ====================== ====================== ======================
Configuration                  Reference, 4 lanes     Product, 4 lanes       Reference, 8 lanes     Product, 8 lanes
Target                         ``sta-upd``            ``sta-upd``            ``sta-upd``            ``sta-upd``
Variables                      none                   ``SYN_TAPS=prod``      ``SYN_LANES=8``        ``SYN_LANES=8``
                                                                                                    ``SYN_TAPS=prod``
Cells                          23,568                 23,504                 43,181                 42,750
Area                           2868.2 um2             2856.7 um2             5280.6 um2             5236.4 um2
Flip-flops                     636                    634                    1,060                  1,058
Worst setup slack              538.8 ps (met)         487.3 ps (met)         473.1 ps (met)         337.5 ps (met)
Failing endpoints              0                      0                      0                      0
Start point                    ``s4_leak[2]``         ``h_im[14]``           ``s1_err_re[31]``      ``s4_leak[2]``
End point                      ``tap_im[14]``         ``h_im[2]``            ``s2_term_im[77]``     ``h_re[11]``
Worst slack between registers  538.8 ps               487.3 ps               473.1 ps               337.5 ps
============================== ====================== ====================== ====================== ======================

Synthesis sometimes names the tap register after the output it drives, so
``h_re`` and ``h_im`` can appear as ``tap_re`` and ``tap_im``. ``sta-upd``
prints the worst slack into the registers of each stage.

===== ================================================== ========== ========== ========== ==========
Stage Logic                                              Ref., 4    Prod., 4   Ref., 8    Prod., 8
===== ================================================== ========== ========== ========== ==========
1     Copies of the inputs, from the input ports         1643.6 ps  1643.6 ps  1643.6 ps  1643.6 ps
2     Slot terms ``e conj(r)``                           563.9 ps   519.4 ps   473.1 ps   341.5 ps
3     Slot sums of both setting copies                   667.1 ps   613.9 ps   510.7 ps   344.3 ps
4     Scaled add with the rounding half, saturation      587.2 ps   541.6 ps   513.4 ps   350.3 ps
5     Tap rounding, leakage, saturation, tap register    538.8 ps   487.3 ps   500.3 ps   337.5 ps
===== ================================================== ========== ========== ========== ==========

Every run meets 2,080 ps with more than 15 % of the period (312 ps) in every
stage. The product table takes one bit off the widest tap, which leaves
64 cells fewer at 4 lanes. Stages 2 and 3 contain no logic that depends on
``BW`` or ``D``, yet at 8 lanes they came out about 130 ps slower with the
product table than with the reference table. ABC maps the flat tile in one
call, and its result moves by that much between two runs of almost the same
logic, so you should not read a difference of this size between two tiles
as a property of the RTL. Synthesis took 5 and 6 minutes at 4 lanes and 8
and 9 minutes at 8 lanes, with a peak of 390 MB.

The alternate-window selection of the dual path is not in the tile. In
zr_upd_slice each update lane takes either the delayed window or the
registered alternate window (``slot_alt``), and ``slot_alt`` is decoded from
the commit flag and offset of ``err_sb``. The selection is a 2-to-1
multiplexer in front of the stage 1 copies, where the tile leaves 1643.6 ps
from its ports. It was not synthesized, because its select net drives the
samples of every tap in the unit and only a run of the whole slice would
time that fan-out.

The earlier tile took the errors and window samples straight from its ports
into the products and the slot sum, and missed 2,080 ps by 235.3 ps at
4 lanes on 96 endpoints, all on paths from its ports (``err_*`` into the
slot sums, ``shift_*`` into ``delta``, ``leak`` into the tap register). In
zr_upd each of these nets drives 42 or 84 taps. The tile now copies every
input into its own registers (stage 1), which synthesis keeps because they
carry the ``keep`` attribute, so in zr_upd the ports only fan out to
flip-flops. With the ports out of the way, the product and the eight-slot
sum still missed by 100.0 ps at 8 lanes between registers, so the slot terms
are registered before the sum (stage 2), and the rounding half became an
operand of the scaled add. The two added stages raise ``ZR_LAT_UPD`` from 3
to 5 and the feedback latency from 13 to 15 cycles
(doc/units/loop_timing.rst).

The widest tap of the second product table (see zr_mimo) has ``BW`` 15 and
``D`` 0, like the reference table, and ``make sta-upd SYN_TAPS=prod`` with
that table gave exactly the reference-table figures at 4 lanes.

The tile holds one coefficient, so it cannot show whether the copies
survive in a unit that contains many. ``make syn-upd-keep`` reads
zr_upd_slice at ``SYN_LANES`` with Yosys, flattens it, merges equal cells
and checks that the 21 copies of the error register are left. Without the
attribute the same run leaves one.

zr_upd_reinit
~~~~~~~~~~~~~

The Y reinit engine of zr_upd has its own target, ``sta-upd-reinit``. It
does not depend on the lane count, but it reads the tap table to round and
saturate the taps it writes, so it was run with both tables on the RTL of
commit 5186b09.

============================== ================================== ==================================
Configuration                  zr_upd_reinit, reference table     zr_upd_reinit, product table
Target                         ``sta-upd-reinit``                 ``sta-upd-reinit SYN_TAPS=prod``
Cells                          71,990                             72,847
Area                           9242.9 um2                         9300.0 um2
Flip-flops                     4,443                              4,463
Worst setup slack              422.6 ps (met)                     185.4 ps (met)
Failing endpoints              0                                  0
Start point                    ``q_re[4]``                        ``u_tap.t_bi_yi[1]``
End point                      ``q_rr[30]``                       ``u_tap.s_yy_re[33]``
Worst slack between registers  422.6 ps                           185.4 ps
============================== ================================== ==================================

With the reference table the worst path is a 16 x 16 multiply, the square
of a scaled DC gain part, and the run repeats the figures of the previous
release exactly. With the product table the worst path is the four-term sum
of products into ``u_tap.s_yy_re``, 38 cells deep, which leaves 8.9 % of the
period. That sum does not read the tap table, and in the reference-table
netlist the worst path into the same registers leaves 426.4 ps (read with
OpenSTA by hand). The logic is the same, so the 241 ps between the two runs
come from the mapping. The speed script of the flow maps for delay and then
downsizes gates for as long as the longest path that ABC sees in the unit
does not grow, so a path that is not the longest can come out anywhere below
it. The script does not read the delay target: ``make sta-mimo-select`` with
``ABC_CLOCK_PERIOD_IN_PS`` set to 250 ps gave the same netlist, as did
the product-table Y reinit engine at 1,768 ps and the zr_mimo tile at
1,352 ps. A margin above zero in these figures is
therefore not something the flow aims for. Synthesis took 13 minutes with the
reference table and 18 minutes with the product table, with a peak of
528 MB.

zr_foe
~~~~~~

============================== ========================================================
Configuration                  zr_foe, 4 lanes
Target                         ``sta-foe``
Cells                          167,923
Area                           20928.7 um2
Flip-flops                     6,733
Worst setup slack              271.8 ps (met)
Failing endpoints              0
Start point                    ``mimo_yi[27]``
End point                      ``u_est.ab_q[3][23]``
Worst slack between registers  396.6 ps
============================== ========================================================

The estimator now takes the fourth power of every symbol and forms the
product of every neighbouring pair, which made the unit 59,000 cells larger.
The worst path runs from a sample input through the first squaring into
``u_est.ab_q`` and arrives 1,373 ps after the input budget. Between registers
the worst path is the smoothing of the frequency estimate, from and back
into its own register (``u_est.freq_q``, named ``u_est.est_freq`` in the
netlist). Synthesis took 24 minutes with a peak of 1.3 GB.

``make sta-foe`` was run again on the zr_foe of this release, which leaves
the middle 16QAM ring out of the estimate and takes the format as an input.
It gave 169,433 cells and 21058.7 um2, and met 2,080 ps with a worst slack
of 318.6 ps from ``mimo_xi[42]`` into ``u_est.ab_q``, and 352.7 ps between
registers.

zr_cpr
~~~~~~

The whole unit is synthesized at 4 lanes with its metric and search kept as
modules of their own (``SYN_KEEP_cpr``). The two polarizations elaborate to
identical search modules, so ``syn/dedupe.py`` maps them onto one module, and
ABC maps the top with the unwrap, the derotation and the data delay, the
metric of each polarization and one search. OpenSTA then times the whole
hierarchical netlist.

On the zr_cpr of the previous release, with its window of 25 groups, every
symbol scored and the axis error clamped at 31, ``make sta-cpr
SYN_ROM_BITS_cpr=8192`` gave 557,732 cells and missed by 400.2 ps on
894 endpoints. The limit on memory bits is raised because a 4,096-bit memory
of the window line stops the run at the default. The worst path ran between
registers from ``u_search/line_vld_q[24]`` into ``u_search/early_q``, because
each half of the window added 13 group sums of 13 bits in one cycle.

The search now splits the window of a group into four runs of up to 7
neighbouring groups. Each run is added as a balanced tree, and the four run
sums are added in the next cycle, where the two halves were added before.
With the window sum fixed, the five levels of compares that pick the
estimate became the worst path of the search tile (250.6 ps), so the
estimate is now picked in four-way rounds of six compares each, which take
three levels. Neither change moves a cycle, so ``ZR_LAT_CPR`` and every
estimate stay as they were.

``make sta-cpr SYN_ROM_BITS_cpr=8192`` on commit 9dac474 did not finish. It
was stopped by its 60-minute limit in ABC, on the second metric module, with
a peak of 3.4 GB. Yosys had taken 22 minutes to reach ABC, against 10 minutes
in the earlier run, on a machine shared with other builds. The figures below therefore come
from a combined netlist. It is the netlist of the earlier run (commit
5186b09), whose top level and metric are the same RTL as in 9dac474, with its
search module replaced by the netlist of ``make sta-cpr-search`` on 9dac474.
That tile has the parameters that zr_cpr sets at 4 lanes. ``syn/sta.tcl``
timed the combined netlist by hand, with the constraints of ``sta-cpr``.
Because the hierarchy of the search is kept in ``sta-cpr`` as well, the
combined netlist differs from a full run only in the mapping that ABC would
choose again.

============================== =====================================
Configuration                  zr_cpr, 4 lanes, combined netlist
Target                         ``sta-cpr`` (stopped), ``sta-cpr-search``
Cells                          458,038
Area                           60987.1 um2
Flip-flops                     40,547
Worst setup slack              211.4 ps (met)
Failing endpoints              0
Start point                    ``sb_q[72]``
End point                      ``base_q[63]``
Worst slack between registers  211.4 ps
============================== =====================================

The worst path is the carry of the 64-bit symbol index that dates the slips,
which ABC maps as a chain of OR gates 30 cells deep, like the one in
zr_dmap. The worst paths that end in each part of the unit are listed below.
The rows of the metric and the search are printed by ``syn/sta.tcl``, and the
other rows were read from the same netlist with OpenSTA by hand.

================================ ============================ ===========
Part                             Start point                  Worst slack
================================ ============================ ===========
Metric (``g_pol[*].u_metric``)   ``foe_xq``, ``foe_yi``       392.3 ps
Search (``g_pol[*].u_search``)   ``u_search/metric_q``        662.1 ps
Derotation (``g_rot_pol``)       ``group_cos_q``              477.7 ps
Unwrap                           ``u_unwrap.rate_q``          787.2 ps
Symbol index ``base_q``          ``sb_q[72]``                 211.4 ps
================================ ============================ ===========

Every stage of the search now leaves more than 30 % of the period. In the
search tile the worst path into the run sums has 685.3 ps, into the window
sums 722.3 ps and into the estimate 662.1 ps.

The cells divide as follows. At 4 lanes each polarization scores the
4 symbols of its one group.

============================== ========= =========== =================
Module                         Instances Cells, each Cells per symbol
============================== ========= =========== =================
zr_cpr top level               1         58,392
zr_cpr_metric, ``MSYMS`` 4     2         118,681 and 29,670 and 30,671
                                         122,685
zr_cpr_search, ``GROUPS`` 1    2         79,140      19,785
============================== ========= =========== =================

The metric grows with the scored symbols, 52 per polarization in the
52-lane product, which is about 3.1 million cells for both polarizations at
the 4-lane figure per symbol. Of the 13,022 flip-flops of the search at
4 lanes, 10,400 hold its window line of 25 beats. At 52 lanes the line holds
3 beats of 13 groups, so the search costs less per symbol there than at
4 lanes. The four-way rounds added about 7,700 cells to the search tile.

The unit is not synthesized flat. A flat run of an earlier, smaller zr_cpr
put 409,651 generic gates into one ABC call and was still in ABC when its
25-minute limit stopped it, and ABC takes about 44 minutes for the 447,694
generic gates of zr_fe. The 66 sine and cosine tables of a metric module
fold to constants, because their phases are constants once the hierarchy
below the metric is flattened.

The metric and search tiles below were run on commit 9dac474. The unwrap
tile was timed before, on RTL that has not changed since, and was not run
again. The tiles cover one symbol of the metric, the window and the
selection of one polarization, and the unwrap of the 52-lane product, whose
serial part grows with the lane count.

The metric tile is zr_cpr_metric with ``MSYMS`` 1, that is one scored symbol
against the 32 test phases (``sta-cpr-metric``). Rounding the symbol to
9 bits and sharing each coefficient product between a cosine and a sine keep
it at 31,588 cells per scored symbol, of which 1,055 are flip-flops.
Synthesis took 11 minutes with a peak of 646 MB.

============================== =====================================
Configuration                  zr_cpr_metric tile, ``MSYMS`` 1
Target                         ``sta-cpr-metric``
Cells                          31,588
Area                           3647.6 um2
Worst setup slack              471.8 ps (met)
Failing endpoints              0
Start point                    ``metric_im[5]``
End point                      ``rot_re_q[0][85]``
Worst slack between registers  815.3 ps
============================== =====================================

The search tile is zr_cpr_search with ``GROUPS`` 1, ``SCORED`` 4,
``AHEAD`` 12 and ``WIN_HALF`` 12, one polarization as zr_cpr sets it at
4 lanes (``sta-cpr-search``). It holds the line of 25 beats of group sums,
the run and window sums of the 32 test phases and the selection. Synthesis
took 10 minutes with a peak of 608 MB. With the runs but still the
two-way selection it gave 71,421 cells and 250.6 ps from ``metric_q`` into
``phase_q``.

============================== =====================================
Configuration                  zr_cpr_search tile, 4 lanes
Target                         ``sta-cpr-search``
Cells                          79,140
Area                           12563.7 um2
Worst setup slack              662.1 ps (met)
Failing endpoints              0
Start point                    ``metric_q``
End point                      ``phase_q[0][0]``
Worst slack between registers  662.1 ps
============================== =====================================

The unwrap tile is zr_cpr_unwrap with ``GROUPS`` 13, the 13 groups of a
52-lane beat, because its serial part grows with the lane count
(``sta-cpr-unwrap``). A first version walked the 13 groups with a subtract,
a compare and a running sum per group in one cycle and missed by 4,844.0 ps.
A second one, with the steps precomputed for every shift of the reference
and the reference update a cycle later, still missed by 1,132.0 ps from the
phase inputs to the slip count and by 318.2 ps between registers. The unit
now registers the unwrapped phase before the slip stage, keeps the rounded
reference in its own register, composes the slip steps of the groups as a
parallel prefix, and registers the slip count inside the tile.

============================== =====================================
Configuration                  zr_cpr_unwrap tile, ``GROUPS`` 13
Target                         ``sta-cpr-unwrap``
Cells                          14,018
Area                           1638.0 um2
Worst setup slack              4.2 ps (met)
Failing endpoints              0
Start point                    ``head_q[0]``
End point                      ``unwrap_slip_cnt[4]``
Worst slack between registers  4.2 ps
============================== =====================================

The margin of the slip stage is only 4.2 ps before placement, so wires will
break it at 52 lanes. The remaining path runs from the restart flag through
the comparison with the reference, the four prefix levels and the count of
26 slip flags. Counting the slips in the next cycle would take the count off
that path without changing the arithmetic.

zr_cpr uses zr_sincos and zr_derot from ``rtl/foe``, and ``zr_cpr.f`` does
not list them, so the runs read ``zr_foe.f`` as well.

zr_dmap
~~~~~~~

============================== ======================
Configuration                  zr_dmap, 4 lanes
Target                         ``sta-dmap``
Cells                          29,605
Area                           3575.7 um2
Flip-flops                     1,437
Worst setup slack              287.0 ps (met)
Failing endpoints              0
Start point                    ``sb_q[18]``
End point                      ``count_q[63]``
Worst slack between registers  287.0 ps
============================== ======================

The worst path is the carry of the 64-bit symbol index, which starts at the
valid bit of the sideband. ABC maps the carry as a chain of 24 OR gates,
because nothing asks it for a shorter one while the path meets timing. The
selection of the LLR scale from zr_mon added 510 cells. It is not on the
count path, whose slack moved by 18 ps with the new mapping.

zr_mon
~~~~~~

zr_mon was synthesized whole, with ``zr_recip`` from ``rtl/common``, which its
file list does not contain.

============================== =================================================
Configuration                  zr_mon, 4 lanes
Target                         ``sta-mon``
Cells                          85,168
Area                           10818.8 um2
Flip-flops                     5,259
Worst setup slack              240.7 ps (met)
Failing endpoints              0
Start point                    ``mimo_yq[29]``
End point                      ``u_sing.g_lane[2].xq_yq_q[23]``
Worst slack between registers  412.0 ps
============================== =================================================

The worst path is the product of two output components in the singularity
correlation, which takes its operands straight from the ports. It arrives
1,404 ps after the input budget. Between registers the worst path is the
last adder of the error power tree into ``u_snr.dec_total_q``. Synthesis took
20 minutes, of which Yosys spent about 6 minutes in its ``check`` passes
before ABC, with at most 712 MB.

Limits
------

The figures come before placement, with ideal wires and an ideal clock, so
they are optimistic. Routing and clock skew will take a share of every
slack above. A tile contains none of the logic its parent shares between
tiles, and its inputs are driven by a single buffer, where in the parent a
bus can fan out to every tile. In the zr_cpr run the metric and the search
keep their own hierarchy, so no logic is restructured across their ports.

Layout
======

``make pnr`` places and routes each unit, or each repeated tile of a larger
unit, with the OpenROAD flow scripts on ASAP7. Every run uses the same
design configuration (``syn/pnr/config.mk``) and the same constraints
(``syn/pnr/constraints.sdc``). The run fills in the top module, the file
list, the lane count, the parameters and the defines, which it takes from
the synthesis run of the same unit or tile. A run is sized to stay under
about 40,000 cells, so that it routes in about an hour on two cores.

Synthesis in these runs is the flow's own (slang front end, ``-noabc``),
followed by floorplan at 40 % utilization, placement at a density of 0.60,
clock tree synthesis with hold repair, global and detailed routing, and
extraction. The flow optimizes at the slow corner (SS, 0.63 V, 100 C) and
repairs hold across both corners. The fast corner is FF, 0.77 V, 25 C.

Running the layout
------------------

The targets are not part of the regression and need the same tools as
synthesis. A run of 30,000 cells takes about an hour and up to a few
gigabytes, so run at most two at once.

======================= =====================================================
Target                  Action
======================= =====================================================
``pnr-<run>``           Lay out one run into ``build/pnr/<run>``, check it
                        and print its line
``pnr``                 Lay out every run, carry on past a failure, and
                        print one line per run
``pnr-summary``         Print the lines of runs that are already laid out
``pnr-check-<run>``     Time a routed run again at both corners
``pnr-reset-<run>``     Simulate the routed netlist out of reset
``pnr-reset``           Simulate every routed netlist out of reset
======================= =====================================================

``PNR_CORES`` sets the threads of one run (2 by default), ``PNR_TIMEOUT``
the limit in seconds (14,400) and ``PNR_MEMORY`` the memory limit in MB
(12,288). ``syn/watch.py`` enforces both limits, as in synthesis.
``SYN_TAPS`` selects the tap table as in synthesis and is ``ref`` by default.

After the flow, ``pnr-<run>`` runs ``syn/pnr/check.tcl`` on the routed
database. It reads the extracted parasitics, prints the worst setup and hold
slack at each corner, counts the cells without fill and tap cells, and
counts the signal nets that have no wire, into
``reports/asap7/<run>/base/6_check.rpt``. ``syn/pnr/summary.py`` then reads
that report and the detailed routing log and prints one line per run. A run
passes when:

- every signal net is routed,
- the last iteration of the detailed router reports no violation,
- the worst setup and hold slack are zero or more at both corners.

A missing report, a line of ``6_check.rpt`` that it cannot read, or a corner
without a constrained path fails the run.

Constraints
-----------

============================== ======================= ==================================================
Constraint                     Value                   Reason
============================== ======================= ==================================================
Clock ``clk``                  2080 ps                 Product clock of 480.77 MHz, propagated after
                                                       clock tree synthesis
Input delay, maximum           416 ps                  A fifth of the period for the logic of the unit
                                                       in front, as in synthesis
Input delay, minimum           20 ps                   The unit in front can drive a port straight from
                                                       a flop, about its clock-to-output delay at the
                                                       fast corner
Output delay, maximum          416 ps                  A fifth of the period for the logic of the next
                                                       unit
Output delay, minimum          -10 ps                  The next unit can register a port directly, so
                                                       its hold time at the fast corner is required
Input drive                    ``BUFx2_ASAP7_75t_R``   A small buffer of the unit in front
Output load                    1 fF                    About one input of the next unit
============================== ======================= ==================================================

There are no false or multicycle paths. The reset is timed like any other
input, because the flow buffers it after placement.

Runs
----

A unit that stays under the budget at 4 lanes is laid out whole. zr_win is
laid out at 8 lanes, because at 4 lanes one window element passes from its
input to its output without a register, and its chapter allows a layout only
from 8 lanes on. Every other unit is too large, and only its repeated tiles
are laid out, with the parameters that the parent sets. Each tile is
synthesized from the unit's own file list with the tile module as the top.

=============== ======================================== ========================================
Run             Laid out                                 Left out of the run
=============== ======================================== ========================================
``csr``         zr_csr whole, 4 lanes                    Nothing
``win``         zr_win whole, 8 lanes                    Nothing
``dmap``        zr_dmap whole, 4 lanes                   Nothing
``upd-coef``    zr_upd_coef, one tap of a coefficient    The rest of zr_upd: the other taps, the
                slice, ``BW`` 15, ``D`` 0, ``SPIKE`` 0   window delay, the alternate-window
                (widest tap of the reference table),     selection, the update-lane gather and the
                4 lanes                                  Y reinit engine
``cpr-metric``  zr_cpr_metric with ``MSYMS`` 1, the      The other scored symbols, the search, the
                metric of one symbol                     unwrap, the derotation and the data delay
``fe-smp``      zr_fe_dual_smp, one sample slot of the   The main path of zr_fe (DC, gain, skew
                dual path                                and Gram-Schmidt), the other slots and
                                                         the rest of the dual path
``fe-tap``      zr_fe_dual_tap, one skew-filter slot     As for ``fe-smp``
``fe-gs``       zr_fe_dual_gs, one Gram-Schmidt slot     As for ``fe-smp``
``tr-slot``     zr_tr_dual_slot, one interpolator slot   The Farrow filters, the Gardner detector,
                of the dual path                         the coefficients, the PI loop and the
                                                         other slots
``tr-farrow``   zr_tr_farrow, the Farrow filter of one   The other three filters and the rest of
                of the four sample components, 4 lanes   zr_tr as for ``tr-slot``
=============== ======================================== ========================================

The following parts have no run, because no part of them fits the budget
with the tiles the synthesis flow defines. The cell counts are those of
unit synthesis above.

============================ ================================================
Part                         Reason
============================ ================================================
zr_mimo                      Its smallest tile, zr_mimo_dot, has 117,820 cells
                             with the reference table and 51,910 to 79,555
                             with the product tables
zr_err                       67,148 cells, and no repeated tile is defined
zr_mon                       85,168 cells, and no repeated tile is defined
zr_foe                       169,433 cells, and no repeated tile is defined
zr_cpr search                79,140 cells at 4 lanes
Rest of each tiled unit      Needs an abstract of each routed tile to place
                             the tiles as black boxes, which was not built
============================ ================================================

Layout results
--------------

The runs below were made on the RTL of commit 68a24aa with the reference
table, two at a time with two threads each, on a machine shared with other
builds. Each figure comes from the ``pnr-<run>`` target in its row. Cells
exclude fill and tap cells, and slacks are in picoseconds.

=============== ======== ========== ======== ======== ======== ======== ===== ============
Run             Cells    Area (um2) Setup WC Setup BC Hold WC  Hold BC  DRC   Result
=============== ======== ========== ======== ======== ======== ======== ===== ============
``fe-smp``      1,644    195.6      899.0    1383.8   5.3      9.5      0     Pass
``fe-tap``      6,001    744.4      498.2    1135.9   23.1     11.9     0     Pass
``fe-gs``       4,389    531.0      539.3    1137.7   6.9      13.2     0     Pass
=============== ======== ========== ======== ======== ======== ======== ===== ============

Every net of the three passing runs is routed. ``fe-smp`` took 24 minutes,
``fe-tap`` 27 minutes and ``fe-gs`` 24 minutes, with at most 2.5 GB.

The other runs have no figures:

- ``csr`` reached detailed routing three times, and each time the kernel
  stopped the router for lack of memory, at about 3 GB, when the machine as a
  whole ran out. After global routing the flow's repair found no setup or
  hold violation. A fourth attempt, resumed at detailed routing, was running
  when these figures were written.
- ``upd-coef`` was stopped the same way in detailed routing, at 4.9 GB.
- ``win`` was started and stopped during synthesis to leave memory to the
  other runs.
- ``dmap`` and ``cpr-metric`` were not run. ``tr-slot`` and ``tr-farrow``
  were still running when these figures were written.

With about 3 GB for a unit of 9,000 synthesized cells, detailed routing needs far more memory per
cell than the budget of 40,000 cells per run assumes, so a run of that size
needs most of the machine to itself. ``make pnr-<run> PNR_RESUME=1`` starts
a stopped run again after its last finished step.

Reset check
-----------

``pnr-reset-<run>`` builds the routed netlist (``6_final.v``) with the
PDK's RVT cell models in Icarus. Every flop starts at X. The testbench holds
every input but the clock at zero with the reset asserted for 8 cycles,
releases it and runs 8 more cycles, and from the last reset cycle on it
fails on any X in the control outputs of the run. The control outputs are
listed in ``PNR_CONTROL_<run>`` in ``mk/pnr.mk``: every output of zr_csr,
``win_sb`` of zr_win, ``fec_vld``, ``fec_idx`` and ``dmap_sb`` of
zr_dmap, and the tap and ``sat`` of the zr_upd tile. The zr_cpr metric, the
dual-path slot tiles and the Farrow filter have data outputs only and no
reset check.

No run with control outputs has finished, so ``pnr-reset`` has not yet run
on a routed netlist. The same testbench was run once by hand on the
synthesized netlist of zr_csr (``1_2_yosys.v``), where every output was
known from the last reset cycle on.

The top-level smoke test with the routed netlists of the units in place of
their RTL was not built.
