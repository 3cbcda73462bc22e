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

Weighting unit: findings on its plan
------------------------------------

The weighting unit's plan was reviewed in the same way before its
specification was written, by a reviewer with no part in it who worked full
and short events, every kind of close, faults, register writes and resets
through it edge by edge, and recomputed the lane-sum width and the latency.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A complete event with 64 candidates and seven idle cycles whose
       trailer comes at the timeout edge, header + 72. With a vertex
       search of six edges the vertex was registered at the decision edge
       itself, so the association used the previous event's vertex, and a
       vertex queue would have handed every later event its predecessor's.
     - medium
     - The decision edge is at least 72 + V + 1 edges after the header,
       plus the stages in front of the lane load (D = 84 with V = 10), and
       the vertex rides in its trailer's delay-line entry, so there is no
       queue. An assertion checks that a complete event's vertex is valid
       at least one edge before its decision edge.
     - ``puw_top_full_slot`` (trailer at header + 72 after 64 candidates,
       the previous vertex far away, the next header at the next edge),
       ``VertexBeforeDecision_A`` in every test
   * - A central neutral whose only neighbour in the annulus has pt 0 gives
       a zero sum for a non-empty annulus, and with RMIN2 = 0 a neighbour on
       top of the neutral has dR2 = 0, which indexes the inverse-distance
       table by the leading one of 0.
     - low
     - The specification gives alpha = 0 for a zero sum and g = 255 at
       dR2 = 0, in the table's own entry.
     - ``puw_top_corners`` (``empty_and_pt_zero``,
       ``same_position_and_inner_radius``), ``puw_unit_pass``

Weighting unit: review of its specification
-------------------------------------------

The specification was reviewed by a reviewer with no part in it, who worked
the schedule, the vertex search, the neighbour rules and every width and
rounding point through it and recomputed the accuracy bound, and by the
writer of the reference model, who wrote it from the specification alone.
Each fault was fixed in the specification before the tests ran against the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One charged candidate, alone in bin 32. Its window sum ties with
       those of bins 31 and 33, and ties went to the lowest bin, so the
       vertex sat one bin low and candidates at the top of bin 32 fell
       outside the default window. Bin 63 could never be chosen.
     - medium
     - Among equal window sums the bin with the larger content wins, then
       the lowest bin.
     - ``puw_unit_vertex`` (lone peaks at every compare-tree boundary),
       ``puw_top_corners`` (``vertex_corners``), the vertex proof
   * - Back-to-back events of a header and a trailer keep up to 37 vertices
       waiting for their decision edges, and an event's record leaves after
       up to 14 later decisions, but the specification named no place for
       either, so a single result register would have given an event the
       vertex of a later one.
     - medium
     - The vertex is written into its trailer's delay-line entry, the
       event's flags and vertex travel with the trailer to the writer, and
       the overflow argument names both.
     - ``puw_top_throughput`` (events two edges apart), ``puw_top_robust``
   * - A VERTEX_WINDOW write taking effect one edge before the decision
       edge. The register section copied the window as it stood just before
       the decision edge, the schedule section placed the association
       compare one edge earlier, so the two gave different associations.
     - low
     - The compare takes the vertex and the window as they stood just
       before the decision edge, and its result is registered there.
     - ``puw_top_registers`` (``writes_at_the_decision_edge``, at d - 1, d
       and d + 1)
   * - An over-length event whose 66th candidate is an associated charged
       candidate in a central neutral's annulus. "Associated charged
       candidates of its event" let it count as a neighbour, unlike the
       forward rule and the lane mask.
     - low
     - Only used candidates (the first 64) are associated or neighbours.
     - ``puw_top_corners`` (``dropped_and_over_length``)
   * - A saturated forward neutral with P0 = 0 and B = 0x7FFF gives
       T above 8.5 x 10^9, which a 32-bit T wraps to a negative value, so
       the weight became 0 instead of 128. No width was given for T.
     - low
     - T has 35 bits with its sign, stated with its bound.
     - ``puw_unit_pass`` (T beyond 2^33 in both directions)
   * - The text said g is 255 for every dR2 up to 64, but the table rule
       puts 64 to 71 in one cell with g = 248, and some cells below 8 were
       reached by no dR2 and had no value. The accuracy derivation added
       terms that multiply and reached 0.25 only at the reset radii.
     - low
     - The table rule decides (248 at 64, unreached cells 255), and the
       accuracy terms were recomputed over every distance pair (alpha off
       by at most 0.13), which keeps the stated bound with margin.
     - ``make test-model`` (table end points), ``puw_top_accuracy``
   * - Ambiguities without a wrong result: the name P0 for both the
       decision offset and a region register, the bin centre, the reset
       edge rule, an access phase cut by reset, and whether every or one
       differing neighbour must lie in the distance band.
     - low
     - Each is settled in the specification: the decision offset is D, the
       vertex z is the bin's centre rounded up, reset acts at every edge at
       which it is sampled low, an access cut by reset is never answered,
       and every differing neighbour must lie in the band.
     - ``puw_top_reset``, ``puw_top_accuracy``, the model's own checks

Jet tagger: findings on its plan
--------------------------------

The tagger's plan was reviewed in the same way before its specification was
written, by a reviewer with no part in it who worked full and short events,
jets with idle cycles inside, missing trailers, the timeout edge, over-length
events, broken jets, MODE writes in mid-event and resets through it, and
recomputed the latency, the score width, the table size and the release
line.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A run-mode event whose first jet had left the forest and whose second
       jet's words came later. MODE = 0 written between them found no jet in
       the forest, so CONFIG_ACTIVE rose and table and BIAS writes were
       accepted before the second jet was scored. A jet waiting in the
       assembler had the same effect with no idle gap.
     - high
     - Each event takes its mode from MODE at its header. CONFIG_ACTIVE
       rises only once no run-mode event is open and the last run-mode jet
       has passed the working-point compare, and a jet whose words are
       still arriving counts as in flight. The front's busy term covers a
       run-mode header from the edge it is transferred.
     - ``tag_top_modes`` (``mode_zero_between_jets``,
       ``mode_zero_after_fourth_word``, ``mode_zero_at_a_header``,
       ``configuration_races_the_last_jet``), ``RunHeaderCovered_A``,
       ``ConfigWhileBusy_A`` and ``WriteWhileBusy_A`` in every test
   * - Headers on consecutive edges are legal, so events can be one edge
       long. A queue of fates in close order overflowed under a burst of 60
       headers, and a table indexed by event number mixed up two events with
       one number.
     - high
     - Each fate is written into a 128-entry array at the address of its own
       header's entry in the release line and read with that header. An
       assertion checks that every header read finds its fate written.
     - ``tag_top_burst`` (``header_bursts`` with 60 to 200 headers in a
       row, ``repeated_event_number``, ``one_edge_events``),
       ``FateBeforeHeaderRead_A`` in every test
   * - Trained thresholds sit at midpoints such as 13.5, which a 15-bit
       register cannot hold. Rounding to 14 sent a feature of 14 the other
       way from the float forest, landing in another leaf.
     - medium
     - Thresholds are loaded as floor(t), which gives the float forest's
       decision for every integer feature. The specification states the
       rule, and the loader and both models use it.
     - ``tag_top_accuracy`` (features on and next to trained thresholds),
       ``tag_unit_forest`` (features equal to a threshold and one above)

Jet tagger: review of its specification
---------------------------------------

The specification was reviewed by a reviewer with no part in it, who worked
the framing, jet, schedule, mode and register rules through it edge by edge
and recomputed the score range, the quantization bound, the release line and
the fate deadline. Both verifiers wrote their models from the specification
alone. Each point was settled in the specification before the tests ran
against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Headers at edges 0 and 1. The first event closes at edge 1 and its
       fate is written a few edges later, but its header enters the release
       line only at edge 24. A written bit cleared at the header's line
       write would have lost that fate.
     - low
     - An entry of the fate array counts as written from its fate write to
       its read with the header, and the header's line write does not touch
       it.
     - ``tag_top_burst`` (``one_edge_events``, ``header_bursts``)
   * - MODE = 1 taking effect at the edge at which CONFIG_ACTIVE would rise.
       Either priority could be read from the text, and the rise would have
       left tables writable in run mode.
     - medium
     - A MODE = 1 write clears CONFIG_ACTIVE also at that edge.
     - ``tag_unit_regs`` (``test_modes``, MODE = 1 at the edge where busy
       drops), ``ConfigActiveInRunMode_A``
   * - A table write 10 edges after the last run-mode close. The text gave
       only an upper bound for the rise of CONFIG_ACTIVE, so the model could
       not decide the write's PSLVERR, and "a jet still arriving" could be
       read to include configuration-mode jets.
     - medium
     - CONFIG_ACTIVE rises in a stated window, one to 28 edges after the
       later of the MODE = 0 edge and the last run-mode close. The edge in
       the window is free, software polls STATUS, and only run-mode jets
       count.
     - ``tag_top_modes`` (``config_active_bound``), the model's window check
   * - Ambiguities without a wrong result: whether a breaking word with
       index 0 starts the next jet, the sign of the scale, ties in rounding,
       a working point outside 20 bits, a forest of fewer than 64 trees, and
       whether the 32.5 bound may fail for 0.1% of jets.
     - low
     - Each is settled in the specification: the breaking word starts the
       next jet, S is positive, halves go to the even integer, working
       points are clamped (no decision changes), missing trees are empty,
       and the bound holds for every jet.
     - ``tag_top_faults``, ``tag_top_accuracy``, the model's own checks

Menu unit: findings on its plan
-------------------------------

The menu unit's plan was reviewed before its specification was written, by a
reviewer with no part in it who worked engine-format jets, back-to-back
events with the last object on the edge before the close, a missing trailer
followed at once by a header, the timeout, 20 objects, a LATCH write on an
event's counting edge and MODE written twice in a row. It recomputed the
object path, L against the 128-entry line, the 19 cells against the
20-object limit and the paths at 480 MHz.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A jet in the engine's format with area 0x30 and quality 0x04. The
       plan put quality where the engine has area and reserved the engine's
       quality bits, so the jet was stray, the event failed its length check
       and every quality cut read the area.
     - high
     - The engine's jet word layout below the type bits: area 44:37 ignored,
       quality 52:45, bits 59:53 reserved.
     - ``menu_top_review`` (``m1_engine_jet_words``, each quality cut against
       the model)
   * - The plan bounded every close by "the framer's timeout" without saying
       which. With a writable timeout of up to 255 a close could come after
       the record's read at h + L, or after a later header had taken the
       line entry.
     - medium
     - The candidate framer's timeout, fixed at 72 and not a register. L is
       100 against the latest write at h + 92, and the top checks L against
       72 + D + the read stages at elaboration.
     - ``menu_top_review`` (``m2_timeout_close``, headers at h + 72 and
       h + 73), ``menu_top_faults`` (``timeout_edge``), the decision line's
       proof
   * - Event A with a header, a jet and a tau, and B's header on the next
       edge. The tau was paired at the edge at which B's header cleared the
       cells, while A's close passed a delay line only as deep as the cells,
       so the jet-tau pair and the tau's count went to B.
     - high
     - Headers, objects and closes travel in stream order down one aligned
       path. The header clears the cells where objects are written, the close
       reaches the accumulators one edge after its last pair, and pair
       results carry their event's tag, checked by an assertion.
     - ``menu_top_review`` (``m3_last_object_leak``, by trailer and by the
       next header), ``menu_unit_pairs`` (header with a close and objects on
       the next edge), the pair array's proof
   * - An evaluated event counted at the edge of a LATCH write. The copy took
       the old count and the running count restarted at zero, so the event
       was in neither interval.
     - medium
     - The running counts restart from that edge's own increment.
     - ``menu_top_review`` (``m4_latch_at_counting_edge``, the edges either
       side too), ``menu_top_latch`` (intervals summed over the run)
   * - MODE = 0 then MODE = 1 four edges later, with an earlier run-mode
       event reaching its prescale stage at the second write. The restart at
       the write and the event's advance met on one edge, so a prescale of N
       passed one firing in N + 1.
     - medium
     - The first run-mode event opened after a write of MODE = 1 carries a
       restart mark, and the counters restart at its own prescale stage
       before its advance.
     - ``menu_top_review`` (``m5_mode_quick_succession``, prescales 1, 2 and
       3), ``menu_top_modes`` (``mode_zero_then_one``, ``prescale_restart``,
       ``mode_write_at_header``)

Menu unit: review of its specification
--------------------------------------

The specification was reviewed by a reviewer with no part in it, who worked
full events, one-edge events, bursts of 100 headers, the timeout edge, the
decision line's addresses, the object rules, the kinematics at the phi wrap
and the clamps, prescale and restart sequences, the rise of CONFIG_ACTIVE,
LATCH and the register map through it, and recomputed the cosh table's ends,
the mass term's range, both quantization bounds and the line's margins. It
found no fault that gives a wrong record. Each point below was settled in
the specification before the tests were finished.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A distance window up to 70,000 and a pair at a = 300: the fixed rule
       clamps it to 65,536 and the float rule gives 90,000. A saturated pt
       under a mass window has no float mass either. The text's closing
       sentence could be read to make these differences faults.
     - medium
     - Pairs clamped by the fixed rule have no float counterpart and are
       checked against the fixed-point model only. The distance bound serves
       window edges of 65,536 or less.
     - ``menu_top_accuracy``, ``menu_unit_pairs``, the float model's own
       checks
   * - A malformed object as received word 65, and a 13th jet with reserved
       bits set. "Handled in order" could mean that the first matching rule
       decides or that every matching rule applies, which changes the stray
       and over-length counts.
     - medium
     - The first rule that matches decides. Words past the 64th are only
       over-length, and a malformed object does not count towards the type
       limits.
     - ``menu_top_faults`` (``malformed_object_past_word_64``,
       ``over_length_words``)
   * - MODE = 0 written twice, three edges apart. Which write starts the
       window of CONFIG_ACTIVE was not said, and the two readings give
       different STATUS answers.
     - medium
     - The window starts at the write that changes MODE from 1 to 0. A write
       of MODE = 0 while MODE is 0 changes nothing.
     - ``menu_top_modes`` (``config_active_bound``), the model's window
       check
   * - Wording without a wrong result: whether fault counters count in
       configuration mode, meetings that one APB port cannot produce, a
       sentence that put the cone finder's stricter candidate check on the
       menu's framing, whether an armed restart still marks a header at
       whose edge MODE = 1 is written again, and symbols shared by two
       quantities.
     - low
     - Each is settled in the specification: counters count in both modes,
       the impossible meetings are gone, the framing sentence names what the
       menu checks, the armed restart marks that header, and the mass term,
       the prescale value and the thresholds have their own letters.
     - ``menu_top_faults``, ``menu_top_modes`` (``mode_write_at_header``)
