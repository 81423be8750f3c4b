Zaratite-DSP interface specification
====================================

Zaratite-DSP is a fixed-rate receive pipeline for a DP-16QAM coherent ONU.
One clock ``clk`` carries one beat per cycle. A beat is ``2L`` samples on each
of the four ADC lanes, which is ``L`` symbol periods of both polarizations.
``L`` is 52 in the product and 4 or 8 in test builds (the macro
``ZR_CFG_LANES``). Every unit takes a beat and produces a beat in every cycle
at a fixed latency. Nothing stalls, so exactly ``L`` symbols per polarization
leave the FEC port in every cycle once its valid bit has risen.

This document gives what is seen at the ports and registers. The unit
chapters give the arithmetic of each unit, bit by bit.

Ports
-----

All ports are synchronous to the rising edge of ``clk``.

============== ====== ========= =================================================
Port           Dir    Width     Function
============== ====== ========= =================================================
clk            in     1         DSP clock, 480.77 MHz in the product
rst_n          in     1         Asynchronous reset, active low
adc_xi         in     2L x 8    ADC lane XI, sample ``s`` at bits ``[8s +: 8]``
adc_xq         in     2L x 8    ADC lane XQ
adc_yi         in     2L x 8    ADC lane YI
adc_yq         in     2L x 8    ADC lane YQ
psel           in     1         APB4 select
penable        in     1         APB4 enable
pwrite         in     1         APB4 direction
paddr          in     12        APB4 byte address, 4 KB window
pwdata         in     32        APB4 write data
pstrb          in     4         APB4 write strobes
pprot          in     3         APB4 protection, ignored
pready         out    1         APB4 ready
prdata         out    32        APB4 read data
pslverr        out    1         APB4 error
fec_vld        out    1         FEC port valid
fec_idx        out    64        Symbol index of lane 0 of the FEC beat
fec_x_hard     out    L x 4     Hard bits of X, lane ``j`` at ``[4j +: 4]``
fec_x_llr      out    L x 24    LLRs of X, lane ``j`` bit ``i`` at ``[24j + 6i +: 6]``
fec_y_hard     out    L x 4     Hard bits of Y
fec_y_llr      out    L x 24    LLRs of Y
syn_phase      out    8         Sampling-phase word to the clock synthesizer
syn_stb        out    1         Strobe, high for one cycle when syn_phase changes
irq            out    1         Interrupt, active high, level
============== ====== ========= =================================================

Samples and symbols
-------------------

ADC samples are 8-bit two's complement. Sample ``s`` of beat ``b`` is sample
``n = 2Lb + s`` of the stream, and symbol ``k`` of the stream is centred on
sample ``2k``. Symbol ``j`` of beat ``b`` (its lane ``j``) has index
``Lb + j``. Beat 0 is the first beat that the block samples after reset is
released (see Reset).

The 21 taps of an equalizer filter span samples ``2k - 10`` to ``2k + 10``:
tap ``n`` multiplies sample ``2k + 10 - n``.

Number formats
--------------

============================== =========================================
Signal                         Format
============================== =========================================
ADC samples                    8-bit two's complement
Samples after zr_fe and zr_tr  Q2.9, 12 bits
Equalizer outputs              Q2.9
Taps, host view                Q0.15, 16 bits
Taps, stored                   integer ``H = h * 2^bw`` in ``1 + bw - d`` bits
Equalizer error                Q2.10, 13 bits
LLRs                           6-bit two's complement, -31 to 31
============================== =========================================

Every requantization rounds half up (add half an LSB, then shift right
arithmetically) and saturates, except where a unit chapter says otherwise.

The target constellation at the equalizer output has 16QAM levels of
plus or minus 0.25 and 0.75 per axis (average power 0.625), and QPSK levels
of plus or minus 0.559 (the same power).

FEC port
--------

``fec_vld`` rises with the first output beat after reset and stays high until
the next reset. From then on every cycle carries ``L`` symbols per
polarization, and ``fec_idx`` steps by ``L``. The output beat of input beat
``b`` leaves ``ZR_LAT_TOTAL`` cycles after that beat enters zr_fe, so
``fec_idx`` equals the input index delayed by that latency.

Each symbol carries four hard bits and four LLRs in the same bit order: bit
0 is the sign of the real part, bit 1 its amplitude, bit 2 the sign of the
imaginary part and bit 3 its amplitude, Gray-mapped per axis. An LLR is
positive when its bit is more likely 0, and it is saturated to plus or minus
31. In QPSK, bits 1 and 3 are 0 and their LLRs are 0. The zr_dmap chapter
gives the arithmetic.

The carrier recovery cannot tell the four quadrants apart, so the
constellation at the FEC port can be turned by a multiple of a quarter turn,
and the turn can change at a cycle slip. The block does not resolve this
ambiguity. The FEC decoder or a framing layer must.

Beat sideband
-------------

A sideband travels with every beat through every unit, delayed with its
data. Its fields are given in ``zr_params.vh``.

========= ====== ===========================================================
Field     Width  Meaning
========= ====== ===========================================================
vld       1      The beat carries stream data
cmt       1      The symbol-domain commit switches on this beat
off       6      Lane offset ``o`` of the commit symbol in this beat
scmt      1      The sample-domain switch point lies in this beat
soff      7      Sample offset of the switch point in this beat
reacq     1      Reacquisition starts with this beat
pre       1      The commit on this beat loads the tap preload
========= ====== ===========================================================

The data of a beat with ``vld`` low is undefined. No unit lets such data into
a state or history register: history captured from it reads as zero, and
loops, counters and estimators do not advance on it.

Commits
-------

Settings are written into a shadow bank and take effect at a symbol index
``S`` that the host names. The lead is ``ZR_CMT_LEAD`` = 3 beats: an arm is
accepted when ``S >= I + 3L``, where ``I`` is the index of the next input
beat. For the input beat with index ``I``, ``I <= S < I + L``, the commit
marker is set with the lane offset ``o = S - I``.

Every unit keeps an active copy of its own settings and switches it as the
marked beat passes:

* Symbol-domain settings (format, radii, ``m``, ``k``, freeze, leakage, tap
  preload, slicer, LLR scale) switch per lane on the marked beat. Lane ``j``
  uses the new copy when ``j >= o``, and every later beat uses it in full.
* Sample-domain settings act on each sample. They are ``DC_EN``,
  ``GS_EN``, the lane gains and the skews of zr_fe. The beat that holds the
  sample ``P = 2S - 10 - ZR_SMP_LOOKBACK`` (``P = 2S - 14``) carries ``scmt``
  with ``soff = P - 2LI'`` (``I'`` its beat number). The main path of zr_fe
  switches at the sample ``Q = P + ZR_DUAL_SPAN`` (``Q = 2S + 12``), and the
  dual path computes the samples between them under the new settings, as
  the next section gives.
* Settings of loops and estimators that act on sums over a beat or a block
  switch at the first beat that begins at or after ``Q``. They are the DC
  shift, the Gram-Schmidt loop settings (``GS_FRZ``, ``GS_BLK``, ``GS_STEP``,
  ``GS_PWR``) and the five settings of zr_tr.

The settings of zr_tr take effect through the synthesizer loop, whose delay
``TR_SYN.DLY`` must be programmed to the delay of the clock synthesizer. The
longest supported value is 64 cycles (see the zr_tr chapter).

The shadow bank is locked from the arm until the commit marker has left
zr_dmap, and at least ``ZR_LAT_TOTAL`` cycles after the marked beat left
zr_csr (see Spacing of commits). Writes to shadowed registers while it is
locked are refused with PSLVERR. The commit can be cancelled until the first marker of either kind
is set on an input beat. After that, a cancel is refused with PSLVERR and
the commit completes. When the marker leaves zr_dmap, COMMIT_DONE is set, the
bank unlocks and the commit interrupt is raised. A cancel and a reset also
unlock the bank.

Symbols next to a sample-domain switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window of symbol ``k`` spans samples ``2k - 10`` to ``2k + 10`` of the
zr_tr output, and each of those samples depends on the ADC samples up to
three places before and after it (two behind and one ahead in the skew
filter of zr_fe, one behind and two ahead in the interpolator of zr_tr). The
symbols before ``S`` therefore read ADC samples up to ``2S + 11``, and the
symbols from ``S`` on read ADC samples from ``2S - 13``. No single switch
point serves both, so the samples in between are computed twice:

* The main path of zr_fe and zr_tr processes every ADC sample before ``Q``
  under the old settings and every sample from ``Q`` on under the new ones.
  Its output sample ``i`` is made only of old-setting samples for
  ``i <= 2S + 8`` and only of new-setting samples for ``i >= 2S + 15``.
* The dual path is a narrow copy of the pointwise stages of zr_fe and zr_tr,
  ``ZR_DUAL_SLOTS`` = 32 samples wide per lane. It processes the 32 ADC
  samples ``P`` to ``P + 31`` under the new settings and delivers zr_tr
  output samples ``2S - 10`` to ``2S + 14`` (the alternate range).
* zr_win builds the window of every symbol ``k`` from ``S`` to ``S + 12``
  from the dual path for the samples of the alternate range, and from the
  main path for all its other samples. Every other window comes from the
  main path alone.

Every symbol before ``S`` is thereby made only of old-setting samples, and
every symbol from ``S`` on only of new-setting samples.

Both paths use the same estimator values for a given beat: the DC estimate
``R``, the Gram-Schmidt coefficients and the interpolator weights of the
fine phase ``mu``. The estimators are fed from the main path alone, which is
unchanged by the commit before ``Q``, so an estimator can differ from a run
without the commit only from the beat that holds ``Q`` on. No estimator
output reaches the samples sooner than six beats after the beat it was
computed from (six for the DC estimate, nine for the Gram-Schmidt
coefficients, fourteen for the fine phase, and far longer for the
synthesizer word). The samples that the windows of symbols ``S - 13`` to
``S + 12`` read lie at most four beats after the beat that holds ``Q`` (at 4
lanes), so every one of them is computed with the estimator values of a run
without the commit. The loop settings switch at the first beat that begins
at or after ``Q``, so the same holds for them, and every estimator block
after the switch is made of new-setting samples only.

The arithmetic of the dual path is that of the main path, sample for
sample, with the new settings and the estimator values of the beat that
holds each sample. The zr_fe and zr_tr chapters give it, and the zr_win
chapter gives the windows. Nothing in it is saturated, counted or measured
on its own: ``fe_pow``, ``fe_sat``, the Gram-Schmidt sums and the Gardner
detector see the main path only. The dual path adds no cycle of latency and
does not change ``ZR_CMT_LEAD``.

On the beat that carries ``cmt`` with ``o > 0``, lanes before ``o`` need the
main-path values and lanes from ``o`` on need the dual-path values of the
same elements. zr_win therefore outputs a second window, ``win_alt_*``, and
lane ``j`` of zr_mimo and of the update lanes of zr_upd filters
``win_alt_*`` instead of ``win_*`` when the beat carries ``cmt`` and
``j >= o``. On every other beat ``win_*`` holds the window of every lane.

The dual path holds one commit at a time, and zr_csr spaces the commits so
that the next one never reaches it early (see Spacing of commits). A
reacquisition needs no special case, because it clears loop state only and
both paths read the same interpolator weights. A reset clears the dual path
with the rest of the block, and the commit is lost with it.

The top-level test ``top-fe-mixed`` commits each setting at a symbol inside
a beat and compares the window of every symbol from ``S - 16`` to ``S + 12``
with a run that kept the old value (symbols before ``S``) or had the new
value from before the window (symbols from ``S``), and ``top-fe-mixed-wide``
compares ``S - 16`` to ``S + 16``. For a loop setting only the symbols
before ``S`` are compared.

Spacing of commits
~~~~~~~~~~~~~~~~~~

The slots of the dual path, the alternate stream of zr_win and the held
alternate window of zr_upd serve one commit at a time. A second ``scmt`` that
reached zr_fe before they had been read would overwrite them, and a setting
written before every unit had taken the first commit would reach part of the
block. zr_csr keeps commits apart with the commit flight:

* An arm is refused while a commit is in flight, from the access edge of an
  accepted arm until the commit completes.
* The commit completes at the edge that ends the later of two cycles: the
  first cycle in which ``dmap_sb`` shows ``cmt`` and ``vld``, and the cycle
  ``ZR_LAT_TOTAL`` cycles after the one in which ``csr_sb`` carried ``cmt``.
  In the full block they are the same cycle. zr_csr waits for the second one
  on its own, so a marker that comes back early (as in the unit test and the
  formal bench of zr_csr) cannot end the commit sooner.

``ZR_LAT_TOTAL`` is 53, 47 and 42 cycles at 4, 8 and 52 lanes. With ``c1`` the
cycle in which ``csr_sb`` carries ``cmt`` of commit 1 on the beat with index
``I_c``, the first arm that can be accepted has its access phase in cycle
``c1 + ZR_LAT_TOTAL + 1``, so its input index is at least ``I_c +
(ZR_LAT_TOTAL + 2) L``. For any commit 2 after commit 1 this gives:

* ``S2 >= I_c + (ZR_LAT_TOTAL + 5) L`` and ``S1 <= I_c + L - 1``, so
  ``S2 - S1 >= (ZR_LAT_TOTAL + 4) L + 1``.
* ``P2 - P1 >= 2 (ZR_LAT_TOTAL + 4) L + 2`` samples (458 at 4 lanes, 818 at 8
  lanes and 4,786 at 52 lanes), far more than the 32 slots.
* The ``scmt`` beat of commit 2 lies at least ``ZR_LAT_TOTAL + 3`` beats after
  the ``cmt`` beat of commit 1.

The dual path of commit 1 is free ``ZR_LAT_TR + 3`` = 9 beats after its
``cmt`` beat. Its last slot lies at most two beats after the ``cmt`` beat, and
zr_tr reads the zr_fe slots of that beat until it leaves zr_tr, six cycles
after it left zr_fe. zr_win takes each zr_tr slot in the cycle its beat
arrives, the windows of ``S1`` to ``S1 + 12`` read samples at most five beats
after the ``cmt`` beat, and zr_upd holds the alternate window of the ``cmt``
beat for seven cycles. The refusal needs no cause of its own, because every
arm that could break this is an arm while a commit is in flight.

Every host sequence ends as follows:

========================================== ====================================
Host sequence                              Outcome
========================================== ====================================
ARM while a commit is in flight            Refused, with STATUS.ARM_REFUSED and
                                           INT_STATUS.CMT_FAIL set. This holds
                                           at the edge that completes the
                                           commit as well.
ARM with NEXT right after the completion   Accepted, with ``S = I + 3L``
ARM with ``S = I + L`` right after it      Refused by the lead, with
                                           ARM_REFUSED and CMT_FAIL set and
                                           ``CMT_IDX`` unchanged
ARM with ``S >= I + 3L`` at a later edge   Accepted
Write to the bank after an early marker    Refused until the commit completes
                                           (zr_csr alone, where ``dmap_sb``
                                           can show ``cmt`` early)
ARM, CANCEL before a marker, ARM           The second arm is accepted if ``S``
                                           meets the lead, because nothing is
                                           in flight
ARM, CANCEL after a marker, ARM            The cancel is refused, and so is the
                                           second arm until the commit
                                           completes
REACQ or loss of signal near a commit      No effect on the flight
First ARM after reset                      Only the lead applies
========================================== ====================================

Here "right after" means an access phase in the cycle after the edge that
completes the commit.

The closest pair of commits that a host can make is the following. Commit 1
has its ``cmt`` on ``csr_sb`` in cycle ``c1``, on the beat with index ``I_c``.
In cycle ``c1 + ZR_LAT_TOTAL`` ``dmap_sb`` shows it, and at the edge that ends
that cycle STATUS.DONE and INT_STATUS.CMT_DONE are set and the bank unlocks.
An arm whose access phase is in that cycle is refused. An arm with NEXT whose
access phase is in cycle ``c1 + ZR_LAT_TOTAL + 1`` is accepted:

* ``I = I_c + (ZR_LAT_TOTAL + 2) L``, and ``S2 = I + 3L = I_c +
  (ZR_LAT_TOTAL + 5) L``, which ``CMT_IDX_LO`` and ``CMT_IDX_HI`` read back.
* ``cmt`` of commit 2 is on ``csr_sb`` in cycle ``c1 + ZR_LAT_TOTAL + 5``, on
  the beat with index ``S2``, with ``off`` = 0.
* ``scmt`` of commit 2 holds ``P2 = 2 S2 - 14``. At 8 lanes it is on the
  beat before the ``cmt`` beat, in cycle ``c1 + 51``, with ``soff`` = 2. At 4
  lanes it is two beats before, in cycle ``c1 + 56``, with ``soff`` = 2, and
  at 52 lanes one beat before, in cycle ``c1 + 46``, with ``soff`` = 90.

At 8 lanes this gives ``S2 = I_c + 416``. With ``S1 = I_c + 7``, the last lane
of the ``cmt`` beat, ``S2 - S1`` is 409 and ``P2 - P1`` is 818 samples. An arm
without NEXT in the same cycle is accepted for every ``S >= S2`` and refused
for ``S = I + L`` or ``I + 2L``.

Loss of signal and the Y reinit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

zr_mon asserts loss of signal when the beat power of zr_fe has stayed below
``MON_LOS_THR.LO`` for ``MON_LOS_BEATS.ON`` valid beats in a row, and
releases it when the power has stayed above ``MON_LOS_THR.HI`` for
``MON_LOS_BEATS.OFF`` valid beats in a row (the zr_mon chapter gives the
rules). While it is asserted:

* zr_csr sets ``reacq`` on every beat of ``csr_sb``. The request enters the
  same path as a host REACQ, so the beat on ``csr_sb`` in cycle ``t + 2``
  carries ``reacq`` when ``mon_los`` is high in cycle ``t``, and a beat that
  carries ``cmt`` never carries ``reacq``. Such a beat passes the commit, and
  the beat after it carries ``reacq`` again, whether or not ``mon_los`` is
  still high.
* Every unit treats each of these beats as a reacquisition. The taps are
  loaded with the start set on every beat, zr_tr, zr_foe and zr_cpr are
  cleared on every beat, and the mode ladder restarts in CMA on every beat,
  with the step ladder and the amplitude loop of zr_err, so nothing adapts on
  noise. The output keeps flowing at full rate.
* A preload commit that falls inside the loss of signal loads the preload,
  which becomes the start set, and the next beat reloads it as the start set.

The last beat on ``csr_sb`` that carries ``reacq`` is the reacquisition from
which every unit starts together. The ladder runs its CMA count from that
beat. A loss of signal is counted once in ``CNT_LOS`` when it is asserted and
once in ``CNT_REACQ`` at its first ``reacq`` beat. A host REACQ while loss of
signal is asserted is merged into it.

When zr_mon finds a polarization singularity it drives ``mon_sing_req`` high
for one cycle. zr_upd then computes new Y filters from the X filters and
writes them into the tap register in one beat, as the zr_upd chapter gives.

* A reinit is written only from the X taps that are in the tap register when
  its computation starts, and only if no reacquisition or preload commit
  reached the tap register in between. A reacquisition or a preload commit
  cancels a reinit that is being computed or waits to be written.
* In zr_mon, a reacquisition or a preload commit discards the singularity
  measurement block in progress and restarts the hold-off. zr_mon takes
  this restart from the input sideband, one cycle before zr_upd writes the
  event to the tap register, so no request follows from measurements taken
  before an event that zr_upd wrote in or before the request's cycle. The
  zr_mon chapter gives the cycles.
* In the tap register a reinit ranks after a reacquisition and a preload
  commit and before a normal update, and it advances the tap epoch.

Tap events
----------

The tap register sees at most one event per beat, in this priority:
reacquisition, preload commit, normal update (unless the filter is frozen).
A reacquisition command that would fall on a beat that carries a commit
marker is moved to the following beat. A reacquisition and a preload each
advance the 5-bit tap epoch, and a normal update does not. Updates computed
from a beat filtered with an older epoch are discarded.

A preload commit restarts the mode ladder in CMA on its commit beat, with
the step ladder and the amplitude loop of zr_err, as a reacquisition does.

The polarization-singularity reinit of the Y filters ranks between the
preload commit and the normal update. It writes filters yx and yy in one
cycle, advances the tap epoch and restarts the mode ladder in CMA. A
reacquisition or preload commit that is written while it runs, or in its
write cycle, cancels it. The zr_upd chapter gives the arithmetic and the
timing.

Reset
-----

``rst_n`` resets the whole block, because there is one clock domain. It is
asserted asynchronously and released through a two-stage synchronizer. While
``rst_n`` is low, and until the third rising edge after it rises, ``pready``,
``fec_vld``, ``syn_stb`` and ``irq`` are low, ``syn_phase`` holds 0 and no
APB transfer is accepted. At that third edge ``pready`` rises and the input
sideband becomes valid. The beat on the ADC ports in the following cycle is
beat 0, with symbol index 0, and zr_fe samples it at the fourth edge. A
transfer whose access phase is in progress when reset is asserted is dropped.

.. include:: registers.rst
