Known issues
============

This chapter lists what does not work as required in this release, what was
not run, and the weaknesses found while the block was built and checked.
Tests that fail on the current design are listed by name in
``dv/known_issues.txt``.

Function and performance
------------------------

=========================================== ==================================================
Issue                                       Detail
=========================================== ==================================================
Mixed-setting symbols on a sample-domain    Symbols ``S - 10`` to ``S - 1`` of a commit that
commit                                      changes ``DC_EN`` are filtered from samples of both
                                            settings. The fix (both settings on the straddling
                                            samples, selected per symbol in zr_win) is not built.
Frequency offsets of plus or minus 2 GHz    Acquired at 52 lanes (17.1 dB output SNR in the
are not acquired at 8 lanes                 model, 40,000 beats). At 8 lanes
                                            ``top-lock-foe-p2g`` and ``top-lock-foe-m2g`` match
                                            the model in lockstep but end near 0 dB. Two causes
                                            were found with the model. The smoothing averages
                                            block angles in a straight line, so blocks that wrap
                                            past half a turn bias the estimate by about 200 MHz
                                            at 8 lanes, where a block has only 256 pairs. And the
                                            time constant of 2,048 beats leaves about 340 MHz at
                                            the end of the 6,000-cycle test. The proposed fix
                                            wraps the new angle relative to the current estimate,
                                            lets the estimate wrap instead of saturating, and
                                            shortens the smoothing right after reset and
                                            reacquisition. It is not built.
Scoring of offsets in ``measure-snr``       ``dv/py/zr_link.py`` aligns and scores ``mimo_*``
                                            with the carrier offset still on it, so a run on the
                                            ``foe-*`` channels reads far too low. The figures in
                                            doc/results.rst use channels without an offset.
Equalizer gain collapses at low SNR         At 14 dB and below the equalizer settles at about a
                                            third of the nominal amplitude, and the BER target is
                                            missed at every AWGN point (doc/results.rst,
                                            ``measure-ber``).
Convergence target needs a smaller step     From cold start the 52-lane model converges in
                                            291,840 symbols with the reset step (target 262,144)
                                            and in 204,800 with ``STEP`` = 5 (``measure-conv``).
Fast rotation with m, k and freeze commits  ``top-lock-mkf`` ends at 1.5 dB output SNR with 20 to
                                            24 quadrant changes at 8 lanes (it passes, because
                                            it checks lockstep only).
Cycle slips can go uncounted                The phase-search window spreads a sudden phase change
                                            over several sub-blocks, so no single unwrap step
                                            reaches the threshold.
Phase search at 8 lanes                     The window holds 10 symbols, and the carrier
                                            recovery slips far more often than at 52 lanes.
Timing loop delay                           The longest supported synthesizer delay is 64 cycles.
Monitor thresholds not tuned                The reset values of the loss-of-signal, lock and
                                            singularity thresholds (``MON_LOS_THR``,
                                            ``MON_LOCK``, ``MON_SING``) and of ``MON_LLR.GAIN``
                                            were set from the nominal signal levels, not from a
                                            measurement on the channel set. No BER or FEC gain
                                            of the estimated LLR scale was measured.
Decision-directed SNR                       The SNR and error power are measured against the
                                            hard decisions, so at low SNR decision errors make
                                            the error power read low and the SNR high.
One LLR scale for both polarizations        ``mon_llr_scale`` follows the mean SNR of X and Y.
                                            With polarization-dependent loss one polarization
                                            gets LLRs scaled for the other's noise.
Estimated LLR scale is on after reset       ``DMAP_CTRL.LLR_AUTO`` resets to 1, so the LLRs of
                                            every run change at the first SNR estimate
                                            (``2^8`` beats after the first valid beat with the
                                            reset block length).
Estimated LLR scale at 12 dB                On ``awgn-12`` at 8 lanes the output is about 1 dB
                                            against the transmitted symbols, zr_mon measures
                                            6.3 dB and the estimated scale is 2, where the
                                            zr_mon formula gives 8 at 12 dB. ``top-lock-llr``
                                            fails on this point. The scale follows the
                                            measured SNR as specified, so the cause is the
                                            equalizer gain collapse at low SNR.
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
Random initial state                        With ``+verilator+rand+reset+2`` the top-level
                                            checker fires at the first clock edge, before the
                                            asynchronous reset has been seen, so no top-level
                                            test runs with random initial state yet. The
                                            lockstep itself held in such runs.
Unit references                             The ``*-l4`` and ``*-l8`` unit tests compare with a
                                            reference written from the unit's chapter by the
                                            unit's designer. The ``*-model-l4`` and
                                            ``*-model-l8`` tests compare zr_fe, zr_tr, zr_win,
                                            zr_mimo, zr_err and zr_upd with the independent C
                                            model. zr_foe, zr_cpr and zr_dmap are compared with
                                            it only as a chain (``dmap-chain-l8``).
Long strobe interval at the top level       ``top-lock-ppm-ivl`` fails and is listed in
                                            ``dv/known_issues.txt``. It counts the fine-phase
                                            step that goes with each coarse step of about 0.1
                                            sample as a jump, and does not check the whole
                                            sampling phase. The unit tests of zr_tr cover long
                                            intervals.
52-lane lockstep                            ``make lockstep-52`` runs 3,000 cycles of the cold
                                            start. It is outside ``make test``.
Long runs                                   The top-level lockstep runs are 2,000 to 10,000
                                            cycles. The convergence target is measured only on
                                            the model.
Accuracy targets                            Target 1 is not measured, because the tap table of
                                            the genetic search does not exist. Targets 3 and 4
                                            are measured on the model only.
Monitor unit reference                      ``mon-l4`` and ``mon-l8`` compare zr_mon with a
                                            reference written from its chapter by its designer.
                                            The C model of zr_mon is compared with the RTL only
                                            in the top-level lockstep tests.
Formal harness of zr_csr                    ``csr_commit.sby`` reads ``zr_csr_mon.v``, but
                                            ``zr_csr_fv.sv`` leaves the monitor inputs of
                                            zr_csr unconnected, so the proofs do not cover
                                            ``reacq`` from loss of signal.
Y reinit at the top level                   ``top-lock-sing``, ``top-lock-sing-cd``,
                                            ``top-lock-reinit-pre``,
                                            ``top-lock-reinit-reacq`` and ``top-apb-mon`` need
                                            the Y reinit engine of zr_upd. Without it the
                                            lockstep stops at the first reinit write of the
                                            model, and the tests are listed in
                                            ``dv/known_issues.txt``.
Outcome checker of the monitor tests        The checker rebuilds each symbol from its LLRs
                                            with the LLR scale read when it scores, and an
                                            amplitude whose LLR saturates at 31 is clipped.
                                            It resolves the quadrant per 64 symbols, so a
                                            cycle slip costs its block only. Its SNR agreed
                                            within 0.1 dB with the scoring on ``cpr_*`` on
                                            ``conv``.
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
High words of the 64-bit counters           No simulation reaches 2^32 counts, so the latched
                                            high words are checked only at 0.
Loss of signal after a reinit               No test lets a loss of signal follow a reinit
                                            within the loop latency. ``top-apb-mon`` runs
                                            them several hundred cycles apart.
=========================================== ==================================================

Implementation
--------------

=========================================== ==================================================
Issue                                       Detail
=========================================== ==================================================
Grouped sums in zr_mimo                     Each output component sums its products in six
                                            groups, each ending in its own adder, then a 3:2
                                            compressor and one final add. A single compressor
                                            tree made the Verilator build too slow.
Combinational path in zr_win at 4 lanes     One window element passes from ``tr_*`` to
                                            ``win_*`` without a register at 4 lanes, because a
                                            latency of 2 is otherwise impossible there.
Window delay in zr_upd                      The 8-cycle delay of the update-lane windows is
                                            about 47,000 flops at 52 lanes. A RAM macro behind a
                                            wrapper would be smaller.
Timing not closed                           At 4 lanes before placement the zr_mimo tile misses
                                            2,080 ps by 753.7 ps in its first stage and the
                                            zr_upd tile by 235.3 ps on paths from its ports
                                            (``make sta-mimo``, ``make sta-upd``). zr_cpr was not
                                            synthesized. No layout was run. See doc/timing.rst.
zr_mon outside the synthesis list           ``mon`` is not in the unit list of ``make syn-all``.
                                            Run by hand as ``make sta-mon SYN_UNITS=mon`` at 4
                                            lanes, zr_mon synthesized to about 85,000 cells and
                                            met 2,080 ps at the slow corner before placement,
                                            with a worst slack of 240.7 ps from ``mimo_yq`` into
                                            the singularity products and 412.0 ps between
                                            registers.
Size of zr_csr.v                            zr_csr.v passes 600 lines with the monitor ports,
                                            most of them port declarations. The monitor
                                            registers themselves are in zr_csr_mon.v.
=========================================== ==================================================
