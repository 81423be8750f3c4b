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
=================== =========================================================

``<unit>`` is one of ``csr``, ``fe``, ``tr``, ``win``, ``mimo``, ``err``,
``upd``, ``foe``, ``cpr``, ``dmap`` and ``mon``. Five further targets,
``sta-mimo-lane``, ``sta-upd-slice``, ``sta-cpr-metric``, ``sta-cpr-search``
and ``sta-cpr-unwrap``, take the other tiles described below. ``SYN_LANES`` sets the lane count and ``SYN_TIMEOUT`` the limit on one
synthesis in seconds (3600 by default).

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
table. Unless a section says otherwise, the RTL that was timed is that of
commit c26c8e5.
The zr_upd tile was run again after its input copies were added, also at
8 lanes, and the zr_mimo section gives a further run of that tile.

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

zr_mimo
~~~~~~~

The unit at 4 lanes is far too large for one run. Its lane, zr_mimo_lane with
``TAPS_W`` 2688 and ``PAIR_X_W`` 1344 as zr_mimo passes them for the
reference table, was tried with the earlier grouped sums (``sta-mimo-lane``)
and did not finish, because ABC was still mapping about 550,000 generic gates
when the 60-minute limit ended it. It was not tried again. The tile timed
here is therefore one output component of a lane, zr_mimo_dot with
``FILT_PAIR`` 0 and ``IMAG`` 0 (the in-phase part of output X). A lane
contains four of them.

============================== ================================================
Configuration                  zr_mimo_dot tile, 4 lanes
Target                         ``sta-mimo``
Cells                          117,820
Area                           14299.4 um2
Flip-flops                     3,837
Worst setup slack              306.9 ps (met)
Failing endpoints              0
Start point                    ``dot_xq[40]``
End point                      ``g_level[0].g_node[70].g_reg.value_q[21]``
Worst slack between registers  838.3 ps
============================== ================================================

The worst path runs from a sample input through a half-product multiplier
and its carry-propagate adder into the first register of the tree. It
arrives 1,338 ps after the 416 ps input budget, which leaves 306.9 ps. That
is 14.8 % of the period, 5.1 ps short of a 15 % margin. The worst path
between registers is in the last stage, with 838.3 ps. In a lane the inputs
of the tile come from the lane distribution register and, at 8 lanes and
more, from the output register of zr_win, so the first stage does not need
the whole input budget. A second synthesis with the ABC delay target set to
1,352 ps (``ABC_CLOCK_PERIOD_IN_PS``, the period less the input budget and a
15 % margin) gave the same netlist, so the margin needs a shorter first
stage, for example half products with a carry-save output instead of their
own adders.

The tile has three stages (doc/units/zr_mimo.rst). The first forms the half
products, the second holds ten levels of 3:2 compressors, and the third two
levels, the carry-propagate adder, rounding and saturation. The synthesis
took 23 minutes.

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
machine. The first stage of the kept tile therefore still leaves 306.9 ps,
5.1 ps short of the 15 % margin. A version that keeps the model small, for
example with the tree written as loops over arrays or with sample thirds,
was not synthesized.

zr_err
~~~~~~

============================== ==============================
Configuration                  zr_err, 4 lanes
Target                         ``sta-err``
Cells                          68,423
Area                           8502.7 um2
Flip-flops                     2,959
Worst setup slack              22.9 ps (met)
Failing endpoints              0
Start point                    ``csr_fmt``
End point                      ``g_slot[1].s3_ydist[23]``
Worst slack between registers  307.0 ps
============================== ==============================

The amplitude offset is a third operand of the radius subtraction in stage
3, which brought the worst slack down from 278.6 ps before the amplitude
loop. The worst path runs from the format setting through the selection of
the slot's settings on the commit beat, the choice between the QPSK and the
CMA radius, and the three-operand subtraction into ``s3_ydist``. It has 33
cells and leaves 1.1 % of the period, which placement will not keep. The
settings cannot change while a commit is in flight, so the selection can
move one stage earlier and be registered per slot, with the active copy
forwarded from a commit that is in stage 2. That takes the settings off this
path without changing a result.
The Y reinit restart of the CMA count, added since the last run, is not on
the worst path.

zr_upd
~~~~~~

The unit at 4 lanes is far too large for one run. Its filter slice,
zr_upd_slice with ``FILT`` 0, was tried first (``sta-upd-slice``) on an
earlier version. That run did not finish, because ABC was still mapping
about 630,000 generic gates when the 60-minute limit ended it. The tile
timed here is one tap of the slice, zr_upd_coef with ``BW`` 15, ``D`` 0 and
``SPIKE`` 0 (a full-width tap of the reference table). A slice contains 21
of them. Because the update-lane count is 4 at 4 lanes and 8 from 8 lanes
on, the tile was also timed at 8 lanes (``make sta-upd SYN_LANES=8``), which
is the update path of the product.

============================== ================================ ================================
Configuration                  zr_upd_coef tile, 4 lanes        zr_upd_coef tile, 8 lanes
Target                         ``sta-upd``                      ``sta-upd SYN_LANES=8``
Cells                          23,568                           43,181
Area                           2868.2 um2                       5280.6 um2
Flip-flops                     636                              1,060
Worst setup slack              538.8 ps (met)                   473.1 ps (met)
Failing endpoints              0                                0
Start point                    ``s4_leak[2]``                   ``s1_err_re[31]``
End point                      ``tap_im[14]``                   ``s2_term_im[77]``
Worst slack between registers  538.8 ps                         473.1 ps
============================== ================================ ================================

Synthesis names the tap register after the output it drives, so ``h_re``
and ``h_im`` appear as ``tap_re`` and ``tap_im``. The slack of each stage
was read from the mapped netlists with OpenSTA.

===== ================================================== =========== ===========
Stage Logic                                              4 lanes     8 lanes
===== ================================================== =========== ===========
1     Copies of the inputs, from the input ports         1643.6 ps   1643.6 ps
2     Slot terms ``e conj(r)``                           563.9 ps    473.1 ps
3     Slot sums of both setting copies                   667.1 ps    510.7 ps
4     Scaled add with the rounding half, saturation      587.2 ps    513.4 ps
5     Tap rounding, leakage, saturation, tap register    538.8 ps    500.3 ps
===== ================================================== =========== ===========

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
(doc/units/loop_timing.rst). The synthesis took 8 minutes at 4 lanes and
24 minutes at 8 lanes on a loaded machine.

The tile holds one coefficient, so it cannot show whether the copies
survive in a unit that contains many. ``make syn-upd-keep`` reads
zr_upd_slice at ``SYN_LANES`` with Yosys, flattens it, merges equal cells
and checks that the 21 copies of the error register are left. Without the
attribute the same run leaves one.

zr_upd_reinit
~~~~~~~~~~~~~

The Y reinit engine of zr_upd has its own target, ``sta-upd-reinit``. It
does not depend on the lane count. Its worst path is a 16 x 16 multiply, the
square of a scaled DC gain part.

============================== ==================================
Configuration                  zr_upd_reinit, 4 lanes
Target                         ``sta-upd-reinit``
Cells                          71,990
Area                           9242.9 um2
Flip-flops                     4,443
Worst setup slack              422.6 ps (met)
Failing endpoints              0
Start point                    ``q_re[4]``
End point                      ``q_rr[30]``
Worst slack between registers  422.6 ps
============================== ==================================

The run on commit c26c8e5 gave exactly these figures again. It took
10 minutes with a peak of 514 MB.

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
identical metric and search modules, so ``syn/dedupe.py`` maps each pair onto
one module and ABC maps three modules: the top with the unwrap, the
derotation and the data delay, one metric and one search. OpenSTA then times
the whole hierarchical netlist.

``make sta-cpr SYN_ROM_BITS_cpr=8192`` was run again on the zr_cpr of this
release, with its window of 25 groups and its wider metric. The limit on
memory bits is raised because a 4,096-bit memory of the new window line
stopped the run at the default. Synthesis took 48 minutes with a peak of
3.7 GB and gave 557,732 cells. The metric meets 2,080 ps (392.3 ps into
``g_pol[0].u_metric``), but the search misses by 400.2 ps on 894 endpoints.
The worst path runs between registers from ``u_search/line_vld_q[24]`` into
``u_search/early_q[0][141]``, the window sum of one half, which now adds 13
terms of 13 bits in one cycle. Splitting that sum over two cycles was not
tried.

============================== =====================================
Configuration                  zr_cpr, 4 lanes
Target                         ``sta-cpr``
Cells                          281,826
Area                           36668.5 um2
Flip-flops                     22,943
Worst setup slack              213.0 ps (met)
Failing endpoints              0
Start point                    ``sb_q[72]``
End point                      ``base_q[63]``
Worst slack between registers  213.0 ps
============================== =====================================

The worst path is the carry of the 64-bit symbol index that dates the slips,
which ABC maps as a chain of OR gates 30 cells deep, like the one in
zr_dmap. The worst paths that end in each part of the unit are listed below.
``sta-cpr`` prints the rows of the metric and the search. The other rows were
read from the same netlist with OpenSTA by hand.

================================ ========================== ===========
Part                             Start point                Worst slack
================================ ========================== ===========
Metric (``g_pol[*].u_metric``)   ``foe_xq``, ``foe_yq``     420.1 ps
Search (``g_pol[*].u_search``)   ``line_vld_q[15]``         297.9 ps
Derotation (``g_rot_pol``)       ``en_q[1]``                437.4 ps
Unwrap, 1 group                  ``u_unwrap.ref_round_q``   829.2 ps
Symbol index ``base_q``          ``sb_q[72]``               213.0 ps
================================ ========================== ===========

The cells divide as follows. A scored symbol of the metric takes 24,902
cells, and the metric grows with the lane count: 2 scored symbols per
polarization at 4 lanes, 26 in the 52-lane product, which is about
1.3 million cells for the metric of both polarizations.

================================ ========== ================
Module                           Instances  Cells, each
================================ ========== ================
zr_cpr top level                 1          58,226
zr_cpr_metric, ``MSYMS`` 2       2          49,803
zr_cpr_search, ``GROUPS`` 1      2          61,997
================================ ========== ================

The run took 25 minutes with a peak of 1.35 GB: about 6 minutes in Yosys
before ABC and 18 minutes in ABC (``memory.txt`` in the unit folder). The
earlier flat runs were stopped for time. Flattening puts the whole unit into
one module, which ABC then has to map in one call with its speed script. A
flat run of this commit (``make sta-cpr SYN_KEEP_cpr= SYN_TIMEOUT=1500``)
reached ABC after 8 minutes with one module of 409,651 generic gates, and
was still in ABC when its 25-minute limit stopped it, with a peak of
2.7 GB. ABC took about 44 minutes for the 447,694 generic gates of zr_fe,
so the flat unit would need close to the 60-minute limit. With the hierarchy kept, ABC maps
the top level (59,127 generic gates), one metric and one search module in
18 minutes. A run that kept the hierarchy but did not deduplicate reached
ABC after 7.5 minutes at 2.1 GB and mapped the top level in 4 minutes. It was
stopped in the first of its four metric and search modules to restart with
the deduplication. The metric is a structure replicated per scored symbol,
32 test phases each, and no single mux or table explodes. Memory stayed far
below the 8 GB limit in every run of this commit. The 66 sine and cosine
tables of a metric module fold to constants, because their phases are
constants once the hierarchy below the metric is flattened.

The tiles below were timed before, on RTL of these modules that has not
changed since, and were not run again. They cover one symbol of the metric,
the window and the selection of one polarization, and the unwrap of the
52-lane product, whose serial part grows with the lane count.

The metric tile is zr_cpr_metric with ``MSYMS`` 1, that is one scored symbol
against the 32 test phases (``sta-cpr-metric``). Rounding the symbol to
9 bits, sharing each coefficient product between a cosine and a sine, and
clamping the slicer error to 5 bits bring it to 25,079 cells per scored
symbol, of which 991 are flip-flops. A 4-lane build scores 2 symbols per
polarization, and the 52-lane product 26.

============================== =====================================
Configuration                  zr_cpr_metric tile, ``MSYMS`` 1
Target                         ``sta-cpr-metric``
Cells                          25,079
Area                           2903.2 um2
Worst setup slack              501.3 ps (met)
Failing endpoints              0
Start point                    ``metric_im[2]``
End point                      ``rot_im_q[1][128]``
Worst slack between registers  942.6 ps
============================== =====================================

The window tile is zr_cpr_search with ``GROUPS`` 1, ``SCORED`` 2,
``AHEAD`` 8 and ``WIN_HALF`` 8, one polarization as zr_cpr sets it at
4 lanes (``sta-cpr-search``). It holds the line of 17 beats of group sums,
the window sums of the 32 test phases and the selection. Its first version
added the 17 terms of a window in one cycle and missed by 444.3 ps, so the
window is now added in two halves and the halves a cycle later, which adds
one cycle to ``ZR_LAT_CPR``.

============================== =====================================
Configuration                  zr_cpr_search tile, 4 lanes
Target                         ``sta-cpr-search``
Cells                          63,521
Area                           8905.1 um2
Worst setup slack              297.3 ps (met)
Failing endpoints              0
Start point                    ``line_vld_q[7]``
End point                      ``late_q[1][71]``
Worst slack between registers  297.3 ps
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
