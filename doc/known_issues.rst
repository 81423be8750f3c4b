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
                                            tests and the other top-level tests still start
                                            from zero. ``rand-csr-reset`` fails and is listed
                                            in ``dv/known_issues.txt``, because the zr_csr unit
                                            checker fires at the first clock edge, before
                                            reset has reached ``irq``.
Mutant row 01                               A reset value of all ones in ``s2_ep`` of zr_err is
                                            not caught, because err-l4 compares ``err_ep`` only
                                            on valid beats (doc/mutants.rst). The 30 mutant
                                            runs took 42 minutes one after another on the
                                            shared machine, and the 28 of them in ``make test``
                                            may push the regression past 60 minutes on two
                                            cores. The regression time was not measured.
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
                                            start. It is outside ``make test``. It was not run
                                            again after the compressor tree of zr_mimo was
                                            built, whose model makes the 52-lane build larger
                                            (``make lint`` at 52 lanes took 6.5 minutes and
                                            2.4 GB).
Long runs                                   The top-level lockstep runs are 2,000 to 10,000
                                            cycles. The convergence target is measured only on
                                            the model.
Accuracy targets                            Target 1 is not measured, because the tap table of
                                            the genetic search does not exist. Targets 3 and 4
                                            are measured on the model only.
=========================================== ==================================================

Implementation
--------------

=========================================== ==================================================
Issue                                       Detail
=========================================== ==================================================
Model size of zr_mimo                       The single compressor tree of each output component
                                            is written node by node. Its Verilator model at 8
                                            lanes is about 30 MB of C++, against 8.7 MB for the
                                            earlier grouped sums, which lengthens the build of
                                            the top-level testbench.
Combinational path in zr_win at 4 lanes     One window element passes from ``tr_*`` to
                                            ``win_*`` without a register at 4 lanes, because a
                                            latency of 2 is otherwise impossible there. 4 lanes
                                            is therefore a test configuration, and ``make pnr``
                                            must use 8 lanes or more (doc/units/zr_win.rst).
Window delay in zr_upd                      The 8-cycle delay of the update-lane windows is
                                            about 47,000 flops at 52 lanes. A RAM macro behind a
                                            wrapper would be smaller.
Timing not closed                           At 4 lanes before placement the zr_upd tile misses
                                            2,080 ps by 235.3 ps on paths from its ports
                                            (``make sta-upd``). Registering and replicating the
                                            error and sample nets in its input stage was not
                                            tried. The zr_mimo tile meets 2,080 ps, but its
                                            first stage leaves 306.9 ps, 5.1 ps short of a 15 %
                                            margin (``make sta-mimo``). zr_cpr was not
                                            synthesized. No layout was run. See doc/timing.rst.
=========================================== ==================================================
