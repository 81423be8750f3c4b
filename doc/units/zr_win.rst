zr_win overlapped window
========================

zr_win turns each beat of ``2L`` samples per component into the window that
the ``L`` lanes of zr_mimo filter. A symbol needs 21 samples centred on its
own sample ``2k``, and the symbols at the edges of a beat reach ten samples
back into the previous beat and nine samples forward into the next one. The
window of beat ``b`` therefore holds ``ZR_WIN_SMPS`` = ``2L + 19`` samples
per component, and zr_win outputs it one cycle after the following beat has
arrived.

Ports
-----

============ ==== =============== ==============================================================
Port         Dir  Width           Function
============ ==== =============== ==============================================================
clk          in   1               Clock
rst_n        in   1               Asynchronous reset, active low
tr_xi        in   2L x 12         Samples XI, sample ``s`` at ``[12s +: 12]``
tr_xq        in   2L x 12         Samples XQ
tr_yi        in   2L x 12         Samples YI
tr_yq        in   2L x 12         Samples YQ
tr_sb        in   ``ZR_SB_W``     Beat sideband
tr_dual_xi   in   32 x 12         Dual-path samples XI of zr_tr, slot ``c`` at ``[12c +: 12]``
tr_dual_xq   in   32 x 12         Dual-path samples XQ
tr_dual_yi   in   32 x 12         Dual-path samples YI
tr_dual_yq   in   32 x 12         Dual-path samples YQ
win_xi       out  (2L + 19) x 12  Window XI, element ``e`` at ``[12e +: 12]``
win_xq       out  (2L + 19) x 12  Window XQ
win_yi       out  (2L + 19) x 12  Window YI
win_yq       out  (2L + 19) x 12  Window YQ
win_sb       out  ``ZR_SB_W``     Sideband of the beat in the window
win_alt_xi   out  (2L + 19) x 12  Alternate window XI
win_alt_xq   out  (2L + 19) x 12  Alternate window XQ
win_alt_yi   out  (2L + 19) x 12  Alternate window YI
win_alt_yq   out  (2L + 19) x 12  Alternate window YQ
win_lane_xi  out  L x 21 x 12     Lane windows XI, element ``n`` of lane ``k`` at ``[12(21k + n) +: 12]``
win_lane_xq  out  L x 21 x 12     Lane windows XQ
win_lane_yi  out  L x 21 x 12     Lane windows YI
win_lane_yq  out  L x 21 x 12     Lane windows YQ
============ ==== =============== ==============================================================

All samples are Q2.9 two's complement and pass through unchanged.

Window contents
---------------

Sample ``s`` of beat ``b`` is stream sample ``2Lb + s``. Element ``e`` of the
window of beat ``b`` is stream sample ``2Lb - 10 + e``, which comes from one
of three beats:

============================= =========== ===========================
Elements                      Beat        Samples of that beat
============================= =========== ===========================
0 to 9                        ``b - 1``   ``2L - 10`` to ``2L - 1``
10 to ``2L + 9``              ``b``       0 to ``2L - 1``
``2L + 10`` to ``2L + 18``    ``b + 1``   0 to 8
============================= =========== ===========================

At 4 lanes a beat has only eight samples, so the ten look-back samples
span beats ``b - 2`` and ``b - 1``, and element 26 is sample 0 of beat
``b + 2``. The numbering ``2Lb - 10 + e`` still holds.

Lane ``k`` of zr_mimo uses elements ``2k`` to ``2k + 20``, and tap ``n``
multiplies element ``2k + 20 - n``, which is stream sample
``2(Lb + k) + 10 - n``.

An element whose beat had ``vld`` low reads zero. This holds for all three
parts of the window, and in particular the first valid beat after reset sees
zeros in elements 0 to 9. Elements of a beat that is itself not valid read
zero as well, although no unit downstream uses them.

Timing
------

``ZR_LAT_WIN`` is 3. The beat on ``tr_*`` in cycle ``c`` appears on
``win_*`` in cycle ``c + 3``, and ``win_sb`` in that cycle is the ``tr_sb`` of
cycle ``c``. The window is built from three registers in each component
window (zr_win_comp):

* The input register takes everything the component reads in every cycle:
  the beat on ``tr_*``, the dual-path slots on ``tr_dual_*``, the valid bits
  and the alternate-range selects. The alternate samples are picked from
  its outputs, so no path runs from a port of the tile into the window
  logic.
* The beat register takes the beat of the input register.
* The window register takes, in cycle ``c + 2``, the beat register (beat
  ``b``), the first nine samples of the input register (beat ``b + 1``) and
  its own elements ``2L`` to ``2L + 9`` (the last ten samples of beat
  ``b - 1``).

The ``vld`` bit of the beat register gates its samples, and the ``vld`` bit
of the input register gates the look-ahead samples. Because the look-back
is taken from the window register, which was loaded from gated values, no
separate history register exists.

At 4 lanes, element 26 belongs to beat ``b + 2``, which is in the input
register in cycle ``c + 3`` itself. That element passes from the input
register through the alternate-sample select and the valid gate to
``win_*`` without a further register, to keep the latency at three cycles.
At 8 lanes and more, all of ``win_*`` comes from window registers.

For this reason 4 lanes is a test configuration only. Unit tests and
synthesis of the single units may use it, but ``make pnr`` and any layout of
zr_win or of a chain that contains it must use 8 lanes or more, where the
unit is registered on every output.

Equalizer loop timing counts the equalizer loop from the cycle in which a
beat is on ``win_*``. The output components of zr_mimo register
``win_lane_*`` at their inputs.

Sample-domain commits
---------------------

zr_win has no setting of its own. Around a commit of a sample-domain setting
it builds the windows of the symbols ``S`` to ``S + 12`` from the dual path
of zr_fe and zr_tr, as the interface specification gives under Commits.

The alternate stream is the stream on ``tr_*`` with the samples ``2S - 10``
to ``2S + 14`` replaced by the dual path: stream sample ``P + c`` takes slot
``c`` of ``tr_dual_*`` for ``c`` = 4 to 28. ``P`` and ``S`` are those of the
latest beat on ``tr_sb`` that carried ``scmt`` (``P`` is ``soff`` samples
into that beat, and ``S = (P + 14) / 2``). Before the first such beat after
reset, the alternate stream is the stream on ``tr_*``.

* ``win_alt_*`` of beat ``b`` holds the alternate stream in the same
  placement as the main window: element ``e`` is alternate sample
  ``2Lb - 10 + e``, with the same zeroing of beats whose ``vld`` was low.
* ``win_*`` of beat ``b`` holds the alternate window on the beats after the
  beat that carries ``cmt`` whose lane 0 symbol ``Lb`` is at most ``S + 12``,
  and the main window on every other beat.

On the beat that carries ``cmt``, lane ``j`` takes its window from
``win_alt_*`` when ``j >= o`` and from ``win_*`` when ``j < o``. On every
other beat both windows agree in every element that a symbol from ``S`` on
reads, so ``win_*`` serves every lane. zr_win applies this selection itself
and delivers the result on ``win_lane_*``:

* Element ``n`` of lane ``j`` on ``win_lane_*`` is element ``2j + n`` of
  ``win_alt_*`` when the beat carries ``cmt`` and ``j >= o``, and element
  ``2j + n`` of ``win_*`` otherwise.

zr_mimo filters ``win_lane_*`` as it stands. zr_upd takes ``win_*`` and
``win_alt_*`` and applies the same selection to its update slots, a cycle
before the errors of the beat arrive.

The alternate window has its own beat and window registers, loaded the same
way from the alternate stream. On the beats that take the alternate window,
the main window register loads the alternate one whole, look-back included.
At 4 lanes the element that passes from the input register without a
further register also passes the slot multiplexer of the alternate stream.

The lane windows have a register of their own, ``L x 21`` samples per
component, which loads in the same cycle as the window registers. Its
multiplexer decides between the values that the main and the alternate
window registers load, with the lane select decoded from the sideband of the
beat register. The select therefore never reaches zr_mimo, whose
multipliers take their samples straight from this register. At 4 lanes the
element of beat ``b + 2`` reaches the lane windows behind the register, with
a registered copy of the lane select.

The alternate stream and the main stream differ only in the samples
``2S - 10`` to ``2S + 14``, which the symbols before ``S`` never read, so
``win_alt_*`` equals ``win_*`` on every beat whose window holds none of
them.

Reset
-----

The sideband registers and the valid bits and selects of the input
registers are reset to zero. The sample registers are not reset. In the
three cycles after reset, ``win_sb`` is zero and the window contents are
undefined. The gating above makes every later valid window independent of
what the sample registers held before reset.

If you model zr_win at beat level, keep the beats that the look-back reaches
(one beat, or two at 4 lanes) with their ``vld`` bits, and zero the samples of
any beat whose ``vld`` is low before you place them.

Checks
------

The bound checker ``zr_win_chk`` asserts that ``win_sb`` equals ``tr_sb``
delayed by ``ZR_LAT_WIN`` cycles, that the look-back and look-ahead elements
of a window are zero when their beat was not valid, and that ``win_alt_*``
equals ``win_*`` once no dual-path slot has been placed for six cycles.

Unit tests
----------

The testbench drives random samples and records every beat. It compares every
element of every window against the stream numbering above, with elements of
beats that were not valid expected as zero, and checks ``win_sb``. It checks
every lane window on ``win_lane_*`` in the same way, from the alternate
stream on the lanes from the commit offset on. It runs a fully valid stream,
then a commit every 97 beats at a random symbol with random dual-path
samples, where it also checks ``win_alt_*`` and the choice of ``win_*``, then
streams with 70 % and 20 % valid beats, then a reset in mid-traffic.

=================== ======= ===============================================
Make target         Lanes   Result
=================== ======= ===============================================
test-win-l4         4       Passes, 3,506 windows, 562 next to a gap, 30
                            taken from the alternate stream, 24 lane
                            windows from the alternate stream on a
                            commit beat
test-win-l8         8       Passes, 3,506 windows, 544 next to a gap, 17
                            taken from the alternate stream, 33 lane
                            windows from the alternate stream on a
                            commit beat
=================== ======= ===============================================
