zr_fe front end
===============

zr_fe takes the four ADC lanes, converts every 8-bit sample to Q2.9 and
corrects the front end's imperfections in four steps:

#. DC removal per lane with a slow adaptive loop.
#. A committed gain per lane, with every saturated sample counted.
#. A fractional skew per polarization: a 4-tap interpolating filter delays
   I or Q by a committed fraction of a sample, in either direction.
#. Gram-Schmidt orthogonalization per polarization: Q is made orthogonal to
   I and both are normalized to a committed power, with coefficients that
   adapt once per block of beats.

It also measures the power of every beat, after DC removal, for the
loss-of-signal detector. The output is Q2.9 and the latency is
``ZR_LAT_FE`` = 9 cycles. Around a commit of a sample-domain setting, a
narrow dual path computes 32 samples per lane a second time under the new
settings (see Dual path).

Ports
-----

============= ==== ================ ==========================================
Port          Dir  Width            Function
============= ==== ================ ==========================================
clk           in   1                Clock
rst_n         in   1                Asynchronous reset, active low
adc_xi        in   2L x 8           ADC lane XI, sample ``s`` at ``[8s +: 8]``
adc_xq        in   2L x 8           ADC lane XQ
adc_yi        in   2L x 8           ADC lane YI
adc_yq        in   2L x 8           ADC lane YQ
csr_sb        in   ``ZR_SB_W``      Sideband of the beat on ``adc_*``
csr_dc_en     in   1                Shadow value of the DC subtraction enable
csr_dc_shift  in   4                Shadow value of the DC loop shift
csr_gs_en     in   1                Gram-Schmidt output enable
csr_gs_frz    in   1                Gram-Schmidt coefficient freeze
csr_gs_blk    in   4                Block length, ``2^blk`` beats
csr_gs_step   in   4                Step shift of the coefficient update
csr_gs_pwr    in   12               Target power per component, LSB 2^-10
csr_gain_xi   in   16               Gain of lane XI, unsigned Q2.14
csr_gain_xq   in   16               Gain of lane XQ
csr_gain_yi   in   16               Gain of lane YI
csr_gain_yq   in   16               Gain of lane YQ
csr_skew_x    in   7                Skew of X, signed, LSB 1/64 sample
csr_skew_y    in   7                Skew of Y
fe_xi         out  2L x 12          Samples XI in Q2.9, ``[12s +: 12]``
fe_xq         out  2L x 12          Samples XQ
fe_yi         out  2L x 12          Samples YI
fe_yq         out  2L x 12          Samples YQ
fe_sb         out  ``ZR_SB_W``      Sideband of the beat on ``fe_*``
fe_pow        out  24               Power of the beat on ``fe_*``
fe_sat        out  9                Saturated gain samples of that beat
fe_dual_xi    out  32 x 12          Dual-path samples XI, slot ``c`` at
                                    ``[12c +: 12]``
fe_dual_xq    out  32 x 12          Dual-path samples XQ
fe_dual_yi    out  32 x 12          Dual-path samples YI
fe_dual_yq    out  32 x 12          Dual-path samples YQ
============= ==== ================ ==========================================

Beat ``n`` below is the beat on ``adc_*`` in cycle ``n``. It appears on
``fe_*``, ``fe_sb``, ``fe_pow`` and ``fe_sat`` in cycle ``n + 9``.

Arithmetic
----------

All values are integers in the units given. Rounding is half up (add half an
LSB, then shift right arithmetically) and saturation clamps to the range of
the stated width.

================ ======= ============ =========================================
Quantity         Width   LSB          Definition
================ ======= ============ =========================================
``x``            12 s    2^-9         ``8 * a`` for ADC sample ``a``
``R``            12 s    2^-9         DC estimate in use, per lane
``d``            13 s    2^-9         ``x - R``, not saturated
``y``            12 s    2^-9         Output sample, see below
``E``            exact   2^-9         Sum of ``d`` over the ``2L`` samples of
                                      the lane in the beat
``inc``          exact   2^-31        ``E * 2^(15 - shift)``
``A``            34 s    2^-31        DC accumulator, per lane
================ ======= ============ =========================================

The DC-free sample is ``y = sat12(d)`` when the DC enable of that sample is
1, and ``y = x`` when it is 0. ``x`` lies in -1024 to 1016, so only the
subtraction can saturate.

The loop updates each lane's accumulator with the sum of the errors of a
whole beat:

* ``A`` takes ``sat34(A + inc)`` for a beat whose ``vld`` is 1 and holds for a
  beat whose ``vld`` is 0. The sum ``A + inc`` is formed exactly before the
  saturation.
* ``R`` is ``sat12((A + 2^21) >>> 22)``, the accumulator rounded to the
  sample LSB.

Each valid sample therefore moves the estimate by ``2^-(shift + 7)`` of its
own error, and the time constant is ``2^(shift + 7)`` samples whatever the
lane count. The estimate keeps running when the subtraction is disabled, so
that you can enable it later without a new acquisition.

Loop timing
-----------

The accumulator ``A`` adds ``inc`` of beat ``n`` at the end of cycle
``n + 5``, and ``R`` is registered from ``A`` one cycle later. Beat ``n``
therefore uses the estimate built from beats ``n - 6`` and earlier:

``A(t + 1) = vld(t - 5) ? sat34(A(t) + inc(t - 5)) : A(t)``

``R(t + 1) = sat12((A(t) + 2^21) >>> 22)``

and beat ``n`` is computed with ``R(n + 1)``. Here ``A(t)`` and ``R(t)`` are
the register values in cycle ``t``, and ``vld(m)`` and ``inc(m)`` belong to
beat ``m``.

The per-beat loop gain is ``2L * 2^-(shift + 7)`` and the loop delay is six
beats. At 52 lanes, shifts below 3 give a gain above 0.1 and ring, and shifts
of 1 or less are unstable. The reset value 10 gives a time constant of about
1260 beats at 52 lanes.

Lane gain
---------

Each DC-free sample is multiplied by the gain ``G`` of its lane, an unsigned
16-bit value with LSB 2^-14 (16384 is 1.0, the reset value):

``g = sat12((y * G + 2^13) >>> 14)``

A sample whose rounded product lies outside -2048 to 2047 is clamped and
counted. ``fe_sat`` is the number of such samples in the beat, over all four
lanes, and 0 for a beat whose ``vld`` is 0. zr_csr adds it to
``CNT_FE_SAT`` and raises ``INT_STATUS.FE_SAT``. At unit gain nothing
saturates.

Skew filter
-----------

The skew ``v`` of a polarization is a signed 7-bit value in 1/64 sample
(-64 to 63). A positive ``v`` delays Q by ``v/64`` sample, which undoes a Q
that was sampled ``v/64`` after I. A negative ``v`` delays I by ``-v/64``.
The other component passes unchanged. Each lane is filtered with the delay
``mu`` (0 to 64) that applies to it:

``k(n) = sat12((c0 g(n + 1) + c1 g(n) + c2 g(n - 1) + c3 g(n - 2) + 2^13) >>> 14)``

The coefficients are the cubic Lagrange weights for the point ``n - mu/64``,
rounded half up to LSB 2^-14. With ``a = mu``, ``p = 64 + mu``,
``m = 64 - mu`` and ``t = 128 - mu``:

=========== ============================
Coefficient Value
=========== ============================
``c0``      ``round(-a m t / 96)``
``c1``      ``round(p m t / 32)``
``c2``      ``round(a p t / 32)``
``c3``      ``round(-a p m / 96)``
=========== ============================

At ``mu`` = 0 the filter is the identity (``c1`` = 16384), and at 64 it is a
delay of one sample. ``rtl/fe/gen_skew_table.py`` writes the 65 entries as
the constant table ``zr_fe_skew_table.v``.

The filter reads one sample ahead and two behind. ``g(n + 1)`` of the last
sample of a beat is sample 0 of the next beat, and ``g(n - 1)`` and
``g(n - 2)`` of the first samples are the last two of the beat before. A
neighbour from a beat whose ``vld`` is 0 reads as 0. Between a valid beat
and an invalid one, the samples next to the gap therefore see zeros.

Gram-Schmidt stage
------------------

Each polarization has its own coefficients: the gains ``GI`` and ``GQ``
(unsigned 16 bits, LSB 2^-14, reset 16384), the correlation ``RHO`` (signed
16 bits, LSB 2^-14, reset 0) and the cross term ``CQ`` (signed 18 bits, LSB
2^-14, reset 0). With ``a`` and ``b`` the filtered I and Q of the
polarization,

``u = sat12((GI a + 2^13) >>> 14)``

``w = sat12((GQ b - CQ a + 2^13) >>> 14)``

The difference is formed exactly before the rounding, so ``w`` is Q minus
its projection on I, scaled by ``GQ``. The output is ``(u, w)`` for a sample
whose GS enable is 1 and ``(a, b)`` for a sample whose enable is 0.

The coefficients adapt once per block of ``2^blk`` valid beats, whether or
not the output uses them. Over a block the unit sums, per polarization and
over the ``2L`` samples of each beat, ``SII = sum u^2``, ``SQQ = sum w^2``
and ``SIQ = sum u w`` (LSB 2^-18, exact). At the end of a block, with
``sh = blk + step`` and the target ``T = (2L * pwr) << (blk + 8)``:

* ``GI`` takes ``clamp(GI + rnd(T - SII, sh), 0, 65535)``
* ``GQ`` takes ``clamp(GQ + rnd(T - SQQ, sh), 0, 65535)``
* ``RHO`` takes ``sat16(RHO + rnd(SIQ, sh))``
* ``CQ`` takes ``sat18(rnd(GQ * RHO, 14))`` of the new ``GQ`` and ``RHO``

where ``rnd(x, s) = (x + 2^(s - 1)) >>> s`` for ``s > 0`` and ``x`` for
``s = 0``. Both polarizations keep their coefficients while ``frz`` is 1.
The loop drives the power of each output component to ``pwr * 2^-10`` and
the correlation of ``u`` and ``w`` to zero. ``T - SII`` shifted right by
``blk`` is ``2L`` times the mean power error of the block, so the gain of
the power loop per block is
about ``2L * 32 * P * 2^-step`` for a component power ``P``. With
``pwr`` = 400 (0.39, the power of a 40 LSB rms ADC signal) that is 0.08 at
52 lanes with the reset step of 14, and 0.2 at 8 lanes with a step of 10.

Gram-Schmidt loop timing
~~~~~~~~~~~~~~~~~~~~~~~~

The sums of beat ``n`` enter the block accumulator at the end of cycle
``n + 12``. When beat ``n`` completes a block, the new ``GI``, ``GQ`` and
``RHO`` are computed in cycles ``n + 13`` and ``n + 14``, and ``CQ`` and the
coefficients in use change together at the end of cycle ``n + 15``. Beat
``n + 9`` is the first beat that uses them. A block that completes before
the update of the previous one is used steps from the newest values, so no
update is lost at ``blk`` = 0.

Beat power
----------

``fe_pow`` is the energy of the output beat, summed over the four lanes and
the ``2L`` samples:

``fe_pow = min(2^24 - 1, (sum of y * y + 2^7) >> 8)``

with ``y * y`` in units of 2^-18, so one LSB of ``fe_pow`` is 2^-10. The sum
is not divided by the lane count. A full-scale beat at 52 lanes gives at most
6,815,744, so the clamp only matters in test builds with other scaling. For a
beat whose ``vld`` is 0, ``fe_pow`` is 0. ``fe_pow`` measures the signal after
DC removal.

Settings and commits
--------------------

zr_fe keeps its own active copy of each setting, reset to the values in
``zr_cfg.vh``.

============ ===== ===== ======== ==============================================
Setting      Width Reset Domain   Switch
============ ===== ===== ======== ==============================================
dc_en        1     1     sample   At the DC subtraction, cycle ``n + 1``
gain (4)     16    16384 sample   At the gain multiply, cycle ``n + 2``
skew (2)     7     0     sample   At the skew filter, cycle ``n + 5``
gs_en        1     0     sample   At the Gram-Schmidt multiply, cycle ``n + 7``
dc_shift     4     10    loop     At the DC accumulator, cycle ``n + 4``
gs_frz       1     0     loop     At the block accumulator, cycle ``n + 12``
gs_blk       4     4     loop     At the block accumulator
gs_step      4     14    loop     At the block accumulator
gs_pwr       12    400   loop     At the block accumulator
============ ===== ===== ======== ==============================================

The beat that carries ``scmt`` holds the sample ``P`` of the commit, at
offset ``soff``. The main path switches at the sample
``Q = P + ZR_DUAL_SPAN`` (``ZR_DUAL_SPAN`` = 26), which lies in the beat
``floor((soff + 26) / 2L)`` beats after the ``scmt`` beat, at offset
``sQ = (soff + 26) mod 2L``. Beats are counted whether or not their ``vld``
is set.

A sample-domain setting switches per sample on the beat that holds ``Q``:
samples ``s < sQ`` of that beat use the old value and samples ``s >= sQ``
the value on ``csr_*``. Every later beat uses the new value. For the skew filter the switch applies to the output sample,
whose look-ahead and history may come from the other side of the switch.

A loop setting takes effect with the first beat that begins at or after
``Q``: the beat that holds ``Q`` when ``sQ`` is 0, and the beat after it
otherwise, in the cycle given for that beat. The new ``dc_shift`` applies
to the ``inc`` of that beat and of every later beat. The Gram-Schmidt block
accumulator restarts on every commit, whether or not a setting changes,
with that beat as the first of a new block, so no block mixes settings, and
the partial block before it is dropped.

``dc_en`` and ``gs_en`` are read from ``csr_*`` in the cycle given in the
table. The gains, the skews, ``dc_shift`` and the shift ``gs_blk + gs_step``
of the Gram-Schmidt step are read one cycle earlier and registered, so that
the tiles of zr_fe take them from flip-flops (see Tiles). The other loop
settings are read in the cycle given.

The value read is the same in both cycles. The bank is locked from the
accepted arm until the marker has left zr_dmap, and a write to a shadowed
register is refused while it is locked (see Registers). An arm is
accepted at least ``ZR_CMT_LEAD`` = 3 beats before the ``scmt`` beat enters
zr_fe, and the marker leaves zr_dmap ``ZR_LAT_TOTAL`` cycles after that beat
entered. The earliest read, that of the gains, falls in cycle ``n + 1`` of
the ``scmt`` beat ``n``. The latest, that of ``gs_frz`` and ``gs_pwr``,
falls 12 cycles after the beat that follows the one holding ``Q`` entered,
which is at most 17 cycles after beat ``n`` entered (at 4 lanes, fewer at
more lanes), far inside ``ZR_LAT_TOTAL``. Every read of a commit therefore
lies inside the locked interval, and the shadow does not change between two
of them. A cancel is accepted only before the ``scmt`` beat is marked, and a
reset clears the active copies, so neither leaves a switch behind with an
unlocked bank. The checker asserts this equality at every switch.

Dual path
---------

The dual path computes the ADC samples ``P`` to ``P + 31`` a second time,
under the new values of the sample-domain settings. Slot ``c`` (0 to 31) of
each lane holds stream sample ``P + c``, which lies in the beat
``floor((soff + c) / 2L)`` beats after the ``scmt`` beat, at offset
``(soff + c) mod 2L``. Every quantity below is formed with the arithmetic of
the main path given above, and with the estimator values that the main
path uses for the beat that holds the slot's sample: ``R`` of the lane, and
``GI``, ``GQ`` and ``CQ`` of the polarization.

=================== ========= ================================================
Quantity            Slots     Definition
=================== ========= ================================================
``x~``              0 to 31   ``8 * a`` for the ADC sample of the slot
``y~``              0 to 31   ``sat12(x~ - R)`` when the new ``dc_en`` is 1,
                              ``x~`` when it is 0
``g~``              0 to 31   ``sat12((y~ * G + 2^13) >>> 14)`` with the new
                              gain ``G`` of the lane, and 0 when the beat of
                              the slot has ``vld`` 0
``k~``              2 to 30   The skew filter on ``g~`` of slots ``c + 1``,
                              ``c``, ``c - 1`` and ``c - 2``, with the delay
                              ``mu`` that the new skew gives the lane
``u~``, ``w~``      2 to 30   The Gram-Schmidt products of ``k~`` of the
                              polarization
``f~``              2 to 30   ``(u~, w~)`` when the new ``gs_en`` is 1,
                              ``k~`` of I and Q when it is 0
=================== ========= ================================================

``fe_dual_*`` carries ``f~``. Slot ``c`` of it takes its value in the cycle
in which the beat that holds sample ``P + c`` appears on ``fe_*``, and
keeps it until the same slot is written for the next commit. Slots 0, 1 and
31 are not defined, and no slot is defined before the first commit after
reset. A saturation in the dual path is not counted, and the dual path adds
nothing to ``fe_pow`` or to the Gram-Schmidt sums.

Between commits the dual path holds its slots. Two commits are always far
enough apart that the next ``scmt`` beat arrives after the last slot of the
previous one has been written (see the interface specification under
Commits).

Reset and reacquisition
-----------------------

Reset clears ``A`` and ``R`` to 0, the Gram-Schmidt accumulators and block
count to 0, the switch and slot tracking of the dual path, the Gram-Schmidt coefficients to ``GI = GQ = 16384`` and
``RHO = CQ = 0``, the sideband pipeline, ``fe_pow`` and ``fe_sat`` to 0 and
the active settings to their reset values. The sample registers are not
reset, and ``fe_*`` is undefined while ``fe_sb`` shows ``vld`` low.

Reacquisition clears neither the DC estimate nor the Gram-Schmidt
coefficients. Both describe the front end and not the received signal, so
keeping them shortens the recovery after a loss of signal. The ``reacq``
bit passes through with the sideband.

Pipeline
--------

The table gives what the registers hold for beat ``n`` in each cycle.

============ ==================================================================
Cycle        Registers
============ ==================================================================
``n``        Beat on ``adc_*``
``n + 1``    ``x``
``n + 2``    ``d`` and ``y``, formed with ``R(n + 1)``, the mask of the
             samples that take the new gain
``n + 3``    Gain products, group sums of ``d``, squares of ``y``
``n + 4``    ``g`` and its saturation flags, ``E`` per lane, ``dc_shift``,
             the mask of the samples that take the new skew, and the
             delays of the old and the new skew per lane
``n + 5``    ``g`` held for its look-ahead, ``inc``, saturation group counts,
             skew coefficients of each sample, of the old or the new setting
``n + 6``    Skew filter products, beat power and saturation count
``n + 7``    ``k``
``n + 8``    Gram-Schmidt products
``n + 9``    Output on ``fe_*`` with ``fe_sb``, ``fe_pow`` and ``fe_sat``
``n + 10``   Squares and cross products of ``u`` and ``w``
``n + 11``   Group sums of 16 samples
``n + 12``   Beat sums ``SII``, ``SQQ`` and ``SIQ``
============ ==================================================================

Checks
------

The bound checker ``zr_fe_chk`` asserts that ``fe_sb`` equals ``csr_sb``
delayed by nine cycles, that ``fe_pow`` and ``fe_sat`` are 0 whenever the
output beat is not valid, that every active setting changes only on a beat
that holds or follows its switch point, and that no ``scmt`` beat arrives
while the slots of the previous commit are still being written. It also
asserts that a slot of ``fe_dual_*`` changes only in the cycle in which its
beat appears on ``fe_*``, and that the gains, the skews, ``dc_shift``,
``gs_blk`` and ``gs_step`` on ``csr_*`` hold their value between the cycle
in which they are registered and their switch (see Settings and commits).

Tiles
-----

zr_fe is laid out as a parent with tiles. Every tile port that carries a
sample, a coefficient or a setting is registered on at least one side, so
no path runs from the parent through a tile port into the arithmetic of a
tile, or back. The parent computes the switch points, the active settings
and the masks of new-setting samples, and registers every value of this kind
that it passes to a tile.

================ ===== ==========================================================
Tile             Count Registered boundary
================ ===== ==========================================================
zr_fe_dc         4     ADC samples and ``dc_shift`` from parent registers,
                       ``y`` and ``R`` from tile registers
zr_fe_gain       4     Old and new gain and the mask from parent registers,
                       ``g`` and its flags from tile registers
zr_fe_skew       4     Old and new delay and the mask from parent registers,
                       ``k`` from tile registers
zr_fe_gs_smp     2     ``k`` from zr_fe_skew and the coefficients from
                       zr_fe_gs_acc, outputs from tile registers
zr_fe_gs_acc     2     ``u`` and ``w`` from zr_fe_gs_smp, shift, target,
                       clear, valid and update flags from parent registers
zr_fe_pow        1     ``y`` from zr_fe_dc and the valid from a parent register,
                       the power from a tile register
================ ===== ==========================================================

zr_fe_gs holds one zr_fe_gs_smp and one zr_fe_gs_acc and no logic. The slot
tiles of the dual path (zr_fe_dual_smp, zr_fe_dual_tap and zr_fe_dual_gs)
take their inputs from registers of the parent or of another tile in the
same way. Two single-bit controls are driven by a few gates of parent logic
and enter one gate in the tile: the DC enable mask ``dc_en_s1`` of zr_fe_dc
and the end of block ``gs_done_s12`` of zr_fe_gs_acc. The layout runs are
``pnr-fe-dc``, ``pnr-fe-gain``, ``pnr-fe-skew``, ``pnr-fe-gs-smp``,
``pnr-fe-gs-acc`` and ``pnr-fe-pow``, with ``pnr-fe-top`` for the parent.

zr_fe_pow is laid out as a tile of its own, because its 32 squares at 4
lanes were most of the cells of the parent. ``make pnr-synth-fe-pow`` gives 30,836 cells for zr_fe_pow, and
``make pnr-synth-fe-top`` gives 18,518 cells for the parent with every tile
as a black box. None of these runs has been laid out yet.

Unit tests
----------

=================== ===========================================================
Make target         What it checks
=================== ===========================================================
test-fe-l4          Conversion, DC convergence on a constant offset,
                    ``fe_pow``, ``dc_en`` switching at ``Q`` with the dual
                    path, ``dc_shift`` switching, valid gaps and reset, at 4
                    lanes, with the corrections at their reset values
test-fe-l8          The same at 8 lanes
test-fe-model-l4    Every output in every cycle against the reference model,
                    with random gains, skews, Gram-Schmidt settings and
                    commits at random sample offsets, valid gaps, clipping
                    and a reset in mid-traffic, at 4 lanes
test-fe-model-l8    The same at 8 lanes
=================== ===========================================================

The tests ``test-fe-l4`` and ``test-fe-l8`` compare ``fe_*``, ``fe_sb`` and
``fe_pow`` in every cycle with a bit-exact model of the DC loop written in
the testbench. Every defined slot of ``fe_dual_*`` is compared in every cycle
from the one in which its beat leaves, so a slot that does not hold its value
until the next commit fails the test. The ADC samples are a constant offset per lane plus uniform
noise of plus or minus 40 ADC steps, and the convergence checks run with a
shift of 1 (4 lanes) or 2 (8 lanes), a per-beat gain of 1/32. The estimate,
averaged over 512 cycles, must lie within 4 LSB of the offset.

====== ============= ============== ==============
Lane   Offset (LSB)  Mean, 4 lanes  Mean, 8 lanes
====== ============= ============== ==============
XI     96            92.9           93.7
XQ     -72           -72.7          -71.9
YI     40            42.2           42.2
YQ     -160          -162.5         -159.3
====== ============= ============== ==============

Top-level tests
---------------

The top-level tests run the 8-lane block in lockstep with the reference
model (``dv/tb/zr_tb_fe.svh``). The SNR tests start from reset twice on the
same channel, once with the correction off and once with it committed
before the equalizer converges, and score the last 1,024 beats of each run.
The output SNR is taken from the FEC port: each axis is rebuilt from its
sign bit and the LLR of its amplitude bit (``|x| = LLR / scale + 0.5``),
then aligned with the transmitted symbols, with the quadrant resolved per
block of 64 symbols. The lower of the two polarizations is reported. Each
test requires at least 14 dB with the correction and 1 dB more than
without it. The Gram-Schmidt stage runs with ``blk`` = 4 and ``step`` = 11.

================== ======================= ========= =========== ==================
Make target        Channel                 Corrected Uncorrected Correction
================== ======================= ========= =========== ==================
test-top-fe-iq     1.5 dB and 10 degrees   16.78 dB  11.10 dB    ``GS_EN``
                   IQ imbalance on X and Y
test-top-fe-skew-p Skew +0.4 sample on X,  16.15 dB  9.05 dB     ``SKEW_X`` = 26,
                   -0.4 on Y                                     ``SKEW_Y`` = -26
test-top-fe-skew-m Skew -0.4 sample on X,  16.36 dB  9.16 dB     ``SKEW_X`` = -26,
                   +0.4 on Y                                     ``SKEW_Y`` = 26
================== ======================= ========= =========== ==================

Every channel has 18 dB SNR, 20 km of dispersion, a turning polarization
and 500 kHz linewidth. ``test-top-fe-gain`` commits gains of 0.5 to 2.5 and
back to 1.0 on a noise input, and checks ``CNT_FE_SAT``, ``INT_STATUS.FE_SAT``
and CNT_CLR. ``test-top-fe-mixed`` is described in the interface
specification under Commits.
