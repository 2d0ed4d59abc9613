# Elbeuf-TIADC

Background calibration engine for a four-way time-interleaved 12-bit,
1.28 GS/s converter, in SystemVerilog for IHP SG13G2. It takes 16 samples per
converter clock, corrects offset and gain per sub-converter (and sampling skew
in the GOS variant), and delivers framed 256-bit AXI4-Stream beats with APB4
control. Coefficients, configuration and all control state are triplicated.

```
             adc_clk (80 MHz)                                  |  sys_clk (96 MHz)
                                                               |
 adc_sample ──► ingress ──► gain/offset ──► skew (GOS) ──► FIFO write ══► 64 x 256 RAM ══► FIFO read ──► AXI4-Stream
 adc_frame_sync ───────────────────────────► frame aligner ──┘  |                          │
                              ▲                                 |                          └──► status, alarm_irq
                        TMR store ◄──── register bridge ◄═══════╪═══ APB4 slave, alarms ◄──── APB4
                                          status mailbox ═══════╪══► alarms, status
```

## Features

- Offset and gain correction on 16 lanes: 12 x 16 product, rounding and
  saturation to 12.4, pipelined for 80 MHz.
- GOS only: skew correction with a 27-tap antisymmetric differentiator whose
  taps have at most three signed powers of two, across beat boundaries.
- Frame alignment with a coarse anchor and lock after four agreeing pulses,
  blocks of 1 to 32 beats aligned to the frame, whole-block drops on overflow.
- 64 x 256 clock-crossing FIFO with Gray pointers in TMR, release at a fill
  level of 16, two-entry output buffer, and a reset handshake so that each
  domain can be reset alone.
- APB4 registers with wait states for converter-side words, byte strobes,
  range checks, sticky alarms with a mask, and a 32-bit status word.
- Every control register in three copies, each with its own reset
  synchronizer.

Not in this release: the LMS estimator, the health monitor and the scrubber.
The known issues are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design, one module per file, file lists `elb_tiadc_gos.f` and `elb_tiadc_go.f`, bound checkers in `rtl/checkers/` |
| `dv/` | testbench, reference model, tests and test lists, Python models |
| `doc/` | specification (`interface.rst`), design notes, design review, verification plan, known issues |
| `syn/` | timing constraints, synthesis and layout settings |
| `sw/` | C register header |
| `tools/` | everything specific to the synthesis, layout, simulation and equivalence tools, with their versions |

## Use

The test command is `make ci`, which runs `make lint`, `make elab`,
`make mutants` and `make test`. Outside CI, `make synth` synthesizes both
variants, `make pnr` lays them out, `make equiv` proves the netlists equal to
the RTL, `make gls` runs a test on the synthesized netlist, and
`make coverage` measures line and branch coverage of the RTL.
`tools/README.rst` names the tool behind each step.

## Measured results

| Result | GOS | GO | Measured by |
|---|---|---|---|
| Input-to-FIFO latency (converter cycles), specification limit 14 | 12 | 7 | `make test` (`dp_latency`) |
| Largest correction error against the floating-point model | 0.22 LSB | 0.05 LSB | `make test` (`dp_float`) |
| Worst setup slack, `adc_clk` at 80 MHz, slow corner, before layout | +0.58 ns | +3.02 ns | `make synth` |
| Worst setup slack, `sys_clk` at 96 MHz, slow corner, before layout | +0.62 ns | +1.33 ns | `make synth` |
| Cells after synthesis | 134,525 | 31,658 | `make synth` |
| Area after synthesis, with the eight SRAM macros | 2.19 mm² | 0.92 mm² | `make synth` |
| Triplicated registers kept as three copies | 134 (2,412 flops) | 126 (2,025 flops) | `make synth` |
| Worst setup / hold slack after layout, `adc_clk`, slow corner | +3.12 / +0.26 ns | +6.05 / +0.28 ns | `make pnr` |
| Worst setup / hold slack after layout, `sys_clk`, slow corner | +1.95 / +0.41 ns | +2.44 / +0.30 ns | `make pnr` |
| Worst setup / hold slack after layout, `adc_clk`, fast corner | +8.64 / +0.15 ns | +8.61 / +0.15 ns | `make pnr` |
| Worst setup / hold slack after layout, `sys_clk`, fast corner | +3.23 / +0.20 ns | +3.45 / +0.20 ns | `make pnr` |
| Router DRC violations, unrouted nets | 0, 0 | 0, 0 | `make pnr` |
| Die, cell utilization of the core less macros | 2400 x 2000 µm, 44% | 1550 x 1150 µm, 44% | `make pnr` |
| Synthesized netlist proved equal to the RTL | yes | yes | `make equiv` |
| Routed netlist proved equal to the RTL | yes | yes | `make equiv EQ_NETLIST=routed` |
| Synthesized netlist passes `stream_random_ready`, control outputs known from reset on | yes | yes | `make gls` |

Every test line in `dv/tests/*.list` passes in the simulator, and again in
Verilator from a random initial state (`make test`). Over the runs of both
variants, the tests cover 93.0% of the RTL's lines and 95.2% of its branches
(`make coverage`). Lint and the elaboration check are clean for both variants
(`make lint`, `make elab`). Of the 30 rows of the mutant table, 28 are killed
by their tests and two are waived with a reason in the table (`make mutants`).

The synthesis slacks use ideal clocks and wire estimates by fan-out. The
layout figures are from the router's own timing after the whole block, with
its eight SRAM macros, was placed and routed at full size (`make pnr`, not part
of CI). The equivalence proofs do not check glitches or the clock crossings.
The proof of the routed GOS netlist took 41 minutes. No sign-off DRC or
LVS has been run yet.
