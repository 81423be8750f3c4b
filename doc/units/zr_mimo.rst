zr_mimo equalizer filter
========================

zr_mimo is the 2x2 T/2-spaced MIMO equalizer. Each of the ``L`` lanes
computes one symbol of each polarization from its 21 window samples with four
complex 21-tap filters (``hxx``, ``hxy``, ``hyx`` and ``hyy``). Every tap has
its own fractional width ``bw`` and its own number ``d`` of redundant sign
bits, taken from the tap table ``zr_taps.vh``. The multipliers are only as
wide as the stored tap. The 84 products of one output component are summed
at full precision in one carry-save compressor tree with a single adder at
its end. No sum is truncated, so the order of additions does not matter and
a model can sum in any order.

The taps come from the tap register in zr_upd through an input register
and two distribution register stages. The last stage is per output
component, which lets a preload commit switch the taps in the middle of a
beat.

Ports
-----

============= ==== ============== =================================================
Port          Dir  Width          Function
============= ==== ============== =================================================
clk           in   1              Clock
rst_n         in   1              Asynchronous reset, active low
win_lane_xi   in   L x 21 x 12    Lane windows XI, element ``n`` of lane ``k`` at
                                  ``[12(21k + n) +: 12]``
win_lane_xq   in   L x 21 x 12    Lane windows XQ
win_lane_yi   in   L x 21 x 12    Lane windows YI
win_lane_yq   in   L x 21 x 12    Lane windows YQ
win_sb        in   ``ZR_SB_W``    Sideband of the beat on ``win_lane_*``
upd_taps      in   84 x 32        Tap register, coefficient ``c`` at ``[32c +: 32]``
upd_taps_ep   in   5              Epoch of ``upd_taps``
upd_taps_pre  in   1              Preload on ``upd_taps`` starts at lane ``upd_taps_off``
upd_taps_off  in   6              Lane offset of the preload
mimo_xi       out  L x 12         Output X in-phase, lane ``j`` at ``[12j +: 12]``
mimo_xq       out  L x 12         Output X quadrature
mimo_yi       out  L x 12         Output Y in-phase
mimo_yq       out  L x 12         Output Y quadrature
mimo_sb       out  ``ZR_SB_W``    Sideband of the beat on ``mimo_*``
mimo_ep       out  L x 5          Tap epoch of each lane, lane ``j`` at ``[5j +: 5]``
============= ==== ============== =================================================

Formats
-------

=========================== ======================================================
Quantity                    Format
=========================== ======================================================
Window sample ``R``         12-bit two's complement integer, value ``R * 2^-9``
Coefficient on ``upd_taps`` ``{im[15:0], re[15:0]}``, each the stored integer
                            ``H`` sign-extended to 16 bits
Tap value                   ``h = H * 2^-bw``
Stored width                ``W = 1 + bw - d``, from 1 to 16 bits
Aligned product             integer, value ``P * 2^-24``
Sum                         two's complement integer of at most 34 bits, value
                            ``S * 2^-24``
Output ``z``                Q2.9, 12-bit two's complement integer
=========================== ======================================================

Coefficient ``c = 21f + n`` belongs to filter ``f`` (0 ``xx``, 1 ``xy``,
2 ``yx``, 3 ``yy``) and tap ``n``. Its ``bw`` is ``ZR_TAP_BW[4c +: 4]`` and its
``d`` is ``ZR_TAP_D[4c +: 4]``. Define ``-DZR_CFG_TAPS_TEST`` to select the
non-uniform test table. The reference table has ``bw = 15`` and ``d = 0``
everywhere.

Arithmetic
----------

The arithmetic below is bit-exact. For lane ``k`` and tap ``n``, ``xi``,
``xq``, ``yi`` and ``yq`` are the elements ``20 - n`` of the lane windows of
the four components. zr_win delivers each lane its own window, already
selected between the main and the alternate window on a commit beat, and
element ``m`` of the window of lane ``k`` is element ``2k + m`` of that
window.

1. zr_mimo reads the low ``W`` bits of each 16-bit tap field and
   sign-extends them. This is the stored integer ``H`` of the reference
   formats with its ``d`` redundant sign bits removed. The upper ``16 - W``
   bits of the field are not used, and the bound checker asserts that they
   are copies of bit ``W - 1``.

2. Each real product is exact and aligned to the grid of ``2^-24``::

      P(H, R) = H * R * 2^(15 - bw)

   The multiplier is ``W`` by 12 bits. The shift is a wiring offset and
   costs no logic. Because ``|H| <= 2^(W-1)`` and ``|R| <= 2^11``, the
   magnitude of ``P`` is at most ``2^(26 - d)``.

3. Each output component is the exact sum of 84 aligned products plus the
   rounding constant::

      Sxi = 2^14 + sum over n of
            P(Hre(xx,n), xi) - P(Him(xx,n), xq) + P(Hre(xy,n), yi) - P(Him(xy,n), yq)
      Sxq = 2^14 + sum over n of
            P(Hre(xx,n), xq) + P(Him(xx,n), xi) + P(Hre(xy,n), yq) + P(Him(xy,n), yi)
      Syi = 2^14 + sum over n of
            P(Hre(yx,n), xi) - P(Him(yx,n), xq) + P(Hre(yy,n), yi) - P(Him(yy,n), yq)
      Syq = 2^14 + sum over n of
            P(Hre(yx,n), xq) + P(Him(yx,n), xi) + P(Hre(yy,n), yq) + P(Him(yy,n), yi)

   The magnitude of ``S`` is below ``84 * 2^26 + 2^14``, which fits in 34
   bits. No intermediate value wraps.

4. The output rounds half up to Q2.9 and saturates::

      q = S >> 15                    (arithmetic shift, rounds toward minus infinity)
      z = min(max(q, -2048), 2047)

   A sum that lies exactly halfway between two output codes rounds up.

These equations use the window samples of the beat on ``win_lane_*`` and the taps
that lane ``k`` holds in its distribution registers in the next cycle, as
described below.

Pipeline
--------

``ZR_LAT_MIMO`` is 3. The beat on ``win_lane_*`` in cycle ``c`` appears on
``mimo_*`` in cycle ``c + 3``.

===== ==================================================================
Cycle Work
===== ==================================================================
c     Beat on ``win_lane_*``, registered at the input of every output
      component
c + 1 Partial products with the taps of the lane distribution registers,
      six levels of 3:2 compressors in each group of six taps
c + 2 Last eight compressor levels, carry-propagate add of the sum and
      carry vectors, round and saturate
c + 3 Result on ``mimo_*``, sideband on ``mimo_sb``, epochs on ``mimo_ep``
===== ==================================================================

``mimo_sb`` in cycle ``c + 3`` is the ``win_sb`` of cycle ``c``. Lane ``j`` of
``mimo_ep`` in cycle ``c + 3`` is the epoch that lane ``j`` held with its taps
in cycle ``c + 1``.

Tap distribution
----------------

Three register stages carry the taps from ``upd_taps`` to the multipliers.
They hold only the ``W`` stored bits of each real tap. The output components
register the beat on ``win_lane_*`` before they multiply it, so a beat is
multiplied one cycle after it is on ``win_lane_*``, and the three stages
count two cycles against ``win_lane_*`` (``ZR_LAT_DIST`` = 2).

=============== ================ ===========================================
Stage           Copies           Loads in every cycle
=============== ================ ===========================================
Input register  one              ``upd_taps``, ``upd_taps_ep``,
                                 ``upd_taps_pre`` and ``upd_taps_off``
Shared register one              The input register, and the lane hold
                                 mask computed from its preload and offset
Lane register   two per lane,    The shared register, unless the hold bit
                one in each      of its lane is set. The epoch is held the
                output component same way, once per lane.
                of a filter pair
=============== ================ ===========================================

In the normal case, the beat on ``win_lane_*`` in cycle ``c`` is filtered with
the value that ``upd_taps`` showed in cycle ``c - 2``, and its lanes report the
``upd_taps_ep`` of cycle ``c - 2`` on ``mimo_ep``.

When ``upd_taps_pre`` is high in cycle ``c - 2``, the hold bit of lane ``j`` is
set when ``j < upd_taps_off``. Lanes ``j >= upd_taps_off`` of the beat in cycle
``c`` use the taps and epoch of cycle ``c - 2`` as usual. Lanes
``j < upd_taps_off`` keep the taps and epoch that they used for the beat of
cycle ``c - 1``. From the beat of cycle ``c + 1`` on, every lane follows
``upd_taps`` again. With an offset of 0, no lane holds. An offset of ``L`` or
more would hold every lane, but the commit sequencer does not produce one.

The hold does not depend on ``vld``. The distribution registers load in every
cycle whether or not a beat is valid.

The unit behaves at its ports as if the beat were multiplied in cycle ``c``
with a shared and a lane register that load as below. You can model the
distribution with this state, updated at each rising edge::

   shared_taps, shared_ep  <- upd_taps, upd_taps_ep
   hold[j]                 <- upd_taps_pre and (j < upd_taps_off)
   for each lane j:
       if not hold[j] (the value before this edge):
           lane_taps[j], lane_ep[j] <- shared_taps, shared_ep (before this edge)

At 52 lanes each tap bit of the shared register drives 104 lane registers
(one in each component of its filter pair), and each lane register is placed
in the component that it feeds. The stages are sized for that floorplan.
They stay at three stages at every value of ``ZR_LANES``, because the loop
latency must not depend on the lane count.

Reset
-----

The sideband, the epoch registers, the preload and offset of the input
register and the hold mask are reset to zero. The
tap and datapath registers are not reset. In the three cycles after reset,
``mimo_sb`` and ``mimo_ep`` are zero and ``mimo_*`` is undefined. A lane that
holds in the first cycle after reset cannot occur, because the hold mask
starts at zero.

Implementation
--------------

Each product ``H * R`` is formed as four partial products, ``H`` times the
unsigned sample bits 2 to 0, 5 to 3 and 8 to 6 and the signed bits 11 to 9,
so each multiplier is only four rows deep. The 336 partial products of an
output component and one constant enter a tree of 3:2 compressors, which
ends in one carry-propagate adder.

Every tile boundary of the unit is registered. Each output component
(zr_mimo_dot) registers its lane window and holds its own lane distribution
register, so no path runs from a port of the component into a multiplier.
The component splits its taps in seven groups of six (zr_mimo_group). A
group multiplies, compresses its 48 partial products over six levels to
five vectors and registers them at its output. The component compresses the
35 group vectors and the constant over eight more levels and adds, rounds
and saturates into ``mimo_*``. The three registers of the data path are
those of the earlier layout, which registered the partial products and the
four vectors two levels before the end of the tree, moved to the tile
boundaries. The latency and the arithmetic are unchanged. The split of six
and eight levels puts the partial products and six levels in one stage and
eight levels with the final adder in the other. By the per-level delays of
the earlier ``make sta-mimo`` run, each stage keeps an estimated 450 to
500 ps of slack. The tiles of this layout have not been timed yet.

No term is sign-extended. A partial product of ``n`` bits enters the tree
with its sign bit inverted, which adds ``2^(n-1)`` at its position, and a
partial product that is subtracted enters with all of its bits inverted, which is
its negative less one. The constant at the tree input takes back all of these
offsets and adds the rounding term ``2^14``. Every sum is taken modulo
``2^ACC_W`` and the true sum fits in ``ACC_W`` bits, so the result is exact.

The tree is written node by node inside zr_mimo_dot rather than as a
separate module with wide ports, because Verilator then keeps every node in
a machine word and the model of a lane stays small.

The accumulator width is computed from the tap table as the smallest width
that holds the largest possible sum. It is 34 bits for the reference table.
A tap with ``bw = 0`` needs no multiplier, because ``H`` is -1 or 0 and the
product reduces to a gated negation of the sample.

The unit is split into these modules:

=============== ==========================================================
Module          Contents
=============== ==========================================================
zr_mimo         Input and shared distribution registers, sideband and
                lanes
zr_mimo_lane    Lane epoch, four output components
zr_mimo_dot     Window and lane distribution registers, seven groups,
                last eight compressor levels, final add, round and
                saturate of one output component
zr_mimo_group   Partial products and six compressor levels of six taps,
                output register
=============== ==========================================================

Checks
------

The bound checker ``zr_mimo_chk`` asserts that:

* every coefficient on ``upd_taps`` fits its stored width,
* ``upd_taps_off`` is below ``L`` when ``upd_taps_pre`` is high,
* ``mimo_sb`` equals ``win_sb`` delayed by three cycles.

Unit tests
----------

Each test compares every output component against a full-precision integer
reference in the testbench, together with ``mimo_sb`` and every lane of
``mimo_ep``. It drives random samples and random taps within their stored
widths, including the extreme values, -1, 0 and the 1-bit taps of the test
table. New taps arrive in every cycle, so a tap that is off by one cycle in
the distribution shows as a mismatch. Peak taps with all samples at 2047 or
-2048 saturate the output both ways, a single tap of 512 with samples that
are multiples of 32 produces exact rounding ties, and preloads are driven at
offsets 0, 1, ``L - 1`` and random offsets. The test ends with a reset in
mid-traffic.

=================== ======= ============ ======================================
Make target         Lanes   Tap table    Result
=================== ======= ============ ======================================
test-mimo-l4-ref    4       reference    Passes, 23,680 components checked
test-mimo-l4-test   4       test         Passes, 23,680 components checked
test-mimo-l8-ref    8       reference    Passes, 47,360 components checked
test-mimo-l8-test   8       test         Passes, 47,360 components checked
=================== ======= ============ ======================================

In every run about a third of the outputs lie in the linear range, the rest
saturate in roughly equal parts high and low, and about 200 (4 lanes) or 380
(8 lanes) results are rounding ties. Each run drives 260 preloads. A build
and run takes about one minute on an 8-core machine under load, most of it
in the C++ compile. Use ``make lint-mimo`` to lint both units alone at 4, 8
and 52 lanes with both tap tables.
