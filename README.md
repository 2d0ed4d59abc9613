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
- LMS estimator: per-beat sign decisions for offset, gain and skew, 256-beat
  votes, one step per window in steps of 2^-12 to 2^-20, common-mode centring
  of sub-converter 0, clamps, runaway detection with snapshot restore, lock by
  alternation or by a balance test, and a gear shift from the acquisition to
  the tracking step.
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

The test command is `make ci`, which runs `make lint`, `make elab`,
`make mutants` and `make test`. Outside CI, `make synth` synthesizes both
variants, `make converge` and `make spurs` run the convergence and spur
targets at the top level in Verilator, `make loop-model` runs the NumPy loop
model, `make mutant-proofs` proves the mutant rows that no test can kill
equivalent, `make pnr` lays the variants out, `make equiv` proves the
netlists equal to the RTL, `make gls` runs a test on the synthesized netlist,
and `make coverage` measures line and branch coverage of the RTL.
`tools/README.rst` names the tool behind each step.

## Measured results

| Result | GOS | GO | Measured by |
|---|---|---|---|
| Input-to-FIFO latency (converter cycles), specification limit 14 | 12 | 7 | `make test` (`dp_latency`) |
| Largest correction error against the floating-point model | 0.22 LSB | 0.05 LSB | `make test` (`dp_float`) |
| Lock of every loop, worst of 4 seeds, worst mismatch corners (limit 2^21 = 2,097,152 samples) | offset 743,888, gain 1,411,968, skew 802,544 | offset 730,832, gain 1,410,240 | `make converge` |
| Lock of every loop in the loop model, worst of 8 seeds | offset 881,680, gain 1,473,408, skew 1,755,728 | offset 858,016, gain 1,500,160 | `make loop-model` |
| Worst interleaving spur after 2^26 samples, loop model, 8 seeds (target -66 dBc, missed) | image -53.0 dBc, offset -65.3 dBc | not reported | `make loop-model` |
| Worst interleaving spur after 2^26 samples at the top level, 2 seeds (target -66 dBc, missed) | image -53.1 dBc, offset -63.8 dBc | not reported | `make spurs` |
| Worst time from an upset to a store word's copies agreeing (limit 256 cycles) | 34 cycles, 198 upsets | 34 cycles, 75 upsets | `make test` (`scrub_single`) |
| Worst setup slack, `adc_clk` at 80 MHz, slow corner, before layout | -0.11 ns | +0.38 ns | `make synth` |
| Worst setup slack, `sys_clk` at 96 MHz, slow corner, before layout | +0.43 ns | +1.05 ns | `make synth` |
| Cells after synthesis | 180,409 | 65,996 | `make synth` |
| Area after synthesis, with the eight SRAM macros | 2.85 mm² | 1.40 mm² | `make synth` |
| Triplicated registers kept as three copies | 224 (5,811 flops) | 201 (4,737 flops) | `make synth` |
| Worst setup / hold slack after layout, `adc_clk`, slow corner | +3.67 / +0.22 ns | +4.23 / +0.28 ns | `make pnr` |
| Worst setup / hold slack after layout, `sys_clk`, slow corner | +1.99 / +0.37 ns | +2.40 / +0.30 ns | `make pnr` |
| Worst setup / hold slack after layout, `adc_clk`, fast corner | +8.59 / +0.13 ns | +8.64 / +0.15 ns | `make pnr` |
| Worst setup / hold slack after layout, `sys_clk`, fast corner | +3.27 / +0.20 ns | +3.44 / +0.20 ns | `make pnr` |
| Router DRC violations, unrouted nets | 0, 0 | 0, 0 | `make pnr` |
| Core area after layout, standard-cell utilization | 6.31 mm², 43% | 3.10 mm², 39% | `make pnr` |
| Top-level test on the synthesized netlist from unknown values | passed | passed | `make gls` |
| Synthesized netlist proved equal to the RTL | not run to a proof | not run to a proof | `make equiv` |

Robustness, each case for 2^20 samples with the loops running from a
converged set (`make test`, tests `robust_*`): the most estimator steps of any
one coefficient (limit 4) and the cycles from the start of the condition to
`alarm_irq` (limit 4,096).

| Case | GOS steps | GOS alarm | GO steps | GO alarm |
|---|---|---|---|---|
| input removed | 1 | 106 | 1 | 72 |
| input removed, offsets of ±48 LSB | 1 | 89 | 0 | 70 |
| over-range on 1 beat in 15 | 1 | 66 | 0 | 67 |
| over-range at random, 1 beat in 12 | 0 | 46 | 1 | 98 |
| over-range in bursts of 100 beats every 1,500 | 0 | 50 | 0 | 22 |
| lone tone at fs/4 | 1 | 40 | 0 | 36 |
| clipping bursts | 0 | 67 | 0 | 17 |

Both variants are laid out at full size with their eight SRAM macros, from
one config and SDC (`make pnr`), and the core is sized from the netlist for a
utilization of 45%. The GOS synthesis report misses the converter clock by
0.11 ns on six endpoints, all from one store word to the estimator's step
sequence register. Synthesis's own estimate of the layout calls that clock
met, and the layout meets it with 3.67 ns to spare. `make equiv` stops
before its proof on both variants, for a reason given in the known issues.

Every test line in `dv/tests/*.list` passes in the simulator, and again in
Verilator from a random initial state (`make test`). Lint and the
elaboration check are clean for both variants (`make lint`, `make elab`).
The mutant table holds 43 deliberate one-line faults: 38 are killed by their
tests (`make mutants`), 2 are proved equivalent by eqy
(`make mutant-proofs`), and 3 are waived with a reason in the table, one more
than the limit of two (see the known issues).
