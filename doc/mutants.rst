Mutants
=======

A mutant is a deliberate test bug. It is applied to a copy of the tree,
never as a switch in the product, and shows whether the unit tests catch a
fault of that kind. ``dv/mutants/mutants.txt`` holds the rows of labelled
draws, each drawn from the RTL of a list of units and committed before any
of its rows was run.

===== ======= ===================================================================
Draw  Rows    Units
===== ======= ===================================================================
1     01-30   zr_cpr, zr_csr, zr_dmap, zr_err, zr_fe, zr_foe, zr_mimo, zr_tr,
              zr_upd and zr_win, 15 control and 15 datapath lines
2     31-50   zr_mon with the serial reciprocal, the Y reinit engine, zr_err,
              zr_cpr and zr_foe, 10 control and 10 datapath lines
3     51-60   zr_upd, zr_win with the alternate window, ``zr_fe_dual.v`` and
              ``zr_tr_dual.v``, 5 control and 5 datapath lines
4     61-66   zr_csr, 3 control and 3 datapath lines
5     67-72   zr_dmap, 3 control and 3 datapath lines
6     73-78   zr_mon with the serial reciprocal, 3 control and 3 datapath lines
7     79-84   zr_upd without the Y reinit engine, 3 control and 3 datapath lines
8     85-88   zr_fe, 2 control and 2 datapath lines
9     89-92   zr_tr, 2 control and 2 datapath lines
10    93-95   zr_err, 2 control lines and the 1 datapath line drawn
11    96-99   zr_cpr, 2 control and 2 datapath lines
12    100-103 zr_foe, 2 control and 2 datapath lines
13    104-108 Group ``include``: the functions of the shared include files, the
              3 control and the 2 datapath lines of the pool
14    109-112 Group ``dual``: the zr_fe dual-path files and
              ``zr_dual_track.v``, 3 control lines and the 1 datapath line
15    113-122 Group ``split``: the modules split out since the first draw, 5
              control and 5 datapath lines
===== ======= ===================================================================

Draws 4 to 12 were made on the RTL of this release, one for each unit whose
RTL changed after its last draw. Draws 13 to 15 cover the files that the
earlier draws could not reach, because their lines sit in functions, carry a
replication width or were moved into new files after the draw of their unit.

Drawing
-------

``dv/mutants/draw.py`` lists every line of the draw's units that a fault
operator applies to and whose text occurs exactly once in its file. It
leaves out declarations, port lists, loop headers, replication widths,
elaboration-time functions and the generated sine table. A line with a
condition, a comparison or a control name (valid, sideband, count, state,
epoch, commit, reset and the like) counts as control logic, and any other
line with arithmetic as datapath. Each list is shuffled by ``shuf`` with the
AES-256-CTR key stream of the draw's seed string (``zaratite-mutants`` for
draw 1, ``zaratite-mutants-draw-N`` for draw ``N``), and the first rows are
taken. The operator of a line is the first of this list, starting at the
line number modulo six, that changes the line:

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
fe-dual ``rtl/fe/zr_fe_dual*.v``,                     fe-l4
        ``rtl/common/zr_dual_track.v``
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

``fe-dual`` and ``tr-dual`` claim their files ahead of ``fe`` and ``tr``,
including files that a later split of the dual path may add. Run with the
seed, units and count of a draw on the RTL of that draw, the script gives
the rows of that draw again.

A group draws from a list of files across units, with a wider filter. It
also takes the lines of every function that the logic calls (a function
whose every call lies in a ``localparam`` or ``parameter`` declaration, or in
another such function, is left out as before), and it keeps a line with a
replication width, hiding the width from the fault operators so that a
fault never changes it. A row of a group names the unit of its file, or
``include`` for a header. Unit draws keep the filter above, so the rows of
draws 1 to 12 are given again unchanged.

======= =============================================== ====================
Group   Files                                           Test
======= =============================================== ====================
dual    ``rtl/fe/zr_fe_dual*.v`` and                    fe-l4
        ``rtl/common/zr_dual_track.v``
include ``zr_farrow.vh``, ``zr_params.vh``,             tr-l4 for
        ``zr_reinit.vh``, ``zr_sat_fn.vh``,             ``zr_farrow.vh``,
        ``zr_slot_fn.vh``, ``zr_sum_fn.vh`` and         fe-l4 for the sum
        ``zr_taps_fn.vh`` of ``rtl/include``            and saturation
                                                        functions
split   The zr_cpr search group and sum, the zr_foe     The test of the
        estimator sample and pair, ``zr_mimo_group.v``, file's unit
        ``zr_mon_sing_lane.v``, ``zr_tr_dual_slot.v``,
        ``zr_tr_farrow_pair.v``, the Y reinit tap and
        saturation, and the zr_win component, lane and
        pick modules
======= =============================================== ====================

``zr_params.vh`` and ``zr_reinit.vh`` hold only declarations, and the
functions of ``zr_slot_fn.vh`` and ``zr_taps_fn.vh`` run only at
elaboration, so the pool of ``include`` holds the lines of ``zr_farrow.vh``,
``zr_sat_fn.vh`` and ``zr_sum_fn.vh``. A declaration stays out of every
draw, because the testbenches read the same include files, so a fault in a
shared constant would move the bench with the design. ``zr_mon_sing_lane.v``,
``zr_upd_reinit_sat.v``, ``zr_win_lane.v`` and ``zr_win_pick.v`` have no line
that the filter takes.

When the RTL of a unit changes so that its rows no longer apply, you give
the unit a new labelled draw over that unit alone, for example:

.. code-block:: text

   make mutants-draw MUTANT_DRAW=3 MUTANT_UNITS="cpr foe" MUTANT_PER_CLASS=5

The script appends the rows below a line ``# Draw 3`` that names the seed,
the units or groups and the count, numbers them after the last row, and refuses a
label that is already there. Choose the units and the count before you
draw, and commit the table before you run any new row. A draw is taken as
it comes. You never pick rows out of it, drop a row, or draw again under
another label. Rows that no longer apply stay in the table with their
results and leave ``MUTANT_CI``.

Running
-------

``make test-mutant-NN`` runs row ``NN``. ``dv/mutants/run.sh`` copies
``rtl``, ``dv``, ``mk``, ``sw`` and the ``Makefile`` into a temporary folder,
replaces the old text of the row by the new text, which must occur exactly
once, and runs the row's test there. The row passes only when the test fails
in simulation. A test that passes, a build error and a wall-clock time-out
(``MUTANT_TIMEOUT``, 1200 s) all fail the row, and the cycle watchdog of a
testbench counts as a failing test. ``make mutants-all`` runs every row. The
rows of ``MUTANT_CI`` in ``mk/mutants.mk`` are part of ``make test``. To try
another test on a row, for example a test written to kill it, you give its
name in ``MUTANT_TEST``:

.. code-block:: text

   make test-mutant-109 MUTANT_TEST=fe-dual-l4

``make test-mutant-eqy-NN`` runs ``dv/mutants/prove.sh``, which applies row
``NN`` to a copy of ``rtl`` and compares every module that holds the line
(every module that calls the function, for a header) with the product at the
lane counts of the row's entry in ``MUTANT_EQY`` (``4+8`` gives 4 and then 8
lanes). eqy cuts both designs at the nets whose names match and proves each
partition with its ``sby`` strategy (``smtbmc yices``, k-induction to a
depth of 10). The registers of the copy start at any value, and those of the
product start undefined, so an output of the product that still depends on
its initial state is not compared. An undefined value in the logic of the
copy, such as a read past the end of an array, may take any value in every
cycle, so it can make a partition differ but never pass. A partition that
differs, one that is undecided and a run past 1200 s all fail the row.

The ``sat`` strategy that the harness used before is not sound for this use.
It starts the product registers undefined as well, but its miter then
accepts any value of the copy, so row 107, which fe-l4 kills, passed in
zr_fe_dc. With ``sby``, the partition ``group_s3`` of that row fails.
``make test-mutant-eqy-sound`` runs row 107 and passes only when eqy reports
a partition that is not equivalent, so run it after any change of the
harness.

A row whose fault moves values between named nets can give its module as
``module/pattern+pattern`` in ``MUTANT_EQY``. The module is then flattened,
and the nets whose names contain a pattern are left unmatched on both sides,
so that only the nets outside them are cut.
A module given as ``module=join`` is proved a net at a time. The bits of
each net form one partition, so the cut points stay the same and eqy starts
one solver run per net instead of one per bit. ``MUTANT_EQY`` is not part of
``make test``. Row 115 moves values between the nodes of the compressor
trees of zr_mimo, and eqy did not finish it in this form, so it is proved
by ``make test-mutant-sum-115`` instead. In the ``prove`` mode of sby each partition runs its base case
and its induction step at once, so ``NPROC=1`` keeps a proof on 2 cores.

A fault in a reset value cannot be proved by eqy, so row 109 has a miter of
its own. ``make test-mutant-miter-109`` runs ``dv/mutants/miter.sh``, which
copies ``rtl`` to ``build/mutants/miter-109`` twice, applies the row to the
second copy and gives every module there the suffix ``_mutant``. The wrappers
``zr_tr_dual_miter_fv`` and ``zr_fe_dual_miter_fv`` in ``dv/formal`` drive
the product and the mutant from the same inputs and reset, start in reset and
leave every register without reset free and independent in the two designs.
The tasks of ``dv/formal/dual_vld.sby`` close by k-induction (depth 8), one
for zr_tr_dual and one for each ADC lane of zr_fe_dual. Tasks ``tr_open``
and ``fe_open`` drop the commit rule of the wrappers and must fail on a window
assertion, which shows that the assertions can see the fault. A task that does not end as
expected, or runs past ``MUTANT_TIMEOUT``, fails the target, which is not part
of ``make test``. The seven tasks take about 340 s of processor time together
(22 s for ``tr``, 61 to 76 s for each lane of zr_fe_dual).

The copy takes the model and channel libraries of the tree (``build/model``
and ``build/chan``) with their file times, under the lock that guards their
build, and the compiler cache of the tree (``build/ccache``, through
``mk/ccache.mk``, with paths hashed relative to the tree root). So only what
the fault changes is compiled again, and a bench is still built once per
row. The benches that compile the design in one compiler run
(``VM_PARALLEL_BUILDS=0``) gain only the runtime from the cache.

``make test-mutant-rows`` runs in ``make test`` and fails when a row of
``MUTANT_CI`` is missing from the table, when its text does not occur
exactly once in its file, or when one of zr_cpr, zr_csr, zr_dmap, zr_err,
zr_fe, zr_foe, zr_mimo, zr_mon, zr_tr, zr_upd and zr_win has no row in
``MUTANT_CI``. A change of the RTL that removes the text of a row therefore
fails the regression at once. The rows name their line by its text, not its
number, so an edit elsewhere in the file leaves them applicable.

Results
-------

Every row was run with ``make test-mutant-NN`` on the RTL of its draw, with
``NPROC=2`` on a machine shared with other builds, so the times are upper
bounds. Draw 1 gives wall time only, draws 2 to 7 wall time and processor
time (user and system over the build jobs), and draws 8 to 12 were run on
the RTL of this release without recorded times. Draws 1 to 3 ran one row at
a time (draw 1 in 42 minutes, draw 2 in 14.4 minutes of wall and 12.3 of
processor time, draw 3 in 14.9 minutes of processor time), and draws 4 to 7
two rows at a time with the compiler cache of the tree. Rows 63 and 64 ran
into the time-out at a load average of 35 to 51 and were run with
``MUTANT_TIMEOUT=3600``. Rows 69 to 72 took about 5 s of processor time
each, because the unchanged C++ came from the cache. Draws 13 to 15 ran one
row at a time through the shared build slots. Their wall time is that of the
test in the copy, and their processor time that of the whole row, taken with
``time``. Row 85 was run again with fe-gain-l4 and row 94 with err-reset-l4,
the tests that kill them.

===== ========= ======== ======================== ================== =================== ===== ===== ===========
ID    Class     Unit     File                     Fault              Test                Wall  CPU   Result
                                                                                         (s)   (s)
===== ========= ======== ======================== ================== =================== ===== ===== ===========
01    control   err      err/zr_err.v             swap reset value   err-l4              126         survived
02    control   mimo     mimo/zr_mimo.v           swap reset value   mimo-l4-test        419         killed
03    control   tr       tr/zr_tr_coef.v          invert condition   tr-l4               186         killed
04    control   cpr      cpr/zr_cpr.v             swap reset value   cpr-l4              212         killed
05    control   csr      csr/zr_csr.v             swap reset value   csr-regs            278         killed
06    control   foe      foe/zr_cordic.v          invert condition   foe-cordic          57          killed
07    control   err      err/zr_err.v             swap reset value   err-l4              59          killed
08    control   csr      csr/zr_csr.v             change comparison  csr-regs            154         killed
09    control   cpr      cpr/zr_cpr_search.v      invert condition   cpr-l4              79          killed
10    control   cpr      cpr/zr_cpr_unwrap.v      invert condition   cpr-l4              71          killed
11    control   fe       fe/zr_fe_pow.v           invert condition   fe-l4               27          killed
12    control   tr       tr/zr_tr_loop.v          change comparison  tr-l4               58          killed
13    control   upd      upd/zr_upd_coef.v        swap + and -       upd-l4-test         63          killed
14    control   cpr      cpr/zr_cpr_search.v      invert condition   cpr-l4              46          killed
15    control   upd      upd/zr_upd_host.v        change comparison  upd-l4-test         72          killed
16    datapath  foe      foe/zr_foe_est.v         off by one         foe-l4              39          killed
17    datapath  cpr      cpr/zr_cpr_search.v      swap + and -       cpr-l4              80          equivalent
18    datapath  cpr      cpr/zr_cpr_metric.v      swap + and -       cpr-l4              82          killed
19    datapath  tr       tr/zr_tr_loop.v          swap + and -       tr-l4               66          killed
20    datapath  dmap     dmap/zr_dmap.v           drop a term        dmap-l4             32          killed
21    datapath  foe      foe/zr_cordic.v          swap + and -       foe-cordic          32          killed
22    datapath  dmap     dmap/zr_dmap.v           swap + and -       dmap-l4             28          killed
23    datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4              37          killed
24    datapath  foe      foe/zr_cordic.v          swap + and -       foe-cordic          30          killed
25    datapath  foe      foe/zr_cordic.v          swap + and -       foe-cordic          24          killed
26    datapath  cpr      cpr/zr_cpr_unwrap.v      swap + and -       cpr-l4              77          killed
27    datapath  cpr      cpr/zr_cpr_unwrap.v      off by one         cpr-l4              64          killed
28    datapath  foe      foe/zr_cordic.v          drop a term        foe-cordic          13          killed
29    datapath  dmap     dmap/zr_dmap.v           swap + and -       dmap-l4             14          killed
30    datapath  fe       fe/zr_fe_dc.v            swap + and -       fe-l4               18          killed
31    control   cpr      cpr/zr_cpr.v             invert condition   cpr-l4              43    32    killed
32    control   mon      mon/zr_mon_snr.v         invert condition   mon-l4              36    27    killed
33    control   err      err/zr_err.v             swap reset value   err-l4              52    41    killed
34    control   mon      common/zr_recip.v        swap reset value   mon-recip           25    19    killed
35    control   mon      mon/zr_mon_tree.v        off by one         mon-l4              48    39    killed
36    control   err      err/zr_err.v             swap reset value   err-l4              63    54    killed
37    control   mon      mon/zr_mon_sing.v        invert condition   mon-l4              47    42    killed
38    control   foe      foe/zr_cordic.v          invert condition   foe-cordic          25    21    killed
39    control   reinit   upd/zr_upd_reinit.v      off by one         upd-reinit-l4-test  96    86    killed
40    control   mon      mon/zr_mon_sing.v        change comparison  mon-l4              41    37    killed
41    datapath  foe      foe/zr_foe_est.v         swap reset value   foe-l4              34    28    killed
42    datapath  cpr      cpr/zr_cpr_search.v      swap + and -       cpr-l4              49    42    killed
43    datapath  mon      mon/zr_mon_snr.v         off by one         mon-l4              41    38    killed
44    datapath  cpr      cpr/zr_cpr_unwrap.v      swap + and -       cpr-l4              38    35    killed
45    datapath  mon      mon/zr_mon_tim.v         swap + and -       mon-l4              29    25    killed
46    datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4              23    20    killed
47    datapath  mon      mon/zr_mon_snr.v         swap + and -       mon-l4              35    31    killed
48    datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4              27    22    killed
49    datapath  reinit   upd/zr_upd_reinit.v      swap + and -       upd-reinit-l4-test  89    83    killed
50    datapath  foe      foe/zr_cordic.v          swap + and -       foe-cordic          21    20    killed
51    control   upd      upd/zr_upd_coef.v        swap + and -       upd-l4-test         159   104   killed
52    control   fe-dual  fe/zr_fe_dual.v          invert condition   fe-dual-l4          433   112   killed
53    control   upd      upd/zr_upd.v             swap reset value   upd-l4-test         643   106   killed
54    control   fe-dual  fe/zr_fe_dual.v          invert condition   fe-l4               576   99    killed
55    control   fe-dual  fe/zr_fe_dual.v          change comparison  fe-l4               383   68    equivalent
56    datapath  upd      upd/zr_upd_host.v        swap + and -       upd-l4-test         689   112   killed
57    datapath  fe-dual  fe/zr_fe_dual.v          swap + and -       fe-l4               367   59    equivalent
58    datapath  win      win/zr_win.v             drop a term        win-l4              287   58    killed
59    datapath  upd      upd/zr_upd_coef.v        swap + and -       upd-l4-test         585   103   killed
60    datapath  upd      upd/zr_upd_coef.v        swap + and -       upd-l4-test         302   72    killed
61    control   csr      csr/zr_csr_bank.v        change comparison  csr-pslverr         311   78    killed
62    control   csr      csr/zr_csr.v             swap reset value   csr-commit-l4       51    14    killed
63    control   csr      csr/zr_csr.v             swap reset value   csr-regs            242   79    killed
64    datapath  csr      csr/zr_csr_seq.v         swap + and -       csr-commit-l4       249   73    killed
65    datapath  csr      csr/zr_csr_cnt64.v       swap + and -       csr-regs            56    13    killed
66    datapath  csr      csr/zr_csr_cnt64.v       drop a term        csr-regs            65    17    killed
67    control   dmap     dmap/zr_dmap.v           invert condition   dmap-l4             224   36    killed
68    control   dmap     dmap/zr_dmap.v           swap reset value   dmap-l4             577   62    killed
69    control   dmap     dmap/zr_dmap.v           change comparison  dmap-l4             20    5     equivalent
70    datapath  dmap     dmap/zr_dmap.v           drop a term        dmap-l4             21    5     killed
71    datapath  dmap     dmap/zr_dmap.v           off by one         dmap-l4             25    4     killed
72    datapath  dmap     dmap/zr_dmap.v           drop a term        dmap-l4             19    4     killed
73    control   mon      mon/zr_mon_sing.v        swap reset value   mon-l4              809   168   killed
74    control   mon      mon/zr_mon_snr.v         swap reset value   mon-l4              30    8     killed
75    control   mon      mon/zr_mon_snr.v         invert condition   mon-l4              33    8     killed
76    datapath  mon      mon/zr_mon_snr.v         swap + and -       mon-l4              39    8     killed
77    datapath  mon      mon/zr_mon_tim.v         swap + and -       mon-l4              28    7     killed
78    datapath  mon      mon/zr_mon_tree.v        drop a term        mon-l4              26    7     killed
79    control   upd      upd/zr_upd.v             swap + and -       upd-l4-test         91    22    killed
80    control   upd      upd/zr_upd.v             swap reset value   upd-l4-test         61    24    killed
81    control   upd      upd/zr_upd_rsym.v        change comparison  upd-l4-test         90    23    killed
82    datapath  upd      upd/zr_upd_coef.v        swap + and -       upd-l4-test         36    23    killed
83    datapath  upd      upd/zr_upd_host.v        swap + and -       upd-l4-test         82    21    killed
84    datapath  upd      upd/zr_upd_coef.v        swap + and -       upd-l4-test         275   24    killed
85    control   fe       fe/zr_fe_gain.v          change comparison  fe-gain-l4          11    13    killed
86    control   fe       fe/zr_fe_gs_acc.v        change comparison  fe-gs-x             1     2     killed
87    datapath  fe       fe/zr_fe_pow.v           swap + and -       fe-l4                           killed
88    datapath  fe       fe/zr_fe_pow.v           swap + and -       fe-l4                           killed
89    control   tr       tr/zr_tr_loop.v          change comparison  tr-l4                           killed
90    control   tr       tr/zr_tr_farrow.v        invert condition   tr-l4                           killed
91    datapath  tr       tr/zr_tr_coef.v          drop a term        tr-l4                           killed
92    datapath  tr       tr/zr_tr_coef.v          swap + and -       tr-l4                           killed
93    control   err      err/zr_err.v             swap reset value   err-l4                          killed
94    control   err      err/zr_err.v             swap reset value   err-reset-l4        5     9     killed
95    datapath  err      err/zr_err.v             swap + and -       err-l4                          killed
96    control   cpr      cpr/zr_cpr_unwrap.v      invert condition   cpr-l4                          killed
97    control   cpr      cpr/zr_cpr_unwrap.v      swap reset value   cpr-l4                          killed
98    datapath  cpr      cpr/zr_cpr_unwrap.v      drop a term        cpr-l4                          killed
99    datapath  cpr      cpr/zr_cpr_unwrap.v      swap + and -       cpr-l8                          killed
100   control   foe      foe/zr_foe_est.v         swap reset value   foe-l4                          killed
101   control   foe      foe/zr_foe.v             change comparison  foe-l4                          killed
102   datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4                          killed
103   datapath  foe      foe/zr_foe_est_pair.v    off by one         foe-l4                          killed
104   control   include  include/zr_sum_fn.vh     change comparison  fe-l4               13    16    killed
105   control   include  include/zr_farrow.vh     change comparison  tr-l4               17    30    equivalent
106   control   include  include/zr_sat_fn.vh     change comparison  fe-l4               12    15    equivalent
107   datapath  include  include/zr_sum_fn.vh     swap + and -       fe-l4               12    15    killed
108   datapath  include  include/zr_sum_fn.vh     swap + and -       fe-l4               14    17    killed
109   control   fe-dual  common/zr_dual_track.v   swap reset value   fe-l4               12    16    equivalent
110   control   fe-dual  fe/zr_fe_dual_smp.v      invert condition   fe-l4               11    14    killed
111   control   fe-dual  fe/zr_fe_dual_gs.v       invert condition   fe-l4               9     12    killed
112   datapath  fe-dual  fe/zr_fe_dual_tap.v      swap + and -       fe-l4               12    15    killed
113   control   mimo     mimo/zr_mimo_group.v     swap + and -       mimo-l4-test        51    69    killed
114   control   foe      foe/zr_foe_est_smp.v     change comparison  foe-l4              9     13    equivalent
115   control   mimo     mimo/zr_mimo_group.v     change comparison  mimo-l4-test        50    72    equivalent
116   control   foe      foe/zr_foe_est_smp.v     change comparison  foe-l4              8     13    killed
117   control   tr-dual  tr/zr_tr_dual_slot.v     invert condition   tr-l4               18    31    killed
118   datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4              8     13    killed
119   datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4              9     13    killed
120   datapath  foe      foe/zr_foe_est_smp.v     off by one         foe-l4              9     12    killed
121   datapath  foe      foe/zr_foe_est_smp.v     swap + and -       foe-l4              10    13    killed
122   datapath  tr-dual  tr/zr_tr_dual_slot.v     swap + and -       tr-l4               21    34    killed
===== ========= ======== ======================== ================== =================== ===== ===== ===========

The unit tests gained these checks from the unit chapters to kill rows of
draws 2, 8, 10 and 11:

============ ================================== ==============================================
Row          Test                               Check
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
85           fe-gain-l4                         Lane gains that put a product exactly on
                                                2047 and -2048 and one LSB either side, ADC
                                                values chosen next to both clamps, every
                                                sample and ``fe_sat`` against the chapter
86           fe-gs-x                            zr_fe_gs at 4, 8 and 52 lanes in Icarus
                                                Verilog, with every output known in every
                                                cycle from the end of the pipeline fill
94           err-reset-l4                       ``upd_reinit_done`` is driven low, so the
                                                amplitude loop integrates over the valid beats
                                                after each reset. The test fails unless an RDE
                                                beat and a rung above 0 were seen
97           cpr-l4 (and cpr-l8)                ``cpr_slip_cnt`` and ``cpr_slip_idx`` read 0
                                                after a reset of 2, 3 and 4 edges in
                                                mid-traffic at 0.19 turn, until the first
                                                symbol after the reset reaches the outputs
============ ================================== ==============================================

Row 36 is the fault of row 01, drawn again on the line as it is now
formatted. Row 51 counts as control logic because its enable mask
``s2_a_en`` names a control signal, although the fault swaps the sign of a
gradient term. The datapath pool of draw 3 held six lines, so five were
drawn. Row 52 survives fe-l4 and is killed by fe-dual-l4 at cycle 23 (slot 16
of ``fe_dual_xi`` shows -368 where the model holds 0), so the row names
fe-dual-l4. Its line now stands in ``rtl/common/zr_dual_track.v``, the slot
tracking that zr_fe_dual and zr_tr_dual share, so ``mutants.txt`` names that
file, and fe-dual-l4 still kills the row there. csr-regs runs at 8 lanes,
where every ``MSEL`` value is allowed, and never reads ``STATUS`` after an
arm, so rows 61 and 62 name the 4-lane tests csr-pslverr and csr-commit-l4.
Rows 77, 80, 82, 83 and 84 repeat the text, fault and test of rows 45, 53,
59, 56 and 60, and rows 118, 119 and 120 those of rows 23, 48 and 46.

Row 97 names its line with the indentation that the line has in
``zr_cpr_unwrap.v``, because the reset of ``slip_vld_q``, added with the slip
counter, contains the drawn text. The fault makes the unwrap take the first
cycle after reset as a valid beat. In that cycle it compares the phase held
in ``theta_q``, which has no reset, with the reset reference, and counts a
slip when the two lie farther apart than the threshold. After the power-up
reset of four edges that phase comes from random initial values, so cpr-l4
killed the row only on seeds that put it far from the reference. When
zr_cpr_search gave every group its own valid line, Verilator drew different
initial values on the fixed seed, and cpr-l4 passed.

cpr-l4 therefore also resets zr_cpr in mid-traffic at a steady phase of 0.19
turn, for two, three and four rising edges, and checks that no slip count and
no slip index show before the first symbol after the reset reaches the
outputs. Two edges is the shortest reset that the reset synchronizer of
zr_top gives. After a reset of two or three edges ``theta_q`` still holds the
estimate of the traffic, 24/128 turn, so the fault counts a slip on every
seed. cpr-l4 kills the row at cycle 49, through the reference and the
assertion ``slip_range`` of the zr_cpr checker (``make test-mutant-97``,
16 s). A reset of four or more edges empties the search pipeline first, so
the held phase is 0 and the fault shows nothing.

Row 99 steps a negative deviation of the unwrap the wrong way. Since the
slip rule counts an event once and the cpr-l4 stimulus was changed with it,
the 4-lane test no longer reaches such a step, so the row names cpr-l8,
which kills it (``make test-mutant-99``). cpr-l52 does not kill it either.

Row 85 makes ``fe_sat`` count a sample whose rounded product is exactly
2047, which fe-l4 never produces at unit gain. fe-gain-l4 kills it, so the
row names that test.

Row 94 gives the amplitude loop of zr_err an update in the first cycle after
reset, which moves ``M2`` by a sixteenth of the power held in the slot
registers that have no reset. In err-reset-l4 that power is noise in one copy
and zero in the other, so the errors of the copies differ from the first
valid beats after the power-up reset (cycle 19), and the row names that test.

Row 104 lets the group sum read one term past the beat, which
reads as an undefined value in simulation. Row 113 counts as control logic
because the generate condition it changes is a comparison.

Row 86 lets each group of the Gram-Schmidt block sums take one more term,
index ``ZR_SMPS`` of the squares ``sq_*_s10``. The line moved into
``zr_fe_gs_acc.v`` when zr_fe_gs was split, so ``mutants.txt`` names that
file. A group holds 16 samples, so the last group reaches index ``ZR_SMPS``
at 4 and 52 lanes (8 and 104 samples a beat) and ends just below it at 8
lanes, where the fault changes nothing. At 4 and 52 lanes the fault reads
past the end of the arrays, which gives x in Verilog and leaves a synthesis
tool free to choose any value. Verilator reads such an element as 0, also
with ``--x-assign unique`` and ``+verilator+rand+reset+2``, so fe-l4 does
not kill the row (``make test-mutant-86 MUTANT_TEST=fe-l4``). fe-gs-x
simulates zr_fe_gs in Icarus Verilog, which keeps the x, and fails when an
output is unknown. The x reaches the coefficients at the first update, and
fe-gs-x kills the row at 4 and 52 lanes (``make test-mutant-86``, 1 s). The
harness of Running agrees. ``dv/mutants/prove.sh 86 4 zr_fe_gs_acc=join``
finds the six group sum partitions of zr_fe_gs_acc not equivalent, and
``dv/mutants/prove.sh 86 8 zr_fe_gs_acc=join`` proves the module equivalent
at 8 lanes (135 partitions, 79 s).

No row was drawn in zr_mon, zr_mon_block, zr_mon_lock, zr_mon_los,
zr_err_amp, zr_cpr_metric, zr_foe, zr_derot, zr_foe_nco, zr_sincos,
zr_upd_reinit_tap and zr_upd_reinit_sat by draw 2, in ``zr_tr_dual.v``,
``zr_upd_rsym.v`` or ``zr_upd_slice.v`` by draw 3, or in zr_win by draw 1.
Draw 14 drew no row in ``zr_fe_dual.v`` and ``zr_fe_dual_lane.v``, and draw
15 none in the zr_cpr search group and sum, ``zr_foe_est_pair.v``,
``zr_tr_farrow_pair.v``, ``zr_upd_reinit_tap.v`` and ``zr_win_comp.v``.

Rows in make test
-----------------

``MUTANT_CI`` holds these rows:

* the 21 killed rows of draw 1 whose text still applies: 02 to 06, 08, 11,
  12, 15 and 19 to 30,
* the 16 cheapest rows of draw 2 by processor time (476 s together) less
  row 42: 31 to 35, 38, 40, 41, 43 to 48 and 50,
* every killed row of draw 3 whose text still applies: 51 to 53, 56 and 58
  to 60,
* every killed row of draws 4 to 7 except the five repeated rows: 61 to 68,
  70 to 76, 78, 79 and 81,
* every killed row of draws 8 to 12: 85 to 103,
* every killed row of draws 13 to 15 except the three repeated rows: 104,
  107, 108, 110 to 113, 116, 117, 121 and 122.

``make test`` also runs the new tests fe-gain-l4, err-reset-l4 and fe-gs-x. The rows
of draws 13 to 15 in ``MUTANT_CI`` took 250 s of processor time together
(``make test-mutant-NN``, 12 to 17 s for an fe-l4 row, 13 s for foe-l4, 31
and 34 s for tr-l4 and 69 s for mimo-l4-test), rows 85 and 94 13 and 9 s, and
fe-gain-l4 and err-reset-l4 13 and 9 s (``make test-fe-gain-l4``,
``make test-err-reset-l4``). That adds 294 s of processor time, about 147 s
on 2 cores by the estimate of ``dv/regress.sh``, and no row longer than
70 s, so the 8-core run, whose length is set by ``top-taps-sat``, keeps it.
This is an estimate from the single runs, not a timed ``.ci/run``. Row 86
and fe-gs-x take 2 s of processor time each.

Rows 36, 37, 39 and 49 (54, 42, 86 and 83 s) run only in ``make
mutants-all``, because ``.ci/run`` must stay within 30 minutes on 8 cores
and under 90 on 2. The checks that kill rows 36 and 39 are part of err-l4
and upd-reinit-l4-test, which ``make test`` runs in any case. With the
zr_fe, zr_win, zr_err and zr_upd benches built at ``-O0`` in one compiler
run, a row of draw 3 takes about 45 s (fe-l4), 40 s (win-l4) or 55 s
(upd-l4-test) of processor time. Rows 06, 11, 15, 20, 30 and 33, one on each
bench built at ``-O0``, are killed on it, and rows 11, 51 and 58 are killed
with the single compiler run in 44, 54 and 36 s.

Rows that no longer apply
-------------------------

``run.sh`` refuses the rows below on the RTL of this release, so they are out
of ``MUTANT_CI``.

===== ======================================================================
Row   Reason
===== ======================================================================
01    The drawn text no longer exists
07    The drawn text occurs more than once, because ``cma_cnt`` is also
      cleared by a Y reinit
09    The drawn text no longer exists
10    The drawn text occurs more than once
13    The gradient sum of ``zr_upd_coef.v`` registers a copy of its inputs
      for every coefficient, and the drawn text is gone
14    The drawn text no longer exists
16    The drawn text no longer exists
17    The drawn text no longer exists
18    The drawn text no longer exists
42    The search of zr_cpr builds each window with generate loops, so the
      text sits in a ``localparam``, where the fault gives a select out of
      range that Verilator refuses, and a build error is no kill
54    Each slot of the zr_fe dual path is a module of its own with its own
      copy of the settings, and the text is gone
55    The text moved to ``zr_fe_dual_gs.v``
57    The text is gone with the same change
===== ======================================================================

Rows that are not killed
------------------------

Row 01 is waived, one of the two waivers allowed. The survivors 69, 105,
106, 109, 114 and 115 stay out of ``MUTANT_CI``. Rows 69, 105, 106 and 114
are proved equivalent with the harness of Running (``make
test-mutant-eqy-NN``), row 109 with its miter (``make
test-mutant-miter-109``), and row 115 with the proof of Formal proofs,
Compressor trees of zr_mimo. Every other equivalence claim below rests on
the reason given. A fault that gives a register another reset value is not
proved by the eqy harness, because eqy cuts both designs at that register,
which differs in reset.

==== =========== ==================================================================
Row  Status      Reason
==== =========== ==================================================================
01   Waived      It resets ``s2_ep`` in zr_err to all ones instead of zero. The
                 value reaches ``err_ep`` for one cycle after reset on a beat whose
                 valid bit in ``err_sb`` is low, and zr_upd reads an epoch only
                 with a valid beat, so nothing at the ports of zr_top changes. The
                 zr_err chapter says the slot epochs are reset, so the fault was
                 drawn again as row 36, which the reset check of err-l4 kills.
17   Equivalent  It turns ``index = n + w`` into ``index = n - w`` in the window
                 sum of zr_cpr_search. ``w`` runs from ``-WIN_HALF`` to
                 ``WIN_HALF``, so both forms visit the same sub-blocks.
55   Equivalent  It turns ``>`` into ``>=`` in the upper saturation test of the
                 Gram-Schmidt output of zr_fe_dual (``pi_half`` against
                 ``SMP_MAX``). Both branches give ``SMP_MAX`` when the rounded
                 value equals it.
57   Equivalent  It widens the zero fill of the unused top slot of ``dual_out`` in
                 zr_fe_dual, and the fill is truncated to the same zeros. The line
                 is a replication width, which ``draw.py`` means to leave out, but
                 the formatter places the width on a line of its own, where the
                 script does not see it. The filter is kept so that the script
                 still gives the rows of the earlier draws.
69   Equivalent  It turns ``value > INNER_EDGE`` into ``value >= INNER_EDGE`` in
     (proved at  the sign LLR of a 16QAM lane in zr_dmap. At ``value`` = 256 both
     4 and 8     segments give 1024, because the piecewise-linear LLR is
     lanes)      continuous at the edge. ``make test-mutant-eqy-69`` proves
                 zr_dmap equivalent at 4 lanes (220 partitions, 110 s) and at 8
                 lanes (420 partitions, 196 s), with the wires inside each lane
                 and the output buses left unmatched. The line stands
                 in the generate body of each polarization, lane and axis, which
                 reads only its own sample and ``lane_fmt`` bit. At 52 lanes the
                 same body is repeated, so the row is equivalent there as well,
                 but that was not proved.
105  Equivalent  It turns ``>`` into ``>=`` at the upper clamp of ``farrow_sample``
     (proved)    in ``zr_farrow.vh``. Both branches give ``SMP_MAX`` when the
                 rounded sum equals it, and no flag is raised. ``make
                 test-mutant-eqy-105`` proves zr_tr_farrow_pair (244 partitions,
                 107 s) and zr_tr_dual_slot (52 partitions, 21 s) equivalent.
106  Equivalent  It turns ``>`` into ``>=`` at the upper clamp of ``sat_add`` in
     (proved)    ``zr_sat_fn.vh``, for the same reason as row 105. ``make
                 test-mutant-eqy-106`` proves zr_fe_dc (193 partitions, 91 s) and
                 zr_fe_gs (528 partitions, 263 s) equivalent.
109  Equivalent  It resets the slot valid flags of ``zr_dual_track`` to ones. A flag
     (proved)    is written by the beat that holds its slot in the cycle the slot
                 enters the pipeline, and a commit writes all 32 slots in order,
                 beat after beat. A window reads a neighbour no earlier than the
                 cycle in which the neighbour's sample is ready, so the flags of a
                 window agree in both designs whenever it is read. The sample that
                 zr_fe_dual holds for a slot that has not been written since reset
                 is not 0, because the Gram-Schmidt output registers have no reset,
                 but no window reads it. ``make test-mutant-miter-109`` proves the
                 row in zr_tr_dual (the weights and window of every slot at stages
                 3 and 4) and in zr_fe_dual (every sample stage of a written slot,
                 and the window of the skew filter at stage 5), with the tiles
                 behind the gated samples cut. The proof assumes the commit rule
                 that zr_fe_chk asserts, no ``scmt`` beat while slots of the
                 previous commit are still entering. Without it a window can read
                 a neighbour that a restarted commit has not written yet, and the
                 fault shows (tasks ``tr_open`` and ``fe_open``). The proof also
                 relies on three facts that were read from the RTL of the cut tiles
                 and are not proved: zr_tr_dual_slot reads its weights at stage 3
                 and its window at stage 4, the output of zr_fe_dual_tap taken at
                 stage 7 is formed from its window at stage 5, and zr_fe_dual_gs
                 reads its inputs at stage 7. The gain products and the skew
                 tables are cut, and each is assumed equal in both designs for
                 equal operands.
114  Equivalent  It turns ``>`` into ``>=`` at the upper clamp of ``sat_pow`` in
     (proved)    zr_foe_est_smp, for the same reason as row 105. ``make
                 test-mutant-eqy-114`` proves zr_foe_est_smp equivalent (69
                 partitions, 32 s).
115  Equivalent  It swaps the sum and the carry outputs of each 3:2 compressor in
     (proved)    zr_mimo_group. Every compressor keeps the sum of its inputs
                 modulo ``2^ACC_W`` in either order, so ``dot_total`` and the
                 filter output are unchanged, while the registers inside the
                 tree hold other values. ``make test-mutant-sum-115`` proves
                 this with the lemmas of Formal proofs, Compressor trees of
                 zr_mimo, for the product and the copy at ``ACC_W`` 32, 33 and
                 34 (6 runs, 445 s).
==== =========== ==================================================================
