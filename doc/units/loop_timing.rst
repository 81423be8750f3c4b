Equalizer loop timing
=====================

The equalizer loop runs through zr_mimo, zr_err and zr_upd at fixed cycle
offsets. Cycle 0 below is the cycle in which a beat is visible on the
``win_*`` ports, which are the zr_mimo input register.

===== ============================================================
Cycle Event
===== ============================================================
0     Beat on ``win_*`` is multiplied with the taps in the
      distribution registers
3     Beat on ``mimo_*`` (``ZR_LAT_MIMO``)
8     Errors of its update lanes on ``err_*`` (``ZR_LAT_ERR``)
9     Each tap of zr_upd holds its own copy of the errors and window samples
13    Tap register on ``upd_taps`` includes its update (``ZR_LAT_UPD``)
15    First beat on ``win_*`` filtered with those taps (``ZR_LAT_DIST``)
===== ============================================================

The feedback latency is therefore 15 cycles, within the 16 cycles that the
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
``ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - 3`` = 14 cycles, so that a preload or a
reacquisition for the beat that reaches ``win_*`` in cycle ``c`` is visible on
``upd_taps`` in cycle ``c - 2``. A preload drives ``upd_taps_pre`` high for
that cycle with ``upd_taps_off`` set to the commit's lane offset. A
reacquisition loads the start set for every lane (offset 0).

The window samples that zr_upd correlates with the error are those of the
update lanes on ``win_*`` in cycle 0, delayed by 8 cycles inside zr_upd and
then copied into each tap with the errors.
