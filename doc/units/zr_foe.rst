zr_foe: frequency offset
========================

zr_foe removes the frequency offset between the transmitter laser and the
local oscillator. A fourth-power estimator measures the phase step per symbol
on the equalizer outputs, a pipelined CORDIC turns the block sum into an
angle, and the smoothed step drives a numerically controlled oscillator (NCO).
Both polarizations are derotated by the same NCO phase because they share the
local oscillator. The estimator is feedforward. It works on the beats as they
arrive on ``mimo_*``, before derotation, so the NCO does not feed back into
the estimate.

The capture range is plus or minus 1/8 turn per symbol, which is plus or
minus 3.125 GHz at 25 GBd and covers the plus or minus 2 GHz of the product.
The data path latency is ``ZR_LAT_FOE`` = 6 cycles.

In this chapter ``L`` is the lane count, ``a`` and ``b`` are the real and
imaginary parts of a sample as 12-bit integers (Q2.9, value ``a / 512``),
``>>>`` is an arithmetic shift right, and ``sat_N(v)`` clamps ``v`` to the
range of an ``N``-bit two's complement number.

Ports
-----

============== ====== ============ ==============================================
Port           Dir    Width        Function
============== ====== ============ ==============================================
clk            in     1            DSP clock
rst_n          in     1            Asynchronous reset, active low
mimo_xi        in     L x 12       Equalizer output X real, lane ``j`` at ``[12j +: 12]``, Q2.9
mimo_xq        in     L x 12       Equalizer output X imaginary
mimo_yi        in     L x 12       Equalizer output Y real
mimo_yq        in     L x 12       Equalizer output Y imaginary
mimo_sb        in     ZR_SB_W      Beat sideband
err_sb         in     ZR_SB_W      Sideband of the beat on ``err_*``
err_rde        in     1            Mode of the beat on ``err_*``, 1 for RDE
csr_foe_en     in     1            Estimator enable
csr_foe_avg    in     4            Block length, ``2^avg`` valid beats
csr_foe_alpha  in     4            Smoothing factor, ``2^-alpha``
csr_fmt        in     1            Modulation format (0 QPSK, 1 16QAM)
foe_xi         out    L x 12       Derotated X real, Q2.9
foe_xq         out    L x 12       Derotated X imaginary
foe_yi         out    L x 12       Derotated Y real
foe_yq         out    L x 12       Derotated Y imaginary
foe_sb         out    ZR_SB_W      ``mimo_sb`` of the same beat
foe_freq       out    16           Smoothed step per symbol, two's complement, 2^-18 turn
============== ====== ============ ==============================================

One LSB of ``foe_freq`` is 2^-18 turn per symbol, which is 95.367 kHz at
25 GBd. A positive value means that the received phase advances from symbol to
symbol.

Settings
--------

============= ================ ======== ==========================================
Setting       Reset value      Switches Effect
============= ================ ======== ==========================================
csr_foe_en    ZR_RST_FOE_EN    beat     0 holds the smoothed step, the NCO runs on
csr_foe_avg   ZR_RST_FOE_AVG   beat     Block length of ``2^avg`` valid beats
csr_foe_alpha ZR_RST_FOE_ALPHA beat     Weight ``2^-alpha`` of a new estimate
csr_fmt       ZR_RST_FMT       lane     Ring selection of the estimator, per symbol
============= ================ ======== ==========================================

``csr_fmt`` is a symbol setting. zr_foe keeps its own active copy and switches
it per lane on the beat on ``mimo_*`` that carries ``cmt``, as zr_cpr does:
lanes ``j >= off`` of that beat use the value on ``csr_fmt``, and the active
copy is loaded from it for every later beat.

The other three are estimator settings. zr_foe keeps its own active copy and loads
all three from ``csr_*`` at the first beat that begins at or after the
sample-domain switch point. That is the beat on ``mimo_*`` that carries
``scmt`` when its ``soff`` is 0, and otherwise the beat in the following
cycle. The beat that loads the settings also starts a new block, and the
partial block before it is discarded, so no block mixes settings. This
happens on every commit, whether or not the three values change.

Estimator
---------

The estimator has two pair sets. The coarse set pairs every lane with its
neighbour, ``(i, i + 1)`` for ``i = 0`` to ``L - 2``, on both polarizations.
That is ``2 (L - 1)`` pairs per beat (102 at 52 lanes, 14 at 8 lanes), and it
captures the full range. The fine set pairs lanes ``K`` apart,
``(i, i + K)`` for ``i = 0`` to ``L - K - 1``, with ``K`` = 4 (``K`` = 2 in a
4-lane build). That is ``2 (L - K)`` pairs per beat (96 at 52 lanes, 8 at 8
lanes). The angle of a fine pair is ``K`` times the step while its noise stays
that of a coarse pair, so a fine block has about a third of the spread of a
coarse block at 8 lanes. The fine angle is ambiguous modulo ``1 / (4K)`` turn
per symbol (plus or minus 781 MHz at ``K`` = 4), and the smoothing resolves it
against ``F``. No pair straddles two beats, so the estimator keeps no history
from one beat to the next.

The coarse set is active after reset, a reacquisition and a regear beat, and
these beats themselves use it. The update that raises the gear ``g`` to 3 (the
seventh update after the restart) makes the fine set active. The first beat
that uses it is the beat on ``mimo_*`` in the cycle in which ``F`` first shows
that update. A block takes the set of its first beat. A valid beat of the other
set drops the partial block and starts a new one, so the switch costs at most
one partial block.

A 16QAM symbol whose power ``a*a + b*b`` lies from 98,304 up to but not
including 229,376 (0.375 to 0.875, the middle ring) is left out, together
with both pairs it belongs to, which then add 0 to ``S``. The inner and outer
rings of 16QAM lie on the diagonals, so their fourth power is free of
self-noise, while the middle ring carries most of it. The ring test uses
the symbol's own format, so a QPSK symbol is never left out.

Every step rounds half up by adding half an LSB before the shift, and then
saturates. With ``(p, q)`` the square of a sample and ``(A, B)``, ``(C, D)``
the fourth powers of lanes ``i + 1`` and ``i``:

====== ================================================ ===================
Value  Integer operation                                Format
====== ================================================ ===================
z^2    ``p = sat_16((a*a - b*b + 32) >>> 6)``           16 bits, Q3.12
       ``q = sat_16((2*a*b + 32) >>> 6)``
z^4    ``A = sat_16((p*p - q*q + 2048) >>> 12)``        16 bits, Q3.12
       ``B = sat_16((2*p*q + 2048) >>> 12)``
w      ``wr = sat_20((A*C + B*D + 512) >>> 10)``        20 bits, Q5.14
       ``wi = sat_20((B*C - A*D + 512) >>> 10)``
S      sum of ``w`` over the pairs that are kept        27 bits, exact
G      sum of ``S`` over the block                      42 bits, exact
====== ================================================ ===================

``w`` is ``z^4[i + 1] * conj(z^4[i])`` (``z^4[i + K] * conj(z^4[i])`` in the
fine set), whose angle is four times the phase step per symbol (``4K`` times).

A block is ``2^avg`` valid beats. The block counter starts at reset, at a
reacquisition and at every settings load, and a beat whose ``vld`` bit is 0
neither counts nor adds to ``G``. When a block is complete its sum is averaged
with ``x = G_re >>> avg`` and ``y = G_im >>> avg``. Both fit in 27 bits.

CORDIC
------

The angle of ``(x, y)`` comes from a vectoring CORDIC with 16 iterations and
an angle register ``Z`` of 20 bits in units of 2^-20 turn, which wraps modulo
one turn. ``X`` and ``Y`` are 33-bit two's complement and never overflow.

1. Scale by 16 and fold into the right half plane. When ``x >= 0``:
   ``X = 16x``, ``Y = 16y``, ``Z = 0``. When ``x < 0``: ``X = -16x``,
   ``Y = -16y``, ``Z = 2^19``.
2. For ``i = 0`` to 15: when ``Y >= 0``, ``X' = X + (Y >>> i)``,
   ``Y' = Y - (X >>> i)`` and ``Z' = Z + T[i]``. When ``Y < 0``,
   ``X' = X - (Y >>> i)``, ``Y' = Y + (X >>> i)`` and ``Z' = Z - T[i]``.
3. Round to 16 bits: ``theta = ((Z + 8) mod 2^20) >> 4``, read as a 16-bit
   two's complement angle in units of 2^-16 turn.

The table is ``T[i] = floor(2^20 * atan(2^-i) / (2 pi) + 0.5)``, evaluated in
double precision:

===== ====== ===== ====== ===== ====== ===== ======
i     T[i]   i     T[i]   i     T[i]   i     T[i]
===== ====== ===== ====== ===== ====== ===== ======
0     131072 4     10417  8     652    12    41
1     77376  5     5213   9     326    13    20
2     40884  6     2607   10    163    14    10
3     20753  7     1304   11    81     15    5
===== ====== ===== ====== ===== ====== ===== ======

For an input of magnitude ``sqrt(x^2 + y^2) >= 4096``, ``theta`` is within 2
LSB (2^-16 turn) of ``atan2(y, x) / (2 pi)``, modulo one turn. The CORDIC unit
test checks this bound over the full circle.

Smoothing
---------

The angle ``theta`` of a coarse block in units of 2^-16 turn is four times
the step per symbol, so the same integer is the step in units of 2^-18 turn.
The smoothed step ``F`` is a 32-bit two's complement register in units of
2^-34 turn per symbol, so its full range is the same half turn either way as
``theta``. At the end of each coarse block whose ``foe_en`` is 1:

.. code-block:: text

   a  = min(alpha, g)
   D  = ((theta << 16) - F) mod 2^32, read as two's complement
   F' = (F + (D >>> a)) mod 2^32, read as two's complement

The difference ``D`` is taken around the circle, so a block angle on the far
side of half a turn pulls ``F`` the short way, and ``F`` wraps like the angle
itself instead of saturating. With ``a`` = 0, ``F'`` is ``theta << 16``.
``alpha`` and ``foe_en`` are those of the block, that is, the active copy
when its first beat arrived. ``foe_freq`` shows ``F >>> 16``.

A fine block measures ``K`` times the step, so its angle is compared with
``K F`` and the difference is divided by ``K``. With ``k = log2(K)``:

.. code-block:: text

   D  = ((theta << 16) - (F << k)) mod 2^32, read as two's complement
   F' = (F + (D >>> (a + k))) mod 2^32, read as two's complement

A fine block thus pulls ``F`` by at most ``1 / (8K)`` turn per symbol (781
MHz at ``K`` = 4). The seven coarse updates before the switch bring ``F`` to
within about 30 MHz at 8 lanes and 18 dB, well inside that range.

The gear ``g`` shortens the smoothing after a restart. It is 0 after reset,
after a reacquisition and after a regear beat (see below), and it counts the
updates that follow. Update
``n`` (0, 1, 2, and so on) uses ``g = floor(log2(n + 1))``, up to 15, so the
weights of the first updates are 1, 1/2, 1/2, 1/4 (four times), 1/8 (eight
times), and so on until ``g`` reaches ``alpha``. Over those first updates
``F`` is close to the plain mean of the block angles, and it settles in about
``2^alpha`` blocks instead of several time constants. A block with
``foe_en`` at 0 neither updates ``F`` nor advances the gear. A commit does
not restart the gear, except one that turns ``foe_en`` from 0 to 1. Its load
beat acts as a regear beat (see below), because the offset may have moved by
more than the 781 MHz that the fine pairs can resolve during the hold.

Regear at the switch to RDE
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the equalizer acquires in CMA, its output is not yet a clean
constellation, and the first blocks give angles far from the offset (a
block of the first 256 cycles can be off by 20,000 LSB). Once the fine set
is active, such blocks can also pull ``F`` onto an alias of the fine angle.
zr_foe therefore restarts the gear whenever the mode ladder of zr_err
reaches RDE after a CMA beat: after reset, a reacquisition, a preload
commit, a format change or a Y reinit. It watches ``err_sb`` and
``err_rde``, which belong to the beat on ``err_*``, and keeps an armed
flag:

* Reset sets the flag.
* Every beat on ``err_*`` with ``vld`` at 1 sets the flag when its
  ``err_rde`` is 0 and clears it when it is 1.

The beat on ``mimo_*`` in a cycle in which the flag is set and ``err_*``
shows ``vld`` and ``err_rde`` at 1 without ``reacq`` is a regear beat,
unless a beat with ``reacq`` was on ``mimo_*`` in one of the 4 cycles
before. Such a reacquisition has overtaken the RDE beat, which belongs to
the acquisition before it. A regear beat does the following:

* The block in progress is dropped, and the regear beat starts a new block.
  When its ``vld`` is 0, the next valid beat is the first of that block.
* Every block or CORDIC result still in flight is dropped, including one
  that would change ``F`` at the end of this cycle.
* The gear restarts at 0 and the coarse set is active again, so the first
  update after the regear beat sets ``F`` to the angle of its block, and the
  updates after it form a plain mean again.
* ``F``, ``P`` and the settings are kept, so the NCO derotates with the held
  step until that first update.

A commit that moves ``ERR_CMA_BEATS`` across the ladder count switches the
mode without a ladder restart, and the first RDE beat after it regears like
any other. With ``ERR_CMA_BEATS`` = 0 the reacquisition beat itself is
RDE, it clears the flag, and the reacquisition alone restarts the gear.
After reset with ``ERR_CMA_BEATS`` = 0, the first valid beat on ``err_*``
regears, which drops the first beats of the first block.

The regear beat is on ``mimo_*`` ``ZR_LAT_ERR`` (5) cycles after the first
RDE beat, and zr_mimo filters with taps that RDE has updated about 10 cycles
after that. The first block after the regear thus holds up to 10 beats from
the end of the CMA period, when the equalizer is close to its RDE solution.

NCO and derotation
------------------

The NCO keeps a 24-bit base phase ``P`` in units of 2^-24 turn, which wraps
modulo one turn. Its step is ``s = F >>> 10`` (22 bits, 2^-24 turn per
symbol). For the beat on ``mimo_*`` in cycle ``c``, with ``P`` and ``F`` as
they stand in that cycle, lane ``j`` of both polarizations gets the phase

.. code-block:: text

   phi_j = (P + j * s) mod 2^24
   k_j   = ((phi_j + 2^13) mod 2^24) >> 14          (10 bits)

and when that beat is valid, ``P' = (P + L * s) mod 2^24``. A beat with
``vld`` low leaves ``P`` unchanged. The phase is therefore continuous across
beats, and a new step takes effect between the last lane of one beat and the
first lane of the next.

The sine and cosine come from a table of the first quadrant. With
``u = k_j mod 256`` and the quadrant ``k_j >> 8``:

.. code-block:: text

   Tc[u] = floor(16384 * cos(2 pi u / 1024) + 0.5)      u = 0 .. 255
   Ts[u] = floor(16384 * sin(2 pi u / 1024) + 0.5)

====================== ============ ============
Quadrant ``k_j >> 8``  cos          sin
====================== ============ ============
0                      ``Tc[u]``    ``Ts[u]``
1                      ``-Ts[u]``   ``Tc[u]``
2                      ``-Tc[u]``   ``-Ts[u]``
3                      ``Ts[u]``    ``-Tc[u]``
====================== ============ ============

The values are 16-bit two's complement in Q1.14 (16384 is 1.0). The script
``rtl/foe/gen_sincos.py`` writes the table module from the same formula, and
no entry lies within 10^-4 of a rounding tie. Each sample is then multiplied
by ``cos - j sin``:

.. code-block:: text

   out_re = sat_12((a * cos + b * sin + 2^13) >>> 14)
   out_im = sat_12((b * cos - a * sin + 2^13) >>> 14)

This derotation, the table and its quadrant map are shared with zr_cpr.

Timing
------

Cycle 0 is the cycle in which a beat is on ``mimo_*``.

===== ===============================================================
Cycle Event
===== ===============================================================
0     NCO phases of the beat computed from ``P`` and ``F`` of cycle 0,
      and ``P`` advances at the end of the cycle
6     Derotated beat on ``foe_*`` and its sideband on ``foe_sb``
12    Beat included in the block sum ``G``
32    ``F`` and ``foe_freq`` show the update of a block whose last
      beat was on ``mimo_*`` in cycle 0
===== ===============================================================

The first beat derotated with a new step is therefore the beat on ``mimo_*``
32 cycles after the last beat of its block. With ``avg`` = 0 a new estimate
arrives in every cycle.

Reset and reacquisition
-----------------------

Reset clears ``F``, ``P`` and the gear, selects the coarse pairs, sets the
armed flag of the regear, empties the estimator and CORDIC pipeline, starts a
new block and loads the active settings with their reset values.

A beat on ``mimo_*`` that carries ``reacq`` does the same, except for the
settings. That beat is derotated with phase 0 on every lane. ``F`` and ``P``
read 0 from the next cycle, every block or CORDIC result still in flight is
dropped, the gear restarts at 0 with the coarse pairs, and the reacquisition
beat, when valid, is the first beat of a new block. Until that block
completes, the NCO runs with step 0.

With ``foe_en`` at 0, completed blocks leave ``F`` unchanged and the NCO keeps
derotating with the held step. If you want no derotation at all, clear
``foe_en`` and request a reacquisition, which sets the step to 0 and keeps it
there.

Data of beats with ``vld`` low on ``foe_*`` is undefined.

Accuracy
--------

On clean QPSK the fourth power removes the modulation, and a block estimate
agrees with a double-precision evaluation of the same sum to within 1 LSB of
``foe_freq``. 16QAM leaves self-noise in the fourth power, and noise adds to
it. At 18 dB and 52 lanes a block of 32 beats (the reset ``avg``) gives a
block angle with a standard deviation of about 2,000 LSB when only the pairs
``(4i, 4i + 1)`` are used, in the C model and in a double-precision
simulation alike. Pairing every lane with its neighbour quarters the number
of beats needed for the same spread. The back-end model
(``make back-measure-foe``, 16QAM at 18 dB with 500 kHz of linewidth, reset
settings) gives:

======= ========= ============== ============== ============ =================
Lanes   Offset    Within 20 MHz  ``foe_freq``   Output SNR   Quadrant changes
                  from beat      rms (LSB)      (dB)
======= ========= ============== ============== ============ =================
52      +2 GHz    62             2.4            17.70        0
52      -2 GHz    254            7.4            17.70        0
8       +2 GHz    989            18.3           17.69        0
8       -2 GHz    861            4.7            17.68        0
======= ========= ============== ============== ============ =================

The rms is taken over the last two thirds of a run of 8,000 beats at 52
lanes and 30,000 beats at 8 lanes. With the coarse pairs alone it was 13.7
and 12.4 LSB at 52 lanes and 24.0 and 27.0 LSB at 8 lanes, and the 8-lane
runs came within 20 MHz from beat 1,435 and 539.

The spread grows quickly as the SNR falls. Without the middle ring, a block
angle of 16QAM over every pair at 52 lanes has a standard deviation of 170,
61 and 27 MHz at 10, 14 and 18 dB in double precision (400 blocks of 32
beats of ideal 16QAM with AWGN, with the middle ring 190 MHz at 10 dB and
70 MHz at 18 dB). A residual ramp of the smoothed step turns the carrier
phase inside the 100-symbol window of zr_cpr, and in the double-precision
model a constant residual of 25 MHz raised the quadrant changes of the phase
search at 10 dB from 43 to 154 per million symbols. The reset ``alpha`` is
therefore 10, where ``alpha`` = 6 let the step wander by 20 to 30 MHz at
10 dB. Because of the gear, a larger ``alpha`` does not slow the
acquisition, since the first ``2^alpha`` updates form a plain mean. It only
lengthens the time constant of the settled loop to 1,024 blocks (about 68
microseconds at the reset ``avg``), which a laser drift of a few MHz per
millisecond does not approach. If you need a steadier estimate still, raise
``csr_foe_avg`` or ``csr_foe_alpha``. These double-precision figures come
from scripts over ``dv/py/zr_float.py`` with no make target.

The fine pairs cut the spread of a block angle at 8 lanes to about a third.
On the equalizer output of the bit-accurate model (second half of 70,000
beats, blocks of 32 beats, double-precision estimator, no make target) the
standard deviation of a block was:

============ ============= ===========
Channel      Coarse pairs  Fine pairs
============ ============= ===========
awgn-18      84.0 MHz      30.8 MHz
conv         80.9 MHz      31.3 MHz
fe-skew-p    248.2 MHz     81.3 MHz
============ ============= ===========

Lags from 3 to 6 gave 30 to 35 MHz on ``awgn-18``, and ``K`` = 4 is the
shortest lag within that range. On ``fe-skew-p`` without its skew
correction the equalizer output is poor, and both sets are three times as
noisy as on ``conv``.

Unit tests
----------

================= ============================================== =====================
Target            Checks                                         Result
================= ============================================== =====================
test-foe-cordic   60,031 vectors over the full circle against    Bit-exact, worst
                  the integer CORDIC above and against atan2     error 1 LSB
test-foe-l4/l8    QPSK acquisition at +2, -2 and 0 GHz with the  Within 1 LSB
                  reset settings                                 (50 kHz)
test-foe-l4/l8    NCO phase steps inside and across beats        Same spread (0.0012
                                                                 turn) in both
test-foe-l4/l8    Block estimates of QPSK and 16QAM against the  Within 1 LSB
                  double-precision estimator with the same ring
                  selection
test-foe-l4/l8    Hold at ``foe_en`` = 0, resume, reacquisition  First new step one
                                                                 block + 31 cycles
                                                                 after reacq
test-foe-l4/l8    Regear: 120 beats of noise, then clean QPSK at Within 1 LSB after
                  1 GHz, RDE after 300 beats, then a ladder      40 blocks, no move
                  restart without reacquisition, then a          at the second RDE
                  reacquisition                                  switch
test-foe-l4/l8    6,000 beats with commits, reacquisitions,      Bit-exact
                  gaps and a mode ladder on ``err_*`` against a
                  reference of this chapter
================= ============================================== =====================
