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
Frequency estimate at 8 lanes               zr_foe settles within about 20 MHz at 52 lanes in
                                            under 2,000 beats. At 8 lanes a block of 32 beats
                                            holds only 448 pairs, and with the reset settings
                                            the estimate still wanders by about 14 MHz rms
                                            (``foe_freq`` rms 143 to 156 LSB in the zr_foe
                                            chapter). ``top-lock-foe-p2g`` and
                                            ``top-lock-foe-m2g`` end at 14.0 to 15.4 dB with up
                                            to 3 quadrant changes in their last 8,192 symbols,
                                            where ``top-lock-foe-zero`` ends at 16.6 dB with
                                            none. Their floor is 12 dB.
Scoring of offsets in ``measure-snr``       ``dv/py/zr_link.py`` aligns and scores ``mimo_*``
                                            with the carrier offset still on it, so a run on the
                                            ``foe-*`` channels reads far too low. The figures in
                                            doc/results.rst use channels without an offset,
                                            except those of ``measure-cpr``, which aligns on the
                                            FEC port.
Equalizer gain collapses at low SNR         At 14 dB and below the equalizer settles at about a
                                            third of the nominal amplitude, and the BER target is
                                            missed at every AWGN point (doc/results.rst,
                                            ``measure-ber``).
Convergence target needs a smaller step     From cold start the 52-lane model converges in
                                            291,840 symbols with the reset step (target 262,144)
                                            and in 204,800 with ``STEP`` = 5 (``measure-conv``).
Carrier slips at 8 lanes                    The 8-lane equalizer adapts on every symbol of a
                                            beat, so its output phase moves faster than at 52
                                            lanes. ``top-lock-cold`` on ``conv`` ended at 13.7
                                            and 13.1 dB with 3 and 4 quadrant changes in its
                                            last 8,192 symbols, where the 10-symbol window of
                                            the previous phase search gave 16.8 and 17.0 dB.
                                            In the model (``measure-cpr``) ``awgn-16``, ``conv``
                                            and ``rot-fast`` slip at 8 lanes and not at 52.
Fast rotation with m, k and freeze commits  ``top-lock-mkf`` ends at 1.5 dB output SNR with 20 to
                                            24 quadrant changes at 8 lanes (it passes, because
                                            it checks lockstep only).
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
Size of the phase search                    The metric of one scored symbol is 25,079 cells
                                            (``make sta-cpr-metric``), and the 52-lane product
                                            scores 52 symbols a beat, about 1.3 million cells.
                                            The window line of a 4-lane build holds 17 beats
                                            (6,902 flops per polarization in the window tile).
Timing not closed                           At 4 lanes before placement the zr_mimo tile misses
                                            2,080 ps by 753.7 ps in its first stage and the
                                            zr_upd tile by 235.3 ps on paths from its ports
                                            (``make sta-mimo``, ``make sta-upd``). The zr_cpr
                                            metric, window and 52-lane unwrap tiles meet
                                            timing, the unwrap tile by only 4.2 ps
                                            (``make sta-cpr-unwrap``). zr_foe was
                                            not timed again after its pairs and smoothing
                                            changed. No layout was run. See doc/timing.rst.
=========================================== ==================================================
