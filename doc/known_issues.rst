Known issues
============

Each line gives what is not met, not built or still open, and why. A test
that fails because of a design fault is kept in the suite and listed here.
The test list names such a test or the assertion that fails in it, and the
runner counts it as a known failure, which does not fail ``make test``. A
known failure that stops failing is reported in the runner's output.

Requirements and specification
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Summary latency of sparse events
     - The requirement asks for every summary within 16 cycles after the
       event's last jet. A summary cannot leave before the word that closes
       its event has been seen, so for an event whose closing word comes more
       than 10 cycles after its last jet the bound holds from the closing word
       (S = 43 cycles) instead. Full 64-jet events meet the 16-cycle bound
       wherever their six idle cycles fall.
   * - Tables after reset
     - Table contents are not defined after a reset, and software must reload
       them before it writes RUN. An asynchronous reset can meet a table
       write or read at a RAM's clock edge, so the contents cannot be
       promised.
   * - APB transfer cut by reset
     - An access phase that started before reset was released is never
       answered, so the APB master must be reset with the block.

Layout
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Hold repair
     - The flow's hold repair adds 677 buffers, 0.9% of the 78,993 cells, at
       the constraints' hold uncertainty of 5 ps. The count depends strongly
       on that figure, and a trial made while the constraints were changed
       found several times more buffers at 10 ps. The tree reports 244 ps of
       skew, and the hold slack at the fast corner is 17.5 ps.
   * - Port timing model
     - From the clock tree on, the ports are timed from the clock pin of one
       register of ours (``u_regs.setup_q``), which assumes that the
       neighbours' registers are clocked like it at each corner. The
       constraints find that pin by its synthesized name and stop unless
       exactly one pin matches, so a change of the name in synthesis stops the
       layout.
   * - Layout checks
     - The only DRC is the router's own, because the platform has no sign-off
       DRC or LVS deck for ASAP7 and the RAM macros have no GDS. IR drop
       (about 50 mV worst at the slow corner) is reported but not checked
       against a limit. The layout check reads the port delays from the text
       of ``6_final.sdc`` and the tree latency from the text that
       ``report_clock_latency`` prints. A change in either format makes the
       check fail, not pass.
   * - Netlist simulation
     - The reset test of both netlists and the throughput test of the
       synthesized netlist use the typical cell models without timing and the
       project's own models of the RAM macros. The routed netlist is not
       simulated, and the equivalence proof covers it.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Gap
     - Reason
   * - Framer proof payload
     - The framer proof checks the BX id of END beats and the BX id and index
       of JET beats. The other payload fields, the CRC and the fault pulses
       are checked by the unit and top-level tests only.
   * - Sorter proof size
     - The sorter is proved at four cells for events of up to six jets. Twelve
       cells and longer events are checked in simulation by the same
       properties bound into the sorter.
   * - Horner proof depth
     - The Horner proof runs its base case to depth 6, which cannot carry a
       beat from reset to the output. A real fault therefore leaves the proof
       undecided instead of giving a trace from reset, and a run to depth 18
       finds that trace in about 5.5 minutes. The proof reads the unit's
       internal signals by name.
   * - Reset in proofs
     - The engine's proofs model reset at the clock edge, so an assertion of
       the reset between edges is covered by simulation only.
   * - STATUS timing
     - STATUS bits 1 and 2 are checked only where their expected value is
       stable for four edges either side, and the rise of CONFIG_ACTIVE only
       to within the polling period of the top-level test.
   * - Robustness campaign
     - The campaign runs in run mode with the timeout at 80 and 255 and no
       reset in mid-stream. Configuration-mode events, a timeout of 0 and
       resets are covered by the framing, configuration and reset tests.
   * - Counter saturation
     - A counter reaching 0xFFFFFFFF is tested in the register block's unit
       test by loading the counter, not at the top level.
   * - Coverage per build
     - Coverage is summed over all builds and instances, so a line missed in
       one build only is not shown.
   * - Random start on Verilator
     - Verilator draws the start value of a port and of its internal copies
       apart, so the first evaluation can show a clock edge. The testbenches
       set the clock and reset before the first evaluation to avoid it.

Cone finder
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Layout of the finder
     - The finder is synthesized (``make synth``, ``synth-cone``) but not
       laid out, and its netlist is not proved equal to the RTL or
       simulated. ``make pnr`` takes the engine only. Synthesis meets
       480 MHz with 4 ps to spare by its own estimate, on the path from the
       jet engine's broadcast seed phi (``s2_phi_q`` in its seed loop) into
       a distance unit's magnitude register. Synthesis trades spare time for
       area, so the slack stays near zero and the latest path moves between
       builds (it ran into the jet writer's CRC, with 8 ps, before the
       candidate leaves moved to ``rtl/``). After layout the 64-way seed
       broadcast of each search engine is the path most likely to tighten.
   * - Record paths at layout
     - The jet writer's header word is not staged, so the CRC path from the
       queue head is one of the finder's latest in synthesis. Staging it needs a
       read of the next entry one cycle early, because in the tightest
       back-to-back case the head has not moved on yet.
   * - Waived mutant
     - Row 48 (``rjec_dr2``, the saturated sum) survives. The changed
       value is compared only against 16-bit radius registers, and both the
       original and the mutant give at least 65,536 there, so the two are
       equal at every use. The argument is written in
       ``dv/mutants/waivers.csv`` and is not a machine proof.
   * - Robustness campaign reach
     - The campaign's overrun faults fill the results queue and hold events,
       but do not reach blocked events or the start limit, and it has no
       reset in mid-stream. The directed fault and reset tests cover those.
       Its first phase takes random register values, which can be
       degenerate (a tau limit of 1 on one seed).
   * - APB access across release
     - A transfer whose setup phase is sampled in reset and whose access
       phase follows release is specified as never answered. The model and
       the bench handle it, but no test drives one.
   * - Counter saturation
     - A counter reaching 0xFFFFFFFF cannot be reached in a simulation of
       the finder's top, so saturation is checked only in the register
       block's unit test.
   * - Model fields read by the tests
     - Some directed tests check the scenario itself through fields of the
       model's per-event results (``fate``, ``handoff_age``, ``queue_peak``
       and others) that are outside the model's stated interface. A rename
       in the model fails those tests loudly.
   * - Tau writer cover point
     - The cover point ``BackToBack_C`` in ``rjec_cone_tau_out`` (a record
       starting on the edge after the previous one ended) can never be hit,
       because a tau record is always at least one word shorter than its
       event on the input. It is excluded from coverage with that reason
       rather than rewritten.
   * - Shared leaves in coverage
     - ``rjec_delay`` and ``rjec_crc64`` are used by both blocks but counted
       with the engine. The candidate stream's leaves (``rjec_cand_pkg``,
       ``rjec_cand_framer``, ``rjec_dr2``) are counted with the finder, which
       is their only user so far. Each file counts for one block only.
   * - Sorter unit bench
     - The sorter's unit testbench stands in for the search and the results
       queue with its own models of when the search is free and when the
       queue is full. The top-level tests run it with the real units.
   * - Cone proofs
     - The results-queue and sorter proofs are k-induction proofs without
       cover tasks. Their base cases (2 steps) cannot reach a record from
       reset, so a planted fault fails the induction step instead of giving
       a trace. The engine and distance proofs have cover tasks. Three
       input bounds of the results-queue proof (a wait up to age 139, a
       search done by age 143, no more found jets or taus than received
       candidates) are derived from the specification and checked on every
       edge of the cone tests, not proved. The harnesses read registers by
       name.
   * - Mutant runs
     - Each mutant is compiled from its block's file list in the planted
       copy, which leaves out the proof properties bound into the units in
       ``make test``. A mutant is therefore judged by the test's own checks
       and the RTL's assertions only.

Weighting unit
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - APB checks after a setup phase in reset (``puw_top_reset``)
     - A transfer whose setup phase is sampled in reset and whose access
       phase follows the release is never answered, as specified, but the
       APB leaf's checks ``ApbAccessFollows_A``, ``ApbAddressHeld_A`` and
       ``ApbWriteHeld_A`` fail on it at the first edge after release. The
       checks assume that the leaf saw the setup phase. Verilator stops at
       the first of them, so ``setup_phase_in_reset`` fails there as well.
