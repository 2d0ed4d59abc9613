Known issues
============

The items below are failing tests, targets that are missed, checks that are
not run yet, weaknesses found by review, by a test or by the loop model that
are accepted for now, and the places where the design departs from the
requirements. Each has its reason. The channelizer's items are in their own
section at the end.

Failing tests
-------------

Each line of ``dv/tests/known_issues.list`` and
``dv/chan/tests/known_issues.list`` names one list line (test, variant, seed
and any plusargs) and the halves of ``make test`` it fails in (``sim``,
``verilator`` or both). The runner reports exactly those runs as known issues
and does not fail on them. Every other run of the same test must pass, and a
known-issue line that names no run of the lists being run stops the runner
with an error.

.. list-table::
   :header-rows: 1

   * - Run
     - Fails in
     - Reason
   * - ``lms_clip_lane15 gos 643``
     - simulator
     - with ``ALPHA_CFG`` at its reset value of 0.6875, s_0 moves 20 steps
       against the other skews in 40 windows of sparse clipping of lane 15,
       over the test's limit of 16. The RTL and the model agree step for
       step, and the test passed with the term off, so the alpha term's share
       from a clipped neighbour is a weakness still to be explained.
   * - ``lms_runaway_skew0 gos 912``
     - simulator and Verilator
     - with the same reset value only the first of the two runaways of s_0
       that the test waits for comes within 80 windows. The RTL and the model
       agree. The stimulus was sized with the term off.
   * - ``chan_stall_budget chan 181``
     - simulator and Verilator
     - the plan's 32 cycles of ``tready`` low, see the channelizer's section.

Targets missed
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Result and reason
   * - interleaving spurs at or below -66 dBc (GOS) after convergence
     - missed on 1 of 8 seeds, after three designs. The third design lets
       s_0 take its own skew decision, drops boundary parts whole, cancels
       the gain-to-skew leak with ``ALPHA_CFG`` (0.6875 from the loop model)
       and takes the figure after 2^30 samples, averaged over 16 held
       records. At the top level 7 of 8 GOS seeds meet -66 dBc. Every
       averaged image spur is at or below -66.9 dBc (median -70.5 dBc), but
       seed 7 ends with an offset spur of -61.3 dBc at fs/2, from offsets
       that sit 0.10 to 0.25 LSB off (``make spurs SPUR_SEEDS=8``). The
       offset loop already runs at its finest step there, so no reset value
       removes its wander. The top level wanders 0.085 LSB rms where the loop
       model wanders 0.054 LSB, and the cause of the difference is not found.
       A dead zone on the offset window sum is the next change to try. The
       first design left image spurs of -53 dBc and the second -60.9 dBc.
   * - re-convergence within 2^27 samples after a step change of the
       mismatch
     - missed for gain. A +0.5% gain step after settling is under what the
       change block can see (about 1.1% at C = 1,024 and E = 176), so no gear
       drops and the gain follows at its tracking step. At the top level the
       GOS gain came back within twice its settled residual on 1 of 4 seeds
       (after 76 ms) and the GO gain on none of 4 (``make reconverge
       SPUR_SEEDS=4``). A +0.3% Ts skew step dropped one gear and came back
       on all 4 GOS seeds, in 9 to 55 ms. In the loop model 6 of 8 GOS seeds
       and 8 of 8 GO seeds were not back 2^27 samples after a gain step.
       With the third design the GOS gain came back on 2 of 4 seeds (in 81.3
       and 94.2 ms), the skew on 4 of 4 (in 12.3 to 37.4 ms), and the GO gain
       on none of 4 (``make reconverge SPUR_SEEDS=4``).

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - FIFO and bridge proofs are bounded
     - the FIFO proof holds for 28 cycles from reset and the bridge proof
       for 41, with both sides on one clock. With two free clocks the FIFO
       proof holds for 36 solver steps (one whole block) and the bridge proof
       for 20 (its link handshake), because each clock edge takes two steps.
       A block released at the fill level before its last beat is written is
       not reached by any of them, since it needs a write side slower than the
       read side. Resets in mid-traffic are part of the one-clock bridge proof
       only. That proof also passes with the system end's wait for a low
       mailbox request before it leaves its link request taken out, so the
       short system reset that needs this wait is not reached at depth 41.
   * - sign-off DRC and LVS of the layout
     - not run to the end. ``make drc`` runs the kit's KLayout deck on a
       routed layout, without the density rules because the flow adds no
       metal fill. A run on GO was stopped after 43 minutes at about 54 of
       100 rules with one job (with more jobs each rule table reads the
       whole layout again). GOS and LVS were not run. ``make pnr`` checks
       routing, the router's DRC count and setup and hold slack at both
       corners.
   * - hold slack before layout
     - reported but not a check. ``make synth`` times hold on the
       synthesized netlist with ideal clocks, no wires and no hold repair,
       and finds up to 0.79 ns of negative hold slack at SRAM data and
       address pins and at outputs. The layout repairs hold, and ``make pnr``
       checks setup and hold at both corners.
   * - review rows with no covering test
     - LR-12, LR-13, RR-9 and RR-11 are accepted weaknesses listed below
       that no test provokes, and RR-13 was a correction of the text. RR-8
       is provoked by ``lms_write_later_slot``.
       LR-4 is covered on the -6 dBFS multitone (``mon_multitone_clean``)
       but not below -9 dBFS, where it bites. LR-7 is covered for the
       leaky counter at the default window, and no test runs a 16-beat
       window at 1 in 8.
   * - clears of ``SCRUB_COUNT`` and ``OVR_CAPTURE`` on the very edge of a
       count or capture
     - ``scrub_count_clear_race`` and ``ovr_capture_clear_race`` sweep the
       count or capture across the clear's access and check every outcome
       against the landing edges the access allows, but the landing edge of
       these writes cannot be seen at the ports, so the same-edge outcome
       is met without being confirmed.
   * - the convergence runs of the class testbench
     - ``make converge`` (the class testbench in Verilator) was not run for
       the third design, because its build could not finish on the loaded
       machine. The same 8 ``perf_converge`` lines ran in the simulator
       instead, and all lock within 2^21 samples (worst GOS offset 613,792,
       gain 1,299,424, skew 977,520 samples; GO offset 593,392, gain
       1,090,400). The lock times in the README come from ``make spurs``, and
       the CI test ``lms_converge`` checks lock on two seeds per variant.
   * - CI time
     - within the aim of half an hour only on a machine that runs nothing
       else. The last ``.ci/run`` in a clean clone passed in 20.3 minutes on
       8 otherwise idle cores, and the Verilator chain (three testbench
       builds, then 376 runs) took 20.2 of them. The run before, beside
       layout, equivalence and gate-level runs, took 47.5 minutes.
   * - line coverage of GO alone
     - 88.0%, under 90%. ``make coverage`` checks the limit over both
       variants together (90.3% of lines, 94.5% of branches), because the
       two share most of their RTL.

Accepted weaknesses
-------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - lock is not a statement about convergence
     - every loop type locks within 2^21 samples on every seed run, as
       required, but lock only says that the steps stopped going one way.
       Coefficients lock with up to about 3% of gain error and 1.7% of Ts of
       skew error in the loop model, which the gears then remove.
   * - offsets that are not yet known look like an fs/4 tone, and below
       about -9 dBFS they keep the gate up so that the offset loop never
       learns them
     - a blind estimator cannot tell the two apart. The specification asks
       software to load starting offsets in that case (review LR-4).
   * - a coefficient and its snapshot both hit in at least two copies: the
       recovery restores a corrupted snapshot, limited to range
     - needs four or more upsets in two words. A step can also read a word
       hit in two copies before the scrubber visits it (review LR-12).
   * - a snapshot that waits for the write port copies the coefficient as
       it is then, which may be a value that software wrote in the meantime
     - needs an APB write of that coefficient in the one or two cycles
       between a step and its snapshot (review LR-13).
   * - an upset in the estimator's per-beat decision registers or in the
       monitor's sums can change one beat's decisions or one window's
       statistics
     - these are data registers with one copy, like the sample datapath, as
       the specification states.
   * - an upset in the reset synchronizer of copy 0 can clear the ``status``
       output register for one cycle, and a converter-side read that
       completes within about three ``sys_clk`` cycles of the upset can
       return 0 with an OKAY response
     - these single-copy registers take the reset of copy 0. ``status``
       recovers on the next ``sys_clk`` edge. The system end's read data
       register holds the answer of a converter-side read from the edge that
       takes it until ``apb_pready``, and a clear in that window is what the
       read returns. Shown in simulation by a forced ``sync_q`` of copy 0
       around the edge that takes the answer; clearing that register from the
       voted reset instead of copy 0's would remove it, and is not done.
   * - an upset in a datapath flop corrupts the samples that pass through it
     - the datapath is not triplicated, as the requirements accept
   * - a converter-side access during which the converter domain enters
       reset may complete normally if the converter side had already answered
     - the answer crosses a synchronizer, so the system side cannot tell. The
       value read is the one from before the reset, and a write that landed
       is undone by the reset.
   * - the system reset test allows an overflow alarm after the reset when
       the FIFO held more than 64 - 2L entries as the reset came
     - a block refused just before the write side learns of a short system
       reset is a real overflow, and its alarm reaches the system side after
       the reset. The margin of one extra block for the pointer synchronizers
       is a judgement of the testbench.
   * - mutant row M055 is proved by Yosys's equivalence passes, not by eqy
     - it ties the unused step shift of g_0, s_0 (and of GO's skew
       coefficients) to ones, which no test can see. eqy's partitioning of
       ``elb_lms_step`` did not finish in 15 minutes, so ``make
       mutant-proofs`` proves the flattened unit in one piece per variant
       with ``equiv_make``, ``equiv_simple`` and ``equiv_induct``, the
       passes that eqy itself runs on each partition.
   * - mutant rows M020 and M042 are waived, and at most two may be
     - M042 changes a reset value that is overwritten on the first clock and
       never read before that. eqy proves partitions from any state, so it
       cannot show two designs equal that differ only in the cycles after
       reset: a job that left the changed register and its readers unmatched
       failed at once on that partition. M020 is equivalent by
       reasoning (both versions elaborate to the same netlist), but eqy on the
       skew corrector was stopped after 20 minutes in its partitioning step.
       The reasons are in the table.
   * - an APB write of a coefficient during a step sequence is still moved
       by that coefficient's later slots in the sequence, with a direction
       voted on the old value
     - the result is defined and the write returns the coefficient's loop
       state to reset, so the following windows correct it (review RR-8).
   * - lowering ``LOOP_TRACK`` under a + gear leaves the gear where it is
     - the exponent in use is at most t at once, but a later drop shortens
       the step only once the gear is back under t - a. Software that lowers
       t while a loop is locked disables and re-enables the loop type
       (review RR-9).
   * - a dead band under 2 · 2^(20-a) lets the gain or skew set swing by one
       common step every window
     - the moves are common to the set, so they change the ratios by a
       small fraction of a step. The reset value of 2048 is above the limit
       (review RR-11).
   * - a common gain error pushes the skew decisions
     - moving g_1 to g_3 together by 2^-10 gives a slope of -27 on the skew
       decision of s_1 in the loop model, which is why skew acquires at
       2^-13: at 2^-12 one seed of 8 ran away.
   * - the skew decision reads tones on simple fractions of fs as skew
     - tones at exactly 0.05 and 0.45 fs mirror each other about fs/2, and
       the gap magnitudes of their sum depend on the two tones' phases by
       more than a 1% skew changes them. The full-band skew test places one
       tone in each seventh of the band instead.

Departures from the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Departure
     - Reason
   * - the skew differentiator has 27 taps, not 15
     - no 15-tap antisymmetric filter comes closer than 0.16 rad/sample to a
       derivative over 0.05 to 0.45 fs, which leaves spurs near -56 dBc at 1%
       skew (review DR-4). 27 taps reach about -74 dBc by the same estimate.
   * - a coefficient also locks when a lock block passes its balance test
     - 16 alternating steps in a row almost never happen near convergence,
       so lock within 2^21 samples would be rare (review DR-2). The
       alternation rule is kept as the first way in.
   * - the spur target is measured after 2^30 samples, not at lock, and on
       the average of 16 coherent records taken with the loops held
     - even an ideal estimator leaves spurs near -64.5 dBc after 2^26
       samples, and the ideal step schedule reaches the tracking gear after
       about 2^27.7 samples, so the figure is taken once the loops have
       settled (reviews ER-2 and SR-3). One record of the test multitone
       already reads -69.5 to -71.7 dBc at the image bins from noise and
       quantization, so a true -66 dBc spur reads up to -62 dBc. Averaging
       16 records lowers the noise in each bin by 12 dB and leaves every spur
       as it is (review SR-5). The single-record figure and the figure after
       2^28 samples are reported beside it, and the target stays -66 dBc.
   * - the skew reference is the set's mean, not sub-converter 0, and g_0
       moves by common centring steps
     - without centring, mismatches at the corners of the requirements need
       gains and skews outside their clamps (review DR-5). Centring moves all
       four coefficients of a type together, so the ratios to sub-converter
       0 change by a small fraction of a step. s_0 takes its own skew
       decision, because with s_0 pinned the mode in which s_1 to s_3 move
       together settled three times slower and set the worst seeds of the
       second design. The set's mean is held within the centring dead band,
       which only delays the whole stream by a fraction of a sample.

Channelizer
-----------

The channelizer's coverage, proofs beyond the corner turn and layout follow
this first landing of the block, so the items below are mostly checks that are
not run yet.

.. list-table::
   :header-rows: 1

   * - Item
     - Result and reason
   * - setup slack at 96 MHz before layout, slow corner
     - missed. With the constraints' clock uncertainty, input transitions and
       output loads, synthesis reports -1.96 ns (``make synth-chan``, 503,744
       cells, 8.01 mm²) on a path from the reset synchronizer into the corner
       turn's read state, and the corner timing reports -24.94 ns (slow) and
       -4.46 ns (fast) at recovery checks of a reset net with 640 loads on one
       inverter, which synthesis no longer buffers and which a layout would
       build as a tree. Before those constraints the best of two attempts
       was -1.013 ns (504,094 cells, 8.02 mm²). The first attempt pipelined the
       FFT and the post stage (-2.11 ns to -1.72 ns), the second built the
       twiddle and gain products from constant slices and nibbles with short
       adders and moved the commutator sign behind the adders, which cleared
       every FFT path, and under those constraints the post stage's 25-bit
       adders of stage 6 were still up to 0.84 ns late. No layout was run.
   * - the plan's 32 cycles of ``tready`` low without loss
     - the design absorbs 30 at any phase with the input back to back and all
       16 channels enabled (``chan_stall_budget`` keeps 32 and is in
       ``dv/chan/tests/known_issues.list``). A slot stays in use until its
       last beat has left, which comes two cycles after an ideal reader would
       send it (the RAM's read cycle and the output register). The
       specification states 30 with that reason. Freeing the slot once its
       last beat is read from the RAM would give the two cycles back.
   * - line and branch coverage of the channelizer
     - not measured. ``make coverage`` merges Elbeuf-TIADC's runs only, since
       its limits and cover points are written for that block's RTL.
   * - layout, equivalence and gate-level simulation of the channelizer
     - not run. ``make synth-chan`` is the only implementation step so far.
   * - proofs of the channelizer
     - only the corner turn is proved (``chan_corner``: control by abc pdr,
       unbounded; data by bmc to depth 28; a cover run). The ingress, the
       filter, the FFT, the post stage and the registers have no proof.
   * - the chained bench in Verilator
     - not run. Its build would hold both blocks' benches and coverage does
       not read its data, so it runs in the simulator half of ``make test``
       only.
   * - register and counter corners with no test
     - no test brings a counter to 0xFFFFFFFF, sets and clears an alarm on
       one edge, clears a counter on the edge of a count, writes
       ``BLOCK_LEN`` below a position already counted, or writes ``REALIGN``
       while disabled. The specification gives each outcome.
   * - mutant rows of the rounding and counter modules
     - the draw of the channelizer's rows covered the units' main files,
       not ``elb_chan_twiddle_round``, ``elb_chan_gain_round`` or
       ``elb_chan_count``, and ``make mutant-proofs`` reads Elbeuf-TIADC's
       file list only, so a channelizer row that needs a proof cannot run.
   * - an upset in a high bit of an FFT data register
     - can make a later butterfly wrap, so the frame in flight is wrong in
       more than that bit and the FFT's range assertions fire. The datapath
       is a single copy by design and only that frame changes, but
       ``chan_upset_data`` flips only the low 16 bits of a component so that
       the assertions stay quiet.
