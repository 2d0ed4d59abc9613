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
     - 0x00020000
     - register map version
   * - 0x010
     - ``ALARM``
     - W1C
     - 0
     - sticky alarms, see `Alarms`_
   * - 0x014
     - ``ALARM_MASK``
     - RW
     - 0x00000FFF
     - bit set enables that alarm onto ``alarm_irq``, bits 31:12 read 0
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
       capture per sub-converter, bits 8:6 lock of the offset, gain and skew
       loops, bit 9 monitor gate, bits 12:10 the dead-input, over-range rate
       and fs/4 conditions, bit 13 any stuck bit, bit 14 any missing code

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
   * - 0x164
     - ``LOOP_CTRL``
     - RW
     - 0
     - bits 2:0 enable of the offset, gain and skew loops, bits 10:8 hold of
       the same loops, other bits read 0 and are ignored. In GO bits 2 and 10
       read 0 and are ignored
   * - 0x168
     - ``LOOP_ACQ``
     - RW
     - 0x000D0C0C
     - acquisition step exponent of the offset (bits 4:0), gain (bits 12:8)
       and skew (bits 20:16) loops, each 12 to 20
   * - 0x16C
     - ``LOOP_TRACK``
     - RW
     - 0x00141414
     - tracking step exponent, same layout, each 12 to 20
   * - 0x170
     - ``LOCK_CFG``
     - RW
     - 0x10000410
     - bits 7:0 lock block N_lock (2 to 255), bits 15:8 balance bound B
       (0 to N_lock), bits 31:24 alternation count (2 to 255), bits 23:16
       read 0 and are ignored
   * - 0x174
     - ``RUNAWAY_CFG``
     - RW
     - 8
     - bits 7:0 consecutive clamped steps that make a runaway (1 to 255),
       bits 31:8 read 0 and are ignored
   * - 0x178
     - ``MON_CFG``
     - RW
     - 0x00080C06
     - bits 3:0 log2 of the short window (4 to 8), bits 11:8 log2 of the
       long window (8 to 15), bits 23:16 clean windows of hold-off (1 to 255)
   * - 0x17C
     - ``MON_LEVEL``
     - RW
     - 0x00800010
     - bits 10:0 dead-input level in LSB, bits 23:16 fs/4 ratio threshold
       in units of 1/256 (1 to 255)
   * - 0x180
     - ``MON_OVR``
     - RW
     - 0xFFFF0003
     - bits 7:0 over-range beats per short window that raise the gate
       (1 to 255), bits 31:16 limit of the leaky over-range counter (1 to
       65535)
   * - 0x184
     - ``DWELL_CFG``
     - RW
     - 0x20040010
     - dwell D of the offset (bits 9:0), gain (bits 19:10) and skew (bits
       29:20) loops, each 1 to 1023, in steps. Gear g is held for D · 2^g
       steps
   * - 0x188
     - ``CHANGE_CFG``
     - RW
     - 0x00B00400
     - bits 11:0 change block length C (16 to 4095 steps), bits 27:16 change
       bound E (1 to C - 1 steps)
   * - 0x18C
     - ``CENTRE_CFG``
     - RW
     - 0x08000800
     - centring dead band of the gain set (bits 15:0) and of the skew set
       (bits 31:16), in raw units of the coefficient. A dead band under
       2 · 2^(20-a) lets the set swing by one common step every window
   * - 0x200
     - ``OVR_CAPTURE``
     - W1C
     - 0
     - bit k set when a sample of sub-converter k was over range since the
       bit was last cleared. A new over-range and a clear on the same edge
       leave the bit set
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
   * - 0x20C
     - ``SCRUB_COUNT``
     - RW
     - 0
     - bits 15:0 two-to-one corrections, bits 31:16 three-way recoveries,
       each saturating at 65535. A write with bit 0 set (byte strobe 0)
       clears the corrections, and one with bit 16 set (byte strobe 2) the
       recoveries. Other written values change nothing. A clear and a count
       on the same edge leave the count at zero
   * - 0x210
     - ``LOOP_SUMMARY``
     - RO
     - 0x00000008
     - bits 2:0 lock of the offset, gain and skew loops, bit 3 monitor gate
   * - 0x214
     - ``MON_STATUS``
     - RO
     - 0x00000008
     - conditions of the last short window: bit 0 dead input, bit 1
       over-range rate, bit 2 fs/4 tone. Bit 3 gate. Bits 7:4 stuck bit and
       bits 11:8 missing code per sub-converter, from the last long window.
       Bits 31:16 leaky over-range counter as it stands when read
   * - 0x218
     - ``MON_STUCK01``
     - RO
     - 0
     - stuck bits of sub-converter 0 (bits 11:0) and 1 (bits 27:16) from the
       last long window
   * - 0x21C
     - ``MON_STUCK23``
     - RO
     - 0
     - the same for sub-converters 2 and 3
   * - 0x220
     - ``MON_MISSING``
     - RO
     - 0
     - missing codes of sub-converter k in bits 8k+7:8k, bit j for the code
       whose three LSBs are j
   * - 0x240 + 4c
     - ``LOOP_STATE[c]``, c = 0..11
     - RO
     - 0x00000C00 (offsets, gains 1 to 3), 0x00000D00 (skews 1 to 3), 0
       (c = 4 and 8)
     - loop state of coefficient c (offsets 0 to 3, gains 4 to 7, skews 8 to
       11; in GO c = 8..11 are not mapped): bit 0 locked, bits 12:8 step
       exponent in use, bits 23:16 alternation run, bits 31:24 clamp run.
       g_0 and s_0 (c = 4 and 8) have no loop state and read 0
   * - 0x280 + 4c
     - ``LOOP_GEAR[c]``, c = 0..11
     - RO
     - 0
     - gear of coefficient c (bits 3:0), drop count (bits 7:4), dwell count
       (bits 29:12). Mapped like ``LOOP_STATE``, and c = 4 and 8 read 0

A write to a converter register with partial byte strobes is merged with the
current value (in the 32-bit form a read returns) at the converter-side write
cycle, and the merged value is then checked. Coefficient and snapshot values
are checked against the clamps in `Number formats`_: gain as an unsigned
32-bit number, offset and skew as signed 32-bit numbers. ``FRAME_CFG`` needs
1 ≤ L ≤ 32 and M ≥ 1. The loop and monitor words need every field inside
the range given in its row. Bits that a row does not name as a field are
ignored: they are stored as 0 and read 0, whatever was written. ``LOCK_CFG``
also needs B ≤ N_lock, and ``CHANGE_CFG`` needs E < C. Note that with an odd
N_lock and B = 0 no lock block can pass. In GO the skew fields of
``LOOP_ACQ``, ``LOOP_TRACK``, ``DWELL_CFG`` and ``CENTRE_CFG`` are stored and
checked as in GOS and have no effect. A ``MON_OVR`` count
above the short window's length never trips by itself, and the leaky level
still does. The reset value of ``LOOP_STATE[c]`` shows the acquisition exponent of its
loop type, 12 for offsets and gains and 13 for skews. The defaults of
``LOOP_ACQ``, ``LOOP_TRACK``, ``LOCK_CFG``, ``DWELL_CFG``, ``CHANGE_CFG`` and
``CENTRE_CFG`` were chosen with the NumPy loop
model (``dv/model/loop_model.py``).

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

Four writers share the store's single write port, in this priority order:
three-way recovery by the scrubber, APB writes through the register bridge,
estimator steps, and scrub rewrites. An APB write that loses to a recovery
is made on the next edge, so it lands after the recovery. An estimator write
that loses to a write of the same word is dropped, and one that loses to a
write of another word is made on a later edge, as described under
`Estimator`_. A scrub rewrite that loses is dropped.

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
   * - 4
     - dead input
     - a short window met the dead-input condition
   * - 5
     - over-range rate
     - a short window met the over-range rate condition
   * - 6
     - fs/4 tone
     - a short window met the fs/4 condition
   * - 7
     - stuck bit
     - a long window ended with any stuck bit
   * - 8
     - missing code
     - a long window ended with any missing code
   * - 9
     - runaway
     - a coefficient was restored from its snapshot after a runaway
   * - 10
     - TMR
     - the scrubber found a word whose three copies all differ
   * - 11
     - drop
     - a coefficient's change block ended with its net movement beyond the
       change bound

Converter-side events (every alarm but underflow) reach the system domain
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
   * - 14:12
     - lock of the offset, gain and skew loops
   * - 15
     - monitor gate
   * - 19:16
     - over-range capture per sub-converter
   * - 22:20
     - dead-input, over-range rate and fs/4 conditions of the last short
       window
   * - 23
     - any stuck bit in the last long window
   * - 24
     - any missing code in the last long window
   * - 31:25
     - 0

The frame lock, loop, monitor and over-range fields come from the latest status copy, so
they lag the converter domain by a few cycles of each clock. Until the first
copy after a system reset arrives they read 0, which shows the gate down
although it starts up. While the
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
and state machine is held in three copies with a bitwise majority voter. The
store words keep their own copies between writes and are repaired by the
scrubber (see `Scrubber`_). Every other protected register reloads each copy
from the vote on every clock, so a single upset in one copy is repaired on the
next edge. Either way a single upset in one copy changes no output. Each copy
has its own reset synchronizer, so an upset in one synchronizer clears only
one copy. Only the sample datapath, the monitor's sums, counts and
histograms, and the FIFO data are single copies, and an upset there corrupts
at most the samples that pass through the upset flop or one window's
statistics.

Every protected register is an ``elb_tmr_reg``, and every store word an
``elb_tmr_word``, whose copies are the instances
``u_copy_a``, ``u_copy_b`` and ``u_copy_c``, each holding its value in
``value_q``. An upset can be injected in simulation by forcing one bit of one
copy's ``value_q`` for one clock and releasing it. The table lists one register
of each kind, below the variant top's instance ``u_tiadc``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Instance below ``u_tiadc``
   * - store word i (coefficient, snapshot or configuration)
     - ``u_store.gen_word[i].u_word``
   * - estimator, monitor and scrubber state
     - every ``elb_tmr_reg`` below ``u_lms``, ``u_health_mon`` and
       ``u_scrubber``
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
and the system end's read data register. An upset in that synchronizer can clear
``status`` for one ``sys_clk`` cycle, and it recovers on the next.

Estimator
---------

The estimator learns the coefficients from the corrected output. Each loop
forms one decision per beat, sums the decisions over a window of 256 counted
beats, and at the end of the window moves each of its coefficients by one
step in the direction of the sum. Sub-converter 0 is the reference for gain
and skew, so g_0 and s_0 are not driven by decisions. Instead, each gain and
skew window ends with a common centring move that shifts all four
coefficients of the type by the same step when their summed deviation leaves
a dead band. All four offsets adapt. GO has the offset and gain loops only.

After lock, each coefficient gears down its step on a dwell schedule towards
the tracking exponent, and a long change-detection block climbs back up the
gears when the mismatch really changes.

Decisions
~~~~~~~~~

The estimator sees every corrected output beat y (12.4, after saturation)
whether or not the FIFO admits it. Within a beat, group j (j = 0..3) is lanes
4j to 4j+3, and y_k of a group is its sample of sub-converter k. sign(0) is
0, and ``|y|`` is exact (``|-32768| = 32768``). All arithmetic is on the
16-bit integers of y.

.. list-table::
   :header-rows: 1

   * - Loop
     - Decision of a beat for sub-converter k
     - Positive window sum
   * - offset, k = 0..3
     - Σ_j sign(y_k)
     - raises o_k, because y = g·x - o
   * - gain, k = 1..3
     - ``Σ_j sign(|y_0| - |y_k|)``
     - raises g_k
   * - skew, k = 1..3 (GOS)
     - ``Σ_j (|y_k - y_(k-1)| - |y_(k+1) - y_k|)``, where y_(k+1) of
       sub-converter 3 is y_0 of the next group, and for group 3 that is
       lane 0 of the next beat
     - lowers s_k, because a larger left gap means that sub-converter k
       samples late and y = v + s·d

A beat's offset and gain decision for one sub-converter lies in -4..4 and
their window sums in -1024..1024. The skew decision is a sum of magnitudes,
not of signs: each term lies in -65535..65535, a beat's decision in
-262140..262140, and the window sum is a signed 28-bit number.

The skew term of sub-converter 3 in group 3 of a beat (the boundary term,
which reads lane 0 of the next beat) is dropped, so that both of its
magnitudes count as 0, when the next beat is gated: when any over-range bit
of the next beat is set, or the monitor gate is up in the cycle in which the
next beat is at the datapath output. A clipped neighbour always shortens the
gap, so keeping such a term would push s_3 one way.

Counted beats and windows
~~~~~~~~~~~~~~~~~~~~~~~~~

Each loop type has its own window count and sums. With DP = 10 (GOS) or 5
(GO), the beat sampled on edge c is at the datapath output in the cycle after
edge c + DP - 1, and its decisions enter the sums on edge E(c) = c + DP + 4.
In the cycle in which the beat is at the datapath output, the estimator
samples the monitor gate (see `Health monitor`_) and the voted ``LOOP_CTRL``.
For one loop type the beat then is:

* cleared, when the type's enable bit is 0: the window count and sums go to
  zero and the type's coefficient states go to their reset state (below). A
  clear wins over a hold;
* skipped, when the beat is settling (below), or the hold bit is 1, or any
  over-range bit of the beat is set, or the monitor gate is up: nothing
  changes;
* for the skew loop only, also skipped when any over-range bit of the
  previous or the next beat is set, because the differentiator of this beat
  reads both of them;
* counted otherwise: its decisions are added to the sums and the count rises
  by one.

The window closes on the edge that counts its 256th beat, and the count and
sums restart at zero with the next counted beat. Offset and gain count the
same beats, so when both are enabled and not held they close together. The
skew window can close later, after over-range beats.

Step sequence
~~~~~~~~~~~~~

When one or more windows close on edge C, the estimator runs a step sequence
of slots, one per entry of this list for the loop types that closed, in this
order:

1. decision slots of the offsets 0..3
2. decision slots of the gains 1..3
3. centring slots of the gains 0..3
4. decision slots of the skews 1..3
5. centring slots of the skews 0..3

A slot takes one cycle, two when it also writes a snapshot, and more when it
waits for the write port. A slot that writes nothing still takes its cycle.
The close is registered first, so the first slot runs in the cycle after edge
C + 1 and its write lands on edge C + 2 at the earliest. Let W be the edge on
which the last slot of the sequence ends, whether or not that slot wrote.
Every beat whose decisions would enter on an edge in (C, W + S] is settling,
with S = DP + 5 = 15 in GOS and S = DP + 4 = 9 in GO. These are the beats
sampled up to edge W + 1 (GOS) or W (GO), so the next window counts only
beats that were corrected with every coefficient of the sequence in place.
GOS needs the extra beat because the differentiator of the beat sampled on
edge W + 1 still reaches back into the beat sampled on edge W.

A slot of coefficient c does, in one cycle, a read of the voted coefficient,
a step, a clamp and a write of all three copies through the store's write
port:

* direction: for a decision slot, the sign of the coefficient's window sum
  as it was latched at the close, mapped as in the table above. For a centring slot, the direction of its
  type (below). A zero gives no step: the slot writes nothing and changes no
  state.
* step: 2^(20-n) in the coefficient's raw unit. For a decision slot n is the
  coefficient's exponent in use (below) as it stood in the cycle before the
  slot's cycle, because the step size is prepared a cycle ahead. For a
  centring slot n is the common exponent of its type (below). 2^(20-n) is
  2^-n of relative gain, 2^-n of full scale (2^11 LSB) of offset, and 2^-n Ts
  of skew.
* clamp: the stepped value is limited to the coefficient's range in
  `Number formats`_. A decision step whose result equals either bound of the
  range is a clamped step.
* runaway: when a decision step makes the clamp run (consecutive clamped
  steps) reach ``RUNAWAY_CFG``, the slot writes the voted snapshot of c,
  limited to the coefficient's range, instead of the stepped value, raises
  the runaway alarm and returns the state of c to its reset state.
* idle: a slot whose loop type is disabled or held in the slot's cycle (the
  voted ``LOOP_CTRL`` of that cycle) writes nothing, changes no state and
  ends. The same holds for a snapshot cycle.
* arbitration: if a higher-priority writer wins the port in the slot's cycle
  and writes the same word, the step is dropped and the slot ends with no
  state change. If it writes another word, the slot waits and tries again on
  the next cycle, with a fresh read.

A snapshot that is due (below) is written in the next cycle of the same
decision slot. It copies the coefficient's voted value in that cycle into
the coefficient's snapshot word, and it follows the same arbitration rule.

Common centring
~~~~~~~~~~~~~~~

The deviation of the gain set is Σ_k (g_k - 1048576) and that of the skew set
Σ_k s_k, over k = 0..3, from the voted words as they stand in the cycle after
edge C. Both are registered on edge C + 1 with the close, so they are the
values before any slot of the sequence. If the deviation of a type is above
its dead band (``CENTRE_CFG``), every centring slot of that type steps down;
if it is below minus the dead band, every centring slot steps up; otherwise
its centring slots write nothing. The centring slots of a type also write
nothing in a window when, in the values registered on edge C + 1, any
coefficient of the set moved by the common step in the centring direction
would end at or beyond a bound of its range. Without this rule centring could
hold g_0 or s_0 at a bound for ever, where neither a clamp run nor a runaway
would ever see it, while the decision slots pushed the other three back.

The centring slot of sub-converter 0 is followed by a snapshot cycle, which
copies g_0 (or s_0) into its snapshot word like any other snapshot, when
every decision-driven coefficient of the type is LOCKED in the centring
slot's cycle and g_0 (s_0) is not at a bound. This keeps the snapshots of the
two reference coefficients in step with the set.

The common exponent of a type is the smallest exponent in use among its
decision-driven coefficients (gains 1..3 or skews 1..3), which is the
coarsest step, also registered on edge C + 1. Moving all four coefficients
by the same amount leaves the ratios of the gains almost unchanged (by at
most 12% of one step within the clamps, and about 6% at the ±3% mismatch of
the requirements) and shifts all skews by a pure delay, so centring adds
almost nothing to the interleaving error.

A centring step never changes a loop state. It does not count as a step for
the alternation run, the clamp run, the blocks or the dwell, it never makes
a snapshot due and it is never a runaway. It is limited to the clamp like
any other step.

Loop state
~~~~~~~~~~

Each decision-driven coefficient (offsets 0..3, gains 1..3 and skews 1..3)
has a state machine, ACQUIRE or LOCKED, with an alternation run, a clamp run,
a lock block (a step count and a net movement), a gear, a dwell count, a
change block (a step count and a net movement) and a drop count. Its reset
state is ACQUIRE with every counter, the gear and the drop count at zero.
g_0 and s_0 have no loop state.

The exponent in use is n = max(a, min(a + gear, t)), where a and t are the
loop type's fields of ``LOOP_ACQ`` and ``LOOP_TRACK``. D is the loop type's
field of ``DWELL_CFG``, and C and E are the change block length and bound of
``CHANGE_CFG``. Each decision step (after arbitration, not a runaway)
updates the state as follows. The tests of ACQUIRE, LOCKED and the gear use
the state before the step, and every test of a count or a net movement uses
the value after this step's own increment. For example, with N_lock = 32 the
lock block ends on its 32nd step, and the coefficient locks on the 16th
alternating step when the alternation count is 16:

1. The alternation run becomes 1 when it was 0 or when the direction equals
   the previous step's, and otherwise rises by one. The clamp run rises by one
   on a clamped step and goes to 0 otherwise. Both saturate at 255.
2. The lock block's step count rises by one and its net movement by +1 or
   -1. When the step count reaches or passes N_lock, the block ends: it
   passes when ``|net| ≤ B``, and both restart at zero.
3. In ACQUIRE, the coefficient locks when the alternation run reaches or
   passes the alternation count or when a lock block ends and passes. On
   lock, the gear, the dwell and both blocks restart at zero, and a
   snapshot is due. The dwell and the change block stay at zero in ACQUIRE.
4. In LOCKED, the change block's step count rises by one and its net
   movement by +1 or -1. When the step count reaches or passes C, the change
   block ends and both restart at zero. It is a drop when ``|net| > E``.
5. In LOCKED, while a + gear < t, the dwell rises by one, and when it
   reaches or passes D · 2^gear the gear rises by one and the dwell restarts
   at zero. While a + gear ≥ t the dwell stays at zero.
6. A drop wins over step 5. It raises the drop count by one (saturating at
   15) and the drop alarm. With a gear above zero, the gear falls by one and
   the dwell restarts at zero, and the coefficient stays LOCKED. At gear
   zero, the state returns to ACQUIRE with the alternation run, the lock
   block, the dwell and the change block at zero.
7. In LOCKED, a lock block that ends on a step that is not a drop makes a
   snapshot due, whether or not it passes. The lock block has no other
   effect in LOCKED.

A snapshot is never taken of a clamped step's result, so a snapshot is never
due on a step that ends at a bound, though the coefficient still locks on
such a step. The clamp run is compared with ``RUNAWAY_CFG`` as "reaches or
passes" too. Configuration written mid-block or mid-dwell applies from the
next step, so a dwell that already stands at or past a newly lowered
D · 2^gear raises the gear on the next step. Lowering t (or raising a) does
not lower the gear: the exponent in use is at most t at once, but a later
drop only takes effect on the step size once the gear is back under t - a.
Software that lowers t while a loop is locked should disable and re-enable
the loop type.

These events return a coefficient's state to its reset state: a runaway, an
APB write of the coefficient (which lands whatever the loop does), a clear of
its loop type, and a converter reset. When a clear of the loop type and a
step of one of its coefficients fall on the same edge, the state returns to
reset and the coefficient write still lands. Holding a loop type keeps its
window, sums and states as they are, so a hold freezes the dwell. Snapshot
words change only by these snapshots, APB writes and three-way recovery.

A loop type is locked when it is enabled and all its decision-driven
coefficients are LOCKED. ``LOOP_STATE[c]`` and ``LOOP_GEAR[c]`` show the state
of each coefficient, and ``LOOP_SUMMARY`` and the status word the lock of
each type. Disabling a loop type returns its coefficients' states to reset
but keeps the coefficients.

Lock says that a coefficient's steps no longer go one way, which happens
within about one step of the equilibrium of its acquisition gear. The error
that remains is removed by the gears after lock (see the loop model's table
in the design notes). A real change of the mismatch makes the steps go one
way again, so the change block drops a gear after C steps and keeps dropping
until the step is large enough to follow.

Health monitor
--------------

The monitor watches the raw samples at the sample port, one beat per cycle,
in short windows of 2^w beats (``MON_CFG``, 64 by default) and long windows
of 2^l beats (4,096 by default). It never stalls the datapath. After a
converter reset the first short and long windows start with the beat sampled
on the third rising edge of ``adc_clk`` after ``adc_rst_n`` rises, and then
follow one another without gaps. A short window's length is the
``MON_CFG`` value in force in the cycle after its first beat is sampled, and
a long window's the value in the cycle before its first beat is sampled. The
leaky counter's limit is read when it takes a beat, two edges after the beat
is sampled, so a limit lowered below the count takes effect on the next beat.

Short window
~~~~~~~~~~~~

The monitor works on offset-free samples x' = x - (o_k >>> 9), the raw sample
less the voted offset of its sub-converter in whole LSB, rounded down, with
o_k as it stands in the cycle after the beat is sampled. This keeps a common
offset from hiding a dead input or diluting an fs/4 tone once the offsets are
known. Over a short window the monitor sums, per sub-converter k, the level
``A_k = Σ|x'|`` of its samples. It also forms I = Σ(x'_0 - x'_2) and
Q = Σ(x'_1 - x'_3) over every group of every beat, with x'_k the group's
sample of sub-converter k, and A = A_0 + A_1 + A_2 + A_3. It counts R, the
beats with any over-range bit set. A leaky counter, which is not reset by
windows, gains 15 for each beat with any over-range bit and loses 1 for each
other beat, within 0 and the limit in ``MON_OVR``.

For the beat sampled on edge b that ends a short window, the window is
evaluated on edge b + 5, with the leaky counter after beat b. D, the count
and r are read in the cycle before edge b + 4, when the compares are
prepared, and the hold-off in the cycle before edge b + 5. The conditions
are:

* dead input: A_k < D · 2^(w+2) for any k, with D the level in ``MON_LEVEL``
  and w the window's own length;
* over-range rate: R ≥ the count in ``MON_OVR``, or the leaky counter is at
  least 240, or the over-range rate condition of the previous window held and
  the leaky counter is not zero. The leaky counter only climbs while
  over-range beats come more often than 1 in 16, so the level of 240 catches
  such a rate whatever the window length and count;
* fs/4 tone: ``256 (|I| + |Q|) > r A``, with r the ratio in ``MON_LEVEL``.

A lone tone at exactly fs/4 gives a ratio ``(|I| + |Q|) / A`` of 1, while a
wideband multitone gives a small one. Offsets that are not yet known look
like an fs/4 tone: a pattern of ±48 LSB on a -6 dBFS multitone reads about
87/256, under the default threshold of 128/256, but below about -9 dBFS the
pattern alone keeps the gate up. Software should then load starting offsets
before it enables the loops. A window that meets any condition is
bad. On a bad window the gate rises (or stays up) and the clean count goes to
zero. On a clean window with the gate up the clean count rises by one, and
when it reaches or passes the hold-off in ``MON_CFG`` the gate falls and the count goes
to zero. The gate is up after reset, so it first falls after the hold-off of
clean windows. The gate and the conditions change only on evaluation edges.
Each condition that holds raises its alarm event on its evaluation edge, and
the condition flags in ``MON_STATUS`` and the status word show the last
evaluated window.

Long window
~~~~~~~~~~~

The long window looks at the raw samples, not the offset-free ones. Over a
long window the monitor records, per sub-converter and bit, whether
that bit was seen both 0 and 1, and counts, per sub-converter, how often each
value of the three LSBs occurred. The long window is evaluated on edge b + 3
after its last beat b. A bit not seen both ways is stuck, and a value of the
three LSBs seen fewer than 2^(l-3) times (a quarter of its share of the
window's 2^(l+2) samples) is missing. The stuck and missing flags are held
until the next evaluation, and the stuck-bit and missing-code alarm events are
raised on an evaluation that finds any. These flags never gate the loops.

Scrubber
--------

Every store word (coefficients, snapshots and configuration) has three
copies that change only on a granted write, which lands in all three on one
edge. Consumers see the bitwise majority vote. The scrubber visits the words
one per cycle in index order, 0 to 35 and again (the indices of the store
words are their register offsets from 0x100 divided by 4), and covers every
word within 256 ``adc_clk`` cycles. It reads the three copies of a word on
one edge, compares them in the next cycle and makes its write, if any, on the
edge after that:

* all three copies agree: nothing;
* two agree and the third differs: the voted value is written back into all
  three copies as a scrub rewrite, and the correction count in
  ``SCRUB_COUNT`` rises by one when the rewrite lands;
* no two of the three copies are equal, which takes upsets in at least two
  copies: a three-way recovery writes a coefficient from its snapshot's vote
  in the cycle of the recovery write, limited to the coefficient's range, and
  a snapshot or configuration word to its reset value. The recovery count
  rises by one and the TMR alarm is raised.

A scrub rewrite or a recovery is cancelled, and the word is visited again on
the next pass, when the word was written by anyone else on the edge on which
the scrubber read its copies. A scrub rewrite is also cancelled when it loses
the write port. A recovery always wins the port, and an APB write that meets
it waits one edge and lands after it. So a scrub never writes back a stale
value. In GO the skew and skew snapshot words do not exist and their visits
do nothing.

Rules shared by the loop units
------------------------------

* A coefficient restored from its snapshot (after a runaway or a three-way
  disagreement) is limited to its coefficient's range on the way. APB writes
  to snapshot registers are range-checked like the coefficients, so the limit
  only matters for a snapshot corrupted inside the store.
* A converter reset returns the estimator, the monitor and the scrubber to
  their reset state, along with the store.
* The writes of the store can be watched in simulation at
  ``u_tiadc.u_store.write_valid``, ``write_index`` and ``write_data`` (the
  granted write of each ``adc_clk`` edge, in the 32-bit form a read returns)
  and ``write_source`` (0 recovery, 1 bridge, 2 estimator, 3 scrub). Word i
  is the ``elb_tmr_word`` instance ``u_tiadc.u_store.gen_word[i].u_word``,
  whose copies ``u_copy_a``, ``u_copy_b`` and ``u_copy_c`` hold ``value_q``
  at the word's stored width (the bits a read can show, from bit 0 up, with
  a signed word's sign bit at the top).
* The monitor gate can be watched at ``u_tiadc.u_health_mon.mon_lms_gate``
  and its events at ``u_tiadc.u_health_mon.mon_events`` (one-cycle pulses in
  the cycle after the evaluation edge, bit 0 dead input, 1 over-range rate,
  2 fs/4, 3 stuck bit, 4 missing code).
* The estimator's per-beat decisions and the held output beat are data
  registers with a single copy, like the sample datapath. An upset there can
  change one beat's decisions.
