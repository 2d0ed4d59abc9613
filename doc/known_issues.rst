Known issues
============

Every test in the test lists passes, so no test is listed as a known failure
(``dv/tests/known_issues.list`` is empty). The items below are features not
yet built, targets not yet measured, checks not yet run, and weaknesses that
were found by review or by a test and are accepted for now. Each has its
reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - LMS estimator (offset, gain and skew loops, lock, runaway, snapshots
       taken by the loops)
     - later work. Coefficients are held at the values written over APB, and
       the status loop-lock bits read 0.
   * - health monitor (stuck bits, missing codes, level, over-range rate and
       fs/4 detectors, loop gate)
     - later work. Only the per-sub-converter over-range capture and its
       alarm exist.
   * - scrubber (one word per cycle, correction counter, three-way recovery
       and TMR alarm)
     - later work. Each triplicated register already reloads every copy
       from its vote on every clock, which repairs a single upset, but a
       three-way disagreement is neither detected nor recovered.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Reason
   * - convergence within 2^21 samples
     - needs the estimator
   * - interleaving spurs at or below -66 dBc (GOS)
     - needs the estimator. The differentiator table alone is estimated at
       -74.3 dBc for 1% skew (``dv/model/gen_diff_table.py``), which is an
       estimate from the derivative error, not an FFT of the output.
   * - robustness to dead input, over-range and fs/4 tones
     - needs the estimator and the health monitor
   * - every protected word scrubbed within 256 cycles
     - needs the scrubber

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - sign-off DRC and LVS of the layout
     - not yet set up. ``make pnr`` checks routing, the router's DRC count
       and setup and hold slack at both corners only. The router warns that
       few SRAM macro pins line up with the routing tracks, and it still
       routes them without violations.
   * - gate-level simulation beyond one test
     - ``make gls`` runs ``stream_random_ready`` on the synthesized netlist
       of each variant. The routed netlist is not simulated, and the upset
       tests cannot run on a netlist.
   * - coverage and formal proofs in CI
     - these CI steps start once every unit runs at the top level.
       ``make coverage`` already measures 93.0% of lines and 95.2% of
       branches. The misses are lines inside functions called from
       continuous assignments, which Verilator does not count, a variant
       test that is constant in each build, and the hold side of registers
       that load on every cycle. The test plan's cover points are not
       collected yet, and no formal proof has been run.
   * - random initial state in the simulator
     - every test also runs in Verilator from a random initial state. The
       simulator runs start from X with four-state checks.

Accepted weaknesses
-------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - an upset in the reset synchronizer of copy 0 can clear the ``status``
       output register and the bridge's read data register for one cycle
     - these single-copy registers take the reset of copy 0. ``status``
       recovers on the next ``sys_clk`` edge, and the read data register is
       only read while an answer is pending.
   * - an upset in a datapath flop corrupts the samples that pass through it
     - the datapath is not triplicated, as the requirements accept
   * - two mutant rows are waived
     - M020 is equivalent (both versions elaborate to the same netlist), and
       M031 changes a reset value that is overwritten on the first clock.
       The reasons are in the table.
   * - the stream tests run with identity gain, so the output's fraction bits
       are zero there
     - a stuck-at-zero fraction bit of ``axis_tdata`` planted in a netlist
       passed ``stream_random_ready``. The datapath tests use random
       coefficients and do see those bits.
   * - a converter-side access during which the converter domain enters reset
       may complete normally if the converter side had already answered
     - the answer crosses a synchronizer, so the system side cannot tell. A
       write that landed is undone by the reset.
