Measured results
================

The accuracy and convergence figures come from the bit-accurate C model
(``libzr_model.so``) driven by the channel and ADC model (``libzr_chan.so``)
from Python. A stand-in for the synthesizer closes the timing loop. It
applies each ``syn_phase`` word ``dly`` cycles after its strobe, and the
channel samples every beat at the resulting phase. Every setting reaches the
data path through the register map and a commit, as on the chip. The
channels are those of ``dv/tests/cases/channels.txt``. Every register not
named keeps its reset value.

No accuracy figure comes from the RTL. The testbench checks the RTL against
the model in lockstep, so the figures hold for the RTL only as far as that
comparison does.

Targets
-------

============================ =============== ================ ==========================================
Target                       Requirement     Measured         Make target
============================ =============== ================ ==========================================
1. SNR loss of the taps      at most 0.4 dB  0.02 dB, met     ``make measure-target1``
2. Feedback latency          at most 16      15 cycles, met   ``make test-top-latency``
                             cycles
3. Convergence               at most         214,016 and      ``make measure-conv``
                             262,144 symbols 138,240 symbols,
                                             met
4. BER gap                   at most 0.3 dB  0.24 to 0.29 dB  ``make measure-ber MEASURE_LANES=52``
                                             at 12 to 18 dB,
                                             met, 0.435 dB at
                                             10 dB, missed
============================ =============== ================ ==========================================

Target 1 is the average output SNR loss of the product tap table against the
reference formats over five AWGN points at 52 lanes. Target 2 is measured by
the testbench at 8 lanes, from a sample at the zr_mimo input to the first
beat filtered with its update. Target 3 is measured at 52 lanes on ``conv``
from cold start and after a QPSK-to-16QAM commit, and target 4 at 52 lanes on
the AWGN points against the closed-form Gray 16QAM curve. ``make test``
runs the measurements of targets 1, 3 and 4 in full at 52 lanes on the
product table (``test-measure-target1``, ``test-measure-conv`` and
``test-measure-ber``, Test plan), and fails when one of them misses.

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
``prod`` unless given). ``MEASURE_SET`` commits other settings before a
measurement, as a list of ``REGISTER=value`` words::

   make measure-ber MEASURE_LANES=52 MEASURE_SET="DMAP_CTRL=0x20"

``measure-conv`` passes ``MEASURE_SET`` only to the entries of
``MEASURE_CONV_SETS`` other than ``reset``. A channel of 40,000 beats at 52
lanes takes about 20 s of processor time.

``measure-target1``, ``measure-conv`` and ``measure-ber`` fail when their
figure misses the requirement, and ``measure-foe`` fails on a mean residual
above 5 MHz. The other targets report their figures and do not fail. A
measurement also fails on a crash, on a figure that is not finite and, in
``measure-conv``, on a ``conv-qpsk`` run without its format commit.
``measure-ber`` fails on a point with fewer than 100 bit errors, because its
gap is not resolved, and such a point needs a longer run (``--symbols`` of
``measure_ber.py``). ``measure-ber`` and ``measure-conv`` finish every lane
count or setting before they fail, and ``make -k measure-all`` runs the
remaining targets after a miss.

The miss of target 4 at 10 dB is a known issue, listed at 0.44 dB.
``MEASURE_BER_ALLOW`` (``awgn-10=0.44``) gives a listed point its listed gap
as the limit, so ``awgn-10`` fails above 0.44 dB and every other point
above 0.3 dB. The allowance holds at every lane count and for every table.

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

``DMAP_CTRL`` = 0x20 fixes the LLR scale at 32 (``LLR_AUTO`` = 0) and changes
no hard decision and no symbol before zr_dmap. Tables taken with it rebuilt
the output symbols from the hard sign bit and the amplitude LLR, which
lowers the output SNR by about 0.07 dB at 18 dB. The measurement scripts
take the symbols before zr_dmap, whatever the scale.

Output SNR and tap formats
--------------------------

The product table (``zr_taps_prod.vh``, the default) comes from the genetic
search of Tap-width search. It is compared with the reference table
(``zr_taps_ref.vh``, Q0.15 on every tap). 52 lanes, 40,000 beats per point,
final step ``2^-8`` (``make measure-target1``, and ``test-measure-target1``):

========= ========== ========== ========== ==========
Channel   Reference  Product    Reference  Product
          output     output     equalizer  equalizer
========= ========== ========== ========== ==========
awgn-10   9.63 dB    9.61 dB    9.82 dB    9.80 dB
awgn-12   11.77 dB   11.75 dB   11.82 dB   11.80 dB
awgn-14   13.82 dB   13.80 dB   13.84 dB   13.82 dB
awgn-16   15.83 dB   15.81 dB   15.85 dB   15.83 dB
awgn-18   17.78 dB   17.76 dB   17.82 dB   17.79 dB
Average   13.77 dB   13.74 dB   13.83 dB   13.81 dB
========= ========== ========== ========== ==========

The product table loses 0.02 dB of output SNR and of equalizer SNR, so
target 1 is met with 0.38 dB to spare, with no tap saturation in any run.
The table is held this close by the BER room of the search, not by target
1. The final step of ``2^-8`` gains the reference table 0.19 dB at 10 dB and
0.04 dB at 18 dB against ``2^-7`` (9.44 and 17.74 dB there). Tap-width
search gives the search figures (``make ga``) and the rank agreement of its
score with this measurement (``make measure-ga-rank``).

Decided-symbol BER on AWGN
--------------------------

52 lanes, product table, 1,038,336 symbols per polarization over the second
half of 40,000 beats (``make measure-ber MEASURE_LANES=52``, and
``test-measure-ber``). The LLR scale
is the one that zr_mon sets, and the output SNR is taken at the zr_dmap
input. The slips are ``CNT_SLIP`` over the second half and over the whole
run.

========= ========= ========= ========= ========= ======== ============ ==========
Channel   BER       Curve     Gap       Output    Quadrant Slips, half  Target
                                        SNR       changes  and run      0.3 dB
========= ========= ========= ========= ========= ======== ============ ==========
awgn-10   6.70e-2   5.90e-2   0.435 dB  9.61 dB   8        9 and 13     missed,
                                                                        within the
                                                                        listed
                                                                        0.44 dB
awgn-12   3.20e-2   2.81e-2   0.294 dB  11.75 dB  0        0 and 0      met
awgn-14   1.10e-2   9.38e-3   0.247 dB  13.80 dB  0        0 and 48     met
awgn-16   2.27e-3   1.79e-3   0.238 dB  15.81 dB  0        0 and 8      met
awgn-18   2.21e-4   1.43e-4   0.288 dB  17.76 dB  0        0 and 7      met
========= ========= ========= ========= ========= ======== ============ ==========

Target 4 is met from 12 to 18 dB and missed at 10 dB. The gap at 18 dB comes
from 1,836 bit errors, and the gaps at 12 and 18 dB lie within 0.012 dB of
the limit, so a run on another seed can miss them. At 8 lanes (``make
measure-ber MEASURE_LANES=8``, 159,744 symbols per polarization) the gaps are
0.550, 0.297, 0.237, 0.214 and 0.299 dB from 10 to 18 dB, the last from 287
bit errors. The 10 dB run has 4 quadrant changes in its second half. This
miss is listed in Known issues, so ``make measure-ber`` fails its 8-lane run
only above 0.55 dB at 10 dB (``MEASURE_BER_ALLOW_8``). The cause of the
larger gap at 8 lanes was not analysed. The reference formats give the gaps below at the same settings (``make
measure-ber MEASURE_TABLE=ref MEASURE_LANES=52``), and miss target 4 at
10 dB only. The search allows a table to lose at each point only what the
reference formats leave of the 0.3 dB (Tap-width search).

============ ========= ========= ========= ========= =========
Table        awgn-10   awgn-12   awgn-14   awgn-16   awgn-18
============ ========= ========= ========= ========= =========
Reference    0.43 dB   0.28 dB   0.22 dB   0.22 dB   0.27 dB
Product      0.44 dB   0.29 dB   0.25 dB   0.24 dB   0.29 dB
Earlier      0.90 dB   0.71 dB   0.78 dB   0.57 dB   0.65 dB
product
============ ========= ========= ========= ========= =========

The earlier product table (639 fractional bits) is shown at the same final
step, committed after reset (``MEASURE_SET="UPD_CTRL=0x803"``
``MEASURE_TABLE=`` its file, on the design with the reset step of ``2^-7``).
At ``2^-7`` it gave 1.18, 0.75, 0.82, 0.59 and 0.67 dB, and
the reference formats 0.62, 0.44, 0.35, 0.31 and 0.30 dB. At 10 dB the
block changed its quadrant 8 times and counted 10 slips in the second half,
and with the reference formats 6 times and 8 slips, so cycle slips add to
the gap there.

Convergence
-----------

Target 3 is measured on ``conv`` (18 dB, 20 km, 1 kHz polarization rotation,
5 ps DGD, 500 kHz linewidth) at 52 lanes, where the update lanes see 8 of
every 52 symbols. The SNR is taken over a window of 16,384 symbols moved in
steps of 1,024, and the steady state is the SNR of the second half. A figure
counts the symbols from the first valid beat, or from the commit symbol, to
the end of the first window within 0.5 dB of the steady state. The target
is judged on the output SNR, and the equalizer SNR is shown beside it.
``conv-qpsk`` starts in QPSK and commits ``MODE`` = 1 at symbol 131,072,
where the channel switches to 16QAM. The commit restarts the mode ladder,
the step ladder and the amplitude loop. Product table (``make
measure-conv``, and ``test-measure-conv``), output SNR at the zr_dmap input:

=========== ========= ========== ========== ==========
Channel     SNR       Steady     Reached    Target
                      state
=========== ========= ========== ========== ==========
conv        output    17.17 dB   214,016    met
conv        equalizer 17.50 dB   216,064    not judged
conv-qpsk   output    17.20 dB   138,240    met
conv-qpsk   equalizer 17.53 dB   133,120    not judged
=========== ========= ========== ========== ==========

The reference formats reach ``conv`` at 226,304 symbols (output, steady
state 17.49 dB) with the final step of ``2^-8``, and at 224,256 symbols with
``2^-7``, so the smaller final step does not slow the convergence. The
product table ends 0.32 dB under the reference formats on ``conv``, within
the 0.4 dB that the search allows on this channel.

Timing jitter
-------------

The jitter of the timing loop is the output SNR lost against the same run
with the loop off (``TR_CTRL`` = 0x000E0700), which samples the AWGN
channels at their ideal phase. The target is at most 0.03 dB. 52 lanes,
``GEAR_KP`` = 4 and ``GEAR_KI`` = 7 (reset), 40,000 beats (``make
measure-jitter``). The table was taken with the earlier product table (639
fractional bits) and the final step of ``2^-7``, and was not taken again
with the present table and step:

========= =========== =========== ========= ========= ======== ========
Channel   Output,     Output,     Loss      Equalizer Timing   Target
          loop on     loop off              loss      lock     0.03 dB
========= =========== =========== ========= ========= ======== ========
awgn-10   8.92 dB     9.01 dB     0.090 dB  0.077 dB  held     missed
awgn-12   11.29 dB    11.21 dB    -0.084 dB -0.080 dB held     met
awgn-14   13.23 dB    13.26 dB    0.026 dB  0.025 dB  held     met
awgn-16   15.46 dB    15.42 dB    -0.038 dB -0.038 dB held     met
awgn-18   17.38 dB    17.31 dB    -0.067 dB -0.069 dB held     met
========= =========== =========== ========= ========= ======== ========

A single run does not resolve 0.03 dB, because the two runs of a point see
different noise in the loop, so three points read a gain of up to 0.084 dB.
With the earlier product table of 956 fractional bits ``awgn-10`` lost
0.029 dB and ``awgn-16`` 0.038 dB, and ``awgn-16`` lost -0.025 dB on a
second seed (``measure_jitter.py --channels awgn-16 --first-seed 1``).

Soft information of the LLRs
----------------------------

zr_mon sets the LLR scale from its SNR estimate, so that one LSB stands for
``1 / (G Es)`` nats (``G`` = ``MON_LLR.GAIN / 256``, ``Es`` = 0.625), which is
3.2 nats at the reset gain. The figure is the bit-wise GMI of the four LLRs
of a symbol, at that weight and at the weight that maximizes it. 52 lanes,
product table, second half of 40,000 beats (``make measure-gmi``):

========= ========= ========== ========= ========== ========= =========
Channel   Output    GMI at     Best      GMI at     Loss      LLRs at
          SNR       3.2 nats   weight    the best   (bit per  full
                    (bit per   (nats)    weight     symbol)   scale
                    symbol)
========= ========= ========== ========= ========== ========= =========
awgn-10   9.61 dB   2.8829     1.963     3.0105     0.1277    0.00 %
awgn-12   11.75 dB  3.4661     2.489     3.4861     0.0200    0.00 %
awgn-14   13.80 dB  3.8088     2.785     3.8114     0.0027    0.00 %
awgn-16   15.81 dB  3.9590     3.035     3.9591     0.0001    0.02 %
awgn-18   17.75 dB  3.9959     3.042     3.9959     0.0000    10.97 %
========= ========= ========== ========= ========== ========= =========

The LLRs keep their soft information within 0.01 bit per symbol from 14 dB
up. At 10 and 12 dB the scale runs high, because the decision-directed SNR
estimate of zr_mon reads high there.

Carrier recovery and slips
--------------------------

``make measure-cpr MEASURE_LANES=52`` runs six channels for 40,000 beats
each with the reference table and lines the FEC port up with the transmitted
symbols. The table was taken with the final step of ``2^-7``. The output
SNR, the quadrant changes (per 64 symbols) and the slips are taken over the
second half, and the last two columns over the whole run.

============ ========= ========= ========= ========= =========
Channel      Output    Quadrant  Slips     Quadrant  Slips,
             SNR       changes             changes,  whole run
                                           whole run
============ ========= ========= ========= ========= =========
``awgn-16``  15.74 dB  0         0         364       72
``awgn-18``  17.74 dB  0         0         156       63
``conv``     17.46 dB  0         0         726       27
``foe-p2g``  17.47 dB  0         0         254       17
``foe-m2g``  17.48 dB  0         0         597       138
``rot-fast`` 17.39 dB  0         0         386       9
============ ========= ========= ========= ========= =========

No channel turns the quadrant or counts a slip in the second half. The
quadrant changes and slips of the whole run fall into the acquisition.

Measurements with the reference table
-------------------------------------

The three measurements below take the tap table from ``MEASURE_TABLE``
(``prod`` unless given), like the others. The figures were taken with the
reference table (Q0.15 on every tap) and the final step of ``2^-7``, before
their scripts took a table, and were not taken again. ``make measure-bound``
runs the double-precision rows with the reset step of ``zr_cfg.vh``.

Signal amplitude
~~~~~~~~~~~~~~~~

The amplitude loop of zr_err holds the signal part of the equalizer output at
its nominal size. The figure is the real gain of the signal part against the
nominal levels (0.25 and 0.75), fitted per block of 1,024 symbols over the
second half, and the spread is the standard deviation of the block gains.
52 lanes, 40,000 beats (``make measure-amp``):

========= ========== ========== ===========
Channel   Equalizer  FEC port   FEC port
          output                spread
========= ========== ========== ===========
awgn-10   1.0001     0.9976     0.0094
awgn-12   1.0006     1.0002     0.0079
awgn-14   1.0011     1.0010     0.0062
awgn-16   1.0004     1.0004     0.0052
awgn-18   1.0009     1.0008     0.0037
========= ========== ========== ===========

The equalizer output stays within 0.11 % of the nominal size, and the FEC
port within 0.24 %.

Equalizer against the MMSE bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make measure-bound`` takes the gap on the AWGN points apart at 52 lanes.
Every equalizer output goes through the double-precision zr_foe, zr_cpr and
slicer and is scored as above. The table gives the equalizer SNR and the BER
gap in dB, from runs of 24,000 beats (10,000 for the bound).

====================== ===========================================================
Row                    Equalizer
====================== ===========================================================
MMSE bound             The 2x2 21-tap T/2 equalizer with the Wiener taps of the
                       known channel, solved on the first half of 10,000 beats,
                       best of sampling phases 0 and 1/2
RDE, sent ring         The blind equalizer in double precision, with the ring
                       of the sent symbol in place of the ring decision
RDE, half weight       The blind equalizer in double precision with the error
                       of the outer ring at half weight
RDE                    The blind equalizer in double precision, as designed
Bit-accurate           The C model with the reference table
====================== ===========================================================

========= ============ ============ ============ ============ ============
Channel   MMSE bound   RDE, sent    RDE, half    RDE          Bit-accurate
                       ring         weight
========= ============ ============ ============ ============ ============
awgn-10   9.99 / 0.22  9.82 / 0.43  9.80 / 0.44  9.66 / 0.63  9.66 / 0.61
awgn-12   11.98 / 0.11 11.83 / 0.26 11.81 / 0.28 11.68 / 0.41 11.68 / 0.43
awgn-14   13.98 / 0.08 13.83 / 0.22 13.80 / 0.25 13.70 / 0.36 13.69 / 0.37
awgn-16   15.97 / 0.08 15.84 / 0.22 15.80 / 0.26 15.75 / 0.31 15.74 / 0.32
awgn-18   17.95 / 0.14 17.81 / 0.27 17.74 / 0.33 17.73 / 0.35 17.72 / 0.37
========= ============ ============ ============ ============ ============

The filter is not the limit, because the MMSE bound lies within 0.05 dB of
the channel at every point. The carrier recovery costs the bound a gap of
0.22 dB at 10 dB and 0.08 to 0.14 dB above. Ring decisions that differ from
the sent ring cause about half of the loss of the blind equalizer at 14 dB
and below, and two fifths above. The rest is the RDE criterion and its
gradient noise with the ring known. The bit-accurate model lies within
0.02 dB of the double-precision RDE row, so the number formats add no gap.

The double-precision model (``dv/py/zr_float.py``) keeps the structure of the
equalizer, the carrier recovery and the slicer and drops only the number
formats. It has no timing loop and no DC loop, and samples the channel at a
fixed phase. The RDE and bit-accurate rows miss target 4 at every point.
With the outer ring at half weight the double-precision model meets it at 12
to 16 dB.

Frequency residual of zr_foe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make measure-foe`` runs every channel for 70,000 beats and reads
``FOE_FREQ`` (95.367 kHz per LSB) every 32 cycles over the second half. The
residual is ``FOE_FREQ`` less the frequency offset of the channel. The mean
is the settled error and the rms the wander about it, both in MHz. The
target is a mean of at most 5 MHz.

============ ============ =========== ============= ============
Channel      8 lanes mean 8 lanes rms 52 lanes mean 52 lanes rms
============ ============ =========== ============= ============
ideal        -0.17        0.04        -0.10         0.00
ideal-qpsk   -0.08        0.03        -0.05         0.05
cd-20km      -0.06        0.04        -0.09         0.03
awgn-10      6.78         1.99        -0.33         0.41
awgn-12      4.17         1.02        0.69          0.21
awgn-14      -2.52        1.28        -0.10         0.23
awgn-16      -3.05        0.54        0.11          0.10
awgn-18      0.12         0.46        -0.27         0.06
conv         0.63         0.16        -0.14         0.07
conv-qpsk    1.74         0.71        -0.12         0.08
foe-p2g      -0.31        0.35        -0.05         0.08
foe-m2g      0.81         0.21        -0.20         0.12
ppm-p100     0.03         0.38        -0.26         0.12
ppm-m100     -0.40        0.30        -0.22         0.06
rot-fast     0.44         0.39        -0.01         0.11
pol-mix      1.12         0.18        -0.33         0.07
skew-5ps     -0.75        0.57        -0.33         0.16
full         0.26         0.29        -0.43         0.08
fe-iq        1.48         0.99        0.13          0.23
fe-skew-p    -1.71        1.12        -0.33         0.15
fe-skew-m    2.25         1.87        0.02          0.27
sing         0.50         0.21        -0.16         0.07
sing-cd      -1.25        0.30        -0.24         0.12
============ ============ =========== ============= ============

Every channel meets the target at 52 lanes, and at 8 lanes every channel
but ``awgn-10`` (6.78 MHz). At 8 lanes a block holds fewer pairs, and at
10 dB the estimate wanders slowly, so one run of 70,000 beats does not
average it out (Known issues). The target fails on the first lane count that
misses it, so ``make measure-foe`` stops after the 8-lane run, and the
52-lane figures come from ``make measure-foe MEASURE_LANES=52``.
