Equalizer loop timing
=====================

The equalizer loop runs through zr_mimo, zr_err and zr_upd at fixed cycle
offsets. Cycle 0 below is the cycle in which a beat is visible on the
``win_*`` ports. The output components of zr_mimo register it, and that
register is the zr_mimo input register from which the feedback latency is
counted.

===== ============================================================
Cycle Event
===== ============================================================
0     Beat on ``win_*``
1     Beat in the zr_mimo input register, multiplied with the taps
      in the lane distribution registers
3     Beat on ``mimo_*`` (``ZR_LAT_MIMO``)
8     Errors of its update lanes on ``err_*`` (``ZR_LAT_ERR``)
9     Each tap of zr_upd holds its own copy of the errors and window samples
13    Tap register on ``upd_taps`` includes its update (``ZR_LAT_UPD``)
15    First beat on ``win_*`` filtered with those taps (``ZR_LAT_DIST``)
16    That beat is multiplied with those taps
===== ============================================================

The feedback latency is therefore 15 cycles, from cycle 1 to cycle 16, within the 16 cycles that the
specification allows at eight update lanes. Cycle 9 is spent on register
copies that keep the fanout of the error and sample nets inside a cycle, and
zr_upd registers the slot terms before it sums them, because the product and
the sum of eight slots do not fit in one cycle together (see the zr_upd
section of the timing chapter).

Tap distribution
----------------

The beat visible on ``win_*`` in cycle ``c`` is filtered with the value that
``upd_taps`` showed in cycle ``c - 2``, and each lane reports the epoch that
``upd_taps_ep`` showed in that cycle on ``mimo_ep``.

When ``upd_taps_pre`` is high in cycle ``c - 2``, lanes ``j >= upd_taps_off``
of the beat on ``win_*`` in cycle ``c`` use the value of ``upd_taps`` from
cycle ``c - 2`` as usual, while lanes ``j < upd_taps_off`` use the same taps
and epoch as the beat of cycle ``c - 1`` did. From the next beat on, every
lane follows ``upd_taps`` again.

Tap events in zr_upd
--------------------

zr_upd takes commit markers and reacquisition from ``csr_sb``, delayed by
``ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - 3`` = 15 cycles, so that a preload or a
reacquisition for the beat that reaches ``win_*`` in cycle ``c`` is visible on
``upd_taps`` in cycle ``c - 2``. A preload drives ``upd_taps_pre`` high for
that cycle with ``upd_taps_off`` set to the commit's lane offset. A
reacquisition loads the start set for every lane (offset 0).

The window samples that zr_upd correlates with the error are those of the
update lanes on ``win_*`` in cycle 0, delayed by 8 cycles inside zr_upd and
then copied into each tap with the errors.

Loop delay and adaptation
-------------------------

Each update term multiplies the error of a slot with window samples of the
same symbol. Both belong to the beat that was on ``win_*`` in cycle 0, and
they meet in the input copies of every coefficient in cycle 9. A fault in
this alignment is not subtle. With the window samples taken one beat late,
or one symbol to the side, the bit-accurate model at 8 lanes does not
converge within 6,144 beats of ``conv``, and its equalizer SNR stays below 0
dB. Every top-level test with an outcome check would therefore fail on such
a fault, even with the RTL and the model changed together and bit-exact.

At 8 lanes every symbol of a beat is an update slot, so an update reaches
the filter 15 beats (120 symbols) after the symbols that formed it. The two
cycles that the input copies and the registered slot terms added cost the
equalizer little. The table compares the C model built with a feedback
latency of 13 cycles (``ZR_LAT_UPD`` of 3) and of 15 cycles, and the
double-precision model of ``dv/py/zr_float.py`` with its ``latency`` setting
at 13 and 15. Every run is 6,144 beats of ``conv`` at 8 lanes from reset,
with the reset settings and an LLR scale of 32 (``DMAP_CTRL`` = 0x20). The
figures are the SNR of the last 1,024 beats, and the seed is that of the
channel. The runs were made with one-off scripts over ``dv/py/zr_link.py``
and ``dv/py/zr_float.py``, and no make target repeats them.

============== ===== ========== ========== ========== ==========
Model          Seed  Equalizer  Equalizer  Output     Output
                     SNR, 13    SNR, 15    SNR, 13    SNR, 15
                     (dB)       (dB)       (dB)       (dB)
============== ===== ========== ========== ========== ==========
Bit-accurate   201   17.26      17.24      16.87      16.86
Bit-accurate   301   17.20      17.18      16.83      16.80
Bit-accurate   302   17.16      17.16      16.73      16.65
Bit-accurate   303   17.16      17.15      16.81      16.78
Bit-accurate   304   17.26      17.24      15.99      15.95
Bit-accurate   305   17.26      17.23      16.90      16.87
Bit-accurate   306   17.18      17.16      16.21      16.39
Double         201   17.38      17.36      16.94      17.01
============== ===== ========== ========== ========== ==========

The runs were made without the gear of the timing loop (zr_tr chapter,
Loop filter). The gear acts ahead of the window and changes neither the
feedback latency nor the cycle offsets above. It lowers the jitter that
every figure of this table carries (``make measure-jitter``), and the table
has not been taken with it.

The settled equalizer loses at most 0.03 dB to the longer loop. The output
SNR varies far more from seed to seed than from one loop to the other, and
it follows the residual step of zr_foe (Known issues).

The delay matters most in CMA on the first rung of the step ladder, where
the step is largest. After the Y reinit on ``sing-cd`` (8 lanes, reset
settings), the bit-accurate model averaged 13.79 dB of equalizer SNR over
the eight blocks of 256 beats in its CMA period with 13 cycles, and 13.59
dB with 15 cycles. A smaller first rung at 8 update lanes would win back
part of those 0.2 dB at the cost of a slower acquisition. The figures above
give no reason for that trade, so the ladder is left as it is.
