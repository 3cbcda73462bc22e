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
     - The flow's hold repair adds 930 buffers to the engine, 1.2% of the
       79,350 cells, at the constraints' hold uncertainty of 5 ps. The count
       depends strongly on that figure and is several times larger at 10 ps.
       The tree latency spans 147 to 415 ps at the slow corner, and the hold
       slack at the fast corner is 16.2 ps. The cone finder gets 163
       buffers, 0.1% of its 118,438 cells, at the same 5 ps, with a tree
       latency of 225 to 272 ps at the slow corner and 17.2 ps of hold slack
       at the fast corner. The weighting unit gets 1,213 buffers, 0.8% of its
       146,827 cells, with a tree latency of 223 to 269 ps at the slow corner
       and 16.5 ps of hold slack at the fast corner. The tagger gets 552
       buffers, 0.3% of its 190,279 cells, with a tree latency of 270 to
       322 ps at the slow corner and 17.0 ps of hold slack at the fast
       corner.
   * - Port timing model
     - From the clock tree on, the ports are timed from the clock pin of the
       register behind ``apb_pready_o``, which assumes that the neighbours'
       registers are clocked like it at each corner. The constraints of the
       four laid-out blocks trace the port back to that register with the
       timer, so they depend on no instance name, and they stop unless the
       trace ends at exactly one register.
   * - Layout checks
     - The only DRC is the router's own, because the platform has no sign-off
       DRC or LVS deck for ASAP7 and the RAM and register-file macros have no
       GDS. IR drop at the slow corner (66 mV worst in the engine, 64 mV in
       the cone finder, 45 mV in the weighting unit and 89 mV in the tagger)
       is reported but not checked against a limit. The layout check reads the port delays from the text
       of ``6_final.sdc``, the tree latency from the text that
       ``report_clock_latency`` prints and the IR drop from the flow's final
       report log. A change in any of these formats makes the check fail,
       not pass.
   * - Netlist simulation
     - The reset test of both netlists and the throughput test of the
       synthesized netlist use the typical cell models without timing and,
       in the engine and the tagger, the project's own models of the RAM and
       register-file macros. The routed netlists are not simulated, and the
       equivalence proofs cover them. The cone finder's, the weighting
       unit's and the tagger's netlists each run one test (``full_slots`` of
       the block's throughput module), not the rest of their top-level
       suites. The weighting unit's throughput module also
       holds ``stream_source``, which the netlist test leaves out.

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
     - The whole STATUS value is checked exactly at the edge that closes an
       event and at the edge after it, for closes by trailer, header and
       timeout in both modes (``top_status_full``). Elsewhere bits 1 and 2 are
       checked only where their expected value is stable for four edges
       either side, and the rise of CONFIG_ACTIVE only to within the polling
       period of the top-level test.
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
   * - Shared leaves in coverage
     - A shared leaf counts for every block whose file list holds it, with
       the runs of that block's own tests. Its instances are folded into one
       point per line, so the other blocks' instances in a chained test count
       as well. The finder's own delay lines never shift a reset line deeper
       than one stage, and that line of ``rjec_delay`` is hit only in
       ``cone_top_chain``. The weighting unit's figures are the same without
       its chained test.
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
   * - Waived mutant
     - Row 48 (``rjec_dr2``, the saturated sum) survives. Both the original
       and the mutant give at least 65,536 there. The finder compares the
       value only against 16-bit radius registers. The weighting unit, which
       shares the distance unit, compares it with the 16-bit annulus radii
       and also takes its g table index from it. The index can differ, but g
       is forced to zero outside the annulus, so the two are equal at every
       use. The argument is written in ``dv/mutants/waivers.csv`` and is not
       a machine proof.
   * - Robustness campaign reach
     - The campaign's overrun faults fill the results queue and hold events,
       but do not reach blocked events or the start limit, and it has no
       reset in mid-stream. The directed fault and reset tests cover those.
       Its first phase takes random register values, which can be
       degenerate (a tau limit of 1 on one seed).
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
   * - Sorter unit bench
     - The sorter's unit testbench stands in for the search and the results
       queue with its own models of when the search is free and when the
       queue is full. The top-level tests run it with the real units.
   * - Cone proofs
     - The five proofs of the finder are k-induction proofs. Their base
       cases (2 to 4 steps) cannot reach a record from reset, so a planted
       fault fails the induction step instead of giving a trace. The cover
       of the results-queue records runs under three assumptions of its own
       (reset released, cycle count from zero, one entry allocated at age
       73), and neither the tightest back-to-back record case, about 150
       steps deep, nor the sorter's cells when it is full are reached by a
       cover. Three input bounds of the results-queue proof (a wait up to
       age 139, a search done by age 143, no more found jets or taus than
       received candidates) are derived from the specification and checked
       on every edge of the cone tests, not proved. The harnesses read
       registers by name.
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
   * - Counter saturation
     - A counter reaching 0xFFFFFFFF cannot be reached in a simulation of
       the weighting unit's top, so saturation is checked only in the
       register block's unit test.
   * - Weighting unit proofs
     - The vertex proof assumes that no three neighbouring bins hold more
       than 65,472, the bound that the 64-candidate limit implies, because
       the limit itself did not prove within about five minutes. The limit
       is checked in simulation. The writer's proof leaves the CRC to
       simulation. The proof of the front and the decision replaces the
       vertex search by its proved timing with a free vertex, and leaves the
       association, the lane data, the register copy and the flags and
       vertex carried with the trailer to simulation. The pass proof cuts
       out the activity sum and T, so the neighbour rules, the g and log2
       tables, the slope products and the cut of a neutral are checked in
       simulation alone. Every harness reads internal registers by name.
       In a full formal run on the shared machine, the slowest task of the
       front proof took 312 s of the 480 s limit.
   * - Mutants proved equivalent
     - Rows 72, 84 and 95 survive their tests, and ``make mutants`` proves
       each equivalent with eqy against the module named in
       ``dv/mutants/equivalent.csv``. Both designs are read by Yosys with
       ``SYNTHESIS`` defined, so the assertions are left out. Registers and
       ports are matched by name, and the proof shows for every register
       and output that its next value is the same for any value of the
       matched registers and inputs. That is more than the unit's own
       inputs can produce, and it covers the reset values. Where the
       original's value is undefined (a register without reset before its
       first write), any value of the copy is accepted.

       * 84 (the association window's magnitude at a zero difference) is
         proved on ``rjec_puw_decide``.
       * 95 (a row of the activity sum tree that is never read) is proved
         on ``rjec_puw_activity``. The copy reads one row past the end of
         ``s6_rows_q``, which slang reports as a warning for the proof.
       * 72 (the vertex field's valid bits set in reset) is proved on
         ``rjec_puw_top`` with the vertex, pass, output and register units,
         the framer and the delay leaf as black boxes. These are the same
         in both designs, their outputs are left free and their inputs are
         compared. The valid bits feed only the decision's copy for
         ``VertexBeforeDecision_A``, so without the assertions Yosys
         removes both, and the proof shows that the rest of the front and
         the decision is the same logic. It says nothing about the
         simulation, where the assertion still reads the copy.

       The proofs are of Yosys's reading of the RTL, not of the
       simulator's or of synthesis.
   * - Waived mutants
     - Rows 68 and 82 survive and are waived as equivalent at the output
       ports. The arguments are written in ``dv/mutants/waivers.csv`` and
       are not machine proofs:

       * 68 sets the front's histogram beat in reset. The one false beat
         after the release adds to a bin, but every search follows an open,
         whose clear empties the bins first.
       * 82 counts event ids down instead of up. Ids are only compared with
         each other for equality, and negating every id modulo 128 keeps
         each of those equalities, so counting down also gives different
         ids to any 128 events in a row.

       eqy proves neither. It has no reset sequence, so for 68 the
       histogram beat's register differs whenever ``rst_ni`` is low, and a
       proof that the bins are cleared before any search would need the
       framer's state and a depth past its timeout. For 82 we left the id
       registers unmatched and ran k-induction to a depth of 90 edges,
       longer than the 82-stage line. It failed, because without a header
       the decision's copy of an id keeps its value for any number of
       edges, so no depth ties it to the ids in the line, and eqy cannot
       match a register with the negation of its namesake. No test can
       catch either fault without reading internal signals, whose values
       the specification does not give.

Jet tagger
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Register-file macro
     - The release line sits on the platform's 128 by 64 register file in
       synthesis and layout. Its Liberty file states no polarity for the
       read and write enables or the write mask, so the wrapper takes them
       as active high (no pin name ends in ``_n``, and the write power is
       given for ``wen_in`` high). The project's own model of the macro,
       which the netlist tests use, makes the same assumption, and the
       equivalence proofs compare the macro at its pins, so neither could
       show a wrong polarity. The file is characterized at the typical
       corner only, so the macro's paths are timed with typical figures at
       both corners. The engine's RAM macros have the same single corner.
   * - Counter saturation
     - A counter reaching 0xFFFFFFFF cannot be reached in a simulation of
       the tagger's top, so saturation is checked only in the register
       block's unit test (and in the model's own checks).
   * - Tagger proofs
     - The line and front proofs are k-induction proofs of depth 4 with the
       datapath cut:
       the release line's read data and the writer's CRC in the line proof,
       and the framer's CRC and the front's word delay in the front proof.
       Header and result data, ``TUSER``, the CRC and the fate's length,
       CRC and over-length flags are checked in simulation only. The line
       proof's cover task skips its first 76 steps, because its covers lie
       past step 79 and the search from step 0 did not reach them in four
       minutes. The front proof shows that the busy term rises in time, not
       that it falls. The forest proof holds the lanes to the staged walk of
       its reference, and that this equals a walk of the tables in one pass
       (``Direct_A``) is checked in simulation only, on the rule that no
       table is written while a jet can read it. The harnesses read
       registers by name.
   * - Input word copy in the front
     - The front keeps its own two-register copy of the input word and of
       the header check beside the shared framer, so that a run-mode header
       counts as busy from the edge it is transferred. Taking them from the
       framer would add ports to a leaf that two released blocks use.
   * - Waived mutant
     - Row 110 sets the front's aligned copy of MODE in reset. The copy is
       read only together with an open beat, and the first open beat after
       the release comes from a header sampled at the first working edge,
       at which the copy has already taken that edge's MODE, so every read
       sees the same value. The argument is written in
       ``dv/mutants/waivers.csv`` and is not a machine proof, because eqy
       has no reset sequence. Row 101 survived the fault test it was drawn
       with and is caught by ``tag_top_modes``, against which it now runs.
   * - Mutant mix
     - The tagger's files held only 12 lines with data operators that the
       draw script can change, so 18 of its 30 rows are control rows instead
       of 15.

Level-1 menu unit
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - No layout
     - The menu unit is synthesized (``synth-menu``) but has not been laid
       out, so it has no layout check, equivalence proof of a routed
       netlist, netlist reset check or netlist test, and it is not at
       release 1.0. Its synthesis slack of +48 ps is the synthesis layout
       estimate only, with the latest path in a pair cell's mass product.
   * - Mass at small delta eta
     - The cosh table has one entry per 1/64 in eta, so at small delta eta
       and delta phi the term cosh - cos is coarse. The mass stays inside
       the specification's bound, but its relative error reaches about 50%
       (282 against 188.5 GeV^2 at a = 8, m = 0 in ``menu_top_accuracy``).
       A mass window for light pairs of close objects is therefore coarse.
       The largest mass error seen is 0.997 of the bound, so the bound has
       almost no margin.
   * - Pairs without a float counterpart
     - Pairs clamped by the distance rule (a or b at 256) and pairs with a
       saturated pt or mass are checked against the fixed-point model only,
       as the specification states.
   * - Counter saturation
     - Saturation of the rate counters is checked by the rate counters' unit
       bench (``menu_unit_rates``), which loads the running counts, and that
       of the fault counters in the shared counter leaf by the other blocks'
       register unit benches. Neither is reached in a top-level test, and a
       prescale value near 0xFFFFFF is never reached by its counter there.
   * - Decision line proof
     - The proof takes the front's contract as assumptions: a header pulse
       two edges after each header, and one close per header at the
       decision's input between h + 1 and h + 72. That the front and the
       pair array keep it is checked in simulation, where the assumptions
       run as assertions. The record's content register is cut, so the
       fired, passed and accept bits and the rate increments are checked in
       simulation only. The cover task of records on consecutive edges
       holds the cycle count at 0 in reset and allows headers only in its
       first 12 cycles, because a search from a free count did not reach
       its covers. The harness reads the decision's and the line's
       registers by name.
   * - Pair array proof
     - The proof cuts the cells' pass bits, so the kinematics (cut
       selection, windows, distance and mass) are checked in simulation
       only (``menu_unit_pairs``, ``menu_top_accuracy``). The harness and
       its bound checks read internal signals by name and assume an event
       tag of 4 bits. ``Symbolic_A`` follows one condition bit of one event
       at a time in simulation.
   * - Waived mutant
     - Row 155 changes the compare that sets the cosine's sign to take a
       wrapped phi difference of 256 as negative. The table index there is
       0 either way and S[0] is 0, so every output is the same. eqy compares
       the sign register as a state point and cannot prove it, so the row
       is waived with its argument in ``dv/mutants/waivers.csv``.
   * - Mutant mix
     - Rows 131 and 136 left the table with the front's dead payload valid
       assignments, and the second draw gave one control and one data row,
       so the menu's 30 rows are 14 control and 16 data.
   * - Input word copy in the front
     - As in the tagger, the front keeps its own two-register copy of the
       input word and of MODE beside the shared framer, so that the shared
       leaf needs no new ports.
