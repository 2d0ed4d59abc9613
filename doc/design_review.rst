Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. Each row below is a case that broke
the plan, with the fix that is now in the design and the test or run that
covers it. A row whose cover does not exist yet says so.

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
     - Not built yet (estimator). A directed test per loop is planned.
   * - DR-2
     - At one step of error a 256-beat vote is mostly noise, so 16
       alternating steps take about 2^16 windows and lock within 2^21
       samples is rare.
     - high
     - Lock by a balance test over the last N_lock steps.
     - Not built yet (estimator).
   * - DR-3
     - At a 2^-12 step the loops wander enough to leave spurs near -51 dBc.
     - high
     - The step exponent grows after lock towards a tracking exponent, and
       spurs are measured after 2^26 samples.
     - Not built yet (estimator).
   * - DR-4
     - The best 15-tap antisymmetric differentiator errs by 0.16 rad/sample
       over 0.05 to 0.45 fs, a -56 dBc spur at 1% skew.
     - high
     - 27 taps with three-digit taps (error 0.0194 rad/sample, about
       -74 dBc). 23 taps missed the 3 dB margin once quantized.
     - ``dv/model/gen_diff_table.py`` reports the error of the quantized
       table, and ``dp_float`` bounds the GOS correction error against an
       ideal derivative to 1 LSB. The spur run waits for the estimator.
   * - DR-5
     - Sub-converter 0 at +3% and k at -3% needs g_k = 1.062, outside the
       clamp.
     - high
     - Common-mode steps on g_0 and s_0 centre the set.
     - Not built yet (estimator).
   * - DR-6
     - Over-range on 1 beat in 15.99 gives 4 per 64-beat window, so a "more
       than 1 in 16" gate never rises.
     - high
     - Gate on 3 or more over-range beats in 64, with a hold-off.
     - Not built yet (health monitor).
   * - DR-7
     - L = 48 with ``axis_tready`` high: the late read pointer makes the room
       check refuse a block and drop data with no backpressure.
     - high
     - L is capped at 32, the FIFO depth minus the fill level.
     - ``stream_len32_full_rate`` and ``stream_len1_full_rate``
   * - DR-8
     - Changing L from 16 to 48 in the third beat of an admitted block
       overruns its reservation.
     - medium
     - L and M are latched at the anchor. A write while locked drops lock at
       the next block boundary.
     - ``stream_cfg_midblock``, ``stream_cfg_midblock_full_rate`` and ``stream_overlap_relock``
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
     - ``regs_sys_reset`` (stale acknowledge) and ``regs_adc_reset``, ``regs_sys_reset`` and the ``reset_*`` tests (no alarm from a reset)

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
   * - SR-1
     - One reset synchronizer per domain: an upset in its output flop clears
       all three copies of every protected word at once.
     - high
     - Three reset synchronizers per domain, one per copy, each its own
       instance. Crossing flags are triplicated and voted.
     - ``upset_reset_sync``
   * - SR-2
     - A short ``sys_rst_n`` during a bridge write clears the payload while the
       converter end still acts on the request, and a restarted tag lets the
       old acknowledge complete a new access.
     - high
     - The payload sits in flops that ``sys_rst_n`` does not clear, and after
       a system reset no access starts until the converter end confirms the
       old one has ended.
     - ``regs_sys_reset`` (short system reset during a converter-side write) and ``reset_sys_apb``
   * - SR-3
     - Two events of one kind in adjacent cycles flip the event toggle twice
       between mailbox copies, so no alarm is raised.
     - medium
     - A pending bit per event, and at most one toggle flip per
       acknowledged copy.
     - ``regs_alarms`` (two to four events in adjacent cycles)
   * - SR-4
     - Clipping bursts of 100 beats in 1,500 leave the loops ungated for
       most of the time, so coefficients wander about 12 steps in 2^20
       samples.
     - medium
     - A leaky over-range counter holds the gate while it is not empty. The
       rule is in the specification.
     - Not built yet (health monitor).
   * - SR-5
     - A snapshot written over APB can hold a gain of 1.5, which a later
       recovery copies into the coefficient.
     - medium
     - Snapshot writes are range-checked like coefficients, and values
       restored from a snapshot are clamped.
     - ``regs_clamps``. The restore clamp waits for the estimator.
