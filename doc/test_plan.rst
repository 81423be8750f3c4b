Test plan
=========

Every test is a make target ``test-NAME`` and ends with a line ``TEST PASS``
when it passed. ``make test`` runs them all and counts the results. A test
listed in ``dv/known_issues.txt`` is reported and does not fail the run.

Unit tests
----------

Each unit test drives one unit at 4 and 8 lanes (zr_err also at 52) against
a reference written from the unit's chapter, and compares every output in
every cycle. The ``*-model-l4`` and ``*-model-l8`` tests drive one RTL unit
and the C model's function for the same unit with the same random stimulus
(valid gaps, commits at random lane offsets with random settings,
reacquisition, and for zr_upd host writes, snapshots and preloads). The
back-end chain test compares zr_foe, zr_cpr and zr_dmap together with the C
model.

================== ==========================================================
Test               What it covers
================== ==========================================================
csr-regs           Reset values and access types from ``sw/zr_regs.h``, every
                   word address, PSTRB, the input index latch, counters,
                   commands, interrupts, back-to-back transfers
csr-pslverr        Every refused transfer, including ``m`` above the
                   update-lane count at 4 lanes
csr-commit         Commits at lane offsets 0, 1, 7 and 51 (52 lanes), the lead
                   boundary, arm and shadow writes in flight, done and irq,
                   a marker back on ``dmap_sb`` after 4 cycles with the
                   commit held for ``ZR_LAT_TOTAL`` cycles
csr-cancel         Cancel before, at and after the first marker
csr-reset          Reset alone, in mid-transfer and mid-commit, an access in
                   the first cycle after reset
fe-l4, fe-l8       Conversion, DC loop, input power, ``DC_EN`` switching at
                   the marked sample
fe-model-l4/l8     Lane gains with saturation count, skew filter, Gram-Schmidt
                   loop, every front-end setting committed at random sample
                   offsets
fe-dual-l4/l8      Every defined slot of ``fe_dual_*`` in every cycle,
                   including the hold of each slot until the next commit
                   writes it, and a reset 1 to 16 cycles after the ``scmt``
                   beat of every twentieth commit
fe-gain-l4         Lane gains that put a product exactly on 2047 and -2048 and
                   one LSB either side, committed at random sample offsets,
                   with ADC values next to both clamps, valid gaps and a reset.
                   Every sample and ``fe_sat`` against the chapter
fe-gs-x            zr_fe_gs in Icarus Verilog at 4, 8 and 52 lanes through 24
                   blocks of the Gram-Schmidt loop. No output may be x or z
                   once the pipeline has filled after reset
fe-mixed-model     The commit cases of the ``top-fe-mixed*`` tests on the C
                   model alone at 4, 8 and 52 lanes, symbols ``S - 16`` to
                   ``S + 16``
tr-l4, tr-l8       Acquisition, 100 ppm over ten word wraps, a long strobe
                   interval, the longest delay, a gain commit, reacquisition
tr-dual-l4/l8      Every defined slot of ``tr_dual_*`` in every cycle with
                   ``fe_dual_*`` driven as zr_fe drives it, and a reset 1 to
                   16 cycles after the ``scmt`` beat of every eighth commit
win-l4, win-l8     Window contents and valid gaps
win-model-l4/l8    ``win_*`` and ``win_alt_*`` in every cycle, with commits at
                   random symbols and random ``tr_dual_*``
win-alt-l4/l8      The same with a reset 1 to 16 cycles after every fourth
                   ``scmt`` beat
mimo-*             FIR arithmetic with every tap table, saturation, rounding
                   ties, distribution timing, the per-lane preload hold
err-l4/l8/l52      Update-slot mapping, radius select, rounding, the ladder,
                   a format commit per lane, the amplitude loop at its limits,
                   step-ladder rungs, the ladder restart on a preload commit
err-reset-l4       Two copies of zr_err from random initial values, one fed
                   zeros and one full-scale noise on every invalid beat and in
                   reset, with ``upd_reinit_done`` low. They must agree on
                   ``err_sb``, ``err_rde`` and ``err_rung`` in every cycle, and
                   on the errors and epochs of every valid beat, over 14 resets
                   of 1 to 6 cycles. Fails unless an RDE beat and a rung above
                   0 were seen
upd-*              Every ``m`` and ``k``, freeze, leakage, symmetric rounding
                   ties, the 1-bit edge tap saturating, host writes, snapshot,
                   epochs, preload and reacquisition, ``m`` commits in flight,
                   random step-ladder rungs and start steps
upd-reinit-*       Y reinit: random X taps, the narrowest Y taps saturating,
                   rounding ties, preload and reacquisition during the reinit
                   and in its write cycle, a write meeting a normal update,
                   reset. The DC gain cases of each branch of ``t`` and the
                   equal-gain tie case build their X taps on the grid of each
                   coefficient, and each gain case repeats its request while
                   the engine is busy
upd-reinit-l*-prod The same with the product table, at 4 and 8 lanes
upd-reinit-l8-rand The same with two random tap tables (``bw`` up to 15 and 9,
                   ``d`` up to 4) from ``gen_tap_tables.py``. Outside ``make
                   test``, because its two bench builds take about five
                   minutes
foe-*              CORDIC over the full range, NCO continuity, acquisition
cpr-l4, cpr-l8     Every test phase, unwrap, slip count and index, a departure
                   that returns counted once, a format commit on the first
                   symbol of a slip, a reset of 2 to 4 edges in mid-traffic
dmap-*             LLR grid, per-lane format switch, FEC index and valid
mon-recip          Serial reciprocal: 20,000 divisors, saturation, cycle
                   count, restart while busy
mon-l4, mon-l8     Every zr_mon output in every cycle: SNR and LLR scale,
                   error and decision power, lock hysteresis of all three
                   states, loss of signal through both thresholds, the
                   singularity with its hold-off, restarts, setting and
                   format commits, valid gaps, a reset in mid-traffic
mutant-rows        Every row of ``MUTANT_CI`` applies, and every unit has one
mutant-NN          Row ``NN`` of the mutant table, killed by its test on a
                   copy of the tree (Mutants)
mutant-eqy-NN      Row ``NN`` against the product with eqy. Outside ``make
                   test``, because a killed control row also passes it
mutant-miter-109   Row 109 against the product in zr_tr_dual and zr_fe_dual,
                   with a miter proved by k-induction (Mutants). Outside
                   ``make test``
model-san          The model and channel libraries built with the address
                   and undefined-behaviour sanitizers, through the model
                   self-test, top-lock-noise and top-lock-preload
================== ==========================================================

Top-level tests
---------------

The top-level tests run the 8-lane build of zr_top in the SystemVerilog
testbench. The ``top-lock-*`` tests compare the FEC port, the synthesizer
port, the interrupt, the tap register and every APB read with the C model in
every cycle. Every ``top-lock-*`` test except ``top-lock-noise`` also ends
with the outcome check: symbols rebuilt from the FEC port and lined up with
the transmitted ones, output SNR of X and Y at least the channel's Es/N0
less 1.5 dB (16.5 dB on every channel used), and no quadrant change over
the last 8192 symbols, at least 4096 beats after the test's last disturbing
event. ``dv/tb/README.rst`` gives the reasons for the limits.

===================== =========================================================
Test                  What it covers
===================== =========================================================
top-smoke             Noise input, FEC sink and the bound checker
top-reset             Reset alone and in mid-traffic, the first access after
                      reset
top-apb               Every register, strobes, refused transfers, back-to-back
top-commit            Commits at offsets 0, 1, 5, 6 and 7, lead, cancel, done
top-latency           Feedback latency of the equalizer loop
top-lock-cold         Cold start on the convergence channel
top-lock-format       QPSK to 16QAM commit at a mid-beat symbol
top-lock-preload      Preload at a mid-beat symbol, checked lane by lane, and
                      the ladder back in CMA after each of the three preloads
top-lock-noise        Random samples, lockstep only
top-lock-mkf          ``m``, ``k`` and freeze commits during fast rotation
top-lock-reacq        Reacquisition followed within four beats by a preload
top-lock-snap         Snapshot reads while the taps move
top-lock-foe-*        Frequency offsets of 0 and plus or minus 2 GHz
top-lock-ppm          100 ppm sampling offset over many word wraps, the whole
                      sampling phase with no step above 0.05 sample between
                      beats
top-lock-ppm-ivl      The same with a strobe interval of 64 cycles
top-lock-phase        Acquisition from a random initial sampling phase, fine
                      phase within 0.1 sample and no saturation after settling
top-lock-trgain       Timing loop gain commit at a mid-beat symbol and back
top-lock-los          Loss of the input for 300 beats, its return and a host
                      reacquisition, output SNR back above 14 dB
top-lock-mrot         ``m`` from 8 to 1, 4, 2 and back to 8 on ``rot-fast``,
                      without freeze
top-lock-slip         ``SLIP_THR`` = 255 committed on the symbol of a cycle slip
                      that a pass of the model alone found, apart from other
                      slips, before the lockstep run of the same test. The
                      marker must be on that symbol, the first 1,000 FEC beats
                      and the slips before it must be those of the model
                      pass, and ``CNT_SLIP`` and ``SLIP_IDX`` exactly as the
                      model pass read them before that slip and unchanged for
                      1,000 cycles after it. It runs on ``conv`` with a
                      linewidth of 4 MHz and a floor 3 dB under the channel
top-lock-slip-return  A turn of the carrier by 0.3125 turn over 140 symbols
                      and back, added at the ADC port on ``conv`` without
                      phase noise. Each polarization steps out and back
                      within 64 groups, so ``CNT_SLIP`` must move by exactly
                      2 and ``SLIP_IDX`` must name a group before the peak
top-commit-close      Arms back to back while a commit is in flight, the last
                      at the edge that completes it, all refused. A NEXT arm
                      in the first cycle after a completion is accepted at
                      ``S = I_c + (ZR_LAT_TOTAL + 5) L``, and plain arms right
                      after a completion that name its own symbol or one 8
                      symbols later are refused. Every marker on its symbol,
                      the status bits after each arm, lane gains changed by
                      the commits, in lockstep
top-upd-slots         ``m`` committed through 1, 2, 4 and 8 at lane offsets 0
                      to 7 on ``conv``. Every write of the tap register must
                      equal the slot sums of the zr_upd chapter, taken from
                      ``err_*`` and ``win_*``, with each slot of a commit beat
                      on its own ``m``, and enough parts must tell each ``m``
                      from the others. The error of each slot on ``err_*``
                      must lie along the output of its lane on ``mimo_*``
top-lock-los-reinit   The taps of the first singularity request on ``sing``
                      preloaded as the start set, and a loss of signal whose
                      first reacquisition is written 40, 63, 64 and 78 cycles
                      after each following request. The reinit is
                      cancelled up to 63 and written first from 64 on, the tap
                      register holds the start set in every cycle of the loss,
                      and a last reinit without a loss is followed by the
                      outcome check
top-chk-ivl-reacq     A scout pass on ``conv`` with a strobe interval of 200
                      cycles finds a strobe to word 0. A second pass from
                      reset commits an interval of 8 with its ``scmt`` beat on
                      ``fe_sb`` in that strobe's cycle, and a REACQ four beats
                      later clears zr_tr without a strobe. The next strobe
                      must come less than 200 cycles later, and
                      ``zr_top_chk`` must accept it, in lockstep
top-tr-reacq-ivl      Interval commits from 200 to 5 with a host reacquisition
                      on the switch beat ``m`` of zr_tr, on ``m + 1`` and on
                      ``m + 2``, from 8 to 3 and from 245 to 7 with it on
                      ``m``, and from 200 to 5 with a loss of signal whose
                      first reacquisition is aimed at ``m``, in lockstep on
                      ``ppm-p100``. Each commit is armed with NEXT right after
                      a coarse decision. The reacquisition strobe must come in
                      the cycle after the clear, and every other strobe on the
                      grid of the interval counter, the old interval before
                      the switch and the new one from the last clear. The
                      strobe that follows the reacquisition strobe sooner
                      than the old interval must pass ``zr_tr_chk``. Whether
                      one comes depends on the data, so a pass is run up to
                      three times until it does. No outcome check
top-fe-iq             IQ gain and phase imbalance (1.5 dB, 10 degrees), output
                      SNR of at least 14 dB with the Gram-Schmidt stage, and
                      1 dB more than without it
top-fe-skew-p         Skew of +0.4 sample on X and -0.4 on Y, the same floor
                      and gain with the skew filter
top-fe-skew-m         Skew of -0.4 sample on X and +0.4 on Y
top-fe-skew-sweep     Every row of the skew table on both polarizations (see
                      Coverage)
top-fe-gain           Lane gain commits, ``CNT_FE_SAT``, ``INT_STATUS.FE_SAT``
                      and CNT_CLR
top-fe-mixed          Commits of ``DC_EN``, the lane gains, the skews, ``GS_EN``,
                      the Gram-Schmidt loop and the timing loop inside a beat.
                      The window of every symbol from ``S - 12`` to ``S + 12``
                      equals that of a run with only the old setting (before
                      ``S``) or only the new one (from ``S``)
top-fe-mixed-wide     Every sample-domain setting inside a beat and on the first
                      and last symbol, the skews at their range ends, windows
                      compared from ``S - 16`` to ``S + 16``
top-fe-mixed-cut      A commit of every front-end setting and two timing-loop
                      settings, cut by a reset at fifteen points from before
                      its first mark to 44 cycles after it. Every window from
                      that reset to the next commit equals that of a run
                      without the cut, and the next commit passes the check of
                      ``top-fe-mixed-wide``
top-taps-sat          One-bit taps of the cross filters in the test table,
                      edge taps with ``bw`` = 0 among them, saturating on a
                      preload and under adaptation, never wrapping, counted in
                      ``CNT_TAP_SAT`` (own build with the test table)
top-taps-sat-prod     The same on the one-bit taps of the product table
ga-smoke              Tap-width search: replay equal to the whole model at 8
                      and 52 lanes, stop and resume, refused checkpoints, zero
                      loss of the reference table against itself (see the tap
                      search chapter)
===================== =========================================================

Monitor tests
~~~~~~~~~~~~~

These tests run in lockstep and also score the outcome of each output on its
own, matched to a transmitted polarization and delay, with the quadrant
chosen per 64 symbols. The transmitted symbols come from
``dv/py/tx_symbols.py``.

====================== ======================================================
Test                   What it covers
====================== ======================================================
top-lock-sing          Both outputs on one polarization from the
                       centre-spike start (``sing``), the singularity
                       request, the Y filters written 64 cycles later, then
                       each output on its own transmitted polarization above
                       14 dB
top-lock-sing-cd       The same with 20 km of dispersion (``sing-cd``). Over
                       the last 2,048 symbols of the CMA period after the
                       reinit, Y is above 10 dB and within 1.5 dB of X. Both
                       outputs end above 14 dB on distinct polarizations
top-lock-los-long      Loss for 6,144 beats, the start set in the tap register
                       in every cycle of the hold, ladder in CMA, FOE cleared,
                       the LOS and LOS_END interrupts, one count in CNT_LOS and
                       CNT_REACQ, and the output SNR back within 0.5 dB of its
                       value before the loss
top-lock-los-short     Loss for 200 beats (below ``MON_LOS_BEATS.ON``): no
                       LOS, no reacquisition, no tap event, no count, and the
                       taps adapting after it as before
top-lock-reinit-pre    A preload commit that reaches the tap register while
                       a Y reinit runs cancels the reinit, the taps equal the
                       preload, and a later host reacquisition loads it intact
top-lock-reinit-reacq  The same with a host reacquisition, which loads the
                       centre-spike start set
top-lock-llr           Estimated LLR scale on ``awgn-18`` and ``awgn-12``
                       within 1.5 dB of the zr_mon formula at the channel's
                       Es/N0, larger at 18 dB and equal to the formula on
                       the SNR readouts, the FEC LLRs checked against it and
                       against an override of 100
top-apb-mon            Reset value and access type of every monitor register,
                       refusals in the monitor address ranges and while the
                       bank is locked, CNT_SYM and its latch, each monitor
                       interrupt source, a host REACQ merged into a loss, and
                       a committed block length and LLR gain
====================== ======================================================

Commit and restart corner tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run in lockstep and check their outcome without the model, from
the tap register, the rung of zr_err (``err_rung``, read through the
hierarchy), the FEC port and the counters read over APB. Each runs several
passes from reset, or a sweep of restarts, in one run of the 8-lane bench.

========================= =====================================================
Test                      What it covers
========================= =====================================================
top-review-sing-pre       Frozen singular taps of ``sing`` are preloaded
                          before every offset, with a hold-off of 512 beats and
                          blocks of 64 beats, and a preload commit reaches
                          ``mimo_*`` at every cycle from 15 before to 20 after
                          the singularity request. The tap register must hold
                          the preload from its write to 150 cycles after the
                          request, with one epoch step. Up to 6 cycles after
                          the request (19 after the last beat of the block)
                          the request is dropped with no SING interrupt and no
                          count in CNT_SING, and from 7 cycles on both come
                          once
top-review-sing-reacq     The same sweep with a host REACQ, after which the
                          tap register holds the start set, the singular set
                          of the last preload
top-review-gain           ``MON_LLR.GAIN`` from 128 to 200 at a mid-beat symbol
                          on ``conv``. Symbols ``S - 52`` to ``S + 52`` of the
                          FEC port are bit-exact with runs that hold 128 and
                          200 from reset, and the gains differ on at least
                          half of the symbols on each side
top-review-ladder         ``RUNG_BEATS`` from 2,048 to 1,024 at about beat
                          1,500 of rung 0 starts rung 1 within 1,024 beats, and
                          after a reacquisition exactly 1,024 beats later.
                          ``RUNG_BEATS`` = 0 shows rung 15, and turning the
                          ladder on again after 1,000 beats resumes its rung
                          and moves on within one rung. After a reacquisition
                          while the ladder is off, it starts at rung 0
top-review-slip           A scout pass finds a beat on ``cpr_*`` with one
                          slipped group and no other slip within 40 cycles.
                          Four passes commit ``SLIP_THR`` = 255 at the group's
                          first symbol plus 1 and plus 3 (the slip counts) and
                          plus 0 and minus 1 (it does not). CNT_SLIP and
                          SLIP_IDX must match the scout
========================= =====================================================

Bound checkers
~~~~~~~~~~~~~~

The concurrent assertions of each unit sit in a checker in ``dv/checkers``
that binds itself to the unit's module. A unit bench compiles the checkers
of its units, and the top-level bench compiles all of them through
``dv/tb/zr_tb.f``, so every ``top-*`` test, every ``rand-top-*`` run and
``lockstep-52`` run with every assertion on. A failed assertion stops the
run with status 1.

================= ============ ================================================
Checker           Bound to     Unit tests
================= ============ ================================================
zr_top_chk        zr_top       Top level only
zr_csr_chk        zr_csr       ``csr-*`` only, bound by the unit bench
zr_fe_chk         zr_fe        fe-l4, fe-l8
zr_tr_chk         zr_tr        tr-l4, tr-l8
zr_win_chk        zr_win       win-l4, win-l8, rand-win-l4
zr_mimo_chk       zr_mimo      ``mimo-*``, rand-mimo-l4
zr_err_chk        zr_err       err-l4, err-l8, err-l52
zr_upd_chk        zr_upd       ``upd-*``, ``upd-reinit-*``
zr_upd_reinit_chk zr_upd       ``upd-reinit-*``
zr_foe_chk        zr_foe       foe-l4, foe-l8
zr_cpr_chk        zr_cpr       cpr-l4, cpr-l8
zr_dmap_chk       zr_dmap      dmap-l4, dmap-l8
zr_mon_chk        zr_mon       mon-l4, mon-l8
zr_recip_chk      zr_recip     mon-recip, mon-l4, mon-l8 (at the top level
                               also the instance in zr_upd_reinit)
================= ============ ================================================

A unit checker starts one clock edge after an edge that met the unit's
``rst_n`` low. At the top level that reset comes from the reset
synchronizer, which holds a random value until the first edge of a run
from random initial state, so a checker that started at the first edge
would check random register contents.

Random initial state
~~~~~~~~~~~~~~~~~~~~

The tests below start every register and memory from Verilator's random
generator (``+verilator+rand+reset+2``) on a fixed seed
(``+verilator+seed+N``), so a run that depends on a value before reset
fails, the same way every time. The checker starts at the first clock edge
that meets ``rst_n`` low. The other tests start from zero. The targets are
in ``mk/rand.mk``.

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
fe-gain-l4                  The test itself                          7
err-reset-l4                The test itself, both copies             11
win, mimo, err and upd      The ``*-model-l4`` and ``*-model-l8``    The test
``*-model-*``               tests themselves                         seed
=========================== ======================================== ==========

Full-size lockstep
~~~~~~~~~~~~~~~~~~

``make lockstep-52`` (product table) and ``make lockstep-52-ref``
(``ZR_CFG_TAPS_REF``, in ``build/tb/l52-ref``) build the testbench at 52
lanes and run ``lock-cold`` on ``conv`` in lockstep with the outcome check,
scored from 4,096 beats after reset. Both are outside ``make test`` because
of their build time. Both were run once with ``NPROC=2`` on a shared
machine, on the RTL before the shared include files, the per-symbol metric
instances of zr_cpr and the last zr_fe timing fixes, which change no logic
and pass the 8-lane and unit lockstep tests. The build time is wall time
with coverage on, and the run time is processor time.

================ ========= ====== ====== ====== ==================================
Target           Table     Build  Run    Cycles Result
================ ========= ====== ====== ====== ==================================
lockstep-52      product   17 min 64 s   4,287  Bit-exact, X 16.38 dB, Y 16.71 dB,
                                                X below the floor of 16.5 dB, fail
lockstep-52-ref  reference 12 min 78 s   4,287  Bit-exact, X 16.84 dB, Y 16.84 dB,
                                                no quadrant change, pass
================ ========= ====== ====== ====== ==================================

Both benches now compile the design at ``-O1``. ``lockstep-52`` was run
again that way on the current RTL with every unit checker bound. It was
bit-exact over the same 4,287 cycles with the same outcome, no assertion
failed, and the run took 32 s of processor time. Its compile jobs took up
to 4.5 GB and Verilator 6.5 GB.

Double-precision model
~~~~~~~~~~~~~~~~~~~~~~

``test-float-smoke`` runs the NumPy double-precision model of the equalizer,
carrier recovery and slicer on ``awgn-18`` at 52 lanes (624,000 symbols) and
passes when at least 100 bit errors were counted and the BER lies within
0.3 dB of the Gray 16QAM curve. ``measure-float`` and
``measure-float-cases`` are measurements outside ``make test`` (Measured
results).

Target measurements
~~~~~~~~~~~~~~~~~~~

The tests below run the measurements of targets 1, 3 and 4 on the model in
full, at 52 lanes, on the product table, at the reset settings and on the
fixed channel seeds of ``channels.txt``. Each fails when its figure misses
the requirement, with the limits and failure rules of Measured results, and
ends with ``TEST PASS`` or ``TEST FAIL``. The processor time is the one that
``dv/regress.sh`` reports, taken with the tests run one at a time and three
model workers each (``MEASURE_JOBS=3``).

===================== ============================================ ==========
Test                  Runs                                         Processor
                                                                   time
===================== ============================================ ==========
measure-target1       ``make measure-target1``: five AWGN points,  179 s
                      product and reference tables, 40,000 beats
measure-conv          ``make measure-conv``: ``conv`` and          39 s
                      ``conv-qpsk``, 2,097,152 symbols each
measure-ber           ``make measure-ber MEASURE_LANES=52``: five  115 s
                      AWGN points, 40,000 beats, ``awgn-10``
                      allowed its listed 0.44 dB
===================== ============================================ ==========

The 8-lane run of ``make measure-ber`` is not among them. It misses target 4
at 10 dB with 0.55 dB, which Known issues lists.

Elaboration
-----------

The ``elab`` row reads the whole design into Yosys through ``read_slang``
(top ``zr_top``), which flattens the hierarchy, so a loop through several
modules is found as well as one inside a module. After ``hierarchy -check``
and ``proc``, ``check -nolatches -assert`` and a count of the latch cells
must both come out clean. An integer that indexes the for loops of several
always blocks counts as a net with several drivers, so each block declares
its own. A build is named by its lane count and tap table.

======= ===================== ============================================
Tool    Builds                What it finds
======= ===================== ============================================
Yosys   l8-prod, l4-prod,     Latch cells (``$dlatch``, ``$adlatch``,
        l4-test, l4-ref       ``$dlatchsr``, ``$sr`` and their gate-level
                              forms), combinational loops, nets with more
                              than one driver, used nets without a driver
slang   l8-test, l8-ref,      Language and elaboration errors
        l52-prod, l52-test,
        l52-ref
======= ===================== ============================================

The product table is the default, and ``-DZR_CFG_TAPS_PROD`` selects the
same file, so it is not a build of its own. At 52 lanes ``read_slang``
needs more than 12 GB for the whole top, so the ``elab-units-52`` row runs
the same check on each unit but zr_mimo alone at 52 lanes with the product
table (about 300 s of processor time, 5.4 GB for zr_cpr). zr_mimo alone also
needs more than 11 GB flat. ``make elab-mimo-52`` checks it at 52 lanes
with its hierarchy kept, module by module, outside ``make test`` (about 10
minutes and 10.3 GB). A loop between units or between the modules of
zr_mimo is therefore found only at 4 and 8 lanes. The test and reference
tables are checked by Yosys at 4 lanes only, which keeps the ``elab`` row
near 400 s of processor time. Each log is written to
``build/elab/BUILD.log``.

Mutants
-------

103 deliberate faults in 12 labelled draws from the unit RTL check that the
unit tests catch what they should. Mutants describes them and their results.

Requirements map
----------------

The findings of the design review carry their tests in Design review. A
target measured outside ``make test`` is named with its make target.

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
                                  top-lock-trgain, ``top-fe-mixed-*``,
                                  top-commit-close
Coherent tap snapshot             formal-upd-snap, formal-upd-snap-host,
                                  upd-l8-test, top-lock-snap
Tap saturation counted, never     mimo-l4-test, upd-l4-test,
wrapped                           upd-reinit-l4-test, top-taps-sat,
                                  top-taps-sat-prod, formal-upd-coef-edge,
                                  formal-upd-coef-full
RTL bit-exact with the model      Every ``top-lock-*`` test, the unit tests
                                  against the model (``*-model-l*``,
                                  ``fe-dual-l*``, ``tr-dual-l*``), ``rand-top-*``
Target 1, SNR within 0.4 dB of    measure-target1
the reference formats
Target 2, feedback latency at     top-latency
most 16 cycles
Target 3, convergence inside      measure-conv, and top-lock-cold and
262,144 symbols                   top-lock-format for the outcome at 8 lanes
Target 4, BER within 0.3 dB of    measure-ber, float-smoke, and
the 16QAM curve                   ``make measure-ber`` at 8 lanes
Both outputs on one               top-lock-sing, top-lock-sing-cd
polarization
Commit on a cycle-slip symbol     top-lock-slip
Cycle-slip counting, once per     cpr-l4, cpr-l8, top-lock-slip-return
event
Edge tap with zero fractional     top-taps-sat, mimo-l4-test
bits saturating
``m`` change during fast          top-lock-mrot, top-lock-mkf
polarization rotation
Loss of signal and                top-lock-los, top-lock-los-long,
reacquisition                     top-lock-los-short, top-lock-reacq
Each reset alone, in traffic, and top-reset, csr-reset,
the first access after it         ``rand-top-reset-*``, top-fe-mixed-cut
APB host with wait states,        top-apb, csr-regs, csr-pslverr
PSLVERR
================================= ===========================================

These cases have no test:

* A singularity reinit followed within the loop latency by a loss of
  signal, with the epoch check. ``top-apb-mon`` runs a reinit followed by a
  loss several hundred cycles later.
* An ``m`` change during fast polarization rotation at 52 lanes (the 8-lane
  case is ``top-lock-mrot``).
* Lockstep at 52 lanes over the convergence target's 262,144 symbols.

Coverage
--------

The top-level bench of ``make test`` is built with ``--coverage-line``, and
every run writes its own data file to ``build/cov`` (``COV=0`` builds the
bench plain). The ``coverage`` row runs after every other test, merges the
files with ``verilator_coverage``, folds the instances of each point
together and prints the totals of every unit under ``rtl/`` with and without
the exclusions. It fails when a unit is below 90 % of its lines or branches
after the exclusions, when a run left no data file, or when an exclusion
does not hold. ``make coverage`` runs the regression and lists every missed
point, and ``make coverage-report`` reads the data of the last run again.

A line is one Verilator ``line`` point (a block of statements, an ``if`` or
``else`` arm or a ``case`` item). A branch is one arm of an ``if`` or ``?:``
or one ``case`` item. Both count once per source point, hit when any
instance ran it. Toggle and expression coverage are not collected, and the
unit and mutant benches are not instrumented, so the totals come from the
top-level tests alone.

Coverage results
~~~~~~~~~~~~~~~~

The coverage row of ``.ci/run`` on this release, over the 64 top-level runs
of ``make test``, gave the figures below. The first two columns apply the
exclusions and the last two do not. Every unit reaches 90 % with the
exclusions, and every one but zr_mimo without them.

======== ===================== ===================== ========= =========
Unit     Lines                 Branches              Lines,    Branches,
                                                     without   without
======== ===================== ===================== ========= =========
common   15 of 15 (100 %)      12 of 12 (100 %)      100 %     100 %
cpr      83 of 83 (100 %)      61 of 62 (98.4 %)     97.6 %    92.4 %
csr      150 of 150 (100 %)    198 of 202 (98.0 %)   100 %     98.0 %
dmap     23 of 23 (100 %)      18 of 18 (100 %)      100 %     100 %
err      25 of 25 (100 %)      66 of 68 (97.1 %)     96.2 %    97.1 %
fe       454 of 458 (99.1 %)   397 of 400 (99.2 %)   98.3 %    98.3 %
foe      621 of 625 (99.4 %)   595 of 600 (99.2 %)   99.4 %    99.2 %
include  0 of 0                0 of 0                0 %       0 %
mimo     11 of 11 (100 %)      14 of 14 (100 %)      39.3 %    53.8 %
mon      84 of 84 (100 %)      139 of 142 (97.9 %)   100 %     97.9 %
tr       107 of 111 (96.4 %)   71 of 74 (95.9 %)     96.4 %    95.9 %
upd      64 of 64 (100 %)      142 of 148 (95.9 %)   95.5 %    91.0 %
win      10 of 10 (100 %)      30 of 30 (100 %)      100 %     100 %
all      1647 of 1659 (99.3 %) 1743 of 1770 (98.5 %) 97.2 %    96.7 %
======== ===================== ===================== ========= =========

The 14 exclusion rows below exclude 64 points. The report counts a point of
an include file for the unit of the module that includes it, once for every
such module, so the ``include`` row stays empty, and the points of
``zr_taps_fn.vh`` count for mimo, where they are excluded.

The gaps are these:

* ``rtl/fe/zr_fe_skew_table.v``, the generated skew table, holds most of the
  misses of zr_fe. ``top-fe-skew-sweep`` drives every row, and the four
  ``default`` items, which no skew selects, are excluded.
* The misses in ``zr_taps_fn.vh``, zr_mimo_dot and zr_upd_coef lie in
  functions that read the tap table or round the reset spike. They run only at elaboration,
  so they are excluded with the functions of zr_upd, zr_err and zr_cpr that
  are used the same way.
* ``rtl/tr/zr_tr_loop.v`` misses the four clamp arms of the proportional and
  integral terms, which no top-level test drives into saturation.

``top-fe-skew-sweep`` runs random samples (``+noise_amp=100``) in lockstep
with DC subtraction and the Gram-Schmidt stage off. It commits 64 skew pairs
through ``FE_SKEW``, pair ``r`` at lane offset ``r mod L``, X set to ``r``
for odd ``r`` and ``-r`` for even ``r`` and Y to the opposite, and pair 64
sets both to -64, so every row from 0 to 64 is used on both polarizations.
The bench checks every sample of the four outputs of zr_fe against the skew
filter of the zr_fe chapter (Lagrange coefficients, output beat paired with
the ADC beat nine cycles earlier), pausing from the write of a pair until
its marker reaches zr_dmap. It fails when a sample differs, when a row was
checked on fewer than 16 beats of either polarization, or when lockstep
stops. It has no outcome check, because its input is noise.

The instrumented bench costs little to build and more to run. The figures
below were taken side by side with ``NPROC=2`` on a loaded machine.

=========================================== ============= ================
Measure                                     With coverage Without coverage
=========================================== ============= ================
Build of the 8-lane bench                   1,325 s       1,290 s
Processor time of ``top-fe-iq``             71.4 s        48.9 s
=========================================== ============= ================

``top-fe-iq`` takes 46 % more with coverage. On 50 top-level runs of
1,938 s of test time at two at a time, coverage adds an estimated 10 minutes
of processor time to ``make test``, about 5 minutes of wall time on 2 cores.
This is an estimate, not a timed run.

Coverage exclusions
~~~~~~~~~~~~~~~~~~~

A row of the table below names a line (``file:N``), a range of lines
(``file:N-M``) or a whole function (``file:name()``), and the report leaves
every point in it out of the figures. It prints every unit with and without
the exclusions and checks the floor on the figures with them. The row fails
the report when it matches no point or when one of its points ran. A
function may be excluded only when every call of it lies in a ``localparam``
or ``parameter`` declaration or in another excluded function of the same
file, which the report checks in the source, because Verilator instruments
such a function although it runs only while the design is elaborated. A
function of an include file is checked in the include file and in every RTL
file that includes it, where an excluded function of that file also counts
as a constant caller.

========================================= =====================================
Point                                     Reason
========================================= =====================================
rtl/include/zr_taps_fn.vh:tap_bw()        Reads the tap table at elaboration
rtl/include/zr_taps_fn.vh:tap_width()     Reads the tap table at elaboration
rtl/include/zr_taps_fn.vh:stored_width()  Places the taps at elaboration
rtl/include/zr_taps_fn.vh:max_sum()       Sizes the accumulator at elaboration
rtl/include/zr_taps_fn.vh:bits_for()      Sizes the accumulator at elaboration
rtl/include/zr_taps_fn.vh:acc_width()     Sizes the accumulator at elaboration
rtl/mimo/zr_mimo_dot.v:term_negated()     Sign of a term, taken at elaboration
rtl/mimo/zr_mimo_dot.v:term_constant()    Constant of the sign extensions,
                                          summed at elaboration
rtl/mimo/zr_mimo_dot.v:tree_size()        Sizes the adder tree at elaboration
rtl/mimo/zr_mimo_dot.v:tree_levels()      Sizes the adder tree at elaboration
rtl/mimo/zr_mimo_group.v:tree_size()     Sizes the group tree at elaboration
rtl/upd/zr_upd_coef.v:spike_value()       Rounds the reset spike at elaboration
rtl/include/zr_slot_fn.vh:slot_lane()     Maps an update slot to its lane at
                                          elaboration
rtl/cpr/zr_cpr.v:scored_position()        Picks the scored lanes at elaboration
========================================= =====================================

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/tb/zr_tb_cov.svh``, which the
top-level bench includes when built for coverage, sampled once per cycle.
The coverage row prints every bin with its count, because
``get_coverage()`` returns 0 in Verilator 5.052. A bin that no test hits is
reported. The setting and ``m`` bins compare the ``csr_*`` settings in the
cycle of each commit marker on ``csr_sb`` with those of the marker before,
or with the reset values for the first commit.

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

In ``.ci/run`` on this release all 41 bins were hit. These tests are
written for the cover points. They run in lockstep and check the rules of
the register chapter directly: the ``cmt`` marker on symbol ``S``, ``scmt``
on sample ``2S - 14``, completion ``ZR_LAT_TOTAL`` cycles after the marker,
STATUS.DONE and INT_STATUS.CMT_DONE, no ``csr_*`` change while the bank is
locked, and the settings read back.

=================== ==========================================================
Test                What it covers
=================== ==========================================================
top-cover-m         ``m`` from 8 through 1, 2, 1, 4, 1, 8, 2, 4, 2, 8, 4 and
                    back to 8 on ``conv`` after 3,000 cycles, all twelve
                    changes, at offsets 0, 4 and 7 in turn, with the step, a
                    freeze of all four filters, ``DC_SHIFT``, ``SLIP_THR`` and
                    the LLR scale on some commits. ``upd_taps`` must not move
                    from the fourth cycle after the freeze marker is on
                    ``err_sb`` to the fourth cycle after the thaw marker, and
                    must move before and after. An ``LLR_SCALE`` commit from
                    32 to 48 at offset 5 (``LLR_AUTO`` = 0) is checked on
                    every FEC beat around it against the zr_dmap chapter.
                    Ends with the outcome check
top-cover-apb       A read right after reset takes exactly one wait state.
                    Unmapped words, writes to read-only registers, partial
                    tap writes, a cancel with nothing armed, ARM with CANCEL,
                    an arm one symbol inside the lead, and with the bank
                    locked a shadow write, a ``CMT_IDX_LO`` write, a tap
                    write and a second arm are each refused with their status
                    bits. A cancel one and two edges before the first marker
                    is accepted, and one on that edge is refused. Three
                    commits at offsets 0, ``L/2`` and ``L - 1``, the second
                    with a preload, change the format, the front end, the
                    amplitude loop, ``m``, the step, the freeze mask and the
                    LLR scale. Random input, lockstep only
top-cover-apb-l4    The same on a 4-lane bench, where ``MSEL`` = 3 is refused
                    with a full write and with byte 0 alone, and accepted
                    from a write whose strobes leave byte 0
=================== ==========================================================

``zr_cg_apb.pslverr.msel_bad`` needs fewer than 8 update lanes, so
``top-cover-apb-l4`` has a bench of its own. ``top-cover-m`` took 80 s,
``top-cover-apb`` 21 s and ``top-cover-apb-l4`` 487 s, most of it the build.

Run time
--------

``.ci/run`` must finish within 30 minutes on 8 cores and in under 90
minutes on 2. ``dv/regress.sh`` runs as many tests at a time as there are
cores and starts the longest first. Every Verilator build compiles through
ccache, and a mutant row shares the model and channel libraries and the
cache of the tree. The short unit benches are built at ``-O0`` in one
compiler run. Every top-level bench, at 8 and at 52 lanes, compiles the
design at ``-O1`` and the slow files and the initial process of the
testbench at ``-O0`` (``mk/tb_make.sh``). The initial process is one
coroutine of about 400,000 lines of C++. gcc 12 had not finished it at
``-O1`` after 1,502 s of processor time, still in its early SSA passes, and
one of the two groups of slow files of the 8-lane bench, the code that
runs once at construction, not after 1,096 s. ``make tb-opt`` (every file
at ``-O1``) was therefore not completed, and these files stay at ``-O0``.

An earlier ``-O1`` build differed from the model from cycle 29 after
reset. The difference was not reproduced, and its cause was not found.
With the design at ``-O1`` every ``top-lock-*`` test matches the model in
every cycle, and ``lockstep-52`` gives its ``-O0`` outcome to the last digit. ``model-san`` runs the
model and channel libraries under the address and undefined-behaviour
sanitizers through the model self-test and two lockstep tests, and
valgrind (memcheck) found no read of an undefined value over
``top-lock-noise``. ``top-lock-preload`` and ``top-lock-sing`` give the
same results with the heap filled with two patterns (``MALLOC_PERTURB_``).

===== ====== ===================== ===========================================
Cores Tests  Wall time             Conditions
===== ====== ===================== ===========================================
8     231    1,510 s               Fresh clone, empty ``HOME``, three
                                   layouts beside it. ``top-taps-sat``
                                   took 1,317 s of it, most of it the
                                   build of its bench. The rows took
                                   4,867 s of processor time, about
                                   3,750 s on 2 cores by the estimate of
                                   ``dv/regress.sh``
2     225    4,189 s               Fresh clone, empty ``HOME``, pinned to two
                                   cores with ``taskset``, on the commit of
                                   the ``-O1`` bench, before the product
                                   table, two top-level tests and four
                                   proofs came in. 6,791 s of processor
                                   time. The machine ran other work beside
                                   it (load average 20 to 28, later 5 to 9)
===== ====== ===================== ===========================================
