Known issues
============

Every line of the test lists passes, so ``dv/tests/known_issues.list`` is
empty. The items below are targets that are missed, checks that are not run
yet, and weaknesses found by review, by a test or by the loop model that are
accepted for now. Each has its reason.

Targets missed
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Result and reason
   * - interleaving spurs at or below -66 dBc (GOS) after convergence
     - missed. The loop model gives a worst image spur of -53.0 dBc (median
       -57.6 dBc) and a worst offset spur of -65.3 dBc over 8 seeds after
       2^26 samples at the default settings (``make loop-model``), and the
       top level gives -53.1 dBc and -57.1 dBc on its two seeds, with a worst
       offset spur of -63.8 dBc (``make spurs``). The gain
       and skew votes are weak near convergence (a bias of about 7.6 per 1%
       of gain error against a noise of about 30 per window), so the balance
       block cannot tell 1% of error from equilibrium: coefficients lock and
       gear down early, and the residual gain and skew errors after 2^26
       samples are still 0.1% to 0.2%. Two sets of settings were tried in the
       model (the tracking exponents 20/16/16 and 20/15/16, the second now
       the default), and a gear step only after several passing blocks was
       tried as an experiment. Meeting the target needs a change to the
       estimator's lock and gear rules, not to its defaults.
   * - no negative setup slack in the synthesis report (GOS)
     - missed by 0.11 ns at ``adc_clk`` on six endpoints, all from store word
       10 to the estimator's step sequence register (``u_lms.u_step.u_seq_reg``),
       with 79 more store endpoints within 0.3 ns. The report takes ideal
       clocks and unbuffered fan-out, and the layout meets the clock with
       3.67 ns to spare. The estimator and the store are being reworked, and
       ``make synth`` lists every endpoint within 0.3 ns of its clock.
   * - lock "within 2^21 samples" as a statement about convergence
     - the lock rule is met (every loop type locks within 2^21 samples on
       every seed run), but lock does not mean converged. Starting from a 1%
       gain error, about half of the lock events in the loop model happen with
       more than 0.5% of error left. Lock says that a coefficient is in the
       noise band of its current step.

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - coverage and formal proofs in CI
     - every unit now runs at the top level, so these CI steps are due.
       ``make coverage`` exists but was not run on this release, and its test
       plan cover points are not collected. No SymbiYosys proof has been
       written yet.
   * - equivalence of the netlists with the RTL
     - ``make equiv`` stops before its proof on both variants, because the
       flat reference holds an x. The register bridge reads
       ``lms_bridge_coef_status`` (12 entries) with a 4-bit index, and
       synthesis does not take the range check beside the read into account.
       The bridge needs an index that cannot pass the end of the array. A
       proof run by hand past that check found both synthesized netlists
       equal to the RTL (GO in 6 minutes, GOS in 27), and the routed GO
       netlist as well (11 minutes). The routed GOS netlist was not proved.
   * - sign-off DRC and LVS of the layout
     - not yet set up. ``make pnr`` checks routing, the router's DRC count
       and setup and hold slack at both corners only.
   * - the spur run at the top level on more than two seeds
     - ``make spurs`` runs 2^26 samples in Verilator, about 78 minutes per
       seed, so it runs two GOS seeds. The GO figure is not reported, because
       GO does not correct the skew that the test converter applies.
   * - CI time
     - ``make ci`` took 31 minutes on an 8-core machine that was running
       other jobs, against an aim of ten. The two Verilator builds of the
       testbench take most of it.
   * - APB access in the first cycle after a converter reset that succeeds
     - every such access in the tests returned PSLVERR, which the
       specification allows. The branch where it completes normally is not
       exercised.

Accepted weaknesses
-------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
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
   * - the skew decision responds little to signal content above fs/4
     - a single 1% skew on a 0.05 to 0.45 fs multitone moved only 2 steps
       in 96 windows, so the skew direction test uses tones from 0.05 to
       0.2 fs. The convergence tests keep the full band.
   * - an upset in the estimator's per-beat decision registers or in the
       monitor's sums can change one beat's decisions or one window's
       statistics
     - these are data registers with one copy, like the sample datapath, as
       the specification states.
   * - an upset in the reset synchronizer of copy 0 can clear the ``status``
       output register and the system end's read data register for one cycle
     - these single-copy registers take the reset of copy 0. ``status``
       recovers on the next ``sys_clk`` edge, and the read data register is
       only read while an answer is pending.
   * - an upset in a datapath flop corrupts the samples that pass through it
     - the datapath is not triplicated, as the requirements accept
   * - a converter-side access during which the converter domain enters reset
       may complete normally if the converter side had already answered
     - the answer crosses a synchronizer, so the system side cannot tell. The
       value read is the one from before the reset, and a write that landed
       is undone by the reset.
   * - the system reset test allows an overflow alarm after the reset when
       the FIFO held more than 64 - 2L entries as the reset came
     - a block refused just before the write side learns of a short system
       reset is a real overflow, and its alarm reaches the system side after
       the reset. The margin of one extra block for the pointer synchronizers
       is a judgement of the testbench.
   * - three mutant rows are waived, where the limit is two
     - M031 and M042 change reset values that are overwritten on the first
       clock and never read before that, which eqy cannot prove because it
       matches registers by name. M020 is equivalent by reasoning (both
       versions elaborate to the same netlist), but eqy on the skew corrector
       was stopped after 20 minutes in its partitioning step. The reasons are
       in the table.
