Synthesis and static timing
===========================

Each unit is synthesized for ASAP7 and timed at the slow corner against the
product clock of 480.77 MHz (2080 ps). The 52-lane block is several million
cells, so the everyday runs take the datapath units at 4 lanes
(``ZR_CFG_LANES=4``) with the reference tap table, the larger case for the
zr_mimo and zr_upd tiles. A unit that is too large for one run is split into
its repeated tile, synthesized and timed alone, and the rest of the unit,
which is synthesized with the tile as a black box and timed against a timing
abstract written from the tile's own netlist. The full-size run
(``make synth``) uses the same mechanism at 52 lanes.

Synthesis uses the synthesis step of the OpenROAD flow scripts, which reads
the RTL with the slang front end of Yosys and maps it with ABC to the RVT
cells of the slow corner. OpenSTA then times the mapped netlist with the
slow-corner RVT Liberty files (SS, 0.63 V, 100 C).

Every unit and tile should keep at least 10 % of the period (208 ps) of
setup slack before placement, because routing and clock skew take a share
of it. A first multiplier stage should keep 15 % (312 ps).

Running the flow
----------------

The targets are not part of the regression. They need ``FLOW_HOME`` set to
the OpenROAD flow scripts, and ``yosys``, ``openroad``, ``sta`` and
``python3`` on the path.

=================== =========================================================
Target              Action
=================== =========================================================
``syn-<run>``       Synthesize one run into ``build/syn/<run>``
``sta-<run>``       Synthesize one run, then time it at the slow corner
``time-<run>``      Time a run that is already synthesized
``syn-all``         Time every unit and write ``build/syn/summary.txt``
``syn-summary``     Write the summary from unit folders that are already built
``synth``           Full-size synthesis at 52 lanes into ``build/synth``, with
                    the table of the block
``synth-table``     Print the table of ``build/synth`` again
=================== =========================================================

``<run>`` is a unit (``csr``, ``fe``, ``tr``, ``win``, ``mimo``, ``err``,
``upd``, ``foe``, ``cpr``, ``dmap`` or ``mon``) or one of the runs below.
For ``mimo`` and ``upd`` the unit target times the tile.

================ ================== =============================================
Run              Top                Contents
================ ================== =============================================
``mimo``         zr_mimo_dot        One output component of a lane, ``FILT_PAIR``
                                    0, ``IMAG`` 0
``mimo-top``     zr_mimo            The unit, zr_mimo_dot as abstracts
``mimo-select``  zr_mimo            The unit, zr_mimo_lane as a model of four
                                    tiles (``syn/block_model.py``)
``upd``          zr_upd_coef        One tap, ``BW`` and ``D`` of the widest tap
``upd-reinit``   zr_upd_reinit      The Y reinit engine
``upd-top``      zr_upd             The unit, zr_upd_coef and zr_upd_reinit as
                                    abstracts
``cpr``          zr_cpr             The unit, zr_cpr_metric and zr_cpr_search as
                                    abstracts
``cpr-metric``   zr_cpr_metric      One scored symbol, ``MSYMS`` 1
``cpr-search``   zr_cpr_search      One polarization as zr_cpr sets it at
                                    ``SYN_LANES``
``cpr-unwrap``   zr_cpr_unwrap      The unwrap of the 52-lane product,
                                    ``GROUPS`` 13
``fe-top``,      zr_fe, zr_tr       The unit, its lane, slot, Farrow and
``tr-top``                          detector modules as abstracts
``fe-dc`` ...    each module        The modules of zr_fe and zr_tr alone
================ ================== =============================================

``SYN_LANES`` sets the lane count and ``SYN_TIMEOUT`` the limit on one
synthesis in seconds (3600 by default). ``SYN_TAPS`` selects the tap table
of a run: ``ref`` (the default), ``prod`` or ``test``. It passes
``ZR_CFG_TAPS_REF``, ``ZR_CFG_TAPS_PROD`` or ``ZR_CFG_TAPS_TEST`` to the
front end, and the tile runs take their parameters from the same table
(``syn/lane_params.py``, ``syn/coef_params.py``). ``SYN_DEFINES`` adds
further defines. Every run writes to ``$(SYN_BUILD)/<run>``, which is
``build/syn/<run>`` unless you set ``SYN_BUILD``. Give each tap table and
lane count its own folder, for example::

    make sta-mimo SYN_TAPS=prod SYN_BUILD=build/syn-prod
    make sta-upd SYN_LANES=8 SYN_BUILD=build/syn-l8

The synthesis runs under ``syn/watch.py``, which samples the memory of Yosys
and ABC every 10 s into ``memory.txt`` and stops the run when it goes past
``SYN_MEMORY`` (8192 MB by default) or ``SYN_TIMEOUT``. A stopped run fails
its target. ``sta-<run>`` fails when synthesis or timing fails, when a
report is missing, or when the worst setup slack is negative.

``SYN_KEEP_<run>`` lists modules that keep their own hierarchy, so that ABC
maps each of them alone and OpenSTA times the hierarchical netlist across
their ports. ``syn/dedupe.py`` first maps identical instances of a listed
module onto one module. ``SYN_STAGES_<run>`` lists register name prefixes,
and the timing step then also prints the worst slack into each of them.

Every run folder contains the following files.

=============================================== ==================================
File                                            Contents
=============================================== ==================================
``synth.log``                                   Output of the synthesis run
``reports/asap7/<run>/base/synth_stat.txt``     Cell count and area
``results/asap7/<run>/base/1_2_yosys.v``        Mapped netlist
``memory.txt``                                  Memory samples of the synthesis run
``config.txt``                                  Lane count, tap table, defines and
                                                the commit that was synthesized
``sta.rpt``                                     Five worst setup paths, TNS and WNS
``violators.rpt``                               Every endpoint with negative slack
``timing.txt``                                  Worst slack, start and end points,
                                                and the worst slack into each kept
                                                module, stage and abstract
``abstract.txt``                                Timing abstract of a tile
=============================================== ==================================

Timing abstracts
----------------

``syn/abstract.tcl`` times a synthesized tile with the unit constraints and
writes one line per port bus. An input gets the setup that the worst path
from it into a register of the tile needs, which is the period less the
input budget and less the slack of that path, and the largest pin load of
one of its bits. An output gets the delay from the clock through the tile's
registers to the port. A path that runs from an input through the tile to
an output is written as a combinational delay. Ports that reach no register
(the reset) carry a load only.

A parent run lists its tiles in ``SYN_BLACKBOX_<run>`` and
``SYN_ABSTRACT_<run>`` (module and tile run). Synthesis leaves those modules
as black boxes, and ``syn/bbox_ports.py`` strips the parameters of their
instances and gives every set of port widths a cell type of its own. Before
timing, ``syn/abstract_lib.py`` writes a Liberty cell for every type, with
the widths of the instance and the figures of the tile by port name. The
timing step prints the worst slack into and out of the instances of every
abstract. A parent target synthesizes its tiles first, unless you set
``SYN_REUSE_TILES=1`` to take the abstracts already in ``SYN_BUILD``.

An abstract gives every bit of a bus the worst figure of that bus, and every
parameter variant of a module the figures of the variant that was timed.
The output transition is fixed at 20 ps. ABC does not see the load of a
black box, so a net that drives many tiles is not buffered for it, which
makes a path into an abstract pessimistic before placement.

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
budget can be larger than the delay in front of that port in the block, so
each table also gives the worst slack between two registers.

Results at 4 lanes
------------------

Every figure below was produced at 4 lanes with the reference table by the
target named in its row. The zr_win, zr_mimo, zr_upd and zr_cpr runs timed
the RTL of this release. The other rows come from earlier runs whose commit
is given, because those units were not run again.

======= ======================= ========== ============ =========== ==========
Unit    Target                  Cells      Worst slack  Between     RTL
                                           (ps)         registers
                                                        (ps)
======= ======================= ========== ============ =========== ==========
zr_csr  ``sta-csr``             8,994      667.5        920.4       5186b09
zr_fe   ``sta-fe``              1,502,590  143.7        143.7       a18293b
zr_tr   ``sta-tr``              884,215    120.5        120.5       937c436
zr_win  ``sta-win``             40,668     485.0        1235.0      this
zr_mimo ``sta-mimo-top``        see below  619.4        963.4       this
zr_err  ``sta-err``             69,425     194.8        436.7       a7d04d6
zr_upd  ``sta-upd-top``         see below  631.1        857.0       this
zr_foe  ``sta-foe``             169,433    318.6        352.7       3206ee3
zr_cpr  ``sta-cpr``             see below  454.8        583.2       937c436
zr_dmap ``sta-dmap``            28,753     785.3        785.3       13fe1e8
zr_mon  ``sta-mon``             85,670     282.6        397.4       a4502ca
======= ======================= ========== ============ =========== ==========

Every unit meets 2,080 ps. zr_fe, zr_tr and zr_err keep less than the 208 ps
floor. The zr_err figure was taken with a weight of the outer ring in stage 5
that was later taken out, and its worst path does not pass stage 5. The
zr_tr figure includes the gear adders, and its cell count is that of the
earlier run. The cell counts of zr_fe and zr_tr count every slot
instance of their dual path.

zr_csr
~~~~~~

The worst path is the carry into the high word of a 64-bit event counter
(``u_mon.g_count[1].u_count.high_q``), which starts at the event input
``mon_los``. Between registers it is the carry of the 64-bit input symbol
index (``u_seq.u_in_idx``).

zr_fe and zr_tr
~~~~~~~~~~~~~~~

Both units are synthesized with their slot modules and lane modules as their
own hierarchy (``SYN_KEEP_fe``, ``SYN_KEEP_tr``). In zr_fe the worst path
runs from the switch flag of the beat (``fe_qhit_s5``) into the products of
the lane skew filter (``g_lane[0].u_skew.prod_s6``). In zr_tr it runs from
the loop gain ``csr_tr_kp`` into the proportional term of the loop
(``u_loop.tr_prop_s9``), and between registers from the interpolator weights
(``u_coef.coef_c6``) into the products of ``u_farrow_xi``. The 302 slot
instances of zr_fe are 1,140,628 of its cells, and the 100 slots of zr_tr
660,200 of its cells.

zr_win
~~~~~~

============================== ==================================
Configuration                  zr_win, 4 lanes
Target                         ``sta-win``
Cells                          40,668
Area                           5876.9 um2
Flip-flops                     7,303
Worst setup slack              485.0 ps (met)
Failing endpoints              0
Start point                    ``tr_sb[8]``
End point                      ``win_alt_xi[315]``
Worst slack into lane windows  906.8 ps from ``tr_sb[8]``
Worst slack between registers  1235.0 ps
============================== ==================================

The lane windows add a register of ``L x 21`` samples per component and its
multiplexer, 3,985 flip-flops at 4 lanes. The worst path runs from the
sideband through the slot multiplexer of the alternate stream and the
4-lane pass-through of beat ``b + 2`` to ``win_alt_*``. Below five lanes
that element passes from ``tr_*`` through the valid gate without a
register, so 4 lanes is a test configuration of zr_win, and ``make pnr``
must take zr_win at 8 lanes or more. Synthesis took 4 minutes with a peak of
305 MB.

zr_mimo
~~~~~~~

The tile is one output component of a lane, zr_mimo_dot with ``FILT_PAIR`` 0
and ``IMAG`` 0 (``sta-mimo``). A lane contains four of them. The tile has
three stages (doc/units/zr_mimo.rst). The first forms the partial products,
the second holds twelve levels of 3:2 compressors, and the third two levels,
the carry-propagate adder, rounding and saturation.

============================== ============================================
Configuration                  zr_mimo_dot tile, reference table
Target                         ``sta-mimo``
Cells                          115,786
Area                           14460.0 um2
Flip-flops                     6,522
Worst setup slack              664.4 ps (met)
Failing endpoints              0
Start point                    ``dot_taps[1]``
End point                      ``g_level[0].g_node[3].g_reg.value_q[26]``
Worst slack between registers  923.2 ps
============================== ============================================

===== ========================================================== ==========
Stage Logic                                                      Slack
===== ========================================================== ==========
1     Partial products of three sample bits, from the inputs     664.4 ps
2     Twelve levels of 3:2 compressors                           923.2 ps
3     Two levels, carry-propagate adder, rounding, saturation    955.2 ps
===== ========================================================== ==========

The first stage keeps 31.9 % of the period. Synthesis took 10 minutes with a
peak of 799 MB. The product table was not run on this tile.

``sta-mimo-top`` synthesizes zr_mimo at 4 lanes with its 16 tiles as
abstracts of the ``sta-mimo`` tile. It contains the shared and the lane
distribution registers and the sideband, and it takes the lane windows of
zr_win straight to the tiles.

============================== ============================================
Configuration                  zr_mimo, 4 lanes, zr_mimo_dot as abstracts
Target                         ``sta-mimo-top``
Cells                          37,681 of its own, and 16 tiles of 115,786
Area of its own                7235.0 um2
Flip-flops of its own          13,583
Worst setup slack              619.4 ps (met)
Failing endpoints              0
Start point                    ``win_lane_xi[0]``
End point                      ``g_lane[0].u_lane.u_dot_xi/dot_xi[0]``
Worst slack out of the tiles   1566.0 ps
Worst slack between registers  963.4 ps
============================== ============================================

Each lane window input drives the four tiles of its lane, so the first tile
stage loses 52 ps to that load (671.6 ps from the sample inputs of the tile alone). ``sta-mimo-select`` times the same inputs
against the lane model of ``syn/block_model.py`` (a setup of 992.4 ps and
16.41 fF on every sample input) and gives 617.0 ps from ``win_lane_xi[0]``,
with 2,826 cells and 2,751 flip-flops outside the lanes. No selection is
left in zr_mimo, because zr_win delivers every lane its own window.

zr_upd
~~~~~~

The tile is one tap, zr_upd_coef with ``SPIKE`` 0 and the ``BW`` and ``D``
of the widest tap of the tap table (``syn/coef_params.py``), ``BW`` 15 and
``D`` 0 with the reference table. A filter slice contains 21 of them.

============================== ======================
Configuration                  zr_upd_coef tile
Target                         ``sta-upd``
Cells                          23,568
Area                           2868.2 um2
Flip-flops                     636
Worst setup slack              538.8 ps (met)
Failing endpoints              0
Start point                    ``s4_leak[2]``
End point                      ``tap_im[14]``
Worst slack between registers  538.8 ps
============================== ======================

Synthesis may name the tap register after the output it drives, so ``h_re``
and ``h_im`` can appear as ``tap_re`` and ``tap_im``.

===== ================================================== ==========
Stage Logic                                              Slack
===== ================================================== ==========
1     Copies of the inputs, from the input ports         1643.6 ps
2     Slot terms ``e conj(r)``                           563.9 ps
3     Slot sums of both setting copies                   667.1 ps
4     Scaled add with the rounding half, saturation      587.2 ps
5     Tap rounding, leakage, saturation, tap register    538.8 ps
===== ================================================== ==========

The Y reinit engine is timed alone by ``sta-upd-reinit``, whose RTL the
table above shares. It gave 71,990 cells, 9242.9 um2 and 4,443 flip-flops,
and met 2,080 ps with 422.6 ps between registers, from ``q_re[4]`` into
``q_rr[30]`` (a 16 x 16 multiply).

``sta-upd-top`` synthesizes zr_upd at 4 lanes with its 84 taps as
abstracts of the ``sta-upd`` tile and the Y reinit engine as an abstract of
``sta-upd-reinit``. It times what the tile leaves out: the paths from the
ports to the input copies of every tap, the selection of the window of each
update slot, the tap events and the readout.

============================== ==========================================
Configuration                  zr_upd, 4 lanes, tiles as abstracts
Target                         ``sta-upd-top``
Cells                          68,482 of its own, 84 taps and the Y
                               reinit engine
Area of its own                12309.2 um2
Flip-flops of its own          22,793
Worst setup slack              631.1 ps (met)
Failing endpoints              0
Start point                    ``csr_tap_addr[3]``
End point                      ``upd_tap_rdata[14]``
Worst slack between registers  857.0 ps
============================== ==========================================

======================================== ======================== ===========
Path                                     Start point              Worst slack
======================================== ======================== ===========
Errors into the tap copies (``err_*``)   ``err_xi``, ``err_xq``   1570.9 ps
Sum enables into the tap copies          ``err_sb``               1231.6 ps
Commit marker into the slot windows      ``mark_cmt``             1590.0 ps
Slot windows into the tap copies         ``slot_xi_q``            1958.9 ps
Load enable of the tap registers         ``ev_line``              1046.9 ps
Update enable of the tap registers       ``ev_line``              1073.2 ps
Tap saturation flags into the count      ``u_coef/sat``           857.0 ps
Into the Y reinit engine                 ``mon_sing_req``         1322.1 ps
Readout of a tap                         ``csr_tap_addr``         631.1 ps
======================================== ======================== ===========

Each error bit drives the copies of 42 taps, and each bit of a slot window
the copies of the 42 taps of two filters. Synthesis took 12 minutes with a
peak of 1.6 GB. The run was made on commit ada3ac7, whose window delay was
still written as arrays. The registers and their logic are the same.

zr_err
~~~~~~

The worst path runs from the format setting ``csr_fmt`` through the
selection of the slot's settings on the commit beat, the choice between the
QPSK and the CMA radius, and the three-operand subtraction into
``g_slot[2].s3_ydist``. It leaves 2.5 % of the period, which placement will
not keep. Between registers the worst path is in the Y amplitude loop, from
``u_amp_y.s5_shift`` into ``u_amp_y.alpha``.

zr_foe
~~~~~~

The worst path runs from a sample input (``mimo_xi[42]``) through the first
squaring of the estimator into ``u_est.ab_q``. Between registers it is the
smoothing of the frequency estimate, from and back into ``u_est.freq_q``.

zr_cpr
~~~~~~

``sta-cpr`` synthesizes zr_cpr at 4 lanes with the metric and the search of
both polarizations as abstracts of the ``sta-cpr-metric`` and
``sta-cpr-search`` tiles. ABC maps the top with the unwrap, the derotation
and the data delay, and OpenSTA times it against the abstracts. The metric
tile scores one symbol, so its abstract serves the four scored symbols of a
polarization by port name.

============================== =====================================
Configuration                  zr_cpr, 4 lanes, tiles as abstracts
Target                         ``sta-cpr``
Cells                          58,112 of its own, 2 metrics and 2
                               searches
Area of its own                7920.1 um2
Flip-flops of its own          6,072
Worst setup slack              454.8 ps (met)
Failing endpoints              0
Start point                    ``foe_xi[0]``
End point                      ``g_pol[0].u_metric/metric_re[0]``
Worst slack between registers  583.2 ps
============================== =====================================

================================ ============================ ===========
Path                             Start point                  Worst slack
================================ ============================ ===========
Into the metric                  ``foe_xi[0]``                454.8 ps
Metric into the search           ``u_metric/metric_dist``     1011.1 ps
Out of the search                ``u_search/search_phase``    1562.1 ps
================================ ============================ ===========

The symbol index that dates the slips is kept in two 32-bit halves with a
registered carry, so it left the worst path. The worst path now runs from
the ``foe_*`` port into the metric tile, whose abstract gives every bit its
worst figure. Synthesis of the top took 7 minutes.

The tiles were run on the same RTL.

============================== ==================== ==================== ====================
Configuration                  Metric, ``MSYMS`` 1  Search, 4 lanes      Unwrap, ``GROUPS`` 13
Target                         ``sta-cpr-metric``   ``sta-cpr-search``   ``sta-cpr-unwrap``
Cells                          31,588               79,140               14,018
Area                           3647.6 um2           12563.7 um2          1638.0 um2
Flip-flops                     1,055                13,022               482
Worst setup slack              471.8 ps (met)       662.1 ps (met)       4.2 ps (met)
Failing endpoints              0                    0                    0
Start point                    ``metric_im[5]``     ``metric_q``         ``head_q[0]``
End point                      ``rot_re_q``         ``phase_q[0][0]``    ``unwrap_slip_cnt``
Worst slack between registers  815.3 ps             662.1 ps             4.2 ps
============================== ==================== ==================== ====================

The unwrap tile keeps only 4.2 ps, far below the floor, so wires will break
it at 52 lanes. Its worst path runs from the restart flag through the
comparison with the reference, the four prefix levels and the count of 26
slip flags into the slip count. zr_cpr uses zr_sincos and zr_derot from
``rtl/foe``, so its runs read ``zr_foe.f`` as well.

zr_dmap
~~~~~~~

The symbol index is counted in two 32-bit halves with a registered carry,
so the worst path is now the LLR product of a lane, from the registered
scale.

zr_mon
~~~~~~

zr_mon is synthesized whole, with ``zr_recip`` from ``rtl/common``. The
worst path is the LLR scale at the committed gain, which multiplies the SNR
sum by ``csr_mon_llr_gain`` from the port and selects between the two scales
on the commit marker. Between registers it is the last adder of the error
power tree into ``u_snr.err_acc_q``.

Full-size synthesis
-------------------

``make synth`` synthesizes the block at 52 lanes with the hierarchy of the
architecture's physical budget. Each distinct tile module is synthesized
once and timed alone, and its parent is synthesized with the tile as a black
box and timed against the tile's abstract, so the logic that grows with the
lane count is timed at 52 lanes. The runs of each unit are these:

======= ============== ===================================================
Unit    Parent run     Tiles entered as abstracts
======= ============== ===================================================
zr_csr  ``csr``        none
zr_fe   ``fe-top``     ``fe-dc``, ``fe-gain``, ``fe-skew``, ``fe-gs`` (the
                       lane and Gram-Schmidt modules, one per component or
                       polarization), ``fe-slot-smp``, ``fe-slot-tap``,
                       ``fe-slot-gs`` (the dual-path slots)
zr_tr   ``tr-top``     ``tr-ted``, ``tr-farrow``, ``tr-slot``
zr_win  ``win``        none
zr_mimo ``mimo-top``   ``mimo``
zr_err  ``err``        none
zr_upd  ``upd-top``    ``upd``, ``upd-reinit``
zr_foe  ``foe``        none
zr_cpr  ``cpr``        ``cpr-metric``, ``cpr-search``
zr_dmap ``dmap``       none
zr_mon  ``mon``        none
======= ============== ===================================================

The parent runs start with the smallest units, and a parent starts once its
tiles are timed. ``SYNTH_JOBS`` (3 by default) runs go at once, each
limited to ``SYNTH_MEMORY`` (6144 MB by default) and ``SYN_TIMEOUT``.
``syn/synth_table.py`` then prints one table. The cells of a unit are those
of its parent run with every black box replaced by the cells of its tile,
scaled by the ratio of the widest port of the instance to that port of the
tile (the 52 scored symbols of a metric instance against the one of the
tile). The slack of a unit is the worst of its parent run and its tiles. A
unit without a figure fails the table, and the block then has no cell count.

``make synth SYNTH_JOBS=2`` was run once on this release, on a machine
shared with other builds whose memory was full for most of the run, and it
gave no complete table. These runs finished at 52 lanes with the reference
table:

=============== =================== ========== ============ ===========
Run             Top                 Cells      Worst slack  Between
                                               (ps)         registers
                                                            (ps)
=============== =================== ========== ============ ===========
``csr``         zr_csr              9,028      660.6        957.6
``mimo``        zr_mimo_dot         115,786    664.4        923.2
``upd``         zr_upd_coef, 8      43,181     473.1        473.1
                update lanes
``upd-reinit``  zr_upd_reinit       71,990     422.6        422.6
``cpr-metric``  zr_cpr_metric       31,588     471.8        815.3
``dmap``        zr_dmap             379,702    291.5        291.5
``upd-top``     zr_upd, 84 taps     128,536    607.8        874.6
                and the Y reinit    of its own
                engine as
                abstracts
=============== =================== ========== ============ ===========

The other runs gave no figure:

* ``win`` was stopped by its 60-minute limit in ABC.
* ``cpr-search`` and ``mimo-top`` were killed by the out-of-memory killer of
  the machine while Yosys elaborated them, at 4.5 GB each, so ``cpr`` was
  not run either. ``mimo-top`` was killed again at 4.5 GB when it was run
  on its own, still in the slang front end, which took 479 MB for the same
  run at 4 lanes.
* ``dmap`` was killed the same way in its first attempt. Run again on its
  own, it took 45 minutes with a peak of 2.8 GB, and its worst path is the
  carry of the 64-bit symbol index (``count_q``), as at 4 lanes.
* ``upd-top`` was first refused by synthesis, because the window delay of
  zr_upd was written as arrays, which Yosys took for memories above the
  4,096-bit limit (the largest reported at 11,808 bits). The delay is now one
  wide register per component, and the run was repeated on its own.
* ``err`` was stopped by hand after 3 minutes, to leave its place to the
  parent runs of zr_mimo and zr_upd, and ``mon``, ``foe`` and every run of
  zr_fe and zr_tr were not started.

``make synth-table`` therefore fails, and the block has no cell count from
this release. Its row of zr_upd reads 3,827,645 cells (the parent, 84 taps
of 43,181 cells and the Y reinit engine) with a worst slack of 422.6 ps in
the Y reinit engine. The zr_upd_coef tile at 52 lanes holds eight update
lanes against four at 4 lanes, which takes its slot terms down to 473.1 ps.

In the 52-lane zr_upd the update-lane gather meets with wide margins: the
errors reach the input copies of the taps with 1570.9 ps, the sum enables
from ``err_sb`` with 1317.7 ps, the commit marker the slot windows with
1563.1 ps, and the slot windows the tap copies with 1958.9 ps. The worst
path is the readout of a tap from ``csr_tap_addr`` (607.8 ps). Synthesis of
the parent took 8 minutes with a peak of 3.0 GB.

Limits
------

The figures come before placement, with ideal wires and an ideal clock, so
they are optimistic. Routing and clock skew will take a share of every
slack above. A tile contains none of the logic its parent shares between
tiles, and its inputs are driven by a single buffer, where in the parent a
bus can fan out to every tile. ABC maps a path that is not the longest in
its call with no aim for margin, so slack above zero moves by about 100 ps
between runs of almost the same logic.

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
``tr-slot``     6,734    827.0      506.7    1146.5   20.5     11.4     0     Pass
``csr``         10,920   1484.5     389.2    932.1    41.3     14.7     0     Pass
``upd-coef``    25,396   3027.5     278.7    1246.2   69.1     33.5     0     Pass
=============== ======== ========== ======== ======== ======== ======== ===== ============

Every net of the passing runs is routed. ``fe-smp`` took 24 minutes,
``fe-tap`` 27 minutes and ``fe-gs`` 24 minutes, with at most 2.5 GB.

The other runs have no figures:

- ``csr`` passed on its fourth attempt, resumed at detailed routing. The
  first three were stopped by the kernel for lack of memory, at about 3 GB,
  when the machine as a whole ran out.
- ``upd-coef`` was stopped the same way in detailed routing, at 4.9 GB, and
  passed when it was run again.
- ``win`` was started and stopped during synthesis to leave memory to the
  other runs.
- ``dmap`` was stopped in placement to leave the machine to the regression,
  and ``cpr-metric`` and ``tr-farrow`` were not run.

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

``make pnr-reset-csr`` and ``make pnr-reset-upd-coef`` passed on the routed
netlists: all 68 control outputs of zr_csr and the 3 of the zr_upd tile are
known from the last reset cycle on. No other run with control outputs has
finished. The same testbench was run once by hand on the
synthesized netlist of zr_csr (``1_2_yosys.v``), where every output was
known from the last reset cycle on.

The top-level smoke test with the routed netlists of the units in place of
their RTL was not built.
