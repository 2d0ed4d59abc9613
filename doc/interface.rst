Elbeuf-TIADC interface specification
====================================

Elbeuf-TIADC takes one beat of 16 converter samples per converter clock,
corrects offset and gain per sub-converter, corrects sampling skew in the GOS
variant, and delivers the corrected samples as framed 256-bit AXI4-Stream beats
in the system clock domain. This page gives everything that is visible at the
ports and registers. The reference model and the tests are written from it, and
where it and the RTL disagree, this page decides.

Two variants share one set of ports. GOS (``elb_tiadc_gos``) corrects gain,
offset and skew. GO (``elb_tiadc_go``) corrects gain and offset only, and has no
skew words.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Ports
   * - converter
     - ``adc_clk``, 80 MHz
     - ``adc_rst_n``
     - sample port, frame sync
   * - system
     - ``sys_clk``, 96 MHz
     - ``sys_rst_n``
     - APB4, AXI4-Stream, ``alarm_irq``, ``status``

The clocks are asynchronous to each other. Both resets are active low, assert
asynchronously and are released inside the block through a synchronizer in
their own domain, so logic leaves reset on the second rising edge after the
reset pin rises. What a reset of one domain alone does is given under
`Resets`_.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``adc_clk``
     - in
     - 1
     - converter clock, one beat per cycle
   * - ``adc_rst_n``
     - in
     - 1
     - converter domain reset, active low
   * - ``adc_sample``
     - in
     - 192
     - 16 samples, lane i in bits ``[12i+11:12i]``, two's complement
   * - ``adc_over_range``
     - in
     - 16
     - over-range flag of lane i in bit i
   * - ``adc_frame_sync``
     - in
     - 1
     - frame pulse from the payload timebase, marks the beat presented in the
       same cycle
   * - ``sys_clk``
     - in
     - 1
     - system clock
   * - ``sys_rst_n``
     - in
     - 1
     - system domain reset, active low
   * - ``apb_*``
     - 
     - 
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``,
       ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``, ``prdata[31:0]``,
       ``pready``, ``pslverr``
   * - ``axis_tvalid``, ``axis_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``axis_tdata``
     - out
     - 256
     - 16 corrected samples, lane i in bits ``[16i+15:16i]``
   * - ``axis_tuser``
     - out
     - 1
     - first beat of a block
   * - ``axis_tlast``
     - out
     - 1
     - last beat of a block
   * - ``alarm_irq``
     - out
     - 1
     - OR of the sticky alarms under the alarm mask, registered
   * - ``status``
     - out
     - 32
     - status word, registered, layout under `Status word`_

The sample port is sampled on every rising edge of ``adc_clk``. Lane i carries
sample 16b + i of beat b, so lane 0 is the oldest, and it comes from
sub-converter k = i mod 4. ``adc_sample`` and ``adc_over_range`` need no valid
signal, because the converter delivers a beat every cycle. A beat is numbered
by the ``adc_clk`` edge that sampled it.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range or clamp
   * - input sample x
     - signed 12 bit, 1 LSB
     - -2048 to 2047
   * - gain g_k
     - unsigned Q1.20 (21 bits)
     - 985662 to 1111490 (0.94 to 1.06), identity 1048576
   * - offset o_k
     - signed, output LSB with 9 fraction bits (17 bits)
     - -32768 to 32768 (±64 LSB), identity 0
   * - skew s_k
     - signed, aggregate sample period Ts with 20 fraction bits (16 bits)
     - -20971 to 20971 (±0.02 Ts), identity 0
   * - output sample y
     - signed 16 bit, 12.4 fixed point
     - -32768 to 32767, saturated

Register values are shown as integers. For example, a gain of 1.03 is written
as round(1.03 x 2^20) = 1080033, and an offset of -10.5 LSB as -5376.

Datapath arithmetic
-------------------

Every sample is corrected once, with the coefficients of its own beat. Round
half up means adding half of the dropped weight and then shifting right
arithmetically (which is a floor). The shift ``>>>`` below is arithmetic.

Coefficient set of a beat
  The voted gain, offset and skew words are sampled at the same ``adc_clk``
  edge at which the beat is sampled from the port. A store write (over APB or,
  later, by a loop step) that lands on edge w therefore applies to every beat
  sampled on edge w+1 or later, and never to part of a beat. The datapath
  uses rounded copies:

  * g_dp = (g + 16) >> 5, unsigned Q1.15 (16 bits)
  * s_dp = (s + 8) >>> 4, signed with 16 fraction bits, within ±1311

  The offset is used at full precision.

Gain and offset (both variants)
  For each sample x of sub-converter k:

  * p = x · g_dp, exact, 15 fraction bits
  * v_full = p - o_k · 2^6, exact, 15 fraction bits
  * v = (v_full + 2^10) >>> 11, 4 fraction bits, not saturated
    (``|v| < 2^16``)

  GO output: y = sat16(v), where sat16 clamps to -32768 and 32767.

Skew (GOS only)
  With v[j] the value of sample j as computed above, each corrected with its
  own beat's g and o:

  * D[j] = Σ_{m=1..K} H_m · (v[j+m] - v[j-m]), exact
  * d[j] = (D[j] + 2^(F-1)) >>> F, 4 fraction bits
  * c[j] = (s_dp[k] · d[j] + 2^15) >>> 16, 4 fraction bits, where s_dp[k] is
    the skew of sample j's sub-converter in the coefficient set of sample j's
    beat
  * y[j] = sat16(v[j] + c[j])

  K = 13 (27 taps) and F = 12, and the taps H_m are given in
  `Differentiator table`_ with the widths that hold every intermediate value.
  The
  samples v[j+m] of the next beat and v[j-m] of the previous beat enter with
  the coefficients of those beats, so when a coefficient changes between beats
  b and b+1, lane 15 of beat b sees v values of beat b+1 corrected with the new
  set, and lane 0 of beat b+1 sees values of beat b corrected with the old one.

  Note that y = v + s·d, with d the derivative per sample. A sub-converter
  that samples late by δ·Ts is corrected by s_k = -δ.

Over-range and frame-sync flags travel with their beat and do not change the
arithmetic. An over-range sample is corrected like any other.

Differentiator table
~~~~~~~~~~~~~~~~~~~~

.. include:: diff_table.rst

Latency
-------

The input-to-FIFO latency is a constant of each variant. It counts the
``adc_clk`` edges from the one that samples a beat at the port to the one that
writes it into the FIFO RAM, both included.

.. list-table::
   :header-rows: 1

   * - Variant
     - Latency
     - Beat sampled on edge n is written on edge
   * - GOS
     - 12
     - n + 11
   * - GO
     - 7
     - n + 6

The write is observable in simulation at the RAM wrapper's write port
(``u_tiadc.u_ram.wr_en`` and ``wr_data`` below the variant top). Between the
RAM and the stream the delay depends on the clock crossing and on
``axis_tready``.

Framing
-------

Software programs a block length L (1 to 32 beats) and a number of blocks per
frame M (1 to 65535) in the ``FRAME_CFG`` register. A frame is P = L · M
beats, so every frame boundary is a block boundary. The position of a beat is
its offset within the frame, 0 to P-1. A frame boundary is position 0 and a
block boundary is a position that is a multiple of L.

The aligner looks at the frame-sync flag of every beat, in beat order, and is
in one of three states.

.. list-table::
   :header-rows: 1

   * - State
     - Beat with a pulse
     - Beat at position 0 without a pulse
   * - SEARCH
     - the beat becomes the anchor: position 0, L and M latched from
       ``FRAME_CFG``, agreement count 0, state CONFIRM
     - (no position) nothing happens
   * - CONFIRM
     - at position 0 the agreement count rises by one, and at 4 the state is
       LOCKED from this beat on. At any other position the beat is a new
       anchor (count 0, L and M latched again)
     - missing pulse, back to SEARCH
   * - LOCKED
     - at position 0 nothing changes. At any other position the pulse has
       moved: lock is lost at this beat, the frame alarm is raised, and the
       beat is a new anchor in CONFIRM
     - missing pulse: lock is lost at this beat, the frame alarm is raised,
       state SEARCH

So lock is declared on the fifth pulse of a regular pulse train, which is the
fourth that agrees with the anchor, and that beat is the first beat of the
first locked frame. A beat is "locked" when the state after it is LOCKED,
which includes the beat that declares lock and excludes the beat that loses
it. The frame alarm is raised only for a moved or missing pulse in LOCKED.

A ``FRAME_CFG`` write acts on the first beat that reaches the aligner after
the store has been written, which is the beat it lands on. The aligner sits at
the end of the datapath, so for a write that lands in the store on edge w
this is the beat sampled on edge w - 9 in GOS and w - 4 in GO. A write in SEARCH
or CONFIRM returns the aligner to SEARCH after that beat, so a write that
lands on the beat that would have declared lock leaves that beat unlocked. A write while LOCKED keeps lock until
the next block boundary after the beat it lands on, and that boundary beat is
not locked: the state
becomes SEARCH there, any pulse on that beat is ignored, and no alarm is
raised. A moved or missing pulse before that boundary is handled as above and
cancels the pending drop. L and M are latched only when an anchor is taken, so
they never change inside a frame.

Blocks and the FIFO
-------------------

The corrected beats pass through a 64-entry clock-crossing FIFO. The FIFO
write side decides which beats enter it, one block at a time.

* A block starts at a locked beat on a block boundary. It is eligible when it
  starts a frame, or when the block just before it in the same locked frame
  was admitted.
* At an eligible block start, the write side checks that the FIFO has room for
  L entries, as seen through its synchronized copy of the read pointer. If so,
  the block is admitted: this beat and the next L-1 beats are written, the
  first tagged as block start and the last as block end.
* If not, the block is dropped whole. The overflow alarm is raised, the
  ``DROP_COUNT`` register counts it, and no later block of this frame is
  eligible. Writing resumes at the next frame start.
* An admitted block is always written to its full length, even if lock is lost
  during it. Only whole blocks ever enter the FIFO.
* A block start that arrives while an admitted block is still being written
  (possible only when lock is lost and regained within one block) is not
  eligible and is not counted as a drop. The blocks after it in that frame are
  not eligible either, and writing resumes at the next frame start.
* ``DROP_COUNT`` counts only blocks refused for lack of room. Beats that are
  not written because a domain is in reset are not counted.

The synchronized read pointer lags by a few converter cycles. Because L is at
most 32, which is the FIFO depth minus the fill level, a block of any legal
length is admitted whenever ``axis_tready`` stays high, so drops only happen
under backpressure.

The read side releases the block at the head of the FIFO when the FIFO holds
at least 16 entries (the fill level) or when the block's last beat has been
written, whichever comes first, both as seen through the synchronized write
pointers. A released block is streamed to its end. The next block waits for
its own release. With ``axis_tready`` high, every block then goes out without
a gap, because the system clock is faster than the converter clock.

If a released block's next beat has not arrived in the FIFO when the output
needs it, that is an underflow: ``axis_tvalid`` stays low until the beat
arrives, and the underflow alarm is raised. With the release rule above and
the stated clocks this does not happen in normal operation. It happens when
``adc_clk`` stops or slows down inside a released block, and the testbench
provokes it that way.

Stream
------

The stream follows AXI4-Stream. A beat transfers when ``axis_tvalid`` and
``axis_tready`` are both high on a rising edge of ``sys_clk``. While
``axis_tvalid`` is high and ``axis_tready`` is low, ``axis_tdata``,
``axis_tuser`` and ``axis_tlast`` hold, and ``axis_tvalid`` stays high. The
output can transfer a beat on every cycle.

Between lock and loss of lock, every block starts with ``axis_tuser``, has
exactly L beats and ends with ``axis_tlast``. Beat j of a block carries, in
lane i, y of sample 16(b+j) + i, where b is the beat number of the block's
first beat. The first block after lock starts at the beat that declared lock.
A block cut short by a converter reset ends without ``axis_tlast``, as stated
under `Resets`_.

Register map
------------

Addresses are byte addresses of 32-bit registers, and ``paddr[1:0]`` is
ignored. ``pprot`` is accepted and ignored. A write with ``pstrb`` all zero to a
writable register changes nothing, restarts nothing and completes normally.
A write-one-to-clear register clears the bits that are set in ``pwdata`` and
whose byte strobe is set.

System registers complete in the first cycle of the access phase, with no wait
state. Converter registers are carried to the converter domain by the register
bridge, and ``pready`` stays low until the converter side has answered. A
converter-side write lands in the store on one ``adc_clk`` edge after the
access phase begins and before ``pready`` is returned. A read returns the value
at one ``adc_clk`` edge in the same interval.

.. list-table:: System registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x454C4201 (GOS), 0x454C4200 (GO)
     - block identifier, bit 0 set when skew correction is present
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version
   * - 0x010
     - ``ALARM``
     - W1C
     - 0
     - sticky alarms, see `Alarms`_
   * - 0x014
     - ``ALARM_MASK``
     - RW
     - 0x0000000F
     - bit set enables that alarm onto ``alarm_irq``, bits 31:4 read 0
   * - 0x018
     - ``STATUS``
     - RO
     - 
     - the value of the ``status`` port
   * - 0x01C
     - ``CONV_STATUS``
     - RO
     - 0
     - last converter status copy: bits 1:0 frame state, bits 5:2 over-range
       capture per sub-converter

.. list-table:: Converter registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x100 + 4k
     - ``GAIN[k]``, k = 0..3
     - RW
     - 1048576
     - gain g_k, bits 20:0
   * - 0x110 + 4k
     - ``OFFSET[k]``
     - RW
     - 0
     - offset o_k, sign-extended to 32 bits
   * - 0x120 + 4k
     - ``SKEW[k]``
     - RW, GOS only
     - 0
     - skew s_k, sign-extended to 32 bits
   * - 0x130 + 4k
     - ``SNAP_GAIN[k]``
     - RW
     - 1048576
     - last-known-good snapshot of g_k
   * - 0x140 + 4k
     - ``SNAP_OFFSET[k]``
     - RW
     - 0
     - snapshot of o_k
   * - 0x150 + 4k
     - ``SNAP_SKEW[k]``
     - RW, GOS only
     - 0
     - snapshot of s_k
   * - 0x160
     - ``FRAME_CFG``
     - RW
     - 0x00010010
     - bits 5:0 block length L, bits 31:16 blocks per frame M, bits 15:6
       read 0 and are ignored
   * - 0x200
     - ``OVR_CAPTURE``
     - W1C
     - 0
     - bit k set when a sample of sub-converter k was over range since the
       bit was last cleared
   * - 0x204
     - ``FRAME_STATUS``
     - RO
     - 0x00011000
     - bits 1:0 aligner state (0 SEARCH, 1 CONFIRM, 2 LOCKED), bits 4:2
       agreement count (4 while locked), bits 13:8 latched L, bits 31:16
       latched M
   * - 0x208
     - ``DROP_COUNT``
     - RO
     - 0
     - blocks dropped for lack of room, saturating at 65535

A write to a converter register with partial byte strobes is merged with the
current value (in the 32-bit form a read returns) at the converter-side write
cycle, and the merged value is then checked. Coefficient and snapshot values
are checked against the clamps in `Number formats`_: gain as an unsigned
32-bit number, offset and skew as signed 32-bit numbers. ``FRAME_CFG`` needs
1 ≤ L ≤ 32 and M ≥ 1.

The access returns ``pslverr`` with no change anywhere in these cases:

* an address that is not in the tables (in GO, the skew and skew snapshot
  addresses too)
* a write to a read-only register
* a merged value outside its clamp or legal range
* a converter-side access that starts while the converter domain is in reset
  or before it has linked up again after a reset
* a converter-side access during which the converter domain enters reset,
  when the converter side had not yet answered. If it had answered, the access
  may complete either way, and a write that landed is then undone by the reset

Note that a ``FRAME_CFG`` write restarts frame alignment as described under
`Framing`_, even when it writes the value already there.

Two writers can meet on one store word. An APB write and any internal update
of the same word on the same edge: the APB write lands and the internal update
of that word is dropped. In this release the register bridge is the only
writer of the store.

Alarms
------

.. list-table::
   :header-rows: 1

   * - Bit
     - Alarm
     - Raised when
   * - 0
     - overflow
     - a block was dropped for lack of room
   * - 1
     - underflow
     - a released block ran out of data
   * - 2
     - frame
     - lock was lost to a moved or missing pulse
   * - 3
     - over-range
     - a beat had any over-range bit set

Converter-side events (overflow, frame, over-range) reach the system domain
through a status copy that is repeated continuously. Several events of one
kind between two copies raise the alarm once, and never zero times. A set and a
write-one-to-clear of the same alarm bit in one cycle leave it set.
``alarm_irq`` is the OR of ``ALARM & ALARM_MASK``, registered. A reset of
either domain raises no alarm by itself.

Status word
-----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 6:0
     - FIFO level seen by the read side, 0 to 64
   * - 7
     - ``ALARM`` overflow bit
   * - 8
     - ``ALARM`` underflow bit
   * - 9
     - frame locked
   * - 10
     - converter domain ready: out of reset and linked to the system side
   * - 11
     - stream active: the read side is inside a released block
   * - 15:12
     - 0, reserved for loop lock states and the loop gate
   * - 19:16
     - over-range capture per sub-converter
   * - 31:20
     - 0

The frame lock and over-range fields come from the latest status copy, so
they lag the converter domain by a few cycles of each clock. While the
converter domain is in reset they keep the last copy received.

Resets
------

.. list-table::
   :header-rows: 1

   * - Event
     - Converter side
     - System side
   * - ``adc_rst_n`` alone
     - every converter register and coefficient returns to its reset value,
       frame lock is lost
     - the FIFO is emptied. A beat that ``axis_tvalid`` is presenting stays
       until ``axis_tready`` takes it, and the rest of that block is
       discarded, so the block ends without ``axis_tlast``. Converter-side
       APB accesses return ``pslverr``. No alarm is raised
   * - ``sys_rst_n`` alone
     - coefficients, configuration and frame lock are kept. Writing into the
       FIFO stops, and resumes at the first frame start after the system side
       is back
     - system registers return to their reset values, the FIFO is empty,
       ``axis_tvalid`` is low, and no APB transfer completes

After a converter reset, the aligner ignores the frame pulses of every beat
sampled before its reset ended, which are the beats sampled while
``adc_rst_n`` was low and on the first two rising edges after it rose. The
first pulse it can take as an anchor is the one presented on the third rising
edge of ``adc_clk`` after ``adc_rst_n`` rises.

The two FIFO sides restart together. Each side, while or after it was in
reset, waits until the other side has acknowledged that its own pointers are
cleared, so this also holds for a reset pulse shorter than a synchronizer
delay. After a converter reset, the first block on the stream starts with
``axis_tuser`` at a frame start after lock has been regained.

The register bridge follows the same rule. After ``sys_rst_n``, no
converter-side access starts until the converter side has confirmed that any
access from before the reset has ended. A converter-side write that was in
flight when ``sys_rst_n`` asserted is either performed in full or not at all.
After ``adc_rst_n``, converter-side accesses return ``pslverr`` until the
converter side is back and linked. An access in the first cycle after either
reset ends therefore completes, possibly after wait states, with a defined
result: a system register access behaves normally, and a converter register
access either succeeds or returns ``pslverr`` with no change.

Protected state
---------------

Every coefficient, snapshot, configuration word, counter, pointer, tag, flag
and state machine is held in three copies with a bitwise majority voter, and
each copy reloads from the vote on every clock. A single upset in one copy
therefore changes no output and is repaired on the next edge. Each copy has
its own reset synchronizer, so an upset in one synchronizer clears only one
copy. Only the sample datapath and the FIFO data are single copies, and an
upset there corrupts at most the samples that pass through the upset flop.

Every protected register is an ``elb_tmr_reg`` whose copies are the instances
``u_copy_a``, ``u_copy_b`` and ``u_copy_c``, each holding its value in
``value_q``. An upset can be injected in simulation by forcing one bit of one
copy's ``value_q`` for one clock and releasing it. The table lists one register
of each kind, below the variant top's instance ``u_tiadc``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Instance below ``u_tiadc``
   * - coefficient word (gain of sub-converter 1)
     - ``u_store.gen_word[1].gen_gain.u_word``
   * - configuration word (``FRAME_CFG``)
     - ``u_store.gen_word[24].gen_config.u_word``
   * - aligner state and counters
     - ``u_frame_align.u_state_reg``, ``u_frame_align.u_beat_pos_reg``,
       ``u_frame_align.u_block_pos_reg``
   * - write side: beats left in the block, write pointer, tag of entry 5
     - ``u_fifo_wr.u_remain``, ``u_fifo_wr.u_wr_ptr``,
       ``u_fifo_wr.gen_tag[5].u_tag``
   * - read side: read pointer, release state
     - ``u_fifo_rd.u_rd_ptr``, ``u_fifo_rd.u_active``
   * - FIFO reset link
     - ``u_fifo_wr.u_link.u_req``, ``u_fifo_rd.u_link.u_ack``
   * - bridge and mailbox state, converter end
     - ``u_reg_bridge.u_bridge_control``, ``u_reg_bridge.u_mailbox_control``
   * - bridge and mailbox state, system end
     - ``u_apb_regs.u_bridge_control``, ``u_apb_regs.u_mailbox_control``
   * - alarms and mask
     - ``u_apb_regs.u_alarm``, ``u_apb_regs.u_alarm_mask``

Every signal that crosses between the domains (FIFO pointers, reset link
flags, bridge and mailbox handshakes) passes through three synchronizers, one
per copy, and is voted on arrival. Each synchronizer is an ``elb_sync``
instance with the flops ``meta_q`` and ``sync_q``, so an upset in any one of
them is outvoted as well.

The reset synchronizer of copy i in each domain is
``u_adc_reset_sync.gen_copy[i].u_sync`` or
``u_sys_reset_sync.gen_copy[i].u_sync``, with its output flop ``sync_q``.
Forcing ``sync_q`` of one of them low for one clock resets one copy of every
protected register of that domain, which the other two copies outvote. A few
single-copy registers take the reset of copy 0: the ``status`` output register
and the bridge's read data registers. An upset in that synchronizer can clear
``status`` for one ``sys_clk`` cycle, and it recovers on the next.

Rules for the loop units
------------------------

The LMS estimator, the health monitor and the scrubber are not in this
release. Their rules below are fixed now because they bind the registers and
the store that are already built.

* A coefficient restored from its snapshot (after a runaway or a three-way
  disagreement) is clamped to its coefficient's range on the way. APB writes
  to snapshot registers are already range-checked like the coefficients, so
  the clamp only matters for a snapshot corrupted inside the store.
* The over-range gate does not rely on fixed windows alone. A leaky counter
  gains 15 for every beat with an over-range bit and loses 1 for every clean
  beat, saturating at 2^16 - 1. Once the over-range gate has risen, it stays
  up until this counter is empty and the clean-window hold-off has passed. A
  burst pattern above 1 in 16 (for example 100 over-range beats in every
  1,500) then keeps the loops gated for the whole pattern.
* An internal update and an APB write of the same word on the same edge: the
  APB write lands and the update is dropped. Three-way recovery has priority
  over both.
