Tap-width search
================

The stored width of every equalizer coefficient comes from the tap table
(``ZR_TAP_BW`` and ``ZR_TAP_D``, see the zr_mimo and zr_upd chapters). The
product table is found in two steps, as in the hybrid-precision method of
the reference documents. A genetic search picks the fractional width ``bw``
of each of the 84 coefficients and leaves the integer part alone. The
redundant sign bits ``d`` of each coefficient are then taken from the
largest value that its real and imaginary parts reach under adaptation, and
the left shift removes them. The search runs in Python over the bit-accurate
C model, so a table is judged by exactly the arithmetic that the RTL
performs.

The searched table is ``rtl/include/zr_taps_prod.vh``. ``zr_taps.vh``
selects it when ``ZR_CFG_TAPS_PROD`` is defined, and the test table when
``ZR_CFG_TAPS_TEST`` is defined. Without a define the reference table is
used. The searched table of this release misses target 1 by 0.42 dB (see
Product table), so the block is built with the reference table by default
until a search gives a table that meets it.

Cost and constraints
--------------------

The search minimizes the fitness

.. code-block:: text

   fitness(bw) = sum over c of bw(c)
               + alpha * max(0, mean_awgn - tau)
               + alpha * max(0, loss_conv - tau)
               + alpha * max(0, loss_conv_qpsk - tau)

The first term is the hardware cost of the reference documents, the total
number of fractional bits of the 84 coefficients (1,260 for the reference
table). ``loss`` on a channel is the equalizer SNR of the reference table
minus that of the candidate, in dB, on the same channel with the same seed
and the same settings. ``mean_awgn`` is the average loss over the five SNR
points of target 1 (``awgn-10``, ``awgn-12``, ``awgn-14``, ``awgn-16`` and
``awgn-18``). The threshold ``tau`` is 0.4 dB, and the penalty factor
``alpha`` is 1,000 bits per dB, so a table that breaks a constraint by 0.01 dB
costs 10 bits more.

``conv`` and ``conv-qpsk`` enter as two constraints of their own, with the
same threshold. They are needed for two reasons. A tap with a small ``bw``
moves only when its update reaches half its LSB, so a table must be scored
while the taps converge and track: ``conv`` starts cold with a rotating
polarization and 5 ps of DGD, and ``conv-qpsk`` restarts the mode ladder
with a QPSK-to-16QAM commit. And the five AWGN points have no dispersion, so
their edge taps stay near zero and the AWGN constraint alone would prune
them, although the 20 km of dispersion on ``conv`` needs them.

Genetic operators
-----------------

================== ==========================================================
Setting            Value
================== ==========================================================
Genes              ``bw`` of coefficients 0 to 83, integers 0 to 15
Population         50
Generations        At most 500
Stall              The search stops after 50 generations without an
                   improvement of the best fitness by more than 1e-6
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

The best table of all generations is the result. A table that has been
scored is kept in a cache, so elites and repeated children are not run
again. The model and the channels are deterministic, so two searches with
the same seed give the same generations.

Evaluation
----------

A candidate is scored at 52 lanes, the product's lane count, with ``m`` = 8
update lanes, the reset settings and its tap table with ``d`` = 0. Only the
equalizer loop (zr_win, zr_mimo, zr_err and zr_upd) is run for a candidate.
The front end, the timing loop and the host port do not depend on the tap
table, so their outputs are recorded once per channel and replayed for every
candidate:

1. At the start of a search, each channel of the table below is run once
   through the whole model with the reference table, with the timing loop
   closed through the synthesizer stand-in of ``zr_link.py``. From the
   record's first cycle on, every cycle keeps what the ports show to the
   equalizer loop: the ``zr_tr`` output beat, the ``csr_*`` settings, the
   sideband and tap commands of zr_csr, and the singularity request of
   zr_mon. The records and the transmitted symbols are written to
   ``ga_records.pkl`` in the output folder and reused by a later search with
   the same run lengths.
2. For each candidate, ``zr_eval_run`` in ``dv/model/zr_model_eval.c``
   builds the four units with the candidate's table, resets them and steps
   them over a record exactly as ``zr_model_step`` does. It calls the
   units' own step functions, so it follows any change to their
   arithmetic.

Every channel but ``conv-qpsk`` runs cold from reset, so a table is scored
on the taps it reaches itself, through the mode and step ladders, as in the
target 1 runs. ``conv-qpsk`` is warm in QPSK and restarts the mode ladder
with the format commit. Its record begins after a cold run of 5,600 beats,
with a preload of the reference table's tap register of that cycle and a
``NEXT`` commit. The replayed units leave reset at the first recorded cycle,
so a candidate runs the centre spike until the commit and then starts from
the reference taps, rounded and saturated to its own formats by the
preload.

=========== ======================================== ============================
Channel     Replayed run                             Scored window
=========== ======================================== ============================
awgn-10 to  8,000 beats from reset                   Beats 6,000 to 8,000
awgn-18                                              (104,000 symbols per
                                                     polarization)
conv        5,500 beats from reset                   Beats 3,000 to 5,500
conv-qpsk   400 beats in QPSK from the preload,      From 64 beats after the
            then 2,500 beats after the commit of     commit to the end
            ``MODE`` = 1 on the switch symbol
            (beat 6,000, ``switch_sym`` overridden)
=========== ======================================== ============================

The record of ``conv-qpsk`` commits ``MODE`` = 0 at the first beat and again
with the preload, because the replayed zr_err leaves reset in 16QAM. The
format commit restarts 2,048 beats of CMA, so most of its scored window lies
in CMA. The run lengths are options (``--fast NAME=BEATS``), and
``--score full`` returns to whole-model runs at 8 lanes.

The score is the equalizer SNR of ``mimo_*`` as doc/results.rst defines it,
with the carrier phase taken from the transmitted symbols and a real gain
per block of 512 symbols, over both polarizations of the scored window. The
equalizer SNR is used rather than the output SNR because the output SNR at
the low points is dominated by the quadrant changes of zr_cpr. Each channel
replay of each candidate is one job for a pool of worker processes (3 by
default, ``GA_WORKERS``).

The reference table is replayed once at the start, and its scores are the
reference of every loss. The reference replays line up the output with the
transmitted symbols over delays of up to 200 symbols, and the candidates
over delays of up to 8 symbols around the reference's mapping.

The replay is checked against the whole model by ``test-ga-smoke``: the test
table is replayed over a cold 8-lane record of ``conv`` and must give the
same ``mimo_*`` beats and the same number of tap saturations as a
whole-model run with that table. Beyond that, the replay holds only as long
as the singularity request of zr_mon stays as recorded. The request is
replayed from the reference run, and no request was raised in any record.

Rank agreement
~~~~~~~~~~~~~~

``make measure-ga-rank`` scores eight tables with the fast score and with
whole-model runs of the five AWGN points at 52 lanes, and compares the
average AWGN loss of both. The tables are drawn as in the initial
population, with floors spread from 5 to 12 (seed 7). The whole-model runs
start cold and last 12,000 beats, and the equalizer SNR is taken over their
second half. The same whole-model runs were compared with three versions of
the AWGN score (``--full-from`` reuses them):

===== ====== ============ ============ ============ ============
Table Bits   Whole model  Cold, beats  Cold, beats  Warm start,
                          6,000 to     4,500 to     1,100 beats
                          8,000        6,000
===== ====== ============ ============ ============ ============
1     842    9.57 dB      8.83 dB      6.53 dB      0.02 dB
2     887    9.21 dB      6.47 dB      4.71 dB      0.05 dB
3     936    2.83 dB      2.51 dB      2.38 dB      0.00 dB
4     949    1.05 dB      0.77 dB      0.55 dB      0.00 dB
5     992    0.20 dB      0.15 dB      0.13 dB      0.00 dB
6     1011   0.12 dB      0.10 dB      0.08 dB      0.01 dB
7     1080   0.02 dB      0.02 dB      0.03 dB      0.04 dB
8     1128   0.01 dB      0.01 dB      0.01 dB      0.02 dB
===== ====== ============ ============ ============ ============

Both cold scores rank the eight tables exactly as the whole-model runs do
(Spearman rank correlation 1.000) and put all eight on the same side of
0.4 dB. The default, beats 6,000 to 8,000, is closer in size, but it still
reads about a quarter less loss than the later window of the whole-model
runs, because a tap that is too coarse for the final step falls further
behind as the run goes on. A table that the search holds at 0.4 dB can
therefore lose more in ``measure-target1``.

The warm start, in which each AWGN point began from the reference table's
converged taps, rounded to the candidate's formats, with RDE and the final
step at once, ranked the tables no better than chance (Spearman 0.024). It
never lets a narrow tap fail to converge, which is what costs those tables
their SNR, so it was dropped (see Product table). It is still available as
``--fast awgn_warm=1``.

Redundant bits
--------------

When the search ends, the best table is run once more on the seven channels
with ``d`` = 0, and the smallest and largest value of the real and imaginary
part of every coefficient in the tap register are kept over every cycle of
every run. These range runs use their own lane count and length
(``--range-lanes`` and ``--range-beats``, 52 lanes and 40,000 beats by
default), because the taps of a long 52-lane run reach values that a short
8-lane run never shows (see Status). The reference table is run again at the
same size, and the loss of the best table before the shift is printed. ``d`` of a coefficient is the largest number of bits that still
holds that range in ``W = 1 + bw - d`` bits, less ``--guard`` bits of
margin (0 by default). The table with those ``d`` is run again, and the
losses and the sum of ``CNT_TAP_SAT`` over the runs are printed. A
coefficient that did not move in any run keeps a single stored bit, so a
channel outside the evaluation set can saturate it. That saturation is
counted and never wraps.

Running the search
------------------

========================== ====================================================
Make target                Runs
========================== ====================================================
``ga``                     The full search with the fast score, then
                           ``build/ga/include/zr_taps_prod.vh`` and an
                           elaboration of the block with it at 52 lanes.
                           Not in ``make test``.
``ga-short``               Four generations, and the range runs at 8 lanes and
                           3,000 beats, into ``build/ga-short``
``ga-install``             Copies ``build/ga/ga_best.json`` to
                           ``rtl/include/zr_taps_prod.json`` and generates
                           ``rtl/include/zr_taps_prod.vh`` from it
``test-ga-smoke``          The replay check of Evaluation, then population 4
                           and two generations on short 8-lane records. The
                           search runs twice with one seed and must give the
                           same generations, and the reference table must
                           score a loss of exactly 0 dB on every channel
                           against itself.
``measure-ga-rank``        The rank agreement of the fast score, on the
                           records of ``make ga``
``measure-target1``        Target 1 at 52 lanes for ``TARGET1_TABLE``
                           (default ``rtl/include/zr_taps_prod.vh``)
========================== ====================================================

``GA_ARGS`` passes options to ``dv/py/ga_search.py``, for example
``GA_ARGS="--stop-at 21:00"`` to end the search after the generation that
passes 21:00 UTC. The search saves its state after every generation in
``ga_state.pkl`` in its output folder, and ``GA_ARGS=--resume`` continues a
search that was stopped. The result ``ga_best.json`` holds ``bw``, ``d``,
the losses, the tap ranges, the settings and the number of generations.

The generator writes only ``zr_taps_prod.vh`` when ``--product`` is given,
and names the result file, the seed, the number of generations and the
fractional bits in its header. Without it, it writes the reference and test
tables. The result that made the product table is committed beside it as
``rtl/include/zr_taps_prod.json``.

``zr_taps.vh`` selects the product table when ``ZR_CFG_TAPS_PROD`` is
defined, the test table when ``ZR_CFG_TAPS_TEST`` is defined, and the
reference table otherwise.

Runtimes
--------

The times below were taken with 4 worker processes on an 8-core machine that
was running other builds and searches at the same time (load average 14 to
19), so they vary by a factor of about two from one generation to the next.

================================================ ============= =======================
Run                                              Time          Make target
================================================ ============= =======================
Records of the seven channels, whole model,      about 2.5 min ``measure-ga-rank``,
52 lanes, 4 workers                                            reused by ``ga``
Reference replays, seven channels                3.5 s         ``ga``
One table, 48,400 replayed beats at 52 lanes     1.65 s of 4   ``ga``, average
                                                 workers
One generation, 25 to 50 new tables              26 to 107 s,  ``ga``
                                                 58 s average
36 generations (1,268 tables, 8,883 replays)     2,093 s       ``ga``
Range and check runs, 21 whole-model runs of     about 4 min   ``ga`` with
20,000 beats at 52 lanes                                       ``--range-beats 20000``
Eight tables on the five points, whole model,    2,667 s       ``measure-ga-rank``
12,000 beats at 52 lanes, one worker
================================================ ============= =======================

At 58 s a generation, 500 generations would take about 8 hours on this
machine, less as the population converges and more children come from the
cache, and less again if the stall rule ends the search. The replay costs
about 30 us per beat at 52 lanes on an idle core, against about 0.6 ms per
beat for a whole-model run driven from Python.

Product table
-------------

The product table was searched with ``make ga GA_WORKERS=4 GA_ARGS="--stop-at
20:58 --range-beats 20000"`` at the settings of Genetic operators (population
50, crossover 0.8, 3 elites, seed 1). The search was stopped by the clock
after 36 of the 500 generations, with the best fitness still falling by a
few bits per generation, so the stall rule did not end it. It scored 1,268
tables, which is 8,883 channel replays, in 2,093 s.

================================= ============== ==============
Table                             Fractional     Stored bits
                                  bits (cost)    per part
================================= ============== ==============
Reference (``zr_taps_ref.vh``)    1,260          1,344
Product (``zr_taps_prod.vh``)     709            575
Product against the reference     56 %           43 %
================================= ============== ==============

The best table had an average fast-score AWGN loss of 0.360 dB, 0.371 dB on
``conv`` and -0.597 dB on ``conv-qpsk``, so all three constraints held. The
range and check runs, whole-model runs of 20,000 beats at 52 lanes scored
over their second half, read more: an average AWGN loss of 0.615 dB (0.37,
0.63, 0.66, 0.68 and 0.75 dB from 10 to 18 dB), 1.07 dB on ``conv`` and
0.49 dB on ``conv-qpsk``. Those runs are longer than the fast score's
windows, and a search that keeps its best table at the threshold also keeps
the table whose score happened to read lowest. The redundant bits removed
218 more bits with no tap saturation and no change of any loss in the check
runs. Twenty-two coefficients keep a single stored bit, among them tap 20 of
``xy`` with ``bw`` = 0.

The first search, with the AWGN points started warm, ran 75 generations
(2,391 tables, 2,896 s) and reached 610 fractional bits at a warm AWGN loss
of 0.33 dB. It was stopped and discarded when the rank check showed that
the warm score does not see convergence failures, and the product table
comes from the second search alone, started afresh from the initial
population.

Target 1 measurement
--------------------

``make measure-target1`` runs the five AWGN points at 52 lanes for
40,000 beats each, with the reference table and with ``TARGET1_TABLE``,
and averages the output SNR at the FEC port and the equalizer SNR over the
second half of each run, as doc/results.rst defines them. It prints the loss
of the table's average output SNR against the reference and the margin to
the 0.4 dB target, the equalizer SNR loss beside it, and ``CNT_TAP_SAT`` of
every run. It reports and never fails on a missed target.

The product table misses target 1 (``make measure-target1
TARGET1_ARGS="--set DMAP_CTRL=0x20"``, 52 lanes, 40,000 beats per point,
second half, 3 workers, about 7 minutes). ``DMAP_CTRL`` = 0x20 fixes the LLR
scale at 32, so that the output SNR can be rebuilt from the LLRs. The run
was taken on the block with the carrier recovery and the 15-cycle update
loop of this release:

========= ========== ========== ========== ========== ==============
Channel   Reference  Product    Reference  Product    ``CNT_TAP_SAT``
          output     output     equalizer  equalizer  of the product
========= ========== ========== ========== ========== ==============
awgn-10   9.29 dB    8.89 dB    9.56 dB    9.20 dB    9
awgn-12   11.48 dB   10.76 dB   11.55 dB   10.86 dB   0
awgn-14   13.57 dB   12.61 dB   13.61 dB   12.66 dB   1
awgn-16   15.60 dB   14.64 dB   15.65 dB   14.68 dB   0
awgn-18   17.56 dB   16.48 dB   17.64 dB   16.54 dB   0
Average   13.50 dB   12.68 dB   13.60 dB   12.79 dB
========= ========== ========== ========== ========== ==============

The average output SNR loss is 0.82 dB against the target of 0.4 dB, and
the average equalizer SNR loss 0.81 dB. The loss grows with the length of
the run: 0.36 dB in the fast score (beats 6,000 to 8,000), 0.62 dB over
beats 10,000 to 20,000 of the check runs and 0.81 dB over beats 20,000 to
40,000 here. Taps that are too coarse for the final step of ``2^-7`` stop
following the reference table's taps while those keep converging. At the
reset settings, where zr_mon sets the LLR scale, the same run read 1.15 dB
of output SNR loss, because the rebuild of the output SNR from the LLRs
does not hold at that scale (doc/known_issues.rst).

Saturation of a one-bit edge tap
--------------------------------

``make test-top-taps-sat`` builds the 8-lane testbench with the test table
(``ZR_CFG_TAPS_TEST``) under ``build/tb/taps8`` and runs the ``taps-sat``
test in lockstep with the model on the ``conv`` channel. The test takes
every edge tap of ``hxy`` and ``hyx`` with a single stored bit (``bw`` =
``d``), which holds -1 or 0. The test table has four, taps 0 and 20 of both
filters with ``bw`` = 0. ``make test-top-taps-sat-prod`` runs the same test
in an 8-lane testbench built with ``ZR_CFG_TAPS_PROD`` under
``build/tb/taps8prod``, on the product table, whose only such tap is tap 20
of ``hxy`` (``bw`` = 0).

1. After 2,000 cycles every filter is frozen, and ``CNT_TAP_SAT`` is cleared.
2. The preload is written with the centre spike and with values on the four
   edge taps that sit on both sides of the rounding and saturation points
   (+16,384 and +32,767 saturate to 0, +16,383 and -1 round to 0, -16,384,
   -16,385 and -32,768 round to -1). ``CNT_TAP_SAT`` must equal the number
   of saturated parts (3) and the count summed from ``upd_sat_cnt``, and
   ``INT_STATUS.TAP_SAT`` must be set.
3. A preload commit loads the taps. Every edge tap must hold its saturated
   value on ``upd_taps`` and read back through a snapshot as 0 or -32,768. A
   wrap would read +1 as -1.
4. ``hxy`` alone adapts with ``STEP`` = 0, which pushes its edge taps past
   their range. The edge taps must saturate at least once, every part must
   stay a one-bit value, and after a final freeze ``CNT_TAP_SAT`` must equal
   the sum of ``upd_sat_cnt`` over the whole test.

The rounding and saturation points in step 2 are those of ``bw`` = 0, and the
expected values are computed from each tap's ``bw`` and ``d``. The lockstep
compares the tap register and every APB read with the model in every cycle.

On the test table (``make test-top-taps-sat``) 4,999 saturating writes of the
edge taps were seen and ``CNT_TAP_SAT`` read 91,833. On the product table
(``make test-top-taps-sat-prod``) one part saturated on
the preload writes, 1,880 saturating writes of the edge tap were seen under
adaptation, and ``CNT_TAP_SAT`` read 99,534, equal to the sum of
``upd_sat_cnt``.

Limits
------

* The search ran 36 of its 500 generations, so the product table is not the
  end point of the search that the requirements describe (see Product
  table).
* The fast score reads less loss than longer whole-model runs: about a
  quarter less in the rank check, and 0.36 against 0.62 dB for the product
  table. The search holds the fast score, not the target 1 runs, at 0.4 dB.
* The table was searched on the equalizer arithmetic, the ladders and the
  reset settings of this release. A change to zr_err, zr_upd or the
  update pipeline, or other reset settings, needs a new ``make ga``, which
  also records the channels again.
* The replay takes the singularity request of zr_mon from the reference
  run. A candidate whose own output would raise the request is scored
  without the Y reinit that would follow. No request was seen in the
  records.
* The tap ranges for ``d`` come from the seven evaluation channels at
  20,000 beats. A coefficient that did not move there keeps one stored bit.
* The five points are AWGN only. ``conv`` and ``conv-qpsk`` keep the
  taps that dispersion, DGD and the format commit need, but the 1 kHz
  rotation of ``conv`` turns the polarization by only about 0.07 rad in a
  replay of 5,500 beats at 52 lanes.
