Known issues
============

This chapter lists what does not work as required in this release and what
was not run, with the reason. The tests that fail on the current design are
listed by name in ``dv/known_issues.txt``. They run in ``make test`` and are
reported, but do not fail it.

Function and performance
------------------------

==================================== ==============================================================
Issue                                Detail
==================================== ==============================================================
Target 4 missed                      ``make measure-ber`` at 52 lanes misses the BER gap of 0.3 dB
                                     at every AWGN point, by 0.52 to 0.89 dB at the reset settings
                                     with the product table (doc/results.rst). Half weight on the
                                     outer ring closed it to 0.34 to 0.59 dB with the reference
                                     table but cost three 8-lane outcome tests, so it is not used. The MMSE bound lies within 0.05 dB of
                                     the channel, so the gap comes from the blind RDE error (0.19
                                     to 0.21 dB under the bound), the timing jitter (0.09 to 0.15
                                     dB) and, at 10 dB, zr_cpr (``make measure-bound``).
Target 4 in double precision         The double-precision model misses target 4 at every point,
                                     by 0.31 to 0.65 dB in runs of 24,000 beats
                                     (``make measure-bound``), and ``make measure-float`` was
                                     not run on this design. ``test-float-smoke`` fails at 0.54 dB,
                                     because its 12,000 beats end before the equalizer settles.
Steady state of the product table    With the reset settings and the product table the output on
                                     ``conv`` at 52 lanes reaches about 16.7 dB and falls to a
                                     second-half mean of 16.08 dB while tap updates saturate, so target 3
                                     is met only against that lower level (``make measure-conv``).
                                     The reference table shows no such fall, so the narrow taps of
                                     the product table saturate on ``conv``.
Settling of the LLR scale            Target 3 is taken before zr_dmap or with the LLR scale fixed
                                     at 32 (``DMAP_CTRL`` = 0x20), so the time the zr_mon scale
                                     takes to settle is not measured. With the reset settings
                                     ``make measure-cpr`` rebuilt 13.36 dB on ``awgn-16`` against
                                     15.60 dB at the fixed scale, and whether the scaled LLRs lose
                                     information there was not looked into.
LLR scale at low SNR                 zr_mon measures the SNR against the hard decisions, so it
                                     reads high at low SNR, and the GMI of the LLRs lies 0.194 and
                                     0.036 bit per symbol under that of the best weight at 10 and
                                     12 dB (``make measure-gmi``). The interface specification
                                     gives no LSB weight for the LLRs.
Timing jitter at 10 dB               The timing loop costs 0.038 and 0.067 dB of output SNR on
                                     ``awgn-10`` on two noise seeds against 0.03 dB, which it meets
                                     from 12 to 18 dB (``make measure-jitter``).
Output floor at 8 lanes              ``top-lock-los``, ``top-lock-preload`` and
                                     ``rand-top-lock-preload-s3`` end under the output floor of
                                     16.5 dB at 8 lanes with the product table, because the
                                     residual step of zr_foe on these channels without frequency
                                     offset (near 200 LSB) costs 0.8 to 1.3 dB of output SNR. A
                                     testbench copy with zr_foe off passed ``top-lock-los`` with
                                     the reference table, and the restart of the zr_foe mean at the
                                     first RDE beat did not lift the three tests.
Small margins at 8 lanes             ``top-lock-mkf``, ``top-lock-foe-p2g`` and
                                     ``top-lock-foe-m2g`` passed only 0.3 to 0.5 dB over the floor
                                     of 16.5 dB, because at 8 lanes the equalizer adapts on every
                                     symbol and a frequency block holds 448 pairs against 3,264 at
                                     52 lanes.
Frequency residual with skew         At 8 lanes ``fe-skew-p`` and ``fe-skew-m`` settle 14.4 and
                                     13.9 MHz high against the 5 MHz target, so ``make
                                     measure-foe`` fails there. The bias of the fourth-power
                                     estimator on these channels was not looked into.
Slip count at 16 dB                  ``make measure-ber`` read ``CNT_SLIP`` = 20,237 on ``awgn-16``
                                     at 52 lanes while no block of 1,024 symbols changed its
                                     quadrant. The departures were not looked into.
Slips that return                    A departure from the slip reference that returns is counted
                                     twice in ``CNT_SLIP``. Counting only a shift that still stands
                                     some groups later would need a delayed count in zr_cpr.
Sudden phase steps                   A phase step of more than 1/8 turn within a few symbols, or a
                                     quarter-turn ramp over up to 112 symbols, turns the output by
                                     a quarter turn with no slip counted at the reset threshold of
                                     40. No blind search can tell such a step from the data.
Open review findings                 The ``top-review-*`` tests fail: a preload or reacquisition
                                     shortly after a singular block does not stop its singularity
                                     request, a ``MON_LLR.GAIN`` commit at ``S`` leaves the symbols
                                     up to ``S + 52`` at the old gain, the hidden rung count runs
                                     to 15 with ``RUNG_BEATS`` at 0, and ``SLIP_THR`` switches on a
                                     whole beat at 8 lanes. The unit chapters give the required
                                     behaviour.
Laser frequency step                 The settled frequency estimate follows a laser step with a
                                     time constant of 1,024 blocks (about 68 microseconds at the
                                     reset ``avg``), and no test applies one. A reacquisition
                                     restarts the gear.
Regear only after reset              zr_foe restarts its mean only after reset or reacquisition, so
                                     the CMA blocks after a preload, format commit or Y reinit
                                     enter the settled step with a weight of ``2^-alpha`` each. A
                                     restart there was left out because one block angle is 10 to 30
                                     times noisier than the settled step.
Ring selection of zr_foe             The estimator leaves out symbols of power 0.375 to 0.875,
                                     fixed limits that assume the nominal amplitude. With a gain
                                     error the middle ring enters the estimate again, which was not
                                     measured.
Timing lock before the phase settles The timing lock looks at the activity of the fine phase, so
                                     with a short monitor block it can rise while the phase still
                                     drifts, and the gear then finishes the acquisition 8 times
                                     slower. In the zr_tr unit test blocks of 64 beats settled
                                     after 2,231 beats, and the reset block of 256 beats after 330.
Timing loop delay                    The longest supported synthesizer delay is 64 cycles.
Lost lock after a front-end fix      A skew of 0.4 sample left the output near 1.5 dB, and a skew
                                     correction committed later did not bring it back within 6,000
                                     cycles without a reacquisition. The tests therefore start
                                     every case from reset.
Y reinit from the DC gains           The Y reinit builds the Y filters from the DC gains of the X
                                     filters, which is exact only for a polarization rotation that
                                     is flat over the band. With DGD the new Y filters are
                                     approximate and CMA continues from them.
Gram-Schmidt stage off at reset      ``GS_EN`` resets to 0, so you must enable the
                                     orthogonalization. Its clamped outputs are not counted.
Amplitude loop                       The loop assumes circular Gaussian noise and the kurtosis of
                                     the committed format, so residual intersymbol interference
                                     reads as signal before the taps converge, and ``ERR_AMP_TGT``
                                     must change with the radii. Only a restart of the mode ladder
                                     clears it, so it winds up to plus or minus 0.5 on an input
                                     without signal.
Monitor thresholds not tuned         The reset values of ``MON_LOS_THR``, ``MON_LOCK``,
                                     ``MON_SING`` and ``MON_LLR.GAIN`` come from the nominal signal
                                     levels, not from a measurement on the channel set. No BER or
                                     FEC gain of the estimated LLR scale was measured.
One LLR scale for both               ``mon_llr_scale`` follows the mean SNR of X and Y, so with
                                     polarization-dependent loss one polarization gets LLRs scaled
                                     for the noise of the other.
LLR scale on after reset             ``DMAP_CTRL.LLR_AUTO`` resets to 1, so the LLRs change at the
                                     first SNR estimate, ``2^8`` beats after the first valid beat.
                                     A host that scores the output from the LLRs must use the scale
                                     in ``MON_LLR_SCALE``.
Short tap search                     The product table comes from 3 of the 500 generations of the
                                     search, and the full search has not reached generation 500.
                                     The table was searched and target 1 measured before the timing
                                     gear, and a change of the zr_err or
                                     zr_upd arithmetic, the ladders or the reset settings needs a
                                     new ``make ga``.
Tap score of tracking channels       The AWGN points carry no dispersion, so the search adds
                                     ``conv`` and ``conv-qpsk`` as constraints, but scores them
                                     only over 5,500 and 2,900 beats. A table that falls behind
                                     late on them is not seen.
Bits sized on seven channels         The redundant bits of each coefficient come from its range on
                                     the seven evaluation channels, so a coefficient that never
                                     moved there keeps one stored bit and can saturate on another
                                     channel. Five coefficients of the product table do (tap 17 of
                                     ``xx``, taps 1, 2 and 18 of ``xy``, tap 12 of ``yx``), and
                                     ``--guard`` keeps extra bits.
Sampled score of a diverging table   The search scores a quarter of the AWGN window, which reads a
                                     diverging table 0.077 dB above the whole window against at
                                     most 0.002 dB for tables under 1 dB (``make
                                     measure-ga-rank``). Such a table is far past the threshold, so
                                     the ranking of the best tables is not affected.
Loop latency headroom                The feedback latency is 15 cycles against the 16 allowed
                                     (``make test-top-latency``), so one more register stage in the
                                     update loop uses up the budget.
Commits closer than the dual path    The dual path and the alternate window of zr_upd hold one
                                     commit at a time. The shadow-bank lock keeps commits apart and
                                     ``zr_fe_chk`` asserts it, but two ``scmt`` beats within 32
                                     samples would overwrite the first.
Equalizer changes not reviewed       The amplitude loop and step ladder of zr_err, the 1/U update
                                     scaling of zr_upd, the phase search of zr_cpr over 100
                                     symbols, the estimator of zr_foe over every lane pair, the
                                     dual-threshold loss of signal and the Y reinit change the
                                     architecture and have not been through a design review.
==================================== ==============================================================

Verification
------------

==================================== ==============================================================
Issue                                Detail
==================================== ==============================================================
Figures from earlier designs         ``measure-gmi`` and ``measure-jitter`` were taken on this
                                     design before the regear of zr_foe, and ``measure-target1``,
                                     ``measure-amp``, ``measure-cpr`` and ``measure-foe`` before
                                     the timing gear of zr_tr, and none was run again.
                                     ``measure-snr`` and ``measure-float`` have no figure of this
                                     design, and the amplitude table may have been taken with
                                     ``ZR_LAT_FE`` = 6.
Figures with the reference table     The BER, convergence, amplitude and carrier figures of
                                     doc/results.rst were taken with the reference table, although
                                     the RTL uses the product table by default.
Long runs                            The top-level lockstep runs are 2,000 to 20,000 cycles, so the
                                     convergence and BER targets are measured on the model only.
52-lane lockstep                     ``make lockstep-52`` ran bit-exact for 4,287 cycles of the
                                     cold start on ``conv`` and ended at 16.55 / 16.46 dB with the
                                     product table, Y under the floor of 16.5 dB (16.71 / 16.69 dB
                                     with ``make lockstep-52-ref``), before the timing gear. Both
                                     targets stay outside ``make test``
                                     because the build takes about 40 minutes and 2 to 3 GB per
                                     compile job.
Testbench exit status                The testbench exits with status 0 after ``TEST FAIL``, so the
                                     regression and the targets outside it look for the ``TEST
                                     PASS`` line.
Run time of make test                ``.ci/run`` on a fresh clone with 8 cores took 2,175 s, over the
                                     limit of 30 minutes, with the tap search and a layout running
                                     beside it. It was not measured on 2 cores. The 52-lane lint
                                     alone takes about 600 s, and mutant bench builds are not shared.
Mutants                              Row 01 survived the first draw and is waived, and rows 55 and
                                     57 of the third draw are equivalent (``draw.py`` misses a
                                     replication width on a line of its own). Rows 01, 07, 09, 10,
                                     13, 14, 16, 17 and 18 no longer apply, and rows 36, 37, 39 and
                                     49 run only in ``make mutants-all`` (doc/mutants.rst).
Verilator optimization               The top-level testbench compiles at -O0, because an -Os build
                                     once gave different outputs. -O0, -O1 and -Os now match the
                                     model on four scenarios and UBSan reports nothing, but the
                                     cause was not found.
Random initial state                 Only the runs listed in doc/test_plan.rst start from random
                                     initial values, on fixed seeds. The other tests start from
                                     zero.
Unit references                      The ``*-l4`` and ``*-l8`` unit tests compare with a reference
                                     written from the unit chapter by the designer of the unit.
                                     zr_foe, zr_cpr and zr_dmap meet the independent C model only
                                     as a chain (``dmap-chain-l8``), and zr_mon only in the
                                     top-level lockstep.
Step ladder in err-l4                err-l4 sees a middle rung of the step ladder on only 8 beats,
                                     and its commits draw random amplitude and rung settings,
                                     although the zr_err chapter says it keeps them at reset.
Outcome check at the FEC port        The checker rebuilds the amplitude from the LLRs at the scale
                                     zr_dmap applied, clips saturated LLRs and scores no QPSK
                                     symbol, so the QPSK part of ``top-lock-format`` is checked by
                                     lockstep only. On a ``MON_LLR`` gain commit beat it rebuilds
                                     the lanes from the commit offset with the old gain.
Two outcome checkers                 The monitor and front-end tests keep scorers of their own
                                     (``dv/tb/zr_tb_mon.svh``, ``dv/tb/zr_tb_fe.svh``) beside
                                     ``dv/tb/zr_tb_outcome.svh``.
Slip commit test                     ``top-lock-slip`` finds its slip in a first lockstep run and
                                     relies on the second run repeating the stimulus up to the
                                     slip. It runs on ``conv`` at 8 lanes only.
Double-precision model               ``dv/py/zr_float.py`` has no timing loop and no DC loop and
                                     samples at a fixed phase, so it is used only on channels
                                     without clock offset or DC.
Locked-bank check                    The check that no ``csr_*`` setting changes while the shadow
                                     bank is locked leaves out ``csr_amp_*``, ``csr_rung_beats``
                                     and ``csr_upd_start``, whose effect the unit and lockstep
                                     tests compare.
Mixed-setting test                   For the Gram-Schmidt and timing loop settings ``top-fe-mixed``
                                     checks only the symbols before ``S``, because a run with the
                                     new setting from the start has another loop state. It does not
                                     capture symbol ``S - 13``, which the filter look-ahead
                                     reaches.
Dual-path checks                     ``top-fe-mixed-wide`` and ``top-fe-mixed-cut`` compare
                                     ``win_*`` between RTL passes, not with the windows of the
                                     model, and no cut falls in the cycle in which the commit
                                     completes. The unit benches feed zr_tr and zr_win from their
                                     chapters, not from the unit before, and only
                                     ``fe-mixed-model`` runs at 52 lanes, on the model alone.
Review tests                         ``top-review-slip`` runs at 8 lanes only, so the symbols after
                                     ``S`` that a 52-lane beat keeps on the old ``SLIP_THR`` are
                                     not exercised. The singularity sweep places the preload at
                                     lane 3 of its beat only.
Formal harness of zr_csr             ``zr_csr_fv.sv`` leaves the monitor inputs of zr_csr
                                     unconnected, so the proofs do not cover ``reacq`` from loss of
                                     signal.
Singular start                       ``sing`` and ``sing-cd`` start singular only because CMA
                                     starts from the centre spikes on a 60-degree rotation with the
                                     seeds of the channel set. The tests check it before the reinit
                                     and fail if a change of seed, step or ladder loses it.
Restart of the lock states           The zr_mon chapter does not give the cycle in which a restart
                                     beat clears a lock state. The model clears it at the block
                                     stage, and the RTL matched in ``top-lock-los-long`` and
                                     ``top-apb-mon``.
High words of the counters           No simulation reaches 2^32 counts. ``csr-regs`` forces
                                     ``CNT_LOS`` across the carry, and the top-level tests check
                                     the high words only at 0.
Loss of signal after a reinit        No test lets a loss of signal follow a reinit within the loop
                                     latency.
==================================== ==============================================================

Implementation
--------------

==================================== ==============================================================
Issue                                Detail
==================================== ==============================================================
Timing not closed                    At 4 lanes before placement every unit meets 2,080 ps, but
                                     zr_fe, zr_tr, zr_err (194.8 ps, from ``upd_reinit_done``) and
                                     zr_cpr keep less than the floor of 208 ps, and the 52-lane
                                     unwrap tile of zr_cpr keeps 4.2 ps (doc/timing.rst). zr_csr,
                                     zr_fe, zr_tr, zr_foe, zr_dmap and zr_mon were timed on earlier
                                     RTL, and no layout was run.
Full-size synthesis incomplete       ``make synth`` gave no complete table, so the 52-lane block
                                     has no cell count, and zr_win, zr_fe, zr_tr, zr_err, zr_foe,
                                     zr_cpr and zr_mon were not timed at 52 lanes. The runs hit the
                                     60-minute limit or the memory of the shared machine, or were
                                     not started.
Window selection of zr_mimo          With the reference table zr_mimo misses 2,080 ps by 86.5 ps at
                                     4 lanes at its 4,032 sample inputs (``make sta-mimo-select``),
                                     because each lane decodes its select from ``win_sb`` in front
                                     of the first tile stage (137.6 ps of slack with the product
                                     table). Deciding the selection in zr_win, before its output
                                     register, would take it off this path.
Window selection of zr_upd           The 2-to-1 sample selection of zr_upd_slice, decoded from
                                     ``err_sb``, is not timed.
Input copies in zr_upd               Every coefficient keeps its own copy of the update-lane inputs
                                     (1,060 flip-flops each at 8 lanes, ``make sta-upd``) through a
                                     ``keep`` attribute, which ``make syn-upd-keep`` checks but a
                                     later flow step could drop. The fan-out from the ports to the
                                     copies is not timed.
Timing abstracts                     A parent is timed against the worst bit of each tile port and
                                     one timed variant of each tile, and ABC leaves the nets into
                                     the black boxes unbuffered.
Mapping noise                        ABC downsizes every path up to the longest one in a unit, so
                                     positive slack moves between runs of the same logic (426.4 and
                                     185.4 ps for the sum of the Y reinit engine, ``make
                                     sta-upd-reinit``). The flow cannot be asked for a 15 % margin.
Cost of the dual path                At 4 lanes the dual path of sample-domain commits grew zr_fe
                                     from 339,180 to 1,502,590 cells and zr_tr from 224,836 to
                                     884,215, including 16,858 flip-flops of per-slot setting
                                     copies that keep the unplaced flow from seeing one setting net
                                     across every slot. A placed design with buffered setting nets
                                     would not need the copies.
Lane windows of zr_win               zr_win registers a window of 21 samples per lane and
                                     component, about 52,000 flip-flops at 52 lanes, so that
                                     zr_mimo has no selection in front of its multipliers.
Window delay in zr_upd               The 8-cycle window delay of the update lanes is about 49,000
                                     flip-flops at 52 lanes, where a RAM macro behind a wrapper
                                     would be smaller.
Size of the phase search             zr_cpr scores every symbol against 32 test phases, 31,588
                                     cells per scored symbol (``make sta-cpr-metric``), about 3.3
                                     million cells at 52 lanes.
Model size of zr_mimo                The Verilator model of zr_mimo at 8 lanes is 50 MB of C++ and
                                     takes minutes to compile at -O0, and the 52-lane lint with the
                                     reference table took 18 minutes and 3.9 GB (``make
                                     lint-mimo``).
zr_win at 4 lanes                    One window element passes from ``tr_*`` to ``win_*`` without a
                                     register at 4 lanes, so 4 lanes is a test configuration and
                                     ``make pnr`` must use 8 lanes or more.
Size of zr_csr.v                     zr_csr.v passes 600 lines, most of them port declarations. The
                                     monitor registers are in zr_csr_mon.v.
Synthesis tiles of one table         ``SYN_TAPS`` selects the table of a run, and only the widest
                                     tap of zr_upd and a model of the zr_mimo lane tiles were
                                     timed.
Checkpoint without the score code    The fingerprint of ``dv/ga/ga_state.json`` does not cover
                                     ``dv/py/ga_eval.py``, so ``--resume`` does not refuse a
                                     changed score.
==================================== ==============================================================
