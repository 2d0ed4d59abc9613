Channelizer verification
========================

The channelizer is verified at the top level by one class-based SystemVerilog
testbench, ``tb_elb_chan``, written from the interface specification without
reading the RTL of its units. A transaction-level reference model predicts
every output beat bit for bit, which groups each port sends and which it may
drop, the counters and the alarms, the error response of every APB access and
the read data of every configuration register. The same testbench runs
in the simulator and in Verilator, with the bound checkers of
``rtl/chan/checkers/`` compiled in.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - reference model
     - ``elb_chan_ref_model.svh``
     - alignment, frames and groups from the accepted beats, the filter, FFT,
       split and gain arithmetic of the specification, the configuration log
       and the register rules
   * - scoreboard
     - ``elb_chan_scoreboard.svh``
     - both ports beat by beat against the model: whole groups in order, drops
       only where every slot was held, the fixed latency
   * - environment
     - ``elb_chan_env.svh``
     - input driver with gaps, ``tready`` patterns per port, one monitor loop
       that feeds the model and the scoreboard in cycle order, resets and the
       end-of-test checks of counters, alarms, ``status`` and ``alarm_irq``
   * - APB agent
     - ``elb_chan_apb_agent.svh``
     - APB4 accesses with strobes and ``pprot``, also starting in the first
       cycle after a reset
   * - stimulus
     - ``elb_chan_source.svh``
     - tones, band-limited noise (many tones of random frequency in a band),
       white noise and impulses at 1280 MS/s, and the block marks with early,
       missing and late starts, misplaced ends and breaks
   * - upset taps
     - ``elb_chan_upset.svh``, ``tb_elb_chan.sv``
     - a tap bound into every ``elb_tmr_reg_mon`` and every RAM macro, each
       registering its own path, and taps on the three datapath registers
       that the design notes name for upset tests
   * - tests
     - ``elb_chan_tests.svh``
     - the tests below, selected by ``+TEST=``

The model is fed by one monitor loop that looks at every clock edge in a fixed
order: reset, the input handshake, a completed APB write, then the two output
ports. A write that completes in cycle t is therefore in force for a beat
accepted in cycle t + 1, as the specification states. The model forms frame m
when beat 2m + 1 after the anchor is accepted and keeps, for every group, the
split output 2X of its eight frames before the gain, together with the cycle
a in which the group's beat 1 was accepted. The gains and the mask that apply
to a group are the ones in force at cycle a + ``CONFIG_CYCLES``, and admission
happens at a + ``ADMIT_CYCLES`` (both from ``elb_chan_pkg``).

The arithmetic was checked against a separate Python implementation of the
specification's formulas before the RTL existed: 1,312 output samples of a
noisy input agreed bit for bit in both simulators. To see that the cycle rules
are really exercised, copies of the model with the admission or the latch
cycle moved by one were run against the design: every seed of
``chan_ready_stalls`` and ``chan_mask_gain`` failed.

Scoreboard rules
----------------

Each port has a queue of the groups the model formed, in order. A beat with
``tuser`` starts the next group. The scoreboard compares every beat (``tdata``,
``tdest``, ``tuser``, ``tlast``) with the model and requires the group to end
with ``tlast`` after exactly its enabled channels. A group that does not appear
is accepted as dropped only if all four slots of that port were held at its
admission cycle, counting each sent group's slot until the cycle in which its
last beat was taken and a discarded group's slot until the first frame after
the new anchor reached the corner turn. A group sent while every slot was held
is an error as well. A group with no enabled channel on a port is expected on
that port neither as beats nor as a drop. The drops found this way are the
expected ``DROPSn`` count and set the expected ``OVERFLOWn`` alarm.

The monitor also checks the ports themselves. ``s_axis_tready``, both
``tvalid`` and ``apb_pready`` must be low while ``rst_n`` is low and at the
first two edges after it rises, and ``s_axis_tready`` high from then on. The
``status`` port must show, one edge later, the word of every ``STATUS`` read,
and ``alarm_irq`` the OR of every ``ALARM`` read under the mask in force.
The reset is asserted with a falling edge 1 ns into every run. From a random
initial state a reset net that starts low never falls, so the first edge of a
run is not checked.

The latency is checked on every group whose port had sent all older groups
by the group's last input beat plus ``LATENCY_CYCLES`` and whose ``tready``
stayed high from that beat on. It must equal ``LATENCY_CYCLES``, and no group
may ever come earlier. A beat that stays offered must hold its value until it
is taken, and ``tvalid`` may not fall before that.

Where a rule leaves the outcome open, the model carries every candidate (for
example both settings of a configuration write near a latch cycle) and the
scoreboard accepts either, but one for the whole group on both ports. With the
cycle rules of the specification in place there is exactly one candidate.

Upsets
------

A tap bound into every ``elb_tmr_reg_mon`` flips one bit of one copy just after
a clock edge and releases it at the falling edge, so the next edge sees one
disagreeing copy once. ``chan_upset_tmr`` does this three times for every
triplicated register of the block, once per copy, in random order with random
bits, under traffic. Every output beat must still match the model, and
``UPSETS`` must read exactly the number of flips. A tap bound into each of the
16 RAM macros flips one bit of one word, and ``chan_upset_data`` flips bits of
the three datapath registers that the design notes name: the filter's history
``u_pfb.history_q``, ``u_fft.u_butterfly2.point_q`` and ``u_post.sample_s10``.
The scoreboard then lets the beats of the groups in flight differ in ``tdata``
only, never in ``tdest``, ``tuser`` or ``tlast``, and requires every other
group to be exact. For the FFT and post-stage registers these are the groups
whose input had begun before the flip, and for the history also those that
start within 48 cycles after it, since a history bit is read by the frames of
the next 14 beats. The test allows at most 32 changed samples per FFT or
post-stage flip and 256 (8 frames) per history flip. In the FFT register the
flip stays in the low 16 bits of a 24-bit component, because a higher bit can
make a later butterfly wrap, which the FFT's range checkers refuse for any real
input. A history flip lands just after an edge that took a beat and spares the
newest beat, which the filter's checker compares with the beat just taken. A
flipped data bit can saturate a sample, so that test leaves ``SATURATIONS``
unchecked above the model's count.

Tests
-----

Every test ends by running the input out, letting the ports drain, and
checking that every group the model formed was sent or legitimately dropped,
then reads ``ALIGN_ERRORS``, ``BREAKS``, ``DROPS0``, ``DROPS1``,
``SATURATIONS``, ``UPSETS``, ``ALARM`` and ``STATUS`` and compares them, the
``status`` port and ``alarm_irq`` with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - List
     - What it covers
   * - ``chan_smoke``
     - datapath
     - three tones, back-to-back input, all ports ready
   * - ``chan_tone_centre``
     - datapath
     - a tone at the centre of every channel 1 to 31 at once; besides the
       model, each channel's mean must have magnitude A/2 within 5%
   * - ``chan_tone_offset``
     - datapath
     - a tone at c x 20 MHz + d on every channel, d random between 1 and
       7 MHz either side; besides the model, the channel's samples projected on
       a rotation at +d must give A/2 within 5%, and on -d less than 15% of
       that, so a mirrored channel fails
   * - ``chan_multitone_gaps``
     - datapath
     - twelve tones, band-limited noise and white noise with random input gaps
   * - ``chan_impulse``
     - datapath
     - impulses of +30000 and -32768 every 67 samples, so each sample offset
       and so each branch and tap is hit alone
   * - ``chan_noise_ready``
     - stream
     - full-band noise, input gaps, random ``tready`` at 90% and 70%
   * - ``chan_ready_stalls``
     - stream
     - port 1 held off for 60 to 260 cycles at a time: whole groups dropped
       there and counted, port 0 never drops
   * - ``chan_stall_budget``
     - stream
     - with the input back to back and all channels on, one port held off
       once per burst for 32 cycles (``+STALL``), at each of the 16 phases
       against the groups; the specification allows no lost group
   * - ``chan_input_stop``
     - stream
     - the input stops right after a group, six times; the group must leave
       in the fixed latency
   * - ``chan_align_errors``
     - stream
     - early, missing and late starts and missing or extra ends, in random
       order in mid-group, with partial groups discarded
   * - ``chan_breaks``
     - stream
     - ``tuser[1]`` in mid-group and on a group boundary
   * - ``chan_block_len``
     - stream
     - block lengths 5, 0, 1 and 32 against groups of 16 beats, each set with
       a realign and left with a partial group
   * - ``chan_enable``
     - control
     - ``ENABLE`` cleared and set at random cycles under traffic, also inside
       one group
   * - ``chan_realign``
     - control
     - ``REALIGN`` at random cycles while port 1 drops groups
   * - ``chan_mask_gain``
     - control
     - 40 gain and mask writes at random cycles, many within a few cycles of a
       latch cycle, including a mask with no channel on port 0
   * - ``chan_saturation``
     - control
     - gains up to 16 on strong tones: saturated samples counted, the alarm
       cleared by W1C, masked off ``alarm_irq`` and set again
   * - ``chan_reset``
     - control
     - reset of 1 to 20 cycles in mid-traffic with random ``tready``, and an
       APB read or write whose setup phase is in the first cycle after reset
   * - ``chan_regs``
     - control
     - reset values, read-only words, random writes with random strobes and
       address bits 1:0, unmapped addresses (PSLVERR and read data 0), the
       alignment alarm, its mask and W1C, a counter cleared by a write without
       strobes
   * - ``chan_upset_tmr``
     - upset
     - 390 flips (three passes over the 130 triplicated registers, one copy
       each time) under traffic
   * - ``chan_upset_ram``
     - upset
     - 48 flips in corner-turn RAM words under random ``tready``
   * - ``chan_upset_data``
     - upset
     - 48 flips in the filter history and the FFT and post-stage data
       registers under traffic

Chained test with Elbeuf-TIADC
------------------------------

``tb_elb_chain`` (``dv/chan/chain/``) connects ``elb_tiadc_gos`` to
``elb_chan`` as the payload does. Elbeuf-TIADC's AXI4-Stream output drives the
channelizer's input, with ``tready`` from the channelizer, and both blocks run
on the 96 MHz system clock, the converter on 80 MHz. The bench reuses
Elbeuf-TIADC's environment as it is (converter model, datapath and framing
models, stream scoreboard) and the channelizer's environment, reference model
and scoreboard. Elbeuf-TIADC's monitor sees a link beat only in a cycle in
which the channelizer takes it. The channelizer environment's own input driver
stays idle, and a link monitor hands every beat taken to the channelizer's
model in the cycle the design took it.

``chain_sync_loss`` picks a block length L of 2 to 32 and 1 to 3 blocks per
frame, a multitone or band-limited noise with random mismatch, and random
coefficients that stay as written, since the loops are left disabled. The
channelizer's ``BLOCK_LEN`` is set to L. After lock and six groups on each
port, one frame pulse is left out. After relock and six more groups, one pulse
comes 1 to P - 1 beats early (P is the frame period). Both losses of lock put
the break mark on the first block after relock, so the link carries three
marks with the first block's. At the end the test checks:

* every stream beat against Elbeuf-TIADC's model, and the break mark on
  exactly the blocks that its scoreboard expects,
* both output ports against the channelizer's model fed with the beats seen
  on the link, and the counters, alarms and status at the end, as every
  channelizer test does,
* that every group sent was formed from 30 consecutive converter beats (its
  own 16 and the 14 of history before them), by mapping each link beat to its
  converter beat through Elbeuf-TIADC's scoreboard, that each group goes out
  on both ports, and that the first group after each mark starts 16 link beats
  after it,
* that ``BREAKS`` equals the number of marks on the link, with
  ``ALIGN_ERRORS`` at 0 and ``ALARM.ALIGN`` clear.

``chain_resets`` makes the same checks with the other causes of a mark. With
identity coefficients, which a converter reset restores, and frames of four
blocks of 16 beats, it resets Elbeuf-TIADC's converter domain away from a
pulse, writes ``FRAME_CFG`` again and relocks, then resets its system domain
alone, which keeps lock. Both resets last a cycle or two on one seed and
about 200 cycles on the other. In every run so far the system reset cut the
block on the link short, without ``tlast``, and the marked block that follows
must still give no alignment error.

The third check is the one the two models cannot make between them. In a copy
of the bench with ``tuser[1]`` cleared on the channelizer's input only, the
channelizer and its model still agree on every beat, and the check fails on
the groups that splice the two sides of a gap in both tests.

The list is ``dv/chan/chain/chain.list``, two seeds of each test with the
variant word ``gos``, and it runs in the simulator half of ``make test`` only
(the Makefile gives the reason). A run takes 4 to 12 seconds. The first runs
failed on the bound checker assertion ``a_beat_data_passes`` of the
channelizer's ingress, which compared the beat data handed to the filter with
``s_axis_tdata`` in every cycle, while Elbeuf-TIADC leaves ``axis_tdata``
unknown with ``axis_tvalid`` low before its first beat, as its specification
allows. The assertion now looks at accepted beats only, and every check of
the bench passes. A sweep of 14 further seeds of ``chain_sync_loss`` (block
lengths 5 to 32, 1 to 3 blocks per frame) passed the bench's own checks
before that change.

Running
-------

The lists are ``dv/chan/tests/*.list``, one run per line with the variant word
``chan`` and a fixed seed. ``make test-sim`` and ``make test-verilator`` run
them beside Elbeuf-TIADC's lists. To run a few, write them into a list in a
folder of your own and pass ``CHAN_TESTS=<folder>`` (and ``TESTS`` pointing at
a folder with no lists, to leave Elbeuf-TIADC's out). The chained bench's list
is ``dv/chan/chain/chain.list`` (``CHAIN_TESTS=<folder>`` to replace it). A
failing run that stays open, the chained bench's included, is listed in
``dv/chan/tests/known_issues.list`` by its list line and the half it fails in
(``sim`` or ``verilator``), with its reason.

Results
-------

The last runs of the lists (``make test-sim`` and ``make test-verilator`` with
the channelizer's lists only) gave the following.

.. list-table::
   :header-rows: 1

   * - Figure
     - Simulator
     - Verilator
   * - list lines passed
     - 24 of 25
     - 24 of 25
   * - failing, in the known-issue list
     - ``chan_stall_budget``
     - ``chan_stall_budget``
   * - latency, every checked group on both ports
     - 34 cycles
     - 34 cycles

``chan_stall_budget`` keeps the plan's figure of 32 cycles of ``tready`` low.
It loses one group at each of the 16 phases with a stall of 31 or 32 cycles,
and none with 30. Every one of those drops happens with all four slots held
at the admission cycle, so the design follows the slot rule of the
specification, which states 30 cycles for that reason. A sweep of five further
seeds of every other test (100 runs, not in the lists) passed in the
simulator.

Mutants
-------

The channelizer has 15 rows in the repository's mutant table
(``dv/mutants/mutants.tsv``), M067 to M069 and M072 to M083. They were drawn
by the table's script over the lines of the units, 8 in the filter bank, the
FFT and the post stage and 8 in the control units, and each names one test of
the lists above, chosen for the behaviour that its line serves. ``make mutant
ID=<id>`` writes the fault into a copy of the sources, checks that the copy
still builds as every shipped top, and runs the test in the simulator, where
it must fail. M070 changed a value of the registers' counter enumeration into
one already used, which does not compile, so it left the table and M083 was
drawn in its place. M071, drawn on a channel search of the corner turn, left
the table later because the read side was rebuilt and its line is gone.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Half
     - Test
     - Caught by
   * - M067
     - registers
     - control
     - ``chan_regs`` 151
     - read data of a gain word
   * - M068
     - corner turn
     - control
     - ``chan_noise_ready`` 41
     - corner-turn checker
   * - M069
     - corner turn
     - control
     - ``chan_ready_stalls`` 51
     - corner-turn checker
   * - M072
     - output port
     - control
     - ``chan_ready_stalls`` 51
     - group dropped on the ready port
   * - M073
     - ingress
     - control
     - ``chan_block_len`` 91
     - ingress checker
   * - M074
     - ingress
     - control
     - ``chan_align_errors`` 71
     - ingress checker
   * - M075
     - FFT rotation
     - datapath
     - ``chan_impulse`` 31
     - post-stage checker
   * - M076
     - FFT
     - datapath
     - ``chan_multitone_gaps`` 21
     - top-level checker
   * - M077
     - post stage
     - datapath
     - ``chan_tone_offset`` 12
     - scoreboard, beat data
   * - M078
     - post stage
     - datapath
     - ``chan_mask_gain`` 121
     - scoreboard, beat data
   * - M079
     - FFT
     - datapath
     - ``chan_smoke`` 1
     - scoreboard, beat data
   * - M080
     - FFT
     - datapath
     - ``chan_upset_tmr`` 161
     - ``UPSETS`` count
   * - M081
     - post stage
     - datapath
     - ``chan_tone_centre`` 11
     - post-stage checker
   * - M082
     - FFT rotation
     - datapath
     - ``chan_input_stop`` 61
     - FFT checker
   * - M083
     - corner turn
     - control
     - ``chan_mask_gain`` 121
     - scoreboard, beat data

Every row was killed by its own test, and none is proved equivalent or
waived. Note that M078 and M083 change nothing while all channels carry the
same gain and every channel is enabled (M078 gives channel 31's lane the gain
and mask bit of channel 17, and M083 starts the read at the lowest disabled
channel), which is why they name ``chan_mask_gain``. M080 breaks the upset-cycle count of the FFT only for two
of its tag registers, so only ``chan_upset_tmr`` sees it, through
``UPSETS``. Each of the named tests passes on the unchanged RTL.

Not covered
-----------

The counters stopping at 0xFFFFFFFF, an alarm set and cleared on the same
edge, and a counter cleared on the edge of a count are not reached by any
test, because the testbench cannot place a write on those edges without
reading internal signals. Neither is a ``BLOCK_LEN`` written below a position
already counted, nor a ``REALIGN`` written while the block is disabled.
