Channelizer design notes
========================

Top level
---------

``elb_chan`` wires the units in the order the data flows: ``elb_chan_ingress``,
``elb_chan_pfb``, ``elb_chan_fft`` and ``elb_chan_post``, then per output port
an ``elb_chan_corner`` and an ``elb_chan_out``, with ``elb_chan_regs`` beside
them. The reset goes through ``elb_reset_sync``, one synchronizer per TMR copy,
and its three outputs reach every triplicated register. Every unit has a
``disagree`` output, high while any of its triplicated registers has a copy
that differs from the vote. The top ORs them for the ``UPSETS`` counter.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Job
   * - ``u_reset_sync``
     - ``elb_reset_sync``
     - three reset copies, ``rst_n_sync[2:0]``
   * - ``u_ingress``, ``u_pfb``
     - ``elb_chan_ingress``, ``elb_chan_pfb``
     - alignment and filter bank
   * - ``u_fft``, ``u_post``
     - ``elb_chan_fft``, ``elb_chan_post``
     - transform, split, gains and set order
   * - ``gen_port[n].u_corner``
     - ``elb_chan_corner``
     - corner turn of port n
   * - ``gen_port[n].u_out``
     - ``elb_chan_out``
     - output buffer and AXI4-Stream master of port n
   * - ``u_regs``
     - ``elb_chan_regs``
     - APB4 slave, configuration, alarms, counters, ``status``

Latency
~~~~~~~

Every stage after the filter's frame formation runs on its own valid, so the
latencies add up. Take the cycle t in which a frame's second beat is accepted.
The ingress hands the filter its compute request in t + 1 and the filter hands
the FFT its second half in t + 4. The FFT's part 0 follows 14 cycles later, in
t + 18, and the post stage latches the gains and mask 5 cycles after that and
sends set 0 of both ports in t + 30 and set 1 in t + 31. The corner turn writes
set 1 and marks the slot full, reads the first channel in t + 32, and the
output buffer shows the beat in t + 34. So a group's first beat has ``tvalid``
high 34 cycles after its last beat (the second beat of frame 7) is accepted,
when the port is idle and ``tready`` is high. For frame 0 the same count gives
the admission cycle, t + 30, and the latch cycle, t + 23. ``elb_chan_pkg``
holds the three figures as ``LATENCY_CYCLES``, ``ADMIT_CYCLES`` and
``CONFIG_CYCLES``, and they must follow any change of a unit's pipeline. The
top-level checker asserts ``ADMIT_CYCLES`` on every frame, so a change that
is not carried into the package shows up in the first test.

Corner turn
-----------

Each port has eight banks, one 64 x 32 two-port RAM macro each, behind
``elb_ram_2p`` with ``WIDTH`` 32. A bank word holds one {Q, I} sample. The 64
words of a bank are four group slots of 16 channels, and channel l of frame f
of slot s sits in bank (l + f) mod 8 at address 16 s + l. The post stage hands
each port eight consecutive channels per cycle (set 0 is local channels 0 to
7, set 1 channels 8 to 15), which then land in eight different banks. Sample j
of a set goes to bank (j + f) mod 8 at address 16 s + 8 set + j. On the read
side all eight banks read address 16 s + l in one cycle, and bank (l + j) mod
8 holds frame j, so the beat is the bank outputs rotated by l.

For example, channel 3 of frame 6 goes to bank 1. Reading channel 3, bank 3
holds frame 0, bank 4 frame 1 and so on up to bank 2, which holds frame 7.

Slots
~~~~~

Each slot has its own triplicated state and latched 16-bit mask. Slots are
taken and read in ring order, so the write pointer always names the slot to
take next and the read pointer the oldest slot not yet read.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left when
   * - ``SLOT_FREE``
     - unused
     - a group is admitted (frame 0, set 0, ``history_ok``, mask not zero)
   * - ``SLOT_WRITING``
     - frames of a group arrive
     - set 1 of frame 7 is written (``SLOT_FULL``), or a frame breaks the
       sequence (``SLOT_FREE``)
   * - ``SLOT_FULL``
     - complete, waiting for the read side
     - its first channel is read
   * - ``SLOT_READING``
     - channels being read
     - its last channel is read
   * - ``SLOT_DRAINING``
     - every channel read, the last beat still in the output buffer
     - the beat with ``tlast`` is transferred

Admission needs the slot at the write pointer to be free. If it is not, every
slot is in use and the group is dropped on that port: ``corner_regs_drop``
pulses once and the rest of the group finds no slot in ``SLOT_WRITING``, so it
is ignored. While a slot is written, each set 0 must carry the next frame
number and ``history_ok``. Any other frame frees the slot at once and is then
taken like any other frame, so a frame 0 with a whole history is admitted into
the slot it has just freed. A slot is free again only when its last beat has
left the port, which makes drops depend on what the port shows and not on the
inner pipeline. The read side moves on to the next full slot as soon as it has
read the last channel of the current one, so back-to-back groups leave without
a gap.

The read side starts a slot at its lowest enabled channel and, after each
read, finds the next enabled channel above the one just read. Both are
priority encoders over the slot's 16 mask bits, inside one cycle. A read is
issued only while the output buffer has room for it (see below). The tag of
the read (slot, local channel, first, last) follows the RAM's one cycle of
latency in a triplicated register, ``u_beat_r1``.

Output buffer
-------------

``elb_chan_out`` holds two entries. The head drives the port, so ``tdata``,
``tdest``, ``tuser`` and ``tlast`` come straight from flops and hold while
``tvalid`` waits. ``tvalid`` is the head's voted valid bit ANDed with the
reset vote, which keeps the port shut in reset even before the first clock
edge has reset the entries (a reset held from power-up has no edge of its own
in simulation). The second entry takes a beat that arrives while the head is
held. The buffer allows a read when the beats it holds, plus the beat in
flight from the RAM, minus the beat leaving in this cycle, come to at most
one. With ``tready`` high this is true in every cycle, so the port sends one
beat per cycle. When ``tready`` falls the beat in flight still finds room. The
check uses ``tready`` in the same cycle, which puts the input port on the
path to the RAMs' read enable, and the constraints time it with the usual
input delay.

Stall absorption
~~~~~~~~~~~~~~~~

With all 16 channels enabled and the input back to back, a port that keeps
``tready`` low loses no group for stalls of up to 30 cycles, whatever the
phase of the stall against the groups. The ideal figure of four slots is 32
cycles. We lose two of them because a slot is freed one cycle after its last
beat leaves, and that beat leaves two cycles after an ideal zero-latency read
would have sent it (one for the RAM and one for the output register). A 31- or
32-cycle stall that starts while the oldest slot is draining drops one group.

Registers
---------

``elb_chan_regs`` answers every access in its first access cycle, with
``apb_pready`` high whenever the reset vote is released. It decodes the word
address (``paddr[1:0]`` ignored), merges the strobed bytes of a write into the
value a read of that register would return, and refuses the access with
``apb_pslverr`` when the address has no register, the register is read-only,
or the merged value has a bit outside the register's fields. A refused access
changes nothing. A write to a counter clears it whatever the data and strobes.
A ``REALIGN`` write leaves a one-cycle pulse for the ingress in a triplicated
register.

Events from the units (alignment error, break, drop per port, saturated
samples) are registered once in ``u_event`` before they set alarms and count,
so that the units' decisions and the counters' adders sit in different
cycles. An alarm set wins over its W1C clear in the same cycle, and a counter
clear wins over a count.

Each counter is an ``elb_chan_count``. Its low byte adds the increment (at
most 16 per cycle), and on a carry the counter takes a high part that was
incremented one cycle earlier (``u_ahead``), together with a flag that the
high part is all ones, which makes the counter stop at 0xFFFFFFFF. With at
most 16 per cycle the low byte cannot carry in two cycles in a row, so the
one-cycle-old value is always current when it is used. A plain 32-bit add came
out of synthesis as a carry chain 0.2 ns over the period at the slow corner.

``UPSETS`` counts the cycles in which any ``disagree`` output of the block is
high. The OR of all of them is registered in ``u_upset_seen`` first, so a
cycle of disagreement is counted one edge later. A read of ``STATUS``
returns the current ingress levels, slot counts, ``CONTROL.ENABLE`` and
alarms, and ``status`` is the same word registered one edge later.

Protected state of the back end
-------------------------------

Every register below is an ``elb_tmr_reg_mon`` with copies
``u_copy_a``, ``u_copy_b`` and ``u_copy_c`` (each an ``elb_tmr_flop`` whose
flops are ``value_q``). Paths are from ``elb_chan``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Content
   * - ``u_regs.u_enable``, ``u_regs.u_block_len``, ``u_regs.u_mask``,
       ``u_regs.gen_gain[c].u_gain``
     - ``CONTROL.ENABLE``, ``BLOCK_LEN``, ``CHAN_MASK``, ``GAIN[c]``
   * - ``u_regs.u_realign``
     - realign pulse
   * - ``u_regs.u_alarm``, ``u_regs.u_alarm_mask``, ``u_regs.u_alarm_irq``
     - ``ALARM``, ``ALARM_MASK``, ``alarm_irq``
   * - ``u_regs.u_event``
     - registered events of the units
   * - ``u_regs.u_upset_seen``
     - registered OR of every disagreement
   * - ``u_regs.gen_counter[k].u_count.u_value``,
       ``u_regs.gen_counter[k].u_count.u_ahead``
     - counter k and its high part one ahead (k = 0 ``ALIGN_ERRORS``,
       1 ``BREAKS``, 2 ``DROPS0``, 3 ``DROPS1``, 4 ``SATURATIONS``,
       5 ``UPSETS``)
   * - ``gen_port[n].u_corner.gen_slot[s].u_state``,
       ``gen_port[n].u_corner.gen_slot[s].u_mask``
     - state and latched mask of slot s
   * - ``gen_port[n].u_corner.u_write``
     - write pointer and frame being written
   * - ``gen_port[n].u_corner.u_read``
     - read pointer and next channel
   * - ``gen_port[n].u_corner.u_beat_r1``
     - tag of the read in flight
   * - ``gen_port[n].u_out.gen_entry[e].u_tag``
     - valid and tag of buffer entry e (0 drives the port)

The data (RAM words, the read data and the two buffer data registers) is one
copy. The buffer data registers have no reset, because their entry's valid bit
qualifies them.

Checkers
--------

``rtl/chan/checkers/elb_chan_checkers.f`` lists the bound checkers of the back
end and the top. ``elb_chan_axis_chk`` checks each output port: no ``tvalid``
in reset, ``tvalid`` held and the payload stable until ``tready``, known
payload, ``tdest`` on the port's channels, ``tuser`` exactly on the first beat
of a group and channels in increasing order. ``elb_chan_top_chk`` checks that
``s_axis_tready`` and ``apb_pready`` are low in reset and high once the reset
vote is released, and the APB error rules. ``elb_chan_corner_chk`` checks the
slot states: every state legal, at most one ``SLOT_WRITING`` and one
``SLOT_READING``, the states in ring order from the oldest slot, writes only
into a slot being written, reads only from a full or reading slot, drops only
when the write pointer's slot is taken, and releases only of a draining slot.
``elb_chan_out_chk`` checks that the buffer never receives a beat it has no
room for. ``elb_tmr_chk`` is bound to every ``elb_tmr_reg_mon``.

Formal proof
~~~~~~~~~~~~

``formal/chan_corner.sby`` takes one port's corner turn and output buffer at
full size, with sets from the post stage that carry any tags but come in pairs
(set 1 in the cycle after set 0 of the same frame) and a free ``tready``. The
RAM model keeps bit 0 of each word. Three runs are part of ``make formal``:

.. list-table::
   :header-rows: 1

   * - Run
     - Engine
     - Result
   * - ``chan_corner``
     - abc pdr, unbounded, data path cut away
     - slot states legal, at most one written and one read, ring order from
       the oldest slot, the slot being written at the write pointer, reads
       only from full or reading slots, drops only with every slot taken,
       releases only of draining slots, no beat into a full buffer, AXI4-Stream
       payload held while ``tvalid`` waits, and every group's channels exactly
       the enabled ones in increasing order with ``tuser`` and ``tlast`` in
       place (12 minutes)
   * - ``chan_corner_data``
     - abc bmc3, depth 28
     - a sample bit picked by the solver (one frame and channel for the run)
       appears at its frame's place in its channel's beat, and ``tdata`` is
       held while ``tvalid`` waits
   * - ``chan_corner_cover``
     - smtbmc, depth 56
     - a port with all four slots in use, a group of one beat, a full buffer

A drop needs four whole groups first (66 steps), which is past the cover
depth, so the drop path is reached by the tests with held-off ports instead. A
write pointer that skipped a slot was found by the unbounded run in 22 steps.

Synthesis
---------

``make synth-chan`` synthesizes ``elb_chan`` with the settings of ``make
synth`` (slow corner, 10.417 ns for ``clk``, ``syn/chan/elb_chan.sdc``),
counts the TMR copies in the netlist and times the netlist at both corners.
The tools and their versions are listed in ``tools/README.rst``.

The last run took the whole top to 464,610 cells, 54,716 of them flops, and
the 16 RAM macros, in 7.38 mm2. The 121 triplicated registers survive as 363
copies of equal width. The timing report of synthesis (ideal clocks, wires by
fan-out, before repair) had negative setup slack at the slow corner only in
the FFT, the post stage and the filter bank, down to -2.00 ns, while its
layout estimate met the clock with 0.60 ns to spare. The back end's tightest
path ran from ``apb_paddr`` through the write check to a counter with 0.10 ns
left, and the counters now clear from the plain address decode. The fast
corner met setup with 2.80 ns. Hold with ideal clocks and no wires was short
by 0.36 ns (slow) and 0.13 ns (fast) at the RAM inputs, which the layout's
hold repair is expected to fix. No layout of the channelizer has been run yet.
