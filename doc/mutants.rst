Mutants
=======

A mutant is a deliberate test bug. It is applied to a copy of the tree,
never as a switch in the product, and it shows whether the unit tests catch
a fault of that kind. The table ``dv/mutants/mutants.txt`` holds the rows of
labelled draws, each drawn from the RTL of a list of units and committed
before any of its rows was run.

===== ====== ===================================================================
Draw  Rows   Units
===== ====== ===================================================================
1     01-30  Every folder under ``rtl`` except ``include``, ``top`` and
             ``common``: zr_cpr, zr_csr, zr_dmap, zr_err, zr_fe, zr_foe,
             zr_mimo, zr_tr, zr_upd and zr_win, 15 control and 15 datapath
             lines
2     31-50  zr_mon with the serial reciprocal, the Y reinit engine, and
             zr_err, zr_cpr and zr_foe as they are after the first draw,
             10 control and 10 datapath lines
3     51-60  zr_upd with its new files, zr_win with the alternate window,
             and the dual-path files ``zr_fe_dual.v`` and ``zr_tr_dual.v``,
             5 control and 5 datapath lines
===== ====== ===================================================================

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

The script still gives the rows of draw 1 when it is run with that draw's
seed, units and count on the RTL of that draw. The units ``fe-dual`` and
``tr-dual`` came with draw 3, so that a draw can take the dual-path files
without the rest of zr_fe and zr_tr. They claim their files ahead of ``fe``
and ``tr``, and since those files did not exist at draw 1, the rows of draw 1
are unchanged. Their patterns also take files that a later split of the dual
path may add (``zr_fe_dual_lane.v``, for example). On the RTL of this release
the script gives the rows of draw 3 again.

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

Results of draw 1
-----------------

Every row was run once with ``make test-mutant-NN`` on a machine shared
with other builds, so the times are upper bounds. Together they took 42
minutes of wall time, one row at a time with ``NPROC=2``.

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
23 datapath  foe    foe/zr_foe_est.v       off by one         foe-l4             37 killed
24 datapath  foe    foe/zr_cordic.v        swap + and -       foe-cordic         30 killed
25 datapath  foe    foe/zr_cordic.v        swap + and -       foe-cordic         24 killed
26 datapath  cpr    cpr/zr_cpr_unwrap.v    swap + and -       cpr-l4             77 killed
27 datapath  cpr    cpr/zr_cpr_unwrap.v    off by one         cpr-l4             64 killed
28 datapath  foe    foe/zr_cordic.v        drop a term        foe-cordic         13 killed
29 datapath  dmap   dmap/zr_dmap.v         swap + and -       dmap-l4            14 killed
30 datapath  fe     fe/zr_fe_dc.v          swap + and -       fe-l4              18 killed
== ========= ====== ====================== ================== ============ ======== ==========

The draw placed no row in zr_win, so that unit has none.

These results were taken on the RTL of the draw. Afterwards the equalizer
error, the Y reinit and the carrier recovery changed zr_err, zr_cpr and
zr_foe. The drawn text of rows 01, 09, 14, 16, 17 and 18 no longer exists,
and that of rows 07 (``cma_cnt`` is now also cleared by a Y reinit) and 10
occurs more than once, so ``run.sh`` refuses them. These eight rows and
row 13 (see below) are out of ``make test``, which runs the other 21 killed
rows. The rewritten
parts of zr_err, zr_cpr and zr_foe, and zr_mon and the Y reinit engine,
which came after the draw, have their rows in draw 2.

Results of draw 2
-----------------

Every row was run with ``make test-mutant-NN``, one at a time with
``NPROC=2``, on a machine whose load average stood between 20 and 26 on 8
cores. The table gives the wall time and the processor time (user and
system, summed over the build jobs) of the final run, which was made after
the three new checks below were committed. The 20 rows took 14.4 minutes
of wall time and 12.3 minutes of processor time. In the first run rows 34,
36 and 39 survived, and each is now killed by a check that was added to
its unit test from the unit's chapter.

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
46 datapath  foe    foe/zr_foe_est.v        off by one         foe-l4               23   20 killed
47 datapath  mon    mon/zr_mon_snr.v        swap + and -       mon-l4               35   31 killed
48 datapath  foe    foe/zr_foe_est.v        off by one         foe-l4               27   22 killed
49 datapath  reinit upd/zr_upd_reinit.v     swap + and -       upd-reinit-l4-test   89   83 killed
50 datapath  foe    foe/zr_cordic.v         swap + and -       foe-cordic           21   20 killed
== ========= ====== ======================= ================== ================== ==== ==== ======

The draw placed no row in zr_mon, zr_mon_block, zr_mon_lock, zr_mon_los,
zr_err_amp, zr_cpr_metric, zr_foe, zr_derot, zr_foe_nco, zr_sincos,
zr_upd_reinit_tap and zr_upd_reinit_sat. Row 36 is the fault of the first
draw's row 01, drawn again on the line as it is now formatted.

The checks added for the survivors are these:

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

Draw 3 was made on the RTL of this release, in which zr_upd copies its
inputs for every coefficient and zr_fe, zr_tr and zr_win carry the dual path
of sample-domain commits. Every row was run once with ``make test-mutant-NN``
and ``NPROC=2`` while the load average of the 8-core machine stood between
20 and 34, so the wall times are far above those of an idle machine and the
processor time (user and system) is the figure to compare. Rows 55, 57, 58
and 60 ran after the zr_fe, zr_win and zr_upd benches moved to unoptimized
C++ (see Run time in doc/test_plan.rst), and the other rows ran with the
benches as they were. The ten rows took 14.9 minutes of processor time.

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
lines, so five of them were drawn. Row 51 is a control line because its
enable mask ``s2_a_en`` names a control signal, although the fault swaps
the sign of a gradient term.

Rows 55 and 57 survived fe-l4, and both are equivalent (see below). No new
check was written for them, because no test can tell them from the design.

Rows in make test
-----------------

``make test`` must stay under 60 minutes on 2 cores. The rows in
``MUTANT_CI`` in ``mk/mutants.mk`` are these:

* the 21 killed rows of draw 1 whose text still applies: 02 to 06, 08, 11,
  12, 15 and 19 to 30,
* the 16 cheapest rows of draw 2 by processor time, 476 s together: 31 to
  35, 38, 40 to 48 and 50,
* every killed row of draw 3 whose text still applies: 51 to 53, 56 and 58
  to 60.

Rows 36, 37, 39 and 49 of draw 2 (54, 42, 86 and 83 s) run only in ``make
mutants-all``. The checks that kill rows 36 and 39 are part of err-l4 and
upd-reinit-l4-test, which ``make test`` runs in any case. Each row of draw
3 runs the test that killed it, which is also the cheapest unit test of its
file. With the zr_fe, zr_win, zr_err and zr_upd benches built at ``-O0``,
and in one compiler run, such a row takes about 45 s (fe-l4), 40 s (win-l4)
or 55 s (upd-l4-test) of processor time, so the eight rows add about 7
minutes of one core.
Rows 06, 11, 15, 20, 30 and 33, one on each bench that moved to ``-O0``,
were run again after the move and are still killed. Rows 11, 51 and 58 were
also run with the single compiler run and are killed in 44, 54 and 36 s of
processor time.

Rows that no longer apply
-------------------------

On the RTL of this release the drawn text of rows 01, 09, 13, 14, 16, 17
and 18 no longer exists, and that of rows 07 (``cma_cnt`` is now also
cleared by a Y reinit) and 10 occurs more than once, so ``run.sh`` refuses
these nine rows and they are out of ``MUTANT_CI``. The other rows of draw
1, and every row of draws 2 and 3, apply. Row 13 went when zr_upd began
to register a copy of its inputs for every coefficient, which rewrote the
gradient sum of ``zr_upd_coef.v``. Draw 3 gives zr_upd its new rows.

Rows 54, 55 and 57 of draw 3 were drawn and run on ``zr_fe_dual.v`` before
each slot of the zr_fe dual path became a module of its own with its own
copy of the settings. The text of rows 54 and 57 is gone since then, and
that of row 55 moved to ``zr_fe_dual_gs.v``, so row 54 left
``MUTANT_CI``. A new labelled draw over ``fe-dual`` would give the new files
their rows. It was not made in this release.

Row 52 still applies, but after the same change it survives fe-l4 (seen in
``make test``, where it failed as a survivor). It inverts the condition
under which a dual-path slot of zr_fe takes the valid bit of its beat.
fe-dual-l4, which compares every slot of ``fe_dual_*`` with the C model in
every cycle, kills it at cycle 23 (slot 16 of ``fe_dual_xi`` shows -368
where the model holds 0), so the row now names fe-dual-l4, and ``make
test-mutant-52`` passes with it.

Rows that are not killed
------------------------

Row 17 is equivalent. It turns ``index = n + w`` into ``index = n - w`` in
the window sum of zr_cpr_search. The window index ``w`` runs from
``-WIN_HALF`` to ``WIN_HALF``, so both forms visit the same sub-blocks and
the sum, which keeps full precision, is unchanged.

Row 01 is waived. It resets ``s2_ep`` in zr_err to all ones instead of zero.
The value reaches ``err_ep`` for one cycle after reset, on a beat whose
valid bit in ``err_sb`` is low. zr_upd reads an epoch only with a valid
beat, so nothing at the ports of zr_top changes, but the zr_err chapter
says the slot epochs are reset, and err-l4 did not compare ``err_ep`` in the
cycles after reset. This is the one waiver used. The row no longer applies,
and draw 2 drew the same fault again as row 36, which the reset check now
added to err-l4 kills.

Every row of draw 2 is killed, so draw 2 has no equivalent and no waived
row.

Row 55 is equivalent. It turns ``>`` into ``>=`` in the upper saturation
test of the Gram-Schmidt output of zr_fe_dual (``pi_half`` against
``SMP_MAX``). The two forms differ only when the rounded value equals
``SMP_MAX``, and then the saturating branch gives ``SMP_MAX`` and the other
branch gives the same value from the low bits, so the output is unchanged.

Row 57 is equivalent. It widens the zero fill of the unused top slot of
``dual_out`` in zr_fe_dual from ``ZR_SMP_W`` bits to three times that. The
fill is assigned to a slice of ``ZR_SMP_W`` bits and is truncated to the
same zeros. The line is a replication width, which ``draw.py`` means to
leave out, but the formatter places this width on a line of its own, where
the script does not see the replication. The filter is left as it is, so
that the script still gives the rows of the earlier draws.

Draw 3 has no waived row, so one of the two waivers is still unused.
