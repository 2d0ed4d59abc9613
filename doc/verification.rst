Verification
============

The block is verified at the top level by one class-based SystemVerilog
testbench, ``tb_elb_tiadc``, written from the interface specification without
reading the RTL. A transaction-level reference model predicts every output
sample bit for bit, a framing model predicts which blocks reach the stream, and
a register model predicts every APB response. The same testbench runs in the
simulator and in Verilator. Bound checker modules in ``rtl/checkers/`` carry
the concurrent assertions of the units, and they are compiled into every test.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - converter model
     - ``elb_conv_model.svh``
     - four sub-converters with random gain, offset and skew mismatch, noise
       and 12-bit quantization, on multitones at -6 dBFS composite peak,
       band-limited noise and directed patterns, with over-range flags and a
       frame-sync train that tests can jitter, drop or add to
   * - reference model
     - ``elb_ref_model.svh``
     - the datapath arithmetic of the specification, with a coefficient set
       per beat
   * - framing model
     - ``elb_frame_model.svh``
     - the aligner rules and the block admission rules, giving the expected
       blocks and the drops the specification allows
   * - register model
     - ``elb_reg_model.svh``
     - reset values, access types, strobes, clamps and the error cases
   * - APB agent
     - ``elb_apb_agent.svh``
     - APB4 accesses with strobes and wait states, and the time window of
       each access
   * - stream monitor and scoreboard
     - ``elb_axis_monitor.svh``, ``elb_scoreboard.svh``
     - ``axis_tready`` patterns, block collection, and the bit-exact
       comparison
   * - float model
     - ``dv/model/float_model.py``
     - an ideal floating-point correction with the same coefficients, which
       must agree with the RTL output within 1 LSB

A coefficient write over APB lands on an ``adc_clk`` edge that the testbench
only knows to lie inside the access. The scoreboard therefore looks for the one
switch beat inside that window for which all earlier beats match the old
coefficients and all later ones the new set. No consistent switch beat is a
failure.

Upsets are injected by a tap module bound into every ``elb_tmr_reg`` and every
reset synchronizer copy, which forces one bit of one copy for one clock.

Tests
-----

The test lists are ``dv/tests/*.list``, one run per line with its variant and
seed. ``make test`` runs every line in the simulator, starting from X, and again in
Verilator, starting from a random initial state.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - What they check
   * - datapath
     - ``dp_held_random``, ``dp_corners``, ``dp_full_scale``,
       ``dp_multitone``, ``dp_band_noise``
     - bit-exact output for held coefficients across their clamps, rounding
       and saturation corners, full-scale inputs, multitones and noise with
       mismatch
   * - 
     - ``dp_coef_writes``, ``dp_writes_backpressure``
     - coefficient writes during traffic, each switching on exactly one beat,
       so consecutive beats carry different coefficients (DR-9)
   * - 
     - ``dp_latency``
     - input-to-FIFO latency at the RAM write port equals 12 (GOS) and 7 (GO)
   * - 
     - ``dp_float``
     - correction error against the float model within 1 LSB
   * - stream
     - ``stream_random_ready``, ``stream_backpressure``
     - block structure under random and long backpressure, whole-block drops,
       overflow and ``DROP_COUNT``
   * - 
     - ``stream_full_rate_l32``, ``stream_full_rate_l1``
     - no drop and no gap inside a block with ``axis_tready`` high (DR-7)
   * - 
     - ``stream_sync_faults``, ``stream_realign``, ``stream_confirm_missing``
     - jittered, missing and extra pulses, loss of lock and realignment
   * - 
     - ``stream_cfg_midblock``, ``stream_cfg_midblock_full_rate``,
       ``stream_cfg_after_anchor``
     - ``FRAME_CFG`` written mid-block and in CONFIRM (DR-8)
   * - resets
     - ``reset_adc_*``, ``reset_sys_*``
     - each reset alone, one cycle and long, in traffic and with
       ``axis_tready`` low, then an access in the first cycle after (DR-10)
   * - 
     - ``stream_underflow``, ``stream_overlap_relock``
     - an underflow provoked by stopping ``adc_clk`` inside a released block,
       and lock regained inside a block that is still being written
   * - resets
     - ``reset_adc_release_edges``, ``reset_sys_apb``
     - the first pulse that can anchor after a converter reset, and APB
       accesses during and right after a system reset
   * - upsets
     - ``upset_tmr_all``, ``upset_reset_sync``, ``upset_sync_copies``
     - one bit of one copy of every protected register, of each reset
       synchronizer and of each crossing synchronizer, with an unchanged
       stream and register reads (DR-11, SR-1)
   * - registers
     - ``regs_reset_values``, ``regs_map_scan``, ``regs_rw_random``,
       ``regs_clamps``
     - every register's reset value, access type, strobes and error cases,
       including snapshot clamps
   * - 
     - ``regs_strobes``
     - zero-strobe writes and write-one-to-clear with partial strobes
   * - 
     - ``regs_alarms``
     - sticky alarms, mask, ``alarm_irq``, status, and events in adjacent
       cycles
   * - 
     - ``regs_adc_reset``, ``regs_sys_reset``
     - accesses during and right after each reset, the stale acknowledge case
       (DR-12), a system reset during a write, and no alarm from a reset
   * - 
     - ``regs_coef_switch``
     - an APB coefficient write changes the output at the beat the
       specification names

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the sources and runs the row's test, which must fail. The rows are deliberate
test bugs, drawn once over the units' lines, half in the sample datapath and
half in the control logic. Two rows are waived in the table with their
reasons: one is equivalent (both versions elaborate to the same netlist), and
one changes a reset value that is overwritten on the first clock.

Planned
-------

These tests wait for the units that are not in this release.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - DR-1
     - one known mismatch per loop, the coefficient must move the right way
       within a few windows
   * - DR-2, DR-5
     - convergence within 2^21 samples on several seeds, including the worst
       mismatch corners, with no runaway
   * - DR-3, DR-4
     - spur run after 2^26 samples, 16,384-point FFT of held output
   * - DR-6, SR-4
     - over-range at 1 in 16, 1 in 15, random bursts and 100 beats in every
       1,500: at most 4 steps in 2^20 samples, alarm within 4,096 cycles
   * - SR-5
     - a snapshot corrupted in the store is clamped when restored

Results are in the known issues page and in the README, each with the make
target that produced it.
