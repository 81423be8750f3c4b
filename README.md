# Zaratite-DSP

Zaratite-DSP is the receive DSP of a 200G coherent PON ONU. It takes four
8-bit ADC lanes of a DP-16QAM signal at 25 GBd and two samples per symbol, and
hands 52 symbols per polarization to the FEC decoder in every 480.77 MHz cycle,
each with four hard bits and four 6-bit LLRs. The RTL is Verilog-2005. The
lane count is a build option (`ZR_CFG_LANES`, 52 in the product, 4 and 8 in
everyday tests).

```
 ADC XI/XQ/YI/YQ
       |
    zr_fe --> zr_tr --> zr_win --> zr_mimo --> zr_foe --> zr_cpr --> zr_dmap --> FEC port
    DC, gain,  |  ^                 |   ^                     |          ^ LLR scale
    skew, GS   v  |                 v   | taps                v          |
   synthesizer phase word        zr_err -> zr_upd <-- Y reinit -- zr_mon: SNR, lock,
                                                                  loss of signal
   zr_csr: APB4 host port, shadow bank, commit sequencer, counters, irq
```

## Features

| Unit | What it does in this release |
|---|---|
| zr_fe | Conversion to Q2.9, adaptive DC removal per lane, lane gains with saturation count, fractional IQ skew per polarization, adaptive Gram-Schmidt orthogonalization, per-beat input power, a 32-sample dual path under the new settings around a sample-domain commit |
| zr_tr | Cubic Farrow interpolator, Gardner detector, PI loop, 8-bit coarse phase word with strobe and a rate lead, fine phase with saturation count |
| zr_win | Overlapped window of 2L + 19 samples per component, and an alternate window for the symbols S to S + 12 of a sample-domain commit |
| zr_mimo | 2x2 T/2-spaced 21-tap complex FIR per lane, multipliers only as wide as each tap's stored width, one pipelined carry-save tree per output component, two tap distribution stages with the per-lane preload hold |
| zr_err | CMA and three-radius RDE error on up to eight update lanes, QPSK and 16QAM radius sets, mode ladder, blind amplitude loop per output, step-ladder rungs |
| zr_upd | Tap register with per-tap widths, gradient sum over m of 1, 2, 4 or 8 slots, step 2^-k from a step ladder, symmetric rounding, saturation count, leakage, freeze, preload, snapshot, 5-bit tap epoch, Y reinit from the X filters through a serial reciprocal |
| zr_foe | Fourth-power frequency estimator over every neighbouring lane pair without the middle 16QAM ring (plus or minus 2 GHz), wrapped smoothing with a gear shift after restart, CORDIC, NCO and derotation |
| zr_cpr | Blind phase search with 32 test phases over a window of 100 symbols that spans beats, every symbol scored, unwrap, cycle slips counted against a slow reference |
| zr_dmap | Gray-mapped hard decisions and max-log LLRs for 16QAM and QPSK, FEC port |
| zr_mon | Per-polarization error power and SNR against the decisions with a serial reciprocal, LLR scale for zr_dmap from the SNR (LLR_SCALE as override), equalizer, carrier and timing lock with hysteresis, loss of signal with two thresholds that holds the loops in reacquisition, polarization-singularity request with hold-off, 64-bit event counters |
| zr_csr | APB4 slave with PSLVERR, shadow bank, commit at any symbol index, cancel, interrupt, counters, 84-word tap window |

The block is built with the table from the genetic search
(`zr_taps_prod.vh`) by default. It comes from a search stopped after 3 of its
500 generations and meets the SNR target. `ZR_CFG_TAPS_REF` selects the
reference tap table (Q0.15 everywhere), and a non-uniform test table
(`ZR_CFG_TAPS_TEST`) is included for the tests.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, numbering, formats, commits, reset and the register map |
| doc/units/*.rst | Bit-exact arithmetic and timing of each unit, and the reference model |
| doc/design_review.rst | Findings of the plan reviews, their fixes and the tests that cover them |
| doc/timing.rst | Synthesis and static timing of the units at a reduced lane count |
| doc/formal.rst | Formal proofs |
| doc/test_plan.rst | Tests and planned cases |
| doc/known_issues.rst | Open points of this release |
| doc/results.rst | Accuracy and convergence measurements |
| sw/zr_regs.h | C register header |

## Build and test

The test command is

```
make test
```

It runs Verilator and Verible lint at 4, 8 and 52 lanes, slang elaboration
with every tap table, the unit tests, and the top-level tests at 8 lanes, and
closes with a line `N passed, N failed`. `.ci/run` installs the Python
packages and calls it. Tests listed in `dv/known_issues.txt` are reported but
do not fail the run. A single test runs as `make test-NAME`.

The tools are Verilator 5.052, slang, Verible, gcc, GNU make and Python 3 with
NumPy and SciPy, and SymbiYosys with Yosys and Yices for the formal proofs,
which run inside `make test`. Synthesis and static timing (`make syn-all`),
the measurements (`make measure-*`) and the 52-lane lockstep
(`make lockstep-52`, `make lockstep-52-ref`) are separate targets outside `make test`.
The genetic search of the tap widths (`make ga`, doc/units/tap_search.rst)
runs outside `make test` too, and only its smoke test runs inside.

## Measured results

| Figure | Value | Make target |
|---|---|---|
| Feedback latency, sample at the zr_mimo input to the first beat filtered with its update, 8 lanes (target at most 16 cycles) | 15 cycles | `make test-top-latency` |
| Lockstep of the RTL against the C model, 8 lanes, every top-level scenario | bit-exact in every compared cycle | `make test-top-*` |
| Lockstep at 52 lanes, cold start on the convergence channel (outside `make test`) | bit-exact for 4,287 cycles; 16.55 dB (X) and 16.46 dB (Y) at the FEC port with the product table, Y under the floor of 16.5 dB; 16.71 dB and 16.69 dB with the reference table | `make lockstep-52`, `make lockstep-52-ref` |
| Convergence of the output SNR from cold start and after a QPSK-to-16QAM commit, 52-lane model (target 262,144 symbols) | 226,304 symbols from cold start, met (equalizer SNR 227,328); 135,168 after the commit, met | `make measure-conv MEASURE_CONV_SETS="DMAP_CTRL=0x20"` (doc/results.rst) |
| Decided-symbol BER on AWGN, gap to the Gray 16QAM curve, 52-lane model (target 0.3 dB) | 0.79, 0.56, 0.46, 0.42 and 0.44 dB from 10 to 18 dB, missed at every point, no quadrant change at 12 dB and above | `make measure-ber` (doc/results.rst) |
| Target 1, average output SNR loss of the searched tap table against the reference formats over the five AWGN points, 52 lanes (target at most 0.4 dB) | 0.21 dB, met (equalizer SNR loss 0.20 dB) | `make measure-target1 TARGET1_ARGS="--set DMAP_CTRL=0x20"` |
| Tap-width cost of the searched table against the reference table (1,260 fractional bits, 1,344 stored bits per part) | 956 fractional bits, 804 stored bits per part | `make ga`, stopped after 3 of 500 generations |
| Full tap-width search of 500 generations, best table so far (not finished) | 790 fractional bits after 29 of 500 generations, average AWGN loss 0.327 dB in the sampled score | `make ga`, checkpoint `dv/ga/ga_state.json` |
| Rank agreement of the tap-search score with the target 1 runs, 12 tables from 777 to 1,172 bits | Spearman 1.000 on equalizer and output SNR loss, largest equalizer loss error 0.002 dB on the tables under 1 dB | `make measure-ga-rank` |
| Equalizer output amplitude against nominal, 10 to 18 dB, 52-lane model | within 0.12 % | `make measure-amp` |
| Carrier recovery on six channels (AWGN, convergence, plus and minus 2 GHz, fast rotation), 52-lane model | 15.6 dB on `awgn-16`, 17.2 to 17.6 dB on the others, no quadrant change or slip in the second half | `make measure-cpr MEASURE_LANES=52 MEASURE_SET="DMAP_CTRL=0x20"` |
| Output SNR after a cold start, 8 lanes, convergence channel (18 dB, floor 16.5 dB), product table | 16.61 dB (X), 16.65 dB (Y), no quadrant change | `make test-top-lock-cold` |
| Output SNR with 1.5 dB and 10 degrees of IQ imbalance, 8 lanes, Gram-Schmidt stage on (off) | 16.07 dB (10.79 dB) | `make test-top-fe-iq` |
| Output SNR with 0.4 sample of IQ skew, 8 lanes, skew filter on (off) | 15.57 dB (4.54 dB) and 15.55 dB (9.17 dB) | `make test-top-fe-skew-p`, `make test-top-fe-skew-m` |
| Loss of signal of 6,144 beats, tap register at the start set throughout, 8 lanes | held in every cycle, and the output came back within 0.5 dB of its level before the loss | `make test-top-lock-los-long` |
| Polarization singularity from the centre-spike start, Y reinit, 8 lanes | detected, both outputs on distinct polarizations above 14 dB | `make test-top-lock-sing` |
| Mutants of the unit RTL caught by the unit tests, at the draw | first draw: 28 of 30 killed, one equivalent, one waived, 21 rows still apply; second draw (zr_mon, Y reinit, zr_err, zr_cpr, zr_foe): 20 of 20 killed, three of them after new checks; third draw (zr_upd, zr_win, the dual-path files of zr_fe and zr_tr): 8 of 10 killed, two equivalent, and row 52 is now killed by fe-dual-l4 instead of fe-l4; 44 rows run in `make test` (doc/mutants.rst) | `make mutants-all` |
| Run time of `make test` on 2 cores (limit 60 minutes) | 3,977 s, missed, with synthesis running on the other six cores of the machine (doc/known_issues.rst) | `.ci/run` under `taskset -c 0,1` |
| Commit atomicity of zr_csr and snapshot coherence of zr_upd, 4 and 8 lanes | proved by k-induction | `make test-formal-csr-commit`, `make test-formal-upd-snap` |
| Worst setup slack at 2,080 ps, ASAP7 slow corner, before placement, 4 lanes | met by zr_csr, zr_fe (143.7 ps) and zr_tr (124.7 ps) with the dual path, zr_win (453.7 ps), zr_err (51.8 ps), zr_foe (318.6 ps), zr_dmap, zr_mon, the zr_mimo tile (510.9 and 568.8 ps with the product table, 306.9 ps with the reference table), the zr_upd tile (538.8 ps), the Y reinit engine and the zr_cpr search (662.1 ps); zr_mimo with its alternate-window selection meets with the product table (114.3 ps) and misses with the reference table (-86.5 ps); the whole zr_cpr has no figure from its make target, which stopped at its 60-minute limit (211.4 ps on a netlist combined by hand) | `make sta-<unit>` (doc/timing.rst) |

The accuracy targets are measured on the C model and beside it on the
double-precision model (doc/results.rst). In this release the convergence
target is met from cold start and after the format commit, the BER target
is missed at every AWGN point by 0.12 to 0.49 dB, and the product tap table
meets the SNR target with a loss of 0.21 dB. The BER, convergence, amplitude
and carrier figures were measured with the reference table. doc/known_issues.rst lists these and every other open point.
