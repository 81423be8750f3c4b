Known issues
============

This chapter lists what does not work as required in this release, what was
not run, and the weaknesses found while the block was built and checked.
Tests that fail on the current design are listed by name in
``dv/known_issues.txt``. They run in ``make test`` and are reported, but do
not fail it.

Function and performance
------------------------

=========================================== ==================================================
Issue                                       Detail
=========================================== ==================================================
Cost of the dual path                       The dual path of sample-domain commits adds, at 52
                                            lanes, 32 slots per lane of the gain, skew and
                                            Gram-Schmidt multipliers, 25 slots per lane of the
                                            interpolator, a second window register in zr_win
                                            and an alternate-window register in zr_upd. Its
                                            slot selection is a 104-to-1 sample multiplexer
                                            behind the sideband register in zr_fe and a
                                            25-to-1 multiplexer at the zr_win input. At 4
                                            lanes zr_win grew from 2,557 to 27,273 cells and
                                            meets 2,080 ps with 453.7 ps of slack
                                            (``sta-win``). At 4 lanes the 32 slots are wider
                                            than the beat of 8 samples, so the dual path is
                                            larger than the main path there. Counted per
                                            instance, zr_fe grew from 339,180 cells to
                                            1,502,590 (``sta-fe``) and zr_tr from 224,836 to
                                            884,215 (``sta-tr``). Each slot
                                            keeps its own copy of the dual-path settings,
                                            16,858 flops in the two units at any lane count,
                                            so that the flow, which times before placement,
                                            sees no setting net that drives every slot
                                            multiplier. A placed design with buffered setting
                                            nets would not need them.
                                            Both units meet 2,080 ps at 4 lanes with
                                            143.7 ps and 124.7 ps of slack.
Commits closer than the dual path           The dual path and the alternate-window register of
                                            zr_upd hold one commit at a time. The shadow-bank
                                            lock keeps commits far enough apart, and
                                            ``zr_fe_chk`` asserts it, but a sideband that
                                            carried two ``scmt`` beats within 32 samples would
                                            overwrite the slots of the first.
BER target missed on AWGN                   The decided-symbol BER misses target 4 at every
                                            point at 52 lanes with the reset settings and the
                                            product table (``make measure-ber
                                            MEASURE_LANES=52``). The gaps are 0.91, 0.60,
                                            0.60, 0.66 and 0.53 dB from 10 to 18 dB, against
                                            0.3 dB. Cycle slips do not set them: 37 blocks of
                                            1,024 symbols changed quadrant at 10 dB and none
                                            above. The rest is the SNR that the receiver
                                            loses. The blind equalizer sits 0.28 to 0.35 dB
                                            below the channel, the product table costs about
                                            0.2 dB, and the phase search 0.23 dB of output SNR
                                            at 10 dB and 0.01 to 0.05 dB above (``make
                                            measure-float``). The timing gear brings the
                                            jitter of the timing loop to 0.03 dB or less
                                            from 12 to 18 dB and to about 0.05 dB at 10 dB
                                            (``make measure-jitter``).
Convergence against a falling steady        With the product table the equalizer SNR on
state                                       ``conv`` at 52 lanes reaches about 17.1 dB between
                                            symbols 260,000 and 900,000 and falls to 16.1 to
                                            16.4 dB in the second half of the run, with about
                                            10,000 saturated tap updates (``make
                                            measure-conv``). Target 3 is met at 131,072 symbols
                                            against that lower steady state, so the figure
                                            says little about the time to the level reached
                                            first. The fall is the same with the timing gear
                                            off, and with the reference table the run holds
                                            17.80 dB without a saturated update, so the
                                            narrow taps of the product table saturate on
                                            ``conv`` at 52 lanes.
LLR scale at low SNR                        The bit-wise GMI of the LLRs at the weight that
                                            zr_mon aims at (3.2 nats per LSB at the reset
                                            gain) lies 0.194 and 0.036 bit per symbol under
                                            the GMI at the best weight at 10 and 12 dB, and
                                            within 0.004 bit at 14 dB and above (``make
                                            measure-gmi``). The best weight falls to 1.8 nats
                                            at 10 dB, so the scale runs high at low SNR. The
                                            interface specification gives no LSB weight for
                                            the LLRs.
BER target missed in double precision       At 52 lanes the double-precision model now meets
                                            target 4 at 16 and 18 dB (gaps of 0.30 and 0.29
                                            dB) and misses it by 0.36, 0.12 and 0.04 dB at 10,
                                            12 and 14 dB (``make measure-float``). Its
                                            equalizer SNR is 0.21 to 0.34 dB below the channel
                                            at every point, and neither a smaller final step
                                            nor a longer filter recovered it. The bit-accurate
                                            model adds 0.12 to 0.15 dB, the jitter of its
                                            timing loop. ``test-float-smoke`` scores a
                                            shorter run of 12,000 beats, in which the
                                            equalizer has not settled, and fails at 0.53 dB.
                                            point at 52 lanes (``make measure-ber``). With
                                            the outer 16QAM ring at half weight in the error
                                            of zr_err the gaps are 0.59, 0.41, 0.34, 0.35
                                            and 0.41 dB from 10 to 18 dB (0.77, 0.56, 0.46,
                                            0.42 and 0.44 dB before), against 0.3 dB. The
                                            MMSE bound of the 21-tap equalizer lies within
                                            0.05 dB of the channel, but with zr_cpr after it
                                            its gap is already 0.24 dB at 10 dB. RDE stays
                                            0.19, 0.17, 0.18, 0.17 and 0.21 dB below the
                                            bound in double precision, and the timing loop
                                            adds 0.09 to 0.15 dB of equalizer SNR (``make
                                            measure-bound``). The quadrant changes at 10 dB
                                            cost about 0.05 dB of gap.
Cold start at 8 lanes with the ring weight  ``top-lock-cold`` ends at 16.31 / 16.59 dB at the
                                            FEC port, X under its floor of 16.5 dB, since the
                                            outer 16QAM ring has half weight in the error of
                                            zr_err (16.61 / 16.65 dB before). The run is
                                            clean in lockstep. Whether the halved step of the
                                            outer ring slows the 8-lane cold start on
                                            ``conv`` or the 8,192 scored symbols fall on a
                                            weak stretch was not looked into. The test is
                                            listed in ``dv/known_issues.txt``.
Slip count at 16 dB                         With the ring weight, ``make measure-ber`` read
                                            ``CNT_SLIP`` = 20,237 on ``awgn-16`` at 52 lanes
                                            (722 before) while no block of 1,024 symbols
                                            changed its quadrant. The departures were not
                                            looked into.
Ring weight from short runs                 The weight of 1/2 on the outer ring was chosen
                                            from one-off runs of ``zr_float.py`` of 20,000
                                            beats on ``awgn-10``, ``awgn-12`` and
                                            ``awgn-18`` against weights of 1/4 and of 2, 1/2
                                            and 1/4 per ring. It is fixed in the RTL and has
                                            no register.
Convergence measured with a fixed           Target 3 is met from cold start (226,304 symbols)
LLR scale                                   and after the format commit (135,168 symbols) with
                                            ``DMAP_CTRL`` = 0x20 (``make measure-conv
                                            MEASURE_CONV_SETS="DMAP_CTRL=0x20"``), because the
                                            output SNR is rebuilt from the LLRs at a scale of
                                            32. With the scale that zr_mon sets, the same
                                            rebuild gives 379,904 symbols from cold start, and
                                            how fast that scale itself settles is not
                                            measured. ``make measure-conv`` drops
                                            ``MEASURE_SET`` for the ``reset`` entry of
                                            ``MEASURE_CONV_SETS``. zr_cpr still changes the
                                            quadrant 629 times on ``conv`` while the equalizer
                                            acquires.
Output SNR rebuilt at the zr_mon scale      With the reset settings, where zr_mon sets the LLR
                                            scale, ``make measure-cpr`` rebuilt an output SNR
                                            of 13.36 dB on ``awgn-16`` at 52 lanes, against
                                            15.60 dB with the scale fixed at 32. The hard
                                            decisions do not depend on the scale, so the
                                            difference lies in the LLRs, which the rebuild
                                            assumes at a scale of 32. Whether the LLRs that
                                            zr_mon scales lose information at 16 dB
                                            (saturation at plus or minus 31) was not looked
                                            into.
BER target missed in double precision       With the outer-ring weight the double-precision
                                            model meets target 4 at 12, 14 and 16 dB (gaps of
                                            0.28, 0.25 and 0.26 dB) and misses it at 10 and
                                            18 dB (0.47 and 0.33 dB) in runs of 24,000 beats
                                            (``make measure-bound``), which leave the
                                            equalizer about 0.06 dB short of its state after
                                            40,000 beats at 18 dB. ``make measure-float`` was
                                            not run again after the change (before it: 0.66,
                                            0.42, 0.34, 0.30 and 0.29 dB).
                                            ``test-float-smoke`` scores a shorter run of
                                            12,000 beats, in which the equalizer has not
                                            settled, and fails at 0.54 dB with the weight
                                            (0.53 dB before).
Amplitude loop model                        The loop assumes circular Gaussian noise and the
                                            kurtosis of the committed format. Residual
                                            intersymbol interference counts as signal, so the
                                            output sits slightly high before the taps
                                            converge. The target in ``ERR_AMP_TGT`` must be
                                            changed with the radii. The loop is cleared only
                                            by a restart of the mode ladder, so it winds up to
                                            its limit of plus or minus 0.5 on an input without
                                            signal.
Equalizer changes not reviewed              The amplitude loop and step ladder of zr_err, the
                                            1/U scaling of the update in zr_upd, the phase
                                            search over a window of 100 symbols with every
                                            symbol scored in zr_cpr, the frequency estimator
                                            over every lane pair with the middle 16QAM ring
                                            left out and the format input in zr_foe, the dual-
                                            threshold loss of signal and the Y reinit change
                                            the architecture and have not been through a
                                            design review.
Carrier recovery at 8 lanes                 At 8 lanes the equalizer adapts on every symbol
                                            and a block of the frequency estimator holds 448
                                            pairs, against 3,264 at 52 lanes. ``top-lock-
                                            cold``, ``top-lock-mkf``, ``top-lock-foe-p2g`` and
                                            ``top-lock-foe-m2g`` now pass their outcome
                                            checks, but only 0.3 to 0.5 dB over the floor of
                                            16.5 dB. ``make measure-cpr`` at 8 lanes counts no
                                            quadrant change in the second half of any channel,
                                            and 36 to 237 over a whole run while the receiver
                                            acquires.
Sudden phase steps are not counted          A true phase step of more than 1/8 turn within a
                                            few symbols makes the phase search take the short
                                            way round. The output then turns by a quarter turn
                                            with no departure from the slip reference, so no
                                            slip is counted. No blind search can tell such a
                                            step from the data. With the window of 100 symbols
                                            the same holds for a quarter-turn ramp over 96
                                            symbols, and a ramp over 112 symbols departs from
                                            the reference by only about 17/128 turn, under the
                                            reset threshold of 40 (20/128 turn). Such a slow
                                            slip is therefore not counted at the reset
                                            threshold, and the zr_cpr unit test counts it at a
                                            threshold of 34.
Frequency estimate after a laser step       The reset ``alpha`` of 10 gives the settled
                                            frequency estimate a time constant of 1,024
                                            blocks, about 68 microseconds at the reset
                                            ``avg``. A step of the laser frequency after
                                            acquisition is followed that slowly, and no test
                                            applies one. A reacquisition restarts the gear.
Ring selection of zr_foe                    The estimator leaves out 16QAM symbols whose power
                                            lies between 0.375 and 0.875. The limits are fixed
                                            and assume the nominal amplitude that the
                                            amplitude loop of zr_err holds. With a gain error
                                            the rings move against the limits, and middle-ring
                                            points enter the estimate again. This was not
                                            measured.
Slip count during acquisition               The slip reference starts on the first group after
                                            reset or reacquisition, while the equalizer and
                                            zr_foe are still settling, so ``CNT_SLIP`` counts
                                            the quadrant changes of the first beats as well
                                            (doc/results.rst). At low SNR it also counts
                                            departures that return: on ``awgn-10`` at 52 lanes
                                            it read 1,440 against 23 quadrant changes of
                                            blocks of 1,024 symbols (``make measure-ber``).
Timing loop delay                           The longest supported synthesizer delay is 64
                                            cycles.
Timing jitter at 10 dB                      With the gear the timing loop costs 0.038 and
                                            0.067 dB of output SNR on ``awgn-10`` at 52 lanes
                                            on two noise seeds, against the target of 0.03 dB,
                                            which it meets from 12 to 18 dB (``make
                                            measure-jitter``). A larger gear offset or a
                                            longer run to resolve the figure was not tried.
Timing lock before the phase settles        The timing lock of zr_mon looks at the activity of
                                            the fine phase, which stays low while the phase
                                            still drifts smoothly toward its target. With a
                                            short monitor block the lock can therefore rise
                                            before the loop has settled, and the gear then
                                            finishes the acquisition on the narrow gains, 8
                                            times slower. In the zr_tr unit test a stand-in
                                            with blocks of 64 beats and the gear offsets 2 and
                                            2 let the gaps-reset scenario settle after 2,231
                                            beats instead of about 300. With the reset block
                                            of 256 beats it settled after 330 beats.
Y reinit from the DC gains                  The Y reinit in zr_upd builds the Y filters from
                                            the DC gains of the X filters. This is exact only
                                            for a polarization rotation that is flat over the
                                            band. With DGD the new Y filters are approximate,
                                            and CMA continues from them.
Gram-Schmidt stage off at reset             ``GS_EN`` resets to 0, so the host must enable the
                                            orthogonalization. Its clamped outputs are not
                                            counted, only the lane gain saturations.
Lost lock does not return after a front-end 0.4 sample left the output near 1.5 dB with
correction                                  constant quadrant changes, and a skew correction
                                            committed later did not bring it back within 6,000
                                            cycles (it stayed near 2 dB) without a
                                            reacquisition. The tests therefore start each case
                                            from reset.
Target 1 met with a short search            The product table (zr_taps_prod.vh, the default)
                                            loses 0.21 dB of average output SNR against the
                                            reference formats in ``make measure-target1
                                            TARGET1_ARGS="--set DMAP_CTRL=0x20"`` at 52 lanes,
                                            a margin of 0.19 dB. It comes from 3 of the 500
                                            generations of the search, stopped to leave time
                                            for the measurement and the tests. The search of
                                            all 500 generations resumes from its committed
                                            checkpoint but has not reached generation 500
                                            (tap-search chapter, Full search). With it as
                                            the default, ``top-lock-phase`` (16.55 / 16.75 dB)
                                            and ``top-lock-sing-cd`` (12.59 / 12.59 dB one CMA
                                            period after the reinit) pass and left
                                            ``dv/known_issues.txt``. ``top-lock-los`` still
                                            fails (16.41 / 16.51 dB), and ``top-lock-preload``
                                            and ``rand-top-lock-preload-s3`` now fail at 16.38
                                            / 16.61 dB against the floor of 16.5 dB, where they
                                            passed with the reference table. With the timing
                                            gear ``top-lock-preload`` passes (16.57 / 16.81
                                            dB) and left the list, and ``top-lock-los`` ends
                                            at 16.46 / 16.68 dB. ``lockstep-52`` stays bit-exact for 4,287
                                            cycles but ends at 16.55 / 16.46 dB, Y under its
                                            floor of 16.5 dB (16.71 / 16.69 dB with the
                                            reference table, ``make lockstep-52-ref``).
Tap score of the tracking channels          The search scores the AWGN points on the target 1
                                            window, but ``conv`` and ``conv-qpsk`` only over
                                            5,500 and 2,900 beats. A table that falls behind
                                            late on those channels is not seen by the search.
Sampled score of a diverging table          The search scores a quarter of the AWGN window.
                                            On a table whose taps saturate and never settle
                                            (6.8 dB of loss in ``make measure-ga-rank``) the
                                            sample reads the average AWGN loss 0.077 dB above
                                            the whole window, against at most 0.002 dB on the
                                            tables under 1 dB. Such a table is far past the
                                            threshold, so the ranking near the best tables is
                                            not affected.
Checkpoint without the score code           The fingerprint of ``dv/ga/ga_state.json`` covers
                                            the model sources, the channels, the parameters,
                                            the tap-table generator and the record and score
                                            settings, but not ``dv/py/ga_eval.py``. A change
                                            to the score code is not refused by ``--resume``.
Product table searched on this release      The table was searched on the zr_err and zr_upd
                                            arithmetic, the ladders and the reset settings of
                                            this release. A change to them needs a new ``make
                                            ga``.
Synthesis tiles of one tap table            ``SYN_TAPS`` selects the table of a synthesis run,
                                            and the zr_mimo and zr_upd tiles were timed with
                                            both. Only the widest tap of zr_upd is timed, and
                                            the zr_mimo lane only as a model of its tiles.
Measurements use the reference formats      ``measure-snr``, ``measure-ber``, ``measure-conv``
                                            and ``measure-float`` run the model with the
                                            reference table, although the RTL now uses the
                                            product table by default. Only ``measure-target1``
                                            measures the product table.
Target 1 points carry no dispersion         The five AWGN points leave the edge taps near
                                            zero, so a search on them alone prunes taps that
                                            20 km of dispersion needs. The search adds
                                            ``conv`` and ``conv-qpsk`` as constraints to keep
                                            them.
Redundant bits from seven channels          ``d`` of each coefficient comes from its range on
                                            replays of the seven evaluation channels, 40,000
                                            beats on the AWGN points but 5,500 on ``conv``. A
                                            coefficient that never moved there keeps one
                                            stored bit and can saturate on another channel
                                            (counted, never wrapped). Five coefficients of the
                                            product table do (tap 17 of ``xx``, taps 1, 2 and
                                            18 of ``xy`` and tap 12 of ``yx``). ``--guard``
                                            keeps extra bits.
Monitor thresholds not tuned                The reset values of the loss-of-signal, lock and
                                            singularity thresholds (``MON_LOS_THR``,
                                            ``MON_LOCK``, ``MON_SING``) and of
                                            ``MON_LLR.GAIN`` were set from the nominal signal
                                            levels, not from a measurement on the channel set.
                                            No BER or FEC gain of the estimated LLR scale was
                                            measured.
Decision-directed SNR                       The SNR and error power are measured against the
                                            hard decisions, so at low SNR decision errors make
                                            the error power read low and the SNR high.
One LLR scale for both polarizations        ``mon_llr_scale`` follows the mean SNR of X and Y.
                                            With polarization-dependent loss one polarization
                                            gets LLRs scaled for the other's noise.
Estimated LLR scale is on after reset       ``DMAP_CTRL.LLR_AUTO`` resets to 1, so the LLRs of
                                            every run change at the first SNR estimate
                                            (``2^8`` beats after the first valid beat with the
                                            reset block length). A host that scores the output
                                            from the LLRs must use the scale in
                                            ``MON_LLR_SCALE``.
Slips that return are counted               ``CNT_SLIP`` now counts only once the carrier is
                                            acquired (doc/registers.rst), which leaves out the
                                            quadrant changes of acquisition. A departure from
                                            the slip reference that returns still counts
                                            twice. Counting only a change of the shift that
                                            still stands a fixed number of groups later would
                                            need a delayed count in zr_cpr, and it was not
                                            made in this release.
Regear only after reset and reacquisition   zr_foe restarts its mean at the first RDE beat
                                            after a reset or reacquisition. A preload, a
                                            format commit or a Y reinit restarts the mode
                                            ladder as well, but zr_foe keeps its settled step
                                            there, because one block angle is 10 to 30 times
                                            noisier than the settled step and the laser offset
                                            has not changed. The blocks of the CMA period that
                                            follows such a restart therefore enter the smoothed
                                            step with the weight ``2^-alpha`` each.
Frequency residual with front-end skew      At 8 lanes ``fe-skew-p`` and ``fe-skew-m`` settle
                                            14.4 and 13.9 MHz high, against the target of 5
                                            MHz that the other 21 channels meet (``make
                                            measure-foe``). At 52 lanes they read 2.5 and 1.6
                                            MHz. The offset was already there before the
                                            regear, so it is a bias of the fourth-power
                                            estimator on these channels. Its cause was not
                                            looked into.
=========================================== ==================================================

Verification
------------

=========================================== ==================================================
Issue                                       Detail
=========================================== ==================================================
Verilator C++ optimization                  The top-level testbench compiles the generated C++
                                            at -O0 to keep the build short. An -Os build gave
                                            different outputs while the testbench was written.
                                            That no longer reproduces: -O0, -O1 and -Os builds
                                            match the model on lock-noise, lock-cold,
                                            lock-preload and lock-snap, and UBSan reports
                                            nothing after a signed shift in zr_cpr_metric was
                                            rewritten. The original cause was not found.
Random initial state                        The runs listed in doc/test_plan.rst start from
                                            random initial values on fixed seeds. Most unit
                                            tests and the other top-level tests start from
                                            zero.
Mutants                                     Row 01 (a reset value of all ones in ``s2_ep`` of
                                            zr_err) survived the first draw and is waived.
                                            After that draw zr_err, zr_cpr and zr_foe
                                            changed, so rows 01, 07, 09, 10, 14, 16, 17 and
                                            18 no longer apply and are out of ``make test``.
                                            In the second draw rows 34, 36 (the fault of row
                                            01) and 39 survived at first, because nothing
                                            checked the reset values of zr_recip and of the
                                            zr_err stages, and no reinit case reached the
                                            divisor scaling ``t`` = 0. Each is now killed by a
                                            new check. Rows 36, 37, 39 and 49 run only in
                                            ``make mutants-all``, to keep ``make test`` within
                                            its time (doc/mutants.rst).
Mutants of the third draw                   Rows 55 and 57 are equivalent and have no check.
                                            Row 57 changes a replication width, which
                                            ``draw.py`` means to leave out, but the script
                                            misses a width that the formatter puts on a line
                                            of its own. Row 13 of the first draw no longer
                                            applies since zr_upd copies its inputs for every
                                            coefficient. The eight killed rows of the third
                                            draw add about 400 s of processor time to
                                            ``make test``.
Run time of make test                       ``.ci/run`` on a fresh clone, pinned to two
                                            cores with ``taskset -c 0,1`` while synthesis ran
                                            on the other six cores of the machine, took
                                            3,977 s, over the limit of 60 minutes. The new
                                            dual-path checks, the third mutant draw and the
                                            product-table tests added about 1,100 s of
                                            processor time, more than the ``-O0`` benches
                                            and the test order saved. Each mutant row builds
                                            a bench of its own (about 45 to 110 s of
                                            processor time), and the 44 rows take about a
                                            third of the run. Sharing bench builds between
                                            tests and rows was not done.
Step ladder in err-l4                       err-l4 sees a middle rung of the step ladder on
                                            only 8 beats at 4 lanes. The zr_err chapter says
                                            that err-l4 keeps the amplitude and rung settings
                                            at their reset values, but its commits draw
                                            random ones.
Unit references                             The ``*-l4`` and ``*-l8`` unit tests compare with
                                            a reference written from the unit's chapter by the
                                            unit's designer. The ``*-model-l4`` and
                                            ``*-model-l8`` tests compare zr_fe, zr_tr, zr_win,
                                            zr_mimo, zr_err and zr_upd with the independent C
                                            model. zr_foe, zr_cpr and zr_dmap are compared
                                            with it only as a chain (``dmap-chain-l8``).
Outcome check at the FEC port               The checker rebuilds the amplitude from the LLRs
                                            with the scale that zr_dmap applied, taken from
                                            the ports of zr_mon and zr_csr. An amplitude whose
                                            LLR saturates is clipped. QPSK symbols are not
                                            scored, so the QPSK part of ``top-lock-format`` is
                                            checked by lockstep only. The limits are those of
                                            the product and the tests run at 8 lanes, where
                                            the carrier recovery is weaker.
Scale of a gain commit beat                 The outcome checker takes one LLR scale per FEC
                                            beat, ``mon_llr_scale``. On the beat that commits
                                            a new ``MON_LLR`` GAIN, zr_dmap scales the lanes
                                            from the commit offset with ``mon_llr_scale_cmt``,
                                            so the checker rebuilds those symbols of that one
                                            beat with the old gain.
Two outcome checkers                        The monitor tests (``dv/tb/zr_tb_mon.svh``) and
                                            the front-end tests (``dv/tb/zr_tb_fe.svh``) keep
                                            scorers of their own beside the general one in
                                            ``dv/tb/zr_tb_outcome.svh``.
Slip commit test                            ``top-lock-slip`` finds its slip in a first
                                            lockstep run and relies on the second run
                                            repeating the same stimulus up to the slip. It
                                            checks that the counters were cleared on the same
                                            cycle, and it has been run on ``conv`` at 8 lanes
                                            only.
Double-precision model                      ``dv/py/zr_float.py`` has no timing loop and no DC
                                            loop and samples the channel at a fixed phase, so
                                            it is used on channels without clock offset or DC.
Locked-bank check                           The top-level check that no ``csr_*`` setting
                                            changes while the shadow bank is locked does not
                                            cover ``csr_amp_*``, ``csr_rung_beats`` and
                                            ``csr_upd_start``. The unit and lockstep tests
                                            compare their effect on the errors and taps.
52-lane lockstep                            ``make lockstep-52`` ran bit-exact for 4,287
                                            cycles (220,740 symbols per polarization) of the
                                            cold start on ``conv`` with the product table and
                                            ends at 16.55 / 16.46 dB, Y 0.04 dB under the
                                            floor of 16.5 dB. With the reference table
                                            (``make lockstep-52-ref``) the same run passed at
                                            16.71 / 16.69 dB. Both targets are outside
                                            ``make test`` because the build takes about 40
                                            minutes, so a mismatch with the model that shows
                                            only at 52 lanes is not seen in CI. Each C++
                                            compile job of the build takes 2 to 3 GB. The
                                            testbench exits with status 0 after ``TEST
                                            FAIL``. The regression and the targets outside it
                                            (``lockstep-52``, ``lockstep-52-ref`` and
                                            ``tb-opt``) therefore look for the ``TEST PASS``
                                            line in the output.
Long runs                                   The top-level lockstep runs are 2,000 to 20,000
                                            cycles. The convergence target is measured only on
                                            the model.
Figures from before the front-end stages    The model measurements of doc/results.rst that
                                            are not said to be taken on this release were
                                            taken with ``ZR_LAT_FE`` = 6 and were not run
                                            again after zr_fe grew to 9 cycles. With the
                                            corrections at their reset values the samples are
                                            the same, but the timing loop sees a three cycles
                                            longer delay.
Tap-format SNR tables not rerun             The target 1 tables in doc/results.rst
                                            (``measure-snr``) were measured before the
                                            amplitude loop, the step ladder and the ``STEP``
                                            reset value of 7, and were not run again.
Mixed-setting test, loop settings           For the Gram-Schmidt loop and the timing loop
                                            settings ``top-fe-mixed`` checks only the symbols
                                            before ``S``, because a run with the new loop
                                            setting from the start has another loop state. The
                                            look-ahead of the filters also reaches symbol ``S
                                            - 13``, which the test does not capture.
Monitor unit reference                      ``mon-l4`` and ``mon-l8`` compare zr_mon with a
                                            reference written from its chapter by its
                                            designer. The C model of zr_mon is compared with
                                            the RTL only in the top-level lockstep tests.
Formal harness of zr_csr                    ``csr_commit.sby`` reads ``zr_csr_mon.v``, but
                                            ``zr_csr_fv.sv`` leaves the monitor inputs of
                                            zr_csr unconnected, so the proofs do not cover
                                            ``reacq`` from loss of signal.
Singular start of ``sing`` and ``sing-cd``  Both outputs reach one polarization because CMA
                                            starts from the centre spikes on a 60-degree
                                            rotation. The reference model does so with the
                                            seeds of the channel set, and a change of seed,
                                            step or ladder can lose the case. The tests check
                                            it before the reinit and fail if it is lost.
Restart of the lock states                  The zr_mon chapter does not give the cycle in
                                            which a restart beat clears a lock state. The
                                            model clears it when the beat reaches the block
                                            stage, and the RTL matched in lockstep in
                                            ``top-lock-los-long`` and ``top-apb-mon``.
High words of the 64-bit counters           No simulation reaches 2^32 counts. ``csr-regs``
                                            forces ``CNT_LOS`` across the 32-bit carry and
                                            checks the latch, and the top-level tests check
                                            the high words only at 0.
Loss of signal after a reinit               No test lets a loss of signal follow a reinit
                                            within the loop latency. ``top-apb-mon`` runs them
                                            several hundred cycles apart.
Reach of the dual-path checks               ``top-fe-mixed-wide`` and ``top-fe-mixed-cut``
                                            compare the windows on ``win_*`` between RTL passes,
                                            each in lockstep with the C model at the ports of
                                            zr_top, and not with the windows of the model.
                                            ``top-fe-mixed-cut`` cuts one commit, of every
                                            setting at lane 5 of 8, at 15 points up to 44
                                            cycles after its first mark, so no cut falls in
                                            the cycle in which the commit completes. The unit
                                            benches cut commits at every cycle from 1 to 16
                                            after the ``scmt`` beat, but they feed zr_tr with
                                            ``fe_dual_*`` as its chapter gives and zr_win with
                                            random ``tr_dual_*``, not from the unit before.
                                            Only ``fe-mixed-model`` runs at 52 lanes, on the
                                            model alone.
Reach of the review tests                   ``top-review-slip`` runs at 8 lanes only. There a
                                            beat-level load of ``SLIP_THR`` can only move
                                            symbols before ``S`` to the new threshold, so the
                                            symbols after ``S`` that a 52-lane beat keeps on
                                            the old one are not exercised. The singularity
                                            sweep takes its first request from the reset
                                            hold-off of the centre-spike start, and every
                                            offset after that from a preload of the frozen
                                            singular set with a committed hold-off of 512
                                            beats and blocks of 64 beats. It places the
                                            preload at lane 3 of its beat only.
=========================================== ==================================================

Implementation
--------------

=========================================== ==================================================
Issue                                       Detail
=========================================== ==================================================
Model size of zr_mimo                       The single compressor tree of each output
                                            component is written node by node. Its Verilator
                                            model at 8 lanes is about 30 MB of C++, against
                                            8.7 MB for the earlier grouped sums, which
                                            lengthens the build of the top-level testbench.
                                            ``make lint`` at 52 lanes takes about 6.5 minutes
                                            and 2.4 GB.
Combinational path in zr_win at 4 lanes     One window element passes from ``tr_*`` to
                                            ``win_*`` without a register at 4 lanes, because a
                                            latency of 2 is otherwise impossible there. 4
                                            lanes is therefore a test configuration, and
                                            ``make pnr`` must use 8 lanes or more
                                            (doc/units/zr_win.rst).
Window delay in zr_upd                      The 8-cycle delay of the update-lane windows,
                                            whose last stage holds the window of each update
                                            slot, is about 49,000 flops at 52 lanes. A RAM
                                            macro behind a wrapper would be smaller.
Front-end timing missed                     At 4 lanes before placement zr_fe, before the dual
                                            path of this release, misses 2,080 ps by 52.2 ps
                                            on 104 endpoints (``make sta-fe``), every one a
                                            product register of the skew filter. The path runs
                                            from ``csr_skew_x`` or ``csr_skew_y`` through the
                                            coefficient table and the old or new selection
                                            into the 16-bit multiply. The flat run takes 52
                                            minutes, close to the 60-minute limit. With the
                                            dual path, ``sta-fe`` was stopped after 40 minutes
                                            and gives no figure, and zr_tr was not synthesized
                                            again.
Timing not closed                           At 4 lanes before placement every unit meets
                                            2,080 ps, but zr_fe (143.7 ps), zr_tr (124.7 ps),
                                            zr_err (51.8 ps) and zr_cpr (176.0 ps) keep less
                                            than 10 % of the period (``make sta-<unit>``).
                                            zr_fe, zr_tr and zr_err were last timed on earlier
                                            commits. The 52-lane unwrap tile of zr_cpr keeps
                                            4.2 ps (``make sta-cpr-unwrap``). No layout was
                                            run. See doc/timing.rst.
Full-size synthesis incomplete              ``make synth`` gave no complete table on this
                                            release, so the 52-lane block has no cell count
                                            and the lane-count logic of zr_win, zr_fe, zr_tr,
                                            zr_err, zr_foe, zr_cpr and zr_mon was not timed at
                                            52 lanes. Runs were stopped by the 60-minute limit
                                            or killed by the machine when its memory was
                                            full, and the flat runs of zr_foe, zr_mon and
                                            zr_err were not started. See doc/timing.rst.
Small margin in zr_err                      At 4 lanes before placement zr_err meets 2,080 ps
                                            by only 51.8 ps (``make sta-err``, 22.9 ps in an
                                            earlier run of the same RTL). The path runs
                                            from ``csr_fmt`` through the selection of the
                                            slot's settings on the commit beat and the
                                            three-operand radius subtraction into
                                            ``s3_ydist``, and placement will not keep it.
Lane windows of zr_win                      zr_win registers a window of 21 samples per lane
                                            and component, selected between the main and the
                                            alternate window, so zr_mimo takes no selection
                                            in front of its multipliers. That register is
                                            about 52,000 flops at 52 lanes. At 4 lanes it
                                            raised zr_win from 27,273 to 40,668 cells.
Model size of zr_mimo                       The four partial products per product double the
                                            nodes of the compressor tree, and the Verilator
                                            model of zr_mimo at 8 lanes grew from 22 MB to
                                            50 MB of C++, which takes several minutes to
                                            compile at -O0 on a loaded machine. The lint
                                            of zr_mimo at 52 lanes with the reference
                                            table, one of the runs of ``make lint-mimo``,
                                            took 18 minutes and 3.9 GB.
Timing abstracts                            A parent is timed against one figure per port bus
                                            of its tile, the worst bit, and every parameter
                                            variant of a module against the variant that was
                                            timed (pair 0 of zr_mimo_dot, the widest tap of
                                            zr_upd_coef, one scored symbol of zr_cpr_metric).
                                            ABC does not see the load of a black box, so it
                                            leaves nets into the tiles unbuffered.
Margin of zr_err                            At 4 lanes before placement zr_err meets 2,080 ps
                                            with 194.8 ps (``make sta-err``), up from 51.8 ps
                                            once the settings were registered in stage 1. The
                                            worst path starts at ``upd_reinit_done`` from
                                            zr_upd. No layout was run.
Alternate-window selection of zr_mimo       With the reference table zr_mimo misses 2,080 ps
                                            by 86.5 ps at 4 lanes before placement, at all
                                            4,032 lane sample inputs (``make
                                            sta-mimo-select``). Each lane decodes its select
                                            from ``win_sb`` and switches its 1,008 sample
                                            bits in front of the first tile stage, which
                                            costs that stage about 395 ps. With the product
                                            table it leaves 137.6 ps, and 114.3 ps with the
                                            table of the second search. The run gives the
                                            select the 416 ps input budget although zr_win
                                            drives ``win_sb`` from a flip-flop, and ABC
                                            leaves the last multiplexer unsized. Deciding the
                                            selection in zr_win, before its output register,
                                            would take it off this path.
Alternate-window selection of zr_upd        The 2-to-1 sample selection of zr_upd_slice,
                                            decoded from ``err_sb`` in front of the input
                                            copies of every tap, is not timed.
Mapping noise in tile figures               ABC downsizes every path up to the longest one
                                            it sees in the unit, so slack above zero moves
                                            between runs of the same logic. The four-term
                                            sum of the Y reinit engine left 426.4 ps with
                                            the reference table and
                                            185.4 ps with the product table (``make
                                            sta-upd-reinit``), and the zr_upd tile stages that
                                            do not read the table came out about 130 ps apart
                                            at 8 lanes (``make sta-upd``). The delay target
                                            of ABC does not change the netlist, so the flow
                                            cannot be asked for a 15 % margin.
Symbol index carries                        The 64-bit symbol indexes of zr_cpr (``base_q``)
                                            and zr_dmap (``count_q``) are the worst paths of
                                            both units, with 176.0 and 287.0 ps (``make
                                            sta-cpr``, ``make sta-dmap``). ABC maps their
                                            carries as chains of 24 to 30 OR gates. The
                                            index of zr_cpr is now kept in two 32-bit
                                            halves with a registered carry (zr_cpr
                                            chapter, Slips), so no stage holds a chain
                                            longer than 33 bits. zr_cpr was not
                                            synthesized again, and the slack of the new
                                            index is not measured.
Size of zr_csr.v                            zr_csr.v passes 600 lines with the monitor ports,
                                            most of them port declarations. The monitor
                                            registers themselves are in zr_csr_mon.v.
Size of the phase search                    zr_cpr now scores every symbol, 104 symbols a beat
                                            at 52 lanes, each against 32 test phases. The
                                            metric of one scored symbol with the wider clamp
                                            is 31,588 cells and meets 2,080 ps with 471.8 ps
                                            of slack at the slow corner before placement
                                            (``make sta-cpr-metric``), against 25,079 cells
                                            before. The 52-lane metric is therefore about 3.3
                                            million cells, against 1.3 million for the earlier
                                            shape. The window line of a 4-lane build holds 25
                                            beats, against 17 before.
8-lane outcomes and the frequency           The figures of this row were taken with the
residual                                    reference table, before the product table became
                                            the default (see Target 1 met with a short
                                            search for the figures with it). With the
                                            reference table ``top-lock-phase`` ends at 15.90 /
                                            16.01 dB and ``top-lock-los`` at 16.62 / 16.50 dB
                                            against the floor of 16.5 dB, and
                                            ``top-lock-sing-cd`` reads
                                            6.30 / 5.85 dB with 12 quadrant changes one CMA
                                            period after the reinit against its floor of 10
                                            dB. They passed with the 13-cycle update loop, but
                                            the loop does not cause the loss. The update terms
                                            are aligned, and the two added cycles cost the
                                            settled 8-lane equalizer at most 0.03 dB and the
                                            CMA period after a Y reinit 0.2 dB
                                            (doc/units/loop_timing.rst). The loss comes from
                                            the residual step of zr_foe on these channels,
                                            which have no frequency offset. At 8 lanes a block
                                            holds 448 pairs, and within the 6,000 to 10,500
                                            cycles of these tests the smoothed step is still
                                            close to the plain mean of every block angle since
                                            reset or reacquisition, including the first blocks
                                            of the CMA acquisition (-21,245 LSB after 256
                                            cycles of ``top-lock-phase``). Read from the
                                            reference model in lockstep, ``foe_freq`` was -259
                                            to -287 LSB (25 to 27 MHz) in the scored window of
                                            ``top-lock-phase``, 188 to 221 LSB in that of
                                            ``top-lock-los`` and 555 to 599 LSB at the end of
                                            the CMA period after the reinit of
                                            ``top-lock-sing-cd``. ``top-lock-cold`` passes at
                                            16.91 / 16.82 dB with -117 to +2 LSB. With zr_foe
                                            turned off (``FOE_CTRL`` = 0x000A0500 committed
                                            after reset by a testbench copy that is not part
                                            of the release) the same design passes all three:
                                            ``top-lock-phase`` at 16.93 / 17.00 dB,
                                            ``top-lock-los`` at 16.94 / 16.84 dB, and
                                            ``top-lock-sing-cd`` at 13.48 / 13.57 dB after the
                                            reinit and 17.50 / 17.46 dB at the end, with no
                                            quadrant change. On six seeds of ``conv`` the
                                            bit-accurate model gives the same picture with 13
                                            and with 15 cycles: a residual near 200 LSB costs
                                            0.8 to 1.3 dB of output SNR, and 0.34 to 0.38 dB
                                            remain with zr_foe off. Any change in the loop
                                            draws a new residual, which is how the two cycles
                                            moved these three tests under their floors. In the
                                            double-precision model, leaving the CMA period out
                                            of the mean (the gear restarted at beat 2,048)
                                            removed the loss on one seed and raised it on
                                            another, because fewer blocks then enter the mean.
                                            The fix therefore belongs to zr_foe or to the
                                            length of the 8-lane tests. zr_foe now restarts
                                            its mean at the first RDE beat after a reset or
                                            reacquisition (zr_foe chapter), which leaves the
                                            CMA blocks out. With the product table
                                            ``top-lock-los`` then ends at 16.21 / 16.33 dB,
                                            against 16.41 / 16.51 dB before, because its
                                            window starts about 4,000 beats after the
                                            switch, and the mean of about 120 blocks of 14
                                            pairs per beat spreads by about 100 LSB
                                            (estimate from the block spread, not read from
                                            the run). ``top-lock-preload`` reads 16.39 /
                                            16.59 dB, unchanged, because a preload does not
                                            regear. Both stay under the floor of 16.5 dB.
Little headroom in the loop latency         The feedback latency is 15 cycles against the 16
                                            that the specification allows (``make
                                            test-top-latency``). One more register stage in
                                            zr_mimo, zr_err, zr_upd or the tap distribution
                                            uses up the budget.
Input copies in zr_upd                      Every coefficient holds its own copy of the
                                            errors, window samples and slot selection of the
                                            update lanes, and its own slot terms: 636
                                            flip-flops per coefficient at 4 lanes and 1,060 at
                                            8 lanes (``make sta-upd``), about 89,000 for the
                                            84 coefficients at 8 lanes. The copies rely on
                                            Yosys honouring the ``keep`` attribute of their
                                            ``always`` block. ``make syn-upd-keep`` checks
                                            that the 21 copies of a slice survive merging, but
                                            a later flow step that drops the attribute would
                                            merge them again. The path from the ports to the
                                            copies, one net to 42 or 84 flip-flops, takes a
                                            full cycle but is not timed, because only the
                                            tile is synthesized.
=========================================== ==================================================
