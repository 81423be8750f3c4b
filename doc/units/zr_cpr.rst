zr_cpr: carrier phase
=====================

zr_cpr removes the remaining carrier phase with a feedforward blind phase
search (BPS) on each polarization. Every beat is cut into four sub-blocks of
``L/4`` symbols. For each sub-block, 32 test phases spread over a quarter turn
are scored by the summed squared distance of the rotated symbols to their
nearest constellation point, over a window of sub-blocks centred on it. The
best test phase is unwrapped across sub-blocks, and the symbols of the
sub-block are rotated by the unwrapped phase. An unwrap step that is too large
is counted as a cycle slip.

The window reaches into the next beat, so the unit waits one beat for it. The
latency is ``ZR_LAT_CPR`` = 9 cycles, one beat of look-ahead plus 8 stages.

The estimate is ambiguous by a multiple of a quarter turn, and zr_cpr does not
resolve that. After a reset or a reacquisition the output can sit in any of the
four quadrants, and a cycle slip moves it by a quarter turn.

Ports
-----

============== ====== ============ ==============================================
Port           Dir    Width        Function
============== ====== ============ ==============================================
clk            in     1            DSP clock
rst_n          in     1            Asynchronous reset, active low
foe_xi         in     L x 12       Input X real, lane ``j`` at ``[12j +: 12]``, Q2.9
foe_xq         in     L x 12       Input X imaginary
foe_yi         in     L x 12       Input Y real
foe_yq         in     L x 12       Input Y imaginary
foe_sb         in     ZR_SB_W      Beat sideband
csr_fmt        in     1            Modulation format (0 QPSK, 1 16QAM)
csr_cpr_en     in     1            Apply the phase estimate
csr_slip_thr   in     8            Slip threshold in units of 1/256 turn
cpr_xi         out    L x 12       Phase-corrected X real, Q2.9
cpr_xq         out    L x 12       Phase-corrected X imaginary
cpr_yi         out    L x 12       Phase-corrected Y real
cpr_yq         out    L x 12       Phase-corrected Y imaginary
cpr_sb         out    ZR_SB_W      ``foe_sb`` of the same beat
cpr_slip_cnt   out    8            Slips found in the beat on ``cpr_*``, 0 to 8
cpr_slip_idx   out    64           Symbol index of the last slip since reset
============== ====== ============ ==============================================

Settings
--------

============= ================ ======== ==========================================
Setting       Reset value      Switches Effect
============= ================ ======== ==========================================
csr_fmt       ZR_RST_FMT       lane     Slicer of the metric, per symbol
csr_cpr_en    ZR_RST_CPR_EN    lane     0 rotates the symbol by phase 0
csr_slip_thr  ZR_RST_SLIP_THR  beat     Smallest unwrap step counted as a slip
============= ================ ======== ==========================================

zr_cpr keeps its own active copy of each setting. ``csr_fmt`` and
``csr_cpr_en`` switch per lane on the beat on ``foe_*`` that carries ``cmt``.
Lanes ``j >= off`` of that beat use the values on ``csr_*``, and the active
copy is loaded from them for every later beat. Both travel with each symbol
through the pipeline, so a symbol is scored with its own format, even where
the window spans the commit. ``csr_slip_thr`` is loaded at the first beat on
``foe_*`` that begins at or after the sample-domain switch point. That is the
beat that carries ``scmt`` when its ``soff`` is 0, and otherwise the beat in
the following cycle. Every sub-block of a beat uses the threshold of that beat.

Sub-blocks and window
---------------------

Sub-block ``n`` (0 to 3) of a beat holds lanes ``n L/4`` to ``(n + 1) L/4 - 1``.
Sub-blocks are numbered across beats in the order of the cycles in which their
beats arrive, so sub-block 3 of the beat in cycle ``c - 1`` comes just before
sub-block 0 of the beat in cycle ``c``.

Two localparams in ``zr_cpr.v`` fix the shape of the metric:

=============== ======= ========================================================
Localparam      Value   Meaning
=============== ======= ========================================================
CPR_WIN_HALF    2       The window is ``2 * 2 + 1`` = 5 sub-blocks, centred
CPR_METRIC_STEP 1 or 2  Every symbol up to 8 lanes, else the even positions
=============== ======= ========================================================

The position of lane ``j`` in sub-block ``n`` is ``j - n L/4``. At 52 lanes a
sub-block has 13 symbols, of which positions 0, 2, 4, 6, 8, 10 and 12 are
scored, and the window holds 65 symbols. Up to 8 lanes every symbol is scored,
because the window holds only 5 or 10 symbols there.

The shape was chosen with the C model at 18 dB (``make back-measure``, 16QAM,
frequency estimator off, static phase). At 52 lanes every shape from a window
of 5 to 7 sub-blocks and a step of 1 or 2 came within 0.07 dB of the others.
At 8 lanes a step of 2 lost about 1.1 dB against a step of 1 and turned the
quadrant 108 times in 167,000 symbols, against 4 times.

Metric
------

Test phase ``t`` (0 to 31) is ``t/128`` turn. Its coefficients are taken from
the sine and cosine table of zr_foe (``Tc`` and ``Ts`` in that chapter) and
rounded to 8 bits:

.. code-block:: text

   Ct[t] = (Tc[8t] + 64) >> 7
   St[t] = (Ts[8t] + 64) >> 7

``Ct`` is 128, 128, 127, 127, 126, 124, 122, 121, 118, 116, 113, 110, 106, 103,
99, 95, 91, 86, 81, 76, 71, 66, 60, 55, 49, 43, 37, 31, 25, 19, 13, 6 for
``t = 0`` to 31, and ``St[t] = Ct[32 - t]`` for ``t >= 1`` with ``St[0] = 0``.

A scored symbol ``a + jb`` (Q2.9 integers) is rotated by ``-t/128`` turn and
rounded to 6 fraction bits:

.. code-block:: text

   U = (a * Ct[t] + b * St[t] + 512) >>> 10
   V = (b * Ct[t] - a * St[t] + 512) >>> 10

Each axis value ``v`` (``U`` or ``V``) gets its distance to the nearest level
of the symbol's format. The 16QAM levels are plus or minus 16 and 48, and the
QPSK level is plus or minus 36 (0.5625).

=========== ==================== ===========================
Format      Condition            Error ``e``
=========== ==================== ===========================
16QAM       ``v >= 64``          ``v - 48``
16QAM       ``v < -64``          ``v + 48``
16QAM       otherwise            ``(v mod 32) - 16``
QPSK        ``v >= 0``           ``v - 36``
QPSK        ``v < 0``            ``v + 36``
=========== ==================== ===========================

``e`` is clamped to the range -31 to 31, and the symbol scores
``d = e(U)^2 + e(V)^2`` for test phase ``t``. ``D_t`` of a sub-block is the
sum of ``d`` over its scored symbols, and it is 0 for every sub-block of a beat
whose ``vld`` bit is 0. The window metric of sub-block ``g`` is

.. code-block:: text

   M_t[g] = D_t[g-2] + D_t[g-1] + D_t[g] + D_t[g+1] + D_t[g+2]

and its estimate ``t*[g]`` is the smallest ``t`` with the smallest
``M_t[g]``. All sums are exact.

Unwrap and slips
----------------

The unwrapped phase ``theta`` is a 7-bit number in units of 1/128 turn. It is
``32 q + t*`` with a quadrant ``q`` of 2 bits. The unwrap state is the
quadrant, the previous estimate ``tp`` and a flag that marks the first
sub-block. The four sub-blocks of each valid beat are taken in order. For the
first sub-block after reset or after a reacquisition, ``q = 0``, the step is 0
and no slip is counted. For every later one:

.. code-block:: text

   delta = t* - tp                                      (-31 to 31)
   carry = -1 if delta >= 16, +1 if delta <= -17, else 0
   step  = delta + 32 * carry                           (-16 to 15)
   q     = (q + carry) mod 4
   tp    = t*

The unwrap takes the quadrant that makes the step smallest, and a step of
exactly 1/8 turn goes backwards. A slip is counted when ``2 |step|``, which is
the step size in units of 1/256 turn, is at least ``csr_slip_thr``. With a
threshold of 32, only a step of exactly 1/8 turn counts. A threshold of 0
counts every sub-block, and a threshold above 32 counts none. Beats with
``vld`` low leave the unwrap state alone.

The window spreads a sudden phase change over several sub-blocks, so the
estimate moves there in small steps. A slip counted by this rule therefore
needs an estimate that jumps between two neighbouring sub-blocks. A true step
of 3/16 turn at 8 lanes moved the output by a quarter turn while no unwrap step
reached 1/32 turn, and no slip was counted. You can lower ``csr_slip_thr`` to
catch more of these, at the cost of counting noisy estimates.

``cpr_slip_cnt`` is the number of slips in the four sub-blocks of both
polarizations of the beat on ``cpr_*``, from 0 to 8. It is 0 for a beat with
``vld`` low. ``cpr_slip_idx`` is updated in the same cycle when that count is
not zero. It gives the index of the first symbol of the last sub-block in the
beat that slipped on either polarization, ``L B + n L/4``, where ``B`` is the
number of valid beats that reached ``foe_*`` before this one since reset. A
reacquisition does not restart ``B``. ``cpr_slip_idx`` reads 0 until the first
slip after reset.

Phase correction
----------------

Every lane of sub-block ``n`` is rotated by ``-theta/128`` turn when its
``csr_cpr_en`` is 1, and by phase 0 when it is 0. The rotation uses the table
address ``k = 8 theta`` (or ``k = 0``) and the quadrant map and derotation of
zr_foe, so the same rounding and saturation apply. At phase 0 the output equals
the input. The estimate, the unwrap and the slip counting run whatever the
value of ``csr_cpr_en``.

Timing
------

Cycle 0 is the cycle in which a beat is on ``foe_*``.

===== ===============================================================
Cycle Event
===== ===============================================================
-1    Previous beat, whose sub-blocks 2 and 3 enter the window
0     Beat on ``foe_*``, settings selected per lane
1     Next beat, whose sub-blocks 0 and 1 enter the window
6     Unwrap of the four sub-blocks, the state advances at the end of
      the cycle
9     Beat on ``cpr_*`` with its ``cpr_slip_cnt`` and
      ``cpr_slip_idx``
===== ===============================================================

Reset and reacquisition
-----------------------

Reset clears the unwrap state, the valid-beat count ``B``, ``cpr_slip_cnt``
and ``cpr_slip_idx``, and loads the settings with their reset values. A beat
on ``foe_*`` that carries ``reacq`` clears the unwrap state only, so its
sub-block 0 is the first sub-block of the new acquisition. The metric window
is not cleared, and sub-blocks from before the reacquisition still score the
first estimates after it.

Data of beats with ``vld`` low on ``cpr_*`` is undefined.

Unit tests
----------

=================== ============================================== =====================
Target              Checks                                         Result
=================== ============================================== =====================
test-cpr-l4/l8      All 32 test phases on clean 16QAM and QPSK,    Worst error 1 LSB
                    each from a fresh reacquisition
test-cpr-l4/l8      A phase ramp from 0.22 to 0.28 turn across     No slip, worst error
                    the quarter-turn boundary (QPSK)               9 LSB
test-cpr-l4/l8      An estimate that jumps by 1/8 turn across a    2 slips at the
                    gap in the valid beats                         expected index
test-cpr-l4/l8      QPSK to 16QAM commit and ``cpr_en`` = 0 at a   Exact, bypassed
                    lane offset                                    lanes unchanged
test-cpr-l4/l8      4,000 beats with noise, phase noise, commits,  Bit-exact
                    reacquisitions and gaps against a reference
                    of this chapter
test-dmap-chain-l8  zr_foe, zr_cpr and zr_dmap against the C       Bit-exact
                    model over 12,000 beats with 58 commits
=================== ============================================== =====================

The 16QAM phase check skips the first and last beat of a run, because with
4 or 8 lanes their window holds only a few symbols, which can fit a wrong
phase.
