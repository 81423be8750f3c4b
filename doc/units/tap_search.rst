Tap-width search
================

The stored width of every equalizer coefficient comes from the tap table
(``ZR_TAP_BW`` and ``ZR_TAP_D``, see the zr_mimo and zr_upd chapters). A
genetic search picks the fractional width ``bw`` of each of the 84
coefficients and leaves the integer part alone, as in the hybrid-precision
method of the reference documents. The redundant sign bits ``d`` of each
coefficient are then taken from the largest value that its real and
imaginary parts reach under adaptation, and the left shift removes them.
The search runs in Python over the bit-accurate C model, so a table is
judged by exactly the arithmetic of the RTL.

``zr_taps.vh`` selects the product table ``rtl/include/zr_taps_prod.vh`` by
default (or with ``ZR_CFG_TAPS_PROD``), the reference table with
``ZR_CFG_TAPS_REF`` and the test table with ``ZR_CFG_TAPS_TEST``. The
product table meets target 1 (Measured results).

Cost and constraints
--------------------

The search minimizes the fitness

.. code-block:: text

   fitness(bw) = sum over c of bw(c)
               + alpha * max(0, mean_awgn - tau)
               + alpha * max(0, loss_conv - tau)
               + alpha * max(0, loss_conv_qpsk - tau)
               + alpha * sum over the 8-lane runs r of max(0, loss_r - tau8)
               + alpha * sum over the points p with gap_p <= 0.3 of
                         max(0, loss_p - (0.3 - gap_p))

The first term is the hardware cost, the total number of fractional bits of
the 84 coefficients (1,260 for the reference table). ``loss`` on a channel is
the equalizer SNR of the reference table minus that of the candidate, in dB,
on the same channel with the same seed and settings. ``mean_awgn`` is the
average loss over the five points of target 1 (``awgn-10`` to ``awgn-18``).
The threshold ``tau`` is 0.4 dB, and the penalty factor ``alpha`` is 1,000
bits per dB, so a table that breaks a constraint by 0.01 dB costs 10 bits
more. A table is admissible when its fitness equals its cost.

``conv`` and ``conv-qpsk`` are constraints of their own, because a tap with
a small ``bw`` moves only when its update reaches half its LSB, so a table
must be scored while the taps converge and track (``conv`` starts cold with
a rotating polarization and 5 ps of DGD, and ``conv-qpsk`` restarts the mode
ladder with a format commit), and because the AWGN points have no
dispersion, so their edge taps stay near zero, although the 20 km of
dispersion on ``conv`` needs them.

The 8-lane runs stand for the top-level tests, whose output SNR must stay
above a floor of 16.5 dB on each polarization at the end of runs of 5,000 to
10,000 cycles. At 8 lanes every symbol feeds the update, so a narrow table
shows its slow convergence there and not at 52 lanes. Each run is scored on
the worse polarization over its last 1,024 beats, and ``tau8`` is 0.3 dB
(``--track8-threshold``). The product table of the earlier search (639
bits), whose nine tests ended 0.2 to 0.6 dB under the floor, loses 0.63 to
1.02 dB on these runs, and the table of 956 bits, whose tests passed, at
most 0.27 dB, both at a final step of ``2^-7``.

``gap_p`` is the BER gap of the reference formats at AWGN point ``p``, as
``make measure-ber MEASURE_TABLE=ref MEASURE_LANES=52`` gives it at the
reset settings (``GA_BER_GAPS``). Where the reference formats meet target 4,
a table may lose only what is left of the 0.3 dB, because the BER gap of a
table is close to that of the reference formats plus its loss of output
SNR. Where they miss it, the point is held only by the average.

========= ==================== =====================
Point     ``gap_p`` at reset   Loss a table may have
========= ==================== =====================
awgn-10   0.41 dB              no limit of its own
awgn-12   0.27 dB              0.03 dB
awgn-14   0.22 dB              0.08 dB
awgn-16   0.22 dB              0.08 dB
awgn-18   0.27 dB              0.03 dB
========= ==================== =====================

Genetic operators
-----------------

================== ==========================================================
Setting            Value
================== ==========================================================
Genes              ``bw`` of coefficients 0 to 83, integers 0 to 15
Population         50
Generations        500. No stall rule ends the search early.
Elites             3 (5 % of 50, rounded up), copied unchanged
Selection          Roulette wheel over the rank, weight ``1 / sqrt(rank)``
Crossover          Probability 0.8 per pair of parents. Each gene is swapped
                   between the two children with probability 0.5. Otherwise
                   the parents are copied.
Mutation           Probability 0.2 per child that one random gene takes a
                   random value from 0 to 15
Initial population The reference table (all 15), and 49 tables whose genes
                   are drawn from a floor to 15, with a floor drawn from 0
                   to 14 for each table
Seed               1 (``--seed``). The channels have their own fixed seeds.
================== ==========================================================

The result is the best table of all generations. A scored table is kept in
a cache, which the checkpoint saves, so elites and repeated children are not
run again. The model and the channels are deterministic and the losses are
rounded to 1e-4 dB, so two searches with the same seed give the same
generations, whether they run through or are stopped and resumed.

Evaluation
----------

A candidate is scored at 52 lanes with ``m`` = 8 update lanes, the reset
settings and its tap table with ``d`` = 0. The front end, the timing loop
and the host port do not depend on the tap table, so only the equalizer loop
(zr_win, zr_mimo, zr_err and zr_upd) is run for a candidate:

1. At the start of a search, each channel is run once through the whole
   model with the reference table, with the timing loop closed through the
   synthesizer stand-in of ``zr_link.py``. Every cycle of the record keeps
   what the ports show to the equalizer loop: the ``zr_tr`` output beat, the
   ``csr_*`` settings, the sideband and tap commands of zr_csr, and the
   singularity request of zr_mon. The records and the transmitted symbols
   are written to ``ga_records.pkl`` and reused by a later search with the
   same run lengths.
2. For each candidate, ``zr_eval_run`` in ``dv/model/zr_model_eval.c``
   builds the four units with the candidate's table, resets them and steps
   them over a record exactly as ``zr_model_step`` does, through the units'
   own step functions.

Only the update lanes feed zr_err and zr_upd, so the replay filters all 52
lanes only on the beats that the score reads and the update lanes on every
other beat (``zr_mimo_step_lanes``). The loop runs exactly as with all lanes,
and a beat filtered on every lane is bit-exact with the whole model.

Every channel but ``conv-qpsk`` runs cold from reset, so a table is scored
on the taps it reaches itself, through the mode and step ladders.
``conv-qpsk`` is warm in QPSK. Its record begins after a cold run of 5,600
beats, with a ``MODE`` = 0 commit at the first beat and a preload of the
reference table's taps of that cycle with a ``NEXT`` commit, so a candidate
starts from the reference taps rounded and saturated to its own formats. The
format commit restarts 2,048 beats of CMA.

=========== ======================================== ============================
Channel     Replayed run                             Scored window
=========== ======================================== ============================
awgn-10 to  40,000 beats from reset                  Beats 20,000 to 40,000,
awgn-18                                              sampled
conv        40,000 beats from reset                  Beats 20,000 to 40,000,
                                                     sampled
conv-qpsk   400 beats in QPSK from the preload,      From 64 beats after the
            then 34,000 beats after the commit of    commit to the end, sampled
            ``MODE`` = 1 on the switch symbol
            (beat 6,000, ``switch_sym`` overridden)
conv-8      8,000 beats from reset at 8 lanes        Last 1,024 beats, worse
                                                     polarization
conv-8-     5,200 beats from reset at 8 lanes        Last 1,024 beats, worse
early                                                polarization
rot-fast-8  6,000 beats from reset at 8 lanes        Last 1,024 beats, worse
                                                     polarization
conv-qpsk-8 5,120 beats from reset at 8 lanes in     Last 1,024 beats, worse
            QPSK, then 5,200 beats after the commit  polarization
            of ``MODE`` = 1 on the switch symbol
=========== ======================================== ============================

The 8-lane runs follow the top-level tests: ``conv-8`` the runs of 6,000
to 8,000 cycles on ``conv`` (``top-lock-cold``, ``top-lock-phase``,
``top-lock-trgain``, ``top-lock-los``, ``top-cover-m``), ``conv-8-early`` the
earliest scored window of a test (``top-lock-snap`` ends at about 5,150
cycles), ``rot-fast-8`` ``top-lock-mkf``, and ``conv-qpsk-8`` the format
switch of ``top-lock-format``, which starts cold in QPSK with its own taps.

A sampled window is cut into groups of 16 blocks of 512 symbols (8,192
symbols, about 158 beats), and one group in four is scored, the last group
always among them. On an AWGN point that is 32 groups, 262,144 of 1,040,000
symbols per polarization. Each group is filtered with the 500 symbols of the
phase window on both sides, so every scored block gets the same carrier
phase, gain and error as in the whole window. The group size and the stride
are options (``--fast awgn_group=16 awgn_stride=4``), and stride 1 scores
the whole window. The run lengths are options too (``--fast NAME=BEATS``),
and ``--score full`` returns to whole-model runs at 8 lanes.

The tracking channels need runs as long as the AWGN points. A table scored
on ``conv`` over beats 3,000 to 5,500 of an 8-lane run lost 0.40 dB there,
but 1.83 dB over 40,000 beats at 52 lanes, where its taps must follow the
rotation and the DGD for the whole run. The score of the table above reads
2.07 dB on ``conv`` and 1.53 dB on ``conv-qpsk`` for that table.

The AWGN window must be the one of target 1, because a tap that is too
coarse for the final step falls further behind the reference taps as the run
goes on. A table that lost 0.36 dB over beats 6,000 to 8,000 lost 0.62 dB
over beats 10,000 to 20,000 and 0.81 dB over beats 20,000 to 40,000.

The score is the equalizer SNR of ``mimo_*`` as Measured results defines it,
with a real gain per block of 512 symbols, over both polarizations. The
output SNR is not used, because at the low points it is dominated by the
quadrant changes of zr_cpr. Each channel of a candidate is one job for a
pool of worker processes (``GA_WORKERS``, 3).
The reference table is replayed once at the start on every lane of every
beat, and its scores are the reference of every loss. The reference replays
line up the output with the transmitted symbols over delays of up to 200
symbols, and the candidates over up to 8 symbols around the reference's
mapping.

``test-ga-smoke`` replays the test table over cold records of ``conv`` at 8
lanes (980 beats) and 52 lanes (1,180 beats) and requires the same
``mimo_*`` beats and tap saturations as a whole-model run. A second replay
filters every lane only on alternate runs of 16 beats and must return
exactly those beats, with the same tap range and saturations. The replay
holds only while the singularity request of zr_mon stays as recorded, and no
request was raised in any record.

Rank agreement
~~~~~~~~~~~~~~

``make measure-ga-rank`` scores 12 tables with the fast score and with the
whole-model runs of ``make measure-target1`` (52 lanes, 40,000 beats from
cold, ``DMAP_CTRL`` = 0x20, second half). Ten tables are drawn as in the
initial population with floors from 4 to 13 (seed 7), and the other two are
the product table and the product table with every ``bw`` one lower, all
with ``d`` = 0. The whole-model runs are appended to ``ga_rank_full.jsonl``
and reused by a later run, and ``GA_RANK_ARGS=--full-only`` runs only them.
The fast score is also taken on every lane of every beat over the whole AWGN
window.

===== ====== ========== ========== ========== ========== ==============
Table Bits   Fast,      Fast,      Whole      Whole      ``CNT_TAP_SAT``
             sampled    whole      model,     model,     of the five
                        window     equalizer  output     runs
===== ====== ========== ========== ========== ========== ==============
1     777    4.661 dB   4.655 dB   4.649 dB   5.359 dB   6,996
2     826    6.817 dB   6.740 dB   6.762 dB   7.822 dB   8,424
3     897    3.928 dB   3.928 dB   3.927 dB   4.349 dB   0
4     928    3.499 dB   3.501 dB   3.500 dB   3.874 dB   80
5     962    2.168 dB   2.167 dB   2.165 dB   2.669 dB   1,114
6     976    3.046 dB   3.046 dB   3.044 dB   3.437 dB   705
7     1030   0.161 dB   0.161 dB   0.160 dB   0.159 dB   0
8     1095   0.026 dB   0.026 dB   0.026 dB   0.023 dB   0
9     1140   0.015 dB   0.015 dB   0.015 dB   0.013 dB   0
10    1172   0.010 dB   0.011 dB   0.011 dB   0.008 dB   0
11    956    0.202 dB   0.204 dB   0.203 dB   0.211 dB   0
12    872    0.645 dB   0.644 dB   0.644 dB   0.659 dB   0
===== ====== ========== ========== ========== ========== ==============

Every column is the average loss over the five points against the reference
table (13.60 dB of equalizer SNR and 13.50 dB of output SNR in the
whole-model runs). Table 11 is the product table of that time (956 bits).
These figures were taken at the final step of ``2^-7`` on the seven
channels of the earlier score, and were not taken again.

================================== =========== ============
Fast score against                 Equalizer   Output SNR
                                   SNR loss    loss
================================== =========== ============
Spearman rank correlation          1.000       1.000
Largest error, all 12 tables       0.055 dB    1.005 dB
Largest error, tables under 1 dB   0.002 dB    0.014 dB
Tables on the same side of 0.4 dB  12 of 12    12 of 12
================================== =========== ============

The fast score ranks the 12 tables exactly as the target 1 runs do. It reads
up to 1 dB less than the output SNR loss on the tables that lose several dB,
where zr_cpr adds quadrant changes, and agrees within 0.014 dB near the
threshold. The sample changes the average AWGN loss by at most 0.002 dB on
the five tables under 1 dB and 0.006 dB on every table but table 2, whose
taps saturate over 8,000 times and which the sample reads 0.077 dB higher
(0.34 dB on one point). Its penalty is over 6,000 bits, so the difference
cannot change the ranking near the best tables.

A warm start of the AWGN points from the reference taps (``--fast
awgn_warm=1``) ranked eight tables no better than chance (Spearman 0.024, on
whole-model runs of 12,000 beats), because it never lets a narrow tap fail
to converge, so it is not used.

Redundant bits
--------------

When the search ends, the best table is run once more on the seven channels
with ``d`` = 0, and the smallest and largest value of the real and imaginary
part of every coefficient are kept over every cycle. These range runs use
``--range-lanes`` and ``--range-beats`` (52 lanes and 40,000 beats), because
a long 52-lane run reaches values that a short 8-lane run never shows. With
``--range-beats 0`` the range and check runs replay the search's own records
instead. ``d`` of a coefficient is the largest number of bits that still
holds that range in ``W = 1 + bw - d`` bits, less ``--guard`` bits (0). The
table with those ``d`` is run again, and its losses and the sum of
``CNT_TAP_SAT`` are printed. A coefficient that did not move in any run
keeps a single stored bit, so a channel outside the evaluation set can
saturate it. That saturation is counted and never wraps.

Running the search
------------------

========================== ====================================================
Make target                Runs
========================== ====================================================
``ga``                     The full search with the fast score and its
                           checkpoint in ``dv/ga/ga_state.json``, then
                           ``build/ga/include/zr_taps_prod.vh`` and an
                           elaboration of the block with it at 52 lanes.
                           Not in ``make test``.
``ga-short``               Four generations with the AWGN points scored on a
                           quarter of beats 6,000 to 8,000, ``conv`` and
                           ``conv-qpsk`` at their full length, and the range
                           runs at 8 lanes and 3,000 beats, into
                           ``build/ga-short``
``ga-install``             Copies ``build/ga/ga_best.json`` to
                           ``rtl/include/zr_taps_prod.json`` and generates
                           ``rtl/include/zr_taps_prod.vh`` from it
``test-ga-smoke``          The replay checks of Evaluation, then population 4
                           and two generations on short 8-lane records. The
                           search runs through, and again is stopped after
                           generation 1 and resumed from its checkpoint, and
                           both must give the same generations. A checkpoint
                           with another ``zr_model_err.c`` must be refused,
                           and so must a new search on an unfinished
                           checkpoint. The reference table must score a loss
                           of exactly 0 dB on every channel against itself.
``measure-ga-rank``        The rank agreement of the fast score with the runs
                           of ``measure-target1``, on the records of ``make
                           ga`` (see Rank agreement)
``measure-target1``        Target 1 at 52 lanes for ``TARGET1_TABLE``
                           (default ``rtl/include/zr_taps_prod.vh``).
                           ``TARGET1_ARGS="--replay build/ga/ga_records.pkl"``
                           also scores the table by the replay of the search,
                           and ``--replay-only`` skips the whole-model runs
========================== ====================================================

``GA_ARGS`` passes options to ``dv/py/ga_search.py``: ``--stop-at 21:00``
ends the search after the generation that passes 21:00 UTC (a time already
passed today is taken as tomorrow's), ``--stop-after N`` after ``N``
generations, and ``--resume`` continues from the checkpoint. A search that
ends before generation 500 still writes its best table with its redundant
bits to ``ga_best.json``, marked ``"finished": false`` with the number of
generations run. ``ga_best.json`` also holds ``bw``, ``d``, the losses, the
tap ranges and the settings. ``make ga`` passes ``GA_BER_GAPS`` as
``--ber-gaps``. Measure it again with the reference table whenever the reset
settings change, because a resumed search must keep the same gaps.

Checkpoint
~~~~~~~~~~

The search rewrites its checkpoint after every generation. ``make ga`` keeps
it in ``dv/ga/ga_state.json`` (``GA_STATE``), which is committed, so a
search can be resumed on any machine. It is a JSON file written by
``dv/py/ga_search.py``:

================ ============================================================
Field            Contents
================ ============================================================
``fingerprint``  SHA-256 of every source of ``dv/model``, of
                 ``dv/tests/cases/channels.txt``, ``zr_params.vh``,
                 ``zr_cfg.vh`` and ``gen_tap_tables.py``, and of the record
                 and score settings, with the hash of each file
``settings``     Population, crossover, elites, mutation, threshold, penalty,
                 seed, score, 8-lane threshold and BER gaps
``generation``   The next generation to score, and ``finished`` (true only
                 after generation 500)
``population``   The 50 tables of that generation, one hexadecimal digit per
                 coefficient
``best``         The best table so far and its losses
``rng``          The state of the random generator of the search
``history``      Best fitness, cost, losses, new tables and time of every
                 generation
``cache``        Every table scored so far with its seven losses in 1e-4 dB,
                 packed by column, compressed with xz and in base64
================ ============================================================

``--resume`` refuses a checkpoint whose fingerprint or search settings
differ from the work tree, and names the files that changed, because the
cached scores and the population were judged on the old arithmetic.
``--revalidate N`` resumes across a change of the model sources when the
``N`` best tables of the checkpoint score exactly the same on the changed
model, and records the changed files under ``revalidated``. A new search
refuses to overwrite an unfinished checkpoint of the same arithmetic unless
you give ``--restart``. The Python scoring code is not in the fingerprint,
so a change to ``dv/py/ga_eval.py`` that changes the score needs a new
search without ``--resume``.

The generator writes only ``zr_taps_prod.vh`` when ``--product`` is given,
with the result file, the seed, the number of generations and the
fractional bits in its header, and otherwise the reference and test tables.
The result that made the product table is committed beside it as
``rtl/include/zr_taps_prod.json``.

Runtimes
~~~~~~~~

A table costs 274,400 replayed beats at 52 lanes: 40,000 on each AWGN point
and on ``conv``, and 34,400 on ``conv-qpsk``, and 34,520 beats at 8 lanes
on the four 8-lane runs. The search of the product table ran on a machine
with 8 cores shared with a layout run and other builds (load average 14 to
20), with three workers and later two.

================================================ ============= =======================
Run                                              Time          Make target
================================================ ============= =======================
Recording the eleven channels, whole model       about 2 min   ``ga``
Reference replays, eleven channels, every lane   8 s           ``ga``
One table, eleven channels                       3.4 to 4.2 s  ``ga``
                                                 of CPU time
Generation 0, 50 new tables, 2 workers           187 s         ``ga``
A later generation, 20 to 40 new tables,         38 to 110 s   ``ga``
3 workers
Target 1, ten whole-model runs of 40,000 beats   about 8 min   ``measure-target1``
at 52 lanes, 10 workers
================================================ ============= =======================

A generation brings at most 47 new tables (50 less the 3 elites), and fewer
when children repeat cached tables. ``make measure-ga-rank`` took 7.41 s of
CPU time a table for every lane of every beat over the whole AWGN window and
3.53 s for the sampled AWGN score, with the shorter tracking runs of an
earlier score.

Product table
-------------

The product table was picked from the checkpoint of the search with the
score of Evaluation at the final step of ``2^-8`` (``make ga GA_WORKERS=3
GA_ARGS="--range-beats 0 --stop-at 03:55"``, resumed once with two
workers). The search was not finished. The table had to be fixed after 44
generations so that the top-level tests could be run on it, and the search
went on beside them (Search state). Of the admissible tables of the
checkpoint, taken from the cheapest up, the first whose whole-model 8-lane
runs (``cold``, ``snap``, ``phase``, ``mkf``, ``foe-zero`` and ``format``
as in the tests) kept 0.15 dB over the floor of 16.5 dB on both
polarizations, and 0.45 dB on ``format``, was taken. The 8-lane score alone
leaves less than 0.15 dB on the earliest test window. The redundant bits
were taken from the tap range of the table over the records of the search,
as ``--range-beats 0`` does. The result is ``rtl/include/zr_taps_prod.json``,
and ``gen_tap_tables.py --product`` writes the include file from it.

=============================== ==============================================
Item                            Value
=============================== ==============================================
Checkpoint                      Generation 44 of 500, 1,511 tables scored
Product table                   876 fractional bits, 758 stored bits per part
Cheapest admissible table of    852 fractional bits, 8-lane runs 0.02 dB
that checkpoint                 short of the 0.15 dB margin
Earlier product table           639 fractional bits at ``2^-7``, picked on
                                target 1 alone, not admissible
=============================== ==============================================

================================= ============== ==============
Table                             Fractional     Stored bits
                                  bits (cost)    per part
================================= ============== ==============
Reference (``zr_taps_ref.vh``)    1,260          1,344
Product (``zr_taps_prod.vh``)     876            758
Product against the reference     70 %           56 %
================================= ============== ==============

The losses of the product table in the score of the search, with the
redundant bits removed, are below. No tap saturated in the range and check
replays.

============ ========== ========== ==========
Channel      Reference  Loss       Room in the
                                   score
============ ========== ========== ==========
awgn-10      9.82 dB    0.016 dB   average
awgn-12      11.83 dB   0.017 dB   0.03 dB
awgn-14      13.85 dB   0.024 dB   0.08 dB
awgn-16      15.85 dB   0.021 dB   0.08 dB
awgn-18      17.83 dB   0.030 dB   0.03 dB
Average                 0.022 dB   0.4 dB
conv         17.84 dB   0.347 dB   0.4 dB
conv-qpsk    17.49 dB   0.157 dB   0.4 dB
conv-8       17.41 dB   0.247 dB   0.3 dB
conv-8-early 17.26 dB   0.226 dB   0.3 dB
rot-fast-8   17.40 dB   0.050 dB   0.3 dB
conv-qpsk-8  17.79 dB   0.213 dB   0.3 dB
============ ========== ========== ==========

The BER room at 12 and 18 dB holds the AWGN points to a few hundredths of a
dB, so the table spends its bits on the AWGN points and keeps its losses on
the tracking runs. Six coefficients keep 15 fractional bits and 5 keep none,
and 19 coefficients keep a single stored bit, 12 of them in the cross
filters. The smaller final step needs about one fractional bit more per
coefficient than ``2^-7`` for the same tracking, because a tap moves only
when its update reaches half its LSB. The table of 956 bits, which passed
the tests at ``2^-7``, loses 2.57 dB on ``conv`` in this score.

Search state
~~~~~~~~~~~~

The search stopped at its stop time after generation 256 of 500 with 4,597
tables scored, and its checkpoint ``dv/ga/ga_state.json`` can be resumed
with ``GA_ARGS="--range-beats 0 --resume"``. Its cheapest admissible table
then had 687 fractional bits. The cheapest admissible table at generation
196 (700 bits, 629 stored bits per part) gives BER gaps of 0.44, 0.29, 0.24, 0.25 and 0.29 dB,
reaches ``conv`` at 162,816 symbols and ends the 8-lane whole-model runs
0.10 dB over the floor (``top-lock-snap``), but it has not been run on the
top-level tests, so it is not the product table. ``dv/ga/ga_best.json``
holds the table of the best fitness at the stop (685 bits, 0.2 bits of
penalty) with its redundant bits.

Target 1 measurement
--------------------

``make measure-target1`` runs the five AWGN points at 52 lanes for 40,000
beats each, with the reference table and with ``TARGET1_TABLE``, and
averages the output SNR at the zr_dmap input and the equalizer SNR over the
second half of each run, at the reset settings. It prints the loss of the
average output SNR against the reference and the margin to 0.4 dB, the
equalizer SNR loss and ``CNT_TAP_SAT`` of every run, and never fails on a
missed target. Measured results gives the figures of the product table:
0.02 dB of output SNR loss and of equalizer SNR loss, with no tap
saturation.

Saturation of a one-bit tap
---------------------------

``make test-top-taps-sat`` builds the 8-lane testbench with the test table
under ``build/tb/taps8`` and runs the ``taps-sat`` test in lockstep on
``conv``. The test takes every tap of ``hxy`` and ``hyx`` with a single
stored bit (``bw`` = ``d``), which holds ``-2^-bw`` or 0. The test table has
six, among them the edge taps 0 and 20 of both filters with ``bw`` = 0.
``make test-top-taps-sat-prod`` runs the same test on the product table's
12 (taps 2, 6, 7, 13, 17, 18, 19 and 20 of ``hxy`` and 1, 7, 15 and 19 of
``hyx``, among them the edge tap 20 of ``hxy`` with ``bw`` = 2 and four taps
with ``bw`` = 0).

1. After 2,000 cycles every filter is frozen, and ``CNT_TAP_SAT`` is cleared.
2. The preload is written with the centre spike and with values on the
   one-bit taps that sit on both sides of their rounding and saturation
   points. With ``bw`` = 0 these are +16,384 and +32,767, which saturate to
   0, +16,383 and -1, which round to 0, and -16,384, -16,385 and -32,768,
   which round to -1. For a larger ``bw`` the same pattern is scaled to the
   tap's LSB of ``2^(15 - bw)``. The k-th one-bit tap takes the k-th of four
   pairs, so the first four taps cover every point. ``CNT_TAP_SAT`` must
   equal the number of saturated parts and the count summed from
   ``upd_sat_cnt``, and ``INT_STATUS.TAP_SAT`` must be set.
3. A preload commit loads the taps. Every one-bit tap must hold its
   saturated value on ``upd_taps`` and read back through a snapshot as
   ``H << (15 - bw)``. A wrap would read +1 as -1.
4. ``hxy`` alone adapts with ``STEP`` = 0, which pushes its one-bit taps
   past their range. They must saturate at least once, every part must stay
   a one-bit value, and after a final freeze ``CNT_TAP_SAT`` must equal the
   sum of ``upd_sat_cnt`` over the whole test.

The expected values are computed from each tap's ``bw`` and ``d``.

=========================== ========== =========== ============ ===============
Make target                 One-bit    Saturated   Saturating   ``CNT_TAP_SAT``
                            taps       parts at    writes under at the end
                                       preload     adaptation
=========================== ========== =========== ============ ===============
``test-top-taps-sat``       6          6           10,631       92,535
``test-top-taps-sat-prod``  12         13          20,427       99,208
=========================== ========== =========== ============ ===============

Tests with the product table
----------------------------

The product table is the default, so every test of ``make test`` that does
not name another table runs it, among them the top-level tests at 8 lanes,
``test-mimo-l8-prod``, ``test-upd-l8-prod``, ``test-upd-reinit-l4-prod``
and ``test-upd-reinit-l8-prod``. The 55 top-level tests on the 8-lane bench
pass with it. The nine that ended under their floor with the earlier table
end as follows (floor 16.5 dB, output SNR at the FEC port). The earlier
figures are those of the 639-bit table at the final step of ``2^-7``.

======================= ========== ========== ============
Test                    X          Y          Earlier
                                              table, X / Y
======================= ========== ========== ============
``top-lock-snap``       16.67 dB   16.61 dB   16.16 / 15.89
``top-lock-cold``       16.83 dB   16.80 dB   16.39 / 16.16
``top-lock-mkf``        16.96 dB   16.98 dB   16.56 / 16.16
``top-lock-foe-zero``   16.97 dB   16.97 dB   16.11 / 16.83
``top-lock-phase``      16.82 dB   16.95 dB   16.54 / 16.15
``top-lock-trgain``     17.01 dB   17.10 dB   16.55 / 16.28
``top-lock-los``        16.84 dB   16.86 dB   16.59 / 16.14
``top-lock-format``     17.26 dB   17.40 dB   16.29 / 16.72
``top-cover-m``         16.79 dB   16.84 dB   16.36 / 16.04
======================= ========== ========== ============

``top-lock-snap`` keeps the least margin, 0.11 dB, because its window ends
about 5,150 cycles after reset, where the reference formats reach only
about 16.8 dB in the model.

``make lockstep-52`` was not run with this table, and ``test-top-taps-sat``
and ``test-top-cover-apb-l4``, which need benches of their own, were not run
at the new reset step (Known issues).

``test-top-taps-sat-prod`` takes the 12 one-bit coefficients of ``hxy`` and
``hyx`` and passes. The formal proof ``formal-upd-coef-edge`` takes
coefficient 20 of ``hxx``, which has 14 fractional bits in this table.

Limits
------

Known issues lists the unfinished search and the bits sized on eleven runs.
Beyond those:

* The AWGN points are scored on a quarter of the target 1 window (see Rank
  agreement).
* The table was searched on the equalizer arithmetic, the ladders and the
  reset settings of this release. A change to zr_err, zr_upd or the update
  pipeline, or other reset settings, needs a new ``make ga``, which also
  records the channels again.
* The replay takes the singularity request of zr_mon from the reference
  run, so a candidate whose own output would raise the request is scored
  without the Y reinit that would follow. No request was seen in the
  records.
* The 1 kHz rotation of ``conv`` turns the polarization by only about
  0.5 rad in the 40,000 beats at 52 lanes over which the tap ranges of the
  product table were taken.
