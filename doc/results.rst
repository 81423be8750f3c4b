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
``measure-ber``          Five AWGN points, reference tap table
``measure-conv``         ``conv`` and ``conv-qpsk`` at 52 lanes, once for
                         each entry of ``MEASURE_CONV_SETS``
``measure-all``          The three above
``measure-cpr``          Carrier recovery on six channels, 40,000 beats each,
                         aligned on the FEC port (``dv/py/measure_cpr.py``)
``test-measure-smoke``   8 lanes, ``awgn-18``, 16,000 symbols, reference
                         table. Passes when an SNR comes out, whatever it is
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

Only the smoke test is in the regression. The other targets report and never
fail on a missed target.

What is measured
----------------

The output symbols are lined up with the transmitted ones before anything is
counted. Each output polarization is matched to the transmitted polarization
and symbol delay that correlate best over the last 16,384 symbols of the run.
On every channel here both outputs matched their own polarization at a delay
of 0. The block does not resolve the quadrant, so the measurement does, from
the transmitted symbols.

====================== =========================================================
Figure                 Definition
====================== =========================================================
Equalizer SNR          Error-vector SNR of ``mimo_*``. The carrier phase is
                       removed with the transmitted symbols over a centred
                       window of 21 symbols (1,001 on channels without phase
                       noise or frequency offset), and a real gain is fitted
                       per block of 1,024 symbols.
Output SNR             Error-vector SNR of the symbols at the FEC port. Each
                       axis is rebuilt from its hard sign bit and amplitude
                       LLR, which at ``LLR_SCALE`` = 32 gives ``|x|`` to
                       within 1/64 up to 1.45. The quadrant is chosen per 64
                       symbols and a real gain per 1,024 symbols. No phase is
                       corrected. Symbols in QPSK are left out.
BER                    Bit errors of the FEC hard bits against the Gray bits
                       of the transmitted symbols, with the quadrant chosen per
                       block of 1,024 symbols.
BER 64                 The same with the quadrant chosen per 64 symbols, which
                       hides most of the errors that a cycle slip causes.
Gap                    The channel's Es/N0 minus the Es/N0 at which the
                       closed-form Gray 16QAM curve gives the measured BER.
Quadrant changes       Changes of the chosen quadrant between neighbouring
                       blocks, both polarizations, with blocks of 1,024
                       symbols in the BER tables and of 64 symbols elsewhere.
                       Each is a cycle slip of zr_cpr that persisted, or at
                       low SNR a block too noisy to decide.
====================== =========================================================

The output SNR carries the quantization of the LLR, which is 1/32 of the
axis. At 18 dB this lowers the figure by about 0.07 dB.

Steady-state figures are taken over the second half of the run, which is
1,039,360 symbols per polarization at 52 lanes and 159,744 at 8 lanes.

Output SNR and tap formats
--------------------------

Target 1 asks for the average output SNR with the searched hybrid-precision
tap table to be within 0.4 dB of the same model with the reference formats.
The searched table does not exist yet, so target 1 is not measured. The
tables below compare the reference table (``zr_taps_ref.vh``, bw = 15 and
d = 0 on every tap) with the non-uniform test table (``zr_taps_test.vh``) for
information only. The test table was not chosen for accuracy.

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

Decided-symbol BER on AWGN
--------------------------

Target 4 asks for a decided-symbol BER within 0.3 dB of the closed-form Gray
16QAM curve on an AWGN-only channel. The reference tap table and the reset
settings are used. Every point counted well over 100 errors.

52 lanes (``make measure-ber``), 1,038,336 symbols per polarization:

========= ========= ========= ========= ========= ========= ======== ========
Channel   BER       Curve     Gap       BER 64    Output    Quadrant Target
                                                  SNR       changes  0.3 dB
========= ========= ========= ========= ========= ========= ======== ========
awgn-10   3.73e-1   5.90e-2   14.12 dB  2.90e-1   6.29 dB   1383     missed
awgn-12   3.23e-1   2.81e-2   13.52 dB  2.74e-1   8.74 dB   1080     missed
awgn-14   3.24e-1   9.38e-3   15.58 dB  2.68e-1   9.36 dB   1030     missed
awgn-16   5.93e-3   1.79e-3   1.36 dB   5.39e-3   15.08 dB  9        missed
awgn-18   5.43e-4   1.43e-4   0.95 dB   4.99e-4   17.28 dB  1        missed
========= ========= ========= ========= ========= ========= ======== ========

8 lanes (``make measure-ber``), 159,744 symbols per polarization:

========= ========= ========= ========= ========= ========= ======== ========
Channel   BER       Curve     Gap       BER 64    Output    Quadrant Target
                                                  SNR       changes  0.3 dB
========= ========= ========= ========= ========= ========= ======== ========
awgn-10   4.64e-1   5.90e-2   no fit    3.58e-1   -4.40 dB  229      missed
awgn-12   4.60e-1   2.81e-2   no fit    3.44e-1   -2.50 dB  240      missed
awgn-14   4.42e-1   9.38e-3   no fit    3.17e-1   0.77 dB   227      missed
awgn-16   6.66e-2   1.79e-3   6.41 dB   1.18e-2   12.97 dB  111      missed
awgn-18   9.06e-3   1.43e-4   3.95 dB   1.20e-3   17.22 dB  20       missed
========= ========= ========= ========= ========= ========= ======== ========

"No fit" means the BER is above the curve's value at -10 dB.

A smaller step size narrows the gap at 18 dB. With ``UPD_CTRL`` = 0x703
(STEP = 7) from cold start, ``awgn-18`` at 52 lanes gave a BER of 3.95e-4
over 998,400 symbols per polarization, a gap of 0.70 dB and an output SNR of
17.42 dB (``measure_ber.py --lanes 52 --symbols 1000000 --channels awgn-18
--set UPD_CTRL=0x703``). This is still outside the target.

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
delay, which was 0. At 52 lanes the equalizer is still converging in QPSK
when the commit arrives, so part of the figure is the cold start.

52 lanes (``make measure-conv``):

=========== ============== ========= ========== ========= =========== ========
Channel     Settings       SNR       Steady     Reached   Last        Target
                                     state                outside
=========== ============== ========= ========== ========= =========== ========
conv        reset          output    16.96 dB   291,840   1,827,840   missed
conv        reset          equalizer 17.44 dB   360,448   470,016     missed
conv-qpsk   reset          output    17.06 dB   217,088   1,517,568   met
conv-qpsk   reset          equalizer 17.46 dB   133,120   247,808     met
conv        STEP = 5       output    16.42 dB   204,800   1,831,936   met
conv        STEP = 5       equalizer 16.88 dB   204,800   210,944     met
conv-qpsk   STEP = 5       output    16.48 dB   215,040   1,530,880   met
conv-qpsk   STEP = 5       equalizer 16.90 dB   133,120   438,272     met
=========== ============== ========= ========== ========= =========== ========

With the reset settings the cold start misses the target. Committing
``UPD_CTRL`` = 0x503 (STEP = 5, step size 2^-5, m = 8) at the first beat
meets it in both cases, at the cost of about 0.55 dB of steady-state output
SNR. The late "last outside" figures of the output SNR come from single
windows that hold a cycle slip of zr_cpr, which sets the quadrant back for a
short stretch. The runs saw 57 (reset) and 87 (STEP = 5) quadrant changes on
``conv``.

Settings
--------

Every figure above uses the reset value of every register except those in
this table.

=============== ============ =================================================
Register        Value        Where
=============== ============ =================================================
``MODE``        0, then 1    ``conv-qpsk``: QPSK from the first beat, 16QAM
                             from symbol 131,072
``UPD_CTRL``    0x503        Second half of the convergence table
``UPD_CTRL``    0x703        The STEP = 7 BER figure at 18 dB
=============== ============ =================================================

Settings that were tried and did not help, with ``measure_ber.py`` at 52
lanes over 1,000,000 symbols on ``awgn-12``:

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
``UPD_CTRL`` = 0x703 (STEP = 7)         4.18e-1   2.12 dB  701
======================================= ========= ======== ==================

A timing loop with larger gains (``TR_CTRL`` with KP = 6 and KI = 12) lost
lock on ``conv`` at 52 lanes, so the timing loop keeps its reset gains.

Carrier recovery
----------------

``make measure-cpr`` runs ``awgn-16``, ``awgn-18``, ``conv``, ``foe-p2g``,
``foe-m2g`` and ``rot-fast`` for 40,000 beats each with the reset settings.
It lines the FEC port up with the transmitted symbols on the output itself,
because ``measure-snr`` aligns and scores ``mimo_*``, which still carries the
frequency offset on the ``foe-*`` channels. The output SNR and the quadrant
changes (per 64 symbols) are taken over the second half of the run. The slips
are the increase of ``CNT_SLIP`` over the same half. The last two columns
cover the whole run, acquisition included.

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

Known limits
------------

At 14 dB and below the equalizer settles at the wrong amplitude. On
``awgn-12`` at 52 lanes the rms of ``mimo_*`` settled at 0.30, where the
16QAM levels of the RDE radii with the channel noise give 0.815, while the
fitted equalizer SNR stayed at 11.6 dB. At that amplitude most symbols fall inside the inner RDE ring,
whose error pulls them further in, so the RDE does not recover. The slicer
in zr_dmap and the metric of zr_cpr assume the nominal levels, so the BER
and the output SNR collapse and zr_cpr slips often. At 16 and 18 dB the
amplitude settled about 6 % and 3 % low, which moves the slicer thresholds
of zr_dmap off the middle between levels and adds to the BER gap. A run in CMA alone keeps the amplitude
but leaves the BER at 0.13 on ``awgn-12``.

The AWGN tables above were measured before zr_cpr scored the same window of
68 symbols at every lane count. At that time the 8-lane window held 10
symbols and slipped every few thousand symbols even at 18 dB. The 8-lane
figures are kept to compare with the everyday test builds. The 52-lane
figures are the ones that stand for the product.

The output SNR is measured at the FEC port and includes zr_foe and zr_cpr,
but zr_mon is not in the block yet, so the LLR scale is the committed
``LLR_SCALE`` and no loss of signal or singularity reinit can occur.
