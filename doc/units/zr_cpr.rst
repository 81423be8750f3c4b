zr_cpr: carrier phase
=====================

zr_cpr removes the remaining carrier phase with a feedforward blind phase
search (BPS) on each polarization. The symbols are taken in groups of 4
consecutive lanes. For each group, 32 test phases spread over a quarter turn
are scored by the summed squared distance of the rotated symbols to their
nearest constellation point, over a centred window of neighbouring groups
that runs across beat boundaries. The best test phase is unwrapped from group
to group, and the symbols of the group are rotated by the unwrapped phase. A
slow reference follows the unwrapped phase, and a departure from it by more
than a threshold is counted as a cycle slip.

The window is set in symbols, so a build with 8 lanes scores exactly the
same windows as the 52-lane product. It reaches into later beats, and the
unit waits for them. The latency therefore depends on the lane count ``L``:

.. code-block:: text

   ZR_LAT_CPR = ceil(4 ZR_CPR_WIN_HALF / L) + 11

which is 12 cycles at 52 lanes, 17 at 8 lanes and 23 at 4 lanes with
``ZR_CPR_WIN_HALF`` = 12. Both are in ``zr_params.vh``.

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
cpr_slip_cnt   out    8            Slips counted in the beat on ``cpr_*``, 0 to 2
cpr_slip_idx   out    64           Symbol index of the last slip since reset
============== ====== ============ ==============================================

Settings
--------

============= ================ ======== ==========================================
Setting       Reset value      Switches Effect
============= ================ ======== ==========================================
csr_fmt       ZR_RST_FMT       lane     Slicer of the metric, per symbol
csr_cpr_en    ZR_RST_CPR_EN    lane     0 rotates the symbol by phase 0
csr_slip_thr  ZR_RST_SLIP_THR  group    Smallest departure counted as a slip (40)
============= ================ ======== ==========================================

zr_cpr keeps its own active copy of each setting. ``csr_fmt`` and
``csr_cpr_en`` switch per lane on the beat on ``foe_*`` that carries ``cmt``.
Lanes ``j >= off`` of that beat use the values on ``csr_*``, and the active
copy is loaded from them for every later beat. Both travel with each symbol
through the pipeline, so a symbol is scored with its own format, even where
the window spans the commit.

``csr_slip_thr`` switches per group on the same beat, because a slip is
decided and reported per group. Group ``n`` of the beat that carries ``cmt``
uses the value on ``csr_slip_thr`` when ``4n >= off``, and the active copy
otherwise, which is then loaded for every later beat. The first group
compared with the new threshold is therefore the first group that starts at
or after the commit symbol ``S``, the group of symbols ``4 ceil(S/4)`` to
``4 ceil(S/4) + 3``. A slip reported at ``cpr_slip_idx >= S`` was judged
with the new threshold and one reported below ``S`` with the old one. When
``S`` is not a multiple of 4, the group that holds ``S`` starts before it
and is judged with the old threshold. The threshold travels with each group
to the slip stage. It is taken from the ``cmt`` marker, not from ``scmt``.

Groups and window
-----------------

Group ``n`` (0 to ``L/4 - 1``) of a beat holds lanes ``4n`` to ``4n + 3``.
Groups are numbered across beats in the order of the cycles in which their
beats arrive, so the last group of the beat in cycle ``c - 1`` comes just
before group 0 of the beat in cycle ``c``. A beat whose ``vld`` bit is 0
takes its place in that order and contributes nothing to any window.

The shape of the metric is fixed by ``ZR_CPR_WIN_HALF`` in ``zr_params.vh``
and by localparams in ``zr_cpr.v`` and ``zr_cpr_metric.v``:

=================== ======= ====================================================
Parameter           Value   Meaning
=================== ======= ====================================================
``ZR_CPR_WIN_HALF`` 12      The window is 2 x 12 + 1 = 25 groups (100 symbols)
``CPR_METRIC_MASK`` 1111    Every position of each group is scored
``ERR_MAX``         31      Clamp of the axis error, in units of 1/64
``CPR_REF_SHIFT``   5       Fraction bits of the slip reference
``CPR_RATE_SHIFT``  7       Scale of the rate of the slip reference
``CPR_SLIP_HOLD``   64      Groups between two steps that count two slips
=================== ======= ====================================================

The shape was chosen with the double-precision model (``dv/py/zr_float.py``)
at 52 lanes, with scripts that have no make target. The table gives the
quadrant changes per million symbols between blocks of 64 symbols on the
phase search alone (ideal 16QAM, AWGN at 10 dB, 416,000 symbols) and the
gap to the Gray 16QAM curve of the whole chain on ``awgn-10`` (20,000
beats, second half). An axis error above 15/64 arises only beyond the outer
level, so a clamp at 15 removes the radial distance of the outer ring, the
part of the metric that still depends on the phase at low SNR.

=============== ======= ===== =============== ============== ==============
Window          Scored  Clamp Changes, search Phase error    Gap of the
                              alone           (rms)          chain at 10 dB
=============== ======= ===== =============== ============== ==============
17 groups       34      15    1,423           12.5 degrees   8.36 dB
17 groups       34      31    238             6.2 degrees
17 groups       68      31    40              3.5 degrees    1.08 dB
25 groups       100     31    2               2.9 degrees    0.69 dB
33 groups       132     31                                   0.60 dB
=============== ======= ===== =============== ============== ==============

The chain rows were taken with an older zr_foe (``alpha`` = 6 in the first
row, 10 in the others, and the middle ring still in the estimate). A longer
window costs output SNR when the carrier has phase noise. On ``conv``
(18 dB, 500 kHz) the chain gave 17.48, 17.39 and 17.31 dB with 17, 25 and 33
groups, every symbol scored. The window of 25 groups is the compromise, and
at 52 lanes it keeps ``ZR_LAT_CPR`` at 12 cycles.

At 52 lanes zr_cpr scores 104 symbols a beat, each against 32 test phases.
One metric slice is 31,588 cells at the slow ASAP7 corner and meets
2,080 ps with 471.8 ps of slack before placement (``make sta-cpr-metric``,
taken before the metric registered its input),
against 25,079 cells with the clamp at 15. The 52-lane metric is therefore
about 3.3 million cells.

Metric
------

Coefficient ``k`` (0 to 32) is the cosine of ``k/128`` turn, taken from the
sine and cosine table of zr_foe (``Tc`` in that chapter) and rounded to
8 bits:

.. code-block:: text

   C[k] = (cos16(8k) + 64) >> 7          cos16 the 16-bit table cosine

``C`` is 128, 128, 127, 127, 126, 124, 122, 121, 118, 116, 113, 110, 106, 103,
99, 95, 91, 86, 81, 76, 71, 66, 60, 55, 49, 43, 37, 31, 25, 19, 13, 6 for
``k = 0`` to 31, and ``C[32] = 0``. Test phase ``t`` (0 to 31) is ``t/128``
turn, with cosine ``C[t]`` and sine ``C[32 - t]``, so each product of a
coefficient with a symbol serves two test phases.

A scored symbol ``a + jb`` (Q2.9 integers) is first rounded to 6 fraction
bits and saturated to 9 bits, then rotated by ``-t/128`` turn and rounded to
6 fraction bits:

.. code-block:: text

   a' = sat_9((a + 4) >>> 3)             b' likewise
   U  = (a' * C[t] + b' * C[32 - t] + 64) >>> 7
   V  = (b' * C[t] - a' * C[32 - t] + 64) >>> 7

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
``d = e(U)^2 + e(V)^2`` (11 bits) for test phase ``t``. Inside the outer
levels ``e`` never reaches the clamp, so the clamp only limits how far a
symbol beyond the outer ring can steer the search, at about one level
spacing. ``D_t`` of a group is the sum of ``d``
over its scored symbols, and it is 0 for every group of a beat whose ``vld``
bit is 0. The window metric of group ``g`` is

.. code-block:: text

   M_t[g] = D_t[g - 12] + ... + D_t[g] + ... + D_t[g + 12]

and its estimate ``t*[g]`` is the smallest ``t`` with the smallest
``M_t[g]``. All sums are exact (13 bits for ``D_t`` and 18 bits for
``M_t``).

Unwrap
------

The unwrapped phase ``theta`` is a 7-bit number in units of 1/128 turn. It is
``32 q + t*`` with a quadrant ``q`` of 2 bits. The groups of each valid beat
are taken in order. For the first group after reset or after a
reacquisition, ``q = 0``. For every later one:

.. code-block:: text

   delta = t* - tp                                      (-31 to 31)
   carry = -1 if delta >= 16, +1 if delta <= -17, else 0
   q     = (q + carry) mod 4
   tp    = t*

The unwrap takes the quadrant that makes the step smallest, and a step of
exactly 1/8 turn goes backwards. Beats with ``vld`` low leave the unwrap
state alone.

Slips
-----

Because the window spreads a sudden phase change over up to 25 groups, a slip
can show as many small unwrap steps. zr_cpr therefore compares ``theta``
with a slow reference of each polarization instead of looking at single
steps. The reference is a phase ``R``, a 12-bit number in units of 2^-5 of
1/128 turn, with a rate ``W`` (20-bit two's complement) and a quarter-turn
shift ``s`` (2 bits). A group whose departure from the reference reaches the
threshold moves ``s`` by a quarter turn. A slip is counted only at such a
step that comes at least ``H`` = ``CPR_SLIP_HOLD`` = 64 groups after the
previous step of the same polarization, which ``h`` (7 bits) tracks. With
``G = L/4`` groups per beat, each cycle does the following, in this order,
for the beat whose unwrap it runs:

.. code-block:: text

   if the beat is valid:
     if its group 0 is the first after reset or reacquisition:
       R = theta[0] << 5, W = 0, s = 0, h = H, drop the pending sum,
       and group 0 is not compared
     Ri  = ((R + 16) >> 5) mod 128
     sum = 0
     for each other group, in order:
       h   = min(h + 1, H)
       dev = wrap_7(theta - Ri - 32 s)                     (-64 to 63)
       if 2 |dev| >= thr of the group:
         count a slip if h = H
         h = 0
         s = s + 1 and dev = dev - 32 when dev >= 0
         s = s - 1 and dev = dev + 32 when dev < 0        (s modulo 4)
       sum = sum + dev
   if a sum is pending from the cycle before:
     R = (R + ((G * W) >>> 7) + pending) mod 2^12
     W = wrap_20(W + pending)
   the sum of this beat is pending when the beat is valid, else none is

``wrap_n`` keeps the low ``n`` bits as a two's complement number. A beat
therefore sees the reference without the sum of the beat just before it,
which keeps the sum out of the cycle that compares. The shift ``s`` moves by
a quarter turn with every step, so a phase change that ends a quarter turn
away steps once, however many groups it takes, and the next groups compare
against the new quadrant. The rate term follows a residual frequency offset,
so that a steady phase ramp does not build up a departure. The reference of
a beat is the same for all its groups.

One slip event is a run of steps of one polarization in which each step
follows the one before it by fewer than ``H`` groups. It is counted once, at
its first step, and ``h = H`` means that no step took place in the ``H - 1``
groups before. Some cases:

* A departure that returns, where ``s`` steps out and steps back within
  ``H`` groups, counts one slip, at the step out.
* A quarter-turn slip that stays counts one slip. So does a half-turn slip
  whose two steps are less than ``H`` groups apart.
* A departure that returns ``H`` groups or more after it stepped out counts
  two slips, one at each step.
* The groups are those of valid beats, counted across beats. A beat with
  ``vld`` low leaves ``h`` alone and does not count towards ``H``, so ``H``
  groups are ``4H`` = 256 consecutive symbol indexes.
* The two polarizations have their own ``s`` and ``h``, and a slip on both
  in the same beat counts two.

The reset threshold of 40 (5/32 turn) lies above 1/8 turn, so that after a
step the departure of ``1/4 - 5/32`` turn stays below the threshold and the
shift does not step back. A threshold at or below 32 can step back and forth
on every group. Those steps belong to one event, which is counted once, when
it starts. A threshold of 0 steps on every group but the first, so it counts
one slip per polarization after each reset or reacquisition, at group 1 of
the first valid beat. A threshold above 128 never steps. Because the search
itself takes the shortest step, a sudden true phase step of more than 1/8
turn turns the output by a quarter turn without any departure from the
reference, and no blind search can tell it from data, so it is not counted.

The threshold only decides whether a group steps. ``h`` runs on through a
commit of ``SLIP_THR``, so a step judged with the new threshold is counted
only if the last step, whatever threshold judged it, lies ``H`` groups or
more before it. A reacquisition restarts ``h`` at ``H`` with the reference,
so the first step after it is counted whatever came before. Reset does the
same for the first valid beat after it.

``cpr_slip_cnt`` is the number of slips counted in the groups of both
polarizations of the beat on ``cpr_*``. Because ``H`` is larger than the
13 groups of a 52-lane beat, a polarization counts at most one slip per
beat, so the count is 0, 1 or 2. It is 0 for a beat with ``vld`` low.
``cpr_slip_idx`` is updated in the same cycle when that count is not zero.
It gives the index of the first symbol of the group at which the slip was
counted, ``L B + 4n``, where ``B`` is the number of valid beats that reached
``foe_*`` before this one since reset. When both polarizations count a slip
in the beat, it takes the later of the two groups. A reacquisition does not
restart ``B``. A step that is not counted leaves ``cpr_slip_idx`` alone.
``cpr_slip_idx`` reads 0 until the first slip after reset.

The count ``L B`` is kept as two 32-bit halves. The low half adds ``L`` for
every valid beat, and its carry reaches the high half one cycle later
through a register. The two index stages behind the unwrap first add that
pending carry to a copy of the high half, and then add ``4n`` to the low
half, whose carry the output register adds to the high half. No stage holds
a carry chain longer than 33 bits, and ``cpr_slip_idx`` is the exact 64-bit
value above.

Phase correction
----------------

Every lane of group ``n`` is rotated by ``-theta/128`` turn when its
``csr_cpr_en`` is 1, and by phase 0 when it is 0. The rotation uses the table
address ``k = 8 theta`` (or ``k = 0``) and the quadrant map and derotation of
zr_foe, so the same rounding and saturation apply. At phase 0 the output equals
the input. The estimate, the unwrap and the slip counting run whatever the
value of ``csr_cpr_en``.

Timing
------

Cycle 0 is the cycle in which a beat is on ``foe_*``, and ``A`` is
``ZR_LAT_CPR - 11``, the number of later beats the window reaches into.

============ ===============================================================
Cycle        Event
============ ===============================================================
0            Beat on ``foe_*``, settings selected per lane, each scored
             symbol and its format registered in its metric
1            Symbols rotated by the 32 test phases
2            Distances of the scored symbols
3            Group sums ``D_t`` enter the window line
A + 4        The four runs of each window sum, groups ``g - 12`` to
             ``g - 6``, ``g - 5`` to ``g + 1``, ``g + 2`` to ``g + 8`` and
             ``g + 9`` to ``g + 12``
A + 5        Window sums ``M_t`` of every group of the beat
A + 6        Estimates ``t*``
A + 7        Unwrap, the quadrant state advances at the end of the cycle
A + 8        Slips against the reference, sine and cosine of each group,
             selected per lane between the estimate and phase 0 into the
             lane registers
A + 9        Reference and rate take the sum of the beat, the slips of
             the beat are counted against ``h``
A + 11       Beat on ``cpr_*`` with its ``cpr_slip_cnt`` and
             ``cpr_slip_idx``
============ ===============================================================

Every tile boundary is registered. Each metric registers its symbol and
format at its input, so no path runs from ``foe_*`` into the rotation by
the test phases, and each lane of the correction takes its sine and cosine
from its own register, after the choice between the estimate and phase 0.

Reset and reacquisition
-----------------------

Reset clears the unwrap state, the reference and its rate, the valid-beat
count ``B``, ``cpr_slip_cnt`` and ``cpr_slip_idx``, sets ``h`` to ``H``, marks
every beat of the window line as empty, and loads the settings with their
reset values. A beat on ``foe_*`` that carries ``reacq`` clears the unwrap
state only, so its group 0 is the first group of the new acquisition and
restarts the reference and ``h``. The window line is not cleared, and groups from before the
reacquisition still score the first estimates after it.

Data of beats with ``vld`` low on ``cpr_*`` is undefined.

Unit tests
----------

=================== ============================================== =====================
Target              Checks                                         Result
=================== ============================================== =====================
test-cpr-l4/l8      All 32 test phases on clean 16QAM and QPSK,    Worst error 1 LSB
                    each from a fresh reacquisition
test-cpr-l4/l8      A phase ramp from 0.22 to 0.28 turn across     No slip, worst error
                    the quarter-turn boundary (QPSK)               10 LSB
test-cpr-l4/l8      A quarter-turn phase ramp over 112 symbols     One slip per
                    (QPSK), slip threshold 34                      polarization, inside
                                                                   the ramp, output exact
                                                                   after it
test-cpr-l4/l8      The same ramp with a QPSK to 16QAM commit on   Commit exact, slip at
                    the first symbol of the group that slips       the commit symbol,
                                                                   one per polarization
test-cpr-l4/l8      QPSK to 16QAM commit and ``cpr_en`` = 0 at a   Exact, bypassed
                    lane offset                                    lanes unchanged
test-cpr-l4/l8      A departure of 0.19 turn over 112 symbols that Steps out and back,
                    stays 32 symbols and returns over 112 symbols  one slip per
                    (QPSK, the same symbols on X and Y), threshold polarization at the
                    34, then two such departures 200 symbols apart step out, two for the
                                                                   two departures
test-cpr-l4/l8      The slip ramp with a threshold of 200          Slip kept in the
                    committed at ``S`` on the first, second and    last three cases,
                    last lane of the group that slips and on the   dropped in the first
                    next group
test-cpr-l4/l8      Slips at threshold 0 after a reacquisition     Bit-exact on both
                    every 16 beats, with noise and gaps, the count sides of 2^32
                    started 100 beats below the carry into the
                    high half
test-cpr-l4/l8      4,000 beats with noise, phase noise, commits,  Bit-exact
                    reacquisitions and gaps against a reference
                    of this chapter
test-cpr-l52        The same checks at 52 lanes, outside           All pass, bit-exact
                    ``make test``
test-dmap-chain-l8  zr_foe, zr_cpr and zr_dmap against the C       Bit-exact
                    model over 12,000 beats with 58 commits
=================== ============================================== =====================

The phase checks skip the first two beats and the last beat of each run.
With the window of 100 symbols a quarter-turn ramp over 96 symbols is taken
the short way round, and a ramp over 150 symbols stays within the reset
threshold of the slip reference. The slip checks therefore use a ramp of
112 symbols and a threshold of 34. The unit tests compare the RTL with a reference written from this chapter
(``dv/unit/cpr/cpr_ref.h``), and the chain test compares it with the C
model.
