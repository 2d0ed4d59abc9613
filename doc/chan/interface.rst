Channelizer interface specification
===================================

The channelizer takes Elbeuf-TIADC's calibrated stream of 1.28 GS/s real
samples, 16 per beat, and splits it with a polyphase filter bank into 32
complex sub-channels spaced 20 MHz apart. Each sub-channel is sampled at
40 MS/s and leaves in packets of 8 samples on one of two AXI4-Stream ports,
tagged with its channel number in ``tdest``, so that a router downstream can
switch it. This page gives everything that is visible at the ports and
registers. The reference model and the tests are written from it, and where it
and the RTL disagree, this page decides.

The datapath is a single copy. Every counter, pointer, pipeline tag, state
machine and configuration word whose upset would outlive the samples in flight
is held in three voted copies.

Clock and reset
---------------

One clock, ``clk``, at 96 MHz, the system clock of Elbeuf-TIADC. One reset,
``rst_n``, active low, asserted asynchronously and released inside the block
through one synchronizer per TMR copy, so logic leaves reset on the second
rising edge after ``rst_n`` rises. While the block is in reset
``s_axis_tready``, both ``tvalid`` outputs and ``apb_pready`` are low, so no
port accepts or offers a transfer. Reset returns every register to its reset
value, empties the pipeline and the corner turn, and drops alignment. After
reset the block waits for an anchor (see `Alignment`_).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asynchronous
   * - ``s_axis_tvalid``
     - in
     - 1
     - input beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - high whenever the block is out of reset, enabled or not
   * - ``s_axis_tdata``
     - in
     - 256
     - 16 samples, lane i in ``[16i+15:16i]``, 12.4 signed, lane 0 the oldest
   * - ``s_axis_tuser``
     - in
     - 2
     - bit 0 on the first beat of a block, bit 1 with bit 0 on the first block
       after a break in the sample sequence
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a block
   * - ``mn_axis_tvalid``
     - out
     - 1
     - port n (n = 0, 1) output beat valid
   * - ``mn_axis_tready``
     - in
     - 1
     - port n ready
   * - ``mn_axis_tdata``
     - out
     - 256
     - 8 consecutive samples of one channel, sample j in ``[32j+31:32j]`` as
       {Q, I}, each 16-bit signed 12.4, sample 0 the oldest
   * - ``mn_axis_tdest``
     - out
     - 5
     - channel number, 0 to 15 on port 0 and 16 to 31 on port 1
   * - ``mn_axis_tuser``
     - out
     - 1
     - first beat of a group on this port
   * - ``mn_axis_tlast``
     - out
     - 1
     - last beat of a group on this port
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - byte strobes, bit i for ``pwdata[8i+7:8i]``
   * - ``apb_pprot``
     - in
     - 3
     - accepted and ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - high out of reset, so every access completes without wait states
   * - ``apb_pslverr``
     - out
     - 1
     - error response (see `Register access`_)
   * - ``alarm_irq``
     - out
     - 1
     - OR of ``ALARM & ALARM_MASK``, registered
   * - ``status``
     - out
     - 32
     - the ``STATUS`` register, registered

All outputs are registered or come straight from a register.

Channel plan
------------

The filter bank has 64 branches and decimates by 32, so it is even-stacked
and oversampled by two. Channel c (c = 0 to 31) is centred at c x 20 MHz and
sampled at 40 MS/s, twice its spacing. Channel 0 sits on DC. The band around
640 MHz (bin 32) is not output.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - prototype
     - 256 taps, 4 per branch, linear phase, DC gain 1
   * - passband
     - within 0.1 dB over +-8 MHz of the channel centre (0.048 dB)
   * - stopband
     - at least 70 dB from +-32 MHz, everything that folds onto the passband
       at 40 MS/s (81.0 dB)
   * - frame
     - 32 new input samples (2 beats) give one output sample of every channel
   * - group
     - 8 frames (16 input beats) give one 8-sample beat per enabled channel
   * - orientation
     - a real tone at c x 20 MHz + d comes out of channel c as a complex
       exponential at +d
   * - scaling
     - at gain 1.0 a real tone of amplitude A at the centre of channel c
       (c = 1 to 31) comes out with magnitude A/2, and a DC level A out of
       channel 0 as A
   * - constant phase
     - channel c carries a fixed phase of exp(j 2 pi c 31 / 64) against the
       ideal channel, which is left in

The prototype and the twiddle factors are constant tables generated by
``dv/chan/model/chan_tables.py`` into ``rtl/chan/elb_chan_table_pkg.sv``. The
figures in brackets are those of the quantized table, as the generator reports
them.

Arithmetic
----------

The output is defined bit for bit by the steps below. ``rnd(v, s)`` is
``(v + 2^(s-1)) >>> s`` on the exact value, rounding halves up. Every other
add, subtract and negation is exact, and the internal widths are chosen so
that no input within full scale wraps. Only the gain stage saturates.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - input code x
     - 16-bit signed, 12.4 (one input LSB is 16 codes)
   * - coefficient h
     - 18-bit signed, 21 fraction bits (``PROTO_COEF``)
   * - twiddle
     - 18-bit signed, 16 fraction bits (``W32_COS``, ``W32_SIN``, ``W64_COS``,
       ``W64_SIN``), W_N^e = exp(-j 2 pi e / N)
   * - branch output, FFT data
     - 24-bit signed, 7 fraction bits below the 12.4 code
   * - split output 2X
     - 25-bit signed, same scale
   * - gain G
     - 16-bit unsigned, 4.12, 1.0 is 0x1000
   * - output I and Q
     - 16-bit signed, 12.4, saturated

Frames. After an anchor (beat 0), frame m is the accepted beats 2m and 2m + 1,
the samples 32m to 32m + 31, where lane i of beat b is sample 16b + i.

Filter. For branch p = 0 to 63,
``y_p = rnd(sum over k = 0..3 of x[32m + 31 - p - 64k] * PROTO_COEF[p + 64k], 14)``.
The sum reaches back exactly to beat 2m - 14, so the frame's own 16 beats hold
its whole history.

FFT. With ``z[n] = y[2n] + j y[2n+1]`` for n = 0 to 31, Z is the 32-point
radix-2 decimation-in-frequency transform of z, computed exactly as follows.
For span = 16, 8, 4, 2, 1, for every block start b = 0, 2 span, 4 span, ...
and n = 0 to span - 1, with ``p = v[b+n]`` and ``q = v[b+n+span]``::

    v[b+n]      = p + q
    v[b+n+span] = twmul(p - q, W32^(n * 16 / span))

    twmul((a, b), (c, s)) = (rnd(a c - b s, 16), rnd(a s + b c, 16))

where c and s are ``W32_COS`` and ``W32_SIN`` of the exponent. The result is
``Z[k] = v[bitrev5(k)]``. Multiplying by W^0 and W^8 this way is exact.

Split and orientation. For c = 0 to 31, with ``A = Z[c]`` and
``B = conj(Z[(32 - c) mod 32])``::

    E  = A + B
    D  = A - B
    T  = twmul(D, W64^c)                       (W64_COS, W64_SIN, rnd 16)
    I0 =  E.re + T.im
    Q0 = -(E.im - T.re)

(E.re + T.im, E.im - T.re) is 2X[c], twice the real input's DFT at bin c. The
commutator reads the samples backwards in time, so each channel is the inverse
transform over the branches. The forward transform gives its conjugate, hence
the negated Q.

Commutator sign. Because the decimation is half the branch count, channel c of
frame m is multiplied by (-1)^(cm). With m counted from the anchor, and groups
of 8 frames, the block negates I0 and Q0 of every odd channel in every odd
frame of a group.

Gain. ``I = sat16(rnd(I0 * G[c], 20))`` and ``Q = sat16(rnd(Q0 * G[c], 20))``,
where sat16 limits to -32768 to 32767. A sample whose I or Q was limited is
saturated.

Noise. The arithmetic ahead of the final rounding adds noise (the RTL output
against a floating-point model of the same filter, with the final rounding
taken out of the comparison, for a 12-bit quantized full-scale multitone) at
least 10 dB under the input's own quantization noise in each channel, which is
about (1/12) sum h^2, 2.0e-3 input LSB squared. The final rounding of I and Q
to 1/16 LSB adds 2 x (1/16)^2 / 12 = 6.5e-4 input LSB squared at gain 1.0,
4.9 dB under the input's quantization noise in a channel, so the two together
are 1.2 dB above the input's alone. At higher gains the share of the rounding
falls. That is a property of the output format.

Alignment
---------

The input is cut into frames and groups from an anchor, a beat with
``tuser[0]`` set. The anchor is beat 0 of frame 0 of group 0. After reset, after
``CONTROL.ENABLE`` is set, and after a ``REALIGN`` request, the block waits for
an anchor, and the next accepted beat with ``tuser[0]`` becomes one. Beats are
accepted and discarded while the block waits or is disabled.

While aligned with ``BLOCK_LEN`` = L not zero, the block counts the accepted
beats since the last block start, from 0 to L - 1. It expects ``tuser[0]`` at
position 0 and ``tlast`` at position L - 1, and checks every beat as follows.

.. list-table::
   :header-rows: 1

   * - Beat
     - Result
   * - ``tuser[0]`` and ``tuser[1]``, at any position
     - break: the beat becomes the new anchor and ``BREAKS`` counts it, with
       no alarm and no alignment error (also while waiting for an anchor, but
       not while the block is disabled)
   * - ``tuser[0]`` without ``tuser[1]`` at a position other than 0
     - alignment error: the beat becomes the new anchor
   * - no ``tuser[0]`` at position 0
     - alignment error (missing start): the position keeps counting, and the
       next ``tuser[0]`` that comes at position 0 is no error
   * - ``tlast`` missing at L - 1, or present at another position
     - alignment error, counted only
   * - anything else
     - no error

At most one alignment error is counted per beat. Every alignment error sets
``ALARM.ALIGN`` and counts in ``ALIGN_ERRORS``. With L = 0 the block checks
nothing, and only a break moves the anchor.

At a new anchor the frame in progress is abandoned and the frame and group
counts restart. A frame is valid when all 16 beats of its history came after
the anchor, which is frame 7 onwards. Group 0 after an anchor is therefore
never sent, and group 1 (frames 8 to 15) is the first that can be. A group
that was partly written to the corner turn is discarded, never sent in part,
when the first frame after the new anchor reaches the corner turn.

While aligned, ``CONTROL.ENABLE`` is looked at only when a group's first beat
is accepted. If it is clear then, the block stops before that beat, and the
group before it has been formed whole. Groups already admitted are sent whole.
Setting the bit again makes the block wait for a new anchor. A clear that is
set again before the next group's first beat is not seen.

Groups and output
-----------------

Channels 0 to 15 go to port 0 and channels 16 to 31 to port 1. Each port has
its own corner turn with four group slots. A group is admitted on a port at
its first frame, when that frame is valid and at least one of the port's
channels is enabled in ``CHAN_MASK``: it takes a free slot, and the port's
16 mask bits are latched with it. If no slot is free, the whole group is
dropped on that port. None of its beats are sent, ``DROPSn`` counts it and
``ALARM.OVERFLOWn`` is set. The other port is not affected, and the next group
is admitted as soon as a slot is free. A group with no enabled channel on a
port is neither admitted nor counted there.

A full slot is sent when the port has sent every older slot, so with an older
group still being sent, a group's first beat can follow the older group's last
beat from cycle l + ``LATENCY_CYCLES`` on, l being the cycle in which the
group's last input beat is accepted. Its enabled
channels go out in increasing channel order, one beat per channel, with
``tuser`` on the first beat and ``tlast`` on the last. A beat holds the 8
samples of one channel from the group's 8 frames. ``tvalid`` stays high and
``tdata``, ``tdest``, ``tuser`` and ``tlast`` stay stable until ``tready``
takes the beat, and the port sends one beat in every cycle that ``tready`` is
high while it has data, whatever the ``tready`` pattern. The input can never
be stalled, so a port that is held off loses whole groups. Its four slots
absorb 30 cycles of ``tready`` low at any phase with all 16 channels enabled
and the input arriving back to back, without loss. A slot stays in use until
its last beat has left, and that beat leaves two cycles after an ideal reader
would have sent it (the RAM's read cycle and the output register), which takes
two cycles off the 32 that four slots of 16 beats would give.

Latency. From the cycle in which a group's last input beat is accepted to the
first cycle in which the group's first beat has ``tvalid`` high is a constant
of the design, ``LATENCY_CYCLES`` in ``elb_chan_pkg`` (34 cycles), when the port has no
older group to send and ``tready`` is high. It is the same on both ports and
at most 48 cycles. Later stages never wait for input: once a frame's last beat
is accepted it reaches the corner turn in a fixed number of cycles, so a group
leaves even if the input stops right after it.

Configuration changes
---------------------

A register write whose access phase completes in cycle t is in force from
cycle t + 1. The cycle rules below give, for every configuration word, the one
cycle in which its value is taken.

.. list-table::
   :header-rows: 1

   * - Word
     - Taken
   * - ``GAIN``, ``CHAN_MASK``
     - for a group, in cycle a + ``CONFIG_CYCLES``, where a is the cycle in
       which the group's second input beat (the last beat of its frame 0) is
       accepted; both are latched in that one cycle, so a group never mixes
       two settings
   * - ``CONTROL.ENABLE``
     - at each group's first beat: if it is clear in the cycle that beat is
       accepted, the block stops there
   * - ``CONTROL.REALIGN``
     - the block waits for an anchor from cycle t + 1, so a beat accepted in
       cycle t + 1 with ``tuser[0]`` is the new anchor
   * - ``BLOCK_LEN``
     - from cycle t + 1, on the position count as it stands; the count is not
       restarted, and a count already past the new L - 1 runs on to 1023 and
       wraps to 0, so the next ``tuser[0]`` is an alignment error and the new
       anchor

Admission of a group on a port happens in cycle a + ``ADMIT_CYCLES``. A slot
whose last beat was taken by ``tready`` in cycle u is free from cycle u + 1.
``CONFIG_CYCLES`` (23) and ``ADMIT_CYCLES`` (30) are constants of
``elb_chan_pkg``.

Register access
---------------

Every access completes in the cycle after the setup phase, with
``apb_pready`` high. A write merges the bytes selected by ``apb_pstrb`` into
the register's current value and checks the merged value. ``apb_pslverr`` is
returned, and nothing changes, for an address with no register, a write to
``ID``, ``VERSION`` or ``STATUS``, and a merged value with a bit set outside
the register's fields. A read of an unmapped address returns 0 with
``apb_pslverr``. A write to a counter clears it, whatever the data and the
strobes.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x454C4243
     - identification
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version 1.0
   * - 0x008
     - ``CONTROL``
     - RW
     - 0x00000001
     - enable and realign
   * - 0x00C
     - ``BLOCK_LEN``
     - RW
     - 16
     - expected block length in beats, 0 for no check
   * - 0x010
     - ``CHAN_MASK``
     - RW
     - 0xFFFFFFFF
     - bit c enables channel c
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - state, slots in use and alarms
   * - 0x018
     - ``ALARM``
     - W1C
     - 0
     - sticky alarms
   * - 0x01C
     - ``ALARM_MASK``
     - RW
     - 0xF
     - bit i enables ``ALARM`` bit i onto ``alarm_irq``
   * - 0x020
     - ``ALIGN_ERRORS``
     - RO, write clears
     - 0
     - alignment errors
   * - 0x024
     - ``BREAKS``
     - RO, write clears
     - 0
     - breaks (``tuser[1]``) in the input
   * - 0x028
     - ``DROPS0``
     - RO, write clears
     - 0
     - groups dropped on port 0
   * - 0x02C
     - ``DROPS1``
     - RO, write clears
     - 0
     - groups dropped on port 1
   * - 0x030
     - ``SATURATIONS``
     - RO, write clears
     - 0
     - saturated output samples
   * - 0x034
     - ``UPSETS``
     - RO, write clears
     - 0
     - cycles with a disagreeing TMR copy
   * - 0x100 + 4c
     - ``GAIN[c]``
     - RW
     - 0x1000
     - gain of channel c (c = 0 to 31), 4.12

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ``CONTROL``
     - 0
     - ``ENABLE``
     - 1 to run, see `Alignment`_
   * - ``CONTROL``
     - 1
     - ``REALIGN``
     - write 1 to wait for a new anchor, reads 0
   * - ``BLOCK_LEN``
     - 9:0
     - ``LENGTH``
     - 0 to 1023
   * - ``CHAN_MASK``
     - 31:0
     - ``ENABLE``
     - bit c enables channel c
   * - ``STATUS``
     - 0
     - ``ENABLED``
     - ``CONTROL.ENABLE``
   * - ``STATUS``
     - 1
     - ``ALIGNED``
     - an anchor has been found and the block is forming frames
   * - ``STATUS``
     - 2
     - ``HISTORY_FULL``
     - aligned, with 16 beats of history since the anchor
   * - ``STATUS``
     - 6:4
     - ``SLOTS0``
     - slots in use on port 0, 0 to 4
   * - ``STATUS``
     - 10:8
     - ``SLOTS1``
     - slots in use on port 1, 0 to 4
   * - ``STATUS``
     - 15:12
     - ``ALARM``
     - the ``ALARM`` bits
   * - ``ALARM``
     - 0
     - ``ALIGN``
     - an alignment error
   * - ``ALARM``
     - 1
     - ``OVERFLOW0``
     - a group was dropped on port 0
   * - ``ALARM``
     - 2
     - ``OVERFLOW1``
     - a group was dropped on port 1
   * - ``ALARM``
     - 3
     - ``SATURATION``
     - an output sample was saturated
   * - ``ALARM_MASK``
     - 3:0
     - ``ENABLE``
     - bit i enables ``ALARM`` bit i
   * - counters
     - 31:0
     - ``COUNT``
     - stops at 0xFFFFFFFF
   * - ``GAIN[c]``
     - 15:0
     - ``GAIN``
     - 4.12, 0 to 15.99976

Counts and alarms
-----------------

``SATURATIONS`` counts every output sample of a valid frame, on a channel
enabled in its group's latched mask, whose I or Q was limited, whether or not
the group is later dropped on its port. ``UPSETS`` counts the cycles in which
any triplicated register has a copy that differs from its vote. A counter
clear and a count on one edge leave the counter at 0, so that count is lost.

The units register their events once before the counters and alarms take
them, so each count and alarm lands on a fixed edge after its event. "Counts
in cycle x" below means that the count and the alarm are taken on the edge
that ends cycle x, and the new value is read from cycle x + 1.

.. list-table::
   :header-rows: 1

   * - Counter and alarm
     - Counts in cycle
   * - ``ALIGN_ERRORS`` and ``ALARM.ALIGN``, ``BREAKS``
     - b + 2, for a beat accepted in cycle b
   * - ``DROPSn`` and ``ALARM.OVERFLOWn``
     - a + ``ADMIT_CYCLES`` + 1, for a group refused in its admission cycle
       a + ``ADMIT_CYCLES``
   * - ``SATURATIONS`` and ``ALARM.SATURATION``
     - f + 29 for the frame's even channels and f + 30 for its odd channels,
       f being the cycle in which the frame's last input beat is accepted
   * - ``UPSETS``
     - c + 1, for a cycle c in which a copy disagrees with its vote

Each ``ALARM`` bit is set by its event and stays set until a write of 1 clears
it. A set and a clear of the same bit on one edge leave it set. ``ALARM``
bits are set whatever the mask. ``alarm_irq`` is ``|(ALARM & ALARM_MASK)``
one edge later, and ``status`` is ``STATUS`` one edge later.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - output port held off
     - whole groups dropped on that port only, counted, ``OVERFLOWn`` alarm
   * - ``tuser[0]`` early, late or missing, ``tlast`` misplaced
     - alignment alarm and count; early or late ``tuser[0]`` is the new anchor
       and partial groups are discarded
   * - ``tuser[1]`` with ``tuser[0]``
     - new anchor at that beat, counted in ``BREAKS``, no alarm
   * - gain or mask written mid-group
     - takes effect at the next group
   * - output above full scale after the gain
     - saturated, counted, ``SATURATION`` alarm
   * - reset in mid-traffic
     - every output stops at once, and after release the block waits for an
       anchor
   * - upset in one copy of a triplicated register
     - no effect on the output, counted in ``UPSETS``
   * - upset in a datapath flop or a corner-turn RAM word
     - at most the samples of the frames or the group in flight change, and
       alignment and beat boundaries never do
   * - bad APB access
     - ``apb_pslverr``, no change

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - ``GAIN`` or ``CHAN_MASK`` write and a group's latch cycle
     - a write completing in cycle a + ``CONFIG_CYCLES`` - 1 or earlier is
       used by that group; one completing later goes to the next group
   * - ``REALIGN`` write and a beat with ``tuser[0]``
     - a beat accepted in the write's own cycle is checked under the old
       state; from the next cycle the block waits for an anchor
   * - ``REALIGN`` while a port drops groups
     - the drop count and alarm of groups already refused stay; groups after
       the new anchor are admitted as slots free
   * - a break and an alignment error on one beat
     - a break only
   * - counter clear and count
     - the counter is left at 0
   * - alarm set and clear
     - the alarm stays set
   * - admission and a slot freeing in the same cycle
     - the slot is not yet free, so the group is dropped if no other slot is
   * - ``CONTROL.ENABLE`` cleared and set again inside one group
     - not seen: the bit reads set at the next group's first beat, so the
       block carries on without a new anchor

Protected state
---------------

The following are held in three copies, each reloaded from the vote every
cycle, with one reset synchronizer per copy: the alignment state machine, the
position, beat, frame and group counts and the history count; the valid bit
and frame tag of every pipeline stage of the filter, the FFT and the post
stage; the post stage's latched gains and mask; every corner turn's slot
states, write and read positions and latched masks; every output buffer's
state; ``CONTROL``, ``BLOCK_LEN``, ``CHAN_MASK``, ``GAIN``, ``ALARM``,
``ALARM_MASK`` and the counters. The instance names that a test forces are
listed in the design notes.
