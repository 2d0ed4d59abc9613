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
on ``sys_clk``. The FIFO pointers, the register bridge and the status mailbox
are the only signals that cross, and each crossing goes through
``elb_ptr_sync``, which holds one two-flop synchronizer (``elb_sync``) per
TMR copy and votes their outputs.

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
the output buffer data, the bridge payload and the mailbox copy.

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

The store (``elb_tmr_store``) has one write port behind a fixed-priority
arbiter whose requesters are an array in priority order: the scrubber's
recovery, the bridge, the estimator and the scrubber's rewrite.

The mailbox copies the converter status and one toggle per event type to the
system side. Each event sets a pending bit, and a toggle flips at most once
per acknowledged copy, so events close together are never lost. The system
side raises a sticky alarm for each toggle that changed between two complete
copies, and the first copy after a reset only loads the toggles.

Estimator
---------

The estimator (``elb_lms``) sits beside the FIFO write side and looks at the
same corrected beat, so it sees every beat whether or not the FIFO takes it.
It has two parts with a narrow interface between them.

The vote unit (``elb_lms_vote``) turns each beat into ten small decisions
(four offsets, three gains and three skews). Everything that stays inside one
beat is formed and summed before the hold register, so the held beat is only
the 74 bits that the next beat still needs: the skew decision of
sub-converter 3 in the last group compares against lane 0 of the next beat.
Magnitudes are compared through the sign of (a - b)(a + b), so no absolute
value is formed. Gating is done per loop type when the decisions enter the
window sums, with the monitor gate, the loop enables and holds and the beat's
over-range flags sampled when the beat left the datapath. When a type's 256th
counted beat goes in, the unit latches the signs of that type's sums and tells
the step engine.

The step engine (``elb_lms_step``) registers the close and then walks the
coefficients of the types that closed, one slot at a time, through the store's
single write port. A slot reads the voted word, adds or subtracts the step,
clamps, and requests the write in the same cycle, so nothing else can land
between the read and the write. To fit that in 12.5 ns, the slot mux is an
AND-OR driven by a one-hot select decoded a cycle ahead, the step size and the
common-mode directions of g_0 and s_0 are registered a cycle ahead, and the
clamp test compares the read value against bounds with the step already folded
in (v >= high - step), in parallel with the adder. If the bridge wins the port
on the same word the step is dropped, and on another word the slot tries again.
A slot whose loop type was disabled or held after the close does nothing.
Each coefficient has a small state machine (``elb_lms_coef``: alternation run,
clamp run, balance block and gear) that is updated by its own slots only.
Lock, the gear shift and runaway all come out of that state.

While a sequence runs, and for DP + 3 beats (GOS) or DP + 2 beats (GO) after
its last slot, the vote unit counts nothing. Those beats were corrected, or at least entered the
correction, with a set that the sequence was still changing, and a window
that mixed them would vote partly on stale coefficients. With GOS this costs
about 25 beats after every 256, which the loop model takes into account.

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
edges, and a single subtraction does the compare on the second.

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
is cancelled in the same case. With 33 words a pass takes 33 cycles, well
inside the 256-cycle target.
