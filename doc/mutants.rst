Mutants
=======

A mutant is a deliberate test bug. It is applied to a copy of the tree,
never as a switch in the product, and it shows whether the unit tests catch
a fault of that kind. The table ``dv/mutants/mutants.txt`` holds the rows of
labelled draws, each drawn from the RTL of a list of units and committed
before any of its rows was run.

===== ======= ===================================================================
Draw  Rows    Units
===== ======= ===================================================================
1     01-30   Every folder under ``rtl`` except ``include``, ``top`` and
              ``common``: zr_cpr, zr_csr, zr_dmap, zr_err, zr_fe, zr_foe,
              zr_mimo, zr_tr, zr_upd and zr_win, 15 control and 15 datapath lines
2     31-50   zr_mon with the serial reciprocal, the Y reinit engine, and zr_err,
              zr_cpr and zr_foe as they are after the first draw, 10 control and
              10 datapath lines
3     51-60   zr_upd with its new files, zr_win with the alternate window, and
              the dual-path files ``zr_fe_dual.v`` and ``zr_tr_dual.v``, 5
              control and 5 datapath lines
4     61-66   zr_csr, 3 control and 3 datapath lines
5     67-72   zr_dmap, 3 control and 3 datapath lines
6     73-78   zr_mon with the serial reciprocal, 3 control and 3 datapath lines
7     79-84   zr_upd without the Y reinit engine, 3 control and 3 datapath lines
8     85-88   zr_fe, 2 control and 2 datapath lines
9     89-92   zr_tr, 2 control and 2 datapath lines
10    93-95   zr_err, 2 control lines and the 1 datapath line drawn
11    96-99   zr_cpr, 2 control and 2 datapath lines
12    100-103 zr_foe, 2 control and 2 datapath lines
===== ======= ===================================================================

Draws 4 to 12 were made on the RTL of this release, one for each unit whose
RTL changed after its last draw, so that each of these units has rows of its
own.

Drawing
-------

``dv/mutants/draw.py`` lists every line of the draw's units that a fault
operator applies to and whose text occurs exactly once in its file. It
leaves out declarations, port lists, loop headers, replication widths,
elaboration-time functions and the generated sine table. A line that
contains a condition, a comparison or a control name (valid, sideband,
count, state, epoch, commit, reset and the like) counts as control logic,
and any other line with arithmetic counts as datapath. Each list is
shuffled by ``shuf`` with a fixed random source, the AES-256-CTR key stream
of the draw's seed string, and the first rows of each are taken. The seed
string is ``zaratite-mutants`` for draw 1 and ``zaratite-mutants-draw-N``
for draw ``N``. The operator of a line is the first of this fixed list,
starting at the line number modulo six, that changes the line:

* invert the condition of an ``if``,
* swap ``+`` and ``-``,
* add one to a constant (or subtract one from the largest value of its
  width),
* drop the last added or subtracted term,
* swap a constant assigned to a register (``1'b0`` and ``1'b1``),
* change a comparison (``==`` and ``!=``, ``>`` and ``>=``, ``<`` and ``<=``).

Each row names the cheapest unit test of its file.

======= ============================================= ====================
Unit    Files                                         Test
======= ============================================= ====================
cpr     ``rtl/cpr/*.v``                               cpr-l4
csr     ``rtl/csr/*.v`` (zr_csr_seq.v: csr-commit-l4) csr-regs
dmap    ``rtl/dmap/*.v``                              dmap-l4
err     ``rtl/err/*.v``                               err-l4
fe      the other files of ``rtl/fe``                 fe-l4
fe-dual ``rtl/fe/zr_fe_dual*.v``                      fe-l4
foe     ``rtl/foe/*.v`` (zr_cordic.v: foe-cordic)     foe-l4
mimo    ``rtl/mimo/*.v``                              mimo-l4-test
mon     ``rtl/mon/*.v``, ``rtl/common/zr_recip.v``    mon-l4 (zr_recip.v:
                                                      mon-recip)
reinit  ``rtl/upd/zr_upd_reinit*.v``                  upd-reinit-l4-test
tr      the other files of ``rtl/tr``                 tr-l4
tr-dual ``rtl/tr/zr_tr_dual*.v``                      tr-l4
upd     the other files of ``rtl/upd``                upd-l4-test
win     ``rtl/win/*.v``                               win-l4
======= ============================================= ====================

The units ``fe-dual`` and ``tr-dual`` claim their files ahead of ``fe`` and
``tr``, so that a draw can take the dual-path files without the rest of
zr_fe and zr_tr. Their patterns also take files that a later split of the
dual path may add (``zr_fe_dual_lane.v``, for example). Run with the seed,
units and count of a draw on the RTL of that draw, the script gives the rows
of draw 1 again, and on the RTL of this release those of draw 3.

Drawing again
-------------

When the RTL of a unit changes so that its rows no longer apply, you give
the unit new rows with a new labelled draw over that unit alone, for
example:

.. code-block:: text

   make mutants-draw MUTANT_DRAW=3 MUTANT_UNITS="cpr foe" MUTANT_PER_CLASS=5

The script appends the rows below a line ``# Draw 3`` that names the seed,
the units and the count, numbers them after the last row of the table, and
refuses a label that is already there. Choose the units and the count
before you draw, and commit the table before you run any new row. A redraw
is a new draw that is taken as it comes. You never pick rows out of it,
drop a row, or draw again under another label to get other rows. The rows
of earlier draws stay in the table with their results, and those that no
longer apply leave ``MUTANT_CI``.

Running
-------

``make test-mutant-NN`` runs row ``NN``. ``dv/mutants/run.sh`` copies
``rtl``, ``dv``, ``mk``, ``sw`` and the ``Makefile`` into a temporary folder,
replaces the old text of the row by the new text, and runs the row's test
there. The old text must occur exactly once, so a row whose text no longer
exists fails. The row passes only when the test fails in simulation. A test
that passes, a build error and a wall-clock time-out (``MUTANT_TIMEOUT``,
1200 s by default) all fail the row, and the cycle watchdog of a testbench
counts as a failing test. ``make mutants-all`` runs every row and reports
each one. The rows listed in ``MUTANT_CI`` in ``mk/mutants.mk`` are part of
``make test``.

The copy takes the model and channel libraries of the tree (``build/model``
and ``build/chan``) with their file times, under the lock that guards their
build, so make rebuilds them only when the mutated file feeds them. The
copy also uses the compiler cache of the tree, so the C++ files that the
fault leaves unchanged, and the Verilator runtime, are not compiled again.
A bench is still built once for each row.

``make test-mutant-rows`` runs in ``make test`` and fails when a row of
``MUTANT_CI`` is missing from the table, when its drawn text does not occur
exactly once in its file, or when one of the units zr_cpr, zr_csr, zr_dmap,
zr_err, zr_fe, zr_foe, zr_mimo, zr_mon, zr_tr, zr_upd and zr_win has no row
in ``MUTANT_CI``. A change of the RTL that removes the text of a row
therefore fails the regression at once, and you give the unit a new draw.

Compiler cache
--------------

Every Verilator build compiles its C++ through ``ccache`` when it is
installed (``mk/ccache.mk``), and ``.ci/run`` installs it from Debian. The
cache is ``build/ccache``. Paths inside the tree are hashed relative to the
tree root, so a tree copy of a mutant row hits the entries of the tree. The
benches that compile the design in one compiler run
(``VM_PARALLEL_BUILDS=0``) gain only the runtime, because a fault changes
their one design file.

Results of draw 1
-----------------

Every row was run once with ``make test-mutant-NN`` on the RTL of the draw,
one row at a time with ``NPROC=2`` on a machine shared with other builds, so
the times are upper bounds. The 30 rows took 42 minutes of wall time. The
draw placed no row in zr_win.

== ========= ====== ====================== ================== ============ ======== ==========
ID Class     Unit   File                   Fault              Test         Time (s) Result
== ========= ====== ====================== ================== ============ ======== ==========
01 control   err    err/zr_err.v           swap reset value   err-l4            126 survived
02 control   mimo   mimo/zr_mimo.v         swap reset value   mimo-l4-test      419 killed
03 control   tr     tr/zr_tr_coef.v        invert condition   tr-l4             186 killed
04 control   cpr    cpr/zr_cpr.v           swap reset value   cpr-l4            212 killed
05 control   csr    csr/zr_csr.v           swap reset value   csr-regs          278 killed
06 control   foe    foe/zr_cordic.v        invert condition   foe-cordic         57 killed
07 control   err    err/zr_err.v           swap reset value   err-l4             59 killed
08 control   csr    csr/zr_csr.v           change comparison  csr-regs          154 killed
09 control   cpr    cpr/zr_cpr_search.v    invert condition   cpr-l4             79 killed
10 control   cpr    cpr/zr_cpr_unwrap.v    invert condition   cpr-l4             71 killed
11 control   fe     fe/zr_fe_pow.v         invert condition   fe-l4              27 killed
12 control   tr     tr/zr_tr_loop.v        change comparison  tr-l4              58 killed
13 control   upd    upd/zr_upd_coef.v      swap + and -       upd-l4-test        63 killed
14 control   cpr    cpr/zr_cpr_search.v    invert condition   cpr-l4             46 killed
15 control   upd    upd/zr_upd_host.v      change comparison  upd-l4-test        72 killed
16 datapath  foe    foe/zr_foe_est.v       off by one         foe-l4             39 killed
17 datapath  cpr    cpr/zr_cpr_search.v    swap + and -       cpr-l4             80 equivalent
18 datapath  cpr    cpr/zr_cpr_metric.v    swap + and -       cpr-l4             82 killed
19 datapath  tr     tr/zr_tr_loop.v        swap + and -       tr-l4              66 killed
20 datapath  dmap   dmap/zr_dmap.v         drop a term        dmap-l4            32 killed
21 datapath  foe    foe/zr_cordic.v        swap + and -       foe-cordic         32 killed
22 datapath  dmap   dmap/zr_dmap.v         swap + and -       dmap-l4            28 killed
23 datapath  foe    foe/zr_foe_est_smp.v   off by one         foe-l4             37 killed
24 datapath  foe    foe/zr_cordic.v        swap + and -       foe-cordic         30 killed
25 datapath  foe    foe/zr_cordic.v        swap + and -       foe-cordic         24 killed
26 datapath  cpr    cpr/zr_cpr_unwrap.v    swap + and -       cpr-l4             77 killed
27 datapath  cpr    cpr/zr_cpr_unwrap.v    off by one         cpr-l4             64 killed
28 datapath  foe    foe/zr_cordic.v        drop a term        foe-cordic         13 killed
29 datapath  dmap   dmap/zr_dmap.v         swap + and -       dmap-l4            14 killed
30 datapath  fe     fe/zr_fe_dc.v          swap + and -       fe-l4              18 killed
== ========= ====== ====================== ================== ============ ======== ==========

Results of draw 2
-----------------

Every row was run with ``make test-mutant-NN``, one at a time with
``NPROC=2``, at a load average of 20 to 26 on 8 cores. The table gives the
wall time and the processor time (user and system, summed over the build
jobs). The 20 rows took 14.4 minutes of wall time and 12.3 minutes of
processor time.

== ========= ====== ======================= ================== ================== ==== ==== ======
ID Class     Unit   File                    Fault              Test               Wall CPU  Result
                                                                                  (s)  (s)
== ========= ====== ======================= ================== ================== ==== ==== ======
31 control   cpr    cpr/zr_cpr.v            invert condition   cpr-l4               43   32 killed
32 control   mon    mon/zr_mon_snr.v        invert condition   mon-l4               36   27 killed
33 control   err    err/zr_err.v            swap reset value   err-l4               52   41 killed
34 control   mon    common/zr_recip.v       swap reset value   mon-recip            25   19 killed
35 control   mon    mon/zr_mon_tree.v       off by one         mon-l4               48   39 killed
36 control   err    err/zr_err.v            swap reset value   err-l4               63   54 killed
37 control   mon    mon/zr_mon_sing.v       invert condition   mon-l4               47   42 killed
38 control   foe    foe/zr_cordic.v         invert condition   foe-cordic           25   21 killed
39 control   reinit upd/zr_upd_reinit.v     off by one         upd-reinit-l4-test   96   86 killed
40 control   mon    mon/zr_mon_sing.v       change comparison  mon-l4               41   37 killed
41 datapath  foe    foe/zr_foe_est.v        swap reset value   foe-l4               34   28 killed
42 datapath  cpr    cpr/zr_cpr_search.v     swap + and -       cpr-l4               49   42 killed
43 datapath  mon    mon/zr_mon_snr.v        off by one         mon-l4               41   38 killed
44 datapath  cpr    cpr/zr_cpr_unwrap.v     swap + and -       cpr-l4               38   35 killed
45 datapath  mon    mon/zr_mon_tim.v        swap + and -       mon-l4               29   25 killed
46 datapath  foe    foe/zr_foe_est_smp.v    off by one         foe-l4               23   20 killed
47 datapath  mon    mon/zr_mon_snr.v        swap + and -       mon-l4               35   31 killed
48 datapath  foe    foe/zr_foe_est_smp.v    off by one         foe-l4               27   22 killed
49 datapath  reinit upd/zr_upd_reinit.v     swap + and -       upd-reinit-l4-test   89   83 killed
50 datapath  foe    foe/zr_cordic.v         swap + and -       foe-cordic           21   20 killed
== ========= ====== ======================= ================== ================== ==== ==== ======

The draw placed no row in zr_mon, zr_mon_block, zr_mon_lock, zr_mon_los,
zr_err_amp, zr_cpr_metric, zr_foe, zr_derot, zr_foe_nco, zr_sincos,
zr_upd_reinit_tap and zr_upd_reinit_sat. Row 36 is the fault of row 01,
drawn again on the line as it is now formatted.

Rows 34, 36 and 39 are killed by checks added to their unit tests from the
unit chapters, listed below.

============ ================================== ==============================================
Row          Test                               New check
============ ================================== ==============================================
34           mon-recip                          ``busy``, ``done`` and ``quo`` read 0 in reset,
                                                for 64 idle cycles after reset and after a
                                                reset while busy, and a start in the first
                                                cycle after reset gives the right quotient
36           err-l4 (and err-l8, err-l52)       ``err_sb``, ``err_ep`` and ``err_rung`` read 0
                                                in reset and until the first beat after reset
                                                reaches the outputs
39           upd-reinit-l4-test (and the 8-lane 16 reinits on each branch ``t`` = 0 to 3 of the
             tests)                             divisor scaling, from X taps whose DC gains
                                                are chosen for that branch. No other case
                                                reached ``t`` = 0
============ ================================== ==============================================

Results of draw 3
-----------------

Draw 3 was made on RTL in which zr_upd copies its inputs for every
coefficient and zr_fe, zr_tr and zr_win carry the dual path of sample-domain
commits. Every row was run once with ``make test-mutant-NN`` and
``NPROC=2`` at a load average of 20 to 34 on 8 cores, so the processor time
(user and system) is the figure to compare. Rows 55, 57, 58 and 60 ran with
the zr_fe, zr_win and zr_upd benches at unoptimized C++ (see Run time in
doc/test_plan.rst), and the other rows with the benches as they were before.
The ten rows took 14.9 minutes of processor time.

== ========= ======= ======================= ================== ============ ==== ==== ==========
ID Class     Unit    File                    Fault              Test         Wall CPU  Result
                                                                             (s)  (s)
== ========= ======= ======================= ================== ============ ==== ==== ==========
51 control   upd     upd/zr_upd_coef.v       swap + and -       upd-l4-test   159  104 killed
52 control   fe-dual fe/zr_fe_dual.v         invert condition   fe-l4         433  112 killed
53 control   upd     upd/zr_upd.v            swap reset value   upd-l4-test   643  106 killed
54 control   fe-dual fe/zr_fe_dual.v         invert condition   fe-l4         576   99 killed
55 control   fe-dual fe/zr_fe_dual.v         change comparison  fe-l4         383   68 equivalent
56 datapath  upd     upd/zr_upd_host.v       swap + and -       upd-l4-test   689  112 killed
57 datapath  fe-dual fe/zr_fe_dual.v         swap + and -       fe-l4         367   59 equivalent
58 datapath  win     win/zr_win.v            drop a term        win-l4        287   58 killed
59 datapath  upd     upd/zr_upd_coef.v       swap + and -       upd-l4-test   585  103 killed
60 datapath  upd     upd/zr_upd_coef.v       swap + and -       upd-l4-test   302   72 killed
== ========= ======= ======================= ================== ============ ==== ==== ==========

The draw placed no row in ``zr_tr_dual.v``, ``zr_upd_rsym.v`` or
``zr_upd_slice.v``. The datapath pool of the four units held only six
lines, so five of them were drawn. Row 51 counts as control logic because
its enable mask ``s2_a_en`` names a control signal, although the fault swaps
the sign of a gradient term. Rows 55 and 57 are equivalent, so no test can
tell them from the design and no check was written for them.

Row 52 inverts the condition under which a dual-path slot of zr_fe takes
the valid bit of its beat. Since each slot became a module of its own it
survives fe-l4. fe-dual-l4, which compares every slot of ``fe_dual_*`` with
the C model in every cycle, kills it at cycle 23 (slot 16 of
``fe_dual_xi`` shows -368 where the model holds 0), so the row names
fe-dual-l4, and ``make test-mutant-52`` passes with it.

Results of draws 4 to 7
-----------------------

Every row was run with ``make test-mutant-NN`` and ``NPROC=2``, two rows at
a time, with the compiler cache of the tree. Rows 67, 68 and 73 ran at a
load average of 35 to 51 on 8 cores with the memory nearly full, and the
other rows at 20 to 30. Rows 63 and 64 ran into the time-out of 1200 s at
the higher load and were run with ``MUTANT_TIMEOUT=3600``. The first row on each
bench compiled the whole bench, and the later rows took the unchanged C++
from the cache, so rows 69 to 72 each took about 5 s of processor time.

== ========= ==== ======================= ================== ============= ==== ==== ==========
ID Class     Unit File                    Fault              Test          Wall CPU  Result
                                                                           (s)  (s)
== ========= ==== ======================= ================== ============= ==== ==== ==========
61 control   csr  csr/zr_csr_bank.v       change comparison  csr-pslverr    311   78 killed
62 control   csr  csr/zr_csr.v            swap reset value   csr-commit-l4   51   14 killed
63 control   csr  csr/zr_csr.v            swap reset value   csr-regs       242   79 killed
64 datapath  csr  csr/zr_csr_seq.v        swap + and -       csr-commit-l4  249   73 killed
65 datapath  csr  csr/zr_csr_cnt64.v      swap + and -       csr-regs        56   13 killed
66 datapath  csr  csr/zr_csr_cnt64.v      drop a term        csr-regs        65   17 killed
67 control   dmap dmap/zr_dmap.v          invert condition   dmap-l4        224   36 killed
68 control   dmap dmap/zr_dmap.v          swap reset value   dmap-l4        577   62 killed
69 control   dmap dmap/zr_dmap.v          change comparison  dmap-l4         20    5 equivalent
70 datapath  dmap dmap/zr_dmap.v          drop a term        dmap-l4         21    5 killed
71 datapath  dmap dmap/zr_dmap.v          off by one         dmap-l4         25    4 killed
72 datapath  dmap dmap/zr_dmap.v          drop a term        dmap-l4         19    4 killed
73 control   mon  mon/zr_mon_sing.v       swap reset value   mon-l4         809  168 killed
74 control   mon  mon/zr_mon_snr.v        swap reset value   mon-l4          30    8 killed
75 control   mon  mon/zr_mon_snr.v        invert condition   mon-l4          33    8 killed
76 datapath  mon  mon/zr_mon_snr.v        swap + and -       mon-l4          39    8 killed
77 datapath  mon  mon/zr_mon_tim.v        swap + and -       mon-l4          28    7 killed
78 datapath  mon  mon/zr_mon_tree.v       drop a term        mon-l4          26    7 killed
79 control   upd  upd/zr_upd.v            swap + and -       upd-l4-test     91   22 killed
80 control   upd  upd/zr_upd.v            swap reset value   upd-l4-test     61   24 killed
81 control   upd  upd/zr_upd_rsym.v       change comparison  upd-l4-test     90   23 killed
82 datapath  upd  upd/zr_upd_coef.v       swap + and -       upd-l4-test     36   23 killed
83 datapath  upd  upd/zr_upd_host.v       swap + and -       upd-l4-test     82   21 killed
84 datapath  upd  upd/zr_upd_coef.v       swap + and -       upd-l4-test    275   24 killed
== ========= ==== ======================= ================== ============= ==== ==== ==========

csr-regs runs at 8 lanes, where every MSEL value is allowed, so it cannot
kill row 61, and it never reads ``STATUS`` after an arm, where the fault of
row 62 keeps DONE set. The two rows name the 4-lane tests csr-pslverr (a
refused MSEL) and csr-commit-l4 (``STATUS`` after an arm), and both kill
them.

Rows 77, 80, 82, 83 and 84 carry the same text, fault and test as rows 45,
53, 59, 56 and 60, because these lines did not change.

Results of draws 8 to 12
------------------------

Every row was run with ``make test-mutant-NN`` on the RTL of this release.

===== ========= ====== ========================= ================== ======== ========
Row   Class     Unit   File                      Fault              Test     Result
===== ========= ====== ========================= ================== ======== ========
85    control   fe     fe/zr_fe_gain.v           change comparison  fe-l4    survived
86    control   fe     fe/zr_fe_gs.v             change comparison  fe-l4    survived
87    datapath  fe     fe/zr_fe_pow.v            swap + and -       fe-l4    killed
88    datapath  fe     fe/zr_fe_pow.v            swap + and -       fe-l4    killed
89    control   tr     tr/zr_tr_loop.v           change comparison  tr-l4    killed
90    control   tr     tr/zr_tr_farrow.v         invert condition   tr-l4    killed
91    datapath  tr     tr/zr_tr_coef.v           drop a term        tr-l4    killed
92    datapath  tr     tr/zr_tr_coef.v           swap + and -       tr-l4    killed
93    control   err    err/zr_err.v              swap reset value   err-l4   killed
94    control   err    err/zr_err.v              swap reset value   err-l4   survived
95    datapath  err    err/zr_err.v              swap + and -       err-l4   killed
96    control   cpr    cpr/zr_cpr_unwrap.v       invert condition   cpr-l4   killed
97    control   cpr    cpr/zr_cpr_unwrap.v       swap reset value   cpr-l4   killed
98    datapath  cpr    cpr/zr_cpr_unwrap.v       drop a term        cpr-l4   killed
99    datapath  cpr    cpr/zr_cpr_unwrap.v       swap + and -       cpr-l4   killed
100   control   foe    foe/zr_foe_est.v          swap reset value   foe-l4   killed
101   control   foe    foe/zr_foe.v              change comparison  foe-l4   killed
102   datapath  foe    foe/zr_foe_est_smp.v      off by one         foe-l4   killed
103   datapath  foe    foe/zr_foe_est_pair.v     off by one         foe-l4   killed
===== ========= ====== ========================= ================== ======== ========

Rows in make test
-----------------

``.ci/run`` must take at most 30 minutes on 8 cores and under 90 minutes
on 2 cores. The rows in ``MUTANT_CI`` in ``mk/mutants.mk`` are these:

* the 21 killed rows of draw 1 whose text still applies: 02 to 06, 08, 11,
  12, 15 and 19 to 30,
* the 16 cheapest rows of draw 2 by processor time (476 s together) less
  row 42: 31 to 35, 38, 40, 41, 43 to 48 and 50,
* every killed row of draw 3 whose text still applies: 51 to 53, 56 and 58
  to 60,
* every killed row of draws 4 to 7 except the five repeated rows: 61 to 68,
  70 to 76, 78, 79 and 81,
* every killed row of draws 8 to 12: 87 to 93 and 95 to 103.

Rows 36, 37, 39 and 49 of draw 2 (54, 42, 86 and 83 s) run only in ``make
mutants-all``. The checks that kill rows 36 and 39 are part of err-l4 and
upd-reinit-l4-test, which ``make test`` runs in any case. With the zr_fe,
zr_win, zr_err and zr_upd benches built at ``-O0`` in one compiler run, a
row of draw 3 takes about 45 s (fe-l4), 40 s (win-l4) or 55 s (upd-l4-test)
of processor time, so eight such rows add about 7 minutes of one core. Rows 06, 11, 15, 20, 30 and 33, one on each bench that
moved to ``-O0``, are still killed on it. Rows 11, 51 and 58 are killed with
the single compiler run in 44, 54 and 36 s of processor time.

Rows that no longer apply
-------------------------

``run.sh`` refuses the rows below on the RTL of this release, so they are out
of ``MUTANT_CI``. A new labelled draw over ``fe-dual`` would give the new
slot files of the zr_fe dual path their rows, and it was not made in this
release.

===== ======================================================================
Row   Reason
===== ======================================================================
01    The drawn text no longer exists
07    The drawn text occurs more than once, because ``cma_cnt`` is now also
      cleared by a Y reinit
09    The drawn text no longer exists
10    The drawn text occurs more than once
13    The gradient sum of ``zr_upd_coef.v`` was rewritten when zr_upd began
      to register a copy of its inputs for every coefficient
14    The drawn text no longer exists
16    The drawn text no longer exists
17    The drawn text no longer exists
18    The drawn text no longer exists
42    The search of zr_cpr builds each window with generate loops, so the
      text sits in a ``localparam``, where the fault gives a select out of
      range that Verilator refuses, and a build error is no kill
54    The text is gone since each slot of the zr_fe dual path became a
      module of its own with its own copy of the settings
55    The text moved to ``zr_fe_dual_gs.v`` in the same change
57    The text is gone since the same change
===== ======================================================================

Rows that are not killed
------------------------

The rows below were not killed by the test they name. Row 01 is the one
waiver used, so one of the two waivers is still unused. The three survivors
85, 86 and 94 stay out of ``MUTANT_CI``.

==== =========== ==================================================================
Row  Status      Reason
==== =========== ==================================================================
01   Waived      It resets ``s2_ep`` in zr_err to all ones instead of zero. The
                 value reaches ``err_ep`` for one cycle after reset on a beat whose
                 valid bit in ``err_sb`` is low, and zr_upd reads an epoch only
                 with a valid beat, so nothing at the ports of zr_top changes. The
                 zr_err chapter says the slot epochs are reset, so draw 2 drew the
                 fault again as row 36, which the reset check of err-l4 kills.
17   Equivalent  It turns ``index = n + w`` into ``index = n - w`` in the window
                 sum of zr_cpr_search. ``w`` runs from ``-WIN_HALF`` to
                 ``WIN_HALF``, so both forms visit the same sub-blocks and the
                 full-precision sum is unchanged.
55   Equivalent  It turns ``>`` into ``>=`` in the upper saturation test of the
                 Gram-Schmidt output of zr_fe_dual (``pi_half`` against
                 ``SMP_MAX``). The forms differ only when the rounded value equals
                 ``SMP_MAX``, and then both branches give ``SMP_MAX``.
57   Equivalent  It widens the zero fill of the unused top slot of ``dual_out`` in
                 zr_fe_dual from ``ZR_SMP_W`` bits to three times that, and the
                 fill is truncated to the same zeros. The line is a replication
                 width, which ``draw.py`` means to leave out, but the formatter
                 places the width on a line of its own, where the script does not
                 see the replication. The filter is left as it is, so that the
                 script still gives the rows of the earlier draws.
69   Equivalent  It turns ``value > INNER_EDGE`` into ``value >= INNER_EDGE`` in
                 the sign LLR of a 16QAM lane in zr_dmap. At ``value`` = 256 the
                 outer segment gives 8 x 256 - 1024 and the inner segment 4 x 256,
                 the same 1024, because the piecewise-linear LLR is continuous at
                 the edge.
85   Survived    It turns ``>`` into ``>=`` at the positive clamp of the lane gain.
                 The clamped value is the same, but the saturation flag is set one
                 count earlier, and fe-l4 never produces a product that rounds
                 exactly to the largest sample, so the row is a gap of the test.
86   Equivalent  It lets the group sum of the Gram-Schmidt stage read index
     at 4 lanes  ``ZR_SMPS``, which no group reaches at 4 lanes.
94   Survived    It starts the amplitude loop of zr_err with a valid update in the
                 first cycle after reset. err-l4 does not see it, and the cause was
                 not looked into.
==== =========== ==================================================================
