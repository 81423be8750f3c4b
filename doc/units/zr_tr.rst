zr_tr timing recovery
=====================

zr_tr closes the sampling-phase loop of the receiver. A Gardner detector on
the interpolated samples of both polarizations drives a PI loop whose phase
``tau`` is split in two parts. The coarse part goes to the clock synthesizer
on ``syn_phase`` and moves the ADC clock itself. The fine part, which is
``tau`` less the coarse phase that the samples now arriving were taken with,
is applied by a 4-tap cubic Lagrange interpolator in Farrow form. One fine
phase ``mu`` is computed per beat and shared by all its samples.

Because the synthesizer moves the ADC clock, the front end keeps delivering
exactly ``2L`` samples per cycle, and a sampling-frequency offset shows up as
a coarse phase that keeps turning. Inside zr_tr, ``tau`` and the coarse phase
keep their integer turns (whole samples), so the fine part never jumps when
the 8-bit port word wraps.

Ports
-----

============= ==== ============== ============================================
Port          Dir  Width          Function
============= ==== ============== ============================================
clk           in   1              Clock
rst_n         in   1              Asynchronous reset, active low
fe_xi         in   2L x 12        Samples XI in Q2.9, ``[12s +: 12]``
fe_xq         in   2L x 12        Samples XQ
fe_yi         in   2L x 12        Samples YI
fe_yq         in   2L x 12        Samples YQ
fe_sb         in   ``ZR_SB_W``    Sideband of the beat on ``fe_*``
csr_tr_en     in   1              Shadow value of the loop enable
csr_tr_kp     in   5              Shadow value of the proportional shift
csr_tr_ki     in   5              Shadow value of the integral shift
csr_tr_dly    in   8              Shadow value of the synthesizer delay
csr_tr_ivl    in   8              Shadow value of the coarse update interval
csr_tr_gkp    in   3              Shadow value of the gear offset of ``kp``
csr_tr_gki    in   3              Shadow value of the gear offset of ``ki``
mon_tim_lock  in   1              Timing lock of zr_mon
tr_xi         out  2L x 12        Interpolated samples XI in Q2.9
tr_xq         out  2L x 12        Interpolated samples XQ
tr_yi         out  2L x 12        Interpolated samples YI
tr_yq         out  2L x 12        Interpolated samples YQ
tr_sb         out  ``ZR_SB_W``    Sideband of the beat on ``tr_*``
tr_sat        out  1              The beat on ``tr_*`` used a saturated
                                  fine phase
tr_fine       out  16             Fine phase ``mu`` of the beat on ``tr_*``
syn_phase     out  8              Coarse phase word to the synthesizer
syn_stb       out  1              High for one cycle when ``syn_phase``
                                  changes
fe_dual_xi    in   32 x 12        Dual-path samples XI of zr_fe
fe_dual_xq    in   32 x 12        Dual-path samples XQ
fe_dual_yi    in   32 x 12        Dual-path samples YI
fe_dual_yq    in   32 x 12        Dual-path samples YQ
tr_dual_xi    out  32 x 12        Interpolated dual-path samples XI, slot
                                  ``c`` at ``[12c +: 12]``
tr_dual_xq    out  32 x 12        Interpolated dual-path samples XQ
tr_dual_yi    out  32 x 12        Interpolated dual-path samples YI
tr_dual_yq    out  32 x 12        Interpolated dual-path samples YQ
============= ==== ============== ============================================

Beat ``n`` below is the beat on ``fe_*`` in cycle ``n``. It appears on
``tr_*`` and ``tr_sb`` in cycle ``n + 6`` (``ZR_LAT_TR``), together with its
own ``tr_fine`` and ``tr_sat``.

Phase formats
-------------

All phases are in sample periods (one sample is half a symbol). A larger
phase means later sampling. Rounding is half up and saturation clamps to the
stated width unless the table says that a value wraps.

========= ======= ========= ===================================================
Quantity  Width   LSB       Meaning
========= ======= ========= ===================================================
``tau``   32 s    2^-24     Loop phase, wraps modulo 256 samples
``I``     32 s    2^-32     Integrator, samples per beat, saturates
``C``     16 u    2^-8      Coarse phase with integer turns, wraps modulo 256
                            samples. ``syn_phase`` is ``C[7:0]``
``mu``    16 s    2^-15     Fine phase, -16384 to 16384 (plus or minus half a
                            sample). ``tr_fine`` shows it
``e``     exact   2^-18     Gardner error of a beat
``H_k``   18 s    2^-16     Interpolator weights, ``k`` = -1, 0, 1, 2
========= ======= ========= ===================================================

The synthesizer
---------------

``syn_phase`` is an absolute phase modulo one sample. A value ``w`` means
that the ADC samples ``w/256`` of a sample period later than at ``w`` = 0.
The synthesizer must behave as follows:

* When ``syn_stb`` is high in cycle ``s``, the beat on ``adc_*`` in cycle
  ``s + dly`` is the first beat sampled at the new phase, where ``dly`` is
  the programmed ``csr_tr_dly``. Every sample of a beat is taken at one
  phase.
* The sampling instant moves by the step from the old to the new word taken
  the short way round, that is ``((new - old + 128) mod 256 - 128) / 256``
  of a sample.

zr_tr never asks for a step outside -128 to 127, so the direction is never
ambiguous. With these rules, sample ``i`` of the stream is taken at time
``i + C`` in the DSP clock grid, where ``C`` is the value of the coarse
register that applies to its beat, integer turns included.

Interpolator
------------

Output sample ``i`` of a lane is the cubic Lagrange interpolation at input
position ``i + mu`` through input samples ``i - 1`` to ``i + 2``. For beat
``n`` the window of a lane is:

============ ============================ =================================
Element      Source                       Reads zero when
============ ============================ =================================
``w[-1]``    Sample ``2L - 1`` of beat    Beat ``n - 1`` had ``vld`` low
             ``n - 1``
``w[0]`` to  Samples 0 to ``2L - 1`` of   (never gated)
``w[2L-1]``  beat ``n``
``w[2L]``,   Samples 0 and 1 of beat      Beat ``n + 1`` has ``vld`` low
``w[2L+1]``  ``n + 1``
============ ============================ =================================

and output sample ``s`` is

``Y[s] = sat12((H_-1 w[s-1] + H_0 w[s] + H_1 w[s+1] + H_2 w[s+2] + 2^15) >>> 16)``

with the sum formed exactly. The four weights come from ``mu`` of the beat
in five steps, each an exact integer operation followed by the stated shift:

#. ``m2 = (mu * mu + 2^14) >>> 15``
#. ``m3 = (m2 * mu + 2^14) >>> 15``
#. ``a = m3 - mu``
#. ``h2 = (a * 21845 + 2^15) >>> 16``
#. ``H_2 = h2``, ``H_-1 = m2 - mu - h2``, ``H_0 = 3 h2 - 2 m2 + 65536``,
   ``H_1 = m2 + mu - 3 h2``

``m2``, ``m3`` and ``a`` have an LSB of 2^-15 and the weights 2^-16. The
weights are the Lagrange polynomials ``H_2 = (mu^3 - mu) / 6``,
``H_-1 = (mu^2 - mu) / 2 - H_2``, ``H_0 = 1 - mu^2 + 3 H_2`` and
``H_1 = (mu^2 + mu) / 2 - 3 H_2``, and they sum to one. At ``mu`` = 0 the
weights are 0, 65536, 0 and 0, and the interpolator passes its input
unchanged.

When the coarse phase changes between two beats, the edge samples of those
beats are interpolated across samples taken at two phases. The error is
bounded by the coarse step, which is normally one word LSB.

Timing-error detector
---------------------

Symbol ``j`` of a beat sits on output sample ``2j`` and its preceding
midpoint on ``2j - 1``. For every lane (XI, XQ, YI, YQ) and every ``j`` from
0 to ``L - 1``:

``p = Y[2j - 1] * (Y[2j - 2] - Y[2j])``

where ``Y[-2]`` and ``Y[-1]`` are output samples ``2L - 2`` and ``2L - 1`` of
the previous beat, or zero when that beat had ``vld`` low. The error of the
beat is the exact sum of the ``4L`` products, ``|e| < 2^31``. A positive
``e`` means that the samples are early, so the loop moves ``tau`` up.

Loop filter
-----------

For a beat ``m`` that reaches the loop stage with ``vld`` and its ``en``
both 1, ``reacq`` 0 and a fine phase that did not saturate:

* ``P = sat32(round(e * 2^(4 - kp')))``
* ``D = round(e * 2^(13 - ki'))``, exact
* ``tau`` takes ``(tau + P + (I >>> 8)) mod 2^32``, with the value of ``I``
  before this update
* ``I`` takes ``sat32(I + D)``, with the sum formed exactly

Here ``round(v * 2^-r)`` for ``r > 0`` is ``(v + 2^(r-1)) >>> r``, and a
positive power is an exact left shift. In samples, ``tau`` moves by
``2^-(kp' + 2) e + I`` per beat and ``I`` by ``2^-(ki' + 1) e``, where ``e``
and ``I`` are taken at their LSB weights above. ``tau`` and ``I`` hold for
a beat whose ``vld`` or ``en`` is 0. A loop with ``en`` at 0 therefore holds its phase and its
frequency, and the coarse word stops leading (see below).

The shifts ``kp'`` and ``ki'`` are the beat's ``kp`` and ``ki``, narrowed by
the gear while zr_mon holds timing lock:

* ``kp' = min(kp + gkp, 31)`` and ``ki' = min(ki + gki, 31)`` when
  ``mon_tim_lock`` is 1 in cycle ``m + 8``, in which the beat is at the loop
  filter input and its ``kp`` and ``ki`` are read
* ``kp' = kp`` and ``ki' = ki`` otherwise

``gkp`` and ``gki`` are the beat's gear offsets, and 0 turns the gear off.
The gear changes neither ``tau`` nor ``I``, so the phase and the rate stay
continuous at the switch in either direction. A reacquisition clears the
timing lock of zr_mon, so the loop acquires with the wide gains again. The
reset offsets of 4 and 7 divide the proportional gain by 16 and the integral
gain by 128 while lock is held.

A valid, enabled beat whose fine phase saturated was not interpolated at
``tau``, so its error is discarded. ``tau`` then takes
``(tau + (I >>> 8)) mod 2^32`` and ``I`` holds. The phase coasts at the
integrator's rate until the coarse word has caught up with it, instead of
winding up against a delayed actuator.

Coarse phase word
-----------------

A free-running interval counter ``ic`` launches a coarse decision in every
cycle in which it is 0 and then reloads with ``max(ivl, 1) - 1``. Otherwise
it counts down. A decision launched in cycle ``t`` reads the registers of
that cycle (``tau``, ``I``, ``en``, ``dly`` and ``ivl``) and goes through
three steps:

#. Lead. ``r = en ? (I >>> 12) : 0``, a rate with an LSB of 2^-20 sample per
   beat, and ``G = 2 dly + 2 ZR_LAT_FE - 3 + max(ivl, 1)``, which is
   ``2 dly + 15 + max(ivl, 1)`` at ``ZR_LAT_FE`` = 9. The lead is
   ``r * G`` with an LSB of 2^-21.
#. Target. ``T = (tau + 8 r G + 2^15) mod 2^32`` and the target word is
   ``T >> 16``, 16 bits.
#. Step, in cycle ``t + 2``. ``d`` is ``target - C``, with ``C`` as it
   stands in that cycle, taken modulo 2^16 as a signed value and clamped to
   -128 to 127. If ``d`` is not 0, ``C`` takes
   ``(C + d) mod 2^16`` and ``syn_stb`` is high in cycle ``t + 3``, the
   first cycle in which ``syn_phase`` shows the new word.

``G / 2`` is the number of beats from the decision to the middle of the
stretch of beats that will be interpolated with the new word: the programmed
delay, the ADC-to-interpolator latency and half the interval, less the
cycles of the decision and weight pipelines. The coarse word therefore leads
``tau`` by the integrator's rate times that delay, and the fine phase stays
within about ``|I| (max(ivl, 1) - 1) / 2`` plus half a word LSB of zero in
steady state. ``syn_phase`` changes at most once per ``max(ivl, 1)`` cycles,
except at a reacquisition.

Fine phase
----------

A delay line ``Q[0]`` to ``Q[255]`` follows ``C``. In every cycle ``Q[0]``
takes ``C``, ``Q[i]`` takes ``Q[i - 1]`` and a register ``Ca`` takes
``Q[dly + ZR_LAT_FE - 6]``, which is ``Q[dly + 3]`` at ``ZR_LAT_FE`` = 9.
``Ca`` is the coarse phase that the beat entering the weight pipeline in
that cycle was sampled with, because

``Ca(t) = C(t - 5 - dly)``

and beat ``n``, which enters the weight pipeline in cycle ``n - 4``, was on
``adc_*`` in cycle ``n - 9``. Its fine phase is formed from ``tau(n - 4)``
and ``Ca(n - 4)``:

#. ``f = tau - Ca * 2^16``, taken modulo 2^32 as a signed value
#. ``u = (f + 2^8) >>> 9``
#. ``mu = clamp(u, -16384, 16384)``, saturated when ``u`` is outside that
   range

``tr_fine`` shows ``mu`` with the beat on ``tr_*``, and ``tr_sat`` is high
for that beat when ``mu`` saturated and the beat has ``vld`` 1.

Cycle timing
------------

The table follows beat ``n`` through the registers. ``X(t)`` is the value of
register ``X`` in cycle ``t``.

============= ==================================================================
Cycle         Registers
============= ==================================================================
``n - 4``     ``tau`` and ``Ca`` read for the beat's fine phase
``n - 3``     ``mu``
``n + 1``     Beat ``n`` in the input register, weights ``H`` of beat ``n``
``n + 2``     Window of beat ``n`` and a copy of its weights in each sample
              pair of the interpolator, beat ``n + 1`` in the input register
``n + 3``     Interpolator products
``n + 4``     ``Y`` of beat ``n``
``n + 5``     Detector midpoints and differences
``n + 6``     Beat on ``tr_*`` with ``tr_fine`` and ``tr_sat``, detector
              products
``n + 7``     Group sums of the products (16 a group)
``n + 8``     ``e``, settings of the beat with the gear sums
``n + 9``     ``P`` and ``D`` formed with both the plain and the geared
              shifts, and the ``mon_tim_lock`` of cycle ``n + 8`` that
              selects between them
``n + 10``    ``tau`` and ``I`` include beat ``n``
============= ==================================================================

The error of beat ``n`` first changes the interpolation of beat ``n + 14``.
Per cycle, with ``m = t - 9`` the beat at the loop stage:

``I(t + 1) = sat32(I(t) + D(m))``

``tau(t + 1) = (tau(t) + P(m) + (I(t) >>> 8)) mod 2^32``

when beat ``m`` updates the loop, ``I(t + 1) = I(t)`` and
``tau(t + 1) = (tau(t) + (I(t) >>> 8)) mod 2^32`` when it coasts, and
``I(t + 1) = I(t)`` and ``tau(t + 1) = tau(t)`` otherwise. The saturation
flag of beat ``m`` is the one computed in cycle ``m - 4``.

Settings and commits
--------------------

zr_tr keeps its own active copy of each setting, reset to the values in
``zr_cfg.vh``. All seven are loop settings. The first beat with the new
values is the first beat that begins at or after the sample
``Q = P + ZR_DUAL_SPAN`` of the commit: with ``soff`` the offset of ``P`` in
the beat that carries ``scmt``, it is the beat ``ceil((soff + 26) / 2L)``
beats after that beat. Beats are counted whether or not their ``vld`` is
set.

======= ===== ===== ===========================================================
Setting Width Reset Use
======= ===== ===== ===========================================================
en      1     1     Loop update of the beat, rate in the coarse lead
kp      5     7     Proportional shift of the beat's error
ki      5     14    Integral shift of the beat's error
dly     8     8     Synthesizer delay in cycles, delay line tap and lead
ivl     8     4     Cycles between coarse decisions (0 acts as 1)
gkp     3     4     Gear offset of the proportional shift
gki     3     7     Gear offset of the integral shift
======= ===== ===== ===========================================================

A loop setting changes only the updates from the switch beat ``m`` on, so it
reaches the sampling phase after the loop delay, later than every window
that the dual path serves (see the interface specification under Commits).

The settings of a beat are selected in cycle ``m + 7``, a cycle before the
beat reaches the loop filter input, and registered with the gear sums
``kp + gkp`` and ``ki + gki``, so the ``csr_tr_*`` inputs are sampled in cycle
``m + 7`` of the switch beat. The lock of the shadow bank holds them from
the arm of the commit on. ``kp``, ``ki``, ``gkp``, ``gki`` and ``en`` of beat
``m`` and of every later beat are the new values. The registers that the cycle-based parts use
(``en`` in the lead, ``dly`` and ``ivl``) hold the new values from cycle
``m + 9``. The interval counter reloads with the ``ivl`` that is active when
it reaches 0.

Dual path
---------

zr_tr interpolates the dual-path samples of zr_fe with the same arithmetic
as its main path. Slot ``c`` holds stream sample ``P + c`` as in zr_fe. For
the slots ``c`` = 4 to 28, which are the output samples ``2S - 10`` to
``2S + 14``,

``Y~[c] = sat12((H_-1 f~[c-1] + H_0 f~[c] + H_1 f~[c+1] + H_2 f~[c+2] + 2^15) >>> 16)``

where ``f~`` is ``fe_dual_*`` and the weights ``H`` are those of the beat
that holds sample ``P + c``, which the main path uses for the same beat. An
element ``f~`` whose slot lies in a beat with ``vld`` 0 reads zero.
``tr_dual_*`` carries ``Y~``. Slot ``c`` takes its value in the cycle in which
the beat that holds sample ``P + c`` appears on ``tr_*``, and keeps it until
the same slot is written for the next commit. Slots 0 to 3 and 29 to 31
are not defined. The Gardner detector sees the main path only.

zr_tr registers ``fe_dual_*`` as it arrives and multiplies slot ``c`` in
stage 4 of its beat. A slot of ``fe_dual_*`` must therefore keep its value
for 4 cycles from the cycle in which its beat is on ``fe_*``, which zr_fe
does by holding every slot until the next commit.

Reset and reacquisition
-----------------------

Reset clears ``tau``, ``I``, ``C``, ``Ca``, the delay line, the decision
pipeline, ``ic``, ``syn_stb``, ``tr_fine``, ``tr_sat`` and the sideband
pipeline and the slot tracking of the dual path to 0, and loads the active
settings with their reset values. The
history samples of the interpolator and the detector read zero until a valid
beat has passed. The first decision is launched in the first cycle after
reset.

A beat with ``reacq`` set clears the loop state when it reaches the loop
stage in cycle ``m + 9``. The clear acts at the edge that ends cycle
``m + 9``, and a decision launched in that cycle is dropped too. At that
edge ``tau``, ``I``, ``C``, ``Ca`` and the delay line take 0, the decisions
in flight are dropped, ``ic`` reloads with ``max(ivl, 1) - 1``, and ``syn_stb`` is high in cycle ``m + 10`` if
``syn_phase`` was not 0. The error of the reacquisition beat is discarded,
and beat ``m + 1`` is the first one to update the new loop. For ``dly + 8``
beats after the clear, the interpolator treats samples that were still taken
at the old coarse phase as taken at 0. This strobe is the only change of
``syn_phase`` that can follow another one by less than ``ivl`` cycles.

Limits
------

One coarse step covers at most 127/256 of a sample, so the interval must
satisfy ``|rate| * max(ivl, 1) < 0.5`` sample. At 100 ppm that allows an
interval of up to 47 cycles at 52 lanes and up to 312 cycles at 8 lanes.
With a long interval the coarse word cannot follow the phase steps of an
acquisition. You should acquire with a short interval and commit the long
one afterwards.

The longest supported synthesizer delay is 64 cycles. The lead grows with
the delay, and the fine phase then carries the wander of ``tau`` and the
noise of ``I`` over ``G / 2`` beats. In the unit tests at the per-beat rate
of 100 ppm at 52 lanes (0.0104 sample per beat), a delay of 64 cycles kept
the fine phase within 0.16 of a sample in every run. At 128 cycles it
reached 0.44 of a sample in some runs, and at 192 and 255 cycles it
saturated. Longer delays of the register range are accepted but are not
supported.

With a long delay, ``I`` should change little over ``G / 2`` beats. The gear
narrows the integrator once timing lock is held, and you can narrow it further
by committing a larger ``ki`` after the acquisition. The unit tests commit
``ki`` larger by two with the gear at its reset offsets.

Checks
------

The bound checker ``zr_tr_chk`` asserts that ``tr_sb`` equals ``fe_sb``
delayed by six cycles, that ``syn_phase`` changes only in a cycle with
``syn_stb`` high, that every coarse step lies in -128 to 127, that ``tr_fine``
stays within -16384 to 16384 and that ``tr_sat`` is high only for a valid
beat. It also asserts that two strobes are at least as far apart as the
interval that was active when the first of them was decided. When the first is
a reacquisition strobe, the interval of the cycle of its clear applies
instead, because ``ic`` reloads in that cycle. The first strobe after reset or
a reacquisition is checked neither for its step nor against the strobe before
it.

Unit tests
----------

Each test drives zr_tr with a band-limited signal (16QAM levels of plus or
minus 0.25 and 0.75 on every lane, raised-cosine pulses with a roll-off of
0.25) whose sampling phase comes from a synthesizer stand-in in the testbench
that follows the rules above, with a sampling-frequency offset in ppm. The
testbench contains a bit-exact model of this chapter and compares
``tr_*``, ``tr_sb``, ``tr_fine``, ``tr_sat``, ``syn_phase`` and ``syn_stb``
with it in every cycle. It drives ``fe_dual_*`` with random values in the
slots of each commit and compares every defined slot of ``tr_dual_*`` of a
valid beat from the cycle in which its beat leaves. It also measures the
timing error of the symbol samples against the true symbol centres.

``mon_tim_lock`` comes from a stand-in of the zr_mon timing lock at its reset
settings. It sums the activity ``|mu - 2 mu1 + mu2|`` of the valid beats on
``tr_*`` over blocks of 256 beats, calls a block good when the sum shifted
right by 8 is at most 2048 and no beat saturated, and sets the lock after 3
good blocks and clears it after 3 bad ones. Reset and a reacquisition beat
clear it. Every scenario commits the gear at its reset offsets.

=================== ===========================================================
Make target         What it runs
=================== ===========================================================
test-tr-l4          The scenarios below at 4 lanes
test-tr-l8          The same at 8 lanes
=================== ===========================================================

============== ============================================================
Scenario       Conditions and checks
============== ============================================================
acquisition    Random initial phase, no offset. Settles within 1500 beats,
               mean Gardner error below a tenth of its rms
100ppm         100 ppm over at least ten word wraps. No saturation, fine
               phase within 0.1 and continuous (step below 0.05)
long-interval  100 ppm, interval committed from 4 to 160 after 1500 beats.
               No saturation, fine phase within 0.25
longest-delay  100 ppm with a delay of 64, ``ki`` raised by two after
               2000 beats. No saturation, fine phase within 0.3, timing
               lock reached and most beats on the narrow gear
delay-52       The same at 1300 ppm (4 lanes) or 650 ppm (8 lanes), the
               per-beat rate of 100 ppm at 52 lanes
gain-switch    Gains, delay and interval committed at a random sample offset
               and back at offset 0
reacquisition  ``reacq`` clears the loop, which settles again
gear-toggle    100 ppm with ``mon_tim_lock`` toggled at random cycles, 1 to
               40 cycles apart. At least 1000 beats on each gear
gaps-reset     10 % of the beats not valid, and a reset in mid-traffic
============== ============================================================

In ``100ppm``, ``longest-delay`` and ``delay-52`` the timing lock must rise
and more beats must reach the loop filter on the narrow gear than on the wide
one.

The tests use ``kp`` = 4 and ``ki`` = 11 at 4 lanes and ``kp`` = 5 and
``ki`` = 12 at 8 lanes. Phases below are in samples and settling is counted
from the last commit or reset.

============== ========== ========== ========== ==========
Scenario       Settling   Max fine   Max fine   Max timing
               (4 / 8)    (4 lanes)  (8 lanes)  error (8)
============== ========== ========== ========== ==========
acquisition    170 / 30   0.039      0.015      0.012
100ppm         183 / 165  0.033      0.019      0.010
long-interval  0 / 0      0.068      0.132      0.013
longest-delay  0 / 0      0.122      0.101      0.049
delay-52       0 / 0      0.139      0.101      0.029
gear-toggle    615 / 542  0.057      0.030      0.030
============== ========== ========== ========== ==========

The figures were taken with ``ZR_LAT_FE`` = 9 and the gear at the offsets
3 and 6 (``make test-tr-l4`` and ``make test-tr-l8``). The tests pass with
the reset offsets 4 and 7, and the table has not been taken with them. At 8 lanes the
``delay-52`` scenario turned the word 64 times without a saturated beat. No
unit test covers the 52-lane build.

Top-level test
--------------

``make test-top-lock-gear`` runs the 8-lane block in lockstep with the model
on ``ppm-p100`` (100 ppm). It checks that the loop runs on the narrow gains
from the cycle in which ``mon_tim_lock`` rises, that a host reacquisition
returns it to the wide gains until the lock is back, and that offsets of 0
committed in ``TR_CTRL`` turn the gear off and the reset offsets turn it on
again. With the gear the timing activity (``MON_ACT``) must be lower than
without it, the fine phase must stay within 0.1 sample without saturating,
and the output after the reacquisition must meet the outcome floor.

================================= ===============================
Window (1,000 cycles)             Peak fine phase, ``MON_ACT``
================================= ===============================
Narrow gains after the first lock 0.0074 sample, 113
Gear off by a commit              0.0320 sample, 178
Gear on again                     0.0066 sample, 111
================================= ===============================

The output ended at 16.78 dB (X) and 16.87 dB (Y) over the last 8,192
symbols, against the floor of 16.5 dB, with no quadrant change.
