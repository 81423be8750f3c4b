zr_dmap: demapper and FEC port
==============================

zr_dmap turns each phase-corrected symbol into four hard bits and four 6-bit
log-likelihood ratios (LLRs) for the external FEC decoder. The bits follow the
Gray map of the format, and the LLRs are max-log values, which are piecewise
linear in each axis. They are multiplied by the LLR scale, rounded and
saturated. The unit also drives the valid bit and the symbol index of the FEC
port. The latency is ``ZR_LAT_DMAP`` = 3 cycles. Each lane is demapped by
its own zr_dmap_lane instance, and zr_dmap selects the format and scale of
each lane, delays the sideband and counts the symbol index.

In this chapter ``X`` is one axis of a symbol (the real or the imaginary part
on ``cpr_*``) as a 12-bit integer in Q2.9, ``x = X / 512`` is its value, and
``S`` is the 8-bit LLR scale of the symbol (unsigned Q4.4, so the scale is
``S / 16``), taken from ``csr_llr_scale``, ``mon_llr_scale`` or
``mon_llr_scale_cmt`` as given under Settings.

Ports
-----

================= ====== ============ ==============================================
Port              Dir    Width        Function
================= ====== ============ ==============================================
clk               in     1            DSP clock
rst_n             in     1            Asynchronous reset, active low
cpr_xi            in     L x 12       Symbol X real, lane ``j`` at ``[12j +: 12]``, Q2.9
cpr_xq            in     L x 12       Symbol X imaginary
cpr_yi            in     L x 12       Symbol Y real
cpr_yq            in     L x 12       Symbol Y imaginary
cpr_sb            in     ZR_SB_W      Beat sideband
csr_fmt           in     1            Modulation format (0 QPSK, 1 16QAM)
csr_llr_scale     in     8            LLR scale override, unsigned Q4.4
csr_llr_auto      in     1            Use the scale of zr_mon (1) or the override
mon_llr_scale     in     8            LLR scale estimated by zr_mon, unsigned Q4.4
mon_llr_scale_cmt in     8            Estimated scale at the committed gain
fec_vld           out    1            FEC port valid
fec_idx           out    64           Symbol index of lane 0 of the beat
fec_x_hard        out    L x 4        Hard bits of X, lane ``j`` at ``[4j +: 4]``
fec_x_llr         out    L x 24       LLRs of X, lane ``j`` bit ``i`` at ``[24j + 6i +: 6]``
fec_y_hard        out    L x 4        Hard bits of Y
fec_y_llr         out    L x 24       LLRs of Y
dmap_sb           out    ZR_SB_W      ``cpr_sb`` of the beat on the FEC port
================= ====== ============ ==============================================

Bit order
---------

Bit ``i`` of a symbol is hard bit ``[4j + i]`` and LLR ``[24j + 6i +: 6]`` of
its lane. The same order holds for both polarizations.

=== ===================== ======================================
Bit Meaning               Gray map per axis
=== ===================== ======================================
0   Real part, sign       1 when the axis is negative
1   Real part, amplitude  1 on the inner levels (plus or minus 0.25)
2   Imaginary part, sign  1 when the axis is negative
3   Imaginary part, amp.  1 on the inner levels (plus or minus 0.25)
=== ===================== ======================================

The 16QAM levels -0.75, -0.25, 0.25 and 0.75 of one axis therefore carry the
sign and amplitude bits 10, 11, 01 and 00, and neighbouring levels differ in
one bit. QPSK uses bits 0 and 2 only. Its bits 1 and 3 are 0 and their LLRs
are 0.

Hard decisions
--------------

The sign bit is 1 when ``X < 0``. The amplitude bit is 1 when
``-256 < X < 256``, that is, when ``|x| < 0.5``. A symbol exactly on a
decision boundary goes to the side whose bit is 0, which agrees with the sign
of its LLR.

LLRs
----

An LLR is positive when the bit is more likely 0. Before quantization it is
the scale times the max-log distance difference of the axis,

.. code-block:: text

   llr = S * ( min over levels with bit 1 of (x - level)^2
             - min over levels with bit 0 of (x - level)^2 )

where the levels are those of 16QAM, or plus and minus 0.5625 for QPSK. The
QPSK level is 9/16, close to 0.559, so that the arithmetic stays exact. At
scale 1.0 (``S`` = 16) a 16QAM symbol on an inner level has a sign LLR of 4.

The unit computes this exactly as an integer ``Lam`` per bit, a product and a
rounding shift:

============ =========================================== =====================
Bit          ``Lam``                                     Condition
============ =========================================== =====================
16QAM sign   ``4 X``                                     ``-256 <= X <= 256``
16QAM sign   ``8 X - 1024``                              ``X > 256``
16QAM sign   ``8 X + 1024``                              ``X < -256``
16QAM amp.   ``4 |X| - 1024``                            always
QPSK sign    ``9 X``                                     always
QPSK amp.    0                                           always
============ =========================================== =====================

.. code-block:: text

   LLR = clamp((Lam * S + 1024) >>> 11, -31, 31)

``Lam`` fits in 16 bits and ``Lam * S`` in 24 bits. The shift rounds half up,
and the result is a 6-bit two's complement number from -31 to 31. The value
-32 never appears.

Settings
--------

============== ================= ======== =======================================
Setting        Reset value       Switches Effect
============== ================= ======== =======================================
csr_fmt        ZR_RST_FMT        lane     Gray map and LLR of the symbol
csr_llr_scale  ZR_RST_LLR_SCALE  lane     Override scale of the symbol's LLRs
csr_llr_auto   ZR_RST_LLR_AUTO   lane     Selects ``S`` of the symbol
============== ================= ======== =======================================

zr_dmap keeps its own active copy of these settings. On the beat on ``cpr_*``
that carries ``cmt``, lanes ``j >= off`` use the values on ``csr_*`` and lanes
``j < off`` use the active copy. The active copy is then loaded from
``csr_*`` for every later beat.

A symbol whose ``llr_auto`` is 0 takes the override. A symbol whose
``llr_auto`` is 1 takes ``S`` in the cycle in which its beat is on ``cpr_*``
from ``mon_llr_scale_cmt`` when the beat carries ``cmt`` and the lane is
``j >= off``, and from ``mon_llr_scale`` otherwise. The estimated scale is
not a shadowed setting, but the LLR gain of zr_mon that it contains is: the
two inputs carry the scale at the old and at the new gain, so a commit of
``MON_LLR.GAIN`` switches at the commit symbol like ``LLR_SCALE``. The zr_mon
chapter gives the cycle in which a new estimate appears, and so the first
symbol that uses it.

FEC port
--------

The beat on ``cpr_*`` in cycle ``c`` is on the FEC port and ``dmap_sb`` in
cycle ``c + 3``.

``fec_vld`` is low in reset. It rises in the cycle in which the first beat
whose ``vld`` bit is 1 reaches the port, and it stays high until the next
reset, whatever the ``vld`` bit of later beats. zr_csr ends a commit when the
commit marker shows on ``dmap_sb``.

``fec_idx`` is the symbol index of lane 0 of the beat on the port. It is ``L``
times the number of beats with ``vld`` high that reached the port before this
one since reset, so the first valid beat has index 0 and lane ``j`` of a beat
has index ``fec_idx + j``. A reacquisition does not restart it.

To avoid a 64-bit add in one cycle, the index is counted in two 32-bit
halves. The low half adds ``L`` for every valid beat and registers its
carry, the high half adds that carry one cycle later, and the low half is
delayed by one cycle to meet it. The high half and the delayed low half
drive ``fec_idx`` directly, with no output register, so the index is exact
in every cycle.

The hard bits and LLRs of a beat whose ``vld`` bit is 0 are undefined.

Unit tests
----------

================= ============================================== =====================
Target            Checks                                         Result
================= ============================================== =====================
test-dmap-l4/l8   Every input value in both formats at scales    Exact against the
                  0, 1, 7, 16, 32, 45, 100 and 255               max-log definition
test-dmap-l4/l8   Format and scale switch at lane offsets        Exact
test-dmap-l4/l8   ``fec_vld`` and ``fec_idx`` from reset, with   As specified
                  gaps, and after a reset in mid-traffic
test-dmap-l4/l8   Carries of the low index half, from an index   Exact
                  preset near ``2^32`` through the testbench
test-dmap-l4/l8   Estimated scale on commit beats with the two   Exact
                  scale inputs different, at every offset
================= ============================================== =====================
