zr_fe front end
===============

zr_fe takes the four ADC lanes, converts every 8-bit sample to Q2.9 and
removes the DC offset of each lane with a slow adaptive loop. It also
measures the power of every beat for the loss-of-signal detector. The four
lanes (XI, XQ, YI, YQ) are processed identically and independently, each
with its own DC estimate.

The Gram-Schmidt orthogonalization, the per-lane gain and the fractional IQ
skew correction are not part of this release. The DC-free samples pass
through delay registers to the output, so that ``ZR_LAT_FE`` = 6 already
holds the budget of those stages.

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
fe_xi         out  2L x 12          Samples XI in Q2.9, ``[12s +: 12]``
fe_xq         out  2L x 12          Samples XQ
fe_yi         out  2L x 12          Samples YI
fe_yq         out  2L x 12          Samples YQ
fe_sb         out  ``ZR_SB_W``      Sideband of the beat on ``fe_*``
fe_pow        out  24               Power of the beat on ``fe_*``
============= ==== ================ ==========================================

Beat ``n`` below is the beat on ``adc_*`` in cycle ``n``. It appears on
``fe_*``, ``fe_sb`` and ``fe_pow`` in cycle ``n + 6``.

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

The output sample is ``y = sat12(d)`` when the DC enable of that sample is 1,
and ``y = x`` when it is 0. ``x`` lies in -1024 to 1016, so only the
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
dc_en        1     1     sample   From sample ``soff`` of the beat with ``scmt``
dc_shift     4     10    loop     From the first beat that begins at or after
                                  the switch point
============ ===== ===== ======== ==============================================

On the beat that carries ``scmt``, samples ``s < soff`` use the old
``dc_en`` and samples ``s >= soff`` use ``csr_dc_en``. Every later beat uses
the new value.

For ``dc_shift`` the first beat with the new value is the ``scmt`` beat when
``soff`` is 0, and the beat after it otherwise. The new shift applies to the
``inc`` of that beat and of every later beat. ``csr_dc_shift`` is read in
cycle ``n + 4`` of that beat.

Reset and reacquisition
-----------------------

Reset clears ``A`` and ``R`` to 0, the sideband pipeline to 0 and the active
settings to their reset values. The sample registers are not reset, and
``fe_*`` is undefined while ``fe_sb`` shows ``vld`` low. ``fe_pow`` is 0 for
those beats.

Reacquisition does not clear the DC estimate. The offset belongs to the
front end and not to the received signal, so keeping it shortens the
recovery after a loss of signal. The ``reacq`` bit passes through with the
sideband.

Pipeline
--------

The table gives what the registers hold for beat ``n`` in each cycle.

============ ==================================================================
Cycle        Registers
============ ==================================================================
``n``        Beat on ``adc_*``
``n + 1``    ``x``
``n + 2``    ``d`` and ``y``, formed with ``R(n + 1)``
``n + 3``    Group sums of ``d`` (16 samples a group), squares of ``y``
``n + 4``    ``E`` per lane, group sums of the squares
``n + 5``    ``inc``, formed with the beat's shift, and power per lane
``n + 6``    ``A`` includes beat ``n``, and the beat is on ``fe_*`` with
             ``fe_sb`` and ``fe_pow``
============ ==================================================================

Checks
------

The bound checker ``zr_fe_chk`` asserts that ``fe_sb`` equals ``csr_sb``
delayed by six cycles, that ``fe_pow`` is 0 whenever the output beat is not
valid, and that the active settings change only on a beat that carries or
follows a switch point.

Unit tests
----------

=================== ===========================================================
Make target         What it checks
=================== ===========================================================
test-fe-l4          Conversion, DC convergence on a constant offset,
                    ``fe_pow``, ``dc_en`` switching at the commit sample,
                    ``dc_shift`` switching, valid gaps and reset, at 4 lanes
test-fe-l8          The same at 8 lanes
=================== ===========================================================

Every test compares ``fe_*``, ``fe_sb`` and ``fe_pow`` in every cycle with a
bit-exact model of this chapter written in the testbench. The ADC samples
are a constant offset per lane plus uniform noise of plus or minus 40 ADC
steps, and the convergence checks run with a shift of 1 (4 lanes) or 2
(8 lanes), a per-beat gain of 1/32. The estimate, averaged over 512 cycles,
must lie within 4 LSB of the offset.

====== ============= ============== ==============
Lane   Offset (LSB)  Mean, 4 lanes  Mean, 8 lanes
====== ============= ============== ==============
XI     96            92.9           93.7
XQ     -72           -72.7          -71.9
YI     40            42.2           42.2
YQ     -160          -162.5         -159.3
====== ============= ============== ==============
