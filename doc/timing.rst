Synthesis and static timing
===========================

Each unit is synthesized for ASAP7 and timed at the slow corner against the
product clock of 480.77 MHz (2080 ps). The 52-lane block is several million
cells, so the everyday runs take the datapath units at 4 lanes
(``ZR_CFG_LANES=4``) with the reference tap table, which is the larger case
for the zr_mimo and zr_upd tiles. A unit that is too large for one run is
split into its repeated tile, which is synthesized and timed alone, and the
rest of the unit, which is synthesized with the tile as a black box and timed
against a timing abstract of the tile's netlist. The full-size run
(``make synth``) uses the same mechanism at 52 lanes.

Synthesis uses the synthesis step of the OpenROAD flow scripts. Yosys reads
the RTL with the slang front end, and ABC maps it to the RVT cells of the
slow corner. OpenSTA then times the mapped netlist with the slow-corner RVT
Liberty files (SS, 0.63 V, 100 C).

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

==================== ===================== =============================================
Run                  Top                   Contents
==================== ===================== =============================================
``mimo``             zr_mimo_dot           One output component of a lane, ``FILT_PAIR``
                                           0, ``IMAG`` 0
``mimo-top``         zr_mimo               The unit, zr_mimo_dot as abstracts
``mimo-select``      zr_mimo               The unit, zr_mimo_lane as a model of four
                                           tiles (``syn/block_model.py``)
``upd``              zr_upd_coef           One tap, ``BW`` and ``D`` of the widest tap
``upd-reinit``       zr_upd_reinit         The Y reinit engine
``upd-top``          zr_upd                The unit, zr_upd_coef and zr_upd_reinit as
                                           abstracts
``cpr``              zr_cpr                The unit, zr_cpr_metric,
                                           zr_cpr_search_group, zr_sincos and
                                           zr_derot as abstracts
``cpr-sincos``,      zr_sincos, zr_derot   The sine and cosine table and the
``cpr-derot``                              derotation of zr_cpr
``cpr-metric``       zr_cpr_metric         One scored symbol, ``MSYMS`` 1
``cpr-search``       zr_cpr_search         One polarization as zr_cpr sets it at
                                           ``SYN_LANES``, its groups as abstracts
``cpr-search-group`` zr_cpr_search_group   The window sum and phase decision of one
                                           group, ``SCORED`` 4, ``WIN_HALF`` 12
``cpr-unwrap``       zr_cpr_unwrap         The unwrap of the 52-lane product,
                                           ``GROUPS`` 13
``fe-top``,          zr_fe, zr_tr          The unit, its lane, slot, Farrow and
``tr-top``                                 detector modules as abstracts
``fe-dc`` ...        each module           The modules of zr_fe and zr_tr alone
``mon``              zr_mon                The unit, zr_mon_sing and zr_mon_snr as
                                           abstracts
``mon-sing``,        zr_mon_sing,          The singularity detector and the SNR,
``mon-snr``          zr_mon_snr            LLR scale and lock detectors
==================== ===================== =============================================

The variables below change a run.

====================== ==========================================================
Variable               Effect
====================== ==========================================================
``SYN_LANES``          Lane count (4)
``SYN_TAPS``           Tap table, ``ref`` (default), ``prod`` or ``test``, passed
                       as ``ZR_CFG_TAPS_REF``, ``ZR_CFG_TAPS_PROD`` or
                       ``ZR_CFG_TAPS_TEST``. The tile runs take their parameters
                       from the same table (``syn/lane_params.py``,
                       ``syn/coef_params.py``)
``SYN_DEFINES``        Further defines
``SYN_BUILD``          Output folder (``build/syn``)
``SYN_TIMEOUT``        Limit on one synthesis in seconds (3600)
``SYN_MEMORY``         Limit on the memory of Yosys and ABC in MB (8192)
``SYN_ABC_AREA``       Runs that ABC maps with the area script of the flow
``SYN_KEEP_<run>``     Modules that keep their own hierarchy
``SYN_STAGES_<run>``   Register name prefixes whose worst slack is printed
``SYN_ROM_BITS_<run>`` Size in bits above which Yosys refuses an array that it
                       takes for a memory (4,096)
====================== ==========================================================

Give each tap table and lane count its own folder, for example::

    make sta-mimo SYN_TAPS=prod SYN_BUILD=build/syn-prod
    make sta-upd SYN_LANES=8 SYN_BUILD=build/syn-l8

The synthesis runs under ``syn/watch.py``, which samples the memory of Yosys
and ABC every 10 s into ``memory.txt`` and stops the run when it goes past
``SYN_MEMORY`` or ``SYN_TIMEOUT``. A stopped run fails its target.
``sta-<run>`` fails when synthesis or timing fails, when a report is
missing, or when the worst setup slack is negative.

The area script of ABC takes a fraction of the time of the speed script on a
wide netlist, but gives other cells and slacks, so a figure taken with one
script cannot be compared with a figure of the other. ``config.txt`` records
the script of every run.

A module in ``SYN_KEEP_<run>`` is mapped by ABC alone, and OpenSTA times the
hierarchical netlist across its ports. ``syn/dedupe.py`` first maps
identical instances of a kept module onto one module.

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
from it into a register of the tile needs (the period less the input budget
and less the slack of that path) and the largest pin load of one of its
bits. The search for that path goes bit by bit in the order of the port
slack of the bits, because one search from every bit of a 10,400-bit bus
took 38 minutes. An output gets the delay from the clock through the tile's
registers to the port. A path from an input through the tile to an output
is written as a combinational delay. Ports that reach no register (the
reset) carry a load only.

A parent run lists its tiles in ``SYN_BLACKBOX_<run>`` and
``SYN_ABSTRACT_<run>`` (module and tile run), and synthesis leaves those
modules as black boxes. Slang elaborates the body of a black box all the
same, which took most of the memory of the 52-lane parents, so the modules
in ``SYN_STUB_<run>`` are read as stubs that ``syn/stub.py`` cuts from their
source after the last port declaration. ``syn/bbox_ports.py`` strips the
parameters of their instances and gives every set of port widths its own
cell type. Before timing, ``syn/abstract_lib.py`` writes a Liberty cell for
every type, with the widths of the instance and the figures of the tile by
port name. A parent target synthesizes its tiles first, unless you set
``SYN_REUSE_TILES=1`` to take the abstracts already in ``SYN_BUILD``.

An abstract gives every bit of a bus the worst figure of that bus, and every
parameter variant of a module the figures of the variant that was timed.
The output transition is fixed at 20 ps. ABC does not see the load of a
black box, so a net that drives many tiles is not buffered for it, and a
path into an abstract is pessimistic before placement.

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
every table also gives the worst slack between two registers.

Results at 4 lanes
------------------

Every figure below was taken at 4 lanes with the reference table by the
``sta-<run>`` target of its row. The RTL column gives the commit that was
synthesized where it is older than this release. No run has a failing
endpoint.

======= ================ ========== =========== =========== =======
Unit    Target           Cells      Worst slack Between     RTL
                                    (ps)        registers
                                                (ps)
======= ================ ========== =========== =========== =======
zr_csr  ``sta-csr``      8,994      667.5       920.4       5186b09
zr_fe   ``sta-fe``       1,502,590  143.7       143.7       a18293b
zr_tr   ``sta-tr``       907,167    418.0       489.0       current
zr_win  ``sta-win``      40,668     485.0       1235.0      current
zr_mimo ``sta-mimo-top`` 37,681     619.4       963.4       current
zr_err  ``sta-err``      71,727     385.7       385.7       d2082da
zr_upd  ``sta-upd-top``  68,482     631.1       857.0       ada3ac7
zr_foe  ``sta-foe``      169,433    318.6       352.7       3206ee3
zr_cpr  ``sta-cpr``      58,112     454.8       583.2       937c436
zr_dmap ``sta-dmap``     28,753     785.3       785.3       13fe1e8
zr_mon  ``sta-mon``      85,670     282.6       397.4       a4502ca
======= ================ ========== =========== =========== =======

Every unit meets 2,080 ps. The cells of zr_mimo, zr_upd and zr_cpr are those
of the parent without its tiles, and the cells of zr_fe and zr_tr count
every slot instance of their dual path. ``sta-upd-top`` was run on RTL whose
window delay was still written as arrays, with the registers and logic of
this release.

The ``sta-fe`` row keeps less than the 208 ps floor, but it predates the
current skew filter and Gram-Schmidt stage, whose paths are timed in the
tile and parent runs below, each with more than 208 ps. zr_fe as a whole
was not timed again on this release. zr_fe is synthesized with its lane and slot modules, and zr_tr with
its slot, detector and Farrow pair modules, as their own hierarchy
(``SYN_KEEP_fe``, ``SYN_KEEP_tr``). The 302 slot instances of zr_fe are
1,140,628 of its cells.

Tiles and parents
~~~~~~~~~~~~~~~~~

A parent row counts the cells, area and flip-flops of the parent without its
tiles. A blank cell has no figure.

======================== ======= ======= ======== ======= ========= ======== ==============
Target                   Cells   Area    Flops    Worst   Between   RTL      Synthesis
                                 (um2)            slack   registers
                                                  (ps)    (ps)
======================== ======= ======= ======== ======= ========= ======== ==============
``sta-fe-dc``                                     1274.4            4bb7ee7
``sta-fe-gain``                                   425.6             4bb7ee7
``sta-fe-skew``          39,327  4877.5  1,520    555.1   810.3     40b08c1  17 min
``sta-fe-gs``            62,626                   259.3   536.4     current
``sta-fe-slot-smp``                               1011.9            4bb7ee7
``sta-fe-slot-tap``                               547.9             4bb7ee7
``sta-fe-slot-gs``                                636.2             4bb7ee7
``sta-fe-top``           37,326                   210.8             4bb7ee7  3 min
``sta-tr-ted``           19,298                   794.7   794.7     2fa35e4  2 min
``sta-tr-farrow``        47,535                   558.9   558.9     current
``sta-tr-farrow-pair``   12,257                   745.5   745.5     current
``sta-tr-slot``          6,578                    560.2   896.2     2fa35e4  1 min
``sta-tr-top``           31,913                   456.8             current
``sta-win``              40,668  5876.9  7,303    485.0   1235.0    current  4 min, 305 MB
``sta-mimo``             115,786 14460.0 6,522    664.4   923.2     current  10 min, 799 MB
``sta-mimo-top``         37,681  7235.0  13,583   619.4   963.4     current
``sta-mimo-select``      2,826           2,751    617.0             current
``sta-upd``              23,568  2868.2  636      538.8   538.8     current
``sta-upd-reinit``       71,990  9242.9  4,443    met     422.6     current
``sta-upd-top``          68,482  12309.2 22,793   631.1   857.0     ada3ac7  12 min, 1.6 GB
``sta-err``              71,727                   385.7   385.7     d2082da  9 min, 712 MB
``sta-cpr-metric``       31,588  3647.6  1,055    471.8   815.3     937c436
``sta-cpr-search``       79,140  12563.7 13,022   662.1   662.1     937c436
``sta-cpr-unwrap``       13,977  1682.2  592      495.1   597.9     40b08c1  19 min
``sta-cpr``              58,112  7920.1  6,072    454.8   583.2     937c436  7 min
======================== ======= ======= ======== ======= ========= ======== ==============

The ``sta-cpr`` row and its tiles took the search of a polarization as one
tile. The search now contains one zr_cpr_search_group tile per group, which
``sta-cpr`` takes as abstracts of ``sta-cpr-search-group``. Neither
``sta-cpr`` nor ``sta-cpr-search-group`` was run at 4 lanes on the current
RTL.

The ``sta-win`` and zr_mimo rows were taken before zr_win_comp and
zr_mimo_group were split out of zr_win and zr_mimo_dot for layout. The
splits move logic into new modules without changing it, and these runs were
not made again after them.

Worst paths
~~~~~~~~~~~

====================== ============================================ ==================================
Target                 Worst path                                   Worst path between registers
====================== ============================================ ==================================
``sta-csr``            Event input ``mon_los`` into the carry of    Carry of the 64-bit input symbol
                       the high word of a 64-bit counter            index (``u_seq.u_in_idx``)
                       (``u_mon.g_count[1].u_count.high_q``)
``sta-fe``             Switch flag ``fe_qhit_s5`` through the
                       switch offset and the coefficient selection
                       into ``g_lane[0].u_skew.prod_s6``
``sta-fe-skew``        ``skew_g_s4[1]`` into ``prod_s6[3]``         ``g_s5[0]`` into ``prod_s6[1]``
``sta-fe-gs``          Input ``gs_target_s13`` into ``inc_gi_q``
``sta-fe-top``         ``fe_qoff_q[6]`` into the clear input
                       ``gs_clr_s12`` of ``u_gs_x``
``sta-tr``             ``fe_dual_yq[121]`` into ``prod_s5`` of a
                       dual-path slot
``sta-tr-top``         ``u_coef.sq_c2`` into ``u_coef.cubic_c3``
``sta-tr-farrow``      Weight register into the products
``sta-tr-farrow-pair`` Window register into the products
``sta-win``            ``tr_sb[8]`` into ``win_alt_xi[315]``
``sta-mimo``           ``dot_taps[1]`` into
                       ``g_level[0].g_node[3].g_reg.value_q[26]``
``sta-mimo-top``       ``win_lane_xi[0]`` into
                       ``g_lane[0].u_lane.u_dot_xi/dot_xi[0]``
``sta-upd``            ``s4_leak[2]`` into ``tap_im[14]``
``sta-upd-reinit``                                                  ``q_re[4]`` into ``q_rr[30]``, a
                                                                    16 x 16 multiply
``sta-upd-top``        ``csr_tap_addr[3]`` into
                       ``upd_tap_rdata[14]``
``sta-err``            Shift setting ``u_amp_y.s5_shift`` through
                       the shifted error and the saturation into
                       ``u_amp_x.alpha``
``sta-foe``            ``mimo_xi[42]`` through the first squaring   Smoothing of the frequency
                       into ``u_est.ab_q``                          estimate, from and back into
                                                                    ``u_est.freq_q``
``sta-cpr-metric``     ``metric_im[5]`` into ``rot_re_q``
``sta-cpr-search``     ``metric_q`` into ``phase_q[0][0]``
``sta-cpr-unwrap``     ``slip_q[2]`` into ``unwrap_slip_cnt[3]``    Restart flag ``head_q[0]`` through
                                                                    the reference comparison and four
                                                                    prefix levels into the slip flags
``sta-cpr``            ``foe_xi[0]`` into
                       ``g_pol[0].u_metric/metric_re[0]``
``sta-dmap``           LLR product of a lane, from the registered
                       scale
``sta-mon``            SNR sum times ``csr_mon_llr_gain`` from the  Last adder of the error power tree
                       port and the selection of the committed      into ``u_snr.err_acc_q``
                       scale on the commit marker
====================== ============================================ ==================================

Synthesis may name the tap register of zr_upd_coef after the output it
drives, so ``h_re`` and ``h_im`` can appear as ``tap_re`` and ``tap_im``. In
zr_err the next paths after the worst are the moment sum of the Y loop and
the power of a slot, within 3 ps of it. zr_cpr uses zr_sincos and zr_derot
from ``rtl/foe``, so its runs read ``zr_foe.f`` as well.

zr_fe and zr_tr
~~~~~~~~~~~~~~~

zr_fe_gs takes its shift at stage 12 (``gs_shift_s12``) and registers the
shift and the rounding half itself, so the input budget of the tile no
longer falls on the shift. ``sta-fe-gs`` now keeps 259.3 ps, and its worst
path starts at the input ``gs_target_s13``. It was run on a working copy
whose RTL is identical to this release. ``sta-fe-top`` was not run again,
because it needs the abstracts of all seven zr_fe tiles, so its row and path
are those of the earlier RTL. In that run the skew outputs reached the
Gram-Schmidt tiles with 510.8 ps. In ``sta-fe-skew`` the worst path starts
at the look-ahead sample input with its budget of 416 ps, which in zr_fe
comes straight from the gain register of the lane.

zr_tr_coef computes the cube and the subtraction of mu in one stage, so the
weights (``coef_c5``) are ready a cycle earlier. zr_tr_farrow is a wrapper
around zr_tr_farrow_pair tiles. Each pair computes two output samples from
its own copies of the window and the weights. The copies add 72 flip-flops
per pair, about 15,000 in zr_tr at 52 lanes. In ``sta-tr-top`` the weights
reach the Farrow blocks with 1923.5 ps of slack.

The timing loop registers its proportional and integral terms for both
gears at stage 9, together with the lock input ``mon_tim_lock``, and
selects between them after the registers, so the lock input drives only a
flop. The loop is no longer on the worst path of ``sta-tr`` (418.0 ps) or
``sta-tr-top`` (456.8 ps). The path from the detector tile into
``u_loop.tr_prop_geared_s9`` keeps 533.6 ps.

zr_win
~~~~~~

The lane windows add a register of ``L x 21`` samples per component and its
multiplexer, 3,985 flip-flops at 4 lanes. The worst path into a lane window
keeps 906.8 ps from ``tr_sb[8]``. The worst path of the unit runs from the
sideband through the slot multiplexer of the alternate stream and the
4-lane pass-through of beat ``b + 2`` to ``win_alt_*``. Below five lanes
that element passes from ``tr_*`` through the valid gate without a
register, so 4 lanes is a test configuration of zr_win, and ``make pnr``
takes zr_win at 8 lanes.

zr_mimo
~~~~~~~

The tile is one output component of a lane, zr_mimo_dot with ``FILT_PAIR`` 0
and ``IMAG`` 0, and a lane contains four of them. It has three stages
(doc/units/zr_mimo.rst). The product table was not run on this tile.

===== ========================================================== ==========
Stage Logic                                                      Slack
===== ========================================================== ==========
1     Partial products of three sample bits, from the inputs     664.4 ps
2     Twelve levels of 3:2 compressors                           923.2 ps
3     Two levels, carry-propagate adder, rounding, saturation    955.2 ps
===== ========================================================== ==========

The first stage keeps 31.9 % of the period. ``sta-mimo-top`` contains the
shared and lane distribution registers and the sideband, with its 16 tiles
as abstracts, and takes the lane windows of zr_win straight to the tiles.
Each lane window input drives the four tiles of its lane, so the first tile
stage loses 52 ps to that load (671.6 ps from the sample inputs of the tile
alone). The slack out of the tiles is 1566.0 ps. ``sta-mimo-select`` times
the same inputs against the lane model of ``syn/block_model.py``, a setup of
992.4 ps and 16.41 fF on every sample input, and its cells and flip-flops
are those outside the lanes.

The products of the first stage now sit in the tap groups of zr_mimo_dot
(zr_mimo_group), so ``SYN_STAGES_mimo`` names the first stage by the prefix
``g_group[``. ``sta-mimo`` was not run with that prefix, and the stage
slacks above come from the tile before the split.

zr_upd
~~~~~~

The tile is one tap, zr_upd_coef with ``SPIKE`` 0 and the ``BW`` and ``D`` of
the widest tap of the tap table (``syn/coef_params.py``), which is ``BW`` 15
and ``D`` 0 with the reference table. A filter slice contains 21 of them.

===== ================================================== ==========
Stage Logic                                              Slack
===== ================================================== ==========
1     Copies of the inputs, from the input ports         1643.6 ps
2     Slot terms ``e conj(r)``                           563.9 ps
3     Slot sums of both setting copies                   667.1 ps
4     Scaled add with the rounding half, saturation      587.2 ps
5     Tap rounding, leakage, saturation, tap register    538.8 ps
===== ================================================== ==========

``sta-upd-top`` takes its 84 taps as abstracts of ``sta-upd`` and the Y
reinit engine as an abstract of ``sta-upd-reinit``. It times what the tile
leaves out, listed below. Each error bit drives the copies of 42 taps, and
each bit of a slot window the copies of the 42 taps of two filters.

======================================== ======================== ===========
Path in ``sta-upd-top``                  Start point              Worst slack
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

zr_cpr
~~~~~~

The ``sta-cpr`` row mapped the unwrap, the derotation and the data delay,
and timed them against abstracts of the metric and the search of both
polarizations. ``sta-cpr`` now takes zr_sincos and zr_derot as abstracts as
well. The metric tile scores one symbol, so its abstract serves the four
scored symbols of a polarization by port name. The worst path runs from the
``foe_*`` port into the metric tile, whose abstract gives every bit its
worst figure.

================================ ============================ ===========
Path in ``sta-cpr``              Start point                  Worst slack
================================ ============================ ===========
Into the metric                  ``foe_xi[0]``                454.8 ps
Metric into the search           ``u_metric/metric_dist``     1011.1 ps
Out of the search                ``u_search/search_phase``    1562.1 ps
================================ ============================ ===========

The unwrap registers the 26 slip flags of the beat (``slip_q``) and forms
the count and the last group that slipped from that register, in the cycle
in which zr_cpr takes them. Its unwrapped phase leaves from ``theta_q``,
which zr_cpr reads without a register of its own. The worst path of the
unwrap tile, the count of the flags into ``unwrap_slip_cnt``, is longer than
in the block because of the output budget of 416 ps, where in the block the
count goes straight into a register of zr_cpr.

Full-size synthesis
-------------------

``make synth`` synthesizes the block at 52 lanes with the hierarchy of the
architecture's physical budget. Each distinct tile module is synthesized
once and timed alone. Its parent is synthesized with the tile as a black box
and timed against the tile's abstract, so the logic that grows with the lane
count is timed at 52 lanes. A module in ``SYN_KEEP_<run>`` keeps its own
hierarchy inside the parent run instead, and its identical instances are
mapped once.

======= ============== ========================================================
Unit    Parent run     Tiles
======= ============== ========================================================
zr_csr  ``csr``        None
zr_fe   ``fe-top``     ``fe-dc``, ``fe-gain``, ``fe-skew``, ``fe-gs`` (the lane
                       and Gram-Schmidt modules), ``fe-slot-smp``,
                       ``fe-slot-tap``, ``fe-slot-gs`` (the dual-path slots)
zr_tr   ``tr-top``     ``tr-ted``, ``tr-farrow``, ``tr-slot``
zr_win  ``win``        zr_win_pick (416 instances) and zr_win_lane (208), kept
zr_mimo ``mimo-top``   ``mimo``
zr_err  ``err``        None
zr_upd  ``upd-top``    ``upd``, ``upd-reinit``
zr_foe  ``foe``        zr_foe_est, zr_derot (104) and zr_sincos (52), kept
zr_cpr  ``cpr``        ``cpr-metric`` (one per polarization, scaled to 52
                       symbols), ``cpr-search-group`` (26), ``cpr-sincos``
                       (zr_sincos), ``cpr-derot`` (zr_derot)
zr_dmap ``dmap``       None
zr_mon  ``mon``        ``mon-sing`` (zr_mon_sing), ``mon-snr`` (zr_mon_snr)
======= ============== ========================================================

The zr_cpr parent contains the two group-sum lines of the search, the
unwrap and the data delay. zr_mon_los and zr_mon_tim are synthesized inside
the zr_mon parent. A zr_win_pick instance replaces one sample of the
alternate stream by its dual-path slot, and a zr_win_lane instance holds the
window register of one lane and component.

The runs go one at a time (``SYNTH_JOBS``, 1 by default), each limited to
``SYNTH_MEMORY`` (6,000 MB by default) and ``SYN_TIMEOUT`` (60 minutes).
Every run maps with the area script (``SYNTH_ABC_AREA``). A parent starts
once its tiles are timed. ``syn/synth_table.py`` then prints one table. The
cells of a unit are those of its parent run with every black box replaced by
the cells of its tile times its instances, and the tile is scaled by the
ratio of the widest port of the instance to that port of the tile (the 52
scored symbols of a metric instance against the one of the tile). A kept
module is counted once per instance, as in the hierarchy total of Yosys. The
slack of a unit is the worst of its parent run and its tiles. A unit without
a 52-lane figure is shown as missing, and the block then has no cell count.

You can take the runs of a unit from another folder with ``SYNTH_FROM``,
which ``synth-table`` searches after ``SYNTH_BUILD``, for example::

    make synth-table SYNTH_FROM=build/synth-fe

Results at 52 lanes
~~~~~~~~~~~~~~~~~~~

Every run below was made with ``make synth SYNTH_RUNS=<run>
SYNTH_MEMORY=6000`` and the reference table, with the area script, one at a
time on a machine shared with other builds (load average 15 to 22 on 8
cores). The synthesis column gives the time of Yosys and ABC under
``syn/watch.py`` and the largest memory sample where it was recorded.

=============== ======== =========== ========================= ==================
Run             Cells    Worst slack Target                    Synthesis
                         (ps)
=============== ======== =========== ========================= ==================
``csr``         10,897   989.7       ``sta-csr``               1 min, 348 MB
``win``         639,063  685.7       ``sta-win``               3 min, 1.8 GB
``err``         186,641  768.2       ``sta-err``               19 min, 3.9 GB
``fe-dc``       24,056   1191.0      ``sta-fe-dc``             4 min, 0.6 GB
``fe-gain``     250,601  706.1       ``sta-fe-gain``           18 min, 3.1 GB
``fe-slot-smp`` 3,902    1080.5      ``sta-fe-slot-smp``       70 s
``fe-slot-tap`` 11,068   860.9       ``sta-fe-slot-tap``       80 s
``fe-slot-gs``  7,295    803.9       ``sta-fe-slot-gs``        40 s
``tr-slot``     12,709   800.4       ``sta-tr-slot``           90 s
``fe-gs``       Stopped              ``sta-fe-gs``             30 min, 6,448 MB
``tr-ted``      Stopped              ``sta-tr-ted``            7 min, 6,305 MB
``tr-farrow``   Stopped              ``sta-tr-farrow``         18 min, 6,058 MB
``dmap``        Stopped              ``sta-dmap``              12 min, 6,308 MB
=============== ======== =========== ========================= ==================

Every run that finished met 2,080 ps. The ``csr`` figure now comes from the
area script, like every other run of ``make synth``. The earlier figure of
8,857 cells was taken without it. The four stopped runs went past the limit
of 6,000 MB in ABC. None of their top modules contains a module that could
be cut out as a tile of its own.

The other runs have no 52-lane figure in this release:

- The memory-bit limits of ``fe-skew`` and ``tr-top`` were raised
  (``SYN_ROM_BITS_fe-skew``, ``SYN_ROM_BITS_tr-top``), but the runs were not
  made again for lack of time.
- ``fe-top`` and ``tr-top`` were not run, because some of their tiles have
  no figure.
- ``foe``, ``mon`` and its tiles, ``cpr`` and its tiles, ``mimo``,
  ``mimo-top``, ``upd``, ``upd-reinit`` and ``upd-top`` were not run for
  lack of time.

In zr_win the worst path runs from the sideband (``tr_sb[8]``) through the
slot decision of the alternate stream and the lane select into a lane window
register (``g_comp[0].g_lane[48].u_lane``). Yosys mapped 415 of the 416
zr_win_pick instances and 207 of the 208 zr_win_lane instances onto the
first of each (``syn/dedupe.py``).

``make synth-table`` gives the table below from these runs.

======= ========== =========== ================================================
Unit    Cells      Worst slack Runs
                   (ps)
======= ========== =========== ================================================
zr_csr  10,897     989.7       ``csr``
zr_fe   missing    missing     ``fe-gs`` stopped, ``fe-skew`` and ``fe-top``
                               not run
zr_tr   missing    missing     ``tr-ted`` and ``tr-farrow`` stopped,
                               ``tr-top`` not run
zr_win  639,063    685.7       ``win``
zr_mimo missing    missing     Not run
zr_err  186,641    768.2       ``err``
zr_upd  missing    missing     Not run
zr_foe  missing    missing     Not run
zr_cpr  missing    missing     Not run
zr_dmap missing    missing     ``dmap`` stopped
zr_mon  missing    missing     Not run
block   missing
======= ========== =========== ================================================

zr_csr, zr_win and zr_err sum to 836,601 cells, so the block has no cell
count in this release. You can add the 52-lane runs of the other units to
the table with ``SYNTH_FROM``.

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

``make pnr`` places and routes each unit with the OpenROAD flow scripts on
ASAP7. A unit that is too large for one run is laid out as its tiles, each a
module of the unit laid out alone with the parameters its parent sets, and
as the rest of the unit, which is laid out with those modules as black
boxes placed from the abstracts of the routed tiles. Every run uses the
same design configuration (``syn/pnr/config.mk``) and the same constraints
(``syn/pnr/constraints.sdc``). The run fills in the top module, the file
list, the lane count, the parameters and the defines from the synthesis run
of the same unit or tile. A run must stay under about 40,000 cells, so that
it routes in about an hour on two cores.

Synthesis in these runs is the flow's own (slang front end, ``-noabc``). It
is followed by floorplan at 40 % utilization, placement at a density of
0.60, clock tree synthesis with hold repair, global and detailed routing,
and extraction. The flow optimizes at the slow corner (SS, 0.63 V, 100 C)
and repairs hold across both corners. The fast corner is FF, 0.77 V, 25 C.

Running the layout
------------------

The targets are not part of the regression and need the same tools as
synthesis. Detailed routing of 25,000 cells took up to 5 GB, so run one
layout at a time on a shared machine.

========================== =====================================================
Target                     Action
========================== =====================================================
``pnr-synth-<run>``        Synthesize one run with the flow alone and print its
                           cell count
``pnr-<run>``              Lay out one run into ``build/pnr/<run>``, check it
                           and print its line
``pnr``                    Lay out every run under the budget, the tiles
                           first, then their abstracts and the rest of each
                           unit, carry on past a failure, and print one line
                           per run
``pnr-summary``            Print the lines of runs that are already laid out
``pnr-check-<run>``        Time a routed run again at both corners
``pnr-abstract-<run>``     Write the LEF and the Liberty models (both corners)
                           of a routed tile for its parent
``pnr-reset-<run>``        Simulate the routed netlist out of reset
``pnr-reset``              Simulate every routed netlist out of reset
``pnr-smoke``              Run the top-level smoke and lockstep tests with
                           routed netlists in place of their RTL
========================== =====================================================

``PNR_CORES`` sets the threads of one run (2 by default), ``PNR_TIMEOUT``
the limit in seconds (14,400) and ``PNR_MEMORY`` the memory limit in MB
(6,144). ``syn/watch.py`` enforces both limits, as in synthesis.
``SYN_TAPS`` selects the tap table as in synthesis and is ``ref`` by default.
Check the cell count of a new run with ``make pnr-synth-<run>`` first. The
layout can then go on from its synthesis with ``PNR_RESUME=1``, which also
starts a stopped run again after its last finished step.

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

A missing report, a line of ``6_check.rpt`` that cannot be read, or a corner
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
from 8 lanes on. Every other unit, and zr_win, which is over the budget
whole at 8 lanes, is split into tiles and the rest of the unit. A tile is a
module of the unit, synthesized from the unit's own file list with the tile
as the top and with the parameters that the parent sets. The tiles of
zr_mon, zr_foe, zr_mimo, zr_cpr and zr_win were split out of larger modules
without a change of the logic.

=================== ======================================== ========================================
Run                 Laid out                                 Left out of the run
=================== ======================================== ========================================
``csr``             zr_csr whole, 4 lanes                    Nothing
``win``             zr_win whole, 8 lanes                    Nothing
``dmap``            zr_dmap whole, 4 lanes                   Nothing
``win-comp``        zr_win_comp, the window of one sample    The other three components and the rest
                    component, 8 lanes                       of zr_win
``upd-coef``        zr_upd_coef, one tap of a coefficient    The rest of zr_upd: the other taps, the
                    slice, ``BW`` 15, ``D`` 0, ``SPIKE`` 0   window delay, the alternate-window
                    (widest tap of the reference table),     selection, the update-lane gather and the
                    4 lanes                                  Y reinit engine
``cpr-metric``      zr_cpr_metric with ``MSYMS`` 1, the      The other scored symbols, the search, the
                    metric of one symbol                     unwrap, the derotation and the data delay
``cpr-sum``         zr_cpr_search_sum, the window sums of    The other three blocks of the search and
                    eight test phases (``SCORED`` 4,         the rest of zr_cpr
                    ``WIN_HALF`` 12, ``TESTS`` 8)
``mimo-group``      zr_mimo_group with ``FILT_PAIR`` 0,      The other six groups of the component,
                    ``IMAG`` 0, ``GROUP`` 0: six taps, their the rest of its adder tree and the rest
                    products and the first 3:2 level         of zr_mimo
``fe-smp``          zr_fe_dual_smp, one sample slot of the   The main path of zr_fe (DC, gain, skew
                    dual path                                and Gram-Schmidt), the other slots and
                                                             the rest of the dual path
``fe-tap``          zr_fe_dual_tap, one skew-filter slot     As for ``fe-smp``
``fe-gs``           zr_fe_dual_gs, one Gram-Schmidt slot     As for ``fe-smp``
``tr-slot``         zr_tr_dual_slot, one interpolator slot   The Farrow filters, the Gardner detector,
                    of the dual path                         the coefficients, the PI loop and the
                                                             other slots
``tr-farrow-pair``  zr_tr_farrow_pair, two output samples    The other pairs and the rest of zr_tr
                    of a Farrow filter with their own        as for ``tr-slot``
                    window and weight copies
``tr-ted``          zr_tr_ted, the Gardner detector          The rest of zr_tr
``err-amp``         zr_err_amp, the amplitude loop of one    The loop of the other polarization and
                    polarization                             the error slots of zr_err
``foe-derot``       zr_derot, the derotation of one symbol   The other seven derotators at 4 lanes,
                                                             the estimator, the NCO and the delay
``foe-nco``         zr_foe_nco, the NCO with its sine and    The estimator, the derotators and the
                    cosine table                             delay of zr_foe
``foe-est-smp``     zr_foe_est_smp, the fourth power of one  The other seven samples and the rest of
                    sample                                   zr_foe
``foe-est-pair``    zr_foe_est_pair, the phase step of one   The other five pairs and the rest of
                    symbol pair                              zr_foe
``foe-cordic``      zr_cordic, the CORDIC of the estimator   The rest of zr_foe
``mon-sing-lane``   zr_mon_sing_lane, the singularity        The other three lanes and the rest of
                    detector of one lane                     zr_mon
``mon-snr``         zr_mon_snr, the SNR, LLR scale and lock  The other detectors and the settings of
                    detectors, 4 lanes                       zr_mon
=================== ======================================== ========================================

The rest of a unit is laid out at 4 lanes (zr_win at 8) with its tile
modules as black boxes. ``PNR_TILES_<run>`` lists them as module and tile
run, and each black box is placed as a macro from the abstract that
``make pnr-abstract-<tile>`` writes of the routed tile (a LEF view and a
Liberty model at each corner). A rest-of-unit run stops at its start when an
abstract is missing. ``mimo-dot`` and ``cpr-search`` are parents of their
own tiles and tiles of ``mimo-top`` and ``cpr-top``, so ``make pnr`` lays
them out ahead of those and writes their abstracts right after.

=============== ================================================ ========================
Run             Top and black boxes                              Cells without the black
                                                                 boxes
=============== ================================================ ========================
``mon-top``     zr_mon, 4 x zr_mon_sing_lane and zr_mon_snr      18,568
``foe-top``     zr_foe, 8 x zr_foe_est_smp, 6 x zr_foe_est_pair, 6,709
                zr_cordic, zr_foe_nco and 8 x zr_derot
``err-top``     zr_err, zr_err_amp                               61,155
``win-top``     zr_win at 8 lanes, 4 x zr_win_comp               487
``mimo-dot``    zr_mimo_dot, 7 x zr_mimo_group                   24,333
``mimo-top``    zr_mimo, 16 x zr_mimo_dot                        37,681
``upd-top``     zr_upd, zr_upd_coef and zr_upd_reinit            68,482 (``sta-upd-top``)
``cpr-search``  zr_cpr_search, 4 x zr_cpr_search_sum             19,386
``cpr-top``     zr_cpr, zr_cpr_metric, zr_cpr_search and 8 x     9,192
                zr_derot
``fe-top``      zr_fe, the three slot modules of the dual        361,962 (``sta-fe`` less
                path                                             its slots)
``tr-top``      zr_tr, zr_tr_dual_slot, zr_tr_farrow_pair and    31,059
                zr_tr_ted
=============== ================================================ ========================

The counts of ``mon-top``, ``foe-top``, ``win-top``, ``mimo-dot``,
``mimo-top``, ``cpr-search``, ``cpr-top`` and ``tr-top`` come from the
report of Yosys in ``make pnr-synth-<run>``, because the flow refused the
netlists of these parents. The slang front end writes the parameters of
every black-box instance into the netlist, and the Verilog reader of OpenSTA
rejects them (STA-0171). These parents cannot be laid out until that is
solved.

``make pnr`` leaves the runs in ``PNR_OVER`` to their own targets, because
their detailed routing needs more memory than the machine has. These are
``win`` (whole, 8 lanes), ``err-top`` (61,155 cells), ``upd-top`` (68,482)
and ``fe-top`` (361,962).

The cell counts of the tiles decide which tiles fit the budget. They come
from ``make pnr-synth-<run>``, except that of ``cpr-metric``
(``sta-cpr-metric``). ``win-comp`` is counted at 8 lanes.

=================== ========== ========================
Run                 Cells      Instances in the parent
=================== ========== ========================
``err-amp``         4,067      2
``foe-derot``       5,752      8
``foe-nco``         7,205      1
``mon-sing-lane``   7,926      4
``foe-est-pair``    7,941      6
``foe-est-smp``     8,663      8
``tr-farrow-pair``  12,257
``foe-cordic``      13,257     1
``cpr-sum``         14,794     4 per search
``mimo-group``      16,041     7 per zr_mimo_dot
``tr-ted``          19,298
``win-comp``        19,903     4
``cpr-metric``      31,588
``mon-snr``         39,976     1
=================== ========== ========================

Every tile fits, ``mon-snr`` at the limit. The earlier layout runs of
zr_mon_sing (44,703 cells), zr_foe_est (121,141) and zr_tr_farrow (46,980)
were over the budget and are replaced by the tiles above. The Y reinit
engine of zr_upd (zr_upd_reinit, 71,990 cells in ``sta-upd-reinit``) has no
run, so ``upd-top`` has no abstract of it. zr_mon_los (408 cells) and
zr_mon_tim (1,985 cells) stay in ``mon-top``.

A black box has one set of ports and one timing model, so a single tile run
cannot stand for instances with other parameters. The known cases are
these:

- ``cpr-metric`` is laid out with ``MSYMS`` 1, but zr_cpr instantiates
  zr_cpr_metric with ``MSYMS`` 4 at 4 lanes, so ``cpr-top`` cannot link
  it.
- zr_upd instantiates zr_upd_coef with the ``BW``, ``D`` and ``SPIKE`` of
  each tap, and a zr_mimo lane instantiates four variants of zr_mimo_dot.
- With the reference table every zr_mimo_group has the same ports and
  logic, except that the groups of ``IMAG`` 1 subtract no product. With the
  product table the groups differ in port widths, so ``mimo-group`` stands
  for the reference table only.

The split of zr_foe_est and zr_mon_sing moved ``est_freq``,
``mon_sing_req`` and ``mon_sing_hold`` into the parents ``foe-top`` and
``mon-top``, which have no reset check. zr_foe_est_smp has two
combinational outputs, the fourth power into the pair selection of zr_foe,
which must be timed in ``foe-top`` with the Liberty model of the tile.

Layout results
--------------

Each row comes from the ``pnr-<run>`` target named in it, with the
reference table, on a machine shared with other builds. Cells exclude fill
and tap cells, and slacks are in picoseconds. The RTL column gives the
commit that was laid out. The zr_fe and zr_tr slots and zr_upd_coef have the
same RTL in this release, while zr_csr has gained the gear registers since
its run. ``foe-est-pair`` and ``foe-est-smp`` were laid out from the RTL of
this release.

================== ======== ========== ======== ======== ======== ======== ===== ======== ========
Run                Cells    Area (um2) Setup WC Setup BC Hold WC  Hold BC  DRC   RTL      Result
================== ======== ========== ======== ======== ======== ======== ===== ======== ========
``fe-smp``         1,644    195.6      899.0    1383.8   5.3      9.5      0     9a9b39f  Pass
``fe-tap``         6,001    744.4      498.2    1135.9   23.1     11.9     0     9a9b39f  Pass
``fe-gs``          4,389    531.0      539.3    1137.7   6.9      13.2     0     d7b6d95  Pass
``tr-slot``        6,734    827.0      506.7    1146.5   20.5     11.4     0     e70d07a  Pass
``csr``            10,920   1484.5     389.2    932.1    41.3     14.7     0     d7b6d95  Pass
``upd-coef``       25,396   3027.5     278.7    1246.2   69.1     33.5     0     0079e06  Pass
``err-amp``        4,301    529.9      381.8    1103.4   10.3     5.8      0     0da4d9a  Pass
``foe-derot``      5,708    696.4      538.2    1148.9   3.0      4.4      0     841f7be  Pass
``foe-nco``        6,745    762.2      960.4    1374.8   39.1     15.5     0     d33db1a  Pass
``foe-est-pair``   7,852    964.4      313.8    1049.7   34.0     9.1      0     current  Pass
``foe-est-smp``    8,433    1018.8     176.3    961.8    40.8     18.3     0     current  Pass
``mon-sing-lane``  7,842    974.7      326.1    1031.4   51.8     24.8     0     current  Pass
================== ======== ========== ======== ======== ======== ======== ===== ======== ========

Every net of the passing runs is routed (7,886 of 7,886 in
``foe-est-pair``, 8,427 of 8,427 in ``foe-est-smp``). The runs below give the time and memory of a layout. The
budget of 40,000 cells per run assumes far less memory per cell than
detailed routing took, so a run of that size needs most of the machine to
itself.

=============== ================================ ========== =========== ============
Run             Step                             Wall time  Peak memory Load average
                                                                        (8 cores)
=============== ================================ ========== =========== ============
``csr``         Detailed routing, 9,000 cells               3 GB
``upd-coef``    Detailed routing, 25,000 cells              4.9 GB
``err-amp``     Detailed routing                 86 min     1.9 GB      About 40
``foe-derot``   Synthesis to the end             22 min     2.2 GB      About 25
``dmap``        Up to the kill in detailed       6,181 s    6.3 GB
                routing at 20 %
=============== ================================ ========== =========== ============

``make pnr-abstract-err-amp`` and ``make pnr-abstract-foe-derot`` wrote the
LEF view and the Liberty models of both corners of their routed tiles. No
rest-of-unit run was made, so the placement of tile abstracts as macros and
the power grid over them are untested.

The other runs have no passing figure.

=================== ================================================================
Run                 Reason
=================== ================================================================
``dmap``            Fail. Detailed routing was killed by the kernel for lack of
                    memory at 20 % (6.3 GB peak, after 6,181 s), the third time
                    on a machine shared with other builds.
``win``             Not run, over the budget whole at 8 lanes (``PNR_OVER``).
``win-comp``        Not run.
``cpr-metric``      No result in this release. ``cpr-top`` cannot link it (see
                    above).
``cpr-sum``         Not run.
``mimo-group``      Not run.
``tr-farrow-pair``  Not run.
``tr-ted``          Not run.
``foe-cordic``      Not run.
``mon-snr``         Not run.
``mon-top``         No result. Its tile ``mon-snr`` has no layout. A trial with
                    a stand-in abstract of ``mon-snr`` taken after clock tree
                    synthesis placed the five macros and the power grid and
                    ended clock tree synthesis with -503 ps of hold slack at
                    ``u_sing.vld_pipe_q[0]``, which hold repair could not
                    remove. Its figures are not valid.
``foe-top``         Not run, as for ``mon-top``.
``err-top``         Not run, over the budget with 61,155 cells (``PNR_OVER``).
``win-top``         Not run, as for ``mon-top``.
``mimo-dot``        Not run, as for ``mon-top``.
``mimo-top``        Not run, as for ``mon-top``.
``upd-top``         Not run, over the budget with 68,482 cells (``PNR_OVER``).
``cpr-search``      Not run, as for ``mon-top``.
``cpr-top``         Not run, as for ``mon-top``.
``fe-top``          Not run, over the budget with 361,962 cells (``PNR_OVER``).
``tr-top``          Not run, as for ``mon-top``.
=================== ================================================================

Tiles for a parent
------------------

A tile is laid out with the block power grid of the platform, with its
supply pins on M5 and its routing up to M5, so that its parent can route and
lay its M6 power straps over it (``syn/pnr/pdn_parent.tcl``). Before a
parent is synthesized, ``syn/pnr/blackbox.tcl`` removes the parameters of
every black-box instance, because OpenSTA does not read an instance
parameter list. ``make pnr-synth-<run>`` of a parent stops at the Yosys
netlist until the abstracts of its tiles exist. ``PNR_STAGE`` stops a layout
after a named flow step, and ``ABSTRACT_SOURCE`` writes an abstract from an
earlier step than the routed one.

Only ``mon-sing-lane`` has been laid out with these settings. The other
passing tiles in the table above were routed up to M7 without supply pins,
so they must be laid out again before a parent can take their abstracts.
No rest-of-unit run has a figure.

Reset check
-----------

``pnr-reset-<run>`` builds the routed netlist (``6_final.v``) with the
PDK's RVT cell models in Icarus. Every flop starts at X. The testbench holds
every input but the clock at zero with the reset asserted for 8 cycles,
releases it and runs 8 more cycles, and from the last reset cycle on it
fails on any X in the control outputs of the run. The control outputs are
listed in ``PNR_CONTROL_<run>`` in ``mk/pnr.mk``.

=============== =========================================== ===============================
Run             Control outputs                             Result
=============== =========================================== ===============================
``csr``         Every output of zr_csr                      Pass, all 68 known from the
                                                            last reset cycle on
``win``         ``win_sb``                                  Not run, no routed netlist
``dmap``        ``fec_vld``, ``fec_idx``, ``dmap_sb``       Not run, no routed netlist
``upd-coef``    ``tap_re``, ``tap_im``, ``sat``             Pass, all 3 known from the last
                                                            reset cycle on
``err-amp``     ``amp_offset``                              Pass on the netlist of this
                                                            release, known from the last
                                                            reset cycle on
``foe-cordic``  ``cordic_out_vld``, ``cordic_out_tag``      Not run, no routed netlist
``mon-snr``     ``mon_llr_scale``, ``mon_llr_scale_cmt``,   Not run, no routed netlist
                ``mon_blk_slips``, ``mon_snr_stb``,
                ``mon_eq_lock``, ``mon_car_lock``
=============== =========================================== ===============================

The same testbench also passed on the synthesized netlist of zr_csr
(``1_2_yosys.v``). The metric, search, dot-product, slot, Farrow pair,
detector, derotator and NCO tiles and the lane, sample and pair tiles of
zr_mon and zr_foe have data outputs only and no reset check. A rest-of-unit
netlist contains its tiles as macros, so it has no reset check either.

Netlist smoke test
------------------

``make pnr-smoke`` builds the top-level testbench at 4 lanes with the
routed netlists of ``PNR_SMOKE_RUNS`` in place of their RTL modules, and
runs the smoke test and the lockstep test on noise (``lock-noise``) on it.
``dv/netlist/netlist_files.py`` writes the file list of the bench. It drops
the RTL file of every replaced module, adds the netlists and the PDK's five
RVT cell model files, and fails when a netlist is missing or does not
define its module. Verilator 5.052 takes the cell models with their
primitive tables and ignores their specify blocks, so the netlists run
without delays in the same bench as the RTL, with the C model over DPI-C.

A run can enter only when its module takes no parameters from its parent
and was laid out at the lane count of the bench. The default list is
``dmap``, ``err-amp``, ``foe-nco`` and ``foe-derot``. The other runs are
left out for these reasons:

- ``csr`` was routed on RTL older than the gear registers of zr_csr.
- ``win`` is laid out at 8 lanes.
- ``upd-coef``, ``cpr-metric``, ``mimo-dot`` and ``mimo-group`` stand for
  one parameter variant of a module that the parent instantiates with
  others.
- The dual-path slot tiles of zr_fe and zr_tr would put their 302 and 100
  instances, about 1.8 million cells, into the bench.
- ``foe-est-pair`` has not been tried in the bench, and the other new
  tiles have no routed netlist.

A build takes about 9 minutes at ``NPROC=1``. With the default list the
target fails, because ``dmap`` has no routed netlist.

================================= ==========================================
``PNR_SMOKE_RUNS``                Result
================================= ==========================================
``err-amp foe-nco foe-derot``     Pass, with both zr_err_amp instances of
                                  zr_err, the zr_foe_nco of zr_foe and all 8
                                  zr_derot instances of zr_foe replaced. The
                                  smoke test ran 3,000 cycles, and the
                                  lockstep test matched the FEC outputs, the
                                  LLRs and the taps of the C model over 3,054
                                  cycles
``err-amp foe-derot``             Pass, both tests
``err-amp``                       Pass, both tests
================================= ==========================================
