zr_err: equalizer error
=======================

zr_err picks the update lanes out of each equalizer output beat and computes
the blind error that drives the tap update. It works on ``U`` update slots,
where ``U = ZR_UPD_LANES = min(8, L)``. Each slot and polarization gets one
complex error in Q2.10. The error is CMA for a committed number of beats after
a start, and radius-directed (RDE) after that.

Every radius is offset by an amplitude loop of each output, which holds the
signal part of the equalizer output at the nominal constellation size at any
SNR. zr_err also counts the rungs of the step ladder, with which zr_upd
starts with a large step and reduces it after every committed number of
beats.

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
mimo_ep        in     L x 5        Tap epoch of each lane, lane ``j`` at ``[5j +: 5]``
csr_fmt        in     1            Modulation format (0 QPSK, 1 16QAM)
csr_cma_beats  in     16           Length of the CMA phase in valid beats
csr_cma_r2     in     16           CMA radius squared for 16QAM, unsigned Q2.14
csr_qpsk_r2    in     16           Radius squared for QPSK, unsigned Q2.14
csr_qam_r2a    in     16           Inner 16QAM radius squared, unsigned Q2.14
csr_qam_r2b    in     16           Middle 16QAM radius squared, unsigned Q2.14
csr_qam_r2c    in     16           Outer 16QAM radius squared, unsigned Q2.14
csr_qam_thr_lo in     16           Threshold between inner and middle ring, unsigned Q2.14
csr_qam_thr_hi in     16           Threshold between middle and outer ring, unsigned Q2.14
csr_amp_shift  in     4            Amplitude loop gain ``2^-s``, 0 turns the loop off
csr_amp_qam    in     16           Amplitude target for 16QAM, unsigned Q2.14
csr_amp_qpsk   in     16           Amplitude target for QPSK, unsigned Q2.14
csr_rung_beats in     16           Valid beats per rung of the step ladder, 0 is off
err_xi         out    U x 13       Error X real, slot ``i`` at ``[13i +: 13]``, Q2.10
err_xq         out    U x 13       Error X imaginary
err_yi         out    U x 13       Error Y real
err_yq         out    U x 13       Error Y imaginary
err_sb         out    ZR_SB_W      ``mimo_sb`` of the same beat
err_ep         out    U x 5        Tap epoch of each slot, slot ``i`` at ``[5i +: 5]``
err_rde        out    1            The beat on ``err_*`` was computed in RDE mode
err_rung       out    4            Step-ladder rung of the beat on ``err_*``
============== ====== ============ ==============================================

Update slots
------------

Slot ``i`` (0 to ``U - 1``) reads lane

.. math::

   \mathrm{lane}(i) = \left\lfloor \frac{2 i (L - 1) + (U - 1)}{2 (U - 1)} \right\rfloor

which is ``i (L - 1) / (U - 1)`` rounded to the nearest integer. Ties cannot
occur because ``L`` is a multiple of 4. The slots cover the first and the
last lane of every beat.

===== =====================================
L     Lanes of slots 0 to U - 1
===== =====================================
4     0, 1, 2, 3
8     0, 1, 2, 3, 4, 5, 6, 7
12    0, 2, 3, 5, 6, 8, 9, 11
52    0, 7, 15, 22, 29, 36, 44, 51
===== =====================================

The slot's epoch on ``err_ep`` is the value of ``mimo_ep`` for its lane,
delayed with the data.

Error arithmetic
----------------

The operations below are carried out for each slot and each polarization
``p`` (X or Y) on the integer components ``ZI`` and ``ZQ`` of ``z_p`` (Q2.9,
so ``z = (ZI + j ZQ) 2^-9``). Every intermediate is exact until the final
rounding.

1. Power: ``P = ZI^2 + ZQ^2``, unsigned, 24 bits, LSB ``2^-18``.
2. Radius squared ``R2`` (16-bit unsigned Q2.14), chosen as follows.

   ============== ====== ==========================================
   Format         Mode   ``R2``
   ============== ====== ==========================================
   QPSK           any    ``qpsk_r2``
   16QAM          CMA    ``cma_r2``
   16QAM          RDE    ``qam_r2a`` if ``P < 16 thr_lo``,
                         else ``qam_r2b`` if ``P < 16 thr_hi``,
                         else ``qam_r2c``
   ============== ====== ==========================================

   The comparisons are exact because ``16 thr`` puts the Q2.14 threshold on
   the ``2^-18`` grid. A power equal to a threshold therefore takes the
   outer of the two radii. The tests are applied in the order given, so
   ``thr_lo > thr_hi`` is legal and selects ``qam_r2c`` for every power at
   or above ``thr_lo``.
3. Distance: ``D = 16 R2 + A_p - P``, signed, 25 bits, LSB ``2^-18``, where
   ``A_p`` is the radius offset of output ``p`` from the amplitude loop.
4. Product: ``EI = ZI D`` and ``EQ = ZQ D``, signed, 37 bits, LSB ``2^-27``.
5. Rounding: ``e = sat13((E + 2^16) >>> 17)``, which rounds half up to Q2.10.
   ``sat13`` clamps to -4096 .. 4095.

The result is ``e_p = z_p (R^2 + a_p - |z_p|^2)`` in Q2.10, and ``err_xi``,
``err_xq``, ``err_yi``, ``err_yq`` carry ``EI`` and ``EQ`` of X and Y after
rounding.

Amplitude loop
--------------

With noise on the output, the CMA and RDE errors balance at an output whose
signal part is smaller than the radii describe, because the noise adds to
``|z|^2`` on every ring. With the nearest-radius test at low SNR most
symbols then fall inside the inner ring, whose error pulls them further in,
and the output settles at about a third of its size at 14 dB and below.
The slicer of zr_dmap and the metric of zr_cpr assume the nominal levels, so
both need the signal part at its nominal size.

Each output therefore has a loop that estimates the size of its signal part
blindly from the second and fourth moments of ``|z|^2`` and offsets every
radius until that size is right. For a constellation with kurtosis
``kappa = E|s|^4 / (E|s|^2)^2`` (1.32 for 16QAM, 1 for QPSK) plus circular
Gaussian noise,

.. math::

   2 M_2^2 - M_4 = (2 - \kappa) S^2

where ``M_2`` and ``M_4`` are the means of ``|z|^2`` and ``|z|^4`` and ``S``
is the power of the signal part. The noise terms cancel exactly, so the
estimate holds at every SNR. The target ``T`` is ``(2 - kappa) S^2`` at the
nominal power, 17/64 for 16QAM (4352 in Q2.14) and 25/64 for QPSK (6400).
The loop integrates ``T - (2 M_2^2 - M_4)`` into a radius offset ``a_p``
that is added to every radius of the output, in CMA and in RDE and for both
formats.

The loop of output ``p`` works on the powers ``P`` of its ``U`` slots in
integers as follows. ``>>`` is an arithmetic shift right, ``u = log2 U``.

1. Moments of the beat: ``Q_i = P_i >> 8`` (16 bits, LSB ``2^-10``),
   ``S2 = sum Q_i`` and ``S4 = sum Q_i^2``.
2. Power average: ``M2 <- M2 + (((S2 << 8) >> u) - M2) >> 4``, 24 bits, LSB
   ``2^-18``. On a restart beat ``M2 <- (S2 << 8) >> u``.
3. Square: ``M2SQ <- (M2 >> 8)^2``, LSB ``2^-20``, taken every cycle from the
   ``M2`` of the cycle before.
4. Moment error: ``E = (T << 6) - 2 M2SQ + (S4 >> u)``, LSB ``2^-20``.
5. Integration: ``ACC <- sat40(ACC + (E << (20 - s)))``, where ``s`` is
   ``csr_amp_shift`` and ``sat40`` clamps to ``-2^39 .. 2^39 - 1``. On a
   restart beat, and on every beat with ``s = 0``, ``ACC <- 0``.
6. Offset: ``A_p = ACC >> 22``, 18 bits signed, LSB ``2^-18``, which limits
   ``a_p`` to plus or minus 0.5.

Steps 2 to 5 act only on valid beats and hold their registers otherwise.
The stages of the loop are fixed, so a beat's own data reaches ``A_p``
late.

===== ================================================================
Cycle Register written at the end of the cycle, for the beat whose
      power is in stage 2 in cycle 0
===== ================================================================
0     ``Q_i``, ``Q_i^2``, valid, restart, ``s`` and ``T`` of the beat
1     ``S2`` and ``S4``
2     ``M2`` (step 2) and ``E`` (step 4, with the ``M2SQ`` of cycle 2)
3     ``ACC`` (step 5)
===== ================================================================

``M2SQ`` is written in every cycle. A beat in stage 2 in cycle ``t`` uses
``A_p`` as it is in cycle ``t``, so it sees the data of the beats up to the
one four beats earlier. ``s`` and ``T`` travel with the beat, ``T`` chosen
by the beat's format (the committed format on a commit beat).

Step ladder
-----------

A second counter pair gives each beat a rung ``r`` (0 to 15) that zr_upd
turns into its step size (see the zr_upd chapter). The rung counter and a
16-bit beat counter are handled in stage 3 with the mode ladder:

1. A restart beat (as in Mode ladder) sees rung 0 and beat count 0.
2. The beat's rung on ``err_rung`` is 15 when the beat's ``rung_beats``
   ``R`` is 0, and the rung count otherwise.
3. After a valid beat whose rung count is below 15 and whose ``R`` is not
   0, the beat count is incremented. When it is then at or above ``R``, the
   rung count is incremented and the beat count cleared. At rung 15 and
   while ``R`` is 0 both hold.

After reset, a reacquisition, a preload commit and a format change you
therefore get ``R`` beats on each of rungs 0 to 14, and rung 15 from then on. ``err_rung`` is
delayed with the data like ``err_rde``, so a beat on ``mimo_*`` in cycle
``t`` shows its rung on ``err_rung`` in cycle ``t + 5``.

The test is at or above ``R`` rather than equal to it, so that a commit
that lowers ``R`` below the beat count of the running rung ends that rung
on the next valid beat. With an equality test the count would run on to its
16-bit wrap, about 65,000 beats. Turning the ladder off with ``R`` = 0 holds
both counts, so a later commit that turns it on again resumes on the rung
where it was turned off, and on rung 0 if it has been off since the last
restart. The beats shown as rung 15 while it is off do not count.

Pipeline
--------

``ZR_LAT_ERR`` is 5. A beat on ``mimo_*`` in cycle ``t`` is on ``err_*``,
``err_sb``, ``err_ep`` and ``err_rde`` in cycle ``t + 5``.

===== ================================================================
Stage Content of the register at its output
===== ================================================================
1     Gathered slots, sideband and slot epochs
2     ``P`` of each slot and polarization, the settings that apply to
      each slot and to the beat, and the beat's mode (see Mode ladder)
3     ``D``, after the commit select, the mode, the radius select and
      the amplitude offset
4     Partial products of ``ZI D`` and ``ZQ D``
5     Rounded and saturated ``e`` on ``err_*``
===== ================================================================

The data of a beat whose ``vld`` bit is low is passed through unchanged in
timing but carries no meaning, and zr_upd ignores it.

Mode ladder
-----------

A 16-bit counter ``n`` holds the number of valid beats since the last
restart, saturating at 65535. Each beat is handled in stage 3 as follows.

1. The beat is a restart beat when ``vld`` is high and ``reacq`` is high,
   or ``cmt`` and ``pre`` are high (a preload commit), or ``cmt`` is high and
   ``csr_fmt`` differs from the active format. A restart beat sees ``n = 0``.
2. The beat is computed in RDE mode when ``n >= N``, where ``N`` is the
   ``cma_beats`` value that applies to the beat (see Settings), and in CMA
   mode otherwise. Every slot of a beat uses the same mode.
3. After a valid beat, ``n`` becomes ``min(n + 1, 65535)``. After a beat with
   ``vld`` low it is unchanged.

After reset, ``n = 0``. With ``N = 2048`` you therefore get exactly 2048
valid beats in CMA after reset, after a reacquisition, after a preload
commit and after a format change, starting with the restart beat, and RDE
from the next one. With ``N = 0`` the error is RDE throughout. Raising ``N``
above ``n`` with a later commit returns the error to CMA until ``n`` reaches
the new value. A commit that keeps the format and loads no preload does not
restart the ladder, even if it changes the radii.

A preload replaces the taps to which the step and the amplitude loop had
settled, so the error starts again as after a reacquisition from the same
start set. Without the restart, a preload that lands while RDE runs leaves
RDE to acquire from the new taps at the small step of a late rung, and the
amplitude loop integrates the moments of an output that is still mostly
intersymbol interference, which it reads as a signal that is too small (see
Measured behaviour). If you preload taps that are already converged and want
RDE at the final step from the first beat, commit ``ERR_CMA_BEATS`` = 0 and
``UPD_LADDER`` START equal to ``UPD_CTRL`` STEP together with the preload.
Only the amplitude loop then starts again. Both settings stay active for
later restarts until you commit them back.

``err_rde`` is high for the beats computed in RDE mode.

A Y reinit also restarts the ladder. zr_err has a one-bit input
``upd_reinit_done`` from zr_upd. When it is high in cycle ``t``, the beat in
stage 2 in cycle ``t`` is a restart beat if it is valid. If that beat is not
valid, ``n`` is set to 0, so the next valid beat sees ``n = 0``.

The rung counters of the step ladder and the amplitude loop restart on every
valid restart beat, including one that a Y reinit makes. A Y reinit on a beat
that is not valid clears only ``n``.

The mode is decided while the beat is in stage 1 and registered for stage 2
twice, once for ``upd_reinit_done`` low and once for it high in the cycle
the beat is in stage 2. Every update slot takes both registers and picks one
with ``upd_reinit_done``, which is a register output of zr_upd. The radius
selection therefore starts from registers and the mode adds no cycle.

Settings
--------

zr_err keeps an active copy of every ``csr_*`` input, reset to the
``ZR_RST_*`` values in ``zr_cfg.vh``. ``csr_*`` is read only on a commit beat,
which is a beat whose sideband has ``vld`` and ``cmt`` high, with lane offset
``o``.

================== ===========================================================
Setting            Use on the commit beat
================== ===========================================================
Format             Slot ``i`` uses ``csr_fmt`` when ``lane(i) >= o``, and the
                   active copy otherwise
Radii, thresholds  Per slot, by the same rule as the format
CMA length         The whole beat uses ``csr_cma_beats``
Amplitude loop     The whole beat uses ``csr_amp_shift`` and the target of
                   ``csr_fmt``, ``csr_amp_qam`` and ``csr_amp_qpsk``
Rung length        The whole beat uses ``csr_rung_beats``
================== ===========================================================

After the commit beat the active copy holds the ``csr_*`` values, and every
later beat uses it in full. A commit beat that restarts the ladder is
computed in one mode for every slot. With a nonzero CMA length, the slots
below the offset therefore run CMA with the old format's radius and the
others with the new one. The format comparison in the
restart rule uses ``csr_fmt`` against the active format before the commit.
Markers on a beat with ``vld`` low are ignored. The ``csr_*`` inputs are
sampled one cycle after the commit beat is on ``mimo_*``, while it is in
stage 1, which the hold of the shadow bank covers. The active copy is
loaded in the same cycle. Each slot's format, radii and thresholds and the
settings of the whole beat are selected in stage 1 and registered, so that
the radius selection of stage 3 starts from registers.

Reset
-----

``rst_n`` clears the ladder counters, the amplitude loop (``M2``, ``M2SQ``,
``E``, ``ACC`` and its stage registers), the active settings and the
settings selected for stage 2 (to their reset values), the two mode
registers of stage 2 (RDE only when ``ZR_RST_CMA_BEATS`` is 0), the sideband, the rungs and the slot epochs in every stage. The data
registers of the error path are not reset.

Checks
------

The bound checker ``zr_err_chk`` (in ``dv/checkers``) asserts that
``err_sb`` equals ``mimo_sb`` delayed by ``ZR_LAT_ERR`` cycles, and that
from one valid error beat to the next ``err_rung`` holds, climbs by one,
returns to 0 or shows 15. After rung 15 any rung may follow, because a
commit can turn the ladder back on.

Measured behaviour
------------------

``make measure-float-cases`` replays the commit sequences of some top-level
tests at 8 lanes on the bit-accurate model (``dv/py/zr_link.py``) and on the
double-precision model (``dv/py/zr_float.py``), and prints the equalizer
SNR, the output SNR, the output amplitude and the quadrant changes of every
1,024 beats. The ``preload`` case loads the three spike sets of
``top-lock-preload`` at beats 2184, 3410 and 4637 on ``conv``. The table
gives the two blocks after the last preload that hold the scored window of
that test.

================ ============ =========== ========== ========= ========
Model            Beats        Equalizer   Output     Amplitude Quadrant
                              SNR (dB)    SNR (dB)             changes
================ ============ =========== ========== ========= ========
Bit-accurate     8192-9216    17.10       16.62      1.005     0
Bit-accurate     9216-10240   17.42       15.39      1.009     0
Double precision 8192-9216    17.24       16.54      1.004     0
Double precision 9216-10240   17.54       15.18      1.007     1
================ ============ =========== ========== ========= ========

The restart of the mode ladder, the step ladder and the amplitude loop on a
preload commit is needed. Without it the amplitude offset rose from 0.02 to
0.13 after the preloads and decayed over several thousand beats, and the
bit-accurate output fell to 13.79 and 10.03 dB in these blocks with 6 and 24
quadrant changes (10.66 dB and 16 changes in double precision). With it, the
equalizer reaches the SNR of a cold start (17.16 dB in beats 7168 to 8192 of
the ``cold`` case) and the output amplitude stays within 1 %. The output SNR
in beats 9216 to 10240 stays below the 16.5 dB floor of ``top-lock-preload``
in both models while the equalizer is at 17.4 to 17.5 dB, which places the
rest of the loss in carrier recovery on that part of the channel (Known
issues).

The convergence runs load no preload, so the restart does not change them.
On earlier RTL ``make measure-conv MEASURE_CONV_SETS=reset
MEASURE_SET="DMAP_CTRL=0x20"`` at 52 lanes gave the figures below with and
without the restart. Measured results gives the figures of this release.

=========== ========== ============ ==============================
Channel     SNR        Steady state Reached within 0.5 dB (symbol)
=========== ========== ============ ==============================
conv        equalizer  17.62 dB     227,328
conv        output     17.29 dB     401,408
conv-qpsk   equalizer  17.65 dB     135,168 after the commit
conv-qpsk   output     17.35 dB     190,464 after the commit
=========== ========== ============ ==============================

Unit tests
----------

The testbench drives random and directed beats and compares every output in
every cycle with a reference written from this chapter. It fails unless the
directed cases below were reached. It also checks that ``err_sb``, ``err_ep`` and ``err_rung`` read 0 in reset
and until the first beat after reset reaches the outputs.

=================== =========================================================
Make target         What it checks
=================== =========================================================
test-err-l4         Slot map at 4 lanes, random beats over the full Q2.9
                    range (rounding ties and saturation both ways), commits
                    of random radii and format at every lane offset, powers
                    exactly on both thresholds and one LSB of the threshold
                    away, ladders of 5, 9, 1 and 7 CMA beats after a
                    reacquisition, a format change and a preload commit,
                    with invalid beats in between, and random preload
                    markers on the random commits, which also draw the
                    amplitude loop gain and targets and the rung length.
                    Every commit changes ``csr_*`` in the cycle its beat is
                    in stage 2, which must not reach the result. The step
                    ladder is checked on ``err_rung`` after ``R`` drops from
                    40 to 10 on beat 31 of rung 0 (rung 2 eight beats after
                    the commit), while ``R`` is 0 (rung 15), after ``R`` goes
                    from 0 to 8 on rung 2 (rung 3 two beats after the four
                    that follow the commit), and after a preload with
                    ``R`` = 3
test-err-l8         The same at 8 lanes
test-err-l52        The same at 52 lanes, and the slot map 0, 7, 15, 22, 29,
                    36, 44, 51
test-err-model-l4   Every output against the C model in every cycle at 4
                    lanes, with random commits of every setting, preload
                    markers on a quarter of them, amplitude loop gains 0
                    to 15 and random targets. Fails unless a preload was
                    drawn, the offset was seen at both limits and between
                    them, and a beat was seen on a middle rung
test-err-model-l8   The same at 8 lanes
=================== =========================================================
