# Elbeuf-TIADC

Background calibration engine for a four-way time-interleaved 12-bit,
1.28 GS/s converter, in SystemVerilog for IHP SG13G2. It takes 16 samples per
converter clock, corrects offset and gain per sub-converter (and sampling skew
in the GOS variant), learns the coefficients from live traffic with sign-sign
LMS loops gated by a health monitor, and delivers framed 256-bit AXI4-Stream
beats with APB4 control. Coefficients, configuration and all control state
are triplicated, and the stored words are scrubbed.

```
                     adc_clk (80 MHz)                                  |  sys_clk (96 MHz)
                                                                       |
 adc_sample ──► ingress ──► gain/offset ──► skew (GOS) ──┬──► FIFO write ══► 64 x 256 RAM ══► FIFO read ──► AXI4-Stream
                   │                                     │         ▲   |                          │
                   ▼                                     ▼         │   |                          └──► status, alarm_irq
            health monitor ──── gate ────────────► LMS estimator   │   |
                                                         │ steps   │   |
 adc_frame_sync ────────────────────────────────────────────► frame aligner
                                                         ▼             |
           scrubber ◄──► TMR store ◄──────────── register bridge ◄═════╪═══ APB4 slave, alarms ◄──── APB4
                                                 status mailbox ═══════╪══► alarms, status
```

## Features

- Offset and gain correction on 16 lanes: 12 x 16 product, rounding and
  saturation to 12.4, pipelined for 80 MHz.
- GOS only: skew correction with a 27-tap antisymmetric differentiator whose
  taps have at most three signed powers of two, across beat boundaries.
- LMS estimator: per-beat decisions for offset and gain (sign votes) and
  skew (sums of gap magnitudes), 256-beat votes, one step per window in steps
  of 2^-12 to 2^-20, clamps, runaway detection with snapshot restore, lock by
  alternation or by a balance block, gears on a dwell schedule after lock, a
  long change block that drops a gear when the mismatch moves, and common
  centring of the gain and skew sets with a dead band.
- Health monitor: offset-free level, over-range rate with a leaky counter,
  fs/4 tone, stuck bits and missing codes, a loop gate with hold-off, and an
  alarm for each condition.
- Scrubber: every stored word's three copies are compared one word per
  cycle, two-to-one disagreements are rewritten and counted, and three-way
  disagreements are recovered from the snapshot or the reset value with an
  alarm.
- Frame alignment with a coarse anchor and lock after four agreeing pulses,
  blocks of 1 to 32 beats aligned to the frame, whole-block drops on overflow.
- 64 x 256 clock-crossing FIFO with Gray pointers in TMR, release at a fill
  level of 16, two-entry output buffer, and a reset handshake so that each
  domain can be reset alone.
- APB4 registers with wait states for converter-side words, byte strobes,
  range checks, sticky alarms with a mask, and a 32-bit status word.
- Every control register in three copies, each with its own reset
  synchronizer.

The known issues, including the missed spur target, are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design, one module per file, file lists `elb_tiadc_gos.f` and `elb_tiadc_go.f`, bound checkers in `rtl/checkers/` |
| `dv/` | testbench, reference, loop and monitor models, tests and test lists, Python models, mutant table |
| `doc/` | specification (`interface.rst`), design notes, design review, verification plan, known issues |
| `syn/` | timing constraints, synthesis and layout settings |
| `sw/` | C register header |
| `tools/` | everything specific to the synthesis, layout, simulation and equivalence tools, with their versions |

## Use

The test command is `make ci`, which runs `make lint`, `make elab`, `make
test`, `make coverage` (line and branch coverage of the RTL and the
verification plan's cover points, from the Verilator runs of `make test`),
`make mutants` and `make formal`, and prints the wall time of each step.
Outside CI, `make synth` synthesizes both variants, `make converge` runs the
convergence tests of the class testbench in Verilator, `make spurs` and `make
reconverge` run the real top level in a lean C++ harness for 2^28 samples or
more (the spur figure, and the re-convergence after a step change of the
mismatch), `make loop-model` runs the NumPy loop model, `make mutant-proofs` proves the
mutant rows that no test can kill equivalent, `make pnr` lays the variants
out, `make equiv` proves the netlists equal to the RTL, and `make gls` runs a
test on the synthesized netlist.
`tools/README.rst` names the tool behind each step.

## Measured results

| Result | GOS | GO | Measured by |
|---|---|---|---|
| Input-to-FIFO latency (converter cycles), specification limit 14 | 12 | 7 | `make test` (`dp_latency`) |
| Largest correction error against the floating-point model (limit 1 LSB) | 0.24 LSB | 0.05 LSB | `make test` (`dp_float`) |
| First lock of every loop type at the top level, worst mismatch corners (limit 2^21 = 2,097,152 samples), 2 GOS seeds, 1 GO seed | offset 625,376, gain 1,151,456, skew 987,056 | offset 592,496, gain 1,118,576 | `make spurs` |
| First lock in the loop model, worst of 8 seeds | offset 616,336, gain 1,433,440, skew 1,262,576 | offset 591,184, gain 1,303,088 | `make loop-model` |
| Interleaving spurs after 2^28 samples at the top level, image and offset, per seed (target -66 dBc in GOS, missed) | seed 1: -62.1 and -64.7 dBc, seed 2: -64.4 and -70.4 dBc | seed 1: -68.7 and -78.8 dBc | `make spurs` |
| Interleaving spurs after 2^28 samples in the loop model, worst and median of 8 seeds (target -66 dBc in GOS, missed) | image -59.4 and -64.8 dBc, offset -69.1 and -71.6 dBc | image -65.4 and -70.4 dBc, offset -75.6 and -78.8 dBc | `make loop-model` |
| Error after 2^28 samples in the loop model, median and worst of 8 seeds | gain 140 and 553 ppm, skew 73 and 466 ppm of Ts, offset 0.03 and 0.14 LSB | gain 126 and 716 ppm, offset 0.02 and 0.07 LSB | `make loop-model` |
| Re-convergence after +0.5% gain and +0.3% Ts skew on sub-converter 2 at 2^27 samples, back within twice the settled residual | gain 110.7 and 157.6 ms, skew 8.8 and 24.5 ms (2 seeds) | gain not back after 2^29 samples (1 seed) | `make reconverge RECONVERGE_SAMPLES=2^29` |
| Worst time from an upset to a store word's copies agreeing (limit 256 cycles) | 37 cycles, 108 upsets | 37 cycles, 84 upsets | `make test` (`scrub_single`) |

The loop model and the top level measure the spurs in the same way, on one
16,384-point record of the frozen loops: with no mismatch at all, the worst
image bin of such a record already reads -69.5 to -71.7 dBc from noise and
quantization. The spur target is missed after two attempts, the first
release's balance-block gears (-53 dBc) and the dwell schedule of this one.
The design notes give the model's figures per gear and what limits them.

Robustness, each case for 2^20 samples with the loops running from a
converged set (`make test`, tests `robust_*`): the most estimator writes to
any one coefficient (limit 4 steps) and the cycles from the start of the
condition to `alarm_irq` (limit 4,096).

| Case | GOS writes | GOS alarm | GO writes | GO alarm |
|---|---|---|---|---|
| input removed | 1 | 106 | 0 | 72 |
| input removed, offsets of ±48 LSB | 1 | 89 | 0 | 70 |
| over-range on 1 beat in 15 | 0 | 66 | 1 | 67 |
| over-range at random, 1 beat in 12 | 0 | 46 | 1 | 98 |
| over-range in bursts of 100 beats every 1,500 | 0 | 50 | 0 | 22 |
| lone tone at fs/4 | 0 | 40 | 0 | 36 |
| clipping bursts | 0 | 67 | 0 | 17 |

Synthesis and layout at the slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C)
corners, on the RTL of this release (`make synth`, `make pnr`, whole blocks
at full size with the eight SRAM macros, one config and SDC):

| Result | GOS | GO | Measured by |
|---|---|---|---|
| Cells, area after synthesis (with the macros) | 197,492, 3.09 mm² | 77,445, 1.56 mm² | `make synth` |
| Triplicated registers kept as three copies | 228 (7,743 flops) | 206 (6,231 flops) | `make synth` |
| Worst setup slack before layout, slow corner, `adc_clk` 80 MHz / `sys_clk` 96 MHz | -0.09 ns (missed) / +0.77 ns | -0.09 ns (missed) / +1.00 ns | `make synth` |
| Worst setup / hold slack after layout, slow corner, `adc_clk` | +3.62 / +0.21 ns | +4.23 / +0.27 ns | `make pnr` |
| Worst setup / hold slack after layout, slow corner, `sys_clk` | +1.79 / +0.40 ns | +2.48 / +0.32 ns | `make pnr` |
| Worst setup / hold slack after layout, fast corner, `adc_clk` | +8.60 / +0.13 ns | +8.67 / +0.16 ns | `make pnr` |
| Worst setup / hold slack after layout, fast corner, `sys_clk` | +3.18 / +0.20 ns | +3.47 / +0.20 ns | `make pnr` |
| Router DRC violations, unrouted nets, utilization | 0, 0, 43.6% | 0, 0, 40.1% | `make pnr` |
| Synthesized netlist equal to the RTL | proved | proved | `make equiv` |
| Routed netlist equal to the RTL | not run | proved | `make equiv EQ_NETLIST=routed` |
| One top-level test on the synthesized netlist from X, control outputs known from reset on | pass | pass | `make gls` |

The setup misses before layout are on the path from the coefficient state
machines of the estimator into its step sequencer. The layout meets both
clocks at both corners with margin.

Every test line in `dv/tests/*.list` (218 runs over both variants) passes in
the simulator, and again in Verilator from a random initial state, where the
estimator's vote and step checkers are left out (see the known issues)
(`make test`). Lint and the elaboration check are clean for both variants
(`make lint`, `make elab`).

| Check | Result | Measured by |
|---|---|---|
| Line and branch coverage of the RTL in Verilator (limit 90%) | lines 90.5%, branches 95.3% over both variants (GOS 91.5% and 96.0%, GO 89.4% and 94.4%) | `make coverage` |
| Cover points of the verification plan | 59 of 60 hit; `c_skew_lock_loss` was added to since by a line of `lms_apb_restart` per loop type (see the known issues) | `make coverage` |
| SymbiYosys proofs, each with its kind and depth in `doc/verification.rst` | 12 of 12 pass: the TMR vote, the store port, the scrubber and the step engine complete (k-induction), the FIFO and the bridge bounded (28 to 36 and 20 to 30 steps), and four cover runs | `make formal` |
| Mutant table, 48 deliberate one-line faults | 42 killed by their tests, 3 proved equivalent by eqy (M036, M046, M053), M055 not yet proved, 2 waived with their reasons (M020, M042) | `make mutants`, `make mutant-proofs` |
