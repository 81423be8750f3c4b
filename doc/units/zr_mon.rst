zr_mon: monitor
===============

zr_mon sits beside the data path and watches four of its streams. On the
phase-corrected symbols it measures, per polarization, the error power
against the hard decisions and the power of the decisions, and derives the
SNR and the LLR scale for zr_dmap. It declares equalizer, carrier and timing
lock with hysteresis over consecutive blocks, detects loss of signal from the
beat power of zr_fe, and detects a polarization singularity on the equalizer
outputs, for which it requests the Y reinit in zr_upd. It never changes a
beat of the data path. Its effect on the other units goes through four
outputs: ``mon_llr_scale`` and ``mon_llr_scale_cmt`` to zr_dmap, ``mon_los``
to zr_csr, which turns it into reacquisition on the input sideband, and
``mon_sing_req`` to zr_upd.

In this chapter ``L`` is the lane count, ``>>`` is a logical and ``>>>`` an
arithmetic shift right, ``sat_N(v)`` clamps ``v`` to the range of an
``N``-bit unsigned number, and ``clz32(v)`` is the number of leading zero
bits of a nonzero 32-bit value. All sums are exact.

Ports
-----

================= ====== ============ ==============================================
Port              Dir    Width        Function
================= ====== ============ ==============================================
clk               in     1            DSP clock
rst_n             in     1            Asynchronous reset, active low
fe_pow            in     24           Power of the beat on ``fe_*``
csr_sb            in     ZR_SB_W      Input beat sideband, for the early view of tap
                                      events
fe_sb             in     ZR_SB_W      Sideband of the beat on ``fe_*``
tr_fine           in     16           Fine phase ``mu`` of the beat on ``tr_*``
tr_sat            in     1            That beat used a saturated fine phase
tr_sb             in     ZR_SB_W      Sideband of the beat on ``tr_*``
mimo_xi           in     L x 12       Equalizer output X real, Q2.9
mimo_xq           in     L x 12       Equalizer output X imaginary
mimo_yi           in     L x 12       Equalizer output Y real
mimo_yq           in     L x 12       Equalizer output Y imaginary
mimo_sb           in     ZR_SB_W      Sideband of the beat on ``mimo_*``
cpr_xi            in     L x 12       Phase-corrected X real, Q2.9
cpr_xq            in     L x 12       Phase-corrected X imaginary
cpr_yi            in     L x 12       Phase-corrected Y real
cpr_yq            in     L x 12       Phase-corrected Y imaginary
cpr_sb            in     ZR_SB_W      Sideband of the beat on ``cpr_*``
cpr_slip_cnt      in     8            Slips in the beat on ``cpr_*``
csr_fmt           in     1            Modulation format (0 QPSK, 1 16QAM)
csr_mon_*         in     see below    Shadow values of the monitor settings
mon_llr_scale     out    8            LLR scale for zr_dmap, unsigned Q4.4
mon_llr_scale_cmt out    8            LLR scale at the committed gain, for the lanes
                                      of a commit beat from its offset
mon_los           out    1            Loss of signal is asserted
mon_sing_req      out    1            One-cycle request for the Y reinit
mon_snr_x         out    16           SNR of X, unsigned Q10.6
mon_snr_y         out    16           SNR of Y
mon_err_pow_x     out    32           Error power of X per beat, LSB 2^-18
mon_err_pow_y     out    32           Error power of Y
mon_sig_pow_x     out    32           Decision power of X per beat, LSB 2^-18
mon_sig_pow_y     out    32           Decision power of Y
mon_tr_act        out    16           Fine-phase activity of the last timing block
mon_blk_slips     out    16           Slips of the last carrier block
mon_snr_seq       out    16           Number of SNR estimates since reset, wraps
mon_eq_lock       out    1            Equalizer lock
mon_car_lock      out    1            Carrier lock
mon_tim_lock      out    1            Timing lock
mon_sing_hold     out    1            The singularity hold-off is running
mon_snr_stb       out    1            High for one cycle when ``mon_snr_*`` change
================= ====== ============ ==============================================

Settings
--------

================== ===== ======================== ======================================
Setting            Width Reset value              Meaning
================== ===== ======================== ======================================
csr_mon_blk        4     8                        Block of ``2^max(blk, 6)`` valid beats
csr_mon_los_en     1     1                        Loss-of-signal detection on
csr_mon_sing_en    1     1                        Singularity detection on
csr_mon_lock_n     4     3                        Good blocks to declare lock
csr_mon_unlock_n   4     3                        Bad blocks to declare loss of lock
csr_mon_los_lo     16    64                       Low power threshold, per lane
csr_mon_los_hi     16    128                      High power threshold, per lane
csr_mon_los_on     16    256                      Low beats to assert loss of signal
csr_mon_los_off    16    256                      High beats to release it
csr_mon_eq_thr     8     26                       Equalizer lock, error to signal ratio
                                                  times 256
csr_mon_slip_max   8     0                        Carrier lock, most slips per block
csr_mon_tr_thr     16    2048                     Timing lock, most activity per beat
csr_mon_sing_thr   8     230                      Singularity, ``|rho|^2`` times 256
csr_mon_sing_hold  16    4096                     Hold-off in valid beats
csr_mon_llr_gain   8     128                      LLR scale per SNR, Q0.8
================== ===== ======================== ======================================

A count setting of 0 (``lock_n``, ``unlock_n``, ``los_on``, ``los_off``) acts
as 1. A block setting below 6 acts as 6, so that every block is at least 64
beats long, which is longer than the SNR computation.

zr_mon keeps one active copy of these settings. It takes the ``csr_mon_*``
values at the edge that ends a cycle in which ``cpr_sb`` shows ``vld`` and
``cmt``, so a commit reaches the monitor when its marker has passed the last
stream that the monitor reads. The loss-of-signal detector, the hold-off
load, the lock counts (``lock_n``, ``unlock_n``) and the LLR gain use the
active copy of the cycle in which they act. Every block copies the other
settings it uses (``blk``, the thresholds and ``sing_en``) from the active
copy in the cycle in which its first beat reaches the block stage, so no block
mixes settings. The block stage is reached 8 cycles after a beat is on ``cpr_*`` or
``mimo_*`` and 1 cycle after it is on ``tr_*``.

The format of each symbol follows zr_dmap: zr_mon keeps an active copy of
``csr_fmt``, and on the beat on ``cpr_*`` that carries ``cmt`` lanes
``j >= off`` use ``csr_fmt`` and lanes ``j < off`` the active copy, which then
takes ``csr_fmt`` for every later beat.

Blocks
------

Each of the three block estimators (SNR on ``cpr_*``, timing activity on
``tr_*``, singularity on ``mimo_*``) counts the valid beats of its own stream.
A beat with ``vld`` 0 is skipped and changes nothing. A restart beat (``vld``
and ``reacq`` both 1, and for the singularity estimator also ``vld``, ``cmt``
and ``pre``) discards the block in progress. In the SNR and timing estimators
it is the first beat of a new block, and in the singularity estimator it
starts the hold-off (see below). Otherwise the first valid beat after a
completed block starts a new block. A block is complete after ``N = 2^max(blk, 6)`` valid beats, with
``blk`` copied at its first beat.

While loss of signal is asserted every input beat carries ``reacq``, so no
block completes and every estimate keeps its last value.

SNR and error power
-------------------

Each symbol on ``cpr_*`` with axes ``I`` and ``Q`` (12-bit integers, Q2.9) is
decided per axis with the hard decision of zr_dmap:

============ ======================== ==========================
Format       Axis value ``v``         Decision ``d(v)``
============ ======================== ==========================
16QAM        ``v >= 256``             384
16QAM        ``0 <= v < 256``         128
16QAM        ``-256 < v < 0``         -128
16QAM        ``v <= -256``            -384
QPSK         ``v >= 0``               288
QPSK         ``v < 0``                -288
============ ======================== ==========================

The error energy of the symbol is ``(I - d(I))^2 + (Q - d(Q))^2`` and its
decision energy is ``d(I)^2 + d(Q)^2``, both with LSB 2^-18. Over a block,
``E`` is the sum of the error energies and ``D`` the sum of the decision
energies of all ``L`` lanes of every beat, per polarization. Then

.. code-block:: text

   Pe  = sat_32(E >> b)          mon_err_pow, per-beat error energy
   Ps  = sat_32(D >> b)          mon_sig_pow, per-beat decision energy
   n   = clz32(Pe)
   En  = Pe << n                 2^31 <= En < 2^32
   R   = recip(En)               min(65535, floor(2^47 / En))
   P   = Ps * R                  exact, 48 bits
   SNR = min(65535, (P + 2^(40 - n)) >> (41 - n))

where ``b = max(blk, 6)``. ``SNR`` is the linear ratio ``Ps / Pe`` in unsigned
Q10.6, so 64 is 0 dB and 65535 is 30.1 dB. When ``Pe`` is 0, ``SNR`` is
65535. ``recip`` is the serial reciprocal below with ``DEN_W`` = 32,
``QUO_W`` = 16 and ``POW`` = 47. The two polarizations are computed in
parallel by two instances.

LLR scale
---------

The LLR scale for a gain ``G`` follows from the last SNR of both
polarizations:

.. code-block:: text

   scale(G) = min(255, (G * (SNRx + SNRy) + 2^14) >> 15)

where ``SNRx`` and ``SNRy`` are the values on ``mon_snr_x`` and
``mon_snr_y``. With the reset gain of 0.5, an SNR of 18 dB on both
polarizations gives a scale of 32, which is 2.0.

The gain is not copied per block. It switches with the commit marker, per
lane, like ``LLR_SCALE`` in zr_dmap, and it is applied to the last SNR. At
the edge that ends cycle ``t``, with the SNR values of cycle ``t``:

* ``mon_llr_scale`` is loaded with ``scale(G)``, where ``G`` is
  ``csr_mon_llr_gain`` when ``cpr_sb`` shows ``vld`` and ``cmt`` in cycle
  ``t`` and the active gain otherwise. This is the gain that is active from
  cycle ``t + 1``.
* ``mon_llr_scale_cmt`` is loaded with ``scale(csr_mon_llr_gain)``.

Until the first cycle with ``mon_snr_stb`` high after reset, both are loaded
with ``ZR_RST_LLR_SCALE`` (32) instead, and reset sets them to 32. zr_dmap takes
``mon_llr_scale_cmt`` for the lanes ``j >= off`` of the beat on ``cpr_*``
that carries ``cmt``, and ``mon_llr_scale`` for every other lane (see
Timing). The shadow bank stays locked from the arm until the commit marker
has left zr_dmap, so ``csr_mon_llr_gain`` holds the committed gain for many
cycles before the commit beat reaches ``cpr_*``. A commit of the gain at
symbol ``S`` therefore scales every symbol from ``S`` on with the new gain
and every symbol before ``S`` with the old one, both applied to the same
SNR.

Lock
----

Each lock state has its own hysteresis counter. A block is good or bad as
follows.

============ ========= ============================================================
Lock         Stream    Good block
============ ========= ============================================================
Equalizer    ``cpr_*`` ``256 * Pe < eq_thr * Ps`` on both polarizations
Carrier      ``cpr_*`` The sum of ``cpr_slip_cnt`` over the block is at most
                       ``slip_max``
Timing       ``tr_*``  ``A <= tr_thr`` and no beat of the block had ``tr_sat`` 1
============ ========= ============================================================

The timing activity ``A`` measures how much the fine phase moves apart from
a steady drift. For each valid beat on ``tr_*`` with fine phase ``mu``, the
term is ``|mu - 2 mu1 + mu2|``, where ``mu1`` and ``mu2`` are the fine phases
of the two previous valid beats. After reset and on a restart beat the
history is empty, so the restart beat and the next valid beat add 0 (the
history does not restart at a block boundary). ``A = min(65535, (sum of the terms) >> b)``, and it is shown on
``mon_tr_act``. The slip sum of the carrier block is shown, saturated to 16
bits, on ``mon_blk_slips``.

A lock state that is 0 becomes 1 after ``lock_n`` good blocks in a row. A lock
state that is 1 becomes 0 after ``unlock_n`` bad blocks in a row. A block of
the other kind resets the run count to 0. A restart beat of the stream sets
the lock state and its run count to 0, and the evaluation of any block of that
stream that ended before the restart beat and has not been evaluated yet is
dropped. Only the lock step of such a block is dropped. Its outputs still
appear at the cycles that Timing gives. This happens at the edge at which
the restart beat reaches the block stage, so for a restart beat on ``cpr_*`` in cycle ``m`` the equalizer and
carrier lock read 0 from cycle ``m + 9``, and for one on ``tr_*`` in cycle
``m`` the timing lock reads 0 from cycle ``m + 2``. Reset clears all three
lock states.

Loss of signal
--------------

The detector looks at every beat on ``fe_*`` whose ``vld`` is 1. The beat is
low when ``fe_pow < los_lo * L`` and high when ``fe_pow > los_hi * L``. The
thresholds are per lane, so the same values work at every lane count.
``los_hi`` must be at least ``los_lo``.

* While ``mon_los`` is 0, a run counter counts low beats in a row and a beat
  that is not low sets it to 0. At the ``los_on``-th low beat in a row,
  ``mon_los`` rises and the counter is set to 0.
* While ``mon_los`` is 1, the counter counts high beats in a row and a beat
  that is not high sets it to 0. At the ``los_off``-th high beat in a row,
  ``mon_los`` falls and the counter is set to 0.
* While ``los_en`` is 0, ``mon_los`` and the counter are 0.

The decision for the beat on ``fe_*`` in cycle ``c`` shows on ``mon_los`` in
cycle ``c + 1``. Between the two thresholds a beat neither asserts nor
releases, which gives the hysteresis.

While ``mon_los`` is 1, zr_csr sets ``reacq`` on every beat of ``csr_sb``, as
given in the interface specification under Loss of signal and the Y reinit.
Every unit already treats such a beat as a reacquisition, so the taps stay at
the start set, zr_tr, zr_foe and zr_cpr stay cleared, and the mode ladder
stays in CMA. The last beat that carries ``reacq`` is the reacquisition from
which all of them start together, and the output keeps flowing at full rate
throughout.

Polarization singularity
------------------------

Over a block of beats on ``mimo_*``, with ``x = xi + j xq`` and
``y = yi + j yq`` per lane (12-bit integers), the estimator sums

.. code-block:: text

   Cr = sum (xi yi + xq yq)       Ci = sum (xq yi - xi yq)
   Px = sum (xi^2 + xq^2)         Py = sum (yi^2 + yq^2)

over all ``L`` lanes of the block's beats. ``Cr + j Ci`` is the sum of
``x conj(y)``. The sums are normalized to 16 bits and compared without a
divide:

.. code-block:: text

   s   = max(0, bitlength(Px | Py) - 16)
   cr  = Cr >>> s     ci = Ci >>> s     px = Px >> s     py = Py >> s
   singular = 256 * (cr^2 + ci^2) > sing_thr * px * py

``bitlength(v)`` is the position of the highest set bit plus one, and 0 for
``v = 0``. With the reset threshold a singularity is declared when the
squared correlation of the two outputs exceeds 0.9.

When a block is singular and the block's ``sing_en`` is 1, ``mon_sing_req`` is
high for one cycle, the singularity is counted in ``CNT_SING`` and the
``SING`` interrupt is raised. At the same edge the hold-off counter is loaded
with the active ``sing_hold`` and the block in progress is discarded, with
the beat that reaches the block stage at that edge. The
hold-off counts down by one on every valid beat on ``mimo_*``. A beat that
arrives while it is above 0 does not enter a block, so the next block starts
with the first valid beat after ``sing_hold`` valid beats. A restart beat
(reacquisition, or a preload commit with ``cmt`` and ``pre``) also loads the
hold-off, does not enter a block itself, discards the block in progress and
drops the evaluation of any block that ended before it and has not yet led
to a request. Reset loads the hold-off with the reset value 4096.
``mon_sing_hold`` is high while the hold-off is above 0.

A restart reaches the tap register before its beat reaches zr_mon on
``mimo_*``. zr_upd writes a reacquisition or a preload commit at the end of
the cycle 15 cycles after its beat is on ``csr_sb``, while the beat is on
``mimo_*`` 21 cycles after ``csr_sb`` and reaches the block stage 8 cycles
later. The singularity estimator therefore also takes every restart early.
It delays the restart condition of ``csr_sb`` (``vld`` and ``reacq``, or
``vld``, ``cmt`` and ``pre``) by 14 cycles, so that a restart beat on
``csr_sb`` in cycle ``e`` acts at the block stage in cycle ``e + 14``, one
cycle before zr_upd writes it. There it does what a restart beat does:
it loads the hold-off, discards the block in progress with the beat that
reaches the block stage in that cycle, and drops the evaluation of any block
that ended before it and has not yet led to a request. The beats that reach
the block stage after it and before the restart beat itself (cycles
``e + 15`` to ``e + 28``, filtered with the taps before the event) count
down the hold-off and enter no block while it is above 0. The restart beat
acts again when
it reaches the block stage in cycle ``e + 29``, which reloads the hold-off
and discards whatever entered a block in between, so that with a short
hold-off no block mixes beats from before and after the event.

The window follows from this. Take a block whose first beat reaches the
block stage in cycle ``f`` and whose last beat is on ``mimo_*`` in cycle
``c``, so that its request would be high in cycle ``r = c + 13``. Because a
block has at least 64 beats, ``f <= c - 55``. A restart beat on ``csr_sb`` in
any cycle from ``f - 14`` to ``c - 2`` drops the request: its early restart
reaches the block stage from cycle ``f`` to ``c + 12``, and zr_upd writes it
at the end of cycle ``r`` at the latest. Seen on ``mimo_*``, every restart
beat from cycle ``f + 7`` to ``c + 19`` drops the request. A restart beat on
``csr_sb`` from cycle ``c - 1`` on (on ``mimo_*`` from ``c + 20`` on) is
written at the end of cycle ``r + 1`` or later. The request is then output,
counted and raises the interrupt, and the event cancels the reinit inside
zr_upd. So no reinit and no request follow from a block measured before a
reacquisition or a preload commit that zr_upd wrote in or before the
request's cycle.

zr_mon does not wait for the reinit. The hold-off must be long enough for
the reinit engine in zr_upd and for the equalizer to settle on the new Y
filters.

Timing
------

The table gives the cycle in which each output changes, counted from the
cycle ``c`` in which the last beat of a block is on the stream's ports.

======================================================= ==========
Output                                                  Cycle
======================================================= ==========
``mon_los`` (beat on ``fe_*`` in cycle ``c``)           ``c + 1``
``mon_tr_act``, ``mon_tim_lock``                        ``c + 3``
``mon_err_pow_*``, ``mon_sig_pow_*``, ``mon_blk_slips`` ``c + 10``
``mon_eq_lock``, ``mon_car_lock``                       ``c + 11``
``mon_sing_req`` high, hold-off loaded                  ``c + 13``
``mon_snr_*``, ``mon_snr_seq``, ``mon_snr_stb`` high    ``c + 24``
``mon_llr_scale``, ``mon_llr_scale_cmt``                ``c + 25``
``mon_llr_scale`` (commit beat on ``cpr_*`` in ``c``)   ``c + 1``
======================================================= ==========

For the singularity, a restart beat that is on ``mimo_*`` in cycle ``m``
reaches the block stage in cycle ``m + 8``, which is also when the last beat
of a block in cycle ``c`` reaches it (``c + 8``). A restart at the block
stage in cycles ``c + 9`` to ``c + 12`` drops the request, whether it comes
from ``mimo_*`` or early from ``csr_sb``. When
``mon_sing_req`` is set at the edge that ends cycle ``c + 12``, the beats that
reached the block stage in cycles ``c + 9`` to ``c + 12`` are discarded with
their block. The early restart of a beat on ``csr_sb`` in cycle ``e``
reaches the block stage in cycle ``e + 14`` (see Polarization singularity).

A lane of the beat on ``cpr_*`` in cycle ``t`` that selects the estimated
scale in zr_dmap uses ``mon_llr_scale`` of cycle ``t``, or
``mon_llr_scale_cmt`` of cycle ``t`` when the beat carries ``cmt`` and the
lane is ``j >= off``. A new SNR from the block whose last beat was on
``cpr_*`` in cycle ``c`` is therefore first used by lane 0 of the beat on
``cpr_*`` in cycle ``c + 25``, and every symbol of that beat and of later
beats uses it. A gain committed on the beat in cycle ``t`` is used by lanes
``off`` and up of that beat and by every lane of the later beats.

Counters and interrupts
-----------------------

zr_csr counts the monitor's events in the 64-bit counters and raises its
interrupts (see the register map):

============ ==============================================================
Counter      Counts
============ ==============================================================
CNT_SYM      ``L`` for every beat on ``dmap_sb`` with ``vld`` 1, so it is the
             number of symbols delivered to the FEC port
CNT_LOS      Rising edges of ``mon_los``
CNT_REACQ    Reacquisitions, counted at their first beat on ``csr_sb``
CNT_SING     Cycles with ``mon_sing_req`` high
============ ==============================================================

A reacquisition is a run of beats on ``csr_sb`` that carry ``reacq``, in
which beats with ``cmt`` (which never carry ``reacq``) do not break the run.
A beat with ``reacq`` is counted when the last beat before it without ``cmt``
did not carry ``reacq``. A loss of signal is therefore one reacquisition
however long it lasts, and a host REACQ that falls inside it is not counted
again. The slip and saturation counters (``CNT_TAP_SAT``, ``CNT_TR_SAT``,
``CNT_SLIP``) stay where they are, as 32-bit saturating counters cleared by
CNT_CLR, because software clears them after it has handled the fault. The
64-bit counters are free-running and only a reset clears them. Each counter
counts at the edge that ends the cycle of its event.

Serial reciprocal
-----------------

``zr_recip`` in ``rtl/common`` computes a reciprocal two quotient bits per
cycle, with three compare-subtracts side by side and no divide. The Y reinit
engine in zr_upd uses it too.

========= ======= ==============================================================
Parameter Default Meaning
========= ======= ==============================================================
DEN_W     32      Width of the divisor ``den``
QUO_W     32      Width of the result, even
POW       63      The result is ``floor(2^POW / den)``,
                  ``QUO_W <= POW < QUO_W + DEN_W``
========= ======= ==============================================================

====== ====== ======= ==========================================================
Port   Dir    Width   Function
====== ====== ======= ==========================================================
clk    in     1       Clock
rst_n  in     1       Asynchronous reset, active low
start  in     1       Start a computation with ``den``
den    in     DEN_W   Divisor, sampled with ``start``
busy   out    1       A computation is running
done   out    1       High for one cycle when ``quo`` is ready
quo    out    QUO_W   ``min(2^QUO_W - 1, floor(2^POW / den))``, all ones for 0
====== ====== ======= ==========================================================

With ``start`` high in cycle ``c``, ``busy`` is high in cycles ``c + 1`` to
``c + QUO_W/2``, ``done`` is high in cycle ``c + QUO_W/2 + 1`` and ``quo``
holds the result from that cycle until the cycle after the next start. A
start while ``busy`` abandons the running computation and begins again. The
result saturates exactly when ``den <= 2^(POW - QUO_W)``. Reset clears
``quo`` to 0 and ``busy`` and ``done`` to 0.

Pipeline
--------

Every tile boundary of zr_mon is registered. Each lane of the singularity
detector (zr_mon_sing_lane) registers its four samples and forms the
correlation and the two powers in the next cycle, each as one sum of two
products whose partial products share a compressor tree and one
carry-propagate adder. The SNR detector (zr_mon_snr) registers the beat on
``cpr_*`` with the format of each lane and the committed LLR gain. Each pair
of lanes of a polarization (zr_mon_snr_pair) slices and forms the errors in
the next cycle, and then squares the errors of its two lanes and sums the
four squares in one stage, again as one compressor tree.
Five adder levels then sum the pairs of the beat. The block stage stays 8
cycles after the beat. The committed gain is taken a cycle before the
commit beat, which is exact because the bank holds it from the arm of a
commit to its completion.

Reset
-----

Reset clears every block, sum, counter, lock state, ``mon_los`` and the SNR
and power outputs to 0, sets ``mon_llr_scale`` and ``mon_llr_scale_cmt`` to
32, clears the delayed restarts of ``csr_sb``, loads the register of the
committed LLR gain with its reset value, loads the hold-off with 4096 and loads the active settings with their reset values. There is one
clock domain, so this is the only reset.

Unit tests
----------

=================== ============================================== =====================
Target              Checks                                         Result
=================== ============================================== =====================
test-mon-recip      20,000 divisors, saturation, restart while     Exact, ``done`` after
                    busy, outputs in and after reset, reset while  ``QUO_W/2 + 1``
                    busy, start in the first cycle after reset
test-mon-l4/l8      Every output in every cycle against a          Exact
                    reference of this chapter written in the
                    testbench: noisy 16QAM and QPSK beats with
                    valid gaps, format commits at lane offsets,
                    setting commits, reacquisitions, power steps
                    through both thresholds, correlated and
                    independent polarizations, preload markers,
                    gain commits with both scale outputs, and
                    restarts on ``csr_sb`` placed at
                    every cycle from 30 before to 2 after the
                    cycle of a request
=================== ============================================== =====================
