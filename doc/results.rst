Measured results
================

The accuracy and convergence figures below come from the bit-accurate C
model (``libzr_model.so``) driven by the channel and ADC model
(``libzr_chan.so``) from Python. The model's synthesizer port closes the
timing loop. A stand-in applies each ``syn_phase`` word ``dly`` cycles after
its strobe, by the shortest step, as the zr_tr chapter requires, and the
channel samples every beat at the resulting unwrapped phase. The block is
configured through ``zr_model_apb`` with the register map, so every setting
reaches the data path through a commit, as it would on the chip. The channels
are those of ``dv/tests/cases/channels.txt``.

No figure here comes from the RTL. The model is checked against the RTL in
lockstep by the testbench, so the figures hold for the RTL only as far as
that comparison does.

Running the measurements
------------------------

======================== ===================================================
Make target              Runs
======================== ===================================================
``measure-snr``          Five AWGN points, reference and test tap tables
``measure-ber``          Five AWGN points, tap table ``MEASURE_TABLE``
                         (``prod`` unless given)
``measure-conv``         ``conv`` and ``conv-qpsk`` at 52 lanes, once for
                         each entry of ``MEASURE_CONV_SETS`` (``reset``
                         unless given), tap table ``MEASURE_TABLE``
``measure-jitter``       Five AWGN points at 52 lanes, two noise seeds each,
                         with the timing loop at its reset settings and off
``measure-gmi``          Five AWGN points at 52 lanes, GMI of the LLRs
``measure-all``          The five above
``measure-float``        Five AWGN points, the double-precision model beside
                         the bit-accurate model, at ``FLOAT_LANES`` (52).
                         ``FLOAT_SET`` adds settings to the bit-accurate run
``measure-float-cases``  Five sequences of top-level tests, replayed on
                         both models side by side at 8 lanes
``measure-amp``          Five AWGN points at 52 lanes (``MEASURE_AMP_LANES``),
                         signal amplitude against the nominal levels
``measure-bound``        Five AWGN points at 52 lanes: the MMSE bound, RDE with
                         the sent ring, RDE, and the bit-accurate model
                         (``BOUND_BEATS``, 24,000)
``measure-cpr``          Carrier recovery on six channels, 40,000 beats each,
                         aligned on the FEC port (``dv/py/measure_cpr.py``)
``measure-foe``          Settled residual of ``FOE_FREQ`` on every channel
                         of the set, 70,000 beats each
                         (``dv/py/measure_foe.py``). Fails when a mean
                         residual exceeds 5 MHz
``test-measure-smoke``   8 lanes, ``awgn-18``, 16,000 symbols, reference
                         table. Passes when an SNR comes out, whatever it is
``test-float-smoke``     Double-precision model alone, 52 lanes, ``awgn-18``,
                         624,000 symbols. Passes when at least 100 bit
                         errors were counted and the BER lies within 0.3 dB
                         of the closed-form curve (target 4)
======================== ===================================================

Each target runs its channels in parallel worker processes. The 52-lane
model runs about 680 beats a second on one core, so a 52-lane channel of
40,000 beats takes about a minute, and the 8-lane model about 14,000 beats a
second. The smoke test takes a few seconds. ``measure-snr`` and
``measure-ber`` run 40,000 beats per
channel at each lane count in ``MEASURE_LANES`` (default ``8 52``). You can
commit other settings before the measurement with ``MEASURE_SET``, a list of
``REGISTER=value`` words, for example::

   make measure-ber MEASURE_LANES=52 MEASURE_SET="UPD_CTRL=0x703"

Only the two smoke tests are in the regression. The other targets report and never
fail on a missed target, except ``measure-foe``, which fails on a residual above
5 MHz.

What is measured
----------------

The output symbols are lined up with the transmitted ones before anything is
counted. Each output polarization is matched to the transmitted polarization
and symbol delay that correlate best over the last 16,384 symbols of the run.
On every channel here both outputs matched their own polarization at a delay
of 0. The block does not resolve the quadrant, so the measurement does, from
the transmitted symbols.

zr_foe acts after the equalizer, so on a channel with a frequency offset
``mimo_*`` still turns by up to 0.08 turn per symbol. Before the alignment
the offset is estimated blind from the fourth power of ``mimo_*`` over the
second half of the run, common to both polarizations, and removed. The
estimate is printed. The output SNR needs no such step, because it is taken
after zr_foe and zr_cpr. With the reference table and reset settings, 40,000
beats (``measure_snr.py --lanes L --channels foe-p2g foe-m2g
--no-test-table``, the script of ``measure-snr``):

========= ===== ============ ========= ========= ========
Channel   Lanes Offset left  Equalizer Output    Quadrant
                on mimo_*    SNR       SNR       changes
========= ===== ============ ========= ========= ========
foe-p2g   8     1,990.5 MHz  17.55 dB  0.16 dB   2024
foe-m2g   8     -1,992.7 MHz 17.57 dB  10.64 dB  436
foe-p2g   52    1,998.7 MHz  17.49 dB  17.06 dB  3
foe-m2g   52    -1,997.9 MHz 17.50 dB  16.99 dB  1
========= ===== ============ ========= ========= ========

Quadrant changes are counted between blocks of 64 symbols here. The
equalizer SNR is now that of the other 18 dB channels. The output SNR at
8 lanes is the frequency estimator's failure to acquire (doc/known_issues.rst).

====================== =========================================================
Figure                 Definition
====================== =========================================================
Equalizer SNR          Error-vector SNR of ``mimo_*``. The carrier phase is
                       removed with the transmitted symbols over a centred
                       window of 21 symbols (1,001 on channels without phase
                       noise or frequency offset), and a real gain is fitted
                       per block of 1,024 symbols.
Output SNR             Error-vector SNR of the soft symbols on ``cpr_*``, the
                       zr_dmap input, which the model shows with every beat.
                       The quadrant is chosen per 64 symbols and a real gain
                       per 1,024 symbols. No phase is corrected. Symbols in
                       QPSK are left out.
BER                    Bit errors of the FEC hard bits against the Gray bits
                       of the transmitted symbols, with the quadrant chosen per
                       block of 1,024 symbols.
BER 64                 The same with the quadrant chosen per 64 symbols, which
                       hides most of the errors that a cycle slip causes.
Gap                    The channel's Es/N0 minus the Es/N0 at which the
                       closed-form Gray 16QAM curve gives the measured BER.
Amplitude              RMS of ``mimo_*`` over the settled part, both
                       polarizations, divided by the nominal 0.791 (16QAM
                       levels of 0.25 and 0.75).
Quadrant changes       Changes of the chosen quadrant between neighbouring
                       blocks, both polarizations, with blocks of 1,024
                       symbols in the BER tables and of 64 symbols elsewhere.
                       Each is a cycle slip of zr_cpr that persisted, or at
                       low SNR a block too noisy to decide.
====================== =========================================================

The tables of earlier rounds that name ``DMAP_CTRL`` = 0x20 took the output
SNR from symbols rebuilt from the hard sign bit and the amplitude LLR at
``LLR_SCALE`` = 32, which gives ``|x|`` to within 1/64 up to 1.45 and lowers
the figure by about 0.07 dB at 18 dB. At any other LLR scale that rebuild
does not hold, so the output SNR is now taken before zr_dmap, whatever scale
zr_mon sets.

Steady-state figures are taken over the second half of the run, which is
1,039,360 symbols per polarization at 52 lanes and 159,744 at 8 lanes.

Output SNR and tap formats
--------------------------

Target 1 asks for the average output SNR with the searched hybrid-precision
tap table to be within 0.4 dB of the same model with the reference formats.
The product table (``zr_taps_prod.vh``, the default of ``zr_taps.vh``) comes
from the genetic search of doc/units/tap_search.rst, and ``make
measure-target1`` measures it at 52 lanes against the reference table
(``zr_taps_ref.vh``, bw = 15 and d = 0 on every tap).

``make measure-target1 TARGET1_ARGS="--set DMAP_CTRL=0x20"``, 52 lanes,
40,000 beats per point, second half, with the LLR scale fixed at 32 so that
the output SNR can be rebuilt from the LLRs:

========= ========== ========== ========== ==========
Channel   Reference  Product    Reference  Product
          output     output     equalizer  equalizer
========= ========== ========== ========== ==========
awgn-10   9.29 dB    9.06 dB    9.56 dB    9.37 dB
awgn-12   11.48 dB   11.31 dB   11.55 dB   11.39 dB
awgn-14   13.57 dB   13.34 dB   13.61 dB   13.38 dB
awgn-16   15.60 dB   15.38 dB   15.65 dB   15.43 dB
awgn-18   17.56 dB   17.34 dB   17.64 dB   17.42 dB
Average   13.50 dB   13.29 dB   13.60 dB   13.40 dB
========= ========== ========== ========== ==========

The product table loses 0.21 dB of average output SNR and 0.20 dB of average
equalizer SNR, so target 1 is met with a margin of 0.19 dB. The table costs
956 fractional bits against the reference's 1,260 (76 %) and stores 804
bits per part against 1,344 (60 %). It comes from 3 of the 500 generations
of the search (doc/units/tap_search.rst, Product table). The search of all
500 generations has been started but has not reached generation 500 (same
chapter, Full search). Its score ranks tables exactly as ``make
measure-target1`` does on 12 tables from 777 to 1,172 bits (Spearman 1.000,
``make measure-ga-rank``). The measurement was
taken on the model of the same commit as the search, so a later change to
the equalizer loop needs it again.

The tables below compare the reference table with the non-uniform test table
(``zr_taps_test.vh``) for information only. The test table was not chosen for
accuracy.

52 lanes, reset settings (``make measure-snr``):

========= ============= ============= ============= ============= ==========
Channel   Reference     Reference     Test table    Test table    Difference
          equalizer     output        equalizer     output        of output
========= ============= ============= ============= ============= ==========
awgn-10   9.76 dB       6.29 dB       7.56 dB       3.21 dB       -3.08 dB
awgn-12   11.64 dB      8.74 dB       9.03 dB       4.53 dB       -4.21 dB
awgn-14   13.27 dB      9.36 dB       13.13 dB      9.97 dB       0.61 dB
awgn-16   15.37 dB      15.08 dB      15.41 dB      15.19 dB      0.11 dB
awgn-18   17.46 dB      17.28 dB      17.35 dB      17.17 dB      -0.11 dB
Average   13.50 dB      11.35 dB      12.50 dB      10.01 dB      -1.34 dB
========= ============= ============= ============= ============= ==========

8 lanes, reset settings (``make measure-snr``):

========= ============= ============= ============= ============= ==========
Channel   Reference     Reference     Test table    Test table    Difference
          equalizer     output        equalizer     output        of output
========= ============= ============= ============= ============= ==========
awgn-10   9.78 dB       -4.40 dB      7.24 dB       -6.22 dB      -1.82 dB
awgn-12   11.66 dB      -2.50 dB      8.12 dB       -6.38 dB      -3.88 dB
awgn-14   13.21 dB      0.77 dB       11.02 dB      1.92 dB       1.15 dB
awgn-16   15.43 dB      12.97 dB      15.27 dB      12.60 dB      -0.37 dB
awgn-18   17.54 dB      17.22 dB      17.27 dB      16.84 dB      -0.38 dB
Average   13.52 dB      4.81 dB       11.79 dB      3.75 dB       -1.06 dB
========= ============= ============= ============= ============= ==========

At 14 dB and below, the output SNR is limited by carrier recovery and the
equalizer gain, not by the tap formats (see Known limits below), so the
differences there say little about the tables.

``make measure-target1 TARGET1_TABLE=...`` measures target 1 for any other
table.

Signal amplitude
----------------

zr_dmap slices at the nominal 16QAM levels and zr_cpr scores its test phases
against them, so both need the signal part of the equalizer output at its
nominal size at every SNR. The amplitude loop of zr_err (see the zr_err
chapter) holds it there. The figure is the real gain of the signal part
against the nominal levels (plus or minus 0.25 and 0.75), fitted per block of
1,024 symbols and averaged over the second half of the run. For the equalizer
output the carrier phase is removed as for the equalizer SNR. For the FEC
port each axis is rebuilt as for the output SNR, with the quadrant chosen
per 64 symbols.

52 lanes, reset settings, 40,000 beats (``make measure-amp``):

========= ========== ========== ===========
Channel   Equalizer  FEC port   FEC port
          output                spread
========= ========== ========== ===========
awgn-10   1.0001     0.9539     0.0584
awgn-12   1.0005     0.9943     0.0163
awgn-14   1.0012     0.9951     0.0167
awgn-16   1.0005     1.0015     0.0058
awgn-18   1.0009     1.0022     0.0042
========= ========== ========== ===========

The spread is the standard deviation of the per-block gain. Below 16 dB the
FEC port figure is lowered by the blocks that zr_cpr turned by a quarter
for part of the block (the quadrant changes in the BER table), not by the
equalizer, whose output stays within 0.12 % of the nominal size.

Before the amplitude loop, the equalizer output settled at about a third of
its size at 14 dB and below, and about 6 % and 3 % low at 16 and 18 dB. The
CMA and RDE errors balance at an output whose power, noise included, matches
the radii, so the signal part is always small by the noise. With
nearest-radius decisions at low SNR most symbols then fall inside the inner
ring, whose error pulls them further in, and the RDE has a second, stable
state at about a third of the amplitude. The loop estimates the signal power
from the second and fourth moments of ``|z|^2``, which the Gaussian noise
does not bias, and offsets the radii until it is nominal.

Decided-symbol BER on AWGN
--------------------------

Target 4 asks for a decided-symbol BER within 0.3 dB of the closed-form Gray
16QAM curve on an AWGN-only channel. Every point counted well over 100
errors.

52 lanes, reset settings (timing gear on, LLR scale from zr_mon), product
tap table, 1,038,336 symbols per polarization over the second half of
40,000 beats (``make measure-ber MEASURE_LANES=52``). The slips are the
increase of ``CNT_SLIP`` as the model shows it, over the second half and over
the whole run. The quadrant changes are counted between blocks of 1,024
symbols in the second half.

========= ========= ========= ========= ========= ========= ======== ====== ====== ========
Channel   BER       Curve     Gap       BER 64    Output    Quadrant Slips  Slips, Target
                                                  SNR       changes         whole  0.3 dB
                                                                            run
========= ========= ========= ========= ========= ========= ======== ====== ====== ========
awgn-10   7.61e-2   5.90e-2   0.91 dB   7.45e-2   9.19 dB   37       47     1,699  missed
awgn-12   3.63e-2   2.81e-2   0.60 dB   3.63e-2   11.44 dB  0        0      878    missed
awgn-14   1.37e-2   9.38e-3   0.60 dB   1.37e-2   13.44 dB  0        0      454    missed
awgn-16   3.33e-3   1.79e-3   0.66 dB   3.33e-3   15.39 dB  0        0      382    missed
awgn-18   3.13e-4   1.43e-4   0.53 dB   3.13e-4   17.52 dB  0        0      308    missed
========= ========= ========= ========= ========= ========= ======== ====== ====== ========

Target 4 is missed at every point, by 0.23 to 0.61 dB. Against the
reference-table run below, the product table costs 0.04 to 0.24 dB of gap,
in line with its 0.21 dB of output SNR in target 1. At 12 dB and above no
block changed its quadrant and ``CNT_SLIP`` did not move in the second half,
so every counted slip fell into the acquisition. At 10 dB the 47 counted
slips of the second half stand beside 37 quadrant changes.

The runs below were taken with the reference tap table, the timing loop
without its gear and ``DMAP_CTRL`` = 0x20 (``make measure-ber
MEASURE_LANES=52 MEASURE_SET="DMAP_CTRL=0x20"`` of that round).
``DMAP_CTRL`` = 0x20 fixes the LLR scale at 32, so that the output SNR could
be rebuilt from the LLRs. It changes no hard decision.

========= ========= ========= ========= ========= ========= ======== ========
Channel   BER       Curve     Gap       BER 64    Output    Quadrant Target
                                                  SNR       changes  0.3 dB
========= ========= ========= ========= ========= ========= ======== ========
awgn-10   7.33e-2   5.90e-2   0.77 dB   7.23e-2   9.30 dB   23       missed
awgn-12   3.57e-2   2.81e-2   0.56 dB   3.57e-2   11.48 dB  0        missed
awgn-14   1.26e-2   9.38e-3   0.46 dB   1.26e-2   13.57 dB  0        missed
awgn-16   2.70e-3   1.79e-3   0.42 dB   2.70e-3   15.60 dB  0        missed
awgn-18   2.75e-4   1.43e-4   0.44 dB   2.75e-4   17.56 dB  0        missed
========= ========= ========= ========= ========= ========= ======== ========

The counted slips (``CNT_SLIP``) were 1,440, 1,265, 556, 722 and 377 from 10
to 18 dB. They include the acquisition (doc/known_issues.rst).

With the outer 16QAM ring at half weight in the error of zr_err (zr_err
chapter, Error arithmetic), the same target gave:

========= ========= ========= ========= ========= ========= ======== ========
Channel   BER       Curve     Gap       BER 64    Output    Quadrant Target
                                                  SNR       changes  0.3 dB
========= ========= ========= ========= ========= ========= ======== ========
awgn-10   6.99e-2   5.90e-2   0.59 dB   6.90e-2   9.48 dB   21       missed
awgn-12   3.35e-2   2.81e-2   0.41 dB   3.36e-2   11.63 dB  0        missed
awgn-14   1.17e-2   9.38e-3   0.34 dB   1.17e-2   13.68 dB  0        missed
awgn-16   2.51e-3   1.79e-3   0.35 dB   2.51e-3   15.67 dB  0        missed
awgn-18   2.63e-4   1.43e-4   0.41 dB   2.63e-4   17.60 dB  0        missed
========= ========= ========= ========= ========= ========= ======== ========

The gaps narrowed by 0.18, 0.15, 0.12, 0.07 and 0.03 dB, and target 4 is
still missed at every point. ``CNT_SLIP`` read 1,481, 1,168, 614, 20,237 and
304. The count of 20,237 at 16 dB came with no quadrant change of the output
and was not looked into (doc/known_issues.rst).

The same target was run again on the merged block, with the update loop of
15 cycles and the dual path of zr_fe. The gaps were 0.79, 0.56, 0.46, 0.42
and 0.44 dB from 10 to 18 dB, with 30 quadrant changes at 10 dB and none
above, so the figures above stand within 0.02 dB.

This is the third round on target 4. The carrier recovery of this round
scores every symbol of a window of 100 symbols with the metric error clamped
at 31/64, smooths the frequency estimate with a weight of ``2^-10``, and
leaves the middle 16QAM ring out of the frequency estimate (zr_cpr and
zr_foe chapters). The receiver no longer slips in a sustained way at any
point: at 12 dB and above no block of 1,024 symbols changed its quadrant,
and at 10 dB 23 did in 1,038,336 symbols per polarization. With the window
and the smoothing but every pair in the frequency estimate, the same target
gave gaps of 0.78, 0.56, 0.46, 0.42 and 0.45 dB with 28 quadrant changes at
10 dB, so the ring selection changes little on AWGN at 52 lanes. Its effect
is at 8 lanes and on the frequency offsets (zr_foe chapter).

Earlier rounds gave, from 10 to 18 dB:

=============================================== ======= ======= ======= ======= =======
Release                                         10 dB   12 dB   14 dB   16 dB   18 dB
=============================================== ======= ======= ======= ======= =======
Phase search over 68 symbols, 34 scored         8.61    4.12    0.79    0.49    0.50
Equalizer changes alone                         6.43    2.21    3.09    0.64    0.69
Before the amplitude loop                       14.12   13.52   15.58   1.36    0.95
=============================================== ======= ======= ======= ======= =======

The figures are gaps in dB. Target 4 stays missed at every point after
three rounds. The best gaps are now 0.42 dB at 16 dB and 0.44 dB at 18 dB.

Target 4 is missed at every point. At 16 and 18 dB the gap is the SNR that
the receiver loses. On ``awgn-18`` at the reset settings the equalizer SNR
is 17.65 dB and the output SNR 17.47 dB (``measure_snr.py --lanes 52
--no-test-table --channels awgn-18``, the script of ``make measure-snr``), so
the equalizer itself loses about 0.35 dB and zr_foe, zr_cpr and zr_dmap a
further 0.18 dB. With the timing loop off (``TR_CTRL`` = 0x000E0700, the
channel has no clock offset) the equalizer SNR rose to 17.78 dB, so about
0.13 dB is timing jitter. The rest is the gradient noise of the blind error.
A smaller final step does not help, because updates below the Q0.15 tap LSB
stall: ``STEP`` = 8 gave 17.62 dB and ``STEP`` = 10 gave 17.31 dB. These
equalizer figures were taken with the carrier recovery of the previous
round and were not taken again. At 14 dB and below the BER with the
quadrant chosen per 64 symbols now equals the BER with the quadrant per
1,024 symbols within 2 %, so cycle slips no longer set the gap. Before this
round the first was about half the second.

The 18 dB figures of the attempts below come from 40,000 beats on
``awgn-18`` at 52 lanes. The reset row is from ``measure-ber`` and
``measure-snr``. The others were taken with a one-off script over
``dv/py/zr_link.py`` that computes the figures as those targets do, and no
make target reproduces them. The equalizer SNR was not taken on every run.

============================================== ======= ========= =========
Settings                                       Gap     Equalizer Output
                                                       SNR       SNR
============================================== ======= ========= =========
Amplitude loop off, ``STEP`` = 6, no ladder    0.98 dB           17.26 dB
Amplitude loop, ``STEP`` = 6, no ladder        0.90 dB 17.45 dB  17.25 dB
Amplitude loop, ``STEP`` = 7, no ladder        0.73 dB           17.43 dB
Amplitude loop, ladder 5 to 8, 1,024 beats     0.71 dB 17.62 dB  17.44 dB
Amplitude loop, ladder 5 to 10, 1,024 beats    1.01 dB 17.31 dB  17.12 dB
Reset settings (ladder 5 to 7, 2,048 beats)    0.69 dB 17.65 dB  17.47 dB
Reset, ``ERR_QAM_THR_LO`` = 4604 and           0.73 dB 17.62 dB  17.43 dB
``ERR_QAM_THR_HI`` = 13697
Reset, ``ERR_QAM_THR_HI`` = 15000              0.69 dB 17.65 dB  17.47 dB
============================================== ======= ========= =========

The thresholds 4604 and 13697 (0.281 and 0.836) lie where the noisy rings
are equally many standard deviations away at 18 dB. They did not narrow the
gap. The amplitude stayed nominal with every threshold tried, because the
loop does not depend on the ring decisions.

Timing jitter
-------------

The timing loop narrows its gains while zr_mon holds timing lock (zr_tr
chapter, Loop filter). The jitter that remains is measured against the same
model with the loop off (``TR_CTRL`` = 0x000E0700). The AWGN channels have
no clock offset, so a loop that is off samples at the ideal phase of 0 for
the whole run. Both runs take the same channel and noise seed, and the
output SNR is that of the zr_dmap input over the second half. The target is
at most 0.03 dB of output SNR.

52 lanes, reset settings, product tap table, 40,000 beats (``make
measure-jitter``):

========= =========== =========== ========= ========= ======== ========
Channel   Output,     Output,     Loss      Equalizer Timing   Target
          gear        ideal                 loss      lock     0.03 dB
========= =========== =========== ========= ========= ======== ========
awgn-10   9.19 dB     9.26 dB     0.067 dB  0.050 dB  held     missed
awgn-12   11.44 dB    11.42 dB    -0.024 dB -0.022 dB held     met
awgn-14   13.44 dB    13.45 dB    0.008 dB  0.008 dB  held     met
awgn-16   15.39 dB    15.44 dB    0.056 dB  0.056 dB  held     missed
awgn-18   17.52 dB    17.53 dB    0.010 dB  0.011 dB  held     met
========= =========== =========== ========= ========= ======== ========

The timing lock held at the middle and at the end of every run, and no beat
saturated in the second half. The loss averages 0.023 dB over the five
points. Without the gear (``--runs wide`` of the script) the same comparison
lost 0.100 dB on ``awgn-14`` and 0.143 dB on ``awgn-18``. A single run does not resolve 0.03 dB, because the
equalizer's own gradient noise differs from run to run: on ``awgn-18`` at 52
lanes, runs with gear offsets of 2 and 2, 2 and 4, 4 and 4 and the reset 3
and 6 gave 17.57, 17.50, 17.54 and 17.52 dB against 17.53 dB with the loop
off, and the loop without the gear gave 17.39 dB. Those runs were made with
``measure_jitter.py --set TR_CTRL=...``, the script of the make target, and
the run without the gear is its ``--runs wide``.

The two points that missed were run again on a second noise seed
(``measure_jitter.py --channels awgn-10 awgn-16 --first-seed 1``, the script
of the make target). ``awgn-16`` lost -0.044 dB, so its first figure is the
spread of a single run, and the two runs average 0.006 dB. ``awgn-10`` lost
0.038 dB, so it misses on both seeds (0.053 dB on average). The target is
therefore met at 12 to 18 dB and missed at 10 dB, where the Gardner error is
noisiest.

The gear offsets 3 and 6 keep the damping of the loop, because the integral
gain falls with the square of the proportional gain, and cut the noise
bandwidth by a factor of 8. Offsets of 2 and 2, tried first, halve the
damping and cut the noise bandwidth by less than 4, and they lost 0.034 dB
on ``awgn-14``.

Soft information of the LLRs
----------------------------

zr_mon sets the LLR scale from its SNR estimate so that one LLR step stands
for a fixed log-likelihood ratio. zr_dmap sends ``S`` times the max-log
distance difference of an axis, with ``S = G * SNR`` (``G`` is
``MON_LLR.GAIN / 256``), while the true LLR is that difference times
``SNR / Es`` with ``Es`` = 0.625. One LSB is therefore ``1 / (G Es)`` nats,
3.2 nats at the reset gain of 0.5. The interface specification gives the
format of the LLRs but no LSB weight, so this weight, which follows from the
zr_mon and zr_dmap chapters, is the one checked.

The figure is the bit-wise GMI of the four LLRs of a symbol,
``sum over bits of 1 - E log2(1 + exp(-(1 - 2c) w L))``, with ``c`` the
transmitted bit turned by the quadrant that the output shows per 64 symbols,
``L`` the LLR and ``w`` the weight in nats per LSB. It is taken once at the
weight above and once at the weight that maximizes it. The share at full
scale counts LLRs of plus or minus 31.

52 lanes, reset settings, product tap table, both polarizations over the
second half of 40,000 beats (``make measure-gmi``):

========= ========= ========== ========= ========== ========= ========= ===========
Channel   Output    GMI at     Best      GMI at     Loss      LLRs at   Within 0.01
          SNR       3.2 nats   weight    the best   (bit per  full      bit
                    (bit per   (nats)    weight     symbol)   scale
                    symbol)
========= ========= ========== ========= ========== ========= ========= ===========
awgn-10   9.19 dB   2.7169     1.796     2.9109     0.1940    0.00 %    no
awgn-12   11.44 dB  3.3912     2.324     3.4267     0.0355    0.00 %    no
awgn-14   13.44 dB  3.7631     2.765     3.7666     0.0035    0.00 %    yes
awgn-16   15.39 dB  3.9397     2.954     3.9400     0.0003    0.00 %    yes
awgn-18   17.52 dB  3.9941     3.027     3.9941     0.0000    7.34 %    yes
========= ========= ========== ========= ========== ========= ========= ===========

The scale that zr_mon sets keeps the soft information within 0.01 bit at 14
dB and above, and it does not at 10 and 12 dB, where it loses 0.194 and
0.036 bit per symbol (0.049 and 0.009 bit per coded bit). The best weight
falls from 3.03 nats at 18 dB to 1.80 nats at 10 dB, so at low SNR the LLRs
are too large for their weight. That is what an SNR estimate that runs high
gives: zr_mon measures the error against the hard decisions, which hide part
of the noise at low SNR. The max-log approximation also departs from the true
LLR there. The two causes were not separated. Only at 18 dB do LLRs reach
full scale (7.34 %), and the clipping costs nothing measurable there.

Double-precision model
----------------------

``dv/py/zr_float.py`` is a NumPy model of the equalizer, the carrier
recovery and the slicer in double precision, written from the unit chapters.
It keeps the structure of the block and drops only the number formats:

* The 2x2 T/2-spaced 21-tap FIR runs on ``L`` symbols per beat, with the
  taps of the beat in use for every lane.
* The CMA error for the first 2,048 beats, then the three-radius RDE error,
  both with the reset radii and thresholds, on the ``U`` update slots of
  zr_err.
* The amplitude loop of each output offsets every radius. It averages the
  slot powers with a weight of 1/16, forms the moment error against the
  target of 17/64 from the average of two beats before, integrates it with a
  gain of ``2^-12`` up to plus or minus 0.5, and hands the offset to the
  error four beats later, as zr_err does.
* One SGD update per beat from ``m`` of the update slots, scaled by
  ``2^-k / U`` whatever ``m`` is, with ``k = min(5 + r, 7)`` on rung ``r`` of
  the step ladder and 2,048 beats per rung. It reaches the filter 13 beats
  after the beat it was computed from, as in the block.
* The fourth-power estimator on every pair of neighbouring lanes of a beat
  on both polarizations, without the pairs that hold a symbol of the middle
  16QAM ring (power from 0.375 to 0.875), blocks of ``2^avg`` beats, and the smoothing with
  the gear (weight ``2^-min(alpha, g)``). Each block angle is taken against
  the current estimate around the circle, and the estimate wraps within plus
  or minus 1/8 turn per symbol. A new step applies 29 beats after its block,
  and the NCO runs per lane.
* Blind phase search with 32 test phases over a quarter turn on groups of 4
  lanes, every symbol scored, a window of 25 groups (100 symbols) across
  beat boundaries, the error clamped to 31/64 per axis, the unwrap of
  zr_cpr, and slips counted against its slow reference.
* Hard decisions at 0 and plus or minus 0.5 per axis.

It takes the same channel model at a fixed sampling phase of 0, because it
has no timing loop, and converts the ADC samples as zr_fe does (``8 a`` on the
Q2.9 grid, so ``a / 64``). It runs without a DC loop, which the AWGN
channels do not need. Every figure is computed by the same scoring functions
as the bit-accurate figures, except that the output SNR of the
double-precision model is taken on its phase-corrected symbols rather than on
symbols rebuilt from LLRs. So that the rebuild holds, ``measure-float`` runs
the bit-accurate model with ``DMAP_CTRL`` = 0x20 (``LLR_SCALE`` = 32,
``LLR_AUTO`` = 0), which changes only the LLRs.

52 lanes (``make measure-float``), reset settings, 40,000 beats, second half,
with the carrier recovery of this round:

========= ====== ========= ========= ========= ========= ========= ======== ========
Channel   Model  Equalizer Output    Amplitude BER       BER 64    Gap      Quadrant
                 SNR       SNR                                              changes
========= ====== ========= ========= ========= ========= ========= ======== ========
awgn-10   double 9.66 dB   9.43 dB   1.051     7.12e-2   7.01e-2   0.66 dB  23
awgn-10   fixed  9.56 dB   9.30 dB   1.054     7.35e-2   7.23e-2   0.78 dB  24
awgn-12   double 11.67 dB  11.62 dB  1.032     3.38e-2   3.38e-2   0.42 dB  0
awgn-12   fixed  11.55 dB  11.48 dB  1.035     3.57e-2   3.57e-2   0.56 dB  0
awgn-14   double 13.72 dB  13.70 dB  1.020     1.17e-2   1.17e-2   0.34 dB  0
awgn-14   fixed  13.61 dB  13.57 dB  1.023     1.26e-2   1.26e-2   0.46 dB  0
awgn-16   double 15.76 dB  15.75 dB  1.012     2.40e-3   2.40e-3   0.30 dB  0
awgn-16   fixed  15.65 dB  15.60 dB  1.014     2.70e-3   2.70e-3   0.42 dB  0
awgn-18   double 17.79 dB  17.76 dB  1.008     2.23e-4   2.23e-4   0.29 dB  0
awgn-18   fixed  17.65 dB  17.56 dB  1.010     2.75e-4   2.75e-4   0.44 dB  0
========= ====== ========= ========= ========= ========= ========= ======== ========

In double precision target 4 is now met at 16 and 18 dB (0.30 and 0.29 dB)
and missed by 0.04 to 0.36 dB from 10 to 14 dB. The bit-accurate model lies
0.12 to 0.15 dB above it in gap at every point, which is the jitter of its
timing loop (below). The phase search now costs 0.01 to 0.05 dB of output
SNR against the equalizer at 12 dB and above, and 0.23 dB at 10 dB, where
23 blocks of 1,024 symbols still change quadrant. With the carrier recovery
of the previous round, the same target gave:

========= ====== ========= ========= ========= ========= ========= ======== ========
Channel   Model  Equalizer Output    Amplitude BER       BER 64    Gap      Quadrant
                 SNR       SNR                                              changes
========= ====== ========= ========= ========= ========= ========= ======== ========
awgn-10   double 9.66 dB   5.72 dB   1.051     2.51e-1   1.24e-1   8.52 dB  5125
awgn-10   fixed  9.56 dB   5.60 dB   1.054     2.51e-1   1.27e-1   8.55 dB  5059
awgn-12   double 11.67 dB  10.01 dB  1.032     9.39e-2   4.90e-2   3.79 dB  1030
awgn-12   fixed  11.55 dB  9.70 dB   1.035     1.02e-1   5.27e-2   4.18 dB  1194
awgn-14   double 13.72 dB  13.55 dB  1.020     1.40e-2   1.29e-2   0.64 dB  20
awgn-14   fixed  13.61 dB  13.40 dB  1.023     1.56e-2   1.39e-2   0.83 dB  27
awgn-16   double 15.76 dB  15.71 dB  1.012     2.55e-3   2.56e-3   0.36 dB  0
awgn-16   fixed  15.65 dB  15.56 dB  1.014     2.86e-3   2.86e-3   0.49 dB  0
awgn-18   double 17.79 dB  17.73 dB  1.008     2.41e-4   2.42e-4   0.35 dB  0
awgn-18   fixed  17.65 dB  17.53 dB  1.010     3.01e-4   3.01e-4   0.50 dB  0
========= ====== ========= ========= ========= ========= ========= ======== ========

8 lanes (``make measure-float FLOAT_LANES=8``), the same settings and run
length, measured with the carrier recovery of the previous round and not
taken again:

========= ====== ========= ========= ========= ========= ========= ======== ========
Channel   Model  Equalizer Output    Amplitude BER       BER 64    Gap      Quadrant
                 SNR       SNR                                              changes
========= ====== ========= ========= ========= ========= ========= ======== ========
awgn-10   double 9.67 dB   2.91 dB   1.051     3.36e-1   1.69e-1   12.12 dB 2200
awgn-10   fixed  9.58 dB   3.20 dB   1.054     3.25e-1   1.66e-1   11.63 dB 2072
awgn-12   double 11.67 dB  6.69 dB   1.031     2.08e-1   8.82e-2   8.84 dB  987
awgn-12   fixed  11.59 dB  7.59 dB   1.034     1.82e-1   7.72e-2   7.77 dB  717
awgn-14   double 13.73 dB  11.25 dB  1.019     5.11e-2   2.57e-2   3.55 dB  191
awgn-14   fixed  13.64 dB  12.73 dB  1.022     3.46e-2   1.86e-2   2.49 dB  43
awgn-16   double 15.77 dB  14.82 dB  1.011     1.18e-2   6.17e-3   2.36 dB  21
awgn-16   fixed  15.69 dB  14.93 dB  1.014     1.04e-2   5.64e-3   2.16 dB  15
awgn-18   double 17.78 dB  17.68 dB  1.008     2.80e-4   2.80e-4   0.45 dB  0
awgn-18   fixed  17.71 dB  17.56 dB  1.010     3.06e-4   3.06e-4   0.52 dB  0
========= ====== ========= ========= ========= ========= ========= ======== ========

"Fixed" is the bit-accurate model with the reference tap table. Quadrant
changes are counted between blocks of 1,024 symbols. The amplitude here is
the RMS of the whole output, noise included, so a signal part at its nominal
size reads ``sqrt(1 + 10^(-SNR/10))``, which is 1.049 at 10 dB and 1.008 at
18 dB. Both models hold it there at every point. Both take the same channel
seed, but the bit-accurate run samples at the phase of its timing loop, so
their samples are not identical.

The timing loop is a difference of the two runs that is not a number
format. With it off in the bit-accurate model (``make measure-float
FLOAT_SET="TR_CTRL=0x000E0700"``, the AWGN channels have no clock offset),
52 lanes, 40,000 beats, with the carrier recovery of the previous round:

========= ========= ========= ========= ======== ========
Channel   Equalizer Output    BER       Gap      Quadrant
          SNR       SNR                          changes
========= ========= ========= ========= ======== ========
awgn-10   9.66 dB   5.69 dB   2.49e-1   8.46 dB  5091
awgn-12   11.66 dB  9.97 dB   9.60e-2   3.90 dB  1056
awgn-14   13.72 dB  13.53 dB  1.41e-2   0.65 dB  19
awgn-16   15.76 dB  15.67 dB  2.56e-3   0.37 dB  0
awgn-18   17.78 dB  17.66 dB  2.41e-4   0.35 dB  0
========= ========= ========= ========= ======== ========

The double-precision rows of that run are those of the first table.

The figures separate the algorithm from the number formats as follows.

* The number formats cost almost nothing. With the timing loop off, the
  bit-accurate model is within 0.01 dB of double precision in equalizer SNR
  and within 0.11 dB in gap at every point, and its output SNR is 0.02 to
  0.07 dB lower, which is the LLR quantization of its output SNR figure.
* The timing loop of the bit-accurate model costs 0.10 to 0.14 dB of
  equalizer SNR and 0.12 and 0.15 dB of gap at 16 and 18 dB. This is jitter,
  not a number format, and the double-precision model has no timing loop.
* Everything else is the algorithm and is present in double precision. The
  equalizer SNR lies 0.21 to 0.34 dB below the channel at every point. On
  ``awgn-18`` a final step of ``2^-9`` gave 17.80 dB, and 41 taps 17.65 dB,
  so a smaller step or a longer filter does not recover it. These two
  figures come from one-off runs of ``zr_float.py`` with those settings, and
  no make target reproduces them.
* With the carrier recovery of this round the phase search loses 0.01 to
  0.05 dB at 12 dB and above and 0.23 dB at 10 dB in double precision. In
  the previous round it lost 0.05 to 0.17 dB at 14 dB and above, and its
  cycle slips dominated at 12 dB and below (1,030 and 5,125 quadrant
  changes in double precision).
* Target 4 is met in double precision at 16 and 18 dB (0.30 and 0.29 dB)
  and missed from 10 to 14 dB, where the equalizer SNR lies 0.28 to 0.34 dB
  below the channel.
* At 8 lanes both models slip at 16 dB and below, the double-precision
  model as often or more (2,200 against 2,072 quadrant changes at 10 dB, 191
  against 43 at 14 dB). The slips are therefore the algorithm at 8 lanes,
  where the equalizer adapts on every symbol of a beat. At 18 dB neither
  turns the quadrant, and the gaps are 0.45 and 0.52 dB.
* The amplitude loop holds the signal part at its nominal size in both
  models at every point. The collapse to about a third of the amplitude at
  14 dB and below, which the earlier equalizer showed in both models, is
  gone.

``test-float-smoke`` runs the double-precision model alone for 12,000 beats,
of which the second half is scored. On ``awgn-18`` it gave a BER of
3.10e-4, 0.53 dB from the curve, with the carrier recovery of this round,
so it still fails (0.58 dB in the previous round). The
equalizer has not settled on the final step by then. A run of 24,000 beats
(``measure_float.py --lanes 52 --symbols 1248000 --channels awgn-18
--float-only``, the script of the smoke test) gave 0.41 dB.

The sequences below were replayed with ``make measure-float-cases`` on the
bit-accurate model and the double-precision model side by side, at 8 lanes
for 12,000 beats (23,040 for ``cold`` and ``los-long``). The script prints
the equalizer SNR, the output SNR, the amplitude and the quadrant changes of
every 1,024 beats. The double-precision model has no loss-of-signal path and
runs on through the loss of ``los-long``, so there it shows the same channel
without the loss.

=========== ========== ============================= ================= =========================== ===========================
Case        Channel    Sequence                      Beats             Bit-accurate: equalizer,    Double precision: equalizer,
                                                                       output, changes             output, changes
=========== ========== ============================= ================= =========================== ===========================
cold        conv       None, as in                   7168 to 8192      17.16 dB, 16.73 dB, 0       17.50 dB, 17.20 dB, 0
                       ``top-lock-cold``
cold        conv       The same                      21504 to 22528    17.61 dB, 15.20 dB, 0       17.77 dB, 13.25 dB, 3
preload     conv       Spike sets of 20000, 24576    9216 to 10240     17.42 dB, 15.39 dB, 0       17.54 dB, 15.18 dB, 1
                       and 22000 with a tail of 410
                       on tap 9, at beats 2184, 3410
                       and 4637, as in
                       ``top-lock-preload``
los-long    conv       Input lost from beat 8000 to  21504 to 22528    17.37 dB, 14.95 dB, 0       Runs without the loss
                       14144, as in
                       ``top-lock-los-long``
mrot        rot-fast   ``m`` from 8 to 1 at beat     10240 to 11264    17.49 dB, 17.16 dB, 0       17.54 dB, 17.28 dB, 0
                       4000, then to 4, 2 and 8,
                       1,000 beats apart
rot         rot-fast   None                          10240 to 11264    17.55 dB, 17.20 dB, 0       17.61 dB, 17.34 dB, 0
=========== ========== ============================= ================= =========================== ===========================

The two models agree within 0.4 dB at the equalizer in every case. On
``conv`` the outputs of both models fall 2.4 to 4.5 dB below their equalizer
in beats 21504 to 22528, with or without the loss, and 2.0 to 2.4 dB in
beats 9216 to 10240 after the preloads, while the equalizer stays above
17.3 dB. These blocks hold the windows scored by ``top-lock-los-long`` and
``top-lock-preload``, and the loss is that of carrier recovery on the 500 kHz
linewidth of ``conv`` at 8 lanes. The
preload case before and after the ladder restart on a preload commit is
given in the zr_err chapter.

Equalizer against the MMSE bound
--------------------------------

``make measure-bound`` (``dv/py/measure_bound.py``) takes the loss of the
equalizer on the AWGN points apart. It runs at 52 lanes with the reset
settings:

* MMSE bound: the 2x2 21-tap T/2 equalizer with the Wiener taps for the
  known channel, solved from the samples and the sent symbols of the first
  half of a run of 10,000 beats and applied to all of it. The better of the
  sampling phases 0 and 1/2 sample is given (they differ by 0.01 dB).
* RDE with the ring of the sent symbol in the error, in double precision.
* RDE as designed, in double precision, scored also with the quadrant of
  every group of 4 symbols taken from the sent symbols in place of the
  unwrap of zr_cpr (sent quadrant).
* The bit-accurate model with ``DMAP_CTRL`` = 0x20.

Every equalizer output goes through the double-precision zr_foe, zr_cpr and
slicer, or through the block for the bit-accurate model, and is scored as in
``make measure-float``. The RDE and bit-accurate runs take 24,000 beats and
the second half is scored. The rows with weight 1 are the error of the
previous release, which weighs every ring alike, and the rows without it
carry the outer-ring weight of 1/2 (zr_err chapter, Error arithmetic).

========= ============================ ========= ========= ========= ======= ========
Channel   Equalizer                    Equalizer Output    BER       Gap     Quadrant
                                       SNR (dB)  SNR (dB)            (dB)    changes
========= ============================ ========= ========= ========= ======= ========
awgn-10   MMSE bound                   9.99      9.84      6.33e-2   0.24    2
awgn-10   RDE, weight 1, sent ring     9.82      9.62      6.80e-2   0.49    13
awgn-10   RDE, weight 1                9.66      9.43      7.11e-2   0.65    11
awgn-10   RDE, weight 1, sent quadrant 9.66      9.44      6.99e-2   0.59    0
awgn-10   RDE                          9.80      9.60      6.76e-2   0.47    7
awgn-10   RDE, sent quadrant           9.80      9.61      6.68e-2   0.42    0
awgn-10   Bit-accurate                 9.71      9.42      7.19e-2   0.69    21
awgn-12   MMSE bound                   11.98     11.94     2.95e-2   0.11    0
awgn-12   RDE, weight 1, sent ring     11.83     11.79     3.15e-2   0.26    0
awgn-12   RDE, weight 1                11.68     11.63     3.36e-2   0.41    0
awgn-12   RDE                          11.81     11.76     3.18e-2   0.28    0
awgn-12   Bit-accurate                 11.72     11.65     3.32e-2   0.38    0
awgn-14   MMSE bound                   13.98     13.96     9.89e-3   0.08    0
awgn-14   RDE, weight 1, sent ring     13.83     13.81     1.09e-2   0.23    0
awgn-14   RDE, weight 1                13.70     13.68     1.18e-2   0.36    0
awgn-14   RDE                          13.80     13.79     1.11e-2   0.25    0
awgn-14   Bit-accurate                 13.70     13.66     1.18e-2   0.36    0
awgn-16   MMSE bound                   15.97     15.95     1.96e-3   0.09    0
awgn-16   RDE, weight 1, sent ring     15.84     15.82     2.24e-3   0.22    0
awgn-16   RDE, weight 1                15.75     15.73     2.43e-3   0.31    0
awgn-16   RDE                          15.80     15.78     2.31e-3   0.26    0
awgn-16   Bit-accurate                 15.68     15.63     2.59e-3   0.38    0
awgn-18   MMSE bound                   17.95     17.92     1.75e-4   0.13    0
awgn-18   RDE, weight 1, sent ring     17.81     17.78     2.15e-4   0.27    0
awgn-18   RDE, weight 1                17.73     17.70     2.43e-4   0.35    0
awgn-18   RDE                          17.74     17.71     2.35e-4   0.33    0
awgn-18   Bit-accurate                 17.59     17.50     3.07e-4   0.52    0
========= ============================ ========= ========= ========= ======= ========

With the sent quadrant the figures at 12 dB and above equal those of the row
above it, because no block changed its quadrant, and these rows are left out.
Every point counted at least 363 bit errors.

The table reads as follows.

* The filter is not the limit. The MMSE bound lies within 0.05 dB of the
  channel's Es/N0 at every point, at either sampling phase.
* The carrier recovery alone costs the bound a gap of 0.24 dB at 10 dB and
  0.08 to 0.13 dB at 12 dB and above. At 10 dB that leaves 0.06 dB of the
  0.3 dB of target 4 to the equalizer.
* With weight 1 the blind equalizer lay 0.33, 0.30, 0.28, 0.22 and 0.22 dB
  below the bound from 10 to 18 dB. The ring of the sent symbol recovered
  0.16, 0.15, 0.13, 0.09 and 0.08 dB of it, so wrong ring decisions were
  about half of the loss at 14 dB and below and two fifths above. The rest is
  the RDE criterion and its gradient noise with the ring known.
* Halving the weight of the outer ring recovered 0.14, 0.13, 0.10, 0.05 and
  0.01 dB of equalizer SNR, nearly as much as the sent ring at 10 and 12 dB, and
  narrowed the gap of the double-precision model by 0.18, 0.13, 0.11, 0.05
  and 0.02 dB. Thresholds moved by the amplitude offset, a dead zone around
  the thresholds and a linear ramp of the radius across them gave less in
  one-off runs of ``zr_float.py`` on ``awgn-12`` (20,000 beats), and no make
  target reproduces those runs.
* The quadrant changes of zr_cpr at 10 dB cost 0.05 dB of gap with the new
  weight and 0.06 dB with weight 1 (sent quadrant against the unwrap), about
  a tenth of the gap of 0.47 and 0.65 dB. In the bit-accurate
  ``measure-ber`` run of the previous release, the BER with the quadrant
  chosen per 64 symbols gives a gap of 0.71 dB against 0.77 dB, a similar
  share.
* The bit-accurate model lies 0.09 to 0.15 dB below double precision in
  equalizer SNR, the jitter of its timing loop (Double-precision model,
  above).

The runs of 24,000 beats leave the equalizer about 0.06 dB short of its
state after 40,000 beats at 18 dB (17.73 dB here against 17.79 dB in
``make measure-float`` with weight 1), so the bit-accurate rows are to be
compared with the runs of 40,000 beats in Decided-symbol BER on AWGN. In double precision target 4 is now met
at 12 to 16 dB in these runs and missed at 10 and 18 dB. In the bit-accurate
model it is missed at every point.

Convergence
-----------

Target 3 asks for the output SNR to come within 0.5 dB of its steady state
inside 262,144 symbols, from cold start and after a QPSK-to-16QAM commit, on
the ``conv`` condition (18 dB, 20 km, 1 kHz polarization rotation, 5 ps DGD,
500 kHz linewidth). It is measured at 52 lanes, the product's lane count,
because the update lanes see 8 of every 52 symbols there. At 8 lanes every
symbol is an update lane and convergence in symbols is several times faster.

The SNR is taken over a sliding window of 16,384 symbols per polarization,
moved in steps of 1,024 symbols. The steady state is the SNR of the second
half of the run (2,097,152 symbols per polarization from cold start). A
figure is the number of symbols from the start (symbol 0, the first valid
input beat) or from the commit symbol to the end of the first window within
0.5 dB of the steady state. The table also gives the end of the last window
outside that band.

For ``conv-qpsk`` the block starts in QPSK (``MODE`` = 0 committed at the
first beat) and commits ``MODE`` = 1 at symbol 131,072, where the channel
switches to 16QAM. The commit symbol is the switch symbol plus the measured
delay, which was 0. The format commit restarts the mode ladder, the step
ladder and the amplitude loop.

The reset settings run the step ladder from ``2^-5`` to ``2^-7``: 2,048 beats
(106,496 symbols per polarization at 52 lanes) at each of ``2^-5`` and
``2^-6``, then ``2^-7``. The first rung coincides with the CMA phase.

52 lanes, reset settings (timing gear on, LLR scale from zr_mon), product
tap table, output SNR at the zr_dmap input (``make measure-conv``):

=========== ========= ========== ========= =========== ========
Channel     SNR       Steady     Reached   Last        Target
                      state                outside
=========== ========= ========== ========= =========== ========
conv        output    16.08 dB   131,072   131,072     met
conv        equalizer 16.36 dB   131,072   131,072     met
conv-qpsk   output    16.20 dB   126,976   126,976     met
conv-qpsk   equalizer 16.48 dB   128,000   128,000     met
=========== ========= ========== ========= =========== ========

Target 3 is met as the script defines it, but the figure flatters the
block. With the product table the equalizer SNR on ``conv`` reaches about
17.1 dB between symbols 260,000 and 900,000 and then falls to 16.1 to 16.4
dB for the second half of the run, and ``CNT_TAP_SAT`` counts 10,140
saturated tap updates. The steady state of the second half is therefore
about 0.7 dB under the level reached earlier, and every window after symbol
131,072 lies within 0.5 dB of it. The same run with the timing gear off
(``TR_CTRL`` = 0x000E0701, a one-off run of the convergence function at 52
lanes) fell in the same way, from 17.1 dB to 16.35 dB of equalizer SNR in the
second half with 10,367 saturated updates, so the fall does not come from
the gear. The same run with the reference table and the gear on, also a
one-off run over ``dv/py/zr_link.py``, held 17.80 dB of equalizer SNR and
17.46 dB of output SNR over the second half with no saturated update, 0.18
dB of equalizer SNR above the previous round (table below). The fall is
therefore the saturation of the product table's narrow taps on ``conv``
at 52 lanes. zr_cpr changed the quadrant 600 times over the run on
``conv`` (``CNT_SLIP`` 495), and none on ``conv-qpsk`` after the commit.

The table of the previous round, with the reference tap table, no timing
gear and the fixed LLR scale (``make measure-conv
MEASURE_CONV_SETS="DMAP_CTRL=0x20"`` of that round):

=========== ========= ========== ========= =========== ========
Channel     SNR       Steady     Reached   Last        Target
                      state                outside
=========== ========= ========== ========= =========== ========
conv        output    17.24 dB   226,304   346,112     met
conv        equalizer 17.62 dB   227,328   347,136     met
conv-qpsk   output    17.26 dB   135,168   135,168     met
conv-qpsk   equalizer 17.65 dB   136,192   136,192     met
=========== ========= ========== ========= =========== ========

The same target was run again on the merged block, with the update loop of
15 cycles and the dual path of zr_fe. It gave 226,304 symbols (output,
17.23 dB) and 228,352 (equalizer) from cold start, and 136,192 for both
after the format commit, so target 3 stays met.

With the outer 16QAM ring at half weight in the error of zr_err, the same
target gave 226,304 symbols (output, 17.28 dB) and 228,352 (equalizer,
17.67 dB) from cold start, and 138,240 for both after the format commit
(17.31 and 17.71 dB), so target 3 stays met.

Target 3 is met from cold start and after the format commit. The output
SNR now follows the equalizer SNR within about 0.4 dB from symbol 131,072
on, and reaches its band 1,024 symbols before the equalizer does. zr_cpr
still changes the quadrant 629 times over the run on ``conv`` (``CNT_SLIP``
466), while the equalizer and zr_foe acquire (the second half of the run has
none, see Carrier recovery), and none on ``conv-qpsk`` after the commit.

``DMAP_CTRL`` = 0x20 fixes the LLR scale at 32, which the rebuild of the
output symbols from the LLRs assumes (see What is measured). It changes no
hard decision and no symbol before zr_dmap. ``make measure-conv`` passes
``MEASURE_SET`` only to the entries of ``MEASURE_CONV_SETS`` other than
``reset``, so the table of the previous round, although it named
``DMAP_CTRL`` = 0x20, was measured with the scale that zr_mon sets from its
SNR estimate. Its rebuild was off by the ratio of the two scales, and it
gave 401,408 symbols from cold start. The same run in this round (``make
measure-conv MEASURE_CONV_SETS=reset``) gives 379,904 symbols from cold
start and 187,392 after the commit, with the same equalizer figures, so
most of the earlier miss came from the rebuild and not from the block. The
convergence of the LLR scale itself is not measured.

Ladders that were tried on ``conv`` from cold start are listed below. The
``2^-5``, 1,024 beats row is from ``measure_conv.py --lanes 52 --set
UPD_CTRL=0x803 UPD_LADDER=5`` (the script of ``measure-conv``, when the rung
length reset value was 1,024). The others were taken with a one-off script
that runs the same convergence function on ``conv`` alone, and no make
target reproduces them.

================================= ========= =========== ===========
Start, rung length, final step    Output    Output      Equalizer
                                  steady    reached     reached
================================= ========= =========== ===========
``2^-4``, 1,024 beats, ``2^-8``   16.79 dB  290,816     257,024
``2^-4``, 1,536 beats, ``2^-8``   17.19 dB  302,080     355,328
``2^-5``, 1,024 beats, ``2^-8``   17.16 dB  263,168     382,976
``2^-5``, 1,536 beats, ``2^-8``   17.20 dB  226,304     256,000
``2^-5``, 2,048 beats, ``2^-8``   17.22 dB  226,304     230,400
``2^-5``, 2,048 beats, ``2^-7``   17.17 dB  224,256     228,352
================================= ========= =========== ===========

A start at ``2^-4`` made the CMA phase unstable, with the output SNR below 0
dB for the first 100,000 symbols. The final step ``2^-7`` was chosen over
``2^-8`` because it loses little and leaves the taps with fewer fractional
bits of the hybrid table further above their update LSB.

Settings
--------

Every figure above uses the reset value of every register except those in
this table.

==================== ============ =============================================
Register             Value        Where
==================== ============ =============================================
``MODE``             0, then 1    ``conv-qpsk``: QPSK from the first beat,
                                  16QAM from symbol 131,072
``UPD_CTRL``         see tables   The attempts at 18 dB in the BER section and
                                  the ladders tried in the convergence section
``UPD_LADDER``       see tables   The same
``ERR_LADDER``       see tables   The same
``ERR_AMP``          0            The 18 dB attempt with the loop off
``ERR_QAM_THR_LO``   4604         The ring-threshold attempt at 18 dB
``ERR_QAM_THR_HI``   see table    The ring-threshold attempts at 18 dB
``TR_CTRL``          0x000E0700   The equalizer SNR with the timing loop off,
                                  and the ideal phase of ``measure-jitter``
``TR_CTRL``          0x000E0701   The timing loop without its gear, in the
                                  jitter and convergence sections
==================== ============ =============================================

Settings that were tried before the amplitude loop and did not help, with
``measure_ber.py`` at 52 lanes over 1,000,000 symbols on ``awgn-12``:

======================================= ========= ======== ==================
Setting                                 BER       Output   Quadrant changes
                                                  SNR
======================================= ========= ======== ==================
``FOE_CTRL`` = 0x00080801 (AVG 8,       2.95e-1   8.88 dB  306
ALPHA 8)
``FOE_CTRL`` = 0x00000500 (estimator    2.96e-1   8.86 dB  319
off, step held at 0)
``ERR_CMA_BEATS`` = 8192                3.78e-1   4.21 dB  661
``ERR_CMA_BEATS`` = 65535 (CMA for the  1.32e-1   8.48 dB  353
whole run)
``UPD_CTRL`` = 0x703 (STEP = 7, then    4.18e-1   2.12 dB  701
not the reset value)
======================================= ========= ======== ==================

A timing loop with larger gains (``TR_CTRL`` with KP = 6 and KI = 12) lost
lock on ``conv`` at 52 lanes, so the timing loop keeps its reset gains.

Carrier recovery
----------------

The carrier recovery of this round was found by taking the slips at 10 dB
apart in double precision (``dv/py/zr_float.py``, 52 lanes) in three steps:
the phase search alone on ideal 16QAM symbols with AWGN, then with zr_foe in
front on a channel without offset, then the whole chain on ``awgn-10``. The
first two steps ran 8,000 beats (416,000 symbols per polarization) and count
quadrant changes between blocks of 64 symbols over the second half. The
chain ran 20,000 beats, scored as in ``make measure-float``. These runs came
from one-off scripts over ``zr_float.py`` and no make target reproduces
them.

============================ ================ ================ ================
Step at 10 dB                Changes per      Phase error      Changes per
                             million symbols  (rms, modulo a   million symbols
                             earlier design   quarter turn)    this round
============================ ================ ================ ================
Phase search alone           1,445            12.5 / 2.9 deg   2
With zr_foe, no offset       3,151            15.5 / 4.5 deg   79
Whole chain on ``awgn-10``   about 2,400                       about 12
============================ ================ ================ ================

The phase error column gives the earlier design, then this round. The
chain row counts changes between blocks of 1,024 symbols over the second
half, 2,472 and 13 of them in 1,039,360 symbols on both polarizations, and
the second figure was taken before the ring selection of zr_foe. Three
causes were found, in order of weight:

* The clamp of the metric error at 15/64 removed the radial distance of the
  outer ring. With the clamp at 31/64 the search alone turned 238 times per
  million symbols instead of about 1,400 (zr_cpr chapter).
* 34 scored symbols in a window were too few at 10 dB. Every symbol of a
  window of 100 symbols brought the search alone to 2 per million.
* The noise of the frequency estimate turned the phase inside the window.
  With ``alpha`` = 6 the smoothed estimate wandered by 20 to 30 MHz at 10 dB,
  and a constant residual of 25 MHz alone raised the changes of the search
  from 43 to 154 per million. The reset ``alpha`` is now 10, and the middle
  16QAM ring is left out of the estimate (zr_foe chapter).

The equalizer, whose common phase the blind error does not see, added no
slips that the first two steps leave unexplained: the chain turned less
often than the zr_foe step, whose shorter run ended with the frequency
estimate still in its gear. The wander of the equalizer phase itself was
not measured.

``make measure-cpr`` runs ``awgn-16``, ``awgn-18``, ``conv``, ``foe-p2g``,
``foe-m2g`` and ``rot-fast`` for 40,000 beats each with the reset settings.
It lines the FEC port up with the transmitted symbols on the output itself,
because ``measure-snr`` aligns and scores ``mimo_*``, which still carries the
frequency offset on the ``foe-*`` channels. The output SNR and the quadrant
changes (per 64 symbols) are taken over the second half of the run. The slips
are the increase of ``CNT_SLIP`` over the same half. The last two columns
cover the whole run, acquisition included.

52 lanes, carrier recovery of this round, fixed LLR scale so that the
output can be rebuilt (``make measure-cpr MEASURE_LANES=52
MEASURE_SET="DMAP_CTRL=0x20"``):

============ ========= ========= ========= ========= =========
Channel      Output    Quadrant  Slips     Quadrant  Slips
             SNR       changes   counted   changes,  counted,
                                           whole run whole run
============ ========= ========= ========= ========= =========
``awgn-16``  15.60 dB  0         0         695       722
``awgn-18``  17.56 dB  0         0         259       377
``conv``     17.24 dB  0         0         629       466
``foe-p2g``  17.28 dB  0         0         192       131
``foe-m2g``  17.30 dB  0         0         480       437
``rot-fast`` 17.17 dB  0         0         201       246
============ ========= ========= ========= ========= =========

8 lanes, the same settings (``make measure-cpr MEASURE_LANES=8
MEASURE_SET="DMAP_CTRL=0x20"``):

============ ========= ========= ========= ========= =========
Channel      Output    Quadrant  Slips     Quadrant  Slips
             SNR       changes   counted   changes,  counted,
                                           whole run whole run
============ ========= ========= ========= ========= =========
``awgn-16``  15.64 dB  0         0         93        72
``awgn-18``  17.61 dB  0         0         36        19
``conv``     17.29 dB  0         0         176       84
``foe-p2g``  17.33 dB  0         0         161       79
``foe-m2g``  17.34 dB  0         0         81        66
``rot-fast`` 17.28 dB  0         0         237       169
============ ========= ========= ========= ========= =========

At either lane count no channel turns the quadrant or counts a slip in the
second half. Both frequency offsets now end above ``conv``, which has none,
and the 8-lane runs, which slipped on ``awgn-16``, ``conv`` and
``rot-fast`` in the previous round, end within 0.11 dB of the 52-lane runs.

With the reset settings at 52 lanes, where zr_mon sets the LLR scale, the
same runs gave no quadrant change in the second half either, and output
SNRs of 13.36, 17.79, 17.20, 17.29, 17.35 and 17.06 dB. The hard decisions
do not depend on the scale, so the low figure of ``awgn-16`` comes from the
LLRs that the rebuild reads at a scale of 32. It was not looked into further
(doc/known_issues.rst).

The table below was measured with the carrier recovery of the previous
round and the reset settings:

============ ===== ========= ========= ========= ========= =========
Channel      Lanes Output    Quadrant  Slips     Quadrant  Slips
                   SNR       changes   counted   changes,  counted,
                                                 whole run whole run
============ ===== ========= ========= ========= ========= =========
``awgn-16``  52    15.27 dB  0         0         308       358
             8     14.24 dB  40        46        378       455
``awgn-18``  52    17.35 dB  0         0         27        83
             8     17.38 dB  0         0         137       157
``conv``     52    17.11 dB  0         0         707       696
             8     15.97 dB  21        36        279       239
``foe-p2g``  52    17.15 dB  0         0         269       339
             8     17.10 dB  1         1         173       135
``foe-m2g``  52    17.17 dB  0         0         736       1025
             8     17.17 dB  0         0         141       180
``rot-fast`` 52    17.08 dB  0         0         139       292
             8     15.59 dB  32        50        114       132
============ ===== ========= ========= ========= ========= =========

At 52 lanes no channel turns the quadrant or counts a slip once the
receiver has settled, and both frequency offsets end within 0.1 dB of
``conv``, which has none. Over the whole run the slip count is of the same
order as the quadrant changes, from about equal on ``conv`` to three times
on ``awgn-18``. Nearly all of them fall into the acquisition, while the
equalizer and its ladder converge and the SNR is low.

At 8 lanes zr_cpr scores the same windows as at 52 lanes, and ``awgn-18``,
``foe-p2g`` and ``foe-m2g`` end where the 52-lane runs do. The equalizer,
however, adapts on every symbol of an 8-lane beat against 8 of 52 at 52
lanes, so its output turns faster, and ``awgn-16``, ``conv`` and
``rot-fast`` still slip at 8 lanes. On each of them ``CNT_SLIP`` reads a
little more than the quadrant changes of the 64-symbol blocks, because a
slip that returns within one block changes no block.

The equalizer gain collapse at 14 dB and below (see the limits below) leaves
``awgn-12`` and lower out of these runs. With CMA for the whole run
(``make measure-cpr MEASURE_SET="ERR_CMA_BEATS=65535"``), which keeps the
amplitude, the same channels give:

============ ===== ========= ========= ========= ========= =========
Channel      Lanes Output    Quadrant  Slips     Quadrant  Slips
                   SNR       changes   counted   changes,  counted,
                                                 whole run whole run
============ ===== ========= ========= ========= ========= =========
``awgn-16``  52    14.29 dB  3         3         227       324
             8     12.68 dB  95        115       403       487
``awgn-18``  52    15.79 dB  0         0         147       176
             8     15.64 dB  2         2         110       119
``conv``     52    15.61 dB  0         0         747       764
             8     14.38 dB  29        46        286       281
``foe-p2g``  52    15.66 dB  0         0         234       295
             8     15.39 dB  3         3         315       337
``foe-m2g``  52    15.62 dB  3         3         985       1155
             8     15.36 dB  2         2         408       492
``rot-fast`` 52    15.59 dB  1         1         189       266
             8     13.77 dB  77        92        192       257
============ ===== ========= ========= ========= ========= =========

In CMA alone the output SNR is 1.0 to 1.6 dB lower at 52 lanes, because the
constant-modulus error leaves more gradient noise on 16QAM, and ``awgn-16``,
``foe-m2g`` and ``rot-fast`` turn a few times in the second half. Each of
those turns was counted as a slip. At 8 lanes the CMA runs slip more than
the reset runs, most on ``awgn-16`` and ``rot-fast``.

Frequency residual of zr_foe
----------------------------

``make measure-foe`` runs every channel of the set for 70,000 beats with the
reset settings and reads ``FOE_FREQ`` every 32 cycles over the second half
of the run. The residual is ``FOE_FREQ`` (95.367 kHz per LSB) less the
frequency offset of the channel. The table gives its mean over that window,
which is the settled error of the estimate, and its rms about the mean,
which is the wander of the smoothed step, both in MHz. The gear reaches
``alpha`` 1,024 blocks (32,768 beats) after the regear, which comes 2,048
beats after reset, so the window sees the settled loop. A channel that
starts in QPSK gets ``MODE`` = 0 committed after reset, and ``conv-qpsk``
gets ``MODE`` = 1 at its switch symbol, because zr_foe selects its rings by
the committed format.

============ ============ =========== ============= ============
Channel      8 lanes mean 8 lanes rms 52 lanes mean 52 lanes rms
============ ============ =========== ============= ============
ideal        -0.21        0.07        -0.04         0.05
ideal-qpsk   -0.10        0.00        0.00          0.00
cd-20km      0.09         0.07        -0.09         0.03
awgn-10      1.38         5.46        4.83          2.56
awgn-12      -1.38        5.72        -2.34         1.47
awgn-14      -0.45        2.18        1.00          1.66
awgn-16      0.41         1.24        0.63          0.47
awgn-18      0.48         0.49        -0.28         0.21
conv         4.81         1.42        0.33          0.40
conv-qpsk    -1.13        0.70        0.12          0.31
foe-p2g      -0.53        0.86        0.48          0.27
foe-m2g      3.71         0.79        0.57          0.31
ppm-p100     1.09         2.03        -1.42         0.73
ppm-m100     -1.34        2.12        -1.51         0.65
rot-fast     2.48         0.66        -1.00         0.46
pol-mix      -1.94        0.90        -0.05         0.37
skew-5ps     -3.12        1.19        0.29          0.69
full         -0.24        0.50        -0.42         0.30
fe-iq        -2.39        1.59        0.23          1.11
fe-skew-p    14.44        3.05        2.53          0.61
fe-skew-m    13.91        1.22        1.57          0.75
sing         -1.14        0.66        0.08          0.54
sing-cd      1.70         0.49        0.13          0.36
============ ============ =========== ============= ============

The target of at most 5 MHz is met on every channel at 52 lanes and on 21 of
the 23 channels at 8 lanes. ``fe-skew-p`` and ``fe-skew-m`` settle 14.4 and
13.9 MHz high at 8 lanes and 2.5 and 1.6 MHz high at 52 lanes. The wander
at 8 lanes reaches 5.5 to 5.7 MHz rms at 10 and 12 dB, so a shorter window
there can read more than 5 MHz by itself. ``awgn-10`` at 52 lanes is 4.83
MHz, close to the limit.

Before the regear, the gear restarted only at reset and reacquisition. A
40,000-beat run of the same script at 8 lanes (second half, without the
format commits) gave means of 6.4, 10.4 and 9.1 MHz on ``conv``,
``fe-skew-p`` and ``fe-skew-m``, against 6.5, 15.5 and 15.4 MHz with the
regear, so the settled residual of these channels does not come from the
blocks of the CMA period. Within the first 10,000 beats, where the 8-lane
top-level tests score their output, those blocks still dominate (see Known
issues).

Known limits
------------

The AWGN tables above were measured before zr_cpr scored the same window of
68 symbols at every lane count. At that time the 8-lane window held 10
symbols and slipped every few thousand symbols even at 18 dB. The 8-lane
figures are kept to compare with the everyday test builds. The 52-lane
figures are the ones that stand for the product.

The output SNR is measured at the FEC port and includes zr_foe and zr_cpr,
but zr_mon is not in the block yet, so the LLR scale is the committed
``LLR_SCALE`` and no loss of signal or singularity reinit can occur.
