Mutants
=======

A mutant is a deliberate test bug. It is applied to a copy of the tree,
never as a switch in the product, and it shows whether the unit tests catch
a fault of that kind. The table ``dv/mutants/mutants.txt`` holds 30 of them,
drawn once from the RTL of the units (every folder under ``rtl`` except
``include``, ``top`` and the shared ``common`` wrapper) and committed before
any of them was run.

Drawing
-------

``dv/mutants/draw.py`` lists every line of unit RTL that a fault operator
applies to and whose text occurs exactly once in its file. It leaves out
declarations, port lists, loop headers, replication widths, elaboration-time
functions and the generated sine table. A line that contains a condition,
a comparison or a control name (valid, sideband, count, state, epoch,
commit, reset and the like) counts as control logic, and any other line with
arithmetic counts as datapath. Each list is shuffled by ``shuf`` with a fixed
random source, and the first 15 of each are taken. The operator of a line is
the first of this fixed list, starting at the line number modulo six, that
changes the line:

* invert the condition of an ``if``,
* swap ``+`` and ``-``,
* add one to a constant (or subtract one from the largest value of its
  width),
* drop the last added or subtracted term,
* swap a constant assigned to a register (``1'b0`` and ``1'b1``),
* change a comparison (``==`` and ``!=``, ``>`` and ``>=``, ``<`` and ``<=``).

Each row names the cheapest unit test of its file.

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

Results
-------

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
occurs more than once, so ``run.sh`` refuses them. These eight rows are
out of ``make test``, which runs the other 22 killed rows. The rewritten
parts of zr_err, zr_cpr and zr_foe, and zr_mon and the Y reinit engine,
which came after the draw, get their rows from the next draw.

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
says the slot epochs are reset, and err-l4 compares ``err_ep`` only on
valid beats. A check of ``err_ep`` on the beats after reset would catch it.
It is listed in doc/known_issues.rst.
