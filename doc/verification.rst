Verification
============

The block is verified at the top level by one class-based SystemVerilog
testbench, ``tb_elb_tiadc``, written from the interface specification without
reading the RTL. A transaction-level reference model predicts every output
sample bit for bit, a framing model predicts which blocks reach the stream, and
a register model predicts every APB response. The same testbench runs in the
simulator and in Verilator. Bound checker modules in ``rtl/checkers/`` carry
the concurrent assertions of the units, and they are compiled into every test
in both tools. Verilator reads a signal declared in a generate block from the
first block's copy inside ``$past``, ``$stable`` and ``$changed`` and in the
antecedent of ``|=>``, so a property inside a generate loop takes only
module-level signals, indexed by the loop variable.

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
     - ``axis_tready`` patterns, block collection, the bit-exact
       comparison, and the break mark of every block
   * - loop model
     - ``elb_lms_model.svh``
     - the estimator rules edge by edge: decisions, windows, settling, step
       sequences, step values, clamps, runaways, snapshots and every
       coefficient's loop state, s_0 included. It checks each estimator write
       at the store probe as it happens and feeds the predicted coefficients
       to the reference model, so output stays bit-exact with the loops
       running
   * - monitor model
     - ``elb_mon_model.svh``
     - the health monitor edge by edge, from the beats at the port and the
       configuration writes: gate, conditions, events, leaky counter, stuck
       bits and missing codes, compared with the monitor's gate and events on
       every edge of every test
   * - NumPy loop model
     - ``dv/model/loop_model.py``
     - the loops at beat level, eight seeds per variant over 2^28 samples,
       each with a copy that takes a step change of the mismatch after 2^27
       samples. It chose the reset values of the loop words, and it reports
       lock times, the error at each gear, drops, re-convergence and the spur
       figure of the frozen coefficients
   * - spur harness
     - ``dv/spur/``
     - the real top level of each variant compiled into a lean C++ harness
       with its own converter model and no scoreboard, which runs the loops
       for 2^28 samples or more, then holds them and dumps 1,024 stream
       beats, or applies a step change and polls the coefficients
   * - spur measurement
     - ``dv/model/spur.py``
     - interleaving spurs of a dumped output record on a 16,384-point FFT
   * - float model
     - ``dv/model/float_model.py``
     - an ideal floating-point correction with the same coefficients, which
       must agree with the RTL output within 1 LSB

With the loops running, the store's write probe (named in the specification)
gives the landing edge of APB writes and recoveries, and the loop model checks
every estimator write against its own prediction. Without them, a coefficient
write over APB lands on an ``adc_clk`` edge that the testbench only knows to
lie inside the access, and the scoreboard looks for the one switch beat inside that window for which all earlier beats match the old
coefficients and all later ones the new set. No consistent switch beat is a
failure.

The scoreboard checks ``axis_tuser[1]`` on the first beat of every block in
every test. A block must carry the mark exactly when its first beat is not the
beat after the last beat of the block before it on the stream, when it is the
first block of a newer converter epoch, or when a system reset came between
the two blocks. This follows the specification's rule (the beat before the
block was not written into the FIFO) from what the stream shows, without the
write side's view. The monitor also refuses ``axis_tuser[1]`` without
``axis_tuser[0]``. For example, with L = 8 and M = 2, a stall that refuses
the blocks at beats 96 and 104 leaves the block at beat 112 marked, since the
block before it on the stream started at beat 88.

For the skew loop the loop model keeps, for the beat that entered last,
whether it was clean for skew and why not, and decides the boundary part of
s_0 from that and the boundary part of s_3 from the next beat as it will be
sampled. The next beat settles when any loop type's window closes on the
current edge. The model counts the dropped parts by part and reason, and the
directed tests read those counts to show that each case occurred.

Upsets are injected by a tap module bound into every ``elb_tmr_reg``, every
``elb_tmr_word`` and every reset synchronizer copy, which forces one bit of
one copy for one clock. A store word keeps the flipped bit until the scrubber
repairs it.

Tests
-----

The test lists are ``dv/tests/*.list``, one run per line with its variant,
seed and any plusargs. ``make test`` runs every line in the simulator,
starting from X, and again in Verilator, starting from a random initial
state, on the build that also counts coverage (below). The long runs of
``perf.list`` stay out of it. A run may fail without failing the target only
if ``known_issues.list`` names its list line and the half it fails in, for
example ``lms_clip_lane15 gos 643 sim`` (the halves are ``sim`` and
``verilator``).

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
   * - 
     - ``stream_cfg_on_lock``, ``stream_cfg_pending_moved``
     - ``FRAME_CFG`` landing on the beat that would declare lock, and a moved
       pulse while a drop after a write is pending
   * - 
     - ``stream_drop_count_reads``
     - ``DROP_COUNT`` read while it counts up to saturation
   * - 
     - ``stream_break_lock_drop``, ``stream_break_resets``
     - the break mark on the first block after lock, after blocks refused by
       a stall, after a moved pulse and relock, after a stall that lasts
       across a relock (refused blocks on both sides of the loss, one mark),
       and after each reset (short and long, in traffic), with at least 10
       unmarked blocks after each cause and bursty backpressure at the end
       (CR-3)
   * - resets
     - ``reset_adc_*``, ``reset_sys_*``
     - each reset alone, one cycle and long, in traffic and with
       ``axis_tready`` low, then an access in the first cycle after (DR-10)
   * - 
     - ``stream_underflow``, ``stream_overlap_relock``
     - an underflow provoked by stopping ``adc_clk`` inside a released block,
       and lock regained inside a block that is still being written
   * - 
     - ``stream_break_relock_inside_block``
     - a ``FRAME_CFG`` write from L = 32 to L = 1 inside an admitted block,
       then a moved pulse at offsets 4 to 31 and a pulse on every beat: a
       relock inside the old block gives a first block right after it with
       no mark, and a later relock skips beats and marks the first block
   * - resets
     - ``reset_adc_release_edges``, ``reset_sys_apb``
     - the first pulse that can anchor after a converter reset, and APB
       accesses during and right after a system reset
   * - 
     - ``reset_adc_alarm_ovr``, ``reset_sys_alarm_ovr``
     - an over-range beat on each of the first edges after a converter reset
       of 1 to 3 cycles, and after a system reset of 0 to 6 cycles, raises
       ``ALARM.OVER_RANGE`` (events in the copy that the system side takes as
       its baseline are sent again)
   * - 
     - ``reset_adc_ovr_in_reset``
     - every lane flagged on a beat still in reset (the last edge with the
       pin low and the first two after it rises): no ``OVR_CAPTURE`` bit, no
       over-range field in either status copy and no alarm
   * - 
     - ``reset_adc_during_ack``
     - a converter reset swept in 1.37 ns steps across converter-side reads
       and writes, from the setup phase to after ``pready``: each access
       completes with the outcome the specification allows, the link returns,
       and the next write and over-range alarm work. The bridge's answer
       checker (``a_answer_still``) fires here if the answer moves under the
       acknowledge
   * - 
     - ``reset_sys_write_held``
     - converter-side writes held by the master through a system reset of 0
       to 3 cycles that falls after the converter side has performed them
       and before ``pready``: a ``FRAME_CFG`` write lands once and restarts
       alignment once, a clear of ``OVR_CAPTURE`` leaves a bit flagged after
       it set, a clear of ``SCRUB_COUNT`` leaves the corrections counted
       after it, and an ``OFFSET`` write lands once. Every access completes
       without ``pslverr``
   * - 
     - ``reset_both_write_held``
     - converter-side writes held through a system reset during which
       ``adc_rst_n`` pulses, ending before or after ``sys_rst_n`` rises: an
       access sent before ``sys_rst_n`` fell completes with ``pslverr`` and
       the word reads its reset value, one that ``sys_rst_n`` caught before
       the first edge of its access phase returns ``pslverr`` or lands once,
       and the next write lands
   * - 
     - ``reset_adc_first_okay``, ``reset_adc_first_okay_long``
     - a converter register read started one cycle later after each new
       converter reset, short and long: it returns PSLVERR until the
       converter side has linked up (always in the first cycle), and the
       first read that completes returns the register model's reset value.
       A write at that delay either lands or changes nothing
   * - upsets
     - ``upset_tmr_all``, ``upset_reset_sync``, ``upset_sync_copies``
     - one bit of one copy of every protected register, of each reset
       synchronizer and of each crossing synchronizer, with an unchanged
       stream and register reads (DR-11, SE-1)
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
   * - 
     - ``regs_alarm_clear_race``, ``regs_irq_timing``
     - an ``ALARM`` clear on the edge that sets the same bit, ``alarm_irq``
       one edge after ``ALARM`` and ``ALARM_MASK`` writes, and ``STATUS``
       against the port
   * - estimator
     - ``lms_dir_offset``, ``lms_dir_gain``, ``lms_dir_skew``
     - one known mismatch per loop, the coefficient moves the right way and
       every step matches the model (DR-1)
   * - 
     - ``lms_gating``, ``lms_hold_disable``
     - over-range beats, the gate, disabled and held loops do not count, and
       a loop disabled or held mid-window or mid-sequence does nothing more
       (LR-5)
   * - 
     - ``lms_runaway``
     - runaway and restore, with a snapshot written near the clamp
   * - 
     - ``lms_apb_collision``
     - APB coefficient writes aimed at the edge of a step on the same
       coefficient and on another
   * - 
     - ``lms_drop_bridge_write``, ``lms_snapshot_write``
     - a step that would drop a gear loses its slot to a bridge write and
       leaves no trace, and bridge writes of a snapshot or its coefficient on
       the snapshot's edge
   * - 
     - ``lms_write_rules``, ``lms_centre_band_write``
     - coefficient writes while held or disabled, of the value held, and with
       no strobes, and a ``CENTRE_CFG`` write between the close and the
       centring slots
   * - 
     - ``lms_sys_reset``, ``lms_adc_reset_sequence``
     - a system reset with the loops running leaves the converter side
       alone, and a converter reset inside a step sequence
   * - 
     - ``lms_adc_reset``, ``lms_upset``
     - a converter reset mid-window and an access right after it, and one
       upset in one copy of every estimator register
   * - 
     - ``lms_dir_skew_band``
     - the skew direction on one tone in each seventh of 0.05 to 0.45 fs
   * - 
     - ``lms_skew_zero_sum``
     - a constant input gives skew window sums of exactly zero, and no skew
       slot steps
   * - 
     - ``lms_converge``
     - worst mismatch corners on the convergence multitone, every loop type
       locked within 2^21 samples (DR-2, DR-5)
   * - 
     - ``lms_gear_offset``, ``lms_gear_gain``
     - a short gear ladder read back at every gear change, and the step count
       from lock to each gear at the store probe (ER-1, RR-4)
   * - 
     - ``lms_drop``
     - a real mismatch step drops a gear, and a drop at gear 0 returns to
       ACQUIRE, each with the drop alarm (ER-3, RR-6)
   * - 
     - ``lms_apb_restart``
     - an APB write of a coefficient in mid-dwell returns it to ACQUIRE, one
       line per loop type
   * - 
     - ``lms_centring``
     - common centring outside and inside the dead band, a bridge write on a
       centring slot, and a set that would step past a bound (ER-4, RR-2,
       RR-3). s_0 also takes decision steps, so the test checks the skew
       set's centring direction and reads s_0 against the model
   * - 
     - ``lms_dwell_events``, ``lms_dwell_lowered``, ``lms_clear_over_hold``
     - a hold freezes the dwell, a disable and a reset clear it, a lowered
       dwell raises the gear on the next step, and a clear wins over a hold
       (RR-5, RR-12)
   * - 
     - ``lms_runaway_locked``
     - a locked coefficient in mid-dwell runs away into its clamp and is
       restored
   * - 
     - ``lms_runaway_after_drops``
     - an offset locked at its clamp drops a gear and then runs away: the
       drop count returns to 0 with the rest of the loop state, and the
       coefficient is restored from its snapshot
   * - 
     - ``lms_clip_lane0``, ``lms_clip_lane15``, ``lms_skew_gate_edge``
     - sparse clipping of lane 0 or lane 15 leaves s_0 and s_3 within 16
       steps of the other skews over 40 windows, and the boundary part next
       to a gated beat is dropped (ER-5, SR-4)
   * - 
     - ``lms_dir_skew0_band``
     - a skew mismatch on sub-converter 0 alone, on one tone in each seventh
       of 0.05 to 0.45 fs: s_0 moves at least 8 steps the right way against
       the mean of the other skews
   * - 
     - ``lms_skew0_boundary``
     - the boundary parts of s_0 and s_3 dropped for a gated, a held and a
       settling neighbour, each at least once, with no skew mismatch: s_0
       and s_3 stay within 16 steps of the other skews (SR-4)
   * - 
     - ``lms_skew_alpha``
     - random ``ALPHA_CFG`` values with one to three terms in use (and noise
       in the fields of terms not in use), each written in mid-window while
       gain and skew run on opposite gain errors of sub-converters 1 and 3,
       with every step checked against the model (SR-2)
   * - 
     - ``lms_runaway_skew0``
     - a 3% skew on sub-converter 0 alone drives s_0 into its clamp, twice
       runaway and restore from its snapshot, with the runaway alarm
   * - 
     - ``lms_apb_restart`` with ``+SUB=0``
     - an APB write of s_0 in mid-dwell returns its loop state to reset
   * - 
     - ``upset_skew_words``
     - single upsets of ``ALPHA_CFG`` with the alpha term in use, of every
       estimator register (s_0's loop state among them) and of every FIFO
       register while stalls refuse blocks, so that the break flag is set:
       no step, no output sample and no break mark changes
   * - 
     - ``upset_loop_words``
     - single upsets in the loop words and in every estimator register while
       the loops climb their gears (RR-1)
   * - monitor
     - ``mon_dead_input``, ``mon_ovr_*``, ``mon_fs4_tone``,
       ``mon_clip_bursts``
     - each gating condition raises its alarm within 4,096 cycles and keeps
       the gate up while it lasts, including over-range at exactly 1 in 16 and
       bursts of 100 beats in every 1,500 (DR-6, SE-4, LR-7)
   * - 
     - ``mon_multitone_clean``, ``mon_level_edge``
     - no false gate on the worst-case multitone, and a level exactly at the
       dead-input threshold
   * - 
     - ``mon_stuck_bit``, ``mon_missing_code``, ``mon_config``,
       ``mon_upsets``, ``mon_adc_reset``
     - stuck bits and missing codes raise their alarms without gating,
       configuration writes, upsets in every monitor register, and resets
   * - robustness
     - ``robust_*``
     - loops running from a converged set, each condition for 2^20 samples:
       no coefficient moves more than 4 steps, alarm within 4,096 cycles
       (LR-2, LR-3)
   * - scrubber
     - ``scrub_single``, ``scrub_three_way``, ``scrub_count_clear``
     - one upset in any copy of any word is repaired within 256 cycles and
       counted once, three-way recoveries restore the specified values
       (SE-5, LR-6)
   * - 
     - ``scrub_own_state``, ``scrub_collide_*``, ``scrub_adc_reset``
     - upsets in the scrubber itself, rewrites meeting APB writes, steps and
       recoveries (LR-11), and a converter reset mid-pass
   * - 
     - ``scrub_three_way_config``, ``scrub_recovery_apb``,
       ``scrub_recovery_step``, ``scrub_count_reads``
     - the recovery of every configuration word to its reset value, bridge
       writes and estimator slots on the edge of a recovery, and
       ``SCRUB_COUNT`` read while rewrites land
   * - 
     - ``scrub_count_clear_race``
     - a ``SCRUB_COUNT`` clear swept across a counted correction, each
       outcome checked against the landing edges its access allows
   * - 
     - ``ovr_capture_clear_race``, ``regs_overflow_status``
     - an ``OVR_CAPTURE`` clear swept across a new over-range, and the
       ``STATUS`` overflow bit rising and falling with ``alarm_irq`` around a
       dropped block
   * - 
     - ``lms_write_later_slot``
     - a coefficient write after the close and before its own slot (RR-8):
       the slot steps the written value in the latched direction, and the
       loop state leaves reset by that one step
   * - long runs
     - ``perf_converge``
     - ``make converge`` in Verilator, outside CI: lock times on four seeds
       per variant in the class testbench (DR-2). The spur figure comes from
       ``make spurs``

Coverage
--------

The Verilator half of ``make test`` runs on a build that counts lines,
branches and cover points, and every run writes its own data file. ``make
coverage`` merges the files of the last ``make test``, so each variant's
testbench is compiled once for both the tests and the figures. The summary
script takes the line and branch totals from the data file, checks them
against the summary that ``verilator_coverage`` prints, and fails on a line of
either file it cannot parse, on a test that left no data file, and when the
lines or the branches of the RTL are under 90%. The figures are over both
variants' runs together, with each variant's figure printed beside them.

The figures cover the RTL alone. The exclusions are listed in
``dv/coverage.vlt``, each with its reason:

* the testbench, which measures the design and is not part of it
* the simulation model of the memory macro, which stands in for the
  foundry's macro
* the bound checkers, which run in simulation only (their cover points are
  counted separately, below)
* Verilator's own standard package, which the testbench's mailboxes and
  processes use
* the constant functions of the skew corrector, the store, the vote and the
  step engine, which are called only to set localparams, so they run at
  elaboration and have no hardware of their own. They are listed by name in
  ``dv/coverage_summary.py``, which fails if one is missing or is called
  anywhere else.

Cover points
------------

The cover points of this plan are SVA ``cover property`` statements in
``rtl/checkers/elb_cover_chk.sv``, bound to ``elb_tiadc``. They are written
out one by one, because Verilator merges the points of a generate loop's
iterations into one. They watch unit
ports and a few decode signals of the FIFO, register and store units. For
the estimator they use only its ports (the loop state of each coefficient,
the loop lock and the runaway event). ``make coverage`` reads their counts
from the coverage data, and it fails when a cover point is never hit in
either variant or when one named in the checker is missing from the data.
The skew loop's points exist in GOS only.

Two covergroups of the testbench add points that the tests also require by
their own checks: ``break_cg`` in the scoreboard samples the cause of every
expected break mark (first block, gap, converter reset, system reset), and
``lms_part_drop_cg`` in the loop model samples every dropped boundary part by
part (s_0 or s_3) and by the neighbour's reason (held, gated, settling). Their
bins are met when ``stream_break_lock_drop``, ``stream_break_resets`` and
``lms_skew0_boundary`` pass, because those tests fail on a cause that did not
occur.

.. list-table::
   :header-rows: 1

   * - Group
     - Cover points
     - Event
   * - estimator, per loop type
     - ``c_offset_step_acquire``, ``c_offset_step_locked``, and the same for
       ``gain`` and ``skew``
     - an estimator step lands on a coefficient of the type in ACQUIRE, and
       one in LOCKED
   * -
     - ``c_offset_lock``, ``c_offset_lock_loss``, ``c_offset_loop_lock``, and
       the same for ``gain`` and ``skew``
     - a coefficient declares lock, a locked coefficient leaves LOCKED, and
       the type's loop lock rises
   * -
     - ``c_runaway``, ``c_snapshot_restore``
     - a runaway event, and in its cycle the coefficient written just before
       equals its snapshot
   * - health monitor
     - ``c_gate_dead``, ``c_gate_over_range``, ``c_gate_fs4``
     - each gate condition rises while the gate is up
   * -
     - ``c_holdoff_end``
     - the gate falls after its hold-off
   * - scrubber, per word kind
     - ``c_correct_coef``, ``c_correct_snapshot``, ``c_correct_config``
     - a scrub rewrite of a two-to-one disagreement lands on a coefficient,
       a snapshot and a configuration word
   * -
     - ``c_recover_coef``, ``c_recover_snapshot``, ``c_recover_config``
     - a three-way recovery lands on each kind of word
   * - FIFO and stream
     - ``c_fifo_full``
     - the read side sees 64 entries in the FIFO
   * -
     - ``c_release_fill``, ``c_release_last_beat``
     - a block is released at the fill level, and one is released by its
       last beat below the fill level
   * -
     - ``c_block_drop``, ``c_block_resume``
     - a block is dropped whole, and the next block is admitted after it
   * - frame aligner
     - ``c_align_anchor``, ``c_align_confirm``, ``c_align_lock``
     - search takes a pulse as the anchor, an agreeing pulse in CONFIRM, and
       lock
   * -
     - ``c_align_loss_alarm``, ``c_align_loss_quiet``, ``c_align_moved``,
       ``c_align_realign``
     - lock lost with the frame alarm (missing or moved pulse), lost quietly
       by a ``FRAME_CFG`` write, a moved pulse taking LOCKED back to
       CONFIRM, and lock regained after a loss
   * - alarms
     - ``c_alarm_overflow``, ``c_alarm_underflow``, ``c_alarm_frame``,
       ``c_alarm_over_range``, ``c_alarm_dead``, ``c_alarm_ovr_rate``,
       ``c_alarm_fs4``, ``c_alarm_stuck``, ``c_alarm_missing``,
       ``c_alarm_runaway``, ``c_alarm_tmr``
     - each sticky alarm bit is set
   * - APB errors
     - ``c_error_unmapped``, ``c_error_read_only``, ``c_error_range``,
       ``c_error_conv_reset``
     - PSLVERR for an unmapped address and for a write to a read-only
       register, a merged value outside its clamp or range refused by the
       converter side, and PSLVERR for a converter-side access while the
       converter domain is in reset or not yet linked
   * - resets
     - ``c_adc_reset_in_traffic``, ``c_sys_reset_in_traffic``
     - ``adc_rst_n`` asserted alone while the stream is active, and
       ``sys_rst_n`` asserted alone while the aligner is locked
   * -
     - ``c_sys_reset_first_cycle``, ``c_adc_reset_first_cycle``
     - an APB setup phase on the first ``sys_clk`` edge after either reset
       pin rises
   * -
     - ``c_adc_reset_first_conv_error``, ``c_adc_reset_first_conv_okay``
     - the first converter-side access after a converter reset returns
       PSLVERR, and one that starts within 32 cycles of the release
       completes normally

Formal proofs
-------------

``make formal`` runs SymbiYosys on small harnesses in ``formal/``. Each
harness reads the RTL through Yosys's slang front end, drives the unit's
inputs freely, keeps its own count or copy of what the unit must do, and
checks the unit with immediate assertions. A complete proof (k-induction or
PDR) holds in every reachable state. A bounded proof holds on every run of up
to its depth from reset. ``formal/results.py`` prints one line per run (name,
engine, kind, depth, time, result), and any result but a pass fails the
target, a missing status file included.

.. list-table::
   :header-rows: 1

   * - Run
     - Units
     - What it shows
     - Kind
   * - ``tmr_vote``
     - ``elb_tmr_reg``, ``elb_tmr_word``
     - a single upset in one copy leaves the vote unchanged, a register's
       copies agree again after the next edge, and a word keeps the upset
       copy until it is written
     - complete, k-induction
   * - ``store``
     - ``elb_tmr_store``
     - at most one grant, to the first valid writer in the order recovery,
       bridge, estimator, scrub. A write lands in its own word and no other
       word changes on that edge, so a step that reads a voted offset and
       writes it moved by one LSB in the same cycle always lands as that
       value
     - complete, k-induction
   * - ``scrub``
     - ``elb_scrubber`` with the store
     - the scrubber reads word ``n`` in cycle ``n`` of every pass of
       ``STORE_WORDS`` cycles. A rewrite is asked for only for a word with
       one copy out, carries the vote that the word has in that cycle, and
       is never made for a word written on the edge before. A recovery is
       asked for only for a word whose copies all differ, is always granted,
       and writes the snapshot limited to the coefficient's range or the
       reset value
     - complete, k-induction
   * - ``step``, ``step_cover``
     - ``elb_lms_step``
     - with any other writer taking the store port in any cycle, a slot that
       loses the port to a write of its own word ends: it is neither pending
       nor offered on the next cycle unless a window close asks for it again.
       With the ``store`` proof, a bridge write to the coefficient of a step
       in the same cycle lands and drops that step. The cover run shows such
       a drop
     - complete, k-induction
   * - ``fifo``, ``fifo_cover``
     - ``elb_fifo_wr``, ``elb_fifo_rd``, ``elb_fifo_link``,
       ``elb_ptr_sync``, a RAM model
     - blocks enter the RAM whole and only on a block start offered while
       locked, no entry is overwritten before it is read or read before it
       is written, every beat leaves the stream once and in order with
       ``tuser[0]`` and ``tlast`` at its block's ends and ``tuser[1]`` only
       with ``tuser[0]``, the followed beat carries the break mark exactly
       when the beat before its block was not written, a block is released only
       at the fill level or once its last beat is in, and the Gray counters
       change by at most one bit per edge. The cover run shows a whole block
       reaching the stream and a dropped block within the same depth
     - bounded, 28 cycles, both sides on one clock
   * - ``fifo_ratio``, ``fifo_ratio_cover``
     - as ``fifo``
     - the same assertions with two free clocks. The cover run shows a whole
       block reaching the stream (at step 35) and a dropped block
     - bounded, 36 solver steps
   * - ``bridge``, ``bridge_cover``
     - ``elb_apb_regs``, ``elb_reg_bridge``
     - a new access starts only when the last one is answered and was
       performed once, an answer is taken only with the tag of the waiting
       access and carries the data and error of that access, every mailbox
       copy is taken exactly once and whole, the answer of the acknowledge
       and the mailbox copy hold still while the system end's synchronizers
       hold their flags, and, by a ledger of owed events, every compared copy
       raises every event owed when it was loaded (the events of a copy taken
       as the baseline are owed again). Either side may be reset again at any
       step, and access and copy counts are compared until the first such
       reset. Each APB transfer is also followed through resets of either
       side: the converter end performs only a transfer in its access phase,
       on that transfer's payload, and at most once, and the system end sends
       it again only if it was not performed. A transfer completed without
       ``pslverr`` was performed and returns the data of its last
       performance, one completed with ``pslverr`` left no change since the
       last converter reset, and one completed from the converter end's
       answer without a second send came through a system reset and carries
       the error and data of its performance or, after a converter reset,
       the error of the link handshake. The cover run shows an answered
       access, an alarm raised by a copy, a write and a read held through a
       system reset and completed from their earlier performance, a write
       sent again after a system reset because it was not performed, and a
       transfer held through resets of both sides completed with the
       handshake's error
     - bounded, 41 cycles, both sides on one clock
   * - ``bridge_ratio``
     - as ``bridge``
     - the same assertions with two free clocks, through the link handshake
       of both ends, with no reset in mid-traffic
     - bounded, 20 solver steps

The FIFO harness reads a copy of ``elb_pkg`` that ``formal/formal.mk`` makes
with the FIFO cut to 8 entries and a fill level of 4, and blocks of 1 to 6
beats. Data is one bit wide. One written beat, picked by the solver, is
followed to the stream, and since every other beat's data is free too, a read
of the wrong entry would show. The other proofs use the package as it is, so
they follow its word list.

Two clocks are modelled in two ways. In the main FIFO and bridge runs both
sides share one clock, which reaches deepest. In the ratio runs each side's
clock comes from ``elb_fv_clock``, which toggles on the solver steps whose
tick input is set, so the clocks keep any ratio and phase. Two steps make one
edge of a clock, so 36 steps cover at most 18 cycles of either side, which is
enough for the link handshake and one whole block, and the 20 steps of the
bridge cover its link handshake only. In all FIFO and bridge runs each side
leaves reset once, on its own first edge, and the three copies of every
triplicated register are merged, since they share their reset and see no
upset there. Resets in mid-traffic are part of the one-clock ``bridge``
run only. In the other runs they are left to the reset tests, and upsets to
``tmr_vote`` and the upset tests.

What the proofs do not reach: a block released at the fill level before its
last beat is written needs a write side slower than the read side, which the
one-clock runs cannot show and the ratio runs do not reach in their depth.
The release rule itself is asserted on every read, and ``a_release_rule`` in
``elb_fifo_chk`` checks it in simulation.

Every property also stands as a concurrent assertion in a checker bound into
the unit, so that the tests check it in the simulator:

.. list-table::
   :header-rows: 1

   * - Run
     - Assertions in simulation
   * - ``tmr_vote``
     - ``a_vote_kept`` in ``elb_tmr_chk``, bound into every ``elb_tmr_reg``
       and ``elb_tmr_word``. The repair of a register's copies on the next
       edge has no assertion, because an upset test may hit the same copy on
       two edges in a row. The upset tests read every register back instead
   * - ``store``
     - ``a_grant_lowest``, ``a_write_valid``, ``a_one_write`` and
       ``a_write_lands`` in ``elb_tmr_store_chk``
   * - ``scrub``
     - ``a_address_step``, ``a_pass_time``, ``a_recovery_on_three_way``,
       ``a_recovery_value``, ``a_rewrite_on_two_to_one`` and
       ``a_recovery_granted`` in ``elb_scrubber_chk``, and
       ``a_rewrite_not_stale`` and ``a_recovery_not_stale`` in
       ``elb_scrub_order_chk``
   * - ``step``
     - ``a_lost_slot_ends`` in ``elb_step_drop_chk``
   * - ``fifo``
     - ``a_block_whole``, ``a_block_on_offer``, ``a_block_end``,
       ``a_beat_kept``, ``a_break_on_start``, ``a_break_after_gap``,
       ``a_break_only_after_gap`` and ``a_gap_has_cause`` in
       ``elb_fifo_block_chk``; ``a_ptr_one_bit``,
       ``a_count_one_bit``, ``a_no_write_when_full``,
       ``a_no_read_when_empty`` and ``a_release_rule`` in ``elb_fifo_chk``;
       ``a_start_has_user``, ``a_user_outside_block``,
       ``a_last_inside_block``, ``a_break_with_start`` and
       ``a_break_after_abort`` in ``elb_axis_chk``.
       Order and loss are checked bit for bit by the scoreboard. The write
       side's break checks compare the mark with the writes at the RAM port
       (a block start carries it exactly when the beat before was not
       written), and keep their own list of causes (reset, link loss, a beat
       offered unlocked, a drop) to check that every gap has one
   * - ``bridge``
     - ``a_answer_tag``, ``a_one_outstanding``, ``a_answer_still``,
       ``a_copy_still``, ``a_copy_raises``, ``a_first_copy_quiet``,
       ``a_answer_kind`` and ``a_answer_one_hot`` in
       ``elb_bridge_answer_chk``;
       ``a_copy_toggles`` in ``elb_mailbox_chk``; ``a_request_held``,
       ``a_request_new_tag`` and ``a_payload_stable`` in
       ``elb_control_chk``; ``a_ack_held``, ``a_ack_echoes_tag``,
       ``a_mailbox_request_held``, ``a_mailbox_copy_stable`` and
       ``a_payload_register`` in ``elb_reg_bridge_chk``;
       ``a_performed_once`` and ``a_answer_own_transfer`` in
       ``elb_transfer_once_chk``, bound at the top, which numbers the APB
       transfers and follows them through resets of either domain

``elb_frame_status_chk`` also checks the aligner's state against its
agreement count as ``FRAME_STATUS`` shows it, from the first edge after
reset.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the sources and runs the row's test, which must fail. The rows are deliberate
one-line faults in the RTL. The first 30 were drawn over the units' lines,
half in the sample datapath and half in the control logic. A later draw added rows for the monitor, the store, the
scrubber and the estimator. The table gives each row's disposition.

A row that no test can kill names ``equiv`` and its unit in the test column,
and ``make mutant-proofs`` proves the unit equal with and without the fault by
eqy, outside CI because each proof takes minutes. A row whose unit eqy cannot
partition in time names ``whole`` and its variants, and is proved in one piece
per variant by Yosys's equivalence passes (M055).

A third draw (``mutants.py draw --seed 2030 --count 10``) added M057 to M066
over the files that the skew reference change and the break mark touched:
the estimator's vote, step, centre and top files and both FIFO sides. The
script draws from every line of the files it is given, so not every row sits
on a changed line. The alpha term's row (M064) is killed by
``lms_skew_alpha``, the only test that puts the term to use with every step
checked. The test of M060 was changed from ``lms_dir_offset`` to
``lms_dir_skew0_band``, because the fault only shows when a second loop type's
decision slots follow the offsets' in one sequence, and ``lms_dir_offset``
runs the offset loop alone. All ten rows are killed by their tests in the
simulator: M057 and M064 by the loop model's check of every step, M058 by the
vote checker, M059 by the stream monitor, M065 by the alarm check of
``stream_backpressure``, and the other FIFO rows by the FIFO and stream
checkers.

M031 changes the reset value of the aligner's agreement count, which shows in
``FRAME_STATUS`` for one cycle after reset. ``a_count_search`` in
``elb_frame_status_chk`` checks the count against the state from the first
edge after reset, so ``stream_sync_faults`` kills it.

Sign-off runs
-------------

These runs stay outside CI because each takes from minutes to an hour.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make synth``
     - both variants at full size with the SRAM macros at the slow corner:
       cells, area, setup slack per clock and per clock crossing at both
       corners, and the flops of every triplicated register kept as three
       copies (``syn/tmr_count.py``). An SDC line that synthesis could not
       apply fails the target
   * - ``make pnr``
     - each synthesized netlist placed and routed whole under the OpenROAD
       flow with ``syn/pnr/``, then ``syn/pnr/check.tcl``: every net routed,
       no router DRC violation, and no negative setup or hold slack for
       either clock, nor setup slack on either clock crossing, at the slow
       and the fast corner
   * - ``make equiv``
     - the synthesized netlist of each variant equal to its RTL, and with
       ``EQ_NETLIST=routed`` the routed netlist
   * - ``make gls``
     - one top-level test (``stream_random_ready``, seed 201) on the
       synthesized netlist of each variant with the kit's cell models and
       no timing, started from X, and every control output known from the
       assertion of the resets to the end of the run

Results are in the known issues page and in the README, each with the make
target that produced it.
