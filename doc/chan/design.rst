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

Ingress
-------

``elb_chan_ingress`` takes the input stream, finds where each beat sits in
the frame and group structure, and asks the filter for one pass per beat.
It holds no sample data. The beat goes straight from the port into the
filter's history, so the ingress adds no cycle to the data path.

Handshake
~~~~~~~~~

``s_axis_tready`` is the majority of the three reset copies, so it is low
while the block is in reset and high from the first cycle after release.
Nothing else drives it, because the converter cannot be stalled. Every
beat with ``s_axis_tvalid`` high out of reset is accepted and shifts the
filter's history, whatever the state.

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``INGRESS_IDLE``
     - disabled, beats are accepted and ignored
   * - ``INGRESS_WAIT``
     - enabled, waiting for the anchor
   * - ``INGRESS_ALIGNED``
     - aligned, every beat requests a pass

Each cycle first works out the mode that applies to its own beat, and only
then looks at the beat. The register block presents a new ``CONTROL`` value
and the realign pulse in the first cycle they are in force, so both act on
the beat of that cycle. A realign request gives ``INGRESS_WAIT`` unless the
ingress is idle, and the beat of the same cycle can already be the new anchor.
Idle and waiting follow the enable directly. An aligned ingress looks at the
enable only on the first beat of a group: if the enable is clear in the cycle
that beat is accepted, the beat is ignored and the ingress goes idle. The
group in progress when the enable is cleared therefore always finishes, and if
the enable is set again before the next group starts, the ingress carries on
without a new anchor.

Anchor and block checks
~~~~~~~~~~~~~~~~~~~~~~~

A beat accepted while waiting becomes the anchor if it carries
``tuser[0]``. While aligned, a beat becomes the new anchor if it carries
``tuser[0]`` together with ``tuser[1]`` (a break), or ``tuser[0]`` alone at
a block position other than 0. The anchor is beat 0 of frame 0 of group 0,
and it requests the half-0 pass of that frame.

The block position counter is 0 at the anchor and wraps to 0 after the
position that equals ``BLOCK_LEN`` less one, in 10-bit arithmetic. The length
is read live from the register block, so a new value applies from its first
cycle in force, on the count as it stands. A position already past a
shortened length runs on to the end of its 10-bit range and wraps there. With
``BLOCK_LEN`` non-zero, a beat accepted while aligned is an alignment error
if any of these holds:

* it carries ``tuser[0]`` without ``tuser[1]`` at a position other than 0,
* it carries no ``tuser[0]`` at position 0,
* its ``tlast`` differs from whether it is the last beat of its block.

A break beat is never an alignment error, and beats accepted while waiting
or idle are not checked. A missing ``tuser[0]`` leaves the counters running.
With ``BLOCK_LEN`` at 0 nothing is checked and only a break moves the
anchor.

For example, with ``BLOCK_LEN`` at 16 and the anchor on beat 100, the block
positions of beats 100 to 115 are 0 to 15. If beat 105 carries ``tuser[0]``,
that is one alignment error, and beat 105 is the new anchor at position 0.
If beat 116 has no ``tuser[0]``, that is one alignment error, and beat 132
is expected to carry it.

Frame numbering and history
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 4-bit beat counter numbers the beats of a group from the anchor. Bit 0 is
the half of the pass, and bits 3:1 are the frame. Each accepted beat of an
aligned ingress, and the anchor itself, requests one pass with the tag
``{half, frame, history_ok}``. ``history_ok`` is set for frame 7 of group 0
and for every frame after it, until the next anchor. The history-full status
is set once the 16th beat after the anchor has been accepted, and both are
cleared by an anchor and when the ingress leaves the aligned state.

An anchor abandons the frame in progress. If the anchor falls where a
frame's second beat was expected, the filter has already sent that frame's
half-0 pass and its half-1 pass never comes.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
     - Meaning
   * - ``ingress_pfb_beat_valid``
     - same cycle
     - a beat is accepted (``s_axis_tvalid`` and ``s_axis_tready``)
   * - ``ingress_pfb_beat_data``
     - same cycle
     - ``s_axis_tdata``
   * - ``ingress_pfb_beat_half``
     - same cycle
     - the half of the pass that this beat requests
   * - ``ingress_pfb_compute_valid``, ``ingress_pfb_compute_tag``
     - next cycle
     - one pass and its frame tag
   * - ``ingress_regs_align_error``, ``ingress_regs_break``
     - next cycle
     - one-cycle events, at most one each per beat
   * - ``ingress_regs_aligned``, ``ingress_regs_history_full``
     - registered
     - status levels

Triplicated registers
~~~~~~~~~~~~~~~~~~~~~

Every register of the ingress is an ``elb_tmr_reg_mon``, and
``ingress_disagree`` is the OR of their disagreement flags.

.. list-table::
   :header-rows: 1

   * - Instance
     - Bits
     - Content
   * - ``u_state_reg``
     - 2
     - state
   * - ``u_position_reg``
     - 10
     - block position of the next beat
   * - ``u_count_reg``
     - 4
     - beat in group of the next beat
   * - ``u_history_reg``
     - 1
     - history full
   * - ``u_compute_valid_reg``
     - 1
     - pass request
   * - ``u_compute_tag_reg``
     - 5
     - frame tag of the pass
   * - ``u_events_reg``
     - 2
     - alignment error and break events

Checker
~~~~~~~

``elb_chan_ingress_chk`` keeps its own block position from the anchors it
sees in the pass tags and, while the block length holds still, predicts every
alignment error and every new anchor of a beat accepted while aligned. It also
checks the handshake, that passes and events follow accepted beats, the order
of halves and frames, the rise of ``history_ok`` at frame 7, and the beat
that stops a disabled ingress.

Polyphase filter
----------------

``elb_chan_pfb`` holds the input history and computes the 64 branch outputs
of a frame in two passes of 32 branches. It runs one pass per request, with
a fixed latency of three cycles from ``ingress_pfb_compute_valid`` to
``pfb_fft_valid``, so a beat accepted in cycle t gives its points in cycle
t + 4. Nothing waits for the next input beat.

History and sample select
~~~~~~~~~~~~~~~~~~~~~~~~~

Branch p of frame m needs samples 32m + 31 - p - 64k for k = 0 to 3.
Because both 32 and 64 are multiples of 16, the sample always sits in lane
(15 - p) mod 16, and it lies floor((p + 64k) / 16) beats before the frame's
second beat. The pass after the second beat forms branches 0 to 31, and the
pass after the first beat forms branches 32 to 63, which reach back exactly
as far but start one beat earlier. Multiplier (p, k) for p below 32
therefore serves two taps with the same lane: h[p + 64k] on the slot above
in the second pass, and h[p + 32 + 64k] on the next deeper slot in the first
pass.

For example, multiplier (5, 2) reads lane 10. In the second pass it takes
the beat 8 slots back with h[133], and in the first pass the beat 9 slots
back with h[165].

The history keeps the 14 previous beats, and the beat being accepted serves
as slot 0. When a beat is accepted, every multiplier loads two samples: the
one for its second-pass coefficient and the one for its first-pass
coefficient, with the sample of the pass that does not run set to zero. The
half comes straight from the ingress for this (``ingress_pfb_beat_half``),
because the voted tag arrives one cycle later.

Arithmetic
~~~~~~~~~~

With one of its two samples zero, a multiplier forms s2 h2 + s1 h1 for two
constants, and the pass half never reaches the multiplier logic. Each
coefficient is cut into 4-bit slices, the top one (2 bits) signed and the
others unsigned, and each slice gives one partial product of 21 bits. Since
one of the two products is zero, the partial product is their OR, so no
adder joins them. A multiplier whose half was fed to every partial product
gate instead, or one built from wider slices, left paths of 1 to 2 ns over
the period in the synthesis report, mostly buffer chains and long carry
chains.

The next stage cuts every partial product, shifted to its weight, at the
rounding point 2^14. The low 14 bits of the partial products of a branch
are added to 2^13, and only the carry out of that sum (5 bits) is kept. The
bits above the rounding point are added per tap, and the last stage adds
the four tap sums and the carry. This gives exactly rnd(acc, 14), because
the low sum is never negative and the floor of (H 2^14 + L) / 2^14 is
H + floor(L / 2^14) for integer H.

The widest branch of the prototype has a coefficient magnitude sum of
63,778 codes, so no branch output exceeds 127,556 in magnitude for any
input, which needs 18 bits with sign. The sums above the rounding point are
therefore formed modulo 2^18, which is exact, and the result is
sign-extended to the 24-bit ``data_t``. An elaboration check recomputes the
bound from the table. The widest adder in the filter is the 19-bit low sum.

.. list-table::
   :header-rows: 1

   * - Stage
     - Enable
     - Registers
   * - sample select
     - accepted beat
     - two samples per multiplier, 4,096 bits
   * - partial products
     - ``ingress_pfb_compute_valid``
     - five per multiplier
   * - split at the rounding point
     - partial-product valid
     - carry per branch, high sum per tap
   * - branch outputs
     - split valid
     - 32 values of 24 bits

Output
~~~~~~

Branches 2i and 2i + 1 of a pass form point i, the real and imaginary part.
The pass after a frame's second beat (half 1) carries z[0] to z[15], and
the pass after its first beat (half 0) carries z[16] to z[31].

Triplicated registers
~~~~~~~~~~~~~~~~~~~~~

The history, the selected samples and every product and sum are single
registers with explicit enables and no reset. The valid bit and the frame
tag of each stage are ``elb_tmr_reg_mon`` instances, and ``pfb_disagree``
is the OR of their flags.

An upset in a data register spoils data only. A bit of ``history_q`` is read
by the passes until its beat leaves the history, which is at most 14 passes
in 8 consecutive frames. A bit of ``select_second_q``, ``select_first_q``,
``part_q``, ``split_carry_q``, ``split_high_q`` or ``sum_branch_q`` spoils
the one pass that holds it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Valid
     - Tag
   * - partial products
     - ``u_part_valid_reg``
     - ``u_part_tag_reg``
   * - split at the rounding point
     - ``u_split_valid_reg``
     - ``u_split_tag_reg``
   * - branch outputs
     - ``u_sum_valid_reg``
     - ``u_sum_tag_reg``

Checker
~~~~~~~

``elb_chan_pfb_chk`` checks that the history moves on accepted beats only,
that the sample of the pass that does not run is zero, that every pass leaves
exactly three cycles after its request with its own tag, and that a pass with
``history_ok`` carries no unknown bit.

FFT
---

``elb_chan_fft`` computes the specification's 32-point transform bit for bit,
16 points per cycle. The filter hands it a frame in two halves: half 0 carries
z[16..31] and half 1 carries z[0..15]. Each half has its own bank of 16
points. A half that arrives while a half of the other kind with the same frame
number and ``history_ok`` waits completes the frame, and any other arrival
takes the waiting place. That drops a frame abandoned at a new anchor, and it
also pairs the halves in either order, although the filter always sends half 0
first.

The first stage (span 16) is the only one that needs both halves. Its sums are
v[0..15] and its rotated differences v[16..31], and from then on the two never
meet again: the sums turn into the even bins and the differences into the odd
bins. The twiddle of every later stage depends only on the position inside a
16-point half, so one 16-point pipeline with fixed constants serves both
halves, the sums in one cycle and the differences in the next. The output is
then exactly the order the post stage wants (part 0 the even bins, part 1 the
odd bins), and inside a part bin i is the point at index bitrev4(i).

A frame is formed at most every other cycle, because it needs two arrivals.
That is why the shared pipeline never gets two halves at once, and why the
sums can wait in the first stage's register for one cycle: the next frame
cannot overwrite them earlier.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Instance
   * - 1
     - both halves in their banks, the frame formed
     - ``u_pending``, ``u_formed``
   * - 2
     - span 16, sums and differences
     - ``u_first``
   * - 3 to 5
     - W32^n rotation of the differences; the sums take the last register in 4
     - ``u_rotate1``, ``u_sums``
   * - 5 (part 0), 6 (part 1)
     - span 8
     - ``u_butterfly2``
   * - 6 to 8
     - W32^2n rotation of the upper half of each block
     - ``u_rotate2``
   * - 9
     - span 4
     - ``u_butterfly3``
   * - 10 to 12
     - W32^4n rotation
     - ``u_rotate3``
   * - 13, 14
     - span 2 with its -j, then span 1 and the bin order
     - ``u_last``

Cycle n is the cycle in which a stage's register holds part 0, counted from the
cycle in which the second half is valid at the input, so part 0 is valid at the
output 14 cycles later and part 1 in the cycle after.

Rotations
~~~~~~~~~

A twiddle product is too slow for one cycle at the slow corner, and so is any
adder that spans the 43-bit sum. ``elb_chan_twiddle_round`` therefore splits
each data value at bit 12 and each constant into three 6-bit slices (the top
one signed). In its first stage it registers the twelve partial products of
the halves with the slices, none wider than 20 bits. In the second it cuts
every weighted partial product at the rounding point (bit 16) and at the middle
of the result (bit 28), and sums each segment apart: the low segment with the
rounding constant 2^15 keeps only its carry, the middle one its sum with the
carry out, and the top one its sum modulo 2^12 (2^13 for the 25-bit values of
the post stage). In the third the three join::

    rnd(S, 16) = ((L + 2^15) >> 16) + M + 2^12 T

which is exact modulo 2^24, the width of the result in the FFT. As an example, the
partial product of the high half with the middle slice has weight 2^18, so its
two lowest bits go to the low segment, the next twelve to the middle one and
the rest to the top. The post stage gives the unit the constants of both parts
and selects between the two products at the end of the first stage, which
keeps the tag's fan-out off the multipliers.

The twiddles 1 and -j skip the
multipliers and only wait, so every point of a stage leaves in the same cycle.

Widths
~~~~~~

Every FFT value is a sum of branch outputs turned by twiddles of magnitude one
at most, so it is bounded by the sum over the 64 branches of their largest
magnitude. With full-scale codes of the right signs that sum is 5,464,836,
0.65 of 2^23, so 24 bits hold every value of the transform without a wrap. The
split output 2X is at most twice that and fits 25 bits. The range checkers
assert it in simulation, and the unit bench drives the sign patterns that
drive each bin and each channel to its largest value.

Post stage
----------

``elb_chan_post`` takes the bins of one part per cycle. Channel c needs bins
c and 32 - c, which have the same parity, so part 0 gives the 16 even channels
and part 1 the 16 odd ones. Pair unit k (0 to 7) serves channel c = 2k + part
and its mirror 32 - c. The mirror's E and D are E* and -D*, and with the
table's W64^(32 - c) = -conj(W64^c) its T is T* exactly, up to the rounding of
its imaginary part, which is rnd(-P) for the same exact product sum P. Round
half up is not symmetric, so the pair unit rounds P twice, once with 2^15 and
once with 2^15 - 1 (``result_mirror``), since -rnd(-P) is
floor((P + 2^15 - 1) / 2^16). Pair unit 0 in part 0 serves channel 0, whose
mirror is itself. Channel 16 is also its own mirror, and its twiddle -j leaves
2 conj(Z[16]) without a multiplier.

.. list-table::
   :header-rows: 1

   * - Lane
     - Part 0
     - Part 1
   * - k = 0 to 7
     - channel 2k
     - channel 2k + 1
   * - 8
     - channel 16
     - channel 31
   * - 8 + k, k = 1 to 7
     - channel 32 - 2k
     - channel 31 - 2k

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - 1
     - own and mirror bin of each pair unit
   * - 2
     - E = A + conj(B), D = A - conj(B), and channel 16
   * - 3 to 5
     - T = D W64^c, with both roundings of T.im
   * - 6
     - I0 and Q0 of the 16 lanes, with the commutator sign
   * - 7 to 9
     - gain products
   * - 10
     - saturation and its count
   * - 12, 13
     - set 0, then set 1

Cycle n is the cycle in which a stage's register holds part 0, counted from the
cycle in which part 0 is valid at the input. Set 0 leaves with part 1, so it
is valid 12 cycles after part 0 came in, and set 1 one cycle later.

Where the commutator sign flips a lane, stage 6 needs -u for the sum or
difference u. We form it as ~(u - 1): stage 5 already takes 1 off E.re and
adds or takes 1 from E.im in registers of its own, so the flip only inverts
the adder outputs and its fan-out stays off the carry chains.

Gains
~~~~~

``elb_chan_gain_round`` multiplies a 25-bit I0 or Q0 by its 16-bit gain in the
same three stages as the rotations, with the sample split at bit 12 and the
gain in four nibbles, so eight partial products of at most 13 by 5 bits, which
the second stage sums in the same three segments. The 32
gains and the mask sit in a triplicated shadow (``u_shadow``), which loads at
the end of the cycle in which part 0 of frame 0 is in stage 5. The gain stage
then reads the new values with that part, while the last part of the group
before, one stage ahead, still reads the old ones. The mask also decides which
saturations count, and each port's half of it goes out in every set tag. A
frame's saturations are reported on ``post_regs_saturations`` in the two
cycles before its set 0 leaves, one count for each part.

Set order
~~~~~~~~~

The corner turn wants local channels 0 to 7 of both ports in one cycle and 8
to 15 in the next. The even channels of a frame are held for one cycle
(``even_s11``) until the odd ones are saturated, then set 0 goes out, and the
odd lanes that set 1 needs are held one more cycle (``odd_s11``). Part 1 of
the next frame can reach stage 10 in the cycle of set 1 at the soonest, so the
held lanes are never overwritten early.

Protected state
~~~~~~~~~~~~~~~

The data is one copy with explicit enables and no reset. Every valid bit and
tag, and the gain and mask shadow, is an ``elb_tmr_reg_mon``, and the units'
``disagree`` outputs are the OR of their flags.

.. list-table::
   :header-rows: 1

   * - Instance
     - Width
     - Holds
   * - ``u_fft.u_pending``
     - 6
     - the waiting half: valid and tag
   * - ``u_fft.u_formed``, ``u_fft.u_first``, ``u_fft.u_sums``
     - 6 each
     - the formed frame, the first stage, the sums' wait
   * - ``u_fft.u_rotate1``, ``u_rotate2``, ``u_rotate3``: ``u_flow1`` to
       ``u_flow3``
     - 6 each
     - the three rotation stages
   * - ``u_fft.u_butterfly2.u_flow``, ``u_fft.u_butterfly3.u_flow``
     - 6 each
     - the butterflies of spans 8 and 4
   * - ``u_fft.u_last.u_flow1``, ``u_flow2``
     - 6 each
     - spans 2 and 1
   * - ``u_post.g_flow[n].u_flow``, n = 1 to 10
     - 6 each
     - stages 1 to 10
   * - ``u_post.g_pair_split[k].u_flip``, k = 0 to 7, ``u_post.u_centre_select``
     - 1 each
     - the commutator sign of pair unit k and the source of lane 8, for stage 6
   * - ``u_post.u_shadow``
     - 544
     - the group's 32 gains and mask
   * - ``u_post.u_set_flow``
     - 6
     - the set stage: valid, set, frame, ``history_ok``

The data registers are single copies. An upset in one corrupts the frame it
holds and nothing after it. For a datapath upset test, ``u_fft.u_butterfly2.point_q``
(``cdata_t [15:0]``, packed, 768 bits) holds one half of a frame after span 8,
and ``u_post.sample_s10`` (``out_sample_t [15:0]``, packed, 512 bits) holds the
16 saturated samples of one part. A bit of the first changes the FFT output of
one part of one frame, a bit of the second one sample of one channel.

Checkers
~~~~~~~~

``rtl/chan/checkers/elb_chan_fft_post_bind.sv`` binds four checkers.
``elb_chan_fft_chk`` asserts that a frame is formed at most every other cycle,
that every formed frame leaves as part 0 and then part 1 exactly 14 cycles
later with its tag and that nothing else leaves, that both halves of a frame
carry the same ``history_ok``, and that the first stage fits the data width.
``elb_chan_fft_range_chk`` (on every butterfly stage) and
``elb_chan_fft_rotate_chk`` (on every rotation stage) recompute the exact
values of their stage from its inputs and assert that they fit. ``elb_chan_post_chk``
asserts the part order at the input, set 0 exactly 12 cycles after part 0 and
set 1 right after it, the same tag on both ports, a shadow that changes only
when it loads, at most 16 saturations a cycle, and 2X within the split width
with either sign.

Synthesis
~~~~~~~~~

Each unit was synthesized alone at the slow corner, 10.417 ns, with the
settings of ``make synth-chan`` and constraints that give its ports 1 ns on
either side. The timing report has ideal clocks and wires by fan-out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (mm2)
     - Worst setup slack, aim 95%
     - Worst setup slack, aim 80%
   * - ``elb_chan_fft``
     - 132,423
     - 17,870
     - 1.95
     - -1.81 ns
     - +0.15 ns
   * - ``elb_chan_post``
     - 167,725
     - 15,323
     - 2.20
     - -1.42 ns
     - +0.33 ns

The cells, flops and area are those at 80%, which took under 1% more area
than 95%, and the post stage's figures at 95% are from before its sign
registers (see ``tools/README.rst`` on the aim). In the whole channelizer the
report puts the first-stage partial products of ``u_rotate1`` and of the
split's twiddles up to 2.1 ns late at either aim, while the synthesis
estimate meets the clock. Those paths start at heavily loaded flops (the sum
and the difference of the first stage share their lowest bit, and synthesis
merges the two registers), and the report times their fan-out trees at the
smallest cells, which the layout builds anew. No layout has been run, so
whether they close there is open.

Unit bench
~~~~~~~~~~

``make chan-unit`` runs ``dv/chan/unit``: ``fft_post_cases.py`` writes the
stimulus and the expected bins, sets and saturation counts from the
specification's formulas, and ``tb_elb_chan_fft_post`` compares every bit of
both units' outputs. The cases cover random frames back to back and with gaps,
the full-scale sign patterns, halves in either order with long gaps and
abandoned halves, gains up to 0xFFFF, and bins that put the split's twiddle
sums exactly half way between two outputs. Gains and masks change in the
middle of every group. Most cases also force single-copy upsets into every
kind of triplicated register of the two units and expect an unchanged output
and a ``disagree`` flag.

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

The read side keeps the channels of its slot that are still to be read
(``pending`` in ``u_read``). It reads the lowest pending channel, and the beat
is the last of the group when no other channel is pending. When the last
channel of a slot is read, ``pending`` is loaded with the mask that the next
slot latched at admission, and when the slot that the read side waits on is
admitted, with the admitted mask. The choice of the channel thus starts from
flops. An earlier form took the slot's mask through a multiplexer into two
priority encoders and missed the clock by 0.57 ns in the whole block. A read is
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
     - read pointer, pending channels and first-beat flag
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
       place (6 to 16 minutes)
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

The constraints take 0.3 ns of setup and 0.1 ns of hold uncertainty on
``clk``, a transition on every input and a load on every output, with their
reasons in the SDC. The last run took the whole top to 503,744 cells, 61,753
of them flops, and the 16 RAM macros, in 8.01 mm2. The 130 triplicated
registers survive as 390 copies of equal width. The timing report of
synthesis (ideal clocks, wires by fan-out, before repair) had its worst setup
slack at the slow corner, -1.96 ns, on a path from the reset synchronizer into
the corner turn's read state. The corner timing reports -24.94 ns (slow) and
-4.46 ns (fast) at the recovery checks of a reset net with 640 loads on one
inverter, which synthesis leaves for the layout to buffer. Before these
constraints the report's worst slack was -1.01 ns, on the paths from
``m1_axis_tready`` into the corner turn's read state, with the post stage's
split adders (stage 6) up to 0.84 ns late and the stage 5 sums with the sign's
-1 up to 0.51 ns (the tag's fan-out). Hold with ideal clocks and no wires is
short by 0.43 ns (slow) and 0.22 ns (fast), both at a RAM address input, which
the layout's hold repair is expected to fix. No layout of the channelizer
has been run yet.
