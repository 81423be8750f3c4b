Measured results
================

The accuracy and convergence figures come from the bit-accurate C model
(``libzr_model.so``) driven by the channel and ADC model (``libzr_chan.so``)
from Python. A stand-in for the synthesizer closes the timing loop: it
applies each ``syn_phase`` word ``dly`` cycles after its strobe, and the
channel samples every beat at the resulting phase. Every setting reaches the
data path through the register map and a commit, as it would on the chip.
The channels are those of ``dv/tests/cases/channels.txt``.

No accuracy figure comes from the RTL. The testbench checks the RTL against
the model in lockstep, so the figures hold for the RTL only as far as that
comparison does.

Targets
-------

============================ =============== ================ ==========================================
Target                       Requirement     Measured         Make target
============================ =============== ================ ==========================================
1. SNR loss of the taps      at most 0.4 dB  0.21 dB, met     ``make measure-target1
                                                              TARGET1_ARGS="--set DMAP_CTRL=0x20"``
2. Feedback latency          at most 16      15 cycles, met   ``make test-top-latency``
                             cycles
3. Convergence               at most         138,240 and      ``make measure-conv``
                             262,144 symbols 126,976 symbols,
                                             met (see below)
4. BER gap                   at most 0.3 dB  0.52 to 0.89 dB, ``make measure-ber``
                                             missed
============================ =============== ================ ==========================================

Target 1 is the average output SNR loss of the product tap table against the
reference formats over five AWGN points at 52 lanes. Target 2 is measured by
the testbench at 8 lanes, from a sample at the zr_mimo input to the first
beat filtered with its update. Target 3 is measured at 52 lanes on ``conv``
from cold start and after a QPSK-to-16QAM commit, and target 4 at 52 lanes on
the AWGN points against the closed-form Gray 16QAM curve.

The sections below give the detail of each measurement and the settings of
its run. Every register not named keeps its reset value.

Running the measurements
------------------------

======================== ===================================================
Make target              Runs
======================== ===================================================
``measure-target1``      Five AWGN points at 52 lanes, product table against
                         the reference table (``TARGET1_TABLE`` for another)
``measure-snr``          Five AWGN points, reference and test tap tables
``measure-ber``          Five AWGN points at each lane count of
                         ``MEASURE_LANES`` (``8 52``)
``measure-conv``         ``conv`` and ``conv-qpsk`` at 52 lanes, once for
                         each entry of ``MEASURE_CONV_SETS`` (``reset``)
``measure-jitter``       Five AWGN points at 52 lanes, timing loop at its
                         reset settings and off
``measure-gmi``          Five AWGN points at 52 lanes, GMI of the LLRs
``measure-all``          ``measure-snr`` to ``measure-gmi``
``measure-amp``          Five AWGN points at 52 lanes, signal amplitude
``measure-bound``        Five AWGN points at 52 lanes against the MMSE bound
``measure-float``        Five AWGN points, double-precision model beside the
                         bit-accurate model, at ``FLOAT_LANES`` (52)
``measure-float-cases``  Top-level test sequences on both models, 8 lanes
``measure-cpr``          Carrier recovery on six channels, 40,000 beats each
``measure-foe``          Settled residual of ``FOE_FREQ`` on every channel,
                         70,000 beats each
``test-measure-smoke``   8 lanes, ``awgn-18``, 16,000 symbols, reference
                         table. Passes when an SNR comes out
``test-float-smoke``     Double-precision model, 52 lanes, ``awgn-18``,
                         12,000 beats. Passes when the BER lies within 0.3 dB
                         of the curve with at least 100 bit errors
======================== ===================================================

``measure-ber``, ``measure-conv``, ``measure-jitter`` and ``measure-gmi``
take the tap table from ``MEASURE_TABLE`` (``prod``, ``ref`` or ``test``,
``prod`` unless given). You can commit other settings before a measurement
with ``MEASURE_SET``, a list of ``REGISTER=value`` words::

   make measure-ber MEASURE_LANES=52 MEASURE_SET="DMAP_CTRL=0x20"

Note that ``measure-conv`` passes ``MEASURE_SET`` only to the entries of
``MEASURE_CONV_SETS`` other than ``reset``. The 52-lane model runs about 680
beats a second on one core, so a channel of 40,000 beats takes about a
minute. Only the two smoke tests are in ``make test``. The other targets
report a missed target and do not fail, except ``measure-foe``, which fails
on a mean residual above 5 MHz.

What is measured
----------------

Each output polarization is lined up with the transmitted polarization and
symbol delay that correlate best over the last 16,384 symbols of the run.
The block does not resolve the quadrant, so the measurement does, from the
transmitted symbols. Steady-state figures are taken over the second half of
the run.

====================== =========================================================
Figure                 Definition
====================== =========================================================
Equalizer SNR          Error-vector SNR of ``mimo_*``, with the carrier phase
                       removed from the transmitted symbols over a centred
                       window of 21 symbols (1,001 without phase noise or
                       frequency offset) and a real gain fitted per block of
                       1,024 symbols
Output SNR             Error-vector SNR of the symbols at the zr_dmap input,
                       quadrant chosen per 64 symbols, real gain per 1,024
                       symbols, QPSK symbols left out
BER                    Bit errors of the FEC hard bits against the Gray bits
                       sent, quadrant chosen per block of 1,024 symbols
BER 64                 The same with the quadrant chosen per 64 symbols
Gap                    The channel's Es/N0 minus the Es/N0 at which the
                       closed-form Gray 16QAM curve gives the measured BER
Quadrant changes       Changes of the chosen quadrant between neighbouring
                       blocks, both polarizations
Slips                  Increase of ``CNT_SLIP``
====================== =========================================================

``DMAP_CTRL`` = 0x20 fixes the LLR scale at 32 (``LLR_AUTO`` = 0). It changes
no hard decision and no symbol before zr_dmap. The tables taken with it
rebuilt the output symbols from the hard sign bit and the amplitude LLR,
which lowers the output SNR by about 0.07 dB at 18 dB. The measurement
scripts of this release take the symbols before zr_dmap, whatever the scale.

Some tables were taken on earlier states of the design and were not run
again. doc/known_issues.rst lists them.

Output SNR and tap formats
--------------------------

The product table (``zr_taps_prod.vh``, the default) comes from the genetic
search of doc/units/tap_search.rst. It is compared with the reference table
(``zr_taps_ref.vh``, Q0.15 on every tap). 52 lanes, ``DMAP_CTRL`` = 0x20,
40,000 beats per point (``make measure-target1 TARGET1_ARGS="--set
DMAP_CTRL=0x20"``):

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

The product table loses 0.21 dB of output SNR and 0.20 dB of equalizer SNR,
so target 1 is met with 0.19 dB to spare.

===================== ================================== ===========================
Tap search figure     Value                              Make target
===================== ================================== ===========================
Product table         956 fractional bits and 804 stored ``make ga``, stopped after
                      bits per part, against 1,260 and   3 of 500 generations
                      1,344 for the reference table
Full search           812 fractional bits after 31       ``make ga``, checkpoint
                      of 500 generations, 0.386 dB       ``dv/ga/ga_state.json``
                      average AWGN loss in the sampled
                      score, not finished
Rank agreement        Spearman 1.000 between the search  ``make measure-ga-rank``
                      score and ``measure-target1`` on
                      12 tables from 777 to 1,172 bits
===================== ================================== ===========================

Signal amplitude
----------------

The amplitude loop of zr_err holds the signal part of the equalizer output at
its nominal size, which zr_cpr and zr_dmap need. The figure is the real gain
of the signal part against the nominal levels (0.25 and 0.75), fitted per
block of 1,024 symbols over the second half. The spread is the standard
deviation of the block gains. 52 lanes, reset settings, reference table,
40,000 beats (``make measure-amp``):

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

The equalizer output stays within 0.12 % of the nominal size. The lower FEC
port figure at 10 dB comes from the blocks that zr_cpr turned by a quarter
for part of the block.

Decided-symbol BER on AWGN
--------------------------

52 lanes, reset settings, product table, 1,038,336 symbols per polarization
over the second half of 40,000 beats (``make measure-ber
MEASURE_LANES=52``). The LLR scale is the one that zr_mon sets, and the
output SNR is taken from the symbols at the zr_dmap input. The slips are
``CNT_SLIP`` over the second half and over the whole run.

========= ========= ========= ========= ========= ======== ============ ========
Channel   BER       Curve     Gap       Output    Quadrant Slips, half  Target
                                        SNR       changes  and run      0.3 dB
========= ========= ========= ========= ========= ======== ============ ========
awgn-10   7.58e-2   5.90e-2   0.89 dB   9.19 dB   33       52 and 57    missed
awgn-12   3.63e-2   2.81e-2   0.61 dB   11.44 dB  0        0 and 5      missed
awgn-14   1.37e-2   9.38e-3   0.60 dB   13.44 dB  0        0 and 263    missed
awgn-16   3.34e-3   1.79e-3   0.66 dB   15.39 dB  0        0 and 0      missed
awgn-18   3.08e-4   1.43e-4   0.52 dB   17.52 dB  0        0 and 45     missed
========= ========= ========= ========= ========= ======== ============ ========

The run below was taken before the timing gear of zr_tr and the slip count
behind carrier lock, with ``DMAP_CTRL`` = 0x20, the reference table and the
outer 16QAM ring at half weight in the RDE error, which is not in the design
(see Equalizer against the MMSE bound).

52 lanes, ``DMAP_CTRL`` = 0x20, reference table, 1,038,336 symbols per
polarization over the second half of 40,000 beats (``make measure-ber``).
Every point counted well over 100 errors. Quadrant changes are counted
between blocks of 1,024 symbols in the second half. The slips cover the
whole run, acquisition included.

========= ========= ========= ========= ========= ========= ======== ======== ========
Channel   BER       Curve     Gap       BER 64    Output    Quadrant Slips    Target
                                                  SNR       changes           0.3 dB
========= ========= ========= ========= ========= ========= ======== ======== ========
awgn-10   6.99e-2   5.90e-2   0.59 dB   6.90e-2   9.48 dB   21       1,481    missed
awgn-12   3.35e-2   2.81e-2   0.41 dB   3.36e-2   11.63 dB  0        1,168    missed
awgn-14   1.17e-2   9.38e-3   0.34 dB   1.17e-2   13.68 dB  0        614      missed
awgn-16   2.51e-3   1.79e-3   0.35 dB   2.51e-3   15.67 dB  0        20,237   missed
awgn-18   2.63e-4   1.43e-4   0.41 dB   2.63e-4   17.60 dB  0        304      missed
========= ========= ========= ========= ========= ========= ======== ======== ========

Target 4 is missed at every point in this run. At 12 dB and above no block
changed its quadrant, so cycle slips do not set the gap. The count of 20,237
at 16 dB came with no quadrant change of the output (doc/known_issues.rst).

Equalizer against the MMSE bound
--------------------------------

``make measure-bound`` takes the gap on the AWGN points apart at 52 lanes
with the reset settings. Every equalizer output goes through the
double-precision zr_foe, zr_cpr and slicer and is scored as above. The
table gives the equalizer SNR and the BER gap in dB, from runs of 24,000
beats (10,000 for the bound), taken before the timing gear.

====================== ===========================================================
Row                    Equalizer
====================== ===========================================================
MMSE bound             The 2x2 21-tap T/2 equalizer with the Wiener taps of the
                       known channel, solved on the first half of 10,000 beats,
                       best of sampling phases 0 and 1/2
RDE, sent ring         The blind equalizer in double precision, with the ring
                       of the sent symbol in place of the ring decision
RDE                    The blind equalizer in double precision, as designed
RDE, outer ring 1/2    The same with the RDE error of the outer 16QAM ring at
                       half weight, which was tried and is not in the design
Bit-accurate, 1/2      The C model with that weight and ``DMAP_CTRL`` = 0x20
====================== ===========================================================

========= ============ ============ ============ ============ ============
Channel   MMSE bound   RDE, sent    RDE          RDE, outer   Bit-accurate,
                       ring                      ring 1/2     1/2
========= ============ ============ ============ ============ ============
awgn-10   9.99 / 0.24  9.82 / 0.49  9.66 / 0.65  9.80 / 0.47  9.71 / 0.69
awgn-12   11.98 / 0.11 11.83 / 0.26 11.68 / 0.41 11.81 / 0.28 11.72 / 0.38
awgn-14   13.98 / 0.08 13.83 / 0.23 13.70 / 0.36 13.80 / 0.25 13.70 / 0.36
awgn-16   15.97 / 0.09 15.84 / 0.22 15.75 / 0.31 15.80 / 0.26 15.68 / 0.38
awgn-18   17.95 / 0.13 17.81 / 0.27 17.73 / 0.35 17.74 / 0.33 17.59 / 0.52
========= ============ ============ ============ ============ ============

The filter is not the limit, because the MMSE bound lies within 0.05 dB of
the channel at every point. The carrier recovery costs the bound a gap of
0.24 dB at 10 dB and 0.08 to 0.13 dB above. Ring decisions that differ from
the sent ring cause about half of the loss of the blind equalizer at 14 dB
and below, and two fifths above. The rest is the RDE criterion and its
gradient noise with the ring known. The quadrant changes at 10 dB cost about
0.05 dB of gap.

The outer ring at half weight recovered 0.01 to 0.14 dB of equalizer SNR
and closed the BER gap of the bit-accurate model to 0.59, 0.41, 0.34, 0.35
and 0.41 dB with the reference table (table above). It was taken out again
because it cost the 8-lane outcome tests with fast polarization rotation
and an ``m`` change (``top-lock-mkf``, ``top-lock-mrot``) and
``top-lock-phase`` 0.1 to 0.3 dB of output SNR on X, below their floor of
16.5 dB, while target 4 stayed missed.

The double-precision model (``dv/py/zr_float.py``) keeps the structure of the
equalizer, the carrier recovery and the slicer and drops only the number
formats. It has no timing loop and no DC loop, and samples the channel at a
fixed phase. In the RDE rows it meets target 4 at 12 to 16 dB and misses it
at 10 and 18 dB.

Timing jitter
-------------

The timing loop narrows its gains while zr_mon holds timing lock. Its jitter
is the output SNR lost against the same run with the loop off (``TR_CTRL`` =
0x000E0700), which samples the AWGN channels at their ideal phase. The target
is at most 0.03 dB. 52 lanes, reset settings, product table, 40,000 beats
(``make measure-jitter``):

========= =========== =========== ========= ========= ======== ========
Channel   Output,     Output,     Loss      Equalizer Timing   Target
          loop on     loop off              loss      lock     0.03 dB
========= =========== =========== ========= ========= ======== ========
awgn-10   9.19 dB     9.26 dB     0.067 dB  0.050 dB  held     missed
awgn-12   11.44 dB    11.42 dB    -0.024 dB -0.022 dB held     met
awgn-14   13.44 dB    13.45 dB    0.008 dB  0.008 dB  held     met
awgn-16   15.39 dB    15.44 dB    0.056 dB  0.056 dB  held     missed
awgn-18   17.52 dB    17.53 dB    0.010 dB  0.011 dB  held     met
========= =========== =========== ========= ========= ======== ========

A single run does not resolve 0.03 dB, so the two points that missed were run
on a second noise seed (``measure_jitter.py --channels awgn-10 awgn-16
--first-seed 1``, the script of ``make measure-jitter``). ``awgn-16`` lost
-0.044 dB (0.006 dB on average over both seeds) and ``awgn-10`` lost 0.038
dB (0.053 dB on average). The target is met from 12 to 18 dB and missed at
10 dB.

Soft information of the LLRs
----------------------------

zr_mon sets the LLR scale from its SNR estimate, so that one LSB stands for
``1 / (G Es)`` nats (``G`` = ``MON_LLR.GAIN / 256``, ``Es`` = 0.625), which is
3.2 nats at the reset gain. The figure is the bit-wise GMI of the four LLRs
of a symbol, at that weight and at the weight that maximizes it. 52 lanes,
reset settings, product table, second half of 40,000 beats (``make
measure-gmi``):

========= ========= ========== ========= ========== ========= =========
Channel   Output    GMI at     Best      GMI at     Loss      LLRs at
          SNR       3.2 nats   weight    the best   (bit per  full
                    (bit per   (nats)    weight     symbol)   scale
                    symbol)
========= ========= ========== ========= ========== ========= =========
awgn-10   9.19 dB   2.7169     1.796     2.9109     0.1940    0.00 %
awgn-12   11.44 dB  3.3912     2.324     3.4267     0.0355    0.00 %
awgn-14   13.44 dB  3.7631     2.765     3.7666     0.0035    0.00 %
awgn-16   15.39 dB  3.9397     2.954     3.9400     0.0003    0.00 %
awgn-18   17.52 dB  3.9941     3.027     3.9941     0.0000    7.34 %
========= ========= ========== ========= ========== ========= =========

The LLRs keep their soft information within 0.01 bit per symbol from 14 dB
up. At 10 and 12 dB the scale runs high, because the decision-directed SNR
estimate of zr_mon reads high there.

Convergence
-----------

Target 3 is measured on ``conv`` (18 dB, 20 km, 1 kHz polarization rotation,
5 ps DGD, 500 kHz linewidth) at 52 lanes, where the update lanes see 8 of
every 52 symbols. The SNR is taken over a window of 16,384 symbols moved in
steps of 1,024. The steady state is the SNR of the second half of the run. A
figure counts the symbols from the first valid beat, or from the commit
symbol, to the end of the first window within 0.5 dB of the steady state.
``conv-qpsk`` starts in QPSK and commits ``MODE`` = 1 at symbol 131,072,
where the channel switches to 16QAM. The commit restarts the mode ladder,
the step ladder and the amplitude loop.

52 lanes, reset settings, product table (``make measure-conv``), output
SNR from the symbols at the zr_dmap input:

=========== ========= ========== ========== ========
Channel     SNR       Steady     Reached    Target
                      state
=========== ========= ========== ========== ========
conv        output    16.08 dB   138,240    met
conv        equalizer 16.36 dB   131,072    met
conv-qpsk   output    16.20 dB   126,976    met
conv-qpsk   equalizer 16.48 dB   128,000    met
=========== ========= ========== ========== ========

With the product table the output of ``conv`` reaches about 16.7 dB and
then falls, while about 10,000 tap updates saturate, so the steady state of
the second half lies below the level first reached, and the figures above
are measured against that lower level (doc/known_issues.rst). The run below,
taken before the timing gear with ``DMAP_CTRL`` = 0x20 and the reference
table, shows no such fall.

52 lanes, ``DMAP_CTRL`` = 0x20, reference table (``make measure-conv
MEASURE_CONV_SETS="DMAP_CTRL=0x20" MEASURE_TABLE=ref``):

=========== ========= ========== ========== ========
Channel     SNR       Steady     Reached    Target
                      state
=========== ========= ========== ========== ========
conv        output    17.28 dB   226,304    met
conv        equalizer 17.67 dB   228,352    met
conv-qpsk   output    17.31 dB   138,240    met
conv-qpsk   equalizer 17.71 dB   138,240    met
=========== ========= ========== ========== ========

Carrier recovery and slips
--------------------------

``make measure-cpr`` runs six channels for 40,000 beats each and lines the
FEC port up with the transmitted symbols. The output SNR, the quadrant
changes (per 64 symbols) and the slips are taken over the second half. The
last two columns cover the whole run, acquisition included.

52 lanes, ``DMAP_CTRL`` = 0x20, reference table (``make measure-cpr MEASURE_LANES=52
MEASURE_SET="DMAP_CTRL=0x20"``):

============ ========= ========= ========= ========= =========
Channel      Output    Quadrant  Slips     Quadrant  Slips,
             SNR       changes             changes,  whole run
                                           whole run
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
Channel      Output    Quadrant  Slips     Quadrant  Slips,
             SNR       changes             changes,  whole run
                                           whole run
============ ========= ========= ========= ========= =========
``awgn-16``  15.64 dB  0         0         93        72
``awgn-18``  17.61 dB  0         0         36        19
``conv``     17.29 dB  0         0         176       84
``foe-p2g``  17.33 dB  0         0         161       79
``foe-m2g``  17.34 dB  0         0         81        66
``rot-fast`` 17.28 dB  0         0         237       169
============ ========= ========= ========= ========= =========

No channel turns the quadrant or counts a slip in the second half at either
lane count. The quadrant changes and slips of the whole run fall into the
acquisition. With the reset settings at 52 lanes, where zr_mon sets the LLR
scale, the same runs gave no quadrant change in the second half and output
SNRs of 13.36, 17.79, 17.20, 17.29, 17.35 and 17.06 dB in the order of the
table (doc/known_issues.rst).

Frequency residual of zr_foe
----------------------------

``make measure-foe`` runs every channel for 70,000 beats with the reset
settings and reads ``FOE_FREQ`` (95.367 kHz per LSB) every 32 cycles over the
second half. The residual is ``FOE_FREQ`` less the frequency offset of the
channel. The mean is the settled error of the estimate and the rms the wander
about it, both in MHz. The target is a mean of at most 5 MHz.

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

The target is met on every channel at 52 lanes and on 21 of the 23 at 8
lanes. ``fe-skew-p`` and ``fe-skew-m`` miss it at 8 lanes. ``awgn-10`` at 52
lanes is close to the limit, and at 10 and 12 dB the 8-lane wander alone can
push a shorter window past 5 MHz.
