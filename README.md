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

| Unit | Function |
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

By default the block is built with the product tap table from the genetic
search (`zr_taps_prod.vh`). `ZR_CFG_TAPS_REF` selects the reference table
(Q0.15 on every tap), and `ZR_CFG_TAPS_TEST` a non-uniform table for the
tests.

## Measured results

The accuracy figures come from the bit-accurate C model at 52 lanes, which
the RTL matches in lockstep (doc/results.rst).

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Target 1, average output SNR loss of the product tap table against the reference formats | at most 0.4 dB | 0.21 dB, met | `make measure-target1 TARGET1_ARGS="--set DMAP_CTRL=0x20"` |
| Target 2, feedback latency at 8 lanes | at most 16 cycles | 15 cycles, met | `make test-top-latency` |
| Target 3, convergence from cold start and after a QPSK-to-16QAM commit | at most 262,144 symbols | 138,240 symbols from cold start and 126,976 after the commit, met against the second-half level, which the product table lets fall from about 16.7 dB to 16.08 dB on `conv` | `make measure-conv` |
| Target 4, decided-symbol BER against the Gray 16QAM curve on AWGN | at most 0.3 dB | 0.89, 0.61, 0.60, 0.66 and 0.52 dB from 10 to 18 dB at the reset settings with the product table, missed at every point | `make measure-ber` |
| Lockstep of the RTL with the C model, 8 lanes | bit-exact | bit-exact in every compared cycle of every top-level scenario | `make test-top-*` |
| Lockstep at 52 lanes, cold start on `conv`, product table | bit-exact, output floor 16.5 dB | bit-exact for 4,287 cycles, 16.55 dB (X) and 16.46 dB (Y), Y under the floor, run before the timing gear and the other changes of this release | `make lockstep-52` |
| Formal proofs: tap snapshot, commit atomicity, host port refusals, FEC port order and continuity | proved | proved by k-induction at 4 lanes (commit also at 8) | `make test-formal-*` |
| Line and branch coverage of the RTL by the top-level tests | 90 % | 85.2 % and 85.0 %, missed in zr_fe and zr_mimo | `make coverage` |
| Static timing, 4 lanes, ASAP7 slow corner, before placement | 2,080 ps with a floor of 208 ps | every unit meets 2,080 ps, zr_fe, zr_tr and zr_err keep less than 208 ps | `make sta-<unit>` |
| Synthesis at 52 lanes | complete table | incomplete, no cell count for the block | `make synth` |
| Tap search of 500 generations | 500 generations | product table from 3 generations (956 fractional bits against 1,260), full search restarted on the arithmetic of this release, at generation 31 of 500, not finished | `make ga` |

Target 4 is missed at every AWGN point. Also missed in this release: the
52-lane lockstep output floor, the jitter limit of 0.03 dB of output SNR at
10 dB, the 5 MHz zr_foe residual on two skew channels at 8 lanes, the 208 ps
floor of three units, the output floor of `top-lock-los` and
`top-lock-los-long`, line and branch coverage of 90 % (85.2 % and 85.0 %),
the full tap search, the layout of every unit, and the CI run time of 30
minutes on 8 cores (2,175 s with other runs beside it). doc/known_issues.rst
gives the reasons.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, numbering, formats, commits, reset and the register map |
| doc/units/*.rst | Bit-exact arithmetic and timing of each unit, the reference model and the tap search |
| doc/timing.rst | Synthesis, static timing and layout |
| doc/formal.rst | Formal proofs |
| doc/test_plan.rst | Tests and planned cases |
| doc/mutants.rst | Planted faults and the tests that catch them |
| doc/design_review.rst | Findings of the design reviews and their fixes |
| doc/results.rst | Accuracy and convergence measurements |
| doc/known_issues.rst | Open points of this release |
| sw/zr_regs.h | C register header |

## Build and test

You run the tests with

```
make test
```

It runs Verilator and Verible lint at 4, 8 and 52 lanes, slang elaboration
with every tap table, the unit tests, the formal proofs, the mutant rows,
the smoke tests of the measurements and of the tap search, and the top-level
tests at 8 lanes. It closes with a line `N passed, N failed`. `.ci/run`
installs the Python packages and calls it. The tests listed in
`dv/known_issues.txt` are reported but do not fail the run. A single test runs as `make test-NAME`.

The tools are Verilator 5.052, slang, Verible, gcc, GNU make, Python 3 with
NumPy and SciPy, and SymbiYosys with Yosys and Yices.

These targets run outside `make test`:

| Target | Runs |
|---|---|
| `make syn-all`, `make sta-<unit>` | Synthesis and static timing of the units at 4 lanes |
| `make synth` | Synthesis at 52 lanes |
| `make measure-*` | Accuracy, convergence and carrier measurements on the model |
| `make lockstep-52`, `make lockstep-52-ref` | 52-lane lockstep with the product and the reference table |
| `make ga` | Genetic search of the tap widths (its smoke test runs in `make test`) |
| `make mutants-all` | The mutant rows, including the four left out of `make test` (doc/mutants.rst) |
| `make pnr` | Layout of the units and tiles on ASAP7 (doc/timing.rst, Layout) |

## Layout

`make pnr` places and routes the units on ASAP7 with the OpenROAD flow
scripts, outside `make test`, from one configuration (`syn/pnr/config.mk`)
and one constraint file (`syn/pnr/constraints.sdc`). Each run stays under
about 40,000 cells. A unit that fits is laid out whole, and a larger unit is
represented by its repeated tiles. doc/timing.rst describes the flow, the
constraints, the pass rule and the reset check.

| Run | Laid out | Left out | Make target | Result |
|---|---|---|---|---|
| csr | zr_csr whole, 4 lanes | nothing | `make pnr-csr` | pass: 10,920 cells, 1484.5 um2, setup 389.2 ps (WC) and 932.1 ps (BC), hold 41.3 ps (WC) and 14.7 ps (BC), 0 DRC; reset check of the routed netlist passes (`make pnr-reset-csr`) |
| win | zr_win whole, 8 lanes (every output registered) | nothing | `make pnr-win` | not run (stopped in synthesis) |
| dmap | zr_dmap whole, 4 lanes | nothing | `make pnr-dmap` | not run |
| upd-coef | zr_upd_coef, one tap of a coefficient slice (widest tap of the reference table), 4 lanes | the other taps, window delay, alternate-window selection, update-lane gather and Y reinit of zr_upd | `make pnr-upd-coef` | pass: 25,396 cells, 3027.5 um2, setup 278.7 ps (WC) and 1246.2 ps (BC), hold 69.1 ps (WC) and 33.5 ps (BC), 0 DRC; reset check of the routed netlist passes (`make pnr-reset-upd-coef`) |
| cpr-metric | zr_cpr_metric, one scored symbol | the other symbols, search, unwrap, derotation and data delay of zr_cpr | `make pnr-cpr-metric` | not run |
| fe-smp | zr_fe_dual_smp, one sample slot of the dual path | the zr_fe main path, the other slots and the rest of the dual path | `make pnr-fe-smp` | pass: 1,644 cells, 195.6 um2, setup 899.0 ps (WC) and 1383.8 ps (BC), hold 5.3 ps (WC) and 9.5 ps (BC), 0 DRC |
| fe-tap | zr_fe_dual_tap, one skew-filter slot | as fe-smp | `make pnr-fe-tap` | pass: 6,001 cells, 744.4 um2, setup 498.2 ps (WC) and 1135.9 ps (BC), hold 23.1 ps (WC) and 11.9 ps (BC), 0 DRC |
| fe-gs | zr_fe_dual_gs, one Gram-Schmidt slot | as fe-smp | `make pnr-fe-gs` | pass: 4,389 cells, 531.0 um2, setup 539.3 ps (WC) and 1137.7 ps (BC), hold 6.9 ps (WC) and 13.2 ps (BC), 0 DRC |
| tr-slot | zr_tr_dual_slot, one interpolator slot of the dual path | the Farrow filters, detector, coefficients, loop and other slots of zr_tr | `make pnr-tr-slot` | pass: 6,734 cells, 827.0 um2, setup 506.7 ps (WC) and 1146.5 ps (BC), hold 20.5 ps (WC) and 11.4 ps (BC), 0 DRC |
| tr-farrow | zr_tr_farrow, the Farrow filter of one sample component, 4 lanes | the other three filters and the rest of zr_tr | `make pnr-tr-farrow` | not finished |
| (none) | zr_mimo, zr_err, zr_mon, zr_foe, zr_cpr search | over the budget with the tiles defined so far (doc/timing.rst) | | not laid out |

The whole block, the rest of each tiled unit with its tiles as black boxes,
and the top-level smoke test with routed netlists in place of the RTL were
not laid out or run.
