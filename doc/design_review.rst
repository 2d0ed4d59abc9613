Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. Each row below is a case that broke
the plan, with the fix that is now in the design and the test or run that
covers it. A row with no covering test says so, and the known issues list
it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With y = g x - o, lowering o_k on a mostly positive output drives a
       +10 LSB offset to the clamp and into endless runaway.
     - high
     - A positive offset vote raises o_k. The specification states each
       loop's direction against its formula.
     - ``lms_dir_offset``, ``lms_dir_gain``, ``lms_dir_skew``
   * - DR-2
     - At one step of error a 256-beat vote is mostly noise, so 16
       alternating steps take about 2^16 windows and lock within 2^21
       samples is rare.
     - high
     - Lock by a balance test over the last N_lock steps.
     - ``lms_converge`` (lock within 2^21 samples, two seeds per variant),
       and the lock times of ``make spurs`` and ``make loop-model``
   * - DR-3
     - At a 2^-12 step the loops wander enough to leave spurs near -51 dBc.
     - high
     - The step exponent grows after lock towards a tracking exponent, and
       spurs are measured after 2^26 samples (2^28 since ER-2).
     - ``make loop-model`` and ``make spurs``. The target is missed (see the
       known issues and LR-1).
   * - DR-4
     - The best 15-tap antisymmetric differentiator errs by 0.16 rad/sample
       over 0.05 to 0.45 fs, a -56 dBc spur at 1% skew.
     - high
     - 27 taps with three-digit taps (error 0.0194 rad/sample, about
       -74 dBc). 23 taps missed the 3 dB margin once quantized.
     - ``dv/model/gen_diff_table.py`` reports the error of the quantized
       table, and ``dp_float`` bounds the GOS correction error against an
       ideal derivative to 1 LSB. ``make loop-model`` measures the spurs of
       the whole loop.
   * - DR-5
     - Sub-converter 0 at +3% and k at -3% needs g_k = 1.062, outside the
       clamp.
     - high
     - Common-mode steps on g_0 and s_0 centre the set. Since ER-4 all four
       coefficients move by one common step.
     - ``lms_converge`` and ``make spurs`` at the worst corners, with no
       runaway, and ``lms_centring``
   * - DR-6
     - Over-range on 1 beat in 15.99 gives 4 per 64-beat window, so a "more
       than 1 in 16" gate never rises.
     - high
     - Gate on 3 or more over-range beats in 64, with a hold-off.
     - ``mon_ovr_even15``, ``mon_ovr_even16``, ``mon_ovr_random12`` and the
       ``robust_ovr_*`` cases
   * - DR-7
     - L = 48 with ``axis_tready`` high: the late read pointer makes the room
       check refuse a block and drop data with no backpressure.
     - high
     - L is capped at 32, the FIFO depth minus the fill level.
     - ``stream_full_rate_l32`` and ``stream_full_rate_l1``
   * - DR-8
     - Changing L from 16 to 48 in the third beat of an admitted block
       overruns its reservation.
     - medium
     - L and M are latched at the anchor. A write while locked drops lock at
       the next block boundary.
     - ``stream_cfg_midblock``, ``stream_cfg_midblock_full_rate`` and
       ``stream_overlap_relock``
   * - DR-9
     - A gain step between beats n and n+1 changes the values that lane 15
       of beat n reads across the boundary.
     - medium
     - Each sample is corrected once with its own beat's g and o, d uses those
       values, and s_k travels with the output beat.
     - ``dp_coef_writes``, ``dp_writes_backpressure`` and ``regs_coef_switch``
   * - DR-10
     - A short ``sys_rst_n`` clears the read pointer while the writer still
       holds 37, and stale beats stream out. ``adc_rst_n`` alone drops
       ``axis_tvalid`` before ``axis_tready``.
     - high
     - The FIFO sides leave reset only after the other side acknowledges its
       pointers are cleared. The presented beat stays until taken.
     - ``reset_adc_*`` and ``reset_sys_*``
   * - DR-11
     - The write side's beat counter is one copy, so one upset tags
       ``axis_tlast`` early for every later block.
     - high
     - All control state is triplicated, tags in three flop copies.
     - ``upset_tmr_all`` and ``upset_sync_copies``
   * - DR-12
     - A short ``sys_rst_n`` after an acknowledged read lets the next access
       complete on the stale acknowledge. Toggles at 1 raise false alarms
       after a reset.
     - medium
     - Transaction tag, a reset handshake on the bridge, and a silent first
       mailbox copy.
     - ``regs_sys_reset`` for the stale acknowledge, and ``regs_adc_reset``,
       ``regs_sys_reset`` and the ``reset_*`` tests for no alarm from a reset

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SE-1
     - One reset synchronizer per domain: an upset in its output flop clears
       all three copies of every protected word at once.
     - high
     - Three reset synchronizers per domain, one per copy, each its own
       instance. Crossing flags are triplicated and voted.
     - ``upset_reset_sync``
   * - SE-2
     - A short ``sys_rst_n`` during a bridge write clears the payload while the
       converter end still acts on the request, and a restarted tag lets the
       old acknowledge complete a new access.
     - high
     - The payload sits in flops that ``sys_rst_n`` does not clear, and after
       a system reset no access starts until the converter end confirms the
       old one has ended.
     - ``regs_sys_reset`` (a short system reset during a converter-side
       write) and ``reset_sys_apb``
   * - SE-3
     - Two events of one kind in adjacent cycles flip the event toggle twice
       between mailbox copies, so no alarm is raised.
     - medium
     - A pending bit per event, and at most one toggle flip per
       acknowledged copy.
     - ``regs_alarms`` (two to four events in adjacent cycles)
   * - SE-4
     - Clipping bursts of 100 beats in 1,500 leave the loops ungated for
       most of the time, so coefficients wander about 12 steps in 2^20
       samples.
     - medium
     - A leaky over-range counter holds the gate while it is not empty. The
       rule is in the specification.
     - ``mon_ovr_bursts`` and ``robust_ovr_bursts``
   * - SE-5
     - A snapshot written over APB can hold a gain of 1.5, which a later
       recovery copies into the coefficient.
     - medium
     - Snapshot writes are range-checked like coefficients, and values
       restored from a snapshot are clamped.
     - ``regs_clamps``, and ``scrub_three_way`` restores coefficients from
       snapshots forced out of range inside the store

Loop units review
-----------------

The specification of the estimator, the health monitor and the scrubber was
given, with the requirements only, to a reviewer who had no part in it, before
the units were integrated. The designers of the units reported a few more
cases while building them. The rows below are the faults found and what was
done about each.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - Near convergence a window's decision moves the right way with a
       probability of only 0.55 at 1% gain error, so the balance block passes
       almost as often at 1% as at 0% and a loop can declare lock, and gear
       down, well before it has converged. Sixteen alternating steps in a row
       practically never happen.
     - high
     - Lock means "in the noise band of the current step", not a bound on
       the error. The gear shift is what makes the residual error small, and
       the spur target is measured after settling (2^28 samples since ER-2).
       The defaults of the loop words were set from the NumPy loop model.
     - ``make loop-model`` and ``make spurs``. The spur target stays
       missed and is a known issue.
   * - LR-2
     - With every sub-converter offset above 16 LSB, a removed input still
       reads a level above the dead-input threshold, the gate falls and the
       loops step on noise.
     - high
     - The monitor works on samples less the voted offset of their
       sub-converter.
     - ``mon_dead_input``, ``mon_level_edge``, ``robust_dead_input`` and
       ``robust_dead_offset48``
   * - LR-3
     - A lone fs/4 tone under a common offset of 40 LSB reads a ratio under
       the threshold, so the offset loop learns the tone.
     - high
     - The same offset removal gives a ratio of 1 again.
     - ``mon_fs4_tone`` and ``robust_fs4_tone``
   * - LR-4
     - Unknown offsets of ±48 LSB look like an fs/4 tone. Below about -9 dBFS
       the gate never falls and the offset loop never learns them.
     - medium
     - Stated in the specification: software loads starting offsets before
       it enables the loops when the signal is that small.
     - ``mon_multitone_clean`` shows that such offsets on the -6 dBFS
       multitone leave the gate down. No test runs below -9 dBFS, where the
       weakness lies. A limit of the method, listed as a known issue.
   * - LR-5
     - A loop disabled in the middle of a step sequence still has its later
       slots stepped, and a coefficient written by software after the
       disable can be moved once more.
     - medium
     - A slot whose loop type is disabled or held in the slot's cycle does
       nothing.
     - ``lms_hold_disable`` and ``lms_gating``
   * - LR-6
     - Copies v, v^1 and v^2 are "all different" but the vote is v, and the
       specification defined the three-way case two ways.
     - medium
     - One definition: no two of the three copies are equal, as the
       requirements word it.
     - ``scrub_three_way``
   * - LR-7
     - With a 16-beat window and the default count of 3, over-range on 1 beat
       in 8 never trips the rate condition.
     - medium
     - The rate condition also holds while the leaky counter is at 240 or
       more, which it reaches only above 1 in 16.
     - ``mon_ovr_even15`` and ``mon_ovr_bursts`` for the leaky counter.
       No test runs a 16-beat window at 1 in 8, which is listed as a known
       issue.
   * - LR-8
     - The long-window field is four bits but allowed 16.
     - low
     - The range is 8 to 15.
     - ``regs_rw_random``, ``regs_clamps``
   * - LR-9
     - ``LOCK_CFG`` accepted a drop bound at or above N_lock, which never
       drops.
     - low
     - B ≤ drop bound < N_lock was checked on write. The redesign moved the
       drop test to the change block, and ``CHANGE_CFG`` now needs E < C in
       the same way. An odd N_lock with B = 0 and a count above the window
       length are documented.
     - ``regs_clamps``
   * - LR-10
     - In GOS the beat after the last step write still reads old values
       through the differentiator, so settling was one beat short.
     - low
     - Settling is one beat longer in GOS than in GO (now S = DP + 5
       against DP + 4).
     - ``lms_dir_skew`` and ``lms_converge`` in GOS, where the loop model
       checks every step and every counted beat
   * - LR-11
     - A recovery read before an APB write of the same word overwrites the
       new value.
     - low
     - A recovery is cancelled, like a rewrite, when the word was written on
       the edge that read it. An APB write that meets a recovery lands on
       the next edge.
     - ``scrub_collide_recovery`` and ``scrub_collide_apb``
   * - LR-12
     - A coefficient and its snapshot both hit three ways: the recovery
       restores a corrupted snapshot, limited to range. A step can also read
       a three-way word before the scrubber visits it.
     - low
     - Not fixed. It takes upsets in at least four copies, or in two copies
       within one scrub pass. Listed as a known issue.
     - None, no test injects it
   * - LR-13
     - A snapshot that waits for the port can copy a value that software
       wrote in the meantime, even one at a bound.
     - low
     - Not fixed. The snapshot copies the coefficient as it stands when it
       is written, and the case needs an APB write in the one or two cycles
       between a step and its snapshot. Listed as a known issue.
     - None, no test aims a write there
   * - LR-14
     - The step size and the common-mode direction do not fit in the slot's
       cycle at the slow corner.
     - medium
     - Both are prepared a cycle ahead, and the specification says that they
       come from the cycle before the slot.
     - ``make synth``, which now finds no negative setup slack at the slow
       corner before layout in either variant
   * - LR-15
     - The product r A of the fs/4 test, and the offset removal in front of
       the beat reduction, miss the clock by up to 1.6 ns at the slow
       corner.
     - medium
     - The product is split over two edges, the offset-free samples get a
       register of their own, and the short window is evaluated on edge
       b + 5.
     - ``make synth``

Estimator redesign review
-------------------------

The first release missed the spur target, with image spurs of -53 dBc against
-66 dBc. The estimator was redesigned (gears on a dwell schedule, a long
change block, common centring, skew on magnitude sums), and the change was
reviewed twice: the plan by one reviewer (ER rows) and then the changed
specification by another who had no part in it (RR rows). Both had only the
requirements and the text under review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ER-1
     - A dwell ladder that still stops at the old tracking exponents (gain
       2^-15) settles and then wanders 0.09%, about -62 to -64 dBc worst of 8
       seeds. A dwell of 3 / (k mu) windows leaves the step 3 to 6 times the
       best.
     - high
     - Gear g is held for D · 2^g steps with D per loop type, tracking
       exponents near 20, defaults from the loop model, which reports the
       residual at each gear.
     - ``make loop-model``, ``make spurs``, ``lms_gear_offset``, ``lms_gear_gain``
   * - ER-2
     - Even an ideal skew estimator over 2^26 samples leaves 0.026% of the
       period, about -64.5 dBc. A gain decision on magnitude sums is not the
       requirements' ``sign(|y_0| - |y_k|)`` vote.
     - high
     - The spur target is measured after 2^28 samples. Gain keeps the sign
       vote, skew uses the mean absolute differences as magnitude sums.
     - ``make loop-model`` and ``make spurs`` after 2^28 samples,
       ``lms_dir_skew``
   * - ER-3
     - At equilibrium a 64-step block spreads by 8 steps, so a drop bound of
       16 drops 4.6% of blocks and the ladder rarely completes.
     - high
     - A change block of about 1,024 steps with a bound of about 5.5
       standard deviations. A drop climbs one gear and restarts the dwell,
       and an APB write of a coefficient returns it to acquisition.
     - ``lms_drop``, ``lms_apb_restart``, false drops in ``make loop-model``
   * - ER-4
     - Stepping g_0 against the summed deviation makes it follow the noise of
       g_1 to g_3, about 2 dB more image spur. A coefficient dropped to
       acquisition drags g_0 and so the other two.
     - medium
     - Centring moves all four coefficients by one common step, only outside
       a dead band.
     - ``lms_centring``, ``lms_converge`` at the worst corners
   * - ER-5
     - A clipped lane 0 of the next beat always shortens the boundary gap of
       sub-converter 3, so s_3 drifts under sparse clipping that the gate lets
       through.
     - medium
     - Skew terms next to over-range samples are dropped, and so are the
       beats next to an over-range beat for skew.
     - ``lms_clip_lane0``, ``lms_skew_gate_edge``
   * - RR-1
     - The three new configuration words (``DWELL_CFG``, ``CHANGE_CFG``,
       ``CENTRE_CFG``) were outside the scrubber's walk of words 0 to 32, so
       two upsets in one of them went unrepaired.
     - high
     - They are store words 33 to 35 and the walk covers 0 to 35.
     - ``upset_loop_words``, the ``scrub`` proof of ``make formal``
   * - RR-2
     - With G_0 = 0.90, centring raised g_0 into its clamp and then held it
       there while the decisions pulled g_1 to g_3 down and centring pushed
       them back up. No runaway, no lock, 2.7% of gain error.
     - high
     - The centring slots of a type write nothing in a window when a
       coefficient of the set would end at or beyond a bound.
     - ``lms_centring`` (a window stopped at a bound)
   * - RR-3
     - The snapshots of g_0 and s_0 were never written, so a three-way
       recovery of g_0 restored identity and moved every gain ratio by the
       centred offset.
     - medium
     - The centring slot of sub-converter 0 writes its snapshot when every
       decision-driven coefficient of the type is locked.
     - ``lms_centring``, and ``a_reference_snapshot_when_settled`` and
       ``a_reference_snapshot_word`` in ``elb_lms_step_chk``
   * - RR-4
     - "Every test looks at the state before the step" made a lock block of
       N_lock steps end on its N_lock-th or its (N_lock + 1)-th step.
     - medium
     - Counts are tested after the step's own increment, states before.
     - ``lms_gear_offset`` counts the steps from lock to each gear at the
       store probe
   * - RR-5
     - A type disabled and re-enabled inside one sequence, or held and
       released, gave two answers for the slots after it.
     - medium
     - The direction of a decision slot is the sign latched at the close,
       and a slot is idle when its type is disabled or held in its own
       cycle.
     - ``lms_hold_disable``, ``lms_dwell_events``
   * - RR-6
     - A drop at gear 0 on the step that completes a dwell left the dwell
       count undefined.
     - medium
     - A drop at gear 0 clears the dwell and the change block too.
     - ``lms_drop``
   * - RR-7
     - The re-convergence time, the error that lock implies and the
       settling time of the spur figure were not stated.
     - medium
     - Stated from the loop model in the specification and the design notes.
     - ``make loop-model``, ``make reconverge``
   * - RR-8
     - An APB write of a coefficient during a sequence is still stepped by
       that coefficient's later slots, with a sign voted on the old value.
     - low
     - Not fixed. The result is defined and the loop state is reset, so the
       next windows correct it. Listed as a known issue.
     - ``lms_write_later_slot``
   * - RR-9
     - Lowering ``LOOP_TRACK`` under a + gear leaves the gear high, so drops
       take effect on the step size only after several blocks.
     - low
     - Documented. Software disables and re-enables the loop type.
     - None, no test lowers ``LOOP_TRACK`` under a locked loop
   * - RR-10
     - In GO the skew fields of the loop words had no stated behaviour.
     - low
     - They are stored and checked as in GOS and have no effect.
     - ``regs_map_scan`` and the register model
   * - RR-11
     - A dead band under twice the common step lets the set swing by one
       step every window.
     - low
     - Documented in the register table. The reset value is 2048.
     - None, no test sets a dead band under the limit
   * - RR-12
     - Enable 0 with hold 1 matched both the clear and the skip rule.
     - low
     - A clear wins over a hold.
     - ``lms_clear_over_hold``
   * - RR-13
     - A common gain step changes the ratios by up to 12% of a step within
       the clamps, not 6%.
     - low
     - Text corrected.
     - None, a correction of the text with nothing to run

Skew reference review
---------------------

The second design missed the spur target, with a worst image spur of 8 seeds
of -60.9 dBc at the top level and -59.4 dBc in the loop model after 2^28
samples. The loop model pointed at the mode in which s_1 to s_3 move together
against a pinned s_0. The estimator was changed again (s_0 takes its own skew
decision, boundary parts are dropped whole, an optional alpha term, the spur
figure averaged over records), and one reviewer who had no part in the change
read the requirements, the changed plan and the loop model's figures.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Tones on bins of a 16,384-sample record repeat every 16,384 samples,
       a multiple of 4, so each boundary sees fixed phases: 0.1 to 0.6% of
       skew bias (-37 to -55 dBc), and about 10% for mirrored tone pairs,
       past the clamp, with every skew cycling through runaway.
     - high
     - The tones are detuned by 0.1 to 0.4 of a bin while the loops run and
       sit on bins only for the records, taken with the loops held. The
       specification states it as part of the test signal.
     - The spur harness and the loop model, which detune the tones
   * - SR-2
     - Gain ratio errors leak into skew. 553 ppm on g_1 against -553 ppm on
       g_3 gives -62.6 dBc, and the s_0 decision does not change it. Even
       200 ppm rms of gain error gives about -68.7 dBc worst of 8 seeds.
     - high
     - The leak is budgeted and the loop model reports its share. The skew
       parts add the alpha value Σ_t σ_t ((P >> e_t) - (N >> e_t)), with
       α of up to three signed powers of two in ``ALPHA_CFG``, reset to
       0.6875 from the loop model.
     - The loop model with and without the term; ``a_decision`` in
       ``elb_lms_vote_chk`` recomputes every part with the term
   * - SR-3
     - The best step after 57,600 windows is below 2^-20, and gain and skew
       were still at gears 7 and 6 after 2^28 samples, so the figure was
       taken before the loops settled.
     - high
     - The spur figure is taken after 2^30 samples, and the 2^28 figure is
       reported beside it.
     - The loop model and the top-level spur run at both points
   * - SR-4
     - Dropping only the left gap of s_0's first group when the previous beat
       was not counted keeps its partner and biases s_0 by about 1.7e-3 per
       dropped term, an error near -64 dBc at the fs/4 image on every seed.
       It fires in every window if the beats skipped after a step sequence
       count.
     - medium
     - Both gaps and the alpha value of a boundary part are dropped when the
       beat across the boundary is not clean (gated, over range, held,
       disabled or settling), for s_0's first group and s_3's last group
       alike.
     - ``a_decision`` in ``elb_lms_vote_chk`` on every counted beat of every
       GOS test; directed tests with the previous beat gated, held and
       skipped, and with sparse clipping of lane 15
   * - SR-5
     - Averaging 16 records changes how the requirements' figure is read. On
       one record a true -66 dBc spur reads about -64.8 dBc, up to -62 dBc.
     - medium
     - The averaged figure is pass or fail, and the single-record figure is
       reported beside it. The specification lists the averaging as a
       departure with its reason, and the target stays -66 dBc.
     - The spur run, reporting both figures and its floor without mismatch

Channelizer plan review
-----------------------

The channelizer that follows this block was reviewed before its design, by a
reviewer who had no part in its plan and had only the requirements and the
plan. One finding (CR-3) changes Elbeuf-TIADC as well as the channelizer. The
reviewer also checked the split formula, the (-1)^(cm) sign, the A/2 scaling,
the 128 filter multipliers, the bank and address scheme of the corner turn,
the macro sizing and the port load, and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - The commutator reads the samples backwards in time, so each channel is
       the inverse transform over the branches. A forward FFT gives channel
       -c, the conjugate: a tone at 105 MHz comes out of channel 5 at
       -4.96 MHz, while a centre tone still reads A/2.
     - high
     - The post stage negates Q, so a tone at c x 20 MHz + d comes out at +d.
       The specification states the orientation.
     - ``chan_tone_offset`` (an off-centre tone on every channel, its
       rotation checked from the output phase as well as against the model)
       and ``make chan-float`` (every channel's passband fit at +d)
   * - CR-2
     - Reorder buffers that move only on accepted beats hold a group's last
       frame until the next input beat, so after a lock loss upstream the
       group leaves 300 cycles late or never.
     - high
     - Only the history and the filter's frame formation move on accepted
       beats. Every later stage drains on its own valid and tags in a fixed
       number of cycles.
     - ``chan_input_stop`` (the input stops right after a group, which still
       leaves) and ``chan_multitone_gaps`` (random input gaps), with the
       latency checked on every group of every test
   * - CR-3
     - A lock loss or a dropped block removes 256 or more beats, yet the next
       ``tuser`` comes at exactly the expected count, so a consumer that
       counts blocks splices samples from both sides of the gap into one
       output as good data.
     - high
     - ``axis_tuser`` gains bit 1, the break mark, on the first block after
       any break in the sample sequence: after lock, after a dropped block
       and after a reset of either domain. It is set at admission when the
       beat before the block was not written, so causes that meet give one
       mark on the first block written.
     - ``stream_break_lock_drop`` (the mark after lock, after refused blocks
       and after a relock, and none under backpressure that refuses nothing)
       and ``stream_break_resets`` (each reset alone, short and long, in
       mid-traffic), with the model's check of the
       mark on every block of every test, the checker assertions of the mark
       on both FIFO sides, and the ``fifo`` proofs (the followed beat's mark
       reaches the stream); ``chain_sync_loss`` and ``chain_resets`` run both
       blocks through two losses of lock and through a reset of each domain,
       and check that no group the channelizer sends splices two runs of
       converter beats (Channelizer verification, chained test)
   * - CR-4
     - The 16-bit output's rounding alone is only 4.9 dB under the input's
       quantization noise in a channel, so a 10 dB target on the whole chain
       cannot be met.
     - medium
     - The 10 dB target applies to the noise added ahead of the final
       rounding, and the final rounding is stated as a property of the output
       format. The gain is 4.12, so weak channels can be raised.
     - ``make chan-float`` (arithmetic noise per channel against the
       floating-point model, and the final rounding's figure)
   * - CR-5
     - y_p = sum h[p + 64k] x[32m - p - 64k] reaches two beats past a 16-beat
       history, so a model written from the formula and an RTL built on the
       history disagree.
     - medium
     - y_p = sum h[p + 64k] x[32m + 31 - p - 64k], so branch p reads lane
       (15 - p) mod 16 from the frame's own 16 beats. The constant phase
       exp(j 2 pi c 31 / 64) this leaves is stated.
     - ``chan_impulse`` (an impulse through every branch), and the
       scoreboard's comparison with the model in every test

Register bridge review
----------------------

The change that keeps a converter-side transfer through a system reset was
reviewed before it landed, by a reviewer who had no part in it and had the
specification and the change. The reviewer worked the reset orders through it
step by step (a reset before the request is seen, while the acknowledge comes
back, an abandoned transfer, converter resets alone and overlapping, power-up
from X, the direct read of the answer, upsets in either new register and in
one reset synchronizer copy, back-to-back transfers and a held read) and found
the other cases sound. BR-2 changed the design before it landed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BR-1
     - A converter-side write held by the master through a short system reset
       that falls after the converter end has performed it is sent again
       after the relink and performed twice: a ``FRAME_CFG`` write restarts
       alignment twice and the stream lacks blocks, and a clear of
       ``OVR_CAPTURE`` or ``SCRUB_COUNT`` also clears what came between the
       two.
     - high
     - The system end keeps the sent transfer (held flag and tag) without
       reset. A new access takes the tag that the converter end's answer does
       not hold, and a held transfer whose tag the answer carries completes
       from that answer without a second send.
     - ``reset_sys_write_held`` (every round fails before the fix), the
       ``bridge`` proof's transfer ledger, and ``a_performed_once`` in
       ``elb_transfer_once_chk``
   * - BR-2
     - With an answer loaded as tag 0 after a converter reset, a write with
       tag 1 held through resets of both domains, whose converter reset ends
       while the system end is still in reset, is sent again and performed
       after the converter reset, while one with tag 0 returns ``pslverr``.
     - high
     - After its own reset the converter end answers the system end's sent
       transfer in the link handshake, with its tag, the error set and zero
       read data, so every such transfer returns ``pslverr`` and is not
       performed.
     - ``reset_both_write_held``, the ``bridge`` proof (no transfer is
       performed twice, converter resets included, and the cover of a
       transfer completed with the handshake's error)
   * - BR-3
     - A one-clock upset of copy 0's reset synchronizer in the system domain
       around the edge that takes a converter-side read's answer makes the
       read return 0 with an OKAY response, because the single-copy read data
       register takes copy 0's reset. This was already so before the change.
     - medium
     - None in this change. The specification states it, and the known
       issues list it.
     - no test in the suite. Shown by the review's own simulation with a
       forced ``sync_q``
