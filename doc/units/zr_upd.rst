zr_upd: tap register and update
===============================

zr_upd holds the 84 complex equalizer coefficients and adapts them once per
beat from the errors of zr_err and the window samples of the same update
lanes. It also applies the tap events (reacquisition and preload commit),
keeps the start set, and serves the host through a preload buffer for writes
and a snapshot buffer for reads.

Coefficient ``c = 21 f + n`` is tap ``n`` (0 to 20) of filter ``f`` (0 xx,
1 xy, 2 yx, 3 yy). Filter ``pq`` takes the error of output ``p`` and the
samples of input ``q``. Each coefficient has a fractional width ``bw`` and a
count ``d`` of removed sign bits from ``zr_taps.vh`` (``ZR_TAP_BW`` and
``ZR_TAP_D``, four bits per coefficient at ``[4c +: 4]``). Each part (real and
imaginary) is stored as the integer ``H = h 2^bw`` in ``W = 1 + bw - d`` bits,
so it holds ``-2^(bw-d)`` to ``2^(bw-d) - 1``. A tap with ``bw = 0`` holds -1
or 0.

Ports
-----

============== ====== ============ ====================================================
Port           Dir    Width        Function
============== ====== ============ ====================================================
clk            in     1            DSP clock
rst_n          in     1            Asynchronous reset, active low
csr_sb         in     ZR_SB_W      Input beat sideband, for the tap events
win_xi         in     (2L+19) x 12 Window X real, window sample ``w`` at ``[12w +: 12]``
win_xq         in     (2L+19) x 12 Window X imaginary
win_yi         in     (2L+19) x 12 Window Y real
win_yq         in     (2L+19) x 12 Window Y imaginary
win_sb         in     ZR_SB_W      Window sideband
win_alt_xi     in     (2L+19) x 12 Alternate window X real, as ``win_xi``
win_alt_xq     in     (2L+19) x 12 Alternate window X imaginary
win_alt_yi     in     (2L+19) x 12 Alternate window Y real
win_alt_yq     in     (2L+19) x 12 Alternate window Y imaginary
err_xi         in     U x 13       Error X real per slot, Q2.10
err_xq         in     U x 13       Error X imaginary
err_yi         in     U x 13       Error Y real
err_yq         in     U x 13       Error Y imaginary
err_sb         in     ZR_SB_W      Sideband of the error beat
err_ep         in     U x 5        Tap epoch of each slot
err_rung       in     4            Step-ladder rung of the error beat
csr_upd_msel   in     2            ``log2 m``, the number of slots in the gradient sum
csr_upd_step   in     4            ``k``, the final step size ``2^-k``
csr_upd_start  in     4            First step of the step ladder
csr_upd_freeze in     4            Freeze per filter, bit ``f``
csr_upd_leak   in     4            Leakage shift, 0 disables leakage
csr_upd_spike  in     16           Centre spike of the default start set, signed Q0.15
csr_snap       in     1            Snapshot command, one cycle
csr_tap_addr   in     7            Host coefficient address ``c``
csr_tap_we     in     1            Host write to the preload buffer
csr_tap_wdata  in     32           Host write data ``{im, re}``, Q0.15
upd_taps       out    84 x 32      Tap register, coefficient ``c`` at ``[32c +: 32]``
upd_taps_ep    out    5            Tap epoch of ``upd_taps``
upd_taps_pre   out    1            ``upd_taps`` was just loaded by a preload commit
upd_taps_off   out    6            Lane offset of that preload commit
upd_tap_rdata  out    32           Snapshot coefficient ``csr_tap_addr``, ``{im, re}`` Q0.15
upd_snap_seq   out    16           Snapshot sequence number
upd_epoch      out    5            Tap epoch, equal to ``upd_taps_ep``
upd_sat_cnt    out    8            Saturated parts, see Saturation count
============== ====== ============ ====================================================

On ``upd_taps`` each coefficient is ``{H_im, H_re}``, each part ``H``
sign-extended from ``W`` to 16 bits. It is the integer ``H``, not the Q0.15
value, and zr_mimo aligns it by ``15 - bw``. The window sample ``w`` of beat
``b`` is stream sample ``2Lb - 10 + w``, so tap ``n`` of lane ``j`` multiplies
window sample ``2j + 20 - n``.

Rounding helpers
----------------

Two roundings are used, both on integers.

* ``rhu(x, s) = (x + 2^(s-1)) >>> s`` rounds half up. It is used once, for
  the update term.
* ``rsym(x, s) = (x + 2^(s-1) - [x < 0]) >>> s`` for ``s >= 1``, and
  ``rsym(x, 0) = x``, rounds half away from zero. It is used for the update
  term at the tap LSB, the leakage, host writes and the centre spike.
  Half away from zero has no bias on a symmetric input, which prevents a
  tap with a small ``bw`` from drifting.

``satW(x)`` clamps ``x`` to ``-2^(W-1) .. 2^(W-1) - 1`` for the coefficient's
``W``, and ``sat16`` clamps to ``-32768 .. 32767``.

Update arithmetic
-----------------

Each beat on ``err_*`` is matched with the window samples of the same beat,
which zr_upd takes from ``win_*`` and delays by ``ZR_LAT_MIMO + ZR_LAT_ERR``
= 8 cycles. Slot ``i`` sits on lane ``lane(i)`` as defined in the zr_err
chapter. For coefficient ``c`` of filter ``pq``, tap ``n``, and slot ``i``,
let ``e = (EI, EQ)`` be the slot's error of output ``p`` (Q2.10) and
``r = (RI, RQ)`` window sample ``2 lane(i) + 20 - n`` of input ``q`` (Q2.9).
On the beat that carries ``cmt`` with offset ``o``, the slots with
``lane(i) >= o`` take ``r`` from ``win_alt_*`` of that beat instead, as
zr_win selects the lane windows of zr_mimo. The slot's term is
``e conj(r)`` as an exact integer with LSB ``2^-19``:

.. code-block:: text

   T_re = EI RI + EQ RQ        (26 bits signed)
   T_im = EQ RI - EI RQ        (26 bits signed)

Each slot brings its own settings (see Settings): ``msel_i``, ``step_i``,
``start_i`` and ``freeze_i``. Its step exponent follows the step ladder:

.. code-block:: text

   k_i = min(start_i + r, step_i)

where ``r`` is ``err_rung`` of the beat. After a restart of the ladder in
zr_err (reset, reacquisition, preload commit, format change or Y reinit),
the step is therefore ``2^-start`` for the first rung and is halved after
every rung until it reaches ``2^-step``. With ``start >= step``, or
with the ladder off (``r = 15``), ``k_i = step_i`` throughout.

The slot is in the sum of filter ``f`` when all of these hold:

* the beat has ``vld`` high on ``err_sb``,
* ``i`` is a multiple of ``U >> msel_i`` (all slots if ``msel_i > log2 U``),
* ``err_ep`` of the slot equals the tap epoch in the cycle the update is
  written (see Timing),
* bit ``f`` of ``freeze_i`` is 0.

With ``U = 8`` that selects slot 0 for ``m = 1``, slots 0 and 4 for ``m = 2``,
slots 0, 2, 4, 6 for ``m = 4``, and every slot for ``m = 8``. With ``U = 4``,
``m = 8`` is refused by zr_csr with PSLVERR. Should it still arrive, every
slot is used.

Each part is then processed as follows (shown for one part, ``I`` being the
set of slots in the sum):

.. code-block:: text

   X      = sum over i in I of ( T_i << (18 - log2 U - k_i) )    LSB 2^-37, exact
   delta  = sat16( rhu(X, 22) )                                  Q0.15
   dq     = rsym(delta, 15 - bw)                                 LSB 2^-bw
   lk     = rsym(H, leak) if leak != 0, else 0
   H'     = satW(H + dq - lk)

``X`` is the gradient sum ``(1/U) 2^-k sum e conj(r)`` over the ``m`` slots
in use, with each slot scaled by its own ``k``, and no fraction bit is
dropped before the single rounding to Q0.15. The scale is ``1/U`` whatever
``m`` is, so every gradient sample moves the taps by the same step and a
smaller ``m`` adapts ``U/m`` times more slowly. A lane average (``1/m``) would
give each of the fewer samples a larger share: with ``m = 1`` and a step
chosen for ``m = 8``, the gradient noise of one symbol per beat drives the
taps far enough from their solution during fast polarization rotation that
both outputs can reconverge onto one polarization. ``leak`` and the freeze
hold below are those of slot ``U - 1``.

The update is written to filter ``f`` when the beat is valid, the epoch of
slot ``U - 1`` equals the current tap epoch, no tap event takes the same
cycle, and bit ``f`` of slot ``U - 1``'s freeze is 0. Otherwise filter ``f``
keeps its value, with no leakage. Note that a filter that is written takes
the leakage even when no slot is in its sum.

Timing
------

Cycle 0 is the cycle in which a beat is on ``win_*``.

===== ===================================================================
Cycle Event
===== ===================================================================
7     The window of the beat at the end of the internal delay, the
      alternate window of a commit beat in its hold register
8     Errors of the beat on ``err_*``, the 21 window samples of each slot
      in the slot register
9     Stage 1 holds each tap's own copy of the errors, the window samples
      and the slot selection
10    Stage 2 holds the slot terms ``e conj(r)`` of each tap
11    Stage 3 holds the exact slot sums of each setting copy
12    Stage 4 holds ``delta``, rounded and saturated
13    ``upd_taps`` shows ``H'`` (``ZR_LAT_UPD`` = 5 from ``err_*``)
14    ``upd_sat_cnt`` counts the saturations of that write
===== ===================================================================

The epoch comparison uses the tap epoch of cycle 12, the cycle before the
write is visible. A slot stamped with an older epoch contributes nothing.
The hardware compares in cycle 8 and discards the whole update if an event
becomes visible in cycles 9 to 13. This gives the same result, because the
epoch never returns to an old value within the loop.

Stage 1 is a register in every coefficient (zr_upd_coef), loaded from the
``err_*`` ports and the end of the window delay. Each error net reaches the
42 coefficients of two filters and each shift and leakage setting all 84,
so a single register would drive the multipliers or shifters of every tap
through a buffer tree that does not fit in the cycle. With a copy per
coefficient, the ports only fan out to flip-flops, and every copy drives the
logic of one tap. The copies carry the ``keep`` attribute, because Yosys
would otherwise merge registers with the same input into one. The shift
and leakage settings are delayed inside each coefficient to the stages that
use them.

The window of each slot is selected a cycle before its errors arrive. zr_upd
delays the commit flag and offset of ``win_sb`` with the window, and in
cycle 7 loads the slot register of every slot from the hold register of the
alternate window or from the end of the delay. Stage 1 therefore copies the
samples from a register, and no selection decoded from ``err_sb`` lies in
front of the sample copies. Because ``err_sb`` is ``win_sb`` delayed by
``ZR_LAT_MIMO + ZR_LAT_ERR``, the result is the one a selection by
``err_sb`` in cycle 8 would give.

Tap events
----------

zr_upd delays ``csr_sb`` by ``ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN -
ZR_LAT_DIST - 1`` = 15 cycles. When the delayed sideband has ``vld`` high in
cycle ``t``, an event it carries is written at the end of cycle ``t`` and
shows on ``upd_taps`` in cycle ``t + 1``. That is two cycles before the same
beat reaches ``win_*``, so the tap distribution hands the new taps to that
beat.

At most one write reaches the tap register per cycle, in this priority:

===== =================== ====================================================
Order Event               Effect
===== =================== ====================================================
1     Reacquisition       ``reacq`` high. Every coefficient is loaded from the
                          start set, the epoch is incremented,
                          ``upd_taps_pre`` stays low.
2     Preload commit      ``cmt`` and ``pre`` high. Every coefficient is loaded
                          from the preload buffer, the start set is loaded
                          with the same values, the epoch is incremented,
                          and ``upd_taps_pre`` is high with ``upd_taps_off``
                          set to the commit offset ``o`` for that one cycle.
                          zr_err restarts its ladders when the commit beat
                          reaches it.
3     Y reinit            Filters yx and yy are loaded from the reinit
                          engine, the epoch is incremented (see Y reinit).
4     Normal update       From the update pipeline, per filter, as above.
===== =================== ====================================================

A higher event discards a lower one in the same cycle. A discarded update is
lost, as are the updates still in the pipeline.

The epoch is a 5-bit counter, reset to 0, that wraps from 31 to 0. It is
shown on ``upd_epoch`` and ``upd_taps_ep`` in the same cycle as the taps it
belongs to.

The start set is the preload loaded by the last preload commit since reset.
Until the first preload commit, it is the centre-spike set: real part of
coefficients 10 (hxx) and 73 (hyy) equal to ``satW(rsym(spike, 15 - bw))``,
every other part 0. ``spike`` is the active copy of ``csr_upd_spike``.
After reset the tap register holds the centre-spike set of
``ZR_RST_SPIKE``.

Y reinit
--------

When both equalizer outputs have converged onto one polarization, zr_mon
pulses ``mon_sing_req``. zr_upd then rebuilds filters yx and yy from filters
xx and xy, so that output Y takes the polarization orthogonal to output X
and keeps the dispersion compensation that the X filters hold. The
computation runs serially over 63 cycles and ends with one write of all 42
Y coefficients.

================ ====== ======= ==============================================
Port             Dir    Width   Function
================ ====== ======= ==============================================
mon_sing_req     in     1       Reinit request, one cycle
upd_reinit_busy  out    1       The reinit engine is running
upd_reinit_done  out    1       The reinit taps are on ``upd_taps`` for the
                                first cycle
upd_reinit_sat   out    7       Parts that saturated in that write, valid
                                with ``upd_reinit_done``, 0 otherwise
================ ====== ======= ==============================================

Filters
~~~~~~~

Let ``A`` and ``B`` be the DC gains of the X filters, the sums of the 21
taps of hxx and of hxy. The new filters are

.. code-block:: text

   g   = conj(A) hxx + conj(B) hxy
   hyy =  conj(A) g / (|A|^2 + |B|^2)
   hyx = -conj(B) g / (|A|^2 + |B|^2)

With ``a = conj(A)`` and ``b = -B`` this is the form ``hyy = (a^2 hxx - a
conj(b) hxy) / (|a|^2 + |b|^2)``, ``hyx = (a conj(b) hxx - conj(b)^2 hxy) /
(|a|^2 + |b|^2)``. To see why it works, write the converged X filters as
``hxx = G conj(u)`` and ``hxy = G conj(v)``, where ``G`` is the common filter
(dispersion compensation and gain) and ``(u, v)`` is the unit Jones vector
that output X selects. Then ``A = G0 conj(u)`` and ``B = G0 conj(v)`` with
``G0`` the DC gain of ``G``, and ``g = conj(G0) G``. The result is ``hyy =
(conj(G0) / G0) G u`` and ``hyx = -(conj(G0) / G0) G v``: the orthogonal
polarization, with the same ``G`` and the same gain, turned by a constant
phase that carrier recovery removes. The time-reversed conjugate
``conj(hxx(20 - n))`` would instead have the response ``conj(Hxx)``, which
inverts the dispersion. The construction assumes a polarization rotation
that is flat over the band. With DGD it is approximate, and the taps adapt
from there in CMA.

Arithmetic
~~~~~~~~~~

All values are integers. ``rhu`` and ``rsym`` are the helpers above, and the
parts of a complex value are written ``r`` and ``i``.

1. Snapshot. Each part of tap ``n`` of hxx and hxy, as shown on ``upd_taps``
   in the request cycle, is put on the Q0.15 grid: ``x_n = H << (15 - bw)``
   for hxx and ``y_n`` likewise for hxy (16 bits signed, exact).
2. DC gains, exact (21 bits signed per part):
   ``A = sum of x_n``, ``B = sum of y_n`` over ``n`` = 0 to 20.
3. Normalization. ``m(v)`` is the smallest ``m >= 0`` with ``-2^m <= v <
   2^m``, and ``K`` is the largest ``m`` of the four parts ``Ar``, ``Ai``,
   ``Br``, ``Bi``. Each part is scaled to ``nrm(v) = v 2^(14 - K)`` when
   ``K <= 14``, otherwise to ``nrm(v) = rhu(v, K - 14)``. This gives ``p =
   nrm(A)`` and ``q = nrm(B)``, each part between ``-2^14`` and ``2^14``.
   The result of the filters does not depend on a common scale of ``A`` and
   ``B``, so only the rounding is affected.
4. Products, exact:

   .. code-block:: text

      N  = pr^2 + pi^2 + qr^2 + qi^2                 unsigned
      Ua = (pr^2 - pi^2,    -2 pr pi)                conj(p)^2
      Ub = (pr qr - pi qi,  -pr qi - pi qr)          conj(p) conj(q)
      Ud = (qr^2 - qi^2,    -2 qr qi)                conj(q)^2

   Unless ``A`` and ``B`` are both zero, ``2^26 <= N <= 2^30``, and every
   part of ``Ua``, ``Ub`` and ``Ud`` lies within ``-N .. N``.
5. Divisor. ``t`` is 0 if ``N >= 2^29``, 1 if ``N >= 2^28``, 2 if ``N >=
   2^27``, and 3 otherwise. ``D = rhu(N 2^t, 15)``, between ``2^14`` and
   ``2^15``. Each of the six parts ``u`` of ``Ua``, ``Ub`` and ``Ud`` becomes
   ``ur = rhu(u 2^t, 16)``, between ``-2^14`` and ``2^14``.
6. Reciprocal: ``R = floor(2^29 / D)``, between ``2^14`` and ``2^15``. It
   is computed by ``zr_recip`` (described in the zr_mon chapter) with
   ``DEN_W`` = 16, ``QUO_W`` = 16 and ``POW`` = 29, which never saturates
   in this range.
7. Coefficients in Q1.14: each part is ``rhu(ur R, 14)``, which fits 16
   bits signed. This gives ``alpha`` from ``Ua``, ``beta`` from ``Ub`` and
   ``delta`` from ``Ud``, so ``alpha`` is close to ``conj(p)^2 / N``.
8. Taps, for ``n`` = 0 to 20 with ``(xr, xi) = x_n`` and ``(yr, yi) = y_n``,
   exact with LSB ``2^-29`` (34 bits signed):

   .. code-block:: text

      Syy_r =  alpha_r xr - alpha_i xi + beta_r yr  - beta_i yi
      Syy_i =  alpha_r xi + alpha_i xr + beta_r yi  + beta_i yr
      Syx_r = -beta_r xr  + beta_i xi  - delta_r yr + delta_i yi
      Syx_i = -beta_r xi  - beta_i xr  - delta_r yi - delta_i yr

   That is ``hyy = alpha x + beta y`` and ``hyx = -(beta x + delta y)``.
9. Requantization. Each part of coefficient ``c`` (``63 + n`` for hyy,
   ``42 + n`` for hyx) is stored as ``satW(rsym(S, 29 - bw))`` with the
   ``bw`` and ``W`` of that coefficient. This is the rounding of a host
   write, applied once to the exact sum. Every part that saturates counts
   once.

If all four parts of ``A`` and ``B`` are zero, the reinit writes nothing
and ``upd_reinit_done`` stays low. The engine is still busy for the full
run.

Schedule
~~~~~~~~

A request is accepted in cycle ``r`` when ``mon_sing_req`` is high,
``upd_reinit_busy`` is low and no reacquisition or preload commit is written
at the end of cycle ``r``. The snapshot is taken at the end of cycle ``r``.
The engine then steps through these stages (each register is loaded at the
end of the cycles given):

================= ==============================================================
Cycles            Work
================= ==============================================================
r + 1 to r + 21   ``A`` and ``B``, one tap per cycle
r + 22            ``K``
r + 23            ``p`` and ``q``
r + 24            The ten products of ``p`` and ``q``
r + 25            ``N``, ``Ua``, ``Ub``, ``Ud``
r + 26            ``t``
r + 27            ``D`` and the six ``ur``
r + 28 to r + 36  ``R``, started in ``r + 28``, two quotient bits per cycle
r + 37            The six products ``ur R``
r + 38            ``alpha``, ``beta``, ``delta``
r + 39 to r + 62  Tap ``n``: products in ``r + 39 + n``, sums in ``r + 40 + n``,
                  rounding in ``r + 41 + n``, shift and saturation in
                  ``r + 42 + n``
r + 63            Write of filters yx and yy
================= ==============================================================

``upd_reinit_busy`` is high in cycles ``r + 1`` to ``r + 63``. The Y taps are
written at the end of cycle ``r + 63`` as a tap event of order 3: filters yx
and yy take the new values, filters xx and xy keep theirs, the normal update
of that cycle is discarded for all four filters, and the epoch is
incremented. In cycle ``r + 64`` the new taps and epoch are on ``upd_taps``
and ``upd_epoch``, ``upd_reinit_done`` is high and ``upd_reinit_sat`` holds
the count of saturated parts. ``upd_sat_cnt`` includes that count in cycle
``r + 65``. ``upd_taps_pre`` stays low, so every lane of a beat sees the same
taps. A new request can be accepted from cycle ``r + 64``. A request while
the engine is busy is ignored, because zr_mon holds off after each request.

Cancel and events in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reacquisition or a preload commit written at the end of any cycle from
``r`` to ``r + 63`` cancels the reinit. The event is written as usual,
nothing of the reinit is written, ``upd_reinit_busy`` is low from the next
cycle, ``upd_reinit_done`` stays low and nothing is counted. A cancelled
reinit is not retried. A reinit is therefore only written from the X taps
that are in the tap register when it starts, and only if no such event came
in between.

The engine registers both its cancel and its write. zr_upd decodes the
reacquisition or preload commit from the sideband one cycle before it is
written (at stage 14 of the 15-cycle delay), and the engine loads it into its
cancel register and folds it into the write register. Both registers
therefore hold exactly the terms of the cycle in which they act, so every
outcome below stays as it was, and no combinational path runs from zr_upd
through the engine into the tap register.

The beat of a reacquisition or a preload commit reaches the singularity
block stage of zr_mon 14 cycles after zr_upd has written it, so zr_mon takes
the restart from ``csr_sb`` as well, one cycle before zr_upd writes it (the
zr_mon chapter, Polarization singularity, gives the window). A request from
a block measured before such an event therefore never reaches zr_upd when
the event is written at the end of cycle ``r`` or earlier, and the cancel
above covers the events written later.

============================================= ===========================================
Same cycle                                    Outcome
============================================= ===========================================
Request and a reacquisition or preload write  The request is dropped
Reinit write and a reacquisition              Reacquisition, the reinit is cancelled
Reinit write and a preload commit             Preload commit, the reinit is cancelled
Reinit write and a normal update              Reinit, the update is discarded
Reinit write and a snapshot                   The snapshot takes the taps before the write
Reinit write and a host write                 Both, the host write goes to the preload buffer
============================================= ===========================================

Mode ladder restart
~~~~~~~~~~~~~~~~~~~

``upd_reinit_done`` drives the input of the same name on zr_err, which
restarts the mode ladder in CMA. When it is high in cycle ``t``, the beat in
stage 2 of zr_err in cycle ``t`` (the beat that was on ``mimo_*`` in cycle
``t - 2``) is a restart beat if it is valid, and sees ``n = 0``. If that
beat is not valid, ``n`` is set to 0 and the next valid beat sees ``n = 0``.
A reacquisition or a format change in the same beat restarts the ladder in
the same way.

Reset and checks
~~~~~~~~~~~~~~~~

``rst_n`` stops the engine and clears ``upd_reinit_busy``, the cancel and
write registers, ``upd_reinit_done`` and ``upd_reinit_sat``. The snapshot and the
intermediate values need no reset, because every run loads them before use. The bound checker ``zr_upd_reinit_chk``
asserts that ``upd_reinit_busy`` lasts at most 63 cycles, that
``upd_reinit_done`` follows the last busy cycle and comes with an epoch step,
and that ``upd_reinit_sat`` is 0 without ``upd_reinit_done``.

Reinit tests
~~~~~~~~~~~~

The testbench ``tb_zr_upd_reinit`` keeps its own reference of the tap
register (updates at the reset settings, reacquisition, preload commit, host
writes and snapshot) and of the reinit as given above. In every cycle it
compares ``upd_taps``, the epoch, ``upd_tap_rdata``, ``upd_snap_seq``,
``upd_reinit_busy``, ``upd_reinit_done``, ``upd_reinit_sat`` and
``upd_sat_cnt``. It runs these cases and fails
unless each of them was reached:

* a reinit from the reset taps,
* twelve sets of random X taps loaded by a preload commit, over the full
  Q0.15 range and small, so that both branches of the gain scaling are
  taken and the narrowest Y taps saturate,
* X taps with hxy zero, with hxx zero, with both zero (nothing is written),
  with a strong centre tap, at full scale, and with equal real DC gains,
  which puts Y sums on negative rounding ties,
* 16 sets of X taps for each branch ``t`` = 0 to 3 of the divisor scaling,
  whose DC gains are chosen to give ``N`` in that branch,
* reinits while the taps adapt, with requests 61 to 66 cycles apart, some of
  them while the engine is busy, so that a write meets a normal update,
* a preload commit and a reacquisition written 1, 5, 11, 30, 62 and 63
  cycles after the request, and one cycle after the write,
* X filters ``g conj(u)`` and ``g conj(v)`` built from a chirped pulse
  ``g`` for four Jones vectors. After the reinit, the response of output Y
  to its own polarization, divided by that of output X, must be flat over
  ``|w| <= pi/2`` within 0.002 in gain and phase, and the leak of X into Y
  must stay below 0.002. With the time-reversed conjugate of hxx in place
  of hyy, the phase spread or the leak must exceed 0.5. The match is required with the reference tap table only,
  because the 1-bit edge taps of the test table quantize the pulse itself.
* a snapshot and a host write in the write cycle, read back through the
  snapshot and a preload commit,
* a request in the cycle of a preload commit and of a reacquisition,
* a reset during a reinit.

=========================== =================================================
Make target                 Configuration
=========================== =================================================
test-upd-reinit-l8-test     8 lanes, test tap table
test-upd-reinit-l4-test     4 lanes, test tap table
test-upd-reinit-l8-ref      8 lanes, reference tap table
=========================== =================================================

Host access
-----------

The host reaches the coefficients only through two buffers, each of 84
coefficients at their stored width.

============== ====== ===================================================
Register       Reset  Function
============== ====== ===================================================
Tap register   spike  Taps in use, on ``upd_taps``
Preload buffer 0      Written by the host, loaded by a preload commit
Start set      spike  Loaded on a reacquisition (see Tap events)
Snapshot       0      Read by the host
============== ====== ===================================================

A write is a cycle with ``csr_tap_we`` high and ``csr_tap_addr`` below 84.
Each part of ``csr_tap_wdata`` (``re`` at bits 15:0, ``im`` at 31:16, signed
Q0.15) is stored as ``satW(rsym(w, 15 - bw))`` in the preload buffer at the
end of the cycle. A write to an address of 84 or more is ignored. A preload
commit in the same cycle loads the buffer contents from before the write.

``upd_tap_rdata`` is combinational from ``csr_tap_addr`` and the snapshot:
each part is the snapshot ``H`` shifted left by ``15 - bw``, which is exact.
An address of 84 or more reads 0.

When ``csr_snap`` is high in cycle ``t``, the snapshot takes the tap register
as ``upd_taps`` shows it in cycle ``t``, and ``upd_snap_seq`` is incremented.
Both are visible from cycle ``t + 1``. A write to the tap register at the
end of cycle ``t`` is not in that snapshot.

Saturation count
----------------

Each cycle, ``upd_sat_cnt`` holds the number of parts that saturated in the
writes that became visible one cycle earlier. A part counts once when
``delta``, ``H'`` or both saturated in a written update, when a host write
saturated, or when the spike saturated in a reacquisition that loaded the
centre-spike set. The largest count is 170 (168 parts and one host write).

Settings
--------

zr_upd keeps active copies of ``m``, ``k``, the ladder start, freeze and
leakage, reset to the ``ZR_RST_*`` values. They switch with the commit marker on ``err_sb``. On a
beat with ``vld`` and ``cmt`` high and offset ``o``, slot ``i`` uses the
``csr_*`` values when ``lane(i) >= o`` and the active copy otherwise, and the
active copy takes the ``csr_*`` values for the following beats. Because
``lane(U - 1)`` is the last lane, slot ``U - 1`` always uses the new values on
a commit beat, so the leakage and the freeze hold switch for the whole beat.
Each stage uses the settings that travelled with its beat, so a change of
``m`` from 8 to 1 never scales an 8-slot sum by 1.

The spike has its own active copy, loaded from ``csr_upd_spike`` by a beat
of the delayed ``csr_sb`` with ``vld`` and ``cmt``. ``scmt`` does not load
it. A reacquisition in the same cycle
uses the value from before the commit. ``m``, ``k``, the ladder start,
freeze and leakage are sampled in the cycle the commit beat is on ``err_*``, and the spike in the
cycle the delayed sideband carries ``cmt``.

Reset
-----

``rst_n`` resets the tap register to the centre-spike set of
``ZR_RST_SPIKE`` and the start set to the centre-spike rule. It clears the
preload and snapshot buffers, the epoch, ``upd_snap_seq``, ``upd_sat_cnt``
and every sideband and valid bit, and it loads the reset values into the
active settings. The sample delay and the update pipeline data are not
reset.

Tiles
-----

zr_upd is laid out as a parent with four kinds of tile, each placed as a
macro from its own layout run (``make pnr``). The table gives the side on
which each boundary is registered.

============= ===== ==============================================================
Tile          Count Registered boundary
============= ===== ==============================================================
zr_upd_win    1     Window ports into the delay line of the tile, slot windows
                    from the slot registers
zr_upd_coef   84    Errors, slot windows and slot selection into the stage 1
                    copies, shifts and leakage from zr_upd registers, taps from the
                    tap register
zr_upd_reinit 1     X taps from the tap registers, write, busy and Y taps from tile
                    registers
zr_upd_host   1     Taps from the tap registers, preload buffer, host saturation
                    flags and ``upd_snap_seq`` from tile registers
============= ===== ==============================================================

zr_upd_host holds the preload buffer with its host-write rounding and the
snapshot with its read port. The start set and its centre spike stay in
zr_upd, because the spike is combinational from the active spike and would
otherwise pass through a port of the tile into the tap load. ``csr_snap``,
``csr_tap_addr``, ``csr_tap_we`` and ``csr_tap_wdata`` go from the ports of
zr_upd straight to the tile, which rounds and decodes them ahead of its
registers, and ``upd_tap_rdata`` is combinational from ``csr_tap_addr``
through the tile to its port, as Host access requires. zr_upd has no logic
on these paths.

Two boundaries are registered on neither side. zr_upd selects the load
values of zr_upd_coef from the preload buffer, the start set and the Y taps,
and decodes the load and update enables from the event delay line and the
update pipeline. These enter the select in front of the tap register of each
coefficient. The Y reinit cancel passes two gates of the event decode in
zr_upd and one gate in front of the write register of zr_upd_reinit.

Checks
------

The bound checker ``zr_upd_chk`` (in ``dv/checkers``) asserts that
``err_sb`` equals ``win_sb`` delayed by 8 cycles, that the epoch only steps
by one, that ``upd_taps_pre`` comes with an epoch step and
``upd_taps_off`` is 0 without it, that ``upd_snap_seq`` counts ``csr_snap``,
that ``upd_sat_cnt`` never exceeds 170, and that every part on ``upd_taps``
is a sign extension of its stored width.

Unit tests
----------

The testbench keeps a reference of this chapter and compares, in every
cycle, ``upd_taps``, the epoch, ``upd_taps_pre`` and ``upd_taps_off``,
``upd_snap_seq``, ``upd_tap_rdata`` for the current address and
``upd_sat_cnt``. It stamps each window beat with the epoch that zr_mimo
would report, from the outputs of zr_upd, and feeds that back on
``err_ep``. Every target runs the phases below, and fails unless each
directed case was reached.

* Random traffic at the reset settings.
* Every ``m`` and every ``k``, committed at random lane offsets (``m = 8``
  included at 4 lanes), and ``m`` changed from the largest value to 1 and
  back with updates in flight.
* Random rungs on ``err_rung`` with start steps 0 to 15 committed at random
  offsets, so that both the ladder step and the final step are used.
* Freeze of each filter and of all four, and leakage shifts 1 to 15 with
  zero error, so that leakage ties are hit.
* Host writes of every coefficient with rounding ties and out-of-range
  values, loaded by a preload commit and read back through a snapshot.
* A preload commit at lane offset ``L/2 + 1`` (``upd_taps_pre`` and
  ``upd_taps_off`` 12 cycles after ``csr_sb``).
* Snapshots while the taps move, stale epochs on single slots, and a
  reacquisition followed 1 to 4 beats later by a preload commit.
* Alternating update ties on an hxx tap with ``bw = 10``, which must come
  back to its start value, and the narrowest tap driven into saturation in
  both directions.
* A reset in mid-traffic.

=================== =========================================================
Make target         Configuration
=================== =========================================================
test-upd-l8-test    8 lanes, test tap table
test-upd-l8-ref     8 lanes, reference tap table
test-upd-l4-test    4 lanes, test tap table
test-upd-l4-ref     4 lanes, reference tap table
=================== =========================================================

With the reference table every tap has ``bw = 15`` and 16 stored bits, so
update ties, host-write ties and host-write saturations cannot occur and are
not required there.
