Synthesis and static timing
===========================

Each unit is synthesized for ASAP7 and timed at the slow corner against the
product clock of 480.77 MHz (2080 ps). The everyday runs take the datapath
units at 4 lanes (``ZR_CFG_LANES=4``) with the reference tap table, which is
the larger case for the zr_mimo and zr_upd tiles. A unit too large for one
run is split into its repeated tile, which is synthesized and timed alone,
and the rest of the unit, which is synthesized with the tile as a black box
and timed against a timing abstract of the tile. ``make synth`` uses the
same mechanism at 52 lanes.

Yosys reads the RTL with the slang front end in the synthesis step of the
OpenROAD flow scripts, and ABC maps it to the RVT cells of the slow corner.
OpenSTA times the mapped netlist with the slow-corner RVT Liberty files (SS,
0.63 V, 100 C).

Every unit and tile must keep at least 10 % of the period (208 ps) of setup
slack before placement, because routing and clock skew take a share of it.
A first multiplier stage must keep 15 % (312 ps).

Running the flow
----------------

The targets are not part of ``make test``. They need ``FLOW_HOME`` set to
the OpenROAD flow scripts, and ``yosys``, ``openroad``, ``sta`` and
``python3`` on the path.

=================== =========================================================
Target              Action
=================== =========================================================
``syn-<run>``       Synthesize one run into ``build/syn/<run>``
``sta-<run>``       Synthesize one run, then time it at the slow corner
``time-<run>``      Time a run that is already synthesized
``syn-all``         Time every unit and write ``build/syn/summary.txt``
``syn-summary``     Write the summary from unit folders already built
``synth``           Full-size synthesis at 52 lanes into ``build/synth``, with
                    the table of the block
``synth-table``     Print the table of ``build/synth`` again
=================== =========================================================

``<run>`` is a unit (``csr``, ``fe``, ``tr``, ``win``, ``mimo``, ``err``,
``upd``, ``foe``, ``cpr``, ``dmap`` or ``mon``), one of its modules alone
(``fe-dc``, ``tr-ted``, ``cpr-metric``, ``mon-snr`` and so on, with the
parameters its parent sets), or a parent with its tiles as abstracts
(``fe-top``, ``tr-top``, ``mimo-top``, ``upd-top``, ``foe``, ``cpr``, ``mon``).
``mimo`` and ``upd`` time the tile, one output component of a zr_mimo lane
(zr_mimo_dot, ``FILT_PAIR`` 0, ``IMAG`` 0) and one zr_upd_coef tap with the
``BW`` and ``D`` of the widest tap. ``mimo-select`` times zr_mimo against a
model of its lanes (``syn/block_model.py``). ``cpr-metric`` scores one symbol,
as each of its instances in zr_cpr does, ``cpr-search-group`` is one group of the phase search
(``SCORED`` 4, ``WIN_HALF`` 12) and ``cpr-unwrap`` the unwrap of the 52-lane
product (``GROUPS`` 13). zr_cpr uses zr_sincos and zr_derot from
``rtl/foe``, so its runs read ``zr_foe.f`` as well. ``foe`` takes the same
two tiles (``cpr-sincos``, ``cpr-derot``) and its own ``foe-est-smp`` and
``foe-est-pair``, the fourth power of one sample and the product of one
symbol pair of the frequency estimator.

The variables ``SYN_LANES`` (4), ``SYN_TAPS`` (``ref``, ``prod`` or
``test``, which also sets the parameters of the tile runs), ``SYN_DEFINES``
and ``SYN_BUILD`` (``build/syn``) select what is built. ``SYN_TIMEOUT``
(3600 s) and ``SYN_MEMORY`` (8192 MB) limit one synthesis.
``SYN_ABC_AREA`` lists the runs that ABC maps with the area script,
``SYN_KEEP_<run>`` the modules that keep their own hierarchy,
``SYN_STAGES_<run>`` the register prefixes whose worst slack is printed, and
``SYN_ROM_BITS_<run>`` the size above which Yosys refuses an array that it
takes for a memory (4,096 bits). ``SYN_REUSE_TILES=1`` takes the tile
abstracts already in ``SYN_BUILD``.

Give each tap table and lane count its own folder, for example::

    make sta-mimo SYN_TAPS=prod SYN_BUILD=build/syn-prod

``syn/watch.py`` samples the memory of Yosys and ABC every 10 s into
``memory.txt`` and stops a run that goes past ``SYN_MEMORY`` or
``SYN_TIMEOUT``. ``sta-<run>`` fails when synthesis or timing fails or is
stopped, when a report is missing, or when the worst setup slack is
negative. The run folder holds the log, the cell report, the mapped netlist,
``config.txt`` (lane count, tap table, defines, ABC script and commit),
``sta.rpt``, ``violators.rpt``, ``timing.txt`` (worst slack per kept module,
stage and abstract) and, for a tile, ``abstract.txt``.

The area script of ABC is much faster on a wide netlist but gives other
cells and slacks, so figures of the two scripts cannot be compared. A module
in ``SYN_KEEP_<run>`` is mapped by ABC alone, and ``syn/dedupe.py`` maps its
identical instances onto one module.

Timing abstracts
----------------

``syn/abstract.tcl`` writes one line per port bus of a synthesized tile. An
input gets the setup that its worst path into a register of the tile needs,
and the largest pin load of its bits. An output gets the delay from the
clock to the port, and a path straight through the tile a combinational
delay. A parent lists its tiles in ``SYN_BLACKBOX_<run>`` and
``SYN_ABSTRACT_<run>``. The modules in ``SYN_STUB_<run>`` are read as stubs
cut from their source (``syn/stub.py``), ``syn/bbox_ports.py`` gives every
set of port widths its own cell type, and ``syn/abstract_lib.py`` writes a
Liberty cell for each.

An abstract gives every bit of a bus the worst figure of that bus, and every
parameter variant of a module the figures of the variant that was timed. Its
output transition is fixed at 20 ps, and ABC does not see the load of a
black box, so a path into an abstract is pessimistic before placement.

Constraints
-----------

The constraints are in ``syn/constraints.sdc``. A fifth of the period is
left on each side of the unit for the logic of the neighbouring unit.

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

The reset is a false path because it is not buffered before placement. Hold
is not checked because the clock is ideal. The worst path of a unit often
starts at an input port, where the budget of 416 ps can exceed the delay in
front of that port in the block, so every table also gives the worst slack
between two registers.


Results at 4 lanes
------------------

Every figure was taken at 4 lanes with the reference table by the target of
its row. The RTL column gives the commit that was synthesized, and current
stands for the RTL of ff3b5c3. No run has a failing endpoint.

======= ================ ========== =========== =========== =======
Unit    Target           Cells      Worst slack Between     RTL
                                    (ps)        registers
                                                (ps)
======= ================ ========== =========== =========== =======
zr_csr  ``sta-csr``      8,994      667.5       920.4       5186b09
zr_fe   ``sta-fe``       1,505,764  220.0       254.1       current
zr_tr   ``sta-tr``       907,167    418.0       489.0       current
zr_win  ``sta-win``      86,185     768.5       1110.5      current
zr_mimo ``sta-mimo-top`` 5,703      1566.0      1652.7      4f72cb9
zr_err  ``sta-err``      71,727     385.7       385.7       d2082da
zr_upd  ``sta-upd-top``  68,467     490.2       490.2       4f72cb9
zr_foe  ``sta-foe``      19,272     663.5       663.5       4f72cb9
zr_cpr  ``sta-cpr``      40,818     560.2       560.2       4ba345f
zr_dmap ``sta-dmap``     28,801     997.1       997.1       5fddda9
zr_mon  ``sta-mon``      97,405     357.0       535.5       5fddda9
======= ================ ========== =========== =========== =======

zr_win is timed at 8 lanes, because at 4 lanes one window element has no
register. The cells of zr_mimo, zr_upd, zr_foe and zr_cpr are those of the parent without its
tiles. The cells of zr_fe and zr_tr count every slot instance of their dual
path (the 302 slot instances of zr_fe are 1,140,628 cells), because both are
synthesized with their lane, slot, detector and Farrow pair modules as kept
hierarchy (``SYN_KEEP_fe``, ``SYN_KEEP_tr``). The zr_mon row adds the cells
of ``sta-mon`` (2,839) and its tiles ``sta-mon-sing`` (49,153) and
``sta-mon-snr`` (45,413), and gives the worst slack of the three runs, from
the ``llr_gain`` port of zr_mon_snr into ``mon_llr_scale``.

Every unit meets 2,080 ps and keeps 208 ps. In zr_fe the tightest paths run
into the lane gain multipliers (220.0 ps from the gain port, 254.1 ps from
the quantizer flags).

Tiles and parents
~~~~~~~~~~~~~~~~~

A parent row counts the cells, area and flip-flops of the parent without its
tiles. A blank cell has no figure.

======================== ======= ======= ======== ======= ========= ======== ==============
Target                   Cells   Area    Flops    Worst   Between   RTL      Synthesis
                                 (um2)            slack   registers
                                                  (ps)    (ps)
======================== ======= ======= ======== ======= ========= ======== ==============
``sta-fe-dc``            2,008                    1274.4  1287.1    current
``sta-fe-gain``          9,702                    425.6   1475.7    current
``sta-fe-skew``          39,327  4877.5  1,520    555.1   810.3     current
``sta-fe-gs``            62,149                   66.8    378.7     current  4 min
``sta-fe-slot-smp``      1,566                    1011.9  1011.9    current
``sta-fe-slot-tap``      5,893                    547.9   875.1     current
``sta-fe-slot-gs``       4,424                    636.2   979.3     current
``sta-fe-top``           37,450                   255.0   255.0     current  2 min
``sta-tr-ted``           19,298                   794.7   794.7     2fa35e4  2 min
``sta-tr-farrow``        47,535                   558.9   558.9     current
``sta-tr-farrow-pair``   12,257                   745.5   745.5     current
``sta-tr-slot``          6,578                    560.2   896.2     2fa35e4  1 min
``sta-tr-top``           31,913                   456.8             current
``sta-win``              86,185  11244.9 13,012   768.5   1110.5    current
``sta-win-comp``         21,367  2791.9  3,240    1222.9  1834.1    current
``sta-mimo``             119,868 13919.6 3,365    633.0   633.0     4f72cb9  12 min, 855 MB
``sta-mimo-top``         5,703   2021.4  5,511    1566.0  1652.7    4f72cb9  20 s
``sta-mimo-select``      2,826   1007.1  2,751    608.3   1950.8    current
``sta-mimo``, prod       53,249  6765.4  3,422    747.9   917.6     current  4 min, 458 MB
``sta-mimo-top``, prod   15,681  2959.1  5,663    728.2   1046.9    current
``sta-upd``              23,245  2840.3  636      554.9   554.9     4f72cb9  3 min
``sta-upd``, prod        23,886  2896.9  632      504.0   504.0     current
``sta-upd-reinit``       72,344  9269.6  4,445    399.2   399.2     4f72cb9  8 min, 513 MB
``sta-upd-top``          68,467  12308.9 22,803   490.2   490.2     4f72cb9  4 min, 1.7 GB
``sta-err``              71,727                   385.7   385.7     d2082da  9 min, 712 MB
``sta-cpr-metric``       31,511  3647.5  1,076    773.5   773.5     4ba345f  4 min
``sta-cpr-search-group`` 62,499  8087.1  2,597    413.7   716.2     4ba345f  5 min
``sta-cpr-unwrap``       13,977  1682.2  592      495.1   597.9     40b08c1  19 min
``sta-cpr-sincos``       1,440                    650.3             4ba345f
``sta-cpr-derot``        5,752                    632.6   991.3     4ba345f
``sta-cpr``              40,818  11251.1 26,239   560.2   560.2     4ba345f  1 min
``sta-foe-est-smp``      8,885   1055.9  243      691.0   691.0     4f72cb9  80 s
``sta-foe-est-pair``     7,941   964.3   169      411.4   776.0     4f72cb9  80 s
``sta-foe``              19,272  2954.7  3,453    663.5   663.5     4f72cb9  2 min
======================== ======= ======= ======== ======= ========= ======== ==============

``sta-win`` and ``sta-win-comp`` run at 8 lanes. The rows marked prod
were taken with the product table (``SYN_TAPS=prod``), the others with the
reference table. zr_cpr_sincos has no register, so ``sta-cpr-sincos``
times it from its inputs to its outputs against both port budgets, and its
abstract has only pass-through paths.

``sta-fe-gs`` keeps 66.8 ps, under the 208 ps margin, on a path from the
input port ``gs_a_s7`` into the products (378.7 ps between registers). ABC
maps the tile's multipliers slower when the port budget leaves them room,
and in zr_fe the same input comes straight from the skew register and keeps
384.8 ps (``sta-fe-top``).


Full-size synthesis
-------------------

``make synth`` synthesizes the block at 52 lanes. Each distinct tile is
synthesized once and timed alone, and its parent is synthesized with the
tile as a black box and timed against the tile's abstract. A module in
``SYN_KEEP_<run>`` keeps its own hierarchy inside the parent run instead.

======= ============== ========================================================
Unit    Parent run     Tiles
======= ============== ========================================================
zr_csr  ``csr``        None
zr_fe   ``fe-top``     ``fe-dc``, ``fe-gain``, ``fe-skew``, ``fe-gs`` (the lane
                       and Gram-Schmidt modules), ``fe-pow`` (the beat power),
                       ``fe-dual`` (the dual path, with its lane and slot
                       modules kept)
zr_tr   ``tr-top``     ``tr-ted`` (zr_tr_ted_term kept), ``tr-farrow``
                       (zr_tr_farrow_group kept), ``tr-slot``
zr_win  ``win``        zr_win_pick (416 instances) and zr_win_lane (208), kept
zr_mimo ``mimo-top``   ``mimo`` (208)
zr_err  ``err``        None
zr_upd  ``upd-top``    ``upd`` (84), ``upd-reinit``
zr_foe  ``foe``        ``foe-est-smp`` (104), ``foe-est-pair`` (102),
                       ``cpr-sincos`` (52), ``cpr-derot`` (104)
zr_cpr  ``cpr``        ``cpr-metric`` (52 per polarization),
                       ``cpr-search-group`` (26), ``cpr-sincos``
                       (zr_sincos), ``cpr-derot`` (zr_derot)
zr_dmap ``dmap``       zr_dmap_lane (52), kept
zr_mon  ``mon``        ``mon-sing`` (zr_mon_sing, with zr_mon_sing_lane (52)
                       kept), ``mon-snr`` (zr_mon_snr, with zr_mon_snr_pair
                       (52) kept)
======= ============== ========================================================

The zr_cpr parent contains the two group-sum lines of the search, the
unwrap and the data delay, and the zr_mon parent contains zr_mon_los and
zr_mon_tim. The zr_foe parent contains the NCO and the sums, block
accumulator and CORDIC of the estimator. A zr_win_pick instance replaces one
sample of the alternate stream by its dual-path slot, and a zr_win_lane
instance holds the window register of one lane and component.

Three runs go at once (``SYNTH_JOBS``), each limited to
``SYNTH_MEMORY`` (6,000 MB) and ``SYN_TIMEOUT`` (60 minutes), and every run
maps with the area script. ``syn/synth_table.py`` counts the cells of a unit
as those of its parent with every black box replaced by the cells of its
tile, scaled by the ratio of the widest port of the instance to that of the
tile. A kept module counts once per instance. The slack of a unit is the
worst of its parent and its tiles. A unit without a 52-lane figure is shown
as missing, and the block then has no cell count. ``SYNTH_FROM`` adds runs
from another folder::

    make synth-table SYNTH_FROM=build/synth-fe

Results at 52 lanes
~~~~~~~~~~~~~~~~~~~

Every row was made with the make target of its row at ``SYN_LANES=52``,
``SYNTH_MEMORY=6000`` and the area script, with the reference table (the
same runs that ``make synth`` starts), a few runs at a time. The rows come
from the commits in the RTL column, which differ from the current RTL only
in units that the row does not synthesize, except that the zr_cpr tiles
were synthesized before the change of 4ba345f, which touches only the
zr_cpr parent. The zr_fe and zr_tr rows come from several commits of the
same change, each after the last change of its own modules. ``make synth`` as a whole was not run on the current commit. The
last column gives the time of Yosys and ABC and the largest memory sample.

==================== ========= =========== ========================= ======= =============
Run                  Cells     Worst slack Target                    RTL     Synthesis
                               (ps)
==================== ========= =========== ========================= ======= =============
``csr``              10,953    972.0       ``sta-csr``               4f72cb9 40 s, 347 MB
``fe-dc``            24,131    1196.7      ``sta-fe-dc``             6668591 50 s, 665 MB
``fe-gain``          250,545   707.8       ``sta-fe-gain``           6668591 5 min, 3.0 GB
``fe-skew``          1,071,866 784.3       ``sta-fe-skew``           6668591 70 s, 2.4 GB
``fe-gs``            1,358,589 719.3       ``sta-fe-gs``             6668591 4 min, 3.0 GB
``fe-pow``           798,966   887.8       ``sta-fe-pow``            5649d32 2 min, 1.9 GB
``fe-dual``          2,236,631 378.6       ``sta-fe-dual``           5649d32 4 min, 4.8 GB
``fe-top``           6,750     692.4       ``sta-fe-top``            5649d32 30 s, 198 MB
``tr-ted``           546,607   1138.0      ``sta-tr-ted``            340c8ef 70 s, 1.3 GB
``tr-farrow``        1,087,355 1075.9      ``sta-tr-farrow``         3c11cb0 7 min, 3.9 GB
``tr-slot``          12,709    800.4       ``sta-tr-slot``           340c8ef 40 s, 180 MB
``tr-top``           45,862    786.4       ``sta-tr-top``            340c8ef 70 s, 724 MB
``win``              641,866   1130.9      ``sta-win``               4f72cb9 90 s, 1.8 GB
``mimo``             145,066   752.2       ``sta-mimo``              4f72cb9 4 min, 4.0 GB
``mimo-top``         8,122     1566.0      ``sta-mimo-top``          4f72cb9 30 s, 209 MB
``err``              179,734   856.8       ``sta-err``               4f72cb9 6 min, 3.9 GB
``upd``              61,350    912.6       ``sta-upd``               4f72cb9 2 min, 1.1 GB
``upd-reinit``       115,367   948.2       ``sta-upd-reinit``        4f72cb9 4 min, 1.8 GB
``upd-top``          135,967   169.7       ``sta-upd-top``           4f72cb9 7 min, 3.4 GB
``foe-est-smp``      13,186    1073.6      ``sta-foe-est-smp``       4f72cb9 40 s, 391 MB
``foe-est-pair``     14,618    762.7       ``sta-foe-est-pair``      4f72cb9 40 s, 356 MB
``foe``              94,738    1063.9      ``sta-foe``               4f72cb9 7 min, 1.9 GB
``cpr-metric``       42,583    749.6       ``sta-cpr-metric``        4f72cb9 2 min, 1.8 GB
``cpr-search-group`` 60,932    634.2       ``sta-cpr-search-group``  4f72cb9 90 s, 1.4 GB
``cpr-sincos``       1,322     749.6       ``sta-cpr-sincos``        4f72cb9 20 s, 133 MB
``cpr-derot``        9,942     845.9       ``sta-cpr-derot``         4f72cb9 30 s, 207 MB
``cpr``              201,763   657.0       ``sta-cpr``               4ba345f 10 min, 4.5 GB
``dmap``             558,700   1122.6      ``sta-dmap``              5fddda9 50 s, 1.3 GB
``mon-sing``         826,452   999.4       ``sta-mon-sing``          5fddda9 6 min, 1.9 GB
``mon-snr``          473,937   735.9       ``sta-mon-snr``           5fddda9 3 min, 1.3 GB
``mon``              4,342     981.7       ``sta-mon``               5fddda9 21 s, 199 MB
==================== ========= =========== ========================= ======= =============

Every run meets 2,080 ps. ``fe-slot-smp``, ``fe-slot-tap`` and
``fe-slot-gs`` time the slot modules alone and are no longer tiles of
``fe-top``, because ``fe-dual`` keeps them inside the dual path.

=========== ============ =========== ==============================
Unit        Cells        Worst slack Worst run
                         (ps)
=========== ============ =========== ==============================
zr_csr      10,953       972.0       ``csr``
zr_fe       11,145,693   378.6       ``fe-dual``
zr_tr       6,212,789    786.4       ``tr-top``
zr_win      641,866      1130.9      ``win``
zr_mimo     30,181,850   752.2       ``mimo`` (208 instances)
zr_err      179,734      856.8       ``err``
zr_upd      5,404,734    169.7       ``upd-top``
zr_foe      4,059,830    749.6       ``cpr-sincos`` (52 instances)
zr_cpr      7,282,967    634.2       ``cpr-search-group`` (26)
zr_dmap     558,700      1122.6      ``dmap``
zr_mon      1,304,731    735.9       ``mon-snr``
Block       66,983,847   169.7       ``upd-top``
=========== ============ =========== ==============================

Each unit row was counted by ``make synth-table`` from the folder of its
runs. The block row is the sum of the unit rows, which come from the
commits above. Only ``upd-top`` keeps less than the 208 ps margin.

zr_upd keeps 169.7 ps at 52 lanes, on the path from the event line
(``ev_line``) into the update enable of the zr_upd_coef tiles. The area
script drives 43 loads (137 fF) from one INVx1 on this path, which takes
892 ps. The same path keeps 1387.7 ps at 4 lanes with the speed script.
In zr_cpr the worst path of the parent runs from the unwrap head flag into
its shift register (``u_unwrap.shift_q``). In zr_win the worst path runs
from ``tr_sb[8]`` into the take register of the alternate stream of a
component (``g_comp[3].u_comp.in_alt_take``). Yosys mapped 415 of the 416
zr_win_pick instances and 207 of the 208 zr_win_lane instances onto the
first of each (``syn/dedupe.py``), and each kept lane module of zr_dmap,
zr_mon and zr_fe likewise onto its first instance.

Timing a parent can take longer than its synthesis. ``sta-mimo-top`` took
about 22 minutes at 52 lanes, almost all of it in the first timing update.
OpenSTA spends time on the input delays that grows faster than the number
of input ports, and zr_mimo has about 55,000 of them (12 s without the port
delays). ``sta-win`` took about 5 minutes.

Limits
------

The figures come before placement, with ideal wires and an ideal clock, so
they are optimistic. A tile contains none of the logic its parent shares
between tiles, and its inputs are driven by a single buffer. ABC sizes a
path that is not the longest of its call with no aim for margin, so a
positive slack moves by about 100 ps between runs of almost the same logic.

Layout
======

``make pnr`` places and routes the units with the OpenROAD flow scripts on
ASAP7, from one design configuration (``syn/pnr/config.mk``) and one
constraint file (``syn/pnr/constraints.sdc``). A run must stay under about
40,000 cells. A unit that fits is laid out whole, and a larger one as its
tiles, each a module laid out alone with the parameters its parent sets, and
the rest of the unit, with the tiles placed as macros from the abstracts of
the routed tiles.

The flow synthesizes with slang and ``-noabc``, floorplans at 40 %
utilization, places at a density of 0.60, builds the clock tree with hold
repair, routes and extracts. It optimizes at the slow corner (SS, 0.63 V,
100 C) and repairs hold across both corners. The fast corner is FF, 0.77 V,
25 C.

Running the layout
------------------

The targets are not part of ``make test`` and need the same tools as
synthesis. ``make pnr`` lays out every run of the tables under Runs, each
after the runs of its tiles, and fails unless every run passes. Run it from
a clean checkout with ``FLOW_HOME`` set::

    make pnr

========================== =====================================================
Target                     Action
========================== =====================================================
``pnr``                    Lay out every run after its tiles, write the
                           abstracts, simulate the reset, and print one line
                           per run and a verdict
``pnr-graph-<run>``        Lay out one run after the runs of its tiles, as
                           ``make pnr`` does, without the summary
``pnr-<run>``              Lay out one run into ``build/pnr/<run>``, check it
                           and print its line. It does not lay out its tiles.
``pnr-synth-<run>``        Synthesize one run with the flow and print its cell
                           count
``pnr-summary``            Print the lines of runs already laid out
``pnr-check-<run>``        Time a routed run again at both corners
``pnr-abstract-<run>``     Write the LEF and the Liberty models (both corners)
                           of a routed tile for its parent
``pnr-reset-<run>``        Simulate the routed netlist out of reset
``pnr-reset``              Simulate every routed netlist of ``make pnr`` out of
                           reset
``pnr-smoke``              Run the top-level smoke and lockstep tests with
                           netlists in place of their RTL
``pnr-equiv-<run>``        Compare a tile netlist with its RTL on random inputs
``pnr-seq-check``          Compare the flop models of the netlist benches with
                           the PDK models
========================== =====================================================

``make pnr`` builds one target per run, ``pnr-graph-<run>``, which waits for
the targets of the run's tiles. It then lays out the run with ``make
pnr-<run>``, writes its abstract with ``make pnr-abstract-<run>`` when a
parent takes it as a tile, and simulates its reset with ``make
pnr-reset-<run>`` when the run is in ``PNR_RESET_RUNS``. A step starts only
after the steps before it pass, and a parent starts only after every one of
its tiles has passed. ``upd-reinit`` therefore follows ``upd-reinit-tap``
and ``upd-recip`` and comes before ``upd-top``, ``mimo-dot`` comes between
``mimo-group`` and ``mimo-top``, and ``cpr-search`` between ``cpr-sum`` and
``cpr-top``. Make carries on with the other runs past a failure. ``make -n
pnr`` prints the steps in the order that make takes them.

The runs share ``PNR_JOBS`` slots (3). A slot has ``PNR_CORES`` cores, the
cores of the machine divided by ``PNR_JOBS`` (2 on 8 cores), and a memory
limit of ``PNR_MEMORY`` (6,000 MB). A run in ``PNR_LARGE`` takes
``PNR_LARGE_SLOTS`` slots (2) with their memory, and only one such run goes
at a time. The limits of the runs at work therefore sum to ``PNR_JOBS``
times ``PNR_MEMORY``, 18,000 MB, at most. Because the large runs go one
after another, a large run also takes the cores that the other slots leave
(6 on 8 cores). The slots are lock files in ``build/pnr/locks``, taken with
``flock`` around the steps of each run, so a run waiting for its slots uses
no memory. ``make pnr-<run>`` alone takes the same cores and limit and
waits for no lock. ``make pnr-<run> PNR_LARGE_SLOTS=1 PNR_CORES=6
PNR_MEMORY=17000`` lays out any run on 6 cores under 17,000 MB, as for the
results below.

``PNR_LARGE`` holds the runs with more than about 20,000 cells and every
parent, because the die of a parent holds its tiles and detailed routing
needs memory for the whole die. For the tiles without a layout, ``make
pnr-synth-<run>`` counts 27,576 cells for ``upd-win``, 34,876 for
``upd-reinit-tap``, 31,734 for ``fe-gs-smp``, 31,755 for ``fe-gs-acc``,
16,714 for ``err-slot``, 725 for ``upd-recip`` and 41,816 for ``mon-snr``.
``mon-snr`` is therefore over the budget.

``syn/watch.py`` stops a run that goes past its memory limit or
``PNR_TIMEOUT`` (14,400 s), and a stopped run fails. The flow runs with
jemalloc where it is installed (``PNR_PRELOAD``), because with the allocator
of the C library detailed routing keeps the memory it frees from one
iteration to the next.

Each run writes the result of each step into ``build/pnr/status/<run>.txt``
and its output into ``build/pnr/status/<run>.log``. When every target has
finished, ``syn/pnr/summary.py`` prints one line per run, tiles before
parents, with its figures and the result of its abstract and reset check.
A run that was not laid out because a tile failed is shown as ``MISSING``
with the tile. A line also notes a run above the budget of 40,000 cells,
though the budget is no pass criterion. The last line is ``pnr: PASS``, or
``pnr: FAIL`` with the failed and missing runs, and ``make pnr`` fails
unless that line says ``PASS``.

The whole zr_win has 86,185 cells at 8 lanes (``sta-win``), over the
budget, so ``make pnr`` leaves out its own run ``win`` and lays out zr_win
as ``win-comp`` and ``win-top``. ``make pnr-win`` still lays it out alone.

``PNR_UTILIZATION_<run>`` sets the utilization of one run with many pins,
and a run in ``PNR_BLOCKS`` (``csr``) is laid out with the tile settings as
a block of the top level. ``SYN_TAPS`` selects the tap table (``ref``).
``PNR_RESUME=1`` continues each run after its last finished step, also
under ``make pnr``, as long as no source or constraint file has changed.
``PNR_STAGE`` stops ``make pnr-<run>`` after a named step, and ``make pnr``
refuses any stage but ``finish``.

``syn/pnr/check.tcl`` reads the routed database with its parasitics and
writes the worst setup and hold slack at each corner, the cells without fill
and tap cells, the unrouted signal nets and the supply check into
``reports/asap7/<run>/base/6_check.rpt``. ``syn/pnr/summary.py`` prints one
line per run from that report and the detailed routing log. A run passes
when:

- every signal net is routed,
- the last iteration of the detailed router reports no violation,
- the VDD and VSS grids reach every supply pin,
- the worst setup and hold slack are zero or more at both corners.

A missing report, an unreadable line of ``6_check.rpt`` or a corner without
a constrained path fails the run.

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

Every run times its ports from the clock pin of one of its own registers
(``-reference_pin``). Clock tree synthesis in a parent sends each tile its
clock early by the insertion delay in its abstract, so the registers on both
sides of a tile port see the same latency, and the units on both sides of a
port are balanced the same way at the top level. A port timed from the ideal
clock would show the insertion delay as a hold violation at every input.
upd-host, whose die is sized by its 5,469 pins, has about 300 ps of it, and
hold repair stopped at its buffer limit after 7,544 buffers with 9,067
endpoints still failing. The interface of a tile is timed again in its
parent with the Liberty model of the routed tile, which holds the tile's own
clock latency. The runs laid out before this change timed the ports of a
tile from the ideal clock, and the Layout results below say which.

Hold repair works to a margin of 10 ps (``HOLD_SLACK_MARGIN``), so that the
change of the parasitics from placement estimates to routed wires leaves no
violation at the fast corner. upd-reinit-tap ended at -1.9 ps of hold slack
at the fast corner without it.

Runs
----

zr_csr and zr_dmap are laid out whole at 4 lanes. Every other unit is split
into tiles and the rest of the unit. A tile is synthesized from the unit's
own file list with the tile as the top and the parameters that the parent
sets, and it leaves out the rest of its unit, including the other instances
of the same module.

=================== ==============================================================
Run                 Laid out
=================== ==============================================================
``csr``             zr_csr whole, 4 lanes
``dmap``            zr_dmap whole, 4 lanes
``win-comp``        zr_win_comp, the window of one sample component, 8 lanes
``upd-coef``        zr_upd_coef, one tap of a coefficient slice, ``BW`` 15, ``D`` 0,
                    ``SPIKE`` 0 (widest tap of the reference table)
``cpr-metric``      zr_cpr_metric, the metric of one scored symbol
``cpr-sum``         zr_cpr_search_sum, the window sums of eight test phases
                    (``SCORED`` 4, ``WIN_HALF`` 12, ``TESTS`` 8)
``mimo-group``      zr_mimo_group with ``FILT_PAIR`` 0, ``IMAG`` 0, ``GROUP`` 0: six
                    taps, their products and the first 3:2 level
``fe-smp``          zr_fe_dual_smp, one sample slot of the dual path
``fe-tap``          zr_fe_dual_tap, one skew-filter slot of the dual path
``fe-gs``           zr_fe_dual_gs, one Gram-Schmidt slot of the dual path
``tr-slot``         zr_tr_dual_slot, one interpolator slot of the dual path
``tr-farrow-pair``  zr_tr_farrow_pair, two output samples of a Farrow filter with
                    their own window and weight copies
``tr-ted``          zr_tr_ted, the Gardner detector
``err-amp``         zr_err_amp, the amplitude loop of one polarization
``foe-derot``       zr_derot, the derotation of one symbol
``foe-nco``         zr_foe_nco, the NCO with its sine and cosine table
``foe-est-smp``     zr_foe_est_smp, the fourth power of one sample
``foe-est-pair``    zr_foe_est_pair, the phase step of one symbol pair
``foe-cordic``      zr_cordic, the CORDIC of the estimator
``mon-sing-lane``   zr_mon_sing_lane, the singularity detector of one lane
``mon-snr``         zr_mon_snr, the SNR, LLR scale and lock detectors
``err-slot``        zr_err_slot, the equalizer error of one update slot
``upd-win``         zr_upd_win, the window delay of zr_upd
``upd-host``        zr_upd_host, the preload buffer and the tap snapshot with its
                    read port
``upd-reinit-tap``  zr_upd_reinit_tap, the tap stage of the Y reinit
``upd-recip``       zr_recip with ``DEN_W`` 16, ``QUO_W`` 16 and ``POW`` 29, the
                    reciprocal of the Y reinit
``fe-dc``           zr_fe_dc, the DC removal of the four lanes
``fe-gain``         zr_fe_gain, the gain of the four lanes
``fe-skew``         zr_fe_skew, the skew filters with their coefficient table
``fe-gs-smp``       zr_fe_gs_smp, the sample path of the Gram-Schmidt stage
``fe-gs-acc``       zr_fe_gs_acc, the block sums and coefficient loop of the
                    Gram-Schmidt stage
``fe-pow``          zr_fe_pow, the beat power
=================== ==============================================================

The rest of a unit is laid out with its tiles as black boxes.
``PNR_TILES_<run>`` lists them, and each is placed as a macro from the
abstract of ``make pnr-abstract-<tile>``. A rest-of-unit run stops at its
start when an abstract is missing. ``mimo-dot`` and ``cpr-search`` are
parents of their own tiles and tiles of ``mimo-top`` and ``cpr-top``.

=============== ================================================ ========================
Run             Top and black boxes                              Cells without the black
                                                                 boxes
=============== ================================================ ========================
``mon-top``     zr_mon, 4 x zr_mon_sing_lane and zr_mon_snr      18,115
``foe-top``     zr_foe, 8 x zr_foe_est_smp, 6 x zr_foe_est_pair, 9,161 (layout on 25b9d83)
                zr_cordic, zr_foe_nco and 8 x zr_derot
``err-top``     zr_err, zr_err_amp and zr_err_slot               1,843
``win-top``     zr_win at 8 lanes, 4 x zr_win_comp               549
``mimo-dot``    zr_mimo_dot, 7 x zr_mimo_group                   9,239
``mimo-top``    zr_mimo, 16 x zr_mimo_dot                        5,703
``upd-reinit``  zr_upd_reinit, zr_upd_reinit_tap and zr_recip    37,264
``upd-top``     zr_upd, zr_upd_coef, zr_upd_reinit, zr_upd_win   18,394
                and zr_upd_host
``cpr-search``  zr_cpr_search, 4 x zr_cpr_search_sum             19,386
``cpr-top``     zr_cpr, 8 x zr_cpr_metric, 2 x zr_cpr_search     9,875
                and 8 x zr_derot
``fe-top``      zr_fe with its slot, lane, Gram-Schmidt and      18,518
                power tiles
``tr-top``      zr_tr, zr_tr_dual_slot, zr_tr_farrow_pair and    33,808
                zr_tr_ted
=============== ================================================ ========================

The parent counts come from the Yosys report of ``make pnr-synth-<run>``
on 4f72cb9, except those of ``upd-top`` and ``fe-top``, which were taken
on the commits that cut out zr_upd_host and zr_fe_pow. zr_fe_pow (30,836
cells before it was cut out) and zr_upd_host (about 28,000) were the
largest parts of their parents, which had 48,853 and 41,958 cells with the
other tiles as black boxes. Each boundary of the two new tiles is a
register on at least one side, except the tap read port of zr_upd_host,
which the chapter of zr_upd requires to be combinational and which has no
parent logic. The new tile runs count 16,714 cells (``err-slot``),
27,576 (``upd-win``), 25,000 (``upd-host``), 34,876
(``upd-reinit-tap``), 725 (``upd-recip``), 31,734 (``fe-gs-smp``),
31,755 (``fe-gs-acc``) and 30,836 (``fe-pow``) in ``make
pnr-synth-<run>``.

A black box has one set of ports and one timing model, so one tile run
cannot stand for instances with other parameters. zr_upd instantiates
zr_upd_coef with the ``BW``, ``D`` and ``SPIKE`` of each tap, and a zr_mimo
lane instantiates four variants of zr_mimo_dot. With the product table the
zr_mimo_group instances differ in port widths, so ``mimo-group`` stands for
the reference table only.

A tile is laid out with the block power grid of the platform, its supply
pins on M5 and its routing up to M5, so that its parent lays M6 straps over
it (``syn/pnr/pdn_parent.tcl``). A tile with tiles of its own (``mimo-dot``,
``cpr-search``) has its pins on M6 and routes up to M6, and its parent
crosses it with M7 straps. A parent places its tiles with a halo of 6 um, so
that its port registers find rows between the tiles, and places one M1 to
M2 cut per rail pitch. Its macro placer runs with a boundary weight of 0
(``RTLMP_BOUNDARY_WT``), because with the default weight it put the tiles
of ``mimo-dot`` against the die edge, and the clock reached the port
registers in the strips along the edge through wires of up to 150 um
across the tiles. ``syn/pnr/blackbox.tcl`` removes the parameters of
every black-box instance before a parent is synthesized, because OpenSTA
does not read an instance parameter list.

Layout results
--------------

Each row comes from ``make pnr-<run>`` with the reference table, at 4
lanes (8 for zr_win), on 2 to 4 cores with several runs at once, on the
commit in the RTL column. Between 4f72cb9 and 781de84 only zr_cpr_search
changed. Cells exclude fill and tap cells, slacks are in picoseconds, and
every run in the table routes every net with no DRC violation and its VDD
and VSS grids reach every supply pin. ``err-top`` was laid out with the
boundary weight of 0 for its tiles, and ``foe-top`` before that setting,
with the default weight, and was not laid out again after it.

================== ====== ========== ======== ======== ======= ======= === =======
Run                Cells  Area (um2) Setup WC Setup BC Hold WC Hold BC DRC RTL
================== ====== ========== ======== ======== ======= ======= === =======
``fe-smp``         1,422  175.9      1033.4   1386.1   7.7     11.4    0   4f72cb9
``upd-recip``      741    99.0       1204.9   1454.0   7.3     12.0    0   781de84
``fe-dc``          2,434  344.9      1168.0   1429.6   6.1     8.2     0   781de84
``err-top``        2,956  394.7      383.0    1142.2   13.4    10.5    0   781de84
``err-amp``        4,314  531.6      437.5    1106.2   5.9     4.7     0   781de84
``fe-gs``          4,389  532.0      538.8    1135.3   6.0     13.2    0   4f72cb9
``foe-derot``      5,708  696.3      520.6    1149.5   15.4    15.5    0   4f72cb9
``fe-tap``         6,023  746.7      506.1    1136.9   18.8    11.0    0   781de84
``tr-slot``        6,734  827.4      510.9    1147.5   21.9    11.5    0   4f72cb9
``foe-nco``        6,736  762.4      978.6    1371.4   28.8    15.3    0   4f72cb9
``foe-est-pair``   7,859  965.9      304.5    1028.3   52.5    26.1    0   4f72cb9
``mon-sing-lane``  8,406  1001.8     354.5    1259.7   69.1    29.8    0   4f72cb9
``foe-top``        9,161  1524.6     328.8    1025.5   22.4    12.9    0   781de84
``foe-est-smp``    8,749  1056.4     460.2    1346.8   44.0    19.8    0   4f72cb9
``csr``            11,066 1501.7     388.1    979.6    55.9    19.4    0   781de84
``tr-farrow-pair`` 12,983 1593.2     526.7    1367.4   63.1    22.6    0   781de84
``foe-cordic``     13,184 1808.9     623.5    1208.5   46.7    18.1    0   4f72cb9
``err-slot``       18,012 2185.1     413.0    1087.7   48.7    20.1    0   781de84
``cpr-sum``        18,177 2192.6     368.2    1038.9   60.0    23.8    0   4f72cb9
``mimo-group``     18,557 2086.4     457.4    1111.2   48.4    20.9    0   4f72cb9
``tr-ted``         22,403 2757.5     615.1    1266.9   64.0    29.5    0   781de84
``cpr-metric``     30,441 3613.4     231.0    1219.1   72.8    36.7    0   781de84
``dmap``           31,070 3723.8     376.6    1068.2   58.5    24.2    0   4f72cb9
================== ====== ========== ======== ======== ======= ======= === =======

Runs that fail, stopped or were not run:

============== =======================================================================
Run            Outcome
============== =======================================================================
``mimo-dot``   Fails. With the default boundary weight of the macro placer, hold
               repair in clock tree synthesis stopped at the buffer limit at
               -100.9 ps (1,397 endpoints at -227.7 ps before repair). With a
               boundary weight of 0 hold repaired to +0.014 ps with 4,231 buffers,
               and global routing ended with 25,448 overflows, most on the
               ``dot_csa`` nets at the tile pins (781de84).
``tr-top``     Fails. Setup repair in clock tree synthesis ended at -563.0 ps (5,580
               endpoints) into ``slot_smp`` of the zr_tr_dual_slot tiles, against
               -925 ps on ec4943e. The run was stopped in global routing at the end
               of the session (781de84).
``cpr-search`` Stopped at the end of the session after more than two hours in the
               extra iterations of global routing, which removes overflow
               (781de84). Clock tree synthesis had passed hold at +0.992 ps.
``mon-snr``    Killed by the kernel for lack of memory at 8.1 GB, 20 % into
               detailed routing, while other jobs ran (4f72cb9). Not run again.
``mon-top``    Not run, waits for mon-snr.
``mimo-top``   Not run, waits for mimo-dot.
``cpr-top``    Not run, waits for cpr-search.
``win-comp``   Not run. ``win-top`` waits for it.
``upd-coef``   Not run on this release. It passed on 0079e06 without the supply
               pins a parent needs (25,396 cells, setup WC 278.7 ps).
``upd-*``      ``upd-win``, ``upd-host``, ``upd-reinit-tap``, ``upd-reinit`` and
               ``upd-top`` were not run.
``fe-*``       ``fe-gain``, ``fe-skew``, ``fe-gs-smp``, ``fe-gs-acc``, ``fe-pow``
               and ``fe-top`` were not run.
============== =======================================================================

Reset check
-----------

``pnr-reset-<run>`` simulates the routed netlist (``6_final.v``) with the
RVT cell models of the PDK in Icarus. Every flop starts at X. The testbench
holds every input but the clock at zero and asserts the reset. It checks the
control outputs of the run (``PNR_CONTROL_<run>`` in ``mk/pnr.mk``) before
the first clock edge, because the reset is asserted asynchronously and a
clock would also clear a flop without reset. It then runs 8 cycles in reset,
releases it and runs 8 more, and fails on any X in the control outputs at
any of these checks. A parent is simulated with the routed netlists of its
tiles. The check also fails on a warning of Icarus about a netlist, such as
a tile port that its parent connects at another width, which Icarus pads or
cuts and still simulates.

``python3 dv/netlist/test_layout_check.py`` runs the reset check on small
doctored netlists, and ``syn/pnr/summary.py`` on doctored reports and status
files, and expects each to fail. With ``LAYOUT_CHECK_RUN`` set to a routed
run folder, it also removes the wire of a clock net in a copy of the run
and expects ``make pnr-check-<run>`` to count it as unrouted.

============== ========================================== ====================================
Run            Control outputs                            Result
============== ========================================== ====================================
``csr``        Every output of zr_csr                     Pass
``dmap``       fec_vld, fec_idx, dmap_sb                  Pass
``err-amp``    amp_offset                                 Pass
``foe-cordic`` cordic_out_vld, cordic_out_tag             Pass
``upd-recip``  busy, done                                 Pass
``err-top``    err_sb, err_ep, err_rde, err_rung          Pass, with its two tiles
``foe-top``    foe_sb, foe_freq                           Pass, with its 24 tiles
============== ========================================== ====================================

Every pass above is known from the last reset cycle on, on the routed
netlists of the Layout results. ``win``, ``upd-coef``, ``mon-snr``,
``mon-top``, ``win-top``, ``tr-top``, ``upd-reinit-tap``, ``upd-reinit``,
``upd-top``, ``cpr-top``, ``mimo-top`` and ``fe-top`` have no routed netlist
of this release and were not checked. The other tiles have data outputs only.

Netlist smoke test
------------------

``make pnr-smoke`` builds the top-level testbench at 4 lanes with the
netlists of ``PNR_SMOKE_RUNS`` in place of their RTL modules, and runs the
smoke test and the lockstep test on noise (``lock-noise``) on it.
``PNR_NETLIST`` selects the routed netlist (``6_final``, the default) or the
Yosys netlist that ``make pnr-synth-<run>`` leaves (``1_2_yosys``).
``dv/netlist/netlist_files.py`` writes the file list and fails when a
netlist is missing or does not define its module. Verilator ignores the
specify blocks of the cell models, so the netlists run without delays
beside the RTL and the C model.

The PDK models its flops and latches with table primitives, which Verilator
5.052 compiles into blocking assignments, so a flop can take the value that
the flop in front of it wrote on the same edge. The file list therefore
replaces the PDK's sequential cell file with edge-triggered models that
update with a nonblocking assignment (``dv/netlist/seq_models.py``), and the
target fails when a netlist holds a sequential cell without a model. ``make
pnr-seq-check`` compares the 15 models with the PDK models in Icarus over
20,000 random changes of the clock, data, set and reset inputs, and passes.

A run can enter only when its module takes no parameters from its parent
and was laid out at the lane count of the bench. The default list is
``dmap``, ``err-amp``, ``foe-nco`` and ``foe-derot``. A build takes about 9
minutes at ``NPROC=1``.

======================= ======== ========================================
``PNR_SMOKE_RUNS``      Netlists Result
======================= ======== ========================================
``dmap``                Routed   Pass. The smoke test ran 3,000 cycles,
                                 and the lockstep test matched over 3,056
                                 cycles (bench of 25b9d83)
The five ``foe-*`` runs Routed   Pass, with every tile of zr_foe replaced
                                 (the NCO, 8 derotations, 8 estimator
                                 samples, 6 estimator pairs and the
                                 CORDIC). The smoke test ran 3,000
                                 cycles, and the lockstep test matched
                                 over 3,056 cycles (bench of 25b9d83)
======================= ======== ========================================

Tile check
----------

``make pnr-equiv-<run>`` checks one tile netlist against its RTL
(``dv/netlist/tile_equiv.py``). The testbench holds both, drives them with
the same random inputs from flops, as a parent does, and from cycle 32 on
compares every output and its registered copy after each clock edge. A tile
with ``rst_n`` has it asserted for the first 4 cycles. Verilator runs it
with the edge-triggered flop models by default, ``PNR_EQUIV_SIM=iverilog``
runs the PDK models in Icarus, and ``PNR_EQUIV_FLOPS=vendor`` the PDK models
in Verilator. ``PNR_EQUIV_CYCLES`` sets the length (20,000).

The rows below used the Yosys netlists of ec4943e (``PNR_NETLIST=1_2_yosys``),
seed 1 and 20,000 cycles.

================ ================ ================ ===========================
Run              Verilator, flop  Icarus, PDK      Verilator, PDK models
                 models           models
================ ================ ================ ===========================
``foe-est-smp``  Pass             Pass             Fail, ``smp_keep_quad``
                                                   takes ``smp_keep_pow`` of
                                                   the same edge, first at
                                                   cycle 128
``foe-est-pair`` Pass             Pass             Pass
``err-amp``      Pass             Pass             Fail, ``amp_offset`` from
                                                   cycle 35
``foe-nco``      Pass             Pass             Pass
``foe-derot``    Pass             Pass             Pass
================ ================ ================ ===========================
