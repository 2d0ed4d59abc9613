# Elbeuf-TIADC

Release 1.0.

Elbeuf-TIADC is a background calibration engine for a four-way
time-interleaved 12-bit, 1.28 GS/s converter, written in SystemVerilog for
IHP SG13G2. It takes 16 samples per converter clock, corrects offset and gain
per sub-converter (and sampling skew in the GOS variant), learns the
coefficients from live traffic with sign-sign LMS loops gated by a health
monitor, and delivers framed 256-bit AXI4-Stream beats with APB4 control.
Coefficients, configuration and all control state are triplicated, and the
stored words are scrubbed. Two variants share one set of ports: GOS
(`elb_tiadc_gos`) corrects gain, offset and skew, and GO (`elb_tiadc_go`)
gain and offset only.

```
                   adc_clk (80 MHz)                       ┆  sys_clk (96 MHz)
                                                          ┆
 adc_sample ──► ingress ──► gain, ──► skew ──┬──► FIFO ═══╪══► 64 x 256 ═══► FIFO ──► AXI4-Stream
 adc_over_range    │        offset    (GOS)  │    write   ┆    RAM           read
 adc_frame_sync    │                         │     ▲      ┆
                   ▼                         ├──► frame   ┆
             health monitor ── gate ──┐      │    aligner ┆
                                      ▼      │            ┆
                               LMS estimator◄┘            ┆
                                │ steps                   ┆
                                ▼                         ┆
             scrubber ◄──► TMR store ◄── register bridge ◄╪═══ APB4 slave, ◄── APB4
                                         status mailbox ══╪══► alarms, status ──► alarm_irq, status
```

## Features

- Offset and gain correction on 16 lanes: 12 x 16 product, rounding and
  saturation to 12.4, pipelined for 80 MHz.
- GOS only: skew correction with a 27-tap antisymmetric differentiator across
  beat boundaries, whose taps have at most three signed powers of two. The
  requirements name 15 taps, which cannot meet the spur target (see the
  known issues).
- LMS estimator: per-beat decisions for offset and gain (sign votes) and
  skew (sums of gap magnitudes), 256-beat votes, one step per window in steps
  of 2^-12 to 2^-20, clamps, runaway detection with snapshot restore, lock by
  alternation or by a balance block, gears on a dwell schedule after lock, a
  long change block that drops a gear when the mismatch moves, and common
  centring of the gain and skew sets with a dead band.
- Health monitor: offset-free level, over-range rate with a leaky counter,
  fs/4 tone, stuck bits and missing codes, a loop gate with hold-off, and an
  alarm for each condition.
- Scrubber: the three copies of every stored word are compared one word per
  cycle, two-to-one disagreements are rewritten and counted, and three-way
  disagreements are recovered from the snapshot or the reset value with an
  alarm.
- Frame alignment with a coarse anchor and lock after four agreeing pulses,
  blocks of 1 to 32 beats aligned to the frame, whole-block drops on overflow.
- 64 x 256 clock-crossing FIFO in eight SRAM macros, Gray pointers in TMR,
  release at a fill level of 16, a two-entry output buffer, and a reset
  handshake so that each domain can be reset alone.
- A break mark on `tuser[1]` for the first block after any gap in the sample
  sequence (after lock, a dropped block or a reset of either domain), so that
  a block counter downstream can tell a gap from a continuous stream.
- Every path between the two clocks timed against one `sys_clk` period.
- APB4 registers with wait states for converter-side words, byte strobes,
  range checks, sticky alarms with a mask, a 32-bit status word, and a C
  register header (`sw/elb_tiadc_regs.h`).
- Every control register in three copies, and each copy with its own reset
  synchronizer.

## Use

The specification is `doc/interface.rst`, with the design notes, the
verification plan, the design review and the known issues beside it in
`doc/`. The RTL and its file lists (`rtl/elb_tiadc_gos.f`,
`rtl/elb_tiadc_go.f`) are in `rtl/`, the testbench, models and test lists in
`dv/`, and the constraints and layout settings in `syn/`.

The test command is `make ci`. It runs the first six targets below and prints
the wall time of each. `tools/README.rst` names the tool behind every step and
gives its version. `make synth`, `make pnr`, `make equiv` and `make gls` need
`PDK_ROOT` set to the folder that holds `ihp-sg13g2`, and `make pnr` also
needs `FLOW_HOME` set to the flow folder of OpenROAD-flow-scripts.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each variant, waivers with reasons in `rtl/lint/` |
| `make elab` | synthesis reads each variant and finds no latch, combinational loop, undriven or multiply driven net |
| `make test` | every line of the test lists in `dv/tests/` but the long runs of `perf.list`, in the simulator from X and again in Verilator from a random initial state |
| `make coverage` | line and branch coverage of the RTL and the cover points of the verification plan, from the Verilator runs |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, each row on a copy of the sources against its test |
| `make mutant-proofs` | proves the mutant rows that no test can kill equivalent |
| `make synth` | synthesis of both variants at full size with the SRAM macros |
| `make pnr` | layout of each variant whole and at full size, from one config (`syn/pnr/`) and one SDC (`syn/elb_tiadc.sdc`) |
| `make equiv` | proves each netlist equal to its RTL (`EQ_NETLIST=routed` for the routed one) |
| `make gls` | one top-level test on each synthesized netlist, started from X |
| `make drc` | sign-off DRC of each routed layout with the kit's KLayout deck, density rules left out (no run has finished yet, see the known issues) |
| `make converge` | the long convergence runs of `dv/tests/perf.list` in the class testbench |
| `make spurs`, `make reconverge` | the real top level in a C++ harness for 2^28 samples or more: the spur figure, and the re-convergence after a step change of the mismatch |
| `make loop-model` | the NumPy loop model on 8 seeds per variant |

## Results

Every target of the specification (its section "Performance targets" and the
invariants), with its measured figure and the run that
measured it. Lock, spurs and re-convergence use the test
multitone of the requirements (16 tones from 0.05 to 0.45 fs at -6 dBFS
composite peak) at the worst mismatch corners (±3% gain, ±48 LSB offset, ±1%
skew).

| Target | GOS | GO | Measured by |
|---|---|---|---|
| With coefficients held, every output sample bit-exact to the reference model | pass | pass | `make test` (scoreboard of every test) |
| A single upset in one TMR copy changes no output sample | pass | pass | `make test` (`upset_*`, `scrub_single`) |
| Coefficients stay inside their clamps | pass | pass | `make test` (`lms_runaway`, `lms_runaway_locked`, step checker) |
| Between lock and loss of lock, whole blocks of L beats with `tuser` and `tlast`, no sample lost or duplicated | pass | pass | `make test` (`stream_*`, `reset_*`), `make formal` (`fifo`) |
| `tuser[1]` on the first block after lock, a dropped block or a reset of either domain, and on no other block | pass | pass | `make test` (`stream_break_*`, the checkers of both FIFO sides), `make formal` (`fifo`) |
| Input-to-FIFO latency at most 14 converter cycles | 12 | 7 | `make test` (`dp_latency`) |
| Correction error within 1 LSB of the floating-point model | 0.24 LSB | 0.05 LSB | `make test` (`dp_float`) |
| Lock of every loop type within 2^21 = 2,097,152 samples, top level, worst of 8 seeds | offset 724,016, gain 1,250,096, skew 987,056 | offset 592,496, gain 1,250,096 | `make spurs SPUR_SEEDS=8` (and `lms_converge` in `make test`) |
| Lock within 2^21 samples, loop model, worst of 8 seeds | offset 616,336, gain 1,433,440, skew 1,262,576 | offset 591,184, gain 1,303,088 | `make loop-model` |
| Interleaving spurs at or below -66 dBc (GOS) on a 16,384-point FFT after 2^28 samples, top level, 8 seeds | **missed**: met on 3 of 8 seeds, image spur worst -60.9 dBc and median -65.1 dBc, offset spur worst -64.7 dBc and median -75.6 dBc | image spur worst -68.7 dBc and median -70.0 dBc, offset spur worst -74.9 dBc and median -77.9 dBc (no target) | `make spurs SPUR_SEEDS=8` |
| The same spur target in the loop model, worst and median of 8 seeds | **missed**: image -59.4 and -64.8 dBc, offset -69.1 and -71.6 dBc | image -65.4 and -70.4 dBc, offset -75.6 and -78.8 dBc (no target) | `make loop-model` |
| Input removed: at most 4 steps (estimator writes) to any coefficient in 2^20 samples, alarm within 4,096 cycles of the condition starting | 1 step, 106 cycles | 0 steps, 72 cycles | `make test` (`robust_dead_input`) |
| Input removed with offsets of ±48 LSB, same limits | 1 step, 89 cycles | 0 steps, 70 cycles | `make test` (`robust_dead_offset48`) |
| Over-range on 1 beat in 15, same limits | 0 steps, 66 cycles | 1 step, 67 cycles | `make test` (`robust_ovr_even15`) |
| Over-range at random on 1 beat in 12, same limits | 0 steps, 46 cycles | 1 step, 98 cycles | `make test` (`robust_ovr_random12`) |
| Over-range in bursts of 100 beats every 1,500, same limits | 0 steps, 50 cycles | 0 steps, 22 cycles | `make test` (`robust_ovr_bursts`) |
| Lone tone at fs/4, same limits | 0 steps, 40 cycles | 0 steps, 36 cycles | `make test` (`robust_fs4_tone`) |
| Full-scale clipping bursts, same limits | 0 steps, 67 cycles | 0 steps, 17 cycles | `make test` (`robust_clip_bursts`) |
| Every protected word scrubbed within 256 cycles, worst time from an upset to agreeing copies | 37 cycles over 108 upsets | 37 cycles over 84 upsets | `make test` (`scrub_single`) |
| Re-convergence within 2^27 samples (104.9 ms) after +0.5% gain and +0.3% Ts skew on sub-converter 2 at 2^27 samples, back within twice the settled residual, 4 seeds | **missed** for gain: gain back on 1 of 4 seeds (75.9 ms), skew back on 4 of 4 (8.8 to 55.1 ms) | **missed**: gain back on none of 4 seeds | `make reconverge SPUR_SEEDS=4` |
| The same re-convergence in the loop model, 8 seeds | gain not back on 6 seeds and skew on 1 seed, 2^27 samples after the step | gain not back on 8 seeds | `make loop-model` |
| No negative setup slack before layout, `adc_clk` 80 MHz / `sys_clk` 96 MHz, slow corner (1.08 V, 125 °C) and fast corner (1.32 V, -40 °C), with the wire estimate of synthesis | slow +0.03 / +1.12 ns, fast +7.33 / +2.93 ns | slow +0.31 / +1.13 ns, fast +7.45 / +2.90 ns | `make synth` |
| No negative slack on the clock crossings before layout, at most 10.417 ns each way, `adc_clk` to `sys_clk` / `sys_clk` to `adc_clk` | slow +6.45 / +9.02 ns, fast +8.80 / +9.85 ns | slow +6.33 / +8.95 ns, fast +8.76 / +9.82 ns | `make synth` |
| Hold slack before layout, `adc_clk` / `sys_clk`, ideal clocks and no wires, before hold repair (indicative only, the layout decides) | slow -0.69 / -0.09 ns, fast -0.25 / -0.10 ns | slow -0.69 / -0.11 ns, fast -0.25 / -0.10 ns | `make synth` |
| No negative setup / hold slack after layout, slow corner, `adc_clk` | +3.77 / +0.19 ns | +3.53 / +0.24 ns | `make pnr` |
| The same, slow corner, `sys_clk` | +2.31 / +0.40 ns | +1.87 / +0.34 ns | `make pnr` |
| The same, fast corner, `adc_clk` | +8.63 / +0.13 ns | +8.46 / +0.17 ns | `make pnr` |
| The same, fast corner, `sys_clk` | +3.40 / +0.20 ns | +3.21 / +0.20 ns | `make pnr` |
| No negative slack on the clock crossings after layout, `adc_clk` to `sys_clk` / `sys_clk` to `adc_clk` | slow +6.60 / +9.17 ns, fast +8.86 / +9.91 ns | slow +6.62 / +9.13 ns, fast +8.87 / +9.89 ns | `make pnr` |
| Every net routed, 0 router DRC violations (and utilization) | 0 unrouted, 0 violations (43.6%) | 0 unrouted, 0 violations (40.5%) | `make pnr` |
| Cells and area after synthesis, with the macros | 198,334 cells, 3.11 mm² | 78,754 cells, 1.58 mm² | `make synth` |
| Every triplicated register kept as three copies | 228 registers (7,947 flops) | 206 registers (6,435 flops) | `make synth` |
| Synthesized netlist proved equal to the RTL | proved, before the break mark (not repeated) | proved, before the break mark (not repeated) | `make equiv` |
| Routed netlist proved equal to the RTL | proved, before the break mark (not repeated) | proved, before the break mark (not repeated) | `make equiv EQ_NETLIST=routed` |
| Synthesized netlist passes one top-level test from X, control outputs known from reset on | pass, before the break mark (not repeated) | pass, before the break mark (not repeated) | `make gls` |
| Lint and elaboration clean | clean | clean | `make lint`, `make elab` |
| Every test line passes, in the simulator and again in Verilator from a random initial state, with every checker bound (307 lines over both variants, 614 runs) | pass | pass | `make test` |
| At least 90% of lines and branches, checked over both variants together (90.8% and 95.2%) | lines 91.8%, branches 95.9% | lines 89.6%, branches 94.3% | `make coverage` |
| Every cover point of the verification plan hit | 60 of 60, counted over both variants | counted over both variants | `make coverage` |
| Every proof passes, with its kind and depth in `doc/verification.rst` | 12 of 12 (unit harnesses, one run for both variants): TMR vote, store, scrubber and step engine complete, FIFO and bridge bounded, four cover runs | one run for both variants | `make formal` |
| Every mutant row killed or proved equivalent, at most two waived | 48 rows: 42 killed by their tests, 4 proved equivalent (M036, M046 and M053 by eqy, M055 by a whole-unit proof of `elb_lms_step` in each variant), 2 waived with their reasons (M020, M042) | one table for both variants | `make mutants`, `make mutant-proofs` |
| CI within half an hour | 29.1 minutes for `.ci/run` in a clean clone on 8 cores (the run before took 32.6 minutes beside a layout DRC run) | one run for both variants | `make ci` |

The spur figure is read from one 16,384-point record of the frozen loops.
With no mismatch at all, the worst image bin of such a record already reads
-69.5 to -71.7 dBc from noise and quantization. The design notes give the
loop model's figures per gear and what limits them.

## Known issues

Missed targets, checks not run, waivers, accepted weaknesses and departures
from the requirements are listed with their reasons in
[doc/known_issues.rst](doc/known_issues.rst).
