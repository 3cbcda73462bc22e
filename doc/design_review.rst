Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who got only the requirements and the plan. Each finding below was shown
with a concrete failing case, and the plan was fixed before the RTL was
written. A second set of cases was worked through the plan and the design
later. The last column names the test entry of ``make test`` (``dv/testlist.py``)
or the run that covers the case.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - MODE=CONFIG written while a run-mode event is still in flight, then a
       factor, an edge or HT_PT_MIN written. Early jets of that event used the
       old value and late jets the new one.
     - high
     - Every table access and every configuration-register write needs
       CONFIG_ACTIVE, else PSLVERR. CONFIG_ACTIVE rises only after the last
       run-mode summary has left. RAMs are read only for run-mode JET beats,
       and an assertion on every table RAM checks that the loader and the
       datapath never meet.
     - ``top_config_full``, ``unit_regs`` (drain window), the assertions
       ``KnotPortShared_A``, ``LoadMeetsRead_A`` and ``TableWhileRunning_A`` in
       every test
   * - A jet subtracted to zero ties with the cleared cells of the sorter and
       never enters the top-12 list.
     - medium
     - The sort key is {valid, pt}, so any jet outranks an empty cell.
     - ``top_corners_full``, ``unit_sorter``, the sorter proof
   * - A legal full slot with the trailer at header + 71 and EVENT_TIMEOUT of
       72 closed the event twice.
     - medium
     - EVENT_TIMEOUT resets to 80, counts from the header's edge, and a
       trailer or header at the timeout edge has priority.
     - ``top_framing_full``, ``unit_framer`` (closing words at T - 1, T and
       T + 1)
   * - A header in the first cycle after reset was lost behind an internal
       reset synchronizer.
     - medium
     - The block has no internal synchronizer. The first cycle after release
       is a working cycle on every port.
     - ``top_reset_full``, ``unit_regs``
   * - pt_sub = 43,690 with a response of 1.5 gives exactly 65,535, which
       looked saturated without an overflow.
     - medium
     - A rounded result of 0xFFFF or more is an overflow. Unsaturated results
       are at most 0xFFFE.
     - ``unit_apply`` and ``top_arith_full`` (65,534.5, 65,535.0 and the
       nearest product to 65,534.9 before rounding), the saturation
       assertions of the apply stage
   * - A full event with its six idle cycles before the trailer put the
       summary 22 cycles after the last jet.
     - medium
     - S - L is 6. The bound is measured from the closing word for events
       whose closing word comes more than 10 cycles after the last jet, which
       the known issues list.
     - ``top_throughput_full``, ``top_framing_full``
   * - An 11-bit edge table cannot hold edge 64 = +1024, so a legal jet at
       +1023 was always clamped.
     - medium
     - Edges are 12-bit signed.
     - ``top_corners_full``, ``unit_bin_search``, ``unit_framer``
   * - Horner rounding at every step used the whole 0.2% budget on segments
       eight log2 units wide.
     - medium
     - The accumulator carries six guard bits and rounds once after the last
       step.
     - ``top_accuracy_full``, the model's accuracy check

Cases from the second review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Outcome
     - Covered by
   * - An asynchronous reset that falls just before a clock edge changes the
       enables and the address of a table RAM inside its setup window, so a
       row can be corrupted while simulation keeps it.
     - high
     - Fixed in the specification. Table contents are undefined after any
       reset, and software reloads every table before it writes RUN. No
       design can recover a row hit at a macro's edge.
     - ``top_reset_full`` reloads the tables after every reset
   * - A jet word at the timeout edge needed both an END and a JET beat.
     - medium
     - Fixed in the specification. A word at the timeout edge that is not a
       well-formed trailer or header is outside the event, so it is stray and
       not received.
     - ``unit_framer`` (test_timeout_edges), ``top_framing_full``
   * - Reset in mid-event leaves a jet packet without TLAST, which merges with
       the next event at a consumer that was not reset.
     - medium
     - Fixed in the specification. A packet can end without an end beat at a
       reset, and the consumer is reset with the block or drops the partial
       packet.
     - ``top_reset_full``
   * - A MODE=0 write at the same edge as a run-mode header let CONFIG_ACTIVE
       rise before the framer showed the new event as open.
     - medium
     - The framer shows a header in its input register as an open run-mode
       event, and CONFIG_ACTIVE tests the mode held before the edge.
     - ``unit_regs`` (the mode race), ``top_config_full``
   * - An APB access held through a reset took effect after release.
     - low
     - The register block takes an access only after it has seen its setup
       phase.
     - ``unit_regs``
   * - A timeout lowered below the age of an open configuration-mode event
       never closed it, because the age was compared for equality.
     - low
     - The event closes at the first edge at which its age is at least
       EVENT_TIMEOUT.
     - ``unit_framer`` (test_timeout_edges)

Cone finder: findings on its plan
---------------------------------

The finder's plan was reviewed in the same way before its RTL was written,
by a reviewer who got only the requirements and that plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A lock-out of 72 cycles from each header lost good events. Header A
       at edge 0, header B at 75 after three idle cycles in its slot, and
       header C at 144 was taken as early and dropped with its 64
       candidates, although every event lay in its own slot.
     - high
     - No lock-out. Framing follows the engine with the timeout fixed at 72
       edges. Only complete events are searched. The sorter holds a complete
       event until the search is free, which keeps two buffers enough for
       every slotted stream, and a stream that breaks the slot rule makes
       overrun events with empty records. Records leave at a fixed latency
       from the header and are never longer than their input event.
     - ``cone_top_throughput`` (headers at the first and last position of
       their slots, a short event then a full one), ``cone_top_faults``
       (overrun streams), the record edges checked in every top test
   * - Sort key {pt} without a valid bit. Empty cells near (0, 0) joined a
       jet there as 63 fake members, seeded phantom jets at a seed threshold
       of 0, and outranked a real pt-0 candidate.
     - high
     - Key {valid, pt}. The valid bit gates seeding, membership, sums and
       counts.
     - ``cone_top_corners`` (one candidate near (0, 0), seed thresholds of
       0, pt-0 candidates), ``cone_unit_sorter``
   * - Header fields, flags and the register copy lived only in the process
       buffer, which the next hand-off overwrites while records are still
       being written.
     - medium
     - Results travel with their event's context and register copy in a
       results queue that the writers read. Nothing reads the process buffer
       after its 66 edges.
     - ``cone_top_registers`` (writes at the hand-off edge and between
       back-to-back events), the process-buffer assertion in every test
   * - A radius register of 0 made the seed fail its own test, so every
       iteration picked it again.
     - low
     - The seed joins its members through its one-hot select, whatever the
       radius. The specification gives each register's range.
     - ``cone_top_corners`` (radii of 0 and 0xFFFF)
   * - Magnitudes saturated at 255 made any large difference 65,025, inside
       radius registers of 65,026 and above.
     - low
     - Each magnitude saturates at 256 and dR2 is clamped to 17 bits, so a
       saturated axis is outside every radius register.
     - ``cone_top_corners`` (delta eta of 1.5 with a radius of 0xFFFF, phi
       wrap-around at 0 and 1023)

Cone finder: review of its specification
----------------------------------------

The finder's specification got the same review before its RTL was tested,
again by a reviewer with no part in it, who worked cases edge by edge and
checked the slotted-stream proofs on random streams.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A seed at (0, 0) and a candidate at eta 200, phi 128 give dR2 = 80,000,
       outside a radius of 0xFFFF, although the register text said 0xFFFF
       took every candidate within 255 units on both axes. The text also
       let any candidate seed a tau at a threshold of 0.
     - medium
     - The register text now follows the distance and seed rules: 0xFFFF
       takes every candidate with dR2 <= 65534, and only charged hadrons and
       electrons seed taus.
     - ``cone_top_corners`` (radius 0xFFFF, seed thresholds of 0)
   * - Five events of a header and a trailer each, two edges apart, fill the
       results queue, so the fifth is complete and makes no record, against
       the claim of one record per complete event. An event without a
       trailer inside its slot was said never to be dropped.
     - low
     - The claims now read "per complete event that gets a results-queue
       entry" and "never drops a complete event".
     - ``cone_top_faults`` (full results queue)
   * - Ambiguities with two observable readings: a limit write with unused
       bits set, an APB setup phase sampled in reset with its access phase
       after release, a stray header and trailer inside a slot, step 1 at
       the edge of a queue-full close, and the byte order of the jet record's
       CRC.
     - low
     - Each is settled in the specification: the whole 32-bit value of a
       limit write is checked, a setup phase sampled in reset is never
       answered, a slotted stream has one well-formed header per slot, step
       1 still applies at a queue-full close, and the record's CRC is
       computed as the input CRC.
     - ``cone_top_registers``, ``cone_top_reset``, ``cone_top_faults``, the
       model's checks of the slotted-stream claims, and the record CRC in
       every top test and in ``cone_top_chain``
