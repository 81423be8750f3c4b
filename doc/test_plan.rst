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
tr-l4, tr-l8       Acquisition, 100 ppm over ten word wraps, a long strobe
                   interval, the longest delay, a gain commit, reacquisition
win-l4, win-l8     Window contents and valid gaps
mimo-*             FIR arithmetic with both tap tables, saturation, rounding
                   ties, distribution timing, the per-lane preload hold
err-l4/l8/l52      Update-slot mapping, radius select, rounding, the ladder,
                   a format commit per lane
upd-*              Every ``m`` and ``k``, freeze, leakage, symmetric rounding
                   ties, the 1-bit edge tap saturating, host writes, snapshot,
                   epochs, preload and reacquisition, ``m`` commits in flight
foe-*              CORDIC over the full range, NCO continuity, acquisition
cpr-l4, cpr-l8     Every test phase, unwrap, slip count and index, a format
                   commit on the first symbol of a slip
dmap-*             LLR grid, per-lane format switch, FEC index and valid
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
top-lock-preload    Preload at a mid-beat symbol, checked lane by lane
top-lock-mkf        ``m``, ``k`` and freeze commits during fast rotation
top-lock-reacq      Reacquisition followed within four beats by a preload
top-lock-snap       Snapshot reads while the taps move
top-lock-foe-*      Frequency offsets of 0 and plus or minus 2 GHz
top-lock-ppm        100 ppm sampling offset over many word wraps
top-lock-ppm-ivl    The same with a strobe interval of 64 cycles
top-lock-phase      Acquisition from a random initial sampling phase, fine
                    phase within 0.1 sample and no saturation after settling
top-lock-trgain     Timing loop gain commit at a mid-beat symbol and back
top-lock-los        Loss of the input for 300 beats, its return and a host
                    reacquisition, output SNR back above 14 dB
=================== =========================================================

Planned cases
-------------

These cases belong to parts that are not built yet, or to known
limitations. They are listed here so that the tests are written with the
parts.

* Loss of signal held for longer than the CMA phase, then light returns: the
  taps stay at the start set and the ladder in CMA until the input power has
  returned, and acquisition then starts from the start set (monitor).
* A Y reinit in progress when a preload commit or a reacquisition arrives:
  the reinit is cancelled and the preload survives (monitor).
* A singularity reinit followed by loss of signal, with the epoch check.
* Both outputs converging onto one polarization with 20 km of dispersion,
  and both reaching steady-state SNR after the reinit (monitor).
* A sample-domain commit: symbols ``S - 10`` to ``S - 1`` computed under the
  old setting only (after the dual-path fix in zr_fe, zr_tr and zr_win).
* A commit landing on the symbol of a cycle slip, at the top level (the
  unit tests ``cpr-l4`` and ``cpr-l8`` cover it inside zr_cpr).
* An ``m`` change during fast polarization rotation at 52 lanes.
* Lockstep at 52 lanes over the convergence target's 262,144 symbols.
