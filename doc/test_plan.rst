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
upd-reinit-l*-prod The same with the searched table, at 4 and 8 lanes. With
                   every table, the DC gain cases of each branch of ``t``
                   and the equal-gain case of the rounding ties build their
                   X taps on the grid and within the range of each
                   coefficient, and take the expected branch and tie count
                   from the loaded taps. Each gain case repeats its request
                   while the engine is busy
upd-reinit-l8-rand The same with two random tap tables, ``bw`` up to 15 and
                   up to 9 and ``d`` up to 4, which ``gen_tap_tables.py``
                   writes in place of the searched table in a copy of the
                   include folder under the build folder. Outside ``make
                   test``, because its two bench builds take about five
                   minutes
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
top-taps-sat        One-bit taps of the cross filters in the test table,
                    edge taps with ``bw`` = 0 among them, saturating on a
                    preload and under adaptation, never wrapping, counted
                    in ``CNT_TAP_SAT`` (own build with the test table)
top-taps-sat-prod   The same on the one-bit taps of the product table, on
                    the 8-lane bench of the other top-level tests
ga-smoke            Tap-width search: the equalizer replay of the test table
                    equal to a whole-model run at 8 and 52 lanes, also when
                    only the update lanes are filtered between marked beats,
                    two generations run through and again stopped and
                    resumed with equal results, a checkpoint of another
                    model refused, a new search refused on an unfinished
                    checkpoint, zero loss of the reference table against
                    itself
=================== =========================================================

Full-size lockstep
------------------

``make lockstep-52`` and ``make lockstep-52-ref`` build the testbench at 52
lanes, the product's lane count, and run ``lock-cold`` on ``conv`` in
lockstep with the outcome check above. ``lockstep-52`` uses the default
table, which is the product table, and ``lockstep-52-ref`` is built with
``ZR_CFG_TAPS_REF`` in its own folder (``build/tb/l52-ref``). The scored
window starts 4,096 beats after reset. Both are outside ``make test``
because of their build time.

Each was run once with ``NPROC=2`` while other builds shared the machine
(load average 15 to 35 on 8 cores). The build time is wall time, and the
run time is the CPU time of the simulation. The reference run was made
while the reference table was the default, with ``make lockstep-52``, on
RTL whose outputs the later timing changes of zr_cpr, zr_fe and zr_tr do not
alter.

================ ========= ====== ====== ====== ==================================
Target           Table     Build  Run    Cycles Result
================ ========= ====== ====== ====== ==================================
lockstep-52      product   n/a    n/a    4,287  Bit-exact, X 16.55 dB, Y 16.46 dB,
                                                Y below the floor of 16.5 dB, fail
lockstep-52-ref  reference 40 min 81 s   4,287  Bit-exact, X 16.71 dB, Y 16.69 dB,
                                                no quadrant change, pass
================ ========= ====== ====== ====== ==================================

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

Commit and restart corner tests
-------------------------------

These top-level tests run in lockstep and check their outcome on their own,
without the model: the tap register, the rung of zr_err, the FEC port and
the counters read over APB. Each runs several passes from reset in one run
of the 8-lane bench, or a sweep of restarts inside one run.

========================= =====================================================
Test                      What it covers
========================= =====================================================
top-review-sing-pre       The centre-spike start of ``sing`` drives both
                          outputs onto one polarization. The filters are
                          frozen there and the first singularity request is
                          found. The frozen set is then preloaded again before
                          every offset, with a committed hold-off of 512 beats
                          and blocks of 64 beats, and a preload commit is
                          placed with its beat on ``mimo_*`` at every cycle
                          from 15 before to 20 after the request that follows.
                          The tap register must hold the preload from its
                          write to 150 cycles after the request, with one
                          epoch step. Up to 6 cycles after the request (19
                          after the last beat of the block) the request is
                          dropped, with no SING interrupt and no count in
                          CNT_SING. From 7 cycles on both come once
top-review-sing-reacq     The same sweep with a host REACQ, after which the
                          tap register must hold the start set, which is the
                          singular set of the last preload
top-review-gain           ``MON_LLR.GAIN`` from 128 to 200 at a symbol in the
                          middle of a beat, 3,000 cycles into ``conv``. Symbols
                          ``S - 52`` to ``S + 52`` on the FEC port are
                          bit-exact with a run that keeps 128 and a run that
                          holds 200 from reset, both committing at the same
                          symbol, and the two gains differ on at least half of
                          the symbols on each side
top-review-ladder         ``RUNG_BEATS`` from 2,048 to 1,024 at about beat
                          1,500 of rung 0 starts rung 1 within 1,024 beats. A
                          reacquisition starts rung 1 exactly 1,024 beats
                          later. ``RUNG_BEATS`` = 0 shows rung 15, and turning
                          the ladder on again after 1,000 beats resumes the
                          rung where it was turned off and moves on within one
                          rung. After a reacquisition while the ladder is off,
                          turning it on starts at rung 0. The rung is
                          ``err_rung`` of zr_err, read through the hierarchy
top-review-slip           A scout pass polls CNT_SLIP and SLIP_IDX and finds a
                          beat on ``cpr_*`` with one slipped group, no other
                          slip within 40 cycles and a count of one in
                          CNT_SLIP. Four passes from reset commit ``SLIP_THR`` =
                          255 at the group's first symbol plus 1 and plus 3
                          (the group starts before ``S`` and counts the slip
                          at 40), and plus 0 and minus 1 (the group starts at
                          or after ``S`` and does not count it). CNT_SLIP and
                          SLIP_IDX must match the scout's count
========================= =====================================================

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

Sixty deliberate faults, in three labelled draws from the unit RTL, check
that the unit tests catch what they should. doc/mutants.rst describes them
and gives the results.

Requirements map
----------------

The table maps every invariant, target and corner case of the requirements
to the tests that check it. The findings of the design review carry their
tests in their own column of doc/design_review.rst, and each test named
there is a target of ``make test`` or is marked as planned there. A target
that is measured outside ``make test`` is named with its make target.

================================= ===========================================
Requirement                       Tests
================================= ===========================================
52 symbols per polarization every Bound checker of the top-level bench in
cycle, in order, no bubble        every ``top-*`` test, dmap-chain-l8,
                                  formal-csr-commit
Commit on the named symbol, no    csr-commit, csr-commit-l4, csr-cancel,
mix of old and new settings       csr-cancel-l4, formal-csr-commit,
                                  formal-csr-commit-l8, top-commit,
                                  top-lock-format, top-lock-preload,
                                  top-lock-trgain, ``top-fe-mixed-*``
Coherent tap snapshot             formal-upd-snap, formal-upd-snap-host,
                                  upd-l8-test, top-lock-snap
Tap saturation counted, never     mimo-l4-test, upd-l4-test,
wrapped                           upd-reinit-l4-test, top-taps-sat,
                                  top-taps-sat-prod
RTL bit-exact with the model      Every ``top-lock-*`` test, the unit tests
                                  against the model (``*-model-l*``,
                                  ``fe-dual-l*``, ``tr-dual-l*``), ``rand-top-*``
Target 1, SNR within 0.4 dB of    ``make measure-snr`` (measure-smoke in
the reference formats             ``make test`` checks only that a figure
                                  comes out)
Target 2, feedback latency at     top-latency
most 16 cycles
Target 3, convergence inside      ``make measure-conv``, and top-lock-cold
262,144 symbols                   and top-lock-format for the outcome at 8
                                  lanes
Target 4, BER within 0.3 dB of    ``make measure-ber``, float-smoke
the 16QAM curve
Both outputs on one               top-lock-sing, top-lock-sing-cd
polarization
Commit on a cycle-slip symbol     top-lock-slip
Edge tap with zero fractional     top-taps-sat, mimo-l4-test
bits saturating
``m`` change during fast          top-lock-mrot, top-lock-mkf
polarization rotation
Loss of signal and                top-lock-los, top-lock-los-long,
reacquisition                     top-lock-los-short, top-lock-reacq
Each reset alone, in traffic, and top-reset, csr-reset,
                                  ``rand-top-reset-*``,
the first access after it         top-fe-mixed-cut
APB host with wait states,        top-apb, csr-regs, csr-pslverr
PSLVERR
================================= ===========================================

Coverage
--------

The top-level bench of ``make test`` is built with ``--coverage-line``, and
every run of it writes its own data file to ``build/cov`` (``COV=0`` builds
the bench plain). The ``coverage`` row of the regression runs after every
other test. It merges the files with ``verilator_coverage``, folds the
instances of each point together and prints the totals of every unit under
``rtl/``. It fails when a unit is below 90 % of its lines or its branches, when
a run of the bench left no data file, or when an exclusion below matches no
point. ``make coverage`` runs the regression and then lists every missed
point, and ``make coverage-report`` reads the data of the last run again.

A line is one line point of Verilator (type ``line``), a block of statements
that runs together, an ``if`` or ``else`` arm or a ``case`` item. A branch is
one arm of an ``if`` or of a ``?:`` operator (Verilator's ``branch`` points
``if``, ``else``, ``cond_then`` and ``cond_else``) or one ``case`` item. Both
are counted once per source point, hit when any instance ran it. Toggle and
expression coverage are not collected. The benches of the unit tests and of
the mutant rows are not instrumented, so the totals come from the top-level
tests alone.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the coverage row of the 50 top-level runs of
``make test`` on the 8-lane bench (``top-taps-sat``, which has a bench of its
own, was not run). Three of the runs failed as listed known issues and still
wrote their data. Every unit reaches 90 % except zr_fe and zr_mimo, so the
``coverage`` row fails and is listed in ``dv/known_issues.txt``.

======== ====================== ======================
Unit     Lines                  Branches
======== ====================== ======================
common   11 of 11 (100 %)       4 of 4 (100 %)
cpr      89 of 91 (97.8 %)      61 of 66 (92.4 %)
csr      148 of 148 (100 %)     192 of 196 (98.0 %)
dmap     22 of 22 (100 %)       16 of 16 (100 %)
err      23 of 25 (92.0 %)      76 of 78 (97.4 %)
fe       252 of 468 (53.8 %)    185 of 402 (46.0 %)
foe      623 of 625 (99.7 %)    583 of 586 (99.5 %)
mimo     10 of 29 (34.5 %)      22 of 36 (61.1 %)
mon      82 of 82 (100 %)       135 of 138 (97.8 %)
tr       110 of 114 (96.5 %)    65 of 66 (98.5 %)
upd      61 of 65 (93.8 %)      136 of 150 (90.7 %)
win      8 of 8 (100 %)         20 of 20 (100 %)
all      1439 of 1688 (85.2 %)  1495 of 1758 (85.0 %)
======== ====================== ======================

The gaps are these:

* ``rtl/fe/zr_fe_skew_table.v`` holds most of the misses of zr_fe. It is the
  generated constant table of the skew filter, indexed by the fractional
  skew, and each ``case`` item is one table row, of which the top-level tests
  use a few.
* The misses in ``rtl/mimo/zr_mimo_dot.v``, ``rtl/mimo/zr_mimo.v`` and
  ``rtl/upd/zr_upd_coef.v`` lie in functions that read the tap table or
  round the reset spike. They are evaluated while the design is elaborated
  and never run in simulation, so they are candidates for the exclusion
  table once each is checked.
* ``rtl/tr/zr_tr_loop.v`` misses the four clamp arms of the proportional and
  integral terms, which no top-level test drives into saturation.

``make coverage`` lists every missed point by file and line.

The instrumented bench costs little to build and a good deal to run. Built
side by side with ``NPROC=2`` on the loaded machine, the 8-lane bench took
1,325 s with coverage and 1,290 s without, and ``top-fe-iq`` run side by
side took 71.4 s of processor time with coverage against 48.9 s without
(46 % more). The 50 top-level runs took 1,938 s of test time at two at a
time. From that share, coverage adds an estimated 10 minutes of processor
time to ``make test``, about 5 minutes of wall time on 2 cores. Neither
``make test`` on 8 cores nor ``.ci/run`` on 2 cores was run with coverage,
so the added wall time is an estimate.

Coverage exclusions
~~~~~~~~~~~~~~~~~~~

No point is excluded. A row of this table names a point as ``file:line``
followed by its reason, and the report drops every point on that line.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/tb/zr_tb_cov.svh``, which the
top-level bench includes when it is built for coverage. They sample the DUT
once per cycle. Verilator writes their bins to the same data files, and the
coverage row prints every bin with its count, because ``get_coverage()``
returns 0 in Verilator 5.052. A bin that no test hits is listed below and
stays in the covergroup.

======================= ======================================================
Covergroup              Bins
======================= ======================================================
zr_cg_commit            Commit marker on the first, a middle and the last
                        symbol of the beat, with and without preload, and on
                        the slip symbol of ``top-lock-slip``
zr_cg_setting           A commit that changes the sample-domain settings, the
                        symbol-domain settings, the format, ``m``, the step,
                        the freeze mask and the LLR scale
zr_cg_m                 Every change of ``m`` between 1, 2, 4 and 8 (12 bins)
zr_cg_apb               Every PSLVERR cause by the first that applies, an
                        accepted and a refused cancel, an APB wait state
zr_cg_event             Loss of the input shorter than the LOS threshold and
                        long enough to raise LOS, a Y reinit started, done,
                        cancelled by a preload commit and by a reacquisition,
                        saturation on an edge tap of ``top-taps-sat``
======================= ======================================================

The covergroups were run on a copy of the bench built for them, in two
groups of top-level tests (the wait-state and loss-of-signal bins only in the
second, after their sampling was corrected): ``top-apb``, ``top-commit``, ``top-lock-mrot``,
``top-lock-mkf``, ``top-lock-format``, ``top-lock-preload``,
``top-lock-los-long``, ``top-lock-los-short``, ``top-lock-sing``,
``top-lock-reinit-pre``, ``top-lock-reinit-reacq``, ``top-taps-sat-prod`` and
``top-fe-mixed-wide``. Together they hit 33 of the 41 bins. These were never
hit:

* ``zr_cg_m``: ``m`` from 1 to 2, 2 to 1, 2 to 4, 4 to 1, 4 to 8 and 8 to 2.
  ``top-lock-mrot`` runs 8, 1, 4, 2, 8 and no test runs the others.
* ``zr_cg_apb.pslverr.msel_bad``: no top-level test writes an ``m`` above 8
  (csr-pslverr does so on the zr_csr bench).
* ``zr_cg_commit.slip.on_slip``: ``top-lock-slip`` was not among the runs.

Run time
--------

``make test`` must finish within 60 minutes on 2 cores. ``dv/regress.sh``
runs as many tests at a time as there are cores, and it starts these first:
``top-taps-sat``, which builds its own top-level bench, and
``top-taps-sat-prod``, which builds the shared one, ``top-fe-iq``, lint, the three longest formal proofs, the
``top-fe-skew`` tests, the zr_csr benches and the zr_mimo benches. The
other tests follow in the order of ``TESTS``, so the run ends on short
tests and both cores stay busy to its end.

Most unit tests spend nearly all of their time in the C++ build of their
bench. The benches whose run stays short are built with ``OPT_FAST``,
``OPT_SLOW`` and ``OPT_GLOBAL`` at ``-O0``, which makes the bench run slower
and does not change what it checks. The table gives the processor time
(user and system) of one test from a clean build with ``NPROC=2`` on two
cores, and the run alone at ``-O0`` as Verilator reports it. The load
average of the 8-core machine stood between 20 and 34 during these runs,
which inflates the absolute times, so compare the columns with each other.

==================== ============= ========= ===================
Test                 Default (s)   -O0 (s)   Run at -O0 (s)
==================== ============= ========= ===================
fe-l4                107.5         59.0      3.7
fe-l8                130.5         61.8      5.1
win-l4               97.1          58.5      1.7
win-l8               113.5         60.5      1.8
err-l4               64.5          39.9      0.1
err-l52              68.1          47.7      0.3
upd-l4-test          90.4          64.9      3.4
upd-l8-test          139.4         91.5      9.8
==================== ============= ========= ===================

The zr_fe, zr_win, zr_err and zr_upd benches also compile the C++ of the
design in one compiler run (``VM_PARALLEL_BUILDS=0``) instead of one run per
file, which saves the work that every run repeats. Measured side by side at
``-O0``, fe-l4 took 42.7 s against 64.6 s, fe-l8 49.3 s against 61.8 s,
win-l4 39.2 s against 58.4 s and upd-l4-test 62.9 s against 78.9 s. Such a build uses one core, and the
regression keeps the other core busy with the next test.

The same flags apply to rand-win-l4, err-l8, every ``upd-l*`` test and
the zr_foe and zr_dmap benches, and to the mutant rows that run these tests.
The zr_foe and zr_dmap benches gain less, because they were small already.
foe-cordic took 25.8 and 17.1 s, foe-l4 34.8 and 28.0 s, foe-l8 57.1 and
48.7 s, and dmap-l4 26.5 and 21.4 s.

The other benches keep their flags. tr-l4 took 74 s at the default and 95 s
at ``-O0``, because its run grew from 5 to 45 s. mon-l4 took 41 s with its
own mix of ``-O1`` and ``-O0`` and 49 s at ``-O0``. upd-reinit-l4-test took
114 s at the default and 95 s at ``-O0``, and the Y reinit benches keep the
default because their 8-lane runs were not measured. The top-level bench
is built at ``-O0`` already, for the reason given in ``mk/tb.mk``. Its
build took 410 s of processor time (``top-smoke`` from a clean build, 425 s
with its run of 12 s), and ``top-lock-noise`` ran its 3,000 cycles in
lockstep in 14 s. The default build of the same bench (``tb-opt``) was
stopped after two of its 75 files had taken 19 minutes of processor time,
so an optimized top-level bench would cost more than it saves. The private
bench of ``top-taps-sat`` is built the same way and was not timed.

Against the run of 3,530 s, the ``-O0`` benches save about 660 s of
processor time per run of ``make test`` by the table (fe-l4 with mutant
rows 11 and 30, fe-l8, win-l4 with rand-win-l4, win-l8, err-l4 with row 33,
err-l8, err-l52, upd-l4-test with row 15, and the other four ``upd-l*``
tests), about 130 s in the zr_foe and zr_dmap benches and their 14 mutant
rows, and about 300 s more from the single compiler run of the zr_fe,
zr_win, zr_err and zr_upd benches. The eight rows of the third mutant draw
add about 400 s. On two busy cores that is a net gain of about 6 minutes of
wall time, and the order of the tests shortens the end of the run by an
amount that was not measured. By these figures the run would take about 53
minutes. The whole ``.ci/run`` on two cores (``taskset -c 0,1``, with
synthesis on the other cores of the machine), with the dual-path checks and
the product-table tests added, took 3,977 s, over the limit of 60 minutes
(doc/known_issues.rst).

No test was shortened. The fe tests at the top level (``top-fe-iq``,
``top-fe-skew-p`` and ``top-fe-skew-m``) are the longest runs, but how
early their output SNR settles was not measured.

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
