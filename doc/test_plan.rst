Test plan
=========

Every test is a make target ``test-NAME`` and ends with a line ``TEST PASS``
when it passed. ``make test`` runs them all and counts the results. A test
listed in ``dv/known_issues.txt`` is reported and does not fail the run.

Unit tests
----------

Each unit test drives one unit at 4 and 8 lanes (zr_err also at 52) against a
reference written from the unit's chapter, and compares every output in every
cycle. The back-end chain test compares zr_foe, zr_cpr and zr_dmap together
with the C reference model.

================== ==========================================================
Test               What it covers
================== ==========================================================
csr-regs           Reset values and access types from ``sw/zr_regs.h``, every
                   word address, PSTRB, the input index latch, counters,
                   commands, interrupts, back-to-back transfers
csr-pslverr        Every refused transfer, including ``m`` above the
                   update-lane count at 4 lanes
csr-commit         Commits at lane offsets 0, 1, 7 and 51 (52 lanes), the lead
                   boundary, arm and shadow writes in flight, done and irq
csr-cancel         Cancel before, at and after the first marker
csr-reset          Reset alone, in mid-transfer and mid-commit, an access in
                   the first cycle after reset
fe-l4, fe-l8       Conversion, DC loop, input power, ``DC_EN`` switching at
                   the marked sample
fe-model-l4/l8     Lane gains with saturation count, skew filter, Gram-Schmidt
                   loop, every front-end setting committed at random sample
                   offsets, against the C model
fe-dual-l4/l8      The fe-model stimulus with every defined slot of
                   ``fe_dual_*`` compared with the C model in every cycle,
                   including the hold of each slot until the next commit
                   writes it, and a reset 1 to 16 cycles after the
                   ``scmt`` beat of every twentieth commit
fe-mixed-model     The commit cases of the ``top-fe-mixed*`` tests on the C
                   model alone at 4, 8 and 52 lanes, symbols ``S - 16`` to
                   ``S + 16``
tr-l4, tr-l8       Acquisition, 100 ppm over ten word wraps, a long strobe
                   interval, the longest delay, a gain commit, reacquisition
tr-dual-l4/l8      The tr-model stimulus with ``fe_dual_*`` driven as zr_fe
                   drives it, every defined slot of ``tr_dual_*`` compared
                   with the C model in every cycle, and a reset 1 to 16
                   cycles after the ``scmt`` beat of every eighth commit
win-l4, win-l8     Window contents and valid gaps
win-model-l4/l8    ``win_*`` and ``win_alt_*`` in every cycle against the C
                   model, with commits at random symbols and random
                   ``tr_dual_*`` in every cycle
win-alt-l4/l8      The same with a reset 1 to 16 cycles after every fourth
                   ``scmt`` beat
mimo-*             FIR arithmetic with every tap table, saturation, rounding
                   ties, distribution timing, the per-lane preload hold
err-l4/l8/l52      Update-slot mapping, radius select, rounding, the ladder,
                   a format commit per lane, the amplitude loop at its limits,
                   step-ladder rungs, the ladder restart on a preload commit
upd-*              Every ``m`` and ``k``, freeze, leakage, symmetric rounding
                   ties, the 1-bit edge tap saturating, host writes, snapshot,
                   epochs, preload and reacquisition, ``m`` commits in flight,
                   random step-ladder rungs and start steps
upd-reinit-*       Y reinit against the zr_upd chapter: random X taps, the
                   narrowest Y taps saturating, rounding ties, preload and
                   reacquisition during the reinit and in its write cycle,
                   a write meeting a normal update, reset
foe-*              CORDIC over the full range, NCO continuity, acquisition
cpr-l4, cpr-l8     Every test phase, unwrap, slip count and index, a format
                   commit on the first symbol of a slip
dmap-*             LLR grid, per-lane format switch, FEC index and valid
mon-recip          Serial reciprocal: 20,000 divisors, saturation, cycle
                   count, restart while busy
mon-l4, mon-l8     Every zr_mon output in every cycle: SNR and LLR scale,
                   error and decision power, lock hysteresis of all three
                   states, loss of signal through both thresholds, the
                   singularity with its hold-off, restarts, setting and
                   format commits, valid gaps, a reset in mid-traffic
================== ==========================================================

The ``*-model-l4`` and ``*-model-l8`` tests drive one RTL unit and the C
model's function for the same unit with the same random stimulus (valid
gaps, commits at random lane offsets with random settings, reacquisition,
and for zr_upd host writes, snapshots and preloads) and compare every output
in every cycle.

Top-level tests
---------------

The top-level tests run the 8-lane build of zr_top in the SystemVerilog
testbench. The ``top-lock-*`` tests compare the FEC port, the synthesizer
port, the interrupt, the tap register and every APB read with the C
reference model in every cycle.

Lockstep shows only that the RTL matches the model. Every ``top-lock-*`` test
below except ``top-lock-noise`` also expects the receiver to converge, and
ends with the outcome check of the testbench: symbols rebuilt from the FEC
port, lined up with the transmitted ones, output SNR of X and Y at least the
channel's Es/N0 less 1.5 dB (16.5 dB on every channel used) and no quadrant
change over the last 8192 symbols, at least 4096 beats after the test's last
disturbing event. ``dv/tb/README.rst`` gives the reasons for the limits.

=================== =========================================================
Test                What it covers
=================== =========================================================
top-smoke           Noise input, FEC sink and the bound checker
top-reset           Reset alone and in mid-traffic, the first access after
                    reset
top-apb             Every register, strobes, refused transfers, back-to-back
top-commit          Commits at offsets 0, 1, 5, 6 and 7, lead, cancel, done
top-latency         Feedback latency of the equalizer loop
top-lock-cold       Cold start on the convergence channel
top-lock-format     QPSK to 16QAM commit at a mid-beat symbol
top-lock-preload    Preload at a mid-beat symbol, checked lane by lane, and
                    the ladder back in CMA after each of the three preloads
top-lock-noise      Random samples, lockstep only
top-lock-mkf        ``m``, ``k`` and freeze commits during fast rotation
top-lock-reacq      Reacquisition followed within four beats by a preload
top-lock-snap       Snapshot reads while the taps move
top-lock-foe-*      Frequency offsets of 0 and plus or minus 2 GHz
top-lock-ppm        100 ppm sampling offset over many word wraps, the whole
                    sampling phase (coarse as applied plus fine) with no step
                    above 0.05 sample between beats
top-lock-ppm-ivl    The same with a strobe interval of 64 cycles
top-lock-phase      Acquisition from a random initial sampling phase, fine
                    phase within 0.1 sample and no saturation after settling
top-lock-trgain     Timing loop gain commit at a mid-beat symbol and back
top-lock-los        Loss of the input for 300 beats, its return and a host
                    reacquisition, output SNR back above 14 dB
top-lock-mrot       ``m`` from 8 to 1, 4, 2 and back to 8 on ``rot-fast``,
                    without freeze
top-lock-slip       ``SLIP_THR`` = 255 committed on the symbol of a cycle slip
                    that a first lockstep run found: the marker on that
                    symbol, the slips before the threshold's load beat
                    counted and none after, lockstep through the commit.
                    It runs on ``conv`` with a linewidth of 4 MHz so that
                    the phase search slips, with a floor 3 dB under the
                    channel
top-fe-iq           IQ gain and phase imbalance (1.5 dB, 10 degrees), output
                    SNR of at least 14 dB with the Gram-Schmidt stage, and
                    1 dB more than without it
top-fe-skew-p       Skew of +0.4 sample on X and -0.4 on Y, the same floor
                    and gain with the skew filter
top-fe-skew-m       Skew of -0.4 sample on X and +0.4 on Y
top-fe-gain         Lane gain commits, ``CNT_FE_SAT``, ``INT_STATUS.FE_SAT``
                    and CNT_CLR
top-fe-mixed        Commits of ``DC_EN``, the lane gains, the skews, ``GS_EN``,
                    the Gram-Schmidt loop and the timing loop inside a beat:
                    the window of every symbol from ``S - 12`` to ``S + 12``
                    equals that of a run with only the old setting (before
                    ``S``) or only the new one (from ``S``)
top-fe-mixed-wide   Every sample-domain setting inside a beat and on the first
                    and last symbol, the skews at their range ends, ``DC_EN``,
                    ``GS_EN`` and the gains, with the windows compared from
                    ``S - 16`` to ``S + 16``
top-fe-mixed-cut    A commit of every front-end setting and two timing-loop
                    settings, cut by a reset at fifteen points from before
                    its first mark to 44 cycles after it, each while the
                    commit is pending. Every main and alternate window from
                    that reset up to the next commit equals that of a run
                    without the cut, and the next commit passes the check
                    of ``top-fe-mixed-wide``
top-taps-sat        One-bit edge taps of the test table saturating on a
                    preload and under adaptation, never wrapping, counted
                    in ``CNT_TAP_SAT`` (own build with the test table)
top-taps-sat-prod   The same on the one-bit edge tap of the product table
                    (tap 20 of ``hxy``), in an 8-lane bench built with it
ga-smoke            Tap-width search: the equalizer replay of the test table
                    equal to a whole-model run, two generations, repeatable
                    with its seed, zero loss of the reference table against
                    itself
=================== =========================================================

Double-precision model
----------------------

``test-float-smoke`` runs the NumPy double-precision model of the equalizer,
carrier recovery and slicer on ``awgn-18`` at 52 lanes (624,000 symbols) and
passes when at least 100 bit errors were counted and the BER lies within
0.3 dB of the closed-form Gray 16QAM curve. ``measure-float`` and
``measure-float-cases`` are measurements outside ``make test``
(doc/results.rst).

Monitor tests
-------------

These top-level tests run in lockstep like the ``top-lock-*`` tests above
and also score the outcome. They rebuild every symbol of the FEC port from
its hard bits and LLRs, match each output on its own to a transmitted
polarization and delay, choose the quadrant per 64 symbols and report the
SNR of each output. The transmitted symbols come from
``dv/py/tx_symbols.py``, which the make target runs on the channel set.

====================== ======================================================
Test                   What it covers
====================== ======================================================
top-lock-sing          Both outputs on one polarization from the
                       centre-spike start (``sing``), the singularity
                       request, the Y filters written 64 cycles later, then
                       each output on its own transmitted polarization above
                       14 dB
top-lock-sing-cd       The same with 20 km of dispersion (``sing-cd``). Over
                       the last 2,048 symbols of the CMA period that follows
                       the reinit, Y is above 10 dB and within 1.5 dB of X,
                       which restarts in CMA with it. Both outputs end above
                       14 dB on distinct polarizations
top-lock-los-long      Loss for 6,144 beats (three CMA periods), the tap
                       register at the start set in every cycle of the hold,
                       ladder in CMA, FOE cleared, the LOS and LOS_END
                       interrupts, one count in CNT_LOS and CNT_REACQ, and
                       the output SNR back within 0.5 dB of its value before
                       the loss
top-lock-los-short     Loss for 200 beats (below ``MON_LOS_BEATS.ON``): no
                       LOS, no reacquisition, no tap event, no count, and the
                       taps adapting after it as before it
top-lock-reinit-pre    A preload commit that reaches the tap register while
                       a Y reinit runs: the reinit is cancelled, the taps
                       equal the preload, and a later host reacquisition
                       loads it intact
top-lock-reinit-reacq  The same with a host reacquisition, which loads the
                       centre-spike start set
top-lock-llr           Estimated LLR scale on ``awgn-18`` and ``awgn-12``
                       within 1.5 dB of the zr_mon formula at the channel's
                       Es/N0, larger at 18 dB and equal to the formula on
                       the SNR readouts, the FEC LLRs checked against it and
                       against an override of 100
top-apb-mon            Reset value and access type of every new register,
                       refusals in the new address ranges and while the bank
                       is locked, CNT_SYM and its latch, each new interrupt
                       source, a host REACQ merged into a loss, and a
                       committed block length and LLR gain
====================== ======================================================

Random initial state
--------------------

The tests below start from random initial values. Verilator sets every
register and memory from its random generator (``+verilator+rand+reset+2``)
on a fixed seed (``+verilator+seed+N``), so a run that depends on a value
before reset fails, and it fails the same way every time. The top-level
checker starts at the first clock edge that meets ``rst_n`` low.

=========================== ======================================== ==========
Test                        What it runs                             Seeds
=========================== ======================================== ==========
rand-top-smoke-s1, -s2      top-smoke                                1, 2
rand-top-reset-s1, -s2      top-reset                                1, 2
rand-top-lock-noise-s1, -s2 top-lock-noise, in lockstep              1, 2
rand-top-lock-preload-s3    top-lock-preload, in lockstep            3
rand-mimo-l4                mimo-l4-test on its own build            31, 32
rand-win-l4                 win-l4 on its own build                  33, 34
rand-csr-reset              csr-reset                                35, 36
fe-l4, fe-l8, tr-l4, tr-l8  The tests themselves                     7
win, mimo, err and upd      The ``*-model-l4`` and ``*-model-l8``    The test
``*-model-*``               tests themselves                         seed
=========================== ======================================== ==========

The other unit tests and the other top-level tests start from zero
(``--x-initial unique`` without the run-time option). The targets are in
``mk/rand.mk``.

Mutants
-------

Fifty deliberate faults, in two labelled draws from the unit RTL, check
that the unit tests catch what they should. doc/mutants.rst describes them
and gives the results.

Planned cases
-------------

These cases belong to parts that are not built yet, or to known
limitations. They are listed here so that the tests are written with the
parts.

* A singularity reinit followed within the loop latency by a loss of
  signal, with the epoch check. ``top-apb-mon`` runs a reinit followed by a
  loss several hundred cycles later, which no longer meets updates in
  flight.
* An ``m`` change during fast polarization rotation at 52 lanes (the 8-lane
  case is ``top-lock-mrot``).
* Lockstep at 52 lanes over the convergence target's 262,144 symbols.
