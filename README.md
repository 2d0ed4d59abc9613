# Elbeuf

This repository holds two blocks of the digitizer ASIC of a payload's digital
transparent processor, both in SystemVerilog for IHP SG13G2: Elbeuf-TIADC,
the converter calibration engine, and the channelizer that splits its output
stream into 32 sub-channels. Release 1.0 of Elbeuf-TIADC is in the history;
main adds its third estimator design, the break mark and the channelizer.

## Elbeuf-TIADC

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

### Features

- Offset and gain correction on 16 lanes: 12 x 16 product, rounding and
  saturation to 12.4, pipelined for 80 MHz.
- GOS only: skew correction with a 27-tap antisymmetric differentiator across
  beat boundaries, whose taps have at most three signed powers of two. The
  requirements name 15 taps, which cannot meet the spur target (see the
  known issues).
- LMS estimator: per-beat decisions for offset and gain (sign votes) and
  skew (sums of gap magnitudes, with every sub-converter deciding, s_0
  included, and a programmable alpha term that cancels the gain-to-skew leak),
  256-beat votes, one step per window in steps of 2^-12 to 2^-20, clamps,
  runaway detection with snapshot restore, lock by alternation or by a
  balance block, gears on a dwell schedule after lock, a long change block
  that drops a gear when the mismatch moves, and common centring of the gain
  and skew sets with a dead band.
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

## Channelizer

The channelizer takes Elbeuf-TIADC's stream of 1.28 GS/s real samples (16 per
256-bit beat, on the 96 MHz system clock) and splits it with a polyphase
filter bank into 32 complex sub-channels, 20 MHz apart and sampled at 40 MS/s.
Each channel leaves in beats of 8 samples on one of two AXI4-Stream ports,
tagged with its channel number in `tdest`. The datapath is a single copy, and
every counter, pipeline tag, slot state, state machine and configuration word
is held in three voted copies. Its top is `elb_chan`.

```
                                 clk (96 MHz)

 s_axis ──► ingress ──► polyphase ──► 32-point FFT ──► post stage ──┬──► corner turn 0 ──► output 0 ──► m0_axis
 (tuser[1:0]) alignment  filter,       16 points a     real split,   │   8 x 64 x 32 RAM    buffer       channels 0-15
              counters   64 branches   cycle           sign, gains   └──► corner turn 1 ──► output 1 ──► m1_axis
                                                                          8 x 64 x 32 RAM    buffer       channels 16-31

 APB4 ──► registers: TMR configuration, 32 gains, alarms, counters ──► alarm_irq, status
```

### Features

- 64-branch even-stacked filter bank decimating by 32, with a 256-tap
  prototype generated by `dv/chan/model/chan_tables.py`: 0.048 dB of ripple
  over +-8 MHz and 81 dB of attenuation from +-32 MHz.
- 128 constant-coefficient multipliers form the 64 branch outputs of a frame
  in two passes, one after each of the frame's two input beats.
- 32-point radix-2 FFT at 16 points a cycle, real split into 32 channels, the
  orientation of a channel fixed so that a tone at c x 20 MHz + d comes out at
  +d, and the commutator's sign removed.
- A 4.12 gain per channel, latched with the enabled mask at each group's first
  frame, with saturation and a saturation count.
- Alignment to `tuser` with block-length checks, and a realign without alarm
  on Elbeuf-TIADC's break mark (`tuser[1]`), so that no group splices
  samples from both sides of a gap.
- Per port a corner turn of eight SRAM banks with four group slots, whole-group
  drops when a port is held off, and a two-entry output buffer.
- Every stage after frame formation drains on its own valid, so a group
  leaves a fixed 34 cycles after its last input beat even if the input stops.
- APB4 registers with a C header (`sw/chan/elb_chan_regs.h`), sticky alarms
  with a mask, and counters of alignment errors, breaks, drops, saturations
  and cycles with a disagreeing TMR copy.

## Use

The specification of Elbeuf-TIADC is `doc/interface.rst`, with the design
notes, the verification plan, the design review and the known issues beside
it in `doc/`. The RTL and its file lists (`rtl/elb_tiadc_gos.f`,
`rtl/elb_tiadc_go.f`) are in `rtl/`, the testbench, models and test lists in
`dv/`, and the constraints and layout settings in `syn/`. The channelizer has
its own folders beside them: `rtl/chan/` (file list `rtl/chan/elb_chan.f`),
`dv/chan/`, `doc/chan/` (specification `doc/chan/interface.rst`, design notes,
verification plan), `syn/chan/` and `sw/chan/`. The design review and the
known issues of both blocks are in `doc/`.

The test command is `make ci`. It runs the first eight targets below and prints
the wall time of each. `tools/README.rst` names the tool behind every step and
gives its version. `make synth`, `make synth-chan`, `make pnr`, `make equiv` and `make gls` need
`PDK_ROOT` set to the folder that holds `ihp-sg13g2`, and `make pnr` also
needs `FLOW_HOME` set to the flow folder of OpenROAD-flow-scripts.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each variant and on the channelizer, waivers with reasons in `rtl/lint/` and `rtl/chan/lint/`, and the register headers against the specifications |
| `make elab` | synthesis reads each variant and the channelizer and finds no latch, combinational loop, undriven or multiply driven net |
| `make test` | every line of the test lists in `dv/tests/` but the long runs of `perf.list`, and of `dv/chan/tests/`, in the simulator from X and again in Verilator from a random initial state, and the chained bench of both blocks (`dv/chan/chain/`) in the simulator |
| `make chan-unit` | the channelizer's FFT and post stage in a unit bench, bit for bit against a Python model of the specification's arithmetic |
| `make chan-float` | the channelizer's passband ripple, folded-tone rejection and arithmetic noise per channel, measured from the RTL's output against a floating-point model |
| `make coverage` | line and branch coverage of the RTL and the cover points of the verification plan, from the Verilator runs |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, each row on a copy of the sources against its test |
| `make mutant-proofs` | proves the mutant rows that no test can kill equivalent |
| `make synth` | synthesis of both variants at full size with the SRAM macros |
| `make synth-chan` | synthesis of the channelizer at full size with its 16 SRAM macros |
| `make pnr` | layout of each variant whole and at full size, from one config (`syn/pnr/`) and one SDC (`syn/elb_tiadc.sdc`) |
| `make equiv` | proves each netlist equal to its RTL (`EQ_NETLIST=routed` for the routed one) |
| `make gls` | one top-level test on each synthesized netlist, started from X |
| `make drc` | sign-off DRC of each routed layout with the kit's KLayout deck, density rules left out (no run has finished yet, see the known issues) |
| `make converge` | the long convergence runs of `dv/tests/perf.list` in the class testbench |
| `make spurs`, `make reconverge` | the real top level in a C++ harness: the spur figure after 2^30 samples (and after 2^28 beside it), and the re-convergence after a step change of the mismatch |
| `make loop-model` | the NumPy loop model on 8 seeds per variant |

## Results

### Elbeuf-TIADC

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
| `tuser[1]` on the first block after lock (unless it starts with the beat right after the last beat of the block written before it), a dropped block or a reset of either domain, and on no other block | pass | pass | `make test` (`stream_break_*`, the checkers of both FIFO sides), `make formal` (`fifo`) |
| Input-to-FIFO latency at most 14 converter cycles | 12 | 7 | `make test` (`dp_latency`) |
| Correction error within 1 LSB of the floating-point model | 0.24 LSB | 0.05 LSB | `make test` (`dp_float`) |
| Lock of every loop type within 2^21 = 2,097,152 samples, top level, worst of 8 seeds | offset 625,376, gain 1,315,856, skew 855,536 | run to 2^30 not finished (the class testbench row below has GO) | `make spurs SPUR_SEEDS=8` (and `lms_converge` in `make test`) |
| Lock within 2^21 samples, class testbench in the simulator, worst of 4 seeds | offset 613,792, gain 1,299,424, skew 977,520 | offset 593,392, gain 1,090,400 | `perf_converge` lines of `dv/tests/perf.list` in the simulator (`make converge` runs them in Verilator) |
| Lock within 2^21 samples, loop model, worst of 8 seeds | offset 609,456, gain 1,207,216, skew 826,896 | not run again | `make loop-model` |
| Interleaving spurs at or below -66 dBc (GOS) on a 16,384-point FFT, averaged over 16 held records after 2^30 samples (pass or fail), top level, 8 seeds | **missed on 1 of 8 seeds**: worst -61.3 dBc (an offset spur at fs/2, seed 7), median -70.5 dBc; image spur worst -66.9 and median -70.5 dBc, offset spur worst -61.3 and median -72.3 dBc | run to 2^30 not finished; after 2^28 on 2 seeds, averaged image -73.9 and -81.6 dBc, offset -78.7 and -83.8 dBc, one record image -68.7 and -72.4 dBc (no target) | `make spurs SPUR_SEEDS=8` |
| The same on one record after 2^30 samples, and averaged after 2^28 samples, top level | one record: image worst -65.3 and median -68.0 dBc, offset -61.3 and -72.7 dBc; after 2^28: image -65.4 and -66.8 dBc, offset -62.6 and -71.2 dBc | reported with the GO row above | `make spurs SPUR_SEEDS=8` |
| Floor of the spur measurement with no mismatch, top level | -71.4 dBc on one record, -83.4 dBc averaged | -70.2 dBc on one record, -83.5 dBc averaged | `make spurs` (floor run) |
| The spur target in the loop model, averaged over 16 records after 2^28 samples (the run to 2^30 did not finish), worst and median of 8 seeds | image -65.7 and -69.4 dBc, offset -69.7 and -74.5 dBc; one record image -64.4 and -66.3 dBc; floor -80.6 dBc averaged | not run again | `make loop-model` |
| Share of the gain-to-skew leak in the skew residual after lock, loop model | about 7% of its variance (142 against 147 ppm Ts rms with the gain errors forced to zero); the alpha term at 0.6875 takes the skew residual from 147 to 94 ppm Ts rms after 2^28 samples | no skew loop | `make loop-model` |
| Input removed: at most 4 steps (estimator writes) to any coefficient in 2^20 samples, alarm within 4,096 cycles of the condition starting | 2 writes (net 1 step), 106 cycles | 0 steps, 72 cycles | `make test` (`robust_dead_input`) |
| Input removed with offsets of ±48 LSB, same limits | 1 step, 89 cycles | 0 steps, 70 cycles | `make test` (`robust_dead_offset48`) |
| Over-range on 1 beat in 15, same limits | 0 steps, 66 cycles | 1 step, 67 cycles | `make test` (`robust_ovr_even15`) |
| Over-range at random on 1 beat in 12, same limits | 0 steps, 46 cycles | 1 step, 98 cycles | `make test` (`robust_ovr_random12`) |
| Over-range in bursts of 100 beats every 1,500, same limits | 0 steps, 50 cycles | 0 steps, 22 cycles | `make test` (`robust_ovr_bursts`) |
| Lone tone at fs/4, same limits | 0 steps, 40 cycles | 0 steps, 36 cycles | `make test` (`robust_fs4_tone`) |
| Full-scale clipping bursts, same limits | 0 steps, 67 cycles | 0 steps, 17 cycles | `make test` (`robust_clip_bursts`) |
| Every protected word scrubbed within 256 cycles, worst time from an upset to agreeing copies | 38 cycles over 111 upsets | 38 cycles over 87 upsets | `make test` (`scrub_single`) |
| Re-convergence within 2^27 samples (104.9 ms) after +0.5% gain and +0.3% Ts skew on sub-converter 2 at 2^27 samples, back within twice the settled residual, 4 seeds | **missed** for gain: gain back on 2 of 4 seeds (81.3 and 94.2 ms), skew back on 4 of 4 (12.3 to 37.4 ms) | **missed**: gain back on none of 4 seeds, 878 to 2,342 ppm from the settled value at the end | `make reconverge SPUR_SEEDS=4` |
| No negative setup slack before layout, `adc_clk` 80 MHz / `sys_clk` 96 MHz, slow corner (1.08 V, 125 °C) and fast corner (1.32 V, -40 °C), with the wire estimate of synthesis and the constraints' clock uncertainty, input transitions and output loads | slow +0.45 / +1.25 ns, fast +7.33 / +2.76 ns | slow +0.11 / +1.00 ns, fast +7.16 / +2.67 ns | `make synth` |
| No negative slack on the clock crossings before layout, at most 10.417 ns each way, `adc_clk` to `sys_clk` / `sys_clk` to `adc_clk` | slow +6.23 / +8.94 ns, fast +8.70 / +9.81 ns | slow +6.40 / +9.04 ns, fast +8.78 / +9.85 ns | `make synth` |
| Hold slack before layout, `adc_clk` / `sys_clk`, ideal clocks and no wires, before hold repair (indicative only, the layout decides) | slow -0.79 / -0.18 ns, fast -0.35 / -0.14 ns | slow -0.79 / -0.19 ns, fast -0.35 / -0.14 ns | `make synth` |
| No negative setup / hold slack after layout, slow corner, `adc_clk` | +3.37 / +0.33 ns | +3.39 / +0.33 ns | `make pnr`, on the final netlists |
| The same, slow corner, `sys_clk` | +1.19 / +0.30 ns | +2.04 / +0.27 ns | `make pnr`, on the final netlists |
| The same, fast corner, `adc_clk` | +8.12 / +0.13 ns | +8.18 / +0.15 ns | `make pnr`, on the final netlists |
| The same, fast corner, `sys_clk` | +2.71 / +0.19 ns | +3.10 / +0.19 ns | `make pnr`, on the final netlists |
| No negative slack on the clock crossings after layout, `adc_clk` to `sys_clk` / `sys_clk` to `adc_clk` | slow +6.49 / +9.00 ns, fast +8.81 / +9.86 ns | slow +6.23 / +9.01 ns, fast +8.69 / +9.87 ns | `make pnr`, on the final netlists |
| Every net routed, 0 router DRC violations (and utilization) | 0 unrouted, 0 violations (44.9%) | 0 unrouted, 0 violations (42.4%) | `make pnr`, on the final netlists |
| Cells and area after synthesis, with the macros | 215,024 cells, 3.33 mm² | 80,498 cells, 1.60 mm² | `make synth` |
| Every triplicated register kept as three copies | 243 registers (8,706 flops) | 212 registers (6,660 flops) | `make synth` |
| Synthesized netlist proved equal to the RTL | proved | proved | `make equiv` |
| Routed netlist proved equal to the RTL | proved | proved | `make equiv EQ_NETLIST=routed` |
| Synthesized netlist passes one top-level test from X, control outputs known from reset on | pass | pass | `make gls` |
| Lint and elaboration clean | clean | clean | `make lint`, `make elab` |
| Every test line passes, in the simulator and again in Verilator from a random initial state, with every checker bound (351 lines of Elbeuf-TIADC over both variants, 25 of the channelizer, and 4 chained lines in the simulator only: 756 runs) | 751 runs pass; the other 5 are the listed known issues (`lms_clip_lane15` seed 643 in the simulator, `lms_runaway_skew0` seed 912 in both, `chan_stall_budget` seed 181 in both) | one run for both variants | `make test` |
| At least 90% of lines and branches, checked over both variants together (90.3% and 94.5%) | lines 92.2%, branches 95.3% | lines 88.0%, branches 93.6% | `make coverage` |
| Every cover point of the verification plan hit | 60 of 60, counted over both variants | counted over both variants | `make coverage` |
| Every proof passes, with its kind and depth in `doc/verification.rst` | 15 of 15 (unit harnesses, one run for both variants and the channelizer): TMR vote, store, scrubber, step engine and the corner turn's control complete, FIFO, bridge (with resets of either side in mid-traffic, on one clock) and the corner turn's data bounded, five cover runs | one run for both variants | `make formal` |
| Every mutant row killed or proved equivalent, at most two waived | 57 rows: 51 killed by their tests, 4 proved equivalent in an earlier run (M036, M046 and M053 by eqy, M055 by a whole-unit proof of `elb_lms_step` in each variant; `make mutant-proofs` was not run again), 2 waived with their reasons (M020, M042) | one table for both variants | `make mutants`, `make mutant-proofs` |
| CI within half an hour | 20.3 minutes for `.ci/run` in a clean clone on 8 otherwise idle cores (the Verilator chain took 20.2 of them); the run before, beside layout, equivalence and gate-level jobs, took 47.5 minutes | one run for both variants | `make ci` |

The pass or fail spur figure averages 16 consecutive records of 16,384 points
taken with the loops held after 2^30 samples, with the tones on bins of the
record only while the loops are held. One record alone already reads about
-71 dBc at the image bins with no mismatch, from noise and quantization, and
the average lowers that floor by 12 dB and leaves every spur as it is. The
known issues list the averaging as a departure from the requirements. The
design notes give the loop model's figures per gear and what limits them.
The lock, spur and re-convergence figures were measured before the last mends
of the register bridge, the status mailbox and the ingress's over-range
capture, which change neither the datapath nor the estimator.


### Channelizer

Every figure of the channelizer's specification, with the run that measured
it.

| Target | Result | Measured by |
|---|---|---|
| Every output sample, beat boundary, drop, count and alarm bit-exact to the reference model | pass, 24 of 25 list lines in the simulator and in Verilator (the 25th is the stall below) | `make test` (scoreboard of every channelizer test) |
| FFT and post stage bit for bit against a model of the arithmetic, full-scale inputs, both arrival orders, gains to 0xFFFF, single-copy upsets | 7 of 7 cases | `make chan-unit` |
| Passband within 0.1 dB over +-8 MHz of every channel centre | 0.054 dB worst channel (the prototype's own 0.048 dB) | `make chan-float` |
| At least 70 dB of attenuation from +-32 MHz, measured as the rejection of every tone that folds onto a channel's passband | 74.1 dB worst channel, with both halves of a real tone that fold onto one frequency counted together (the prototype's own 81.0 dB) | `make chan-float` |
| A tone at c x 20 MHz + d comes out of channel c at +d, with magnitude A/2 | pass on every channel, gain within 0.054 dB of A/2 | `make chan-float`, `make test` (`chan_tone_offset`, `chan_tone_centre`) |
| Arithmetic noise ahead of the final rounding at least 10 dB under the input's quantization noise in each channel | 27.4 dB under it, worst channel | `make chan-float` |
| Final rounding at gain 1.0 (a property of the format, 6.5e-4 LSB² stated) | 6.4e-4 LSB² | `make chan-float` |
| Latency from a group's last input beat to its first output beat at most 48 cycles | 34 cycles on every group checked, both ports | `make test` (every channelizer test) |
| A port held off loses whole groups only, the other port none | pass (89 and 90 groups dropped on the held port, none on the other) | `make test` (`chan_ready_stalls`) |
| A group leaves even if the input stops right after it | pass | `make test` (`chan_input_stop`) |
| 32 cycles of `tready` low absorbed without loss (the plan's figure) | **missed**: 30 cycles at any phase, which the specification states | `make test` (`chan_stall_budget`, a known issue) |
| No group splices samples across a break in Elbeuf-TIADC's stream, breaks counted, no alignment alarm | pass, through two losses of lock and a reset of each domain | `make test` (`chain_sync_loss`, `chain_resets`) |
| A single upset in one TMR copy changes no output, and `UPSETS` counts it | pass, 390 flips over the 130 triplicated registers | `make test` (`chan_upset_tmr`) |
| An upset in a datapath flop or RAM word changes only the samples in flight, never alignment | pass | `make test` (`chan_upset_data`, `chan_upset_ram`) |
| Lint and elaboration clean | clean | `make lint`, `make elab` |
| No negative setup slack before layout at 96 MHz, slow / fast corner, with the wire estimate of synthesis and the constraints' clock uncertainty, input transitions and output loads | **missed**: -1.96 ns in synthesis's own report (a data pin of the corner turn's read state, from the reset synchronizer). The corner timing reports slow -24.94 ns and fast -4.46 ns at recovery checks of a reset net that synthesis leaves unbuffered (640 loads on one inverter) | `make synth-chan` |
| Hold slack before layout, ideal clocks and no wires (indicative only) | slow -0.43 ns, fast -0.22 ns, at RAM inputs | `make synth-chan` |
| Cells and area after synthesis, with the 16 macros | 503,744 cells (61,753 flops), 8.01 mm² | `make synth-chan` |
| Every triplicated register kept as three copies | 130 registers (390 copies) | `make synth-chan` |
| Corner turn proved: slot control, data to its beat place, covers | control by abc pdr (unbounded), data by bmc to depth 28, cover to depth 56 | `make formal` (`chan_corner*`) |
| Every mutant row killed | 15 rows, 15 killed | `make mutants` |
| Line and branch coverage, layout, equivalence, gate-level simulation | not run yet (see the known issues) | |

## Known issues

Missed targets, checks not run, waivers, accepted weaknesses and departures
from the requirements are listed with their reasons in
[doc/known_issues.rst](doc/known_issues.rst).
