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
The slot's term is ``e conj(r)`` as an exact integer with LSB ``2^-19``:

.. code-block:: text

   T_re = EI RI + EQ RQ        (26 bits signed)
   T_im = EQ RI - EI RQ        (26 bits signed)

Each slot brings its own settings (see Settings): ``msel_i``, ``step_i``,
``start_i`` and ``freeze_i``. Its step exponent follows the step ladder:

.. code-block:: text

   k_i = min(start_i + r, step_i)

where ``r`` is ``err_rung`` of the beat. After a restart of the ladder in
zr_err, the step is therefore ``2^-start`` for the first rung and is halved
after every rung until it reaches ``2^-step``. With ``start >= step``, or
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
8     Errors of the beat on ``err_*``, window samples at the end of the
      internal delay
9     Stage 1 holds the exact slot sums of each setting copy
10    Stage 2 holds ``delta``, rounded and saturated
11    ``upd_taps`` shows ``H'`` (``ZR_LAT_UPD`` = 3 from ``err_*``)
12    ``upd_sat_cnt`` counts the saturations of that write
===== ===================================================================

The epoch comparison uses the tap epoch of cycle 10, the cycle before the
write is visible. A slot stamped with an older epoch contributes nothing.
The hardware compares in cycle 8 and discards the whole update if an event
becomes visible in cycles 9 to 11. This gives the same result, because the
epoch never returns to an old value within the loop.

Tap events
----------

zr_upd delays ``csr_sb`` by ``ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN -
ZR_LAT_DIST - 1`` = 11 cycles. When the delayed sideband has ``vld`` high in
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
3     Normal update       From the update pipeline, per filter, as above.
===== =================== ====================================================

A higher event discards a lower one in the same cycle. A discarded update is
lost, as are the updates still in the pipeline. Room is left in the order
for the polarization-singularity reinit between the preload commit and the
normal update.

The epoch is a 5-bit counter, reset to 0, that wraps from 31 to 0. It is
shown on ``upd_epoch`` and ``upd_taps_ep`` in the same cycle as the taps it
belongs to.

The start set is the preload loaded by the last preload commit since reset.
Until the first preload commit, it is the centre-spike set: real part of
coefficients 10 (hxx) and 73 (hyy) equal to ``satW(rsym(spike, 15 - bw))``,
every other part 0. ``spike`` is the active copy of ``csr_upd_spike``.
After reset the tap register holds the centre-spike set of
``ZR_RST_SPIKE``.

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

The spike has its own active copy, loaded from ``csr_upd_spike`` by any
commit marker on the delayed ``csr_sb``. A reacquisition in the same cycle
uses the value from before the commit. ``m``, ``k``, the ladder start,
freeze and leakage are sampled in the cycle the commit beat is on ``err_*``, and the spike in the
cycle the delayed sideband carries the marker.

Reset
-----

``rst_n`` resets the tap register to the centre-spike set of
``ZR_RST_SPIKE`` and the start set to the centre-spike rule. It clears the
preload and snapshot buffers, the epoch, ``upd_snap_seq``, ``upd_sat_cnt``
and every sideband and valid bit, and it loads the reset values into the
active settings. The sample delay and the update pipeline data are not
reset.

Checks
------

The bound checker ``zr_upd_chk`` (in ``dv/unit/upd``) asserts that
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
