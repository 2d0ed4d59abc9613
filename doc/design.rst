Design
======

This page explains how the block is built, for a colleague who is about to
review or change the RTL. What is visible at the ports is specified in the
interface specification, and this page does not repeat its numbers.

Overview
--------

.. code-block:: text

   adc_clk                                                           sys_clk
   ----------------------------------------------------------------+---------------------------
   elb_ingress -> elb_og_corr -> elb_skew_corr (GOS) -> elb_fifo_wr = elb_ram_2p = elb_fifo_rd -> AXI4-Stream
        |                        elb_out_sat (GO)   |   ^          |
        v                                           v   elb_frame_align
   elb_health_mon --- gate ------------------> elb_lms                 |
                                                    | steps            |
   elb_scrubber <-> elb_tmr_store <-----------------+- elb_reg_bridge <== bridge = elb_apb_regs <- APB4
                                                       (mailbox end)  ==  mailbox = (alarms, status)

Everything left of the boundary runs on ``adc_clk`` and everything right of it
on ``sys_clk``. The FIFO, the register bridge and the status mailbox are the
only things that cross. Their control flags and pointers go through
``elb_ptr_sync``, which holds one two-flop synchronizer (``elb_sync``) per
TMR copy and votes their outputs, and the data they guard is read directly
(see `Clock crossings`_).

The top level ``elb_tiadc`` takes the variant as a parameter, and
``elb_tiadc_gos`` and ``elb_tiadc_go`` pin it. The GO build has no skew
stage, no skew words in the store, and a one-stage saturation
(``elb_out_sat``) in its place.

Sample pipeline
---------------

The datapath takes a beat every cycle and has no valid signal and no reset.
Each stage is a register, and the stage number is part of the signal names
(``_s4`` and so on).

.. list-table::
   :header-rows: 1

   * - Stage
     - GOS
     - GO
   * - 1
     - port register (``elb_ingress``) and the coefficient set register
     - same
   * - 2
     - two partial products per lane, the 16-bit gain split in halves
     - same
   * - 3
     - gain product
     - same
   * - 4
     - offset subtract and rounding to v (4 fraction bits, unsaturated)
     - same
   * - 5
     - beat held until the next beat's v exists
     - saturation to 12.4, output of the datapath
   * - 6
     - pair differences of the differentiator
     - FIFO admission register
   * - 7
     - carry-save tree of the differentiator, registered as a sum and a
       carry word
     - RAM write
   * - 8
     - carry-propagate add, rounding to d
     - 
   * - 9
     - skew product in two halves
     - 
   * - 10
     - product, rounding constant and v in one sum, saturate, output of the
       datapath
     - 
   * - 11, 12
     - FIFO admission register, RAM write
     - 

The coefficient set of a beat is registered from the store's voted words at
stage 1 and travels down the pipeline with the beat, so a store write can
never split a beat. The differentiator needs 13 samples of the next beat, so
the skew stage keeps a window of three beats of v values, each corrected with
its own beat's coefficients, and the skew coefficient of the output beat is
the one that travelled with it.

The differentiator taps are sums of at most three signed powers of two, so the
tree is built from shifted copies of the pair differences. A negative digit
enters inverted, and all the +1 corrections and the rounding constant are
folded into one constant term. The pair subtraction, the tree and the
final add each get a stage of their own, which leaves every stage of the
differentiator well inside the slow corner. The stage saved at the end comes
from adding v into the product sum before the shift: v sits above the 16
dropped bits, so sat16(v + ((s·d + 2^15) >>> 16)) equals
sat16((s·d + 2^15 + v·2^16) >>> 16).

Ingress
-------

``elb_ingress`` holds the port register, which is stage 1 of the datapath,
and the over-range capture behind ``OVR_CAPTURE``. The lanes' over-range bits
are folded per sub-converter (lane i into sub-converter i mod 4) and set the
sticky capture, an ``elb_tmr_reg`` that the register bridge clears by
write-one-to-clear. A set wins over a clear of the same bit on one edge. The
OR of all 16 bits is the over-range alarm event of the beat.

Like the rest of the datapath, the port register has no reset. The domain
leaves reset on the second edge after ``adc_rst_n`` rises, so on the first
edge out of reset (edge 3) the register still holds the beat of edge 2, which
was sampled in reset. A settled flag, an ``elb_tmr_reg`` cleared by the
reset, rises on edge 3 and gates the over-range bits into the capture and the
event. The first beat they take is therefore the beat of edge 3, captured on
edge 4. The flags that travel down the pipeline with their beat are not
gated here, because their consumers already skip the beats sampled in reset:
the aligner with its settle counter, the monitor with a settled flag of its
own, and the estimator through the monitor's gate, which is up after reset.

Protected state
---------------

Every control register is an ``elb_tmr_reg``: three ``elb_tmr_flop``
instances with their own next-value logic, a bitwise majority voter, and each
copy reloading from the vote on every clock. Each copy has its own reset,
from one of three reset synchronizers per domain, so an upset in a
synchronizer resets one copy only. The copies are separate instances with
keep attributes, and ``make synth`` counts their flops in the netlist.

Checkers leave reset on the majority of the three reset copies, as the logic
does. Data that is not control is single copy: the sample pipeline, the RAM,
the output buffer data, the bridge payload, the bridge read data and the
mailbox copy.

Three triplicated registers have no reset: the FIFO entry tags, the answer
of the bridge acknowledge (its tag and error) and the system end's sent
bridge transfer (its held flag and tag). The other domain reads the FIFO
tags, the answer and the tag of the sent transfer directly, and a reset of
their own domain must not change them while it does (see `Clock
crossings`_). The sent transfer must also outlive
a system reset, like the APB access it belongs to (see `Registers`_). They
are written or cleared before anything reads them, so nothing depends on
their value at power-up.

Frame aligner
-------------

``elb_frame_align`` looks at the frame-sync flag of each beat at the end of
the datapath, beside the FIFO write side. It keeps a beat-in-block and a
block-in-frame counter and registers "the next beat is a block start" and
"the next beat is a frame start" one beat ahead, so the per-beat outputs are
a few gates from voted registers and the beat's own flag. A ``FRAME_CFG``
write is seen one cycle after the store write, when the new L and M are
already on the store outputs. After a converter reset a settle counter
ignores pulses until the datapath has flushed the beats sampled during the
reset.

FIFO
----

The write side (``elb_fifo_wr``) registers each beat with its admission
decision and tags, and writes the RAM one edge later. The room check uses
free counts prepared one cycle ahead, with and without the beat in the
admission register, so that the comparison with L is short. The write side
publishes two Gray counters: the write pointer, and a count of completed
blocks, which steps by one and so crosses safely, where a pointer past the
last block end would jump by L.

The read side (``elb_fifo_rd``) releases the head block when the synchronized
level reaches the fill level or when a completed block is waiting, and then
reads it to its end. The RAM answers one cycle after a read, so a read is only
issued when the two-entry output buffer will have room for its data. Level,
release and data-available flags are prepared one cycle ahead for timing.

The break mark on ``axis_tuser[1]`` is a third tag bit beside block start and
block end, kept in the same three-copy tag array and read by the read side
together with the other two. The write side sets it on an admitted block
start when the beat in the admission register, the one just before the
block, is not being written. We use that one test instead of a list of
causes, because every cause (lock, a dropped block, a reset or link loss of
either side) leaves at least one beat unwritten before the next admitted
block, and a block that follows the previous one without a gap always has
its predecessor's last beat in the admission register. Causes that meet
therefore give exactly one mark, on the first block actually written. A
cause does not always give a mark, though. When lock is lost and regained
inside an admitted block, the next eligible block can start on the beat after
that block's last beat, and it follows the stream without a gap. The block
checker of the write side asserts the mark in both directions against the
writes it sees at the RAM port, and asserts that every gap before a written
block start has a cause. The stream checker asserts the mark on the first
block after every reset or link loss of the read side.

Both sides have an ``elb_fifo_link`` for the reset handshake: a side in reset
raises its request flag, the other side clears its pointers and acknowledges,
and the first side becomes operational only after seeing that acknowledge and
then its fall. A synchronized pointer passes one more register after the
vote, the one where the level and free counts are prepared, so that a peer
reset is always announced before a pointer that the reset may have garbled is
used.

Registers
---------

``elb_apb_regs`` answers system registers at once and sends converter
registers through the bridge. The access is captured into payload flops that
the system reset does not clear, and a request with a one-bit tag is raised.
``elb_reg_bridge`` performs the access in one converter cycle: it merges the
strobes with the voted word, checks the merged value against its clamp or
legal range, and either writes the store or refuses, then acknowledges with
the tag, data and error. The system end completes the APB transfer only on a
matching tag. A link state machine on both ends repeats the reset handshake
after a reset of either side before any access is allowed.

The tag and error of the acknowledge sit in their own triplicated register
(``u_answer``) beside the read data register, and neither has a reset. The
system end reads all three directly once its synchronizer shows the
acknowledge. A converter reset drops the acknowledge at once, but the system
end still sees it for up to two of its edges, so if the tag cleared with the
reset, ``ack_match`` would change between system edges and the three copies
of the system end's bridge state could resolve differently. With the answer
held, the system end either completes the access with the answer or sees
``down`` first and returns ``pslverr``.

The tag also tells the system end whether a transfer has been performed. The
answer holds the tag of the last access that the converter end performed, and
a new access takes the other tag, so the converter end always performs it
(``a_request_new_tag`` in the control checker). The system end keeps the
transfer it sent, a held flag and the tag, in ``u_transfer``. This register
has no reset and clears on any edge outside an access phase and on
``pready``, so a system reset leaves it set for as long as the master keeps
the access phase. After the relink the system end compares the tag of a
held transfer with the answer. If they match, the converter end performed the
transfer before or during the reset, and the system end completes it from the
answer (error and read data) without sending it again. Otherwise it sends the
transfer with the same tag. For this check the answer is read without an
acknowledge, which is safe because it holds still from the link handshake
until the converter end performs the next access.

For example, take a ``FRAME_CFG`` write while the answer holds tag 0:

#. The system end sends the write with tag 1. The converter end writes the
   store, which restarts alignment, and loads tag 1 into the answer.
#. ``sys_rst_n`` falls before ``pready``. The system end's bridge state
   returns to reset, so its request falls and its link request rises, but the
   master keeps the access phase and ``u_transfer`` keeps the flag and tag 1.
#. The converter end sees the request fall, drops its acknowledge and goes
   through the link handshake. The answer keeps tag 1, because the converter
   end was not reset.
#. The system end's link comes up on edge u. In the cycle after it, the
   system end finds tag 1 in the answer, so it moves to ``ACCESS_RESPOND`` on
   edge u+1 with the answer's error and raises ``pready``, and the transfer
   completes on edge u+2. The store was written once and alignment restarted
   once.

After its own reset the converter end loads the answer once, on its step from
``LINK_RESET`` to ``LINK_ACK``, with the tag of the system end's sent
transfer, the error set and the read data zero. The system end reads no answer
at that point, because it is waiting in the link handshake itself. The load
settles a transfer that the system end still holds through resets of both
ends, whether or not it saw ``down``: its tag is now in the answer, so it
completes with ``pslverr``, like any access that meets a converter reset, and
it is not sent to the converter end that has just left reset. A converter
reset that begins after ``sys_rst_n`` is released can come too late for that:
the system end may already have linked up, found its tag in the earlier answer
and completed the transfer from it, and the reset then undoes a landed write
as any converter reset does. Without the load, a transfer performed before the
converter reset would complete normally, although the reset has undone it, and
one not yet performed would be performed. The load also makes the answer known
from power-up on, which the tag rule needs for the first access, because the
sent transfer clears on the first edge outside an access phase. When no
transfer is held, the tag that the load takes may be changing, and any value
will do, because the next new access takes the other tag anyway.

The store (``elb_tmr_store``) has one write port behind a fixed-priority
arbiter whose requesters are an array in priority order: the scrubber's
recovery, the bridge, the estimator and the scrubber's rewrite.

The mailbox copies the converter status and one toggle per event type to the
system side. Each event sets a pending bit, and loading a copy flips the
toggle of every pending event and clears the pending bits, so a toggle flips
at most once per copy and events close together are never lost. The system
end compares the toggles of each copy with those of the copy before and
raises a sticky alarm for every toggle that changed.

Some copies cannot be compared and only become the system end's baseline:
the first copy after a system reset, and the first copy after a converter
reset, which the converter end marks fresh because its toggles restarted from
zero. A baseline copy raises no alarm, so it must not take any event with it.
The system end therefore answers a copy on one of two flags,
``sys_conv_mailbox_ack`` for a compared copy and ``sys_conv_mailbox_baseline``
for a baseline. The converter end keeps the events of the copy in flight
(``sent``), and on a baseline answer it puts them back into its pending set,
so they go with the next copy, which is compared. For example, an over-range
on the third beat after a converter reset is carried by the fresh copy, comes
back on the baseline answer, and flips the toggle again in the next copy,
which raises ``ALARM.OVER_RANGE``. The two answer flags are never high
together and each falls before the other can rise, so the converter end
cannot mistake one for the other through its synchronizers.

After a system reset the system end may see the converter end's last request
once more, although the converter end has already dropped it. A new copy is
therefore loaded only when the converter end's link is up and it sees no link
request, and the system end leaves its link request only once it sees the
mailbox request low, so no copy changes while the system end can still see a
request for it.

One case raises an alarm twice. If the system end compares a copy and is then
reset before the converter end has seen the acknowledge, it takes the same
copy again as its baseline and the events come again in the next copy. The
alarm is then raised after the reset as well, for an event that came no more
than a few cycles before it. We accept this, because the converter end cannot
tell this case from a copy that was never compared.

Clock crossings
---------------

Three kinds of path go from one clock to the other, and synthesis lists no
others:

* flop to first synchronizer stage: the FIFO's Gray pointers and completed
  block count, the link flags of both FIFO sides, and the request, acknowledge
  and link flags of the bridge and the mailbox,
* FIFO tags: the read side reads the tag array of the write side directly,
  into its release state, the read-in-flight tag and the blocks-read count.
  An entry's tag is written on the converter edge that moves the write
  pointer past it, and the read side sees that pointer only through its
  synchronizer, so the tag has been stable for two system cycles when it is
  used,
* handshake payload: the APB access held in ``elb_apb_regs`` is taken into
  a register of the converter end on every edge, and the answer, the read
  data and the mailbox copy held on the converter side are loaded by the
  system end. Each word stays still from before its flag rises until the
  other side can no longer see the flag in its synchronizer, through a reset
  of the side that holds it too, so none of these registers has a reset. The
  request tag is read directly into the answer rather than through the
  payload register, and it is kept in the system end's sent transfer, which
  has no reset either.

The system end's checker asserts that the answer, the read data and the
mailbox copy hold still while a majority of its synchronizer copies hold the
flag in either stage (``a_answer_still`` and ``a_copy_still``). A single copy
is left out because an upset there never reaches the vote.

The SDC gives each clock a setup and a hold uncertainty (the converter's
clock comes from off chip, so ``adc_clk`` takes the larger setup figure),
every input a transition and every output a load, each figure with its
reason, and the layout times against them at both corners.

The SDC does not declare the clocks asynchronous, because that leaves all of
these untimed and nothing then keeps the bits of a Gray pointer, or of a
payload word, from arriving in different capture cycles. Every path between
the clocks instead has a maximum delay of one ``sys_clk`` period (10.417 ns),
measured without clock latency, in both directions, and hold is not checked
across the clocks. The paths from the first synchronizer stage onward, and
the reset synchronizers, stay inside one domain and keep their normal
single-cycle checks. A Gray pointer therefore settles within one capture
cycle of any change, and a payload word is stable at least one cycle before
the synchronized request or acknowledge that lets it be used.

The converter end decodes the access from its payload register, not from
the system end's flops. Straight from those flops the decode was about 45
cells deep, into the store's write port and the coefficient state machines,
and under the one-period bound it missed by 0.25 ns at the synthesis
estimate in GO. The register costs no cycle, because the payload settles
within one system period, which is shorter than a converter period, so it is
in the register by the edge on which the synchronized request rises. The
longest crossings are now the FIFO tags into the read side's release logic.
``make synth`` prints the worst slack of each crossing per corner, and the
layout check fails on a negative one.

Estimator
---------

The estimator (``elb_lms``) sits beside the FIFO write side and looks at the
same corrected beat, so it sees every beat whether or not the FIFO takes it.
It has two parts with a narrow interface between them: the vote unit hands
the step engine the sign of each closed window sum, and nothing else.

The vote unit (``elb_lms_vote``) turns each beat into eleven decisions
(four offsets, three gains and four skews). Offset and gain decisions are
small sign counts. The skew decision is a sum of magnitudes,
``|y_k - y_(k-1)| - |y_(k+1) - y_k|`` over the four groups, which carries
1.2 to 1.5 times the signal-to-noise ratio of a sign vote and still needs no
multiplier. Its window sum is 28 bits, triplicated like every other sum.

Since the third design s_0 takes its own decision, because with s_0 pinned
the mode of s_1 to s_3 moving together against it was held back only by
sub-converters 1 and 3 and set the worst seeds. The skews now form a ring:
each decision follows 2 s_k - s_(k-1) - s_(k+1), the non-common modes have
eigenvalues 2, 2 and 4 instead of 0.59, 2 and 3.41, and the common mode is a
pure delay that centring holds near zero. The first group's term of s_0
reads lane 15 of the previous beat and the last group's term of s_3 reads
lane 0 of the next one. We keep those two groups apart as boundary parts and
build every decision in four stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Contents
   * - 1
     - the 16 gaps of the beat (gap 0 against lane 15 of the previous beat)
       and the 16 levels ``|y|``
   * - 2
     - per part, the four-term sums of left gaps, right gaps, plus levels
       and minus levels (18 bits)
   * - 3
     - per part, the gap difference, and for each alpha term the shifted
       level difference. The boundary part of s_3 takes its right gap and
       plus level from stage 1, which by then holds the next beat
   * - 4
     - the part values, and s_0 and s_3 with and without their boundary
       parts (20 bits, one multi-operand sum each)

At the entry edge each window sum adds one 20-bit value, for s_0 and s_3
the one with or without the boundary part. A boundary part is
kept only when the beat across the boundary is clean (enabled, not held, not
gated, not over range and not settling). The beat before the entry stage
entered on the last edge, so its flag is a register. The beat after it only
learns at this edge whether a close starts a sequence, so its flag looks one
edge ahead at the close, the sequence flag and the settle count. That flag
arrives about 3.5 ns into the cycle, too late to sit in front of the 28-bit
add, so s_0 and s_3 add both candidates, with and without the boundary part,
and the flag picks the sum and its sign at the end. The window sums use
log-depth adders written out in the RTL, because synthesis builds a plain
add as a ripple chain.

Dropping the whole part, both gaps and the alpha value, matters: keeping one
gap of a dropped pair biased s_0 by about 1.7e-3 per dropped term, near -64
dBc at the fs/4 image, and the first counted beat after every sequence drops
one.

The alpha value cancels the leak of gain error into skew (a decision picks
up (g_(k-1) - g_(k+1)) / 2 of the mean gap). Each part adds
Σ_t σ_t ((P >> e_t) - (N >> e_t)) with P and N the summed levels of the
right and left neighbours, so α has at most three signed powers of two and
the loop stays free of multipliers. Shifting the part sums, not each level,
needs 36 shifters instead of 54, and the floors of P and N cancel on
average. ``ALPHA_CFG`` travels with its beat through three registers, so a
write never splits a beat. The reset value, 0.6875 (2^-1 + 2^-2 - 2^-4),
comes from the loop model, and writing 0 turns the term off.

The magnitude sums take four register stages in all, and we delay the
offset and gain decisions by the same four, so all three loop types enter
their sums on the same edge and the settling rule stays one rule. The skew
loop also skips the beats next to an over-range beat, because the
differentiator reads them.

The step engine (``elb_lms_step``) registers the close and then walks the
slots of the types that closed through the store's single write port: the
decision slots of offsets 0..3, gains 1..3 and skews 0..3, and after each of
the gain and skew groups four centring slots. A slot reads the voted word,
adds or subtracts the step, clamps, and requests the write in the same
cycle, so nothing else can land between the read and the write. To fit that
in 12.5 ns, the slot mux is an AND-OR driven by a one-hot select decoded a
cycle ahead, the step sizes and the centring directions are registered a
cycle ahead, and the clamp test compares the read value against bounds with
the step already folded in (v >= high - step), in parallel with the adder.
If the bridge wins the port on the same word the step is dropped, and on
another word the slot tries again. A slot whose loop type is disabled or
held in the slot's own cycle does nothing.

Centring replaces the old common-mode steps of g_0 and s_0. Stepping g_0
alone made it follow the noise of the other three gains, which raised the
variance of the sub-converter 0 mode, and a coefficient dropped to
acquisition dragged g_0 and so the other two. Now the summed deviation of the
set is compared with a dead band once per window, and outside it all four
coefficients move by one common step of the coarsest exponent in use. A
common gain step changes the gain ratios by at most 12% of a step within the
clamps (about 6% at the mismatch corners of the requirements), and a common
skew step is a pure delay. For skew, centring is what holds the reference:
s_0 decides like the others and the set's mean is kept inside the dead band.
Only g_0 is still a reference without loop state, and only its centring slot
takes a snapshot. ``elb_lms_centre`` registers the deviations, the
largest and smallest coefficient of each set and the exponents in use with
the close, the common exponent one edge later and the direction one more
edge later. The chain does not fit one cycle, and the first centring slot
comes at least three slots after the close anyway, which leaves one cycle
to spare. With four skews the smallest of four exponents no longer fitted
in front of the close register.

Each decision-driven coefficient has its own state machine (``elb_lms_coef``)
that is updated by its own decision slots only. Lock comes from 16
alternating steps or a passing lock block. After lock the gear
follows a dwell schedule: gear g is held for D · 2^g steps, so the step size
falls roughly as 1/n over n windows, which is the best a sign vote can do,
and stops at the tracking exponent. The first release geared down on every
passing balance block instead. The balance test cannot tell 1% of error from
equilibrium, so those gears reached the floor early and left 0.1% to 0.2% of
gain and skew error, about -53 dBc of image spurs. A long change block (C
steps, about 1,024) watches for a real change of the mismatch: at
equilibrium its net movement spreads by about the square root of C, so a
bound of about 5.5 standard deviations rarely drops by chance, while a real
change drives the steps one way and drops a gear per block until the step
is large enough to follow. A runaway restores the snapshot, and the state
returns to acquisition after a runaway, an APB write of the coefficient, a
clear of its loop type or a converter reset.

Its lock, drop, runaway and dwell checks feed the slot's snapshot and event
decisions in the same cycle, so they are written for timing. Every check
compares a state field as it stands against its limit moved by one (x >= L -
1 rather than x + 1 >= L), which keeps the increment of the field off the
compare, and the increments and compares are log-depth trees, because
synthesis builds a plain one as a ripple chain.

While a sequence runs, and for DP + 5 beats (GOS) or DP + 4 beats (GO) after
its last slot, the vote unit counts nothing (DP is the depth of the
datapath, stage 10 in GOS and stage 5 in GO in the table above). Those beats were corrected, or
at least entered the correction, with a set that the sequence was still
changing, and a window that mixed them would vote partly on stale
coefficients. With GOS this costs about 35 beats after every 256, which the
loop model takes into account.

Loop settings
~~~~~~~~~~~~~

The reset values of the loop words come from the NumPy loop model
(``dv/model/loop_model.py``, ``make loop-model``). It runs the estimator rules
at beat level, with the datapath's integer arithmetic, on the test multitone
of the requirements (16 tones from 0.05 to 0.45 fs at -6 dBFS composite peak,
0.5 LSB of noise) at the worst mismatch corners with mixed signs, eight seeds
at a time. The tones are detuned by 0.1 to 0.4 of a bin while the loops run.
At a checkpoint the model holds the coefficients, puts the tones on bins and
measures 16 consecutive records, so every figure below comes as the first
record alone and as the coherent average of the 16, which is what the
specification holds to -66 dBc. The model also splits the error of the gain
and skew sets into modes (s_1 to s_3 against s_0, the alternating fs/4 mode
and the two half-rate modes), which is how we found the slow mode of the
second design.

The table gives the reset values, with ``ALPHA_CFG`` at 2^-1 + 2^-2 - 2^-4,
on 8 GOS seeds. Lock and the early gears come from a run to 2^26 samples,
which follows the same trajectory as the long run.

.. list-table::
   :header-rows: 1

   * - Figure, median and worst of 8 GOS seeds
     - Value
   * - first lock, samples (limit 2^21 = 2,097,152)
     - offset 604,840 and 609,456, gain 1,058,656 and 1,207,216, skew
       414,848 and 826,896
   * - error at lock
     - offset 1.2 and 3.4 LSB, gain 1.5% and 2.9%, skew 0.74% and 1.7% Ts
   * - rms error while in a gear (2^26 samples)
     - offset 1.48 LSB in gear 0, 0.51 in gear 4, 0.07 in gear 8 (the
       tracking gear). Gain 1.13% in gear 0, 0.14% in gear 3, 0.051% in gear
       5. Skew 0.42% Ts in gear 0, 0.056% in gear 2, 0.019% in gear 4
   * - rms and worst error after 2^28 samples (gain and skew in gear 7)
     - offset 0.05 and 0.13 LSB, gain 241 and 530 ppm, skew 94 and 212 ppm
       Ts
   * - image spur after 2^28 samples, one record and 16 averaged
     - -66.3 and -64.4 dBc, -69.4 and -65.7 dBc
   * - offset spur after 2^28 samples, one record and 16 averaged
     - -73.6 and -69.1 dBc, -74.5 and -69.7 dBc
   * - spurs after 2^30 samples
     - not measured in the model: its run of 8 seeds to 2^30 samples takes
       close to an hour of CPU and had not finished. The top level's figures
       after 2^30 samples are given below
   * - spurs without mismatch at identity, one record and 16 averaged
     - image -71.0 and -67.9 dBc, -82.8 and -80.6 dBc; offset below -87 dBc
   * - false drops per hour at the tracking gear
     - offset 5e-4 (net movement spread 27.6 steps against E = 176), gain
       and skew not yet in their tracking gear after 2^26 samples

The gears reach their tracking exponent after D (2^G - 1) steps, with G the
number of gears between the acquisition and tracking exponents, and one step
per window of about 291 beats. That is about 2^24.2 samples for offset (D =
16), and about 2^28.2 for gain (D = 256, 8 gears) and skew (D = 512, 7
gears). Both sit at about 1.25 / (k μ) windows per gear at the acquisition
step, and the last gear then has about three of its own time constants
before the figure after 2^30 samples for gain, and more for skew, whose
slope is about three times higher. A skew dwell of 256 reached the tracking
gear a factor of two earlier and gave the same median, but one seed in 8
geared down onto 434 ppm Ts of skew error and read -62.7 dBc after 2^28
samples, so we kept 512.

.. list-table::
   :header-rows: 1

   * - Variant after 2^28 samples, 8 GOS seeds
     - Image spur, 16 averaged, worst and median
     - Offset spur, 16 averaged, worst and median
     - Skew error, rms and worst
   * - alpha 0
     - -63.8 and -66.7 dBc
     - -68.4 and -75.9 dBc
     - 147 and 318 ppm Ts
   * - alpha 0, gain errors forced to zero once the gain loop has locked
     - -60.9 and -65.7 dBc
     - -68.6 and -73.4 dBc
     - 142 and 370 ppm Ts
   * - alpha 0.6875 (the reset values)
     - -65.7 and -69.4 dBc
     - -69.7 and -74.5 dBc
     - 94 and 212 ppm Ts
   * - alpha 0.6875, skew D = 256
     - -62.7 and -69.5 dBc
     - -69.7 and -73.3 dBc
     - 142 and 434 ppm Ts

The alpha that cancels the gain leak is the mean gap over twice the mean
level of the output. It is 0.708 on the test multitone (0.61 to 0.79 per
seed) and 0.710 on band-limited noise over 0.05 to 0.45 fs, and 0.6875 is
the nearest three-term value below it. The ratio follows the spectrum: it is
0.48 for noise over 0.05 to 0.25 fs and 0.88 over 0.25 to 0.45 fs, and an
alpha of more than twice the ratio leaves a larger leak than none, so
software that expects narrowband traffic low in the band should lower
``ALPHA_CFG``. Forcing the gain errors to zero after the gain lock changed
the skew residual after 2^28 samples very little (142 against 147 ppm Ts),
so once the gains have locked the leak is a small share of the skew
residual. Alpha pays off before and around lock, while the gains are still
1% to 3% off: the skew set locks in half the time and reaches the later
gears with less error. On band-limited noise (64 tones over 0.05 to 0.45
fs at -21 dBFS rms) it helps in the same way: after 2^24 samples the skew
set's error summed over its modes was 986 ppm Ts rms with alpha and 1,422
without.

The decision of s_0 settles the skew set's slow mode (s_1 to s_3 against
s_0). With s_0 pinned as in the second design, and alpha in both runs, the
rms of that mode over the 8 seeds fell only from 4,321 ppm Ts after 2^22
samples to 1,338 after 2^26, and the averaged image spur after 2^26 samples
read -48.4 dBc worst and -63.6 dBc median. With s_0 deciding the same mode
fell from 1,248 to 117 ppm Ts, and the spur read -63.3 and -66.0 dBc. The
half-rate modes gain too (250 against 1,383 ppm Ts after 2^26 samples),
because with s_0 pinned they mix with the slow mode.

Tones on bins of the record while the loops run (review item SR-1) stall
the loops. After 2^25 samples with coherent tones, the gain modes sat at 1%
to 1.8% and the skew modes at 0.4% to 0.7% Ts from 2^22 samples on, and the
averaged image spur read -36.0 dBc worst and -38.3 dBc median, against -56.3
and -64.6 dBc for the same seeds with detuned tones.

What limits the figure now is the wander of every loop at its step. Gain and
skew are still one gear short of their tracking exponent after 2^28 samples,
and the worst seeds then carry a pair-mode skew error or a gain error of
400 to 500 ppm. The offset loop has been at its finest step (one raw unit,
1/512 LSB) since about 2^24 samples, and it still wanders by about 0.05 LSB
rms. A pattern of 0.2 LSB over the four offsets reads about -63 dBc against
the test multitone, so the offset spur of a single seed can come close to
the target at any time, and the finer step that would help does not exist in
the offset format. The top level shows the same limit more strongly. After
2^30 samples (``make spurs SPUR_SEEDS=8``) every averaged image spur of the 8
GOS seeds was at or below -66.9 dBc, but the offsets wandered by 0.085 LSB
rms, and one seed with a pattern of -0.25, +0.19, -0.10 and +0.09 LSB read
-61.3 dBc at fs/4. GO holds its offsets far closer (averaged offset spurs of
-78.7 and -83.8 dBc on its first two seeds after 2^28 samples). Without the
skew term, y = g x - o sits on a lattice of steps of g, and the sign vote
jumps where a lattice point crosses zero, which pins o. In GOS the skew term
smears that lattice and the vote's slope falls to the signal's density near
zero. Holding the GOS offsets closer needs fewer steps near equilibrium (a
dead zone on the window sum, for example) rather than other reset values.

The change block still cannot see a 0.5% gain step: at that error the gain
vote's bias gives a net movement of about 82 against a spread of 32 over
1,024 steps, under E = 176, so the loop follows at its tracking step with a
time constant of about 1.5e8 samples. Alpha and the s_0 decision do not
change this, and the re-convergence run was not repeated with them.

Health monitor
--------------

The monitor (``elb_health_mon``) taps the ingress register, so it sees the
raw samples one cycle after the port. It first registers them with the voted
offset of each sub-converter removed (in whole LSB), which keeps a common
offset from hiding a dead input or diluting an fs/4 tone. Per beat it then
reduces the 16 lanes to four level sums, the fs/4 terms I and Q, and an
over-range flag in a short adder tree, and accumulates them over the short
window. At the end of a window the compares are prepared on one edge and the
gate, the condition flags and the alarm events change together on the next,
five edges after the window's last beat was sampled. There is no divide
anywhere: the window lengths are powers of two, so the dead-input threshold
is shifted, and the fs/4 test compares ``256 (|I| + |Q|)`` against r A. The
product r A is kept as a carry-save pair of words on the first of the two
edges. On the second, one more carry-save stage and a carry tree give the
sign of ``256 (|I| + |Q|) - r A - 1``, because synthesis built a plain
subtraction there as a ripple chain that missed the clock.

The leaky over-range counter runs beat by beat, outside the windows. It makes
the over-range condition sticky while clipping keeps coming back, which the
fixed windows alone would miss for bursts of 100 beats in every 1,500.

The long-window monitor (``elb_code_mon``) keeps, per sub-converter, a
seen-zero and seen-one mask of the 12 bits and a histogram of the three LSBs,
and compares them when the long window ends. Its flags only raise alarms and
status.

Scrubber
--------

Store words are ``elb_tmr_word`` instances: three copies that hold their
value until a granted write lands in all three. We deliberately do not reload
them from the vote every clock, unlike the control registers, because the
scrubber would then never see a disagreement to count, and a word hit in all
three copies in one cycle would quietly read a vote that is none of them.

The scrubber (``elb_scrubber``) reads the three copies of one word per cycle
through a registered mux, compares them on the next cycle, and then either
does nothing, requests a rewrite of the vote at the lowest priority, or
requests a recovery at the highest. A rewrite is only counted when it is
granted, and it is cancelled when any granted write hit the same word after
its copies were read, so a scrub can never put back a stale value. A recovery
is cancelled in the same case. With 36 words a pass takes 36 cycles, well
inside the 256-cycle target.
