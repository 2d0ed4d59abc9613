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
     - Domain
     - Description
   * - ``adc_clk``
     - in
     - 1
     - converter
     - converter clock, one beat per cycle
   * - ``adc_rst_n``
     - in
     - 1
     - converter
     - converter domain reset, active low, asynchronous
   * - ``adc_sample``
     - in
     - 192
     - converter
     - 16 samples, lane i in bits ``[12i+11:12i]``, two's complement
   * - ``adc_over_range``
     - in
     - 16
     - converter
     - over-range flag of lane i in bit i
   * - ``adc_frame_sync``
     - in
     - 1
     - converter
     - frame pulse from the payload timebase, marks the beat presented in the
       same cycle
   * - ``sys_clk``
     - in
     - 1
     - system
     - system clock
   * - ``sys_rst_n``
     - in
     - 1
     - system
     - system domain reset, active low, asynchronous
   * - ``apb_psel``
     - in
     - 1
     - system
     - APB4 select
   * - ``apb_penable``
     - in
     - 1
     - system
     - APB4 enable, high in the access phase
   * - ``apb_pwrite``
     - in
     - 1
     - system
     - 1 for a write, 0 for a read
   * - ``apb_paddr``
     - in
     - 12
     - system
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - system
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - system
     - byte strobes of a write, bit i for ``pwdata[8i+7:8i]``
   * - ``apb_pprot``
     - in
     - 3
     - system
     - protection type, accepted and ignored
   * - ``apb_prdata``
     - out
     - 32
     - system
     - read data, valid in the cycle in which ``apb_pready`` is high for a
       read with ``apb_pslverr`` low
   * - ``apb_pready``
     - out
     - 1
     - system
     - ends the access phase, low for wait states
   * - ``apb_pslverr``
     - out
     - 1
     - system
     - error response, valid while ``apb_pready`` is high
   * - ``axis_tvalid``
     - out
     - 1
     - system
     - AXI4-Stream beat valid
   * - ``axis_tready``
     - in
     - 1
     - system
     - AXI4-Stream beat accepted by the sink
   * - ``axis_tdata``
     - out
     - 256
     - system
     - 16 corrected samples, lane i in bits ``[16i+15:16i]``, undefined while
       ``axis_tvalid`` is low
   * - ``axis_tuser``
     - out
     - 2
     - system
     - bit 0 on the first beat of every block, bit 1 (the break mark) with bit
       0 on the first block after a break in the sample sequence (see
       `Stream`_)
   * - ``axis_tlast``
     - out
     - 1
     - system
     - last beat of a block
   * - ``alarm_irq``
     - out
     - 1
     - system
     - OR of the sticky alarms under the alarm mask, registered
   * - ``status``
     - out
     - 32
     - system
     - the value of the ``STATUS`` register, registered

The inputs of each domain are sampled on rising edges of its clock. The
AXI4-Stream outputs, ``alarm_irq`` and ``status`` are driven from flops. The APB4 slave follows the AMBA APB
protocol, and the AXI4-Stream master the AXI4-Stream protocol, with the rules
given under `Register map`_ and `Stream`_.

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
* An admitted block whose first beat does not follow a written beat carries
  the break mark, as stated under `Break mark`_.

The synchronized read pointer lags by a few converter cycles. Because L is at
most 32, which is the FIFO depth minus the fill level, a block of any legal
length is admitted whenever ``axis_tready`` stays high, so drops only happen
under backpressure.

The read side releases the block at the head of the FIFO when the FIFO holds
at least 16 entries (the fill level) or when the block's last beat has been
written, whichever comes first, both as seen through the synchronized write
pointers. A released block is streamed to its end. The next block waits for
its own release. With ``axis_tready`` high, every block then goes out without
a gap, because the system clock is faster than the converter clock. With
``axis_tready`` high and the block before it sent, the first beat of a
released block is presented within 6 ``sys_clk`` cycles of the ``adc_clk``
edge that writes the beat that meets the release rule.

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

Break mark
~~~~~~~~~~

A block count alone cannot show samples that never arrived, because the block
after a gap still starts exactly L beats after the previous block's first
beat. ``axis_tuser[1]`` therefore marks the first block after a break in the
sample sequence. The mark is decided when the block is admitted: a block
admitted at beat b carries it when beat b - 1 was not written into the FIFO.
Admitted blocks are written whole, so a block without the mark always starts
with the beat right after the last beat of the block written before it.

In terms of events, the mark is set on

* the first block written after lock is declared, unless it starts with the
  beat right after the last beat of the block written before it. This
  includes the first block after every loss of lock, after a ``FRAME_CFG``
  write has dropped lock, and after a converter reset,
* the first block written after a dropped block, which is at the next frame
  start at the earliest,
* the first block written after a system reset, once the two FIFO sides have
  linked up again (a system reset keeps frame lock, so this block starts at a
  frame start while lock is held), and
* the first block written after a converter reset.

When several of these meet, the block carries one mark, and the mark is never
lost: it goes on the first block that is actually written after the break.
Some examples follow.

* Lock is declared and the first block after it finds no room. That block is
  dropped, nothing of it reaches the stream, and the block admitted at the
  next frame start with room carries the mark.
* A block is dropped and lock is lost before the next frame start. The first
  block after lock returns carries the mark.
* Lock is lost inside an admitted block. That block is still written to its
  end and carries the mark only if it started after a break itself. The next
  block written, after lock returns, carries it, unless lock returned inside
  that block and the next block starts right after its last beat.
* A system or converter reset arrives while a block is on the stream. The
  blocks in the FIFO are discarded as stated under `Resets`_, and the first
  block on the stream after the reset carries the mark, whether or not the
  block before it ended with ``axis_tlast``.

``axis_tuser[1]`` is never high without ``axis_tuser[0]``, and it holds with
the rest of the beat while ``axis_tready`` is low. Backpressure that drops no
block and an underflow lose no sample, so neither sets the mark.

Performance targets
-------------------

The block must meet the targets below. The test input for convergence and
spurs is a multitone of tones spread over 0.05 to 0.45 fs at -6 dBFS
composite peak, with random mismatches of up to ±3% gain, ±48 LSB offset and
±1% of Ts skew per sub-converter, noise and 12-bit quantization, and every
register at its reset value except ``FRAME_CFG`` and ``LOOP_CTRL``.

While the loops run, every tone of the test multitone is detuned from the
bins of the 16,384-point record by 0.1 to 0.4 of a bin (a different fraction
per tone). The tones sit exactly on bins only for the records that measure
the spurs, which are taken with every loop held. Tones on bins repeat every
16,384 samples, a multiple of 4, so each beat boundary would see a fixed set
of phases and the gap magnitudes of the skew decision would carry a fixed
bias of 0.1 to 0.6% of Ts (about 10% for a pair of tones mirrored about
fs/4).

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
   * - input-to-FIFO latency
     - at most 14 ``adc_clk`` cycles, a constant of each variant (see
       `Latency`_)
   * - correction error
     - every output sample within 1 LSB of a floating-point correction with
       the same coefficients
   * - lock
     - every enabled loop type locked within 2^21 samples
   * - interleaving spurs (GOS)
     - at or below -66 dBc after 2^30 samples with the loops running, on a
       16,384-point FFT of the output averaged coherently over 16 consecutive
       records with every loop held. An image spur is measured against the
       tone that produces it, and an offset spur at a multiple of fs/4
       against the total signal power. The figure of a single record and
       both figures after 2^28 samples are reported beside it
   * - robustness
     - with the input removed, over-range on more than 1 beat in 16, or a
       lone tone at fs/4, no coefficient moves by more than 4 steps in 2^20
       samples, and the matching alarm is set within 4,096 ``adc_clk``
       cycles of the condition starting
   * - scrub
     - every protected word's three copies agree again within 256 ``adc_clk``
       cycles of a single upset (see `Scrubber`_)
   * - re-convergence
     - after the loops have settled (2^27 samples), a step of +0.5% gain or
       +0.3% of Ts skew on one sub-converter is corrected to within twice the
       settled residual of that coefficient within 2^27 samples of the step

Departures from the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two rules above and in `Estimator`_ differ from the requirements. Both
come from the loop model and the design review (review SR-3 and SR-5).

.. list-table::
   :header-rows: 1

   * - Departure
     - Reason
   * - the skew loop's reference is the mean of the skew set, not
       sub-converter 0. s_0 takes its own decision like s_1 to s_3, and
       centring holds the set's mean within its dead band. Sub-converter 0
       stays the reference of the gain loop
     - the skew decision of sub-converter k follows 2 s_k - s_(k-1) -
       s_(k+1), a Laplacian on the ring of four sub-converters. With s_0
       pinned, the mode in which s_1 to s_3 move together against s_0 has
       an eigenvalue of 0.59 against 2 for a lone coefficient and set the
       worst seeds of the spur figure. With s_0 deciding, the modes have
       eigenvalues 2, 2 and 4 and the slow one settles about three times
       faster. The mean itself is a pure delay of the whole stream by a
       fraction of a sample and adds no interleaving error
   * - the spur figure is averaged coherently over 16 records and taken
       after 2^30 samples
     - a single record of the test multitone reads -69.5 to -71.7 dBc at the
       image bins from noise and quantization alone, so a true -66 dBc spur
       reads about -64.8 dBc, and up to -62 dBc when the noise adds in phase.
       Averaging 16 records with the tones on bins lowers the noise in each
       bin by 12 dB, leaves every spur as it is and puts the floor without
       mismatch near -82 dBc. With tracking exponents near 20 the gears
       reach their last step after about 2^27.7 samples, and the loops need
       about as long again to settle there. The target stays -66 dBc

Register map
------------

Addresses are byte addresses of 32-bit registers, and ``paddr[1:0]`` is
ignored. ``pprot`` is accepted and ignored. The access types are:

.. list-table::
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RO
     - value
     - returns ``pslverr``, changes nothing
   * - RW
     - value
     - the bytes under ``pstrb`` are written
   * - W1C
     - value
     - each bit written as 1 under its byte strobe is cleared, others kept
   * - CLR
     - value
     - a field is cleared to 0 when its lowest bit is written as 1 under its
       byte strobe, other written values change nothing

A write with ``pstrb`` all zero to a writable register changes nothing,
restarts nothing and completes normally. Bits that no field covers read 0,
and writes to them are ignored.

System registers complete in the first cycle of the access phase, with no wait
state. A read returns the value before the ``sys_clk`` edge that ends the
access, and a write takes effect on that edge. Converter registers are
carried to the converter domain by the register bridge, and ``pready`` stays
low until the converter side has answered. With both domains out of reset and
linked, a converter-side access completes within 6 ``sys_clk`` cycles and 4
``adc_clk`` cycles of the start of its access phase, or within 8 of each when
it starts while the bridge is still clearing the previous converter-side
access. A three-way recovery that takes the store's write port first adds one
``adc_clk`` cycle to a write. A converter-side write lands in the
store on one ``adc_clk`` edge after the access phase begins and before
``pready`` is returned. A read returns all 32 bits as they stood just before
one ``adc_clk`` edge in the same interval, so a count that changes during the
read (``DROP_COUNT``, ``SCRUB_COUNT``, the leaky counter in ``MON_STATUS``)
can be read before or after that change, but never as a mix of the two.

System registers take their reset values on ``sys_rst_n``, and a converter
reset leaves ``ALARM`` and ``ALARM_MASK`` as they are. ``STATUS`` and
``CONV_STATUS`` show the converter side as described under `Status word`_ and
`Resets`_. Converter registers take their reset values on ``adc_rst_n`` and
keep their values through ``sys_rst_n``. ``ID`` and ``VERSION`` are
constants.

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
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version, 1.0
   * - 0x010
     - ``ALARM``
     - W1C
     - 0
     - sticky alarms
   * - 0x014
     - ``ALARM_MASK``
     - RW
     - 0x00000FFF
     - alarm enables onto ``alarm_irq``
   * - 0x018
     - ``STATUS``
     - RO
     - 0
     - status word, the value of the ``status`` port
   * - 0x01C
     - ``CONV_STATUS``
     - RO
     - 0
     - last converter status copy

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
     - gain g_k
   * - 0x110 + 4k
     - ``OFFSET[k]``, k = 0..3
     - RW
     - 0
     - offset o_k
   * - 0x120 + 4k
     - ``SKEW[k]``, k = 0..3
     - RW
     - 0
     - skew s_k, GOS only
   * - 0x130 + 4k
     - ``SNAP_GAIN[k]``, k = 0..3
     - RW
     - 1048576
     - last-known-good snapshot of g_k
   * - 0x140 + 4k
     - ``SNAP_OFFSET[k]``, k = 0..3
     - RW
     - 0
     - snapshot of o_k
   * - 0x150 + 4k
     - ``SNAP_SKEW[k]``, k = 0..3
     - RW
     - 0
     - snapshot of s_k, GOS only
   * - 0x160
     - ``FRAME_CFG``
     - RW
     - 0x00010010
     - block length and blocks per frame
   * - 0x164
     - ``LOOP_CTRL``
     - RW
     - 0
     - loop enables and holds
   * - 0x168
     - ``LOOP_ACQ``
     - RW
     - 0x000D0C0C
     - acquisition step exponents
   * - 0x16C
     - ``LOOP_TRACK``
     - RW
     - 0x00141414
     - tracking step exponents
   * - 0x170
     - ``LOCK_CFG``
     - RW
     - 0x10000410
     - lock rule
   * - 0x174
     - ``RUNAWAY_CFG``
     - RW
     - 0x00000008
     - runaway rule
   * - 0x178
     - ``MON_CFG``
     - RW
     - 0x00080C06
     - monitor windows and hold-off
   * - 0x17C
     - ``MON_LEVEL``
     - RW
     - 0x00800010
     - dead-input level and fs/4 threshold
   * - 0x180
     - ``MON_OVR``
     - RW
     - 0xFFFF0003
     - over-range rate rule
   * - 0x184
     - ``DWELL_CFG``
     - RW
     - 0x20040010
     - gear dwell of each loop type
   * - 0x188
     - ``CHANGE_CFG``
     - RW
     - 0x00B00400
     - change detection block
   * - 0x18C
     - ``CENTRE_CFG``
     - RW
     - 0x08000800
     - centring dead bands
   * - 0x190
     - ``ALPHA_CFG``
     - RW
     - 0x00C48281
     - gain-leak term of the skew decision
   * - 0x200
     - ``OVR_CAPTURE``
     - W1C
     - 0
     - over-range capture
   * - 0x204
     - ``FRAME_STATUS``
     - RO
     - 0x00011000
     - aligner state
   * - 0x208
     - ``DROP_COUNT``
     - RO
     - 0
     - blocks dropped for lack of room
   * - 0x20C
     - ``SCRUB_COUNT``
     - CLR
     - 0
     - scrubber counts
   * - 0x210
     - ``LOOP_SUMMARY``
     - RO
     - 0x00000008
     - loop lock and gate
   * - 0x214
     - ``MON_STATUS``
     - RO
     - 0x00000008
     - monitor conditions and flags
   * - 0x218
     - ``MON_STUCK01``
     - RO
     - 0
     - stuck bits of sub-converters 0 and 1
   * - 0x21C
     - ``MON_STUCK23``
     - RO
     - 0
     - stuck bits of sub-converters 2 and 3
   * - 0x220
     - ``MON_MISSING``
     - RO
     - 0
     - missing codes
   * - 0x240 + 4c
     - ``LOOP_STATE[c]``, c = 0..11
     - RO
     - 0x00000C00 (offset), 0x00000C00 (gain), 0x00000D00 (skew),
       0 (reference)
     - loop state of coefficient c
   * - 0x280 + 4c
     - ``LOOP_GEAR[c]``, c = 0..11
     - RO
     - 0
     - gear of coefficient c

Coefficient c of ``LOOP_STATE[c]`` and ``LOOP_GEAR[c]`` is an offset for
c = 0..3, a gain for c = 4..7 and a skew for c = 8..11, sub-converter c mod 4.
The reset column names them by kind, and the reference is g_0 (c = 4), which
has no loop state and reads 0. s_0 (c = 8) is a skew like the others. In GO
the ``SKEW``, ``SNAP_SKEW``, ``LOOP_STATE`` and ``LOOP_GEAR`` addresses of the
skews (c = 8..11) are not mapped.

Register fields
~~~~~~~~~~~~~~~

Field values are unsigned unless the table says signed. A signed field reads
sign-extended to bit 31.

============= ===== ============= ====== ============== =========================================
Register      Bits  Field         Access Reset          Description
============= ===== ============= ====== ============== =========================================
ID            31:8  NAME          RO     0x454C42       "ELB" in ASCII
ID            0     SKEW          RO     1 (GOS),       1 when skew correction is present
                                         0 (GO)
VERSION       31:16 MAJOR         RO     1              major version
VERSION       15:0  MINOR         RO     0              minor version
ALARM         0     OVERFLOW      W1C    0              a block was dropped for lack of room
ALARM         1     UNDERFLOW     W1C    0              a released block ran out of data
ALARM         2     FRAME         W1C    0              lock was lost to a moved or missing pulse
ALARM         3     OVER_RANGE    W1C    0              a beat had any over-range bit set
ALARM         4     DEAD          W1C    0              a short window met the dead-input
                                                        condition
ALARM         5     OVR_RATE      W1C    0              a short window met the over-range rate
                                                        condition
ALARM         6     FS4           W1C    0              a short window met the fs/4 condition
ALARM         7     STUCK         W1C    0              a long window ended with any stuck bit
ALARM         8     MISSING       W1C    0              a long window ended with any missing code
ALARM         9     RUNAWAY       W1C    0              a coefficient was restored from its
                                                        snapshot after a runaway
ALARM         10    TMR           W1C    0              the scrubber found a word whose three
                                                        copies all differ
ALARM         11    DROP          W1C    0              a change block ended with its net movement
                                                        beyond the change bound
ALARM_MASK    11:0  ENABLE        RW     0xFFF          bit i enables ``ALARM`` bit i
STATUS        6:0   LEVEL         RO     0              FIFO level seen by the read side, 0 to 64
STATUS        7     OVERFLOW      RO     0              ``ALARM`` overflow bit
STATUS        8     UNDERFLOW     RO     0              ``ALARM`` underflow bit
STATUS        9     FRAME_LOCK    RO     0              frame locked
STATUS        10    CONV_READY    RO     0              converter domain out of reset and linked
                                                        to the system side
STATUS        11    STREAM_ACTIVE RO     0              the read side is inside a released block
STATUS        14:12 LOOP_LOCK     RO     0              lock of the offset, gain and skew loops
STATUS        15    GATE          RO     0              monitor gate
STATUS        19:16 OVER_RANGE    RO     0              over-range capture, bit k for
                                                        sub-converter k
STATUS        20    DEAD          RO     0              dead-input condition of the last short
                                                        window
STATUS        21    OVR_RATE      RO     0              over-range rate condition of the last
                                                        short window
STATUS        22    FS4           RO     0              fs/4 condition of the last short window
STATUS        23    STUCK         RO     0              any stuck bit in the last long window
STATUS        24    MISSING       RO     0              any missing code in the last long window
CONV_STATUS   1:0   FRAME         RO     0              aligner state, as in ``FRAME_STATUS``
CONV_STATUS   5:2   OVER_RANGE    RO     0              over-range capture per sub-converter
CONV_STATUS   8:6   LOOP_LOCK     RO     0              lock of the offset, gain and skew loops
CONV_STATUS   9     GATE          RO     0              monitor gate
CONV_STATUS   10    DEAD          RO     0              dead-input condition
CONV_STATUS   11    OVR_RATE      RO     0              over-range rate condition
CONV_STATUS   12    FS4           RO     0              fs/4 condition
CONV_STATUS   13    STUCK         RO     0              any stuck bit
CONV_STATUS   14    MISSING       RO     0              any missing code
GAIN          20:0  VALUE         RW     1048576        g_k, 985662 to 1111490
OFFSET        31:0  VALUE         RW     0              o_k, signed, -32768 to 32768
SKEW          31:0  VALUE         RW     0              s_k, signed, -20971 to 20971
SNAP_GAIN     20:0  VALUE         RW     1048576        snapshot of g_k, range of g_k
SNAP_OFFSET   31:0  VALUE         RW     0              snapshot of o_k, signed, range of o_k
SNAP_SKEW     31:0  VALUE         RW     0              snapshot of s_k, signed, range of s_k
FRAME_CFG     5:0   LENGTH        RW     16             block length L, 1 to 32 beats
FRAME_CFG     31:16 BLOCKS        RW     1              blocks per frame M, 1 to 65535
LOOP_CTRL     2:0   ENABLE        RW     0              enable of the offset, gain and skew
                                                        loops, bit 2 reads 0 in GO
LOOP_CTRL     10:8  HOLD          RW     0              hold of the same loops, bit 10 reads 0
                                                        in GO
LOOP_ACQ      4:0   OFFSET        RW     12             acquisition exponent a of the offsets,
                                                        12 to 20
LOOP_ACQ      12:8  GAIN          RW     12             the same for the gains
LOOP_ACQ      20:16 SKEW          RW     13             the same for the skews
LOOP_TRACK    4:0   OFFSET        RW     20             tracking exponent t of the offsets,
                                                        12 to 20
LOOP_TRACK    12:8  GAIN          RW     20             the same for the gains
LOOP_TRACK    20:16 SKEW          RW     20             the same for the skews
LOCK_CFG      7:0   STEPS         RW     16             lock block N_lock, 2 to 255 steps
LOCK_CFG      15:8  BALANCE       RW     4              balance bound B, 0 to N_lock steps
LOCK_CFG      31:24 ALTERNATION   RW     16             alternation count, 2 to 255 steps
RUNAWAY_CFG   7:0   STEPS         RW     8              consecutive clamped steps that make a
                                                        runaway, 1 to 255
MON_CFG       3:0   SHORT         RW     6              log2 of the short window w, 4 to 8
MON_CFG       11:8  LONG          RW     12             log2 of the long window l, 8 to 15
MON_CFG       23:16 HOLDOFF       RW     8              clean windows of hold-off, 1 to 255
MON_LEVEL     10:0  DEAD          RW     16             dead-input level D in LSB, 0 to 2047
MON_LEVEL     23:16 FS4           RW     128            fs/4 ratio threshold r in 1/256, 1 to 255
MON_OVR       7:0   COUNT         RW     3              over-range beats per short window that
                                                        raise the gate, 1 to 255
MON_OVR       31:16 LIMIT         RW     65535          limit of the leaky over-range counter,
                                                        1 to 65535
DWELL_CFG     9:0   OFFSET        RW     16             dwell D of the offsets, 1 to 1023 steps
DWELL_CFG     19:10 GAIN          RW     256            the same for the gains
DWELL_CFG     29:20 SKEW          RW     512            the same for the skews
CHANGE_CFG    11:0  LENGTH        RW     1024           change block length C, 16 to 4095 steps
CHANGE_CFG    27:16 BOUND         RW     176            change bound E, 1 to C - 1 steps
CENTRE_CFG    15:0  GAIN          RW     2048           dead band of the gain set, raw units
CENTRE_CFG    31:16 SKEW          RW     2048           dead band of the skew set, raw units
ALPHA_CFG     3:0   SHIFT0        RW     1              e_0 of term 0, 1 to 12 when ON0 is 1
ALPHA_CFG     6     NEG0          RW     0              term 0 is -2^-e_0, not +2^-e_0
ALPHA_CFG     7     ON0           RW     1              term 0 is in use
ALPHA_CFG     11:8  SHIFT1        RW     2              the same for term 1
ALPHA_CFG     14    NEG1          RW     0              the same for term 1
ALPHA_CFG     15    ON1           RW     1              the same for term 1
ALPHA_CFG     19:16 SHIFT2        RW     4              the same for term 2
ALPHA_CFG     22    NEG2          RW     1              the same for term 2
ALPHA_CFG     23    ON2           RW     1              the same for term 2
OVR_CAPTURE   3:0   OVER_RANGE    W1C    0              bit k set when a sample of sub-converter
                                                        k was over range
FRAME_STATUS  1:0   STATE         RO     0              0 SEARCH, 1 CONFIRM, 2 LOCKED
FRAME_STATUS  4:2   COUNT         RO     0              agreement count, 4 while locked
FRAME_STATUS  13:8  LENGTH        RO     16             latched L
FRAME_STATUS  31:16 BLOCKS        RO     1              latched M
DROP_COUNT    15:0  COUNT         RO     0              blocks dropped for lack of room,
                                                        saturating at 65535
SCRUB_COUNT   15:0  CORRECTIONS   CLR    0              two-to-one corrections, saturating at
                                                        65535
SCRUB_COUNT   31:16 RECOVERIES    CLR    0              three-way recoveries, saturating at
                                                        65535
LOOP_SUMMARY  2:0   LOCK          RO     0              lock of the offset, gain and skew loops
LOOP_SUMMARY  3     GATE          RO     1              monitor gate
MON_STATUS    0     DEAD          RO     0              dead-input condition of the last short
                                                        window
MON_STATUS    1     OVR_RATE      RO     0              over-range rate condition, the same
MON_STATUS    2     FS4           RO     0              fs/4 condition, the same
MON_STATUS    3     GATE          RO     1              monitor gate
MON_STATUS    7:4   STUCK         RO     0              any stuck bit of sub-converter k in bit
                                                        4 + k, last long window
MON_STATUS    11:8  MISSING       RO     0              any missing code of sub-converter k in
                                                        bit 8 + k, last long window
MON_STATUS    31:16 LEAKY         RO     0              leaky over-range counter
MON_STUCK01   11:0  SUB0          RO     0              stuck bits of sub-converter 0, last long
                                                        window
MON_STUCK01   27:16 SUB1          RO     0              the same for sub-converter 1
MON_STUCK23   11:0  SUB2          RO     0              the same for sub-converter 2
MON_STUCK23   27:16 SUB3          RO     0              the same for sub-converter 3
MON_MISSING   7:0   SUB0          RO     0              missing codes of sub-converter 0, bit j
                                                        for the three LSBs equal to j
MON_MISSING   15:8  SUB1          RO     0              the same for sub-converter 1
MON_MISSING   23:16 SUB2          RO     0              the same for sub-converter 2
MON_MISSING   31:24 SUB3          RO     0              the same for sub-converter 3
LOOP_STATE    0     LOCKED        RO     0              coefficient state is LOCKED
LOOP_STATE    12:8  EXPONENT      RO     12 (offset),   step exponent in use, 0 for a reference
                                         12 (gain),
                                         13 (skew),
                                         0 (reference)
LOOP_STATE    23:16 ALTERNATION   RO     0              alternation run
LOOP_STATE    31:24 CLAMP         RO     0              clamp run
LOOP_GEAR     3:0   GEAR          RO     0              gear
LOOP_GEAR     7:4   DROPS         RO     0              drop count, saturating at 15
LOOP_GEAR     29:12 DWELL         RO     0              dwell count
============= ===== ============= ====== ============== =========================================

The reset value of ``LOOP_STATE[c]`` shows the acquisition exponent of its
loop type. The defaults of ``LOOP_ACQ``, ``LOOP_TRACK``, ``LOCK_CFG``,
``DWELL_CFG``, ``CHANGE_CFG`` and ``CENTRE_CFG`` were chosen with the NumPy
loop model (``dv/model/loop_model.py``), and so was ``ALPHA_CFG``, whose
reset value 0x00C48281 sets α = 2^-1 + 2^-2 - 2^-4 = 0.6875, the nearest
three-term value below the cancelling α of the test multitone (0.708) and of
band-limited noise over 0.05 to 0.45 fs (0.710). After 2^28 samples it
moved the worst of 8 averaged image spurs from -63.8 to -65.7 dBc in the
model. Writing 0 turns the term off. A ``CENTRE_CFG`` dead band under
2 · 2^(20-a) lets the set swing by one common step every window. The
``sw/elb_tiadc_regs.h`` header gives every register's offset and reset value
and every field's shift and mask under the names of this table
(``ELB_<register>_<field>_SHIFT`` and ``_MASK``), and ``make lint`` checks it
against this page.

Writes, checks and errors
~~~~~~~~~~~~~~~~~~~~~~~~~

A write to a converter register with partial byte strobes is merged with the
current value (in the 32-bit form a read returns) at the converter-side write
cycle, and the merged value is then checked. Coefficient and snapshot values
are checked against the clamps in `Number formats`_: gain as an unsigned
32-bit number, offset and skew as signed 32-bit numbers, so a merged offset
whose upper bytes do not sign-extend bit 16 is out of range. ``FRAME_CFG``
needs 1 ≤ L ≤ 32 and M ≥ 1. The loop and monitor words need every field inside
the range given in its row, checked on the merged value before the bits that
no field covers are dropped. ``ALPHA_CFG`` needs 1 ≤ SHIFTt ≤ 12 for every
term t whose ONt bit is 1, and takes any SHIFTt and NEGt of a term that is
not in use. ``LOCK_CFG`` also needs B ≤ N_lock, and
``CHANGE_CFG`` needs E < C. Note that with an odd N_lock and B = 0 no lock
block can pass. ``LOOP_CTRL`` and ``CENTRE_CFG`` accept any value. In GO the
skew fields of ``LOOP_ACQ``, ``LOOP_TRACK``, ``DWELL_CFG`` and ``CENTRE_CFG``,
and ``ALPHA_CFG``, are stored and checked as in GOS and have no effect. A ``MON_OVR`` count above
the short window's length never trips by itself, and the leaky level still
does.

A write lands whatever the loops, the aligner or the monitor are doing. A
coefficient written while its loop type is disabled or held keeps the written
value, and its loop state returns to reset as for any APB write of it (see
`Loop state`_). A write of a register with the value it already holds is a
write like any other: it restarts what a write restarts.

The access returns ``pslverr`` with no change anywhere in these cases:

* an address that is not in the tables (in GO, the skew addresses named
  above too)
* a write to a read-only register
* a merged value outside its clamp or legal range
* a converter-side access that starts while the converter domain is in reset
  or before it has linked up again after a reset
* a converter-side access during which the converter domain enters reset,
  when the converter side had not yet answered. If it had answered, the access
  may complete either way, and a write that landed is then undone by the
  reset

Note that a ``FRAME_CFG`` write restarts frame alignment as described under
`Framing`_, even when it writes the value already there.

Four writers share the store's single write port, in this priority order:
three-way recovery by the scrubber, APB writes through the register bridge,
estimator steps and snapshots, and scrub rewrites. At most one write lands on
an edge. An APB write that loses to a recovery is made on the next edge, so
it lands after the recovery. An estimator write that loses to a write of the
same word is dropped, and one that loses to a write of another word is made
on a later edge, as described under `Estimator`_. A scrub rewrite that loses
is dropped and the word is visited again on the next pass.

Counts and captures
~~~~~~~~~~~~~~~~~~~

``DROP_COUNT`` and the two fields of ``SCRUB_COUNT`` stop at 65535 and stay
there until cleared (``SCRUB_COUNT``) or until a converter reset. A clear of a
``SCRUB_COUNT`` field and a count of the same field on one edge leave it at
0, so that count is lost. Clearing one field never changes the other. The
leaky counter in ``MON_STATUS`` is read as it stands.

An ``OVR_CAPTURE`` bit is set by any over-range sample of its sub-converter
and stays set until it is cleared. The bits of the beat sampled on edge n are
set on edge n + 1. A new over-range and a clear of the same
bit on one edge leave the bit set.

Alarms
------

Each ``ALARM`` bit is set by its event and stays set until it is cleared by a
write of 1 under its byte strobe (bits 7:0 under ``pstrb[0]``, bits 11:8
under ``pstrb[1]``). A set and a write-one-to-clear of the same alarm bit in
one cycle leave it set. A reset of either domain raises no alarm by itself,
but an event whose alarm was set in the last few cycles before ``sys_rst_n``
falls can set it again after the reset, because the system side takes the
copy that carried it once more as its baseline and the converter side then
sends its events again.

Converter-side events (every alarm but underflow) reach the system domain
through a status copy that is repeated continuously. Several events of one
kind between two copies raise the alarm once, and never zero times. With both
domains out of reset and linked, a converter-side event sets its ``ALARM``
bit within 9 ``adc_clk`` cycles and 12 ``sys_clk`` cycles of the ``adc_clk``
edge on which its unit registers it (for an over-range event, the edge that
samples the beat). Converter-side accesses in flight do not lengthen this,
because the status copy has a handshake of its own. The first copy that the
system side takes after a reset of either domain only sets its baseline, so
the events it carries are sent again with the next copy, one copy cycle (9
``adc_clk`` and 8 ``sys_clk`` cycles) later. Events are cleared with the
converter domain before they are copied, so an event in the last 18
``adc_clk`` cycles before a converter reset may raise no alarm.

``ALARM`` bits are set whatever the mask. ``alarm_irq`` is the OR of
``ALARM & ALARM_MASK``, registered, so it follows a change of either register
one ``sys_clk`` edge later. Setting a mask bit while its alarm is pending
raises ``alarm_irq`` on the edge after the write, and clearing it drops
``alarm_irq`` the same way if no other enabled alarm is set.

Status word
-----------

The ``status`` port and the ``STATUS`` register carry the same value, whose
fields are listed under `Register fields`_. The frame lock, loop, monitor and
over-range fields come from the latest status copy, so they lag the converter
domain. With both domains out of reset and linked, a converter state reaches
``CONV_STATUS`` within 9 ``adc_clk`` cycles and 12 ``sys_clk`` cycles of the
``adc_clk`` edge on which it changes, and ``STATUS`` and the ``status`` port
one ``sys_clk`` edge later, whatever converter-side accesses are in flight.
``CONV_STATUS`` holds the same copy. Until the first copy after a system reset
arrives they read 0, which shows the gate down although it starts up. While
the converter domain is in reset they keep the last copy received. ``LEVEL``,
``UNDERFLOW``, ``OVERFLOW``, ``CONV_READY`` and ``STREAM_ACTIVE`` are system-
side values, one ``sys_clk`` cycle old.

Resets
------

A reset of one domain alone has these effects. Each reset acts as soon as its
pin falls, and the logic of its domain leaves reset on the second rising edge
of its clock after the pin rises.

.. list-table::
   :header-rows: 1

   * - Event
     - Converter side
     - System side
   * - ``adc_rst_n`` alone
     - every converter register and coefficient returns to its reset value,
       the loop states to reset, the aligner to SEARCH and the monitor gate up.
       Beats sampled while the domain is in reset are not corrected, not
       written to the FIFO and not counted anywhere
     - the FIFO is emptied. A beat that ``axis_tvalid`` is presenting stays
       until ``axis_tready`` takes it, and the rest of that block is
       discarded, so the block ends without ``axis_tlast``. ``CONV_READY``
       falls. Converter-side APB accesses return ``pslverr``, except one
       that the converter side had already answered, which completes with
       that answer. System registers, ``alarm_irq`` and the status copy are
       kept, and no alarm is raised
   * - ``sys_rst_n`` alone
     - coefficients, configuration, counts, loop states and frame lock are
       kept, and the loops keep running. Writing into the FIFO stops, and
       resumes at the first frame start after the system side is back. The
       blocks not written meanwhile are not counted in ``DROP_COUNT``
     - system registers return to their reset values, the FIFO is empty,
       ``axis_tvalid``, ``axis_tuser``, ``axis_tlast`` and ``alarm_irq`` are
       low, ``status`` reads 0, and no APB transfer completes. An APB access
       that is in progress waits, with ``apb_pready`` low, until the domain
       is out of reset and the access can be answered

After a converter reset, the aligner ignores the frame pulses of every beat
sampled before its reset ended, which are the beats sampled while
``adc_rst_n`` was low and on the first two rising edges after it rose. The
first pulse it can take as an anchor is the one presented on the third rising
edge of ``adc_clk`` after ``adc_rst_n`` rises.

The two FIFO sides restart together. Each side, while or after it was in
reset, waits until the other side has acknowledged that its own pointers are
cleared, so this also holds for a reset pulse shorter than a synchronizer
delay. Within 5 ``sys_clk`` cycles after ``adc_rst_n`` falls the read side has
emptied the FIFO, and ``STATUS`` reads ``LEVEL`` 0 and ``CONV_READY`` 0. Once
both domains are out of reset, the FIFO sides and the register bridge have
linked up again, and ``CONV_READY`` reads 1, within 8 ``adc_clk`` and 13
``sys_clk`` cycles after a converter reset, and within 13 ``adc_clk`` and 13
``sys_clk`` cycles after a system reset. After a converter reset, the first block on the stream starts with
``axis_tuser`` at a frame start after lock has been regained. After a system
reset, it starts at a frame start after the FIFO sides have linked up
again. In both cases that block carries the break mark (``axis_tuser`` reads
3 on its first beat), whatever the length of the reset pulse.

The register bridge follows the same rule. After ``sys_rst_n``, no
converter-side access starts until the converter side has confirmed that any
access from before the reset has ended, and the access waits with
``apb_pready`` low meanwhile. After ``adc_rst_n``, converter-side accesses
return ``pslverr`` until the converter side is back and linked, and
``CONV_READY`` rises when they are served again. An access in the first cycle
after either reset ends therefore completes, possibly after wait states, with
a defined result: a system register access behaves normally, and a converter
register access either succeeds or returns ``pslverr`` with no change.
Software that must not see ``pslverr`` waits for ``CONV_READY``.

A converter-side write that was in flight when ``sys_rst_n`` asserted is
either performed in full or not at all, and never twice. A converter-side read
or write that the master holds through a reset of the system domain alone
(``psel``, ``penable``, ``paddr``, ``pwdata`` and ``pstrb`` unchanged) is
performed at most once. If the converter side had
performed it by the time the bridge links up again, which it can still do in
the first few ``adc_clk`` cycles of the reset, it is not performed again and
completes with the answer of that performance: ``pslverr`` as it was then, and
for a read the data that was read. In that case ``apb_pready`` rises on the
``sys_clk`` edge on which ``CONV_READY`` rises on the ``status`` port, and the
transfer completes on the next edge. Otherwise the access is performed once
the bridge has linked up again, with the timing of an access whose access
phase starts on the ``sys_clk`` edge before the one on which ``CONV_READY``
rises on the ``status`` port (see `Register map`_). A transfer that the master
abandons during the reset (``psel`` dropped before ``pready``) may or may not
have been performed, and the next converter-side transfer is performed
normally.

The system side sends a converter-side access to the converter side on the
first rising edge of ``sys_clk`` in its access phase at which the bridge is
linked and has finished the previous access, which is normally the first edge
of the access phase. When both domains are reset while an access is held, an
access that had been sent before ``sys_rst_n`` asserted is not performed after
the converter reset. If the converter reset begins before ``sys_rst_n`` is
released, before or after ``sys_rst_n`` asserts, the access returns
``pslverr``, whether or not the system side saw the converter side go down. A
converter reset that begins later is a converter reset during a converter-side
access, with the outcomes given under `Writes, checks and errors`_: once the
converter side has answered, which it may have done before the system reset,
the access may complete either way. A write that had landed before the
converter reset is undone by that reset, as for any converter reset. An access
that had not been sent is treated like one that starts after the resets: it
either returns ``pslverr`` with no change or is performed once.

A reset of one copy of the reset synchronizers is covered under
`Protected state`_.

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
   * - bridge answer (tag and error), converter end, without reset
     - ``u_reg_bridge.u_answer``
   * - bridge sent transfer (held flag and tag), system end, without reset
     - ``u_apb_regs.u_transfer``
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
protected register of that domain that has a reset, which the other two copies
outvote. The FIFO entry tags, the bridge answer and the bridge sent transfer
have no reset and are not affected. A few single-copy registers take the reset
of copy 0: the ``status`` output register and the system end's read data
register. An upset in that synchronizer can clear ``status`` for one
``sys_clk`` cycle, and it recovers on the next. A converter-side read that
completes within about three ``sys_clk`` cycles of such an upset can return 0
with an OKAY response.

The bridge answer and the sent transfer keep no reset because each must
outlive a reset of its own domain. The system side can still be reading the
answer under an acknowledge that it saw before a converter reset, and the sent
transfer records whether an APB access that the master holds through a system
reset has already been sent to the converter side. Neither relies on its value
at power-up. The sent transfer, flag and tag, is cleared on every ``sys_clk``
edge outside an access phase (``apb_psel`` and ``apb_penable`` not both high)
and on every edge with ``apb_pready`` high, and its tag is written whenever a
transfer is sent. The converter side loads the answer in the link handshake
after its own reset, before the system side can read it, with the tag of the
sent transfer, the error set and the read data zero.

Estimator
---------

The estimator learns the coefficients from the corrected output. Each loop
forms one decision per beat, sums the decisions over a window of 256 counted
beats, and at the end of the window moves each of its coefficients by one
step in the direction of the sum. Sub-converter 0 is the reference for gain,
so g_0 is not driven by decisions. All four offsets and all four skews take
their own decisions, and the reference of the skews is the mean of the set.
Each gain and skew window ends with a common centring move that shifts all
four coefficients of the type by the same step when their summed deviation
leaves a dead band, which keeps g_0 near the middle of the gains and the mean
of the skews near zero. GO has the offset and gain loops only.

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
   * - skew, k = 0..3 (GOS)
     - ``Σ_j (|y_k - y_(k-1)| - |y_(k+1) - y_k|)`` plus the alpha value
       below, where y_(k-1) of sub-converter 0 is y_3 of the previous group
       (lane 15 of the previous beat for group 0), and y_(k+1) of
       sub-converter 3 is y_0 of the next group (lane 0 of the next beat for
       group 3)
     - lowers s_k, because a larger left gap means that sub-converter k
       samples late and y = v + s·d

A beat's offset and gain decision for one sub-converter lies in -4..4 and
their window sums in -1024..1024. The skew decision is a sum of magnitudes,
not of signs.

Skew parts
~~~~~~~~~~

The skew decision of a beat is built from parts, each a set of groups J:

* sub-converters 1 and 2 have one part, groups 0..3;
* sub-converter 0 has an inner part, groups 1..3, and a boundary part, group
  0, which reads lane 15 of the previous beat;
* sub-converter 3 has an inner part, groups 0..2, and a boundary part, group
  3, which reads lane 0 of the next beat.

The value of a part is its gap sum plus its alpha value. The gap sum is
``G = Σ_(j in J) (|y_k - y_(k-1)| - |y_(k+1) - y_k|)``. With
``P = Σ_(j in J) |y_(k+1)|`` and ``N = Σ_(j in J) |y_(k-1)|``, taken over the
same samples, the alpha value is

``A = Σ_t σ_t ((P >> e_t) - (N >> e_t))``, t = 0..2,

where σ_t is 0 when ``ALPHA_CFG`` term t is not in use (ONt = 0), +1 when it
is in use with NEGt = 0 and -1 with NEGt = 1, and e_t is its SHIFTt. P and N
are not negative, and ``>>`` drops the low bits (a floor). So the part adds
about α (P - N) with α = Σ_t σ_t 2^-e_t, and the floors of P and N cancel on
average. The decision of a beat is the sum of the values of its parts that
are kept (below). For example, ``ALPHA_CFG`` = 0x00C48281 (the reset value)
sets α = 2^-1 + 2^-2 - 2^-4 = 0.6875, and with ``ALPHA_CFG`` = 0 the alpha
values are 0 and the decision is the gap sum alone.

The alpha value is there to cancel a leak of gain error into skew: with
gains g, the decision of k picks up about (g_(k-1) - g_(k+1)) / 2 of the
mean gap, and ``α (|y_(k+1)| - |y_(k-1)|)`` has the mean α L (g_(k+1) -
g_(k-1)), with L the mean level. α near the mean gap over twice the mean
level cancels it (about 0.7 on the test multitone).

Each magnitude difference of a gap sum lies in -65535..65535, and each
alpha value within ±196608, because e_t is at least 1. A beat's decision
lies in -458748..458748, and the window sum is a signed 28-bit number that
never wraps. A beat's parts all use ``ALPHA_CFG`` as voted in the cycle in
which the beat is at the datapath output, the boundary part of sub-converter
3 included.

Boundary parts
~~~~~~~~~~~~~~

A beat is clean for skew when, in the cycle in which it is at the datapath
output, the skew loop is enabled and not held, the monitor gate is down and
none of its over-range bits is set, and when it is not settling (see `Step
sequence`_). The boundary part of s_0 in a beat is dropped when the previous
beat is not clean, and the boundary part of s_3 when the next beat is not
clean. A dropped part adds nothing: both of its gaps and its alpha value go
together. A clipped neighbour always shortens a gap and a settling one was
corrected with other coefficients, and dropping one gap of a part while
keeping the other would bias the decision by about 1.7e-3 per dropped part in
a window.

A beat that is counted for skew has no over-range bit in either neighbour
(below), so in a counted beat a boundary part is dropped only for the gate,
the hold, the enable or the settling of the neighbour. For example, the
first counted beat after a step sequence always drops the boundary part of
s_0, because the beat before it was settling, and the beat that closes a
window of any loop type always drops the boundary part of s_3, because the
beat after it is settling. A clean neighbour that is itself skipped because
of an over-range bit in its other neighbour does not drop anything.

Counted beats and windows
~~~~~~~~~~~~~~~~~~~~~~~~~

Each loop type has its own window count and sums. With DP = 10 (GOS) or 5
(GO), the beat sampled on edge c is at the datapath output in the cycle after
edge c + DP - 1, and its decisions enter the sums on edge E(c) = c + DP + 4.
In the cycle in which the beat is at the datapath output, the estimator
samples the monitor gate (see `Health monitor`_) and the voted ``LOOP_CTRL``.
For one loop type the beat then is:

* cleared, when the type's enable bit is 0: the window count and sums go to
  zero on edge E(c), and the type's coefficient states go to their reset
  state (below) on edge E(c) + 1. A clear wins over a hold;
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
4. decision slots of the skews 0..3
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
  state change. A dropped step raises no alarm, makes no snapshot due and
  is never a runaway. After a recovery the loop state stays as it was, and
  after an APB write it returns to reset as for any APB write. If it writes another word, the slot waits and tries again on
  the next cycle, with a fresh read.

A snapshot that is due (below) is written in the next cycle of the same
decision slot. It copies the coefficient's voted value in that cycle into
the coefficient's snapshot word, and it follows the same arbitration rule.
So an APB write of the snapshot word that lands on the snapshot's edge wins,
and the snapshot is dropped. An APB write of the coefficient itself on that
edge makes the snapshot wait one edge and copy the value that APB wrote,
although the write has returned the coefficient's state to reset.

Common centring
~~~~~~~~~~~~~~~

The deviation of the gain set is Σ_k (g_k - 1048576) and that of the skew set
Σ_k s_k, over k = 0..3, from the voted words as they stand in the cycle after
edge C. Both are registered on edge C + 1 with the close, so they are the
values before any slot of the sequence. The dead band is read from
``CENTRE_CFG`` in the same cycle. If the deviation of a type is above
its dead band, every centring slot of that type steps down;
if it is below minus the dead band, every centring slot steps up; otherwise
its centring slots write nothing. The centring slots of a type also write
nothing in a window when, in the values registered on edge C + 1, any
coefficient of the set moved by the common step in the centring direction
would end at or beyond a bound of its range. Without this rule centring could
hold g_0 at a bound for ever, where neither a clamp run nor a runaway would
ever see it, while the decision slots pushed the other three back.

The centring slot of g_0 is followed by a snapshot cycle, which copies g_0
into its snapshot word like any other snapshot, when every decision-driven
gain is LOCKED in the centring slot's cycle and g_0 is not at a bound,
whether or not the slot stepped, and g_0 is judged on the value that the slot
leaves. This
keeps the snapshot of the reference gain in step with the set. The centring
slot of s_0 has no snapshot cycle, because s_0 takes its snapshots from its
own loop state like s_1 to s_3.

The common exponent of a type is the smallest exponent in use among its
decision-driven coefficients (gains 1..3 or skews 0..3), which is the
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

Each decision-driven coefficient (offsets 0..3, gains 1..3 and skews 0..3)
has a state machine, ACQUIRE or LOCKED, with an alternation run, a clamp run,
a lock block (a step count and a net movement), a gear, a dwell count, a
change block (a step count and a net movement) and a drop count. Its reset
state is ACQUIRE with every counter, the gear and the drop count at zero.
g_0 has no loop state.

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

Lock says only that a coefficient's steps no longer go one way, which happens
in the noise band of its acquisition step. With the reset values and the
test multitone of the requirements, a coefficient can lock with up to about
3% of gain error, 1.7% of Ts of skew error or 4.4 LSB of offset error left.
The gears after lock remove most of it: after 2^28 samples the remaining
error is about 0.014% of gain, 0.007% of Ts of skew and 0.03 LSB of offset
(median of 8 seeds). A real change of the mismatch makes the steps go one
way again, and the change block drops a gear when its net movement passes E.
At the reset values this needs about 1.1% of gain error, so a smaller change
is followed at the step in use, which is slow at the top gears. The design
notes give the loop model's figures, including the re-convergence after a
step change.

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
one per cycle in index order, 0 to 36 and again (the indices of the store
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
