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

The product table is ``rtl/include/zr_taps_prod.vh``. It does not exist in
this release, because the search can only give a meaningful table once the
receiver reaches its accuracy at low SNR (see Status). ``zr_taps.vh`` selects
it when ``ZR_CFG_TAPS_PROD`` is defined. Without a define the reference table
is used, and ``ZR_CFG_TAPS_TEST`` still selects the test table.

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

Each candidate is run on the seven channels of ``dv/tests/cases/channels.txt``
below, with the reference model at 8 lanes (``m`` = 8, every symbol on an
update lane), the reset settings and its tap table with ``d`` = 0. The
timing loop is closed through the synthesizer stand-in of ``zr_link.py``.
During the search the candidates are scored with ``d`` = 0, which keeps the
integer part of every coefficient.

=========== ============ ============================ ==========================
Channel     Run          Scored window                Purpose
=========== ============ ============================ ==========================
awgn-10 to  8,000 beats  Beats 4,000 to 8,000         Target 1 points
awgn-18     from reset   (32,000 symbols per
                         polarization)
conv        8,000 beats  Beats 2,000 to 8,000, which  Convergence and tracking
            from reset   includes the end of the
                         convergence
conv-qpsk   8,000 beats  From 64 beats after the      Mode ladder restart
            from reset   commit to the end
=========== ============ ============================ ==========================

On ``conv-qpsk`` the channel switches to 16QAM at symbol 32,000 (beat 4,000,
``switch_sym`` overridden), and ``MODE`` = 1 is committed on that symbol after
``MODE`` = 0 at the first beat. The search stops if the reference run of
``conv-qpsk`` shows a delay other than 0, because the commit would then miss
the switch.

The score is the equalizer SNR of ``mimo_*`` as doc/results.rst defines it,
with the carrier phase taken from the transmitted symbols and a real gain
per block of 512 symbols, over both polarizations of the scored window. The
equalizer SNR is used rather than the output SNR, because at 8 lanes the
output SNR is dominated by the cycle slips of zr_cpr. Each channel run of
each candidate is one job for a pool of worker processes (3 by default,
``GA_WORKERS``).

The reference table is run once at the start, and its scores are the
reference of every loss. The reference runs line up the output with the
transmitted symbols over delays of up to 200 symbols, and the candidates
over delays of up to 8 symbols, which is enough because every reference run
lines up at a delay of 0.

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
``ga``                     The full search, then ``build/ga/zr_taps_prod.vh``
                           and an elaboration of the block with it at 52 lanes.
                           Not in ``make test``.
``ga-short``               Four generations on runs of 3,000 beats, and the
                           range runs at 8 lanes and 3,000 beats, writing
                           ``build/ga-short/zr_taps_prod.vh``
``test-ga-smoke``          Population 4, two generations, runs of 1,200
                           beats. The search runs twice with one seed and
                           must give the same generations, and the reference
                           table must score a loss of exactly 0 dB on every
                           channel against itself.
``measure-target1``        Target 1 at 52 lanes for ``TARGET1_TABLE``
========================== ====================================================

``GA_ARGS`` passes options to ``dv/py/ga_search.py``, for example
``make ga GA_ARGS="--beats 6000 --set UPD_CTRL=0x503"`` to score at another
step size. The search saves its state after every generation in
``ga_state.pkl`` in its output folder, and ``GA_ARGS=--resume`` continues
a search that was stopped. The result ``ga_best.json`` holds ``bw``, ``d``, the losses, the
tap ranges and the settings. To install a product table, copy the result
next to the generator and run::

   python3 rtl/include/gen_tap_tables.py rtl/include --product ga_best.json

The generator writes only ``zr_taps_prod.vh`` when ``--product`` is given,
and names the result file in its header. Without it, it writes the reference
and test tables as before.

Runtimes
--------

The times below were taken with 3 worker processes on an 8-core machine
that was running other builds at the same time (load average 18 to 23). A
second run of ``ga-short`` gave the same table in less time, and the ranges
show that spread.

================================================ ============= =================
Run                                              Time          Make target
================================================ ============= =================
Two searches of the smoke test                   18 s          ``test-ga-smoke``
Reference runs, 7 channels of 3,000 beats        3.1 s         ``ga-short``
One generation, 50 new tables, 3,000 beats       73 to 170 s   ``ga-short``
Four generations, 3,000 beats                    286 to 432 s  ``ga-short``
Reference runs, 7 channels of 8,000 beats        12 s          ``ga``, one
                                                               generation
One generation, 50 new tables, 8,000 beats       285 s         ``ga``, one
                                                               generation
Whole target with one generation, with the range 312 s         ``ga``, one
and check runs at 8 lanes and 8,000 beats                      generation
================================================ ============= =================

At the default 8,000 beats a table costs about 5.7 s of the 3 workers. A
generation has 35 to 50 new tables, because elites and repeated children
come from the cache, so it takes 3.5 to 5 minutes, and 500 generations take
about 30 to 40 hours on this machine, less when the stall rule ends the
search early. The range and check runs at 52 lanes, now the default, add 21
runs of 40,000 beats, which is about 10 to 15 minutes with 3 workers (a
52-lane run of 40,000 beats took about 70 s in ``measure-target1``).
``--beats`` and ``--workers`` trade accuracy and machine share for time.

Target 1 measurement
--------------------

``make measure-target1`` runs the five AWGN points at 52 lanes for
40,000 beats each, with the reference table and with ``TARGET1_TABLE``
(default ``rtl/include/zr_taps_test.vh``), and averages the output SNR at the
FEC port and the equalizer SNR over the second half of each run, as
doc/results.rst defines them. It prints the loss of the table's average
output SNR against the reference and the margin to the 0.4 dB target, and
the equalizer SNR loss beside it. It reports and never fails on a missed
target.

The target was run once with the test table, which was not chosen for
accuracy, to show the measurement. It took 7 minutes with 3 workers and
repeats the 52-lane figures of ``measure-snr`` in doc/results.rst.

================================ ============= ============= ==========
``make measure-target1``,        Reference     Test table    Loss
52 lanes, 40,000 beats
================================ ============= ============= ==========
Average output SNR, 5 points     11.35 dB      10.01 dB      1.34 dB
Average equalizer SNR, 5 points  13.50 dB      12.50 dB      1.01 dB
================================ ============= ============= ==========

The test table misses the 0.4 dB target by 0.94 dB. This says nothing about
the product table, which has not been searched.

Saturation of a one-bit edge tap
--------------------------------

``make test-top-taps-sat`` builds the 8-lane testbench with the test table
(``ZR_CFG_TAPS_TEST``) under ``build/tb/taps8`` and runs the ``taps-sat``
test in lockstep with the model on the ``conv`` channel. The test table has
``bw`` = 0 and ``d`` = 0 on taps 0 and 20 of ``hxy`` and ``hyx``, which hold
-1 or 0.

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

The lockstep compares the tap register and every APB read with the model in
every cycle. In the run of this release 4,947 saturating writes of the edge
taps were seen and ``CNT_TAP_SAT`` read 91,472. With the reference table the
test fails at once, because no coefficient has ``bw`` = 0. It will run on the
product table once that table has such taps.

Status
------

The search, its smoke test, the generator and the target 1 measurement are
in place. The full search has not been run, because other parts of the
receiver (equalizer amplitude at low SNR, carrier recovery) are still being
fixed and a table searched before that would be tuned to those faults. Target
1 is therefore not measured and not claimed.

In this release the reference table itself gives an equalizer SNR of 7.1,
7.0, 6.4, 14.9 and 16.9 dB on the five points at the end of an 8,000-beat
run at 8 lanes. The three lowest points are in the amplitude collapse of
doc/results.rst (Known limits), so a loss there measures where each table's
collapse happens to settle, not its precision.

``ga-short`` was run once to check the path from search to include file. Its
best table, after 4 of 500 generations, has 867 fractional bits (reference
1,260) and an average AWGN loss of -0.11 dB, with losses of 0.13 dB on
``conv`` and 0.01 dB on ``conv-qpsk``. The redundant bits removed 291 more
bits, leaving 660 stored bits per part (reference 1,344), with no saturation
in the check runs and the same losses. That table was written only to
``build/ga-short`` and elaborates at 52 lanes. It is not a product table.
The same table was then measured at 52 lanes, with its ``d`` and once more
with ``d`` = 0, to see how the 8-lane score carries over:

==================================== ========== ========== ============== ==========
``make measure-target1``, 52 lanes,  Output     Equalizer  Output loss at ``CNT_TAP_SAT``
40,000 beats, 4-generation table     SNR loss   SNR loss   16 and 18 dB   at 16 and
                                                                          18 dB
==================================== ========== ========== ============== ==========
With ``d`` from the 8-lane range     4.32 dB    2.79 dB    0.49, 0.61 dB  1,342, 1,691
With ``d`` = 0                       3.45 dB    2.74 dB    0.32, 0.51 dB  0, 0
==================================== ========== ========== ============== ==========

Two lessons follow. The ranges of a 3,000-beat run at 8 lanes are far too
narrow for a long 52-lane run, which is why the range runs now default to 52
lanes and 40,000 beats. And a table that scored -0.11 dB at 8 lanes loses
about 2.7 dB of equalizer SNR at 52 lanes, most of it at the three low
points, where the amplitude collapse decides the result. The full search
must therefore wait for the receiver fixes, and its result must be checked
with ``measure-target1`` before it is installed. If the 8-lane score still
does not carry over once the receiver is fixed, the search can score at 52
lanes (``GA_ARGS="--lanes 52"``) at about ten times the run time per beat.

One generation of ``ga`` at the default settings was also run to time it.
Its best table had 959 fractional bits and 767 stored bits per part after
the shift, and it stayed in ``build/ga-gen1``.

Limits
------

* The search scores at 8 lanes. The update arithmetic per beat is the same
  as at 52 lanes, but an 8-lane beat holds 8 symbols, so the taps converge
  about 6.5 times faster in symbols and the tracking load per update is
  lower. ``measure-target1`` at 52 lanes is the check of a result.
* Runs of 8,000 beats end before full convergence at 8 lanes. The reference
  equalizer SNR on ``awgn-18`` is about 17.0 dB at the end of the scored
  window and about 17.3 dB after 11,000 beats, so part of a loss can be
  slower convergence rather than steady-state precision.
* The 1 kHz rotation of ``conv`` turns the polarization by only about
  0.016 rad during a run of 8,000 beats at 8 lanes (2.56 us). The tracking
  that the score sees is therefore mainly the convergence from the centre
  spike through 20 km of dispersion and the restart of the mode ladder
  after the format commit, not the rotation.
* The tap ranges for ``d`` come from the seven evaluation channels only.
* The SNR points are AWGN only, and at 14 dB and below the equalizer
  amplitude collapses in this release (doc/results.rst, Known limits), which
  makes the losses at those points noisy.
