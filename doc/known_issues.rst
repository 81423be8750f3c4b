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
Mixed-setting symbols on a sample-domain    changes ``DC_EN``, a lane gain, a skew or
commit                                      ``GS_EN`` are filtered from samples of both
                                            settings (``top-fe-mixed``, which fails and is
                                            listed in ``dv/known_issues.txt``). The fix (both
                                            settings on the straddling samples in a narrow
                                            second copy of the zr_fe and zr_tr path, selected
                                            per symbol in zr_win) is not built. Nothing of it
                                            is in the RTL or the model yet.
BER target missed on AWGN                   The decided-symbol BER misses target 4 at every
                                            point at 52 lanes (``make measure-ber``). The best
                                            gaps are 0.49 dB at 16 dB and 0.50 dB at 18 dB,
                                            against 0.3 dB. At 14 dB the gap is 0.79 dB, and
                                            at 10 and 12 dB cycle slips of zr_cpr dominate
                                            (4.1 and 8.6 dB). The double-precision model of
                                            the same algorithm misses by 0.05 dB at 16 and 18
                                            dB (``make measure-float``), so most of the gap is
                                            the algorithm: the blind equalizer sits 0.2 to 0.3
                                            dB below the channel, and the timing loop adds
                                            about 0.15 dB of jitter. Two rounds of changes
                                            (the amplitude loop with the step ladder, then the
                                            phase search over 68 symbols with the new
                                            frequency estimator) narrowed the gap at 18 dB
                                            from 0.95 dB, and the target is listed as missed.
Convergence target missed from cold start   On ``conv`` at 52 lanes the equalizer SNR reaches
                                            its band at symbol 227,328, but the output SNR
                                            only at 401,408, against 262,144 (``make
                                            measure-conv``). zr_cpr changes the quadrant 794
                                            times while the equalizer and zr_foe acquire.
                                            After the QPSK-to-16QAM commit the target is met
                                            at 190,464 symbols. Before the new carrier
                                            recovery the cold start met it at 226,304 symbols,
                                            so the slip behaviour of the new phase search
                                            during acquisition is the cause. The target was
                                            worked on in two rounds and is listed as missed.
BER target missed in double precision       At 52 lanes the double-precision model misses
                                            target 4 by 0.05 dB at 18 dB and 0.06 dB at 16 dB
                                            (gaps of 0.35 and 0.36 dB, ``measure-float``). Its
                                            equalizer SNR is 0.21 to 0.34 dB below the channel
                                            at every point, and neither a smaller final step
                                            nor a longer filter recovered it. The bit-accurate
                                            model adds 0.12 and 0.15 dB, the jitter of its
                                            timing loop, and matches double precision with the
                                            loop off. ``test-float-smoke`` scores a shorter
                                            run, in which the equalizer has not settled, and
                                            fails at 0.58 dB.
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
                                            search over a window of symbols in zr_cpr, the
                                            frequency estimator over every lane pair in
                                            zr_foe, the dual-threshold loss of signal and the
                                            Y reinit change the architecture and have not been
                                            through a design review.
Carrier recovery at 8 lanes                 At 8 lanes the equalizer adapts on every symbol,
                                            so its output phase moves faster than at 52 lanes,
                                            and the frequency estimate still wanders by about
                                            14 MHz rms at plus 2 GHz (zr_foe chapter).
                                            ``top-lock-cold`` ends 0.26 dB under its floor,
                                            ``top-lock-mkf`` slips on ``rot-fast`` and
                                            ``top-lock-foe-p2g`` ends at 15.0 and 14.4 dB with
                                            2 quadrant changes (``dv/known_issues.txt``). At
                                            52 lanes the model ends every channel of ``make
                                            measure-cpr`` without a slip.
Preload while RDE runs                      ``top-lock-preload`` fails its outcome check at 8
                                            lanes: after three preloads that land while RDE
                                            runs the output ends at 7.6 and 8.7 dB with 48
                                            quadrant changes. A preload does not restart the
                                            mode ladder or the step ladder. The
                                            double-precision model replays the same commits
                                            without collapsing (``make measure-float-cases``),
                                            so the cause lies in the fixed-point chain and is
                                            not found.
Return after a long loss of signal          ``top-lock-los-long`` holds the taps at the start
                                            set through a loss of 6,144 beats as specified,
                                            but after the light returns the output reaches
                                            15.8 dB within the run, against 16.9 dB before the
                                            loss, outside the 0.5 dB it asks for.
Sudden phase steps are not counted          A true phase step of more than 1/8 turn within a
                                            few symbols makes the phase search take the short
                                            way round. The output then turns by a quarter turn
                                            with no departure from the slip reference, so no
                                            slip is counted. No blind search can tell such a
                                            step from the data.
Slip count during acquisition               The slip reference starts on the first group after
                                            reset or reacquisition, while the equalizer and
                                            zr_foe are still settling, so ``CNT_SLIP`` counts
                                            the quadrant changes of the first beats as well
                                            (doc/results.rst).
Timing loop delay                           The longest supported synthesizer delay is 64
                                            cycles.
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
Product tap table not searched              ``zr_taps_prod.vh`` does not exist and the
                                            reference table is the default, so target 1 is not
                                            measured. The search machinery is built (``make
                                            ga``, doc/units/tap_search.rst), but a full search
                                            takes an estimated 30 to 40 hours on three workers
                                            and was not run.
Tap search scores at 8 lanes on short runs  The search scores each table on 8,000-beat runs at
                                            8 lanes, where the taps converge faster in symbols
                                            than at 52 lanes and are not fully settled at the
                                            end of a run, and the polarization of ``conv``
                                            turns by only 0.016 rad in a run. Only
                                            ``measure-target1`` at 52 lanes checks a result. A
                                            4-generation table that lost -0.11 dB at 8 lanes
                                            lost 2.7 dB of equalizer SNR at 52 lanes in this
                                            release.
Target 1 points carry no dispersion         The five AWGN points leave the edge taps near
                                            zero, so a search on them alone prunes taps that
                                            20 km of dispersion needs. The search adds
                                            ``conv`` and ``conv-qpsk`` as constraints to keep
                                            them.
Redundant bits from seven channels          ``d`` of each coefficient comes from its range on
                                            the seven evaluation channels. A coefficient that
                                            never moved there keeps one stored bit and can
                                            saturate on another channel (counted, never
                                            wrapped). ``--guard`` keeps extra bits.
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
                                            zr_err) survived, because err-l4 compares
                                            ``err_ep`` only on valid beats. After the draw,
                                            zr_err, zr_cpr and zr_foe changed, so rows 01, 07,
                                            09, 10, 14, 16, 17 and 18 no longer apply and are
                                            out of ``make test``. zr_mon, the Y reinit and the
                                            new parts of zr_err, zr_cpr and zr_foe have no
                                            rows yet (doc/mutants.rst).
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
                                            cold start on ``conv``. It is outside ``make
                                            test``. Its outcome check ran before the checker
                                            took the applied LLR scale and scored 15.7 dB at
                                            the FEC port, with 16.8 dB at the zr_dmap input.
Long runs                                   The top-level lockstep runs are 2,000 to 20,000
                                            cycles. The convergence target is measured only on
                                            the model.
Figures from before the front-end stages    he model measurements of doc/results.rst, the
                                            52-lane lockstep figure and the timing figures
                                            were taken with ``ZR_LAT_FE`` = 6 and were not run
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
Window delay in zr_upd                      The 8-cycle delay of the update-lane windows is
                                            about 47,000 flops at 52 lanes. A RAM macro behind
                                            a wrapper would be smaller.
Front-end timing missed                     At 4 lanes before placement zr_fe misses 2,080 ps
                                            by 52.2 ps on 104 endpoints (``make sta-fe``),
                                            every one a product register of the skew filter.
                                            The path runs from ``csr_skew_x`` or
                                            ``csr_skew_y`` through the coefficient table and
                                            the old or new selection into the 16-bit
                                            multiply. Its eight skew tables are ROMs of
                                            7,936 bits, over the 4,096-bit memory limit of
                                            the flow, which ``sta-fe`` raises for this unit.
                                            The run takes 52 minutes, close to the 60-minute
                                            limit.
Timing not closed                           At 4 lanes before placement the zr_upd tile misses
                                            2,080 ps by 235.3 ps on paths from its ports
                                            (``make sta-upd``). Registering and replicating
                                            the error and sample nets in its input stage was
                                            not tried. The zr_mimo tile meets 2,080 ps, but
                                            its first stage leaves 306.9 ps, 5.1 ps short of a
                                            15 % margin (``make sta-mimo``). The zr_cpr
                                            metric, window and 52-lane unwrap tiles meet
                                            timing, the unwrap tile by only 4.2 ps (``make
                                            sta-cpr-unwrap``). The whole zr_cpr meets timing
                                            at 4 lanes by 213.0 ps (``make sta-cpr``). ``make
                                            syn-all`` was not run as a whole. Its units but
                                            the zr_mimo and zr_upd tiles were run one by one
                                            on the same commit. No layout was run. See
                                            doc/timing.rst.
Small margin in zr_err                      At 4 lanes before placement zr_err meets 2,080 ps
                                            by only 22.9 ps (``make sta-err``). The path runs
                                            from ``csr_fmt`` through the selection of the
                                            slot's settings on the commit beat and the
                                            three-operand radius subtraction into
                                            ``s3_ydist``, and placement will not keep it.
Symbol index carries                        The 64-bit symbol indexes of zr_cpr (``base_q``)
                                            and zr_dmap (``count_q``) are the worst paths of
                                            both units, with 213.0 and 287.0 ps (``make
                                            sta-cpr``, ``make sta-dmap``). ABC maps their
                                            carries as chains of 24 to 30 OR gates.
Size of zr_csr.v                            zr_csr.v passes 600 lines with the monitor ports,
                                            most of them port declarations. The monitor
                                            registers themselves are in zr_csr_mon.v.
Size of the phase search                    The metric of one scored symbol is 25,079 cells
                                            (``make sta-cpr-metric``), and the 52-lane product
                                            scores 52 symbols a beat, about 1.3 million cells.
                                            The window line of a 4-lane build holds 17 beats
                                            (6,902 flops per polarization in the window tile).
=========================================== ==================================================
