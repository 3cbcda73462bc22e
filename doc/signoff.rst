Sign-off
========

A block is signed off with ``make ci`` (lint, tests, elaboration check,
mutants, formal proofs and coverage), ``make synth`` and ``make pnr``, and
each block's section says on which RTL these ran. Synthesis runs at 480 MHz
at the slow corner, and layout at 480 MHz at the slow (WC) and fast (BC)
corners.

Common to all blocks
--------------------

The layout target is every net routed, no DRC violation from the router and
no negative setup, hold, recovery or removal slack at either corner. After
layout, the routed netlist must be equal to the RTL, the control outputs of
the netlists must be known after a reset from an unknown state, and one
top-level test must pass on the synthesized netlist.

Every netlist test runs on the typical cell models without timing, and the
engine's and the tagger's tests also use the project's models of their RAM
macros. The routed
netlists are covered by the equivalence proofs and are not simulated.

None of the sign-offs ran a DRC or LVS deck, because the platform has none
for ASAP7 (and the RAM macros have no layout), an IR-drop limit check, or a
simulation of the routed netlist. The Known issues note lists these (section
Layout) and every other open point.

We measure coverage for each block apart, on the sources of its file list
with the runs of its own tests. In the coverage run the chained test of the
three blocks runs 20 events per register set instead of 100
(``coverage_env`` of its entry), because no point of the weighting unit is
reached by the chain alone. Every other test runs as in ``make test``.

Since the releases of the cone finder and the weighting unit, the shared
candidate framer has a parameter for the tagger's word check, whose default
keeps the finder's and the weighting unit's logic.

The engine's synthesis and layout figures below come from ``make synth``
and ``make pnr`` on its current RTL. Those of the cone finder, the weighting
unit and the tagger come from the run of both targets for the tagger's
release. Their current RTL differs from that run in layout and comments
only, and its code is the same once comments and white space are taken out.
On it only the reset check of both netlists was repeated (``pnr-cone-reset``,
``pnr-puw-reset`` and ``pnr-tag-reset``, each of which synthesizes and lays
out its block first). Both netlists of each block left reset with every
control output known, and synthesis gave the cell and register counts of
the synthesis rows below. Their layout checks, equivalence proofs, netlist
tests and ``make synth`` were not repeated. The summary lines of the layout
runs are kept in ``tools/log-excerpts``.

The CI entry (``.ci/run``, which installs the Python packages and runs
``make ci``) passed on a clean clone with an empty HOME in 25 minutes on 8
cores, with the menu unit as a fifth block: lint with the format check, 284
cocotb tests and 398 checks of the models, the elaboration check, 150 of 150
mutant rows (139 caught, 6 proved equivalent, 5 waived), 63 of 63 proof and
cover tasks, and coverage of the five blocks, with every cover point hit.
That run was on the RTL and tests of the engine's current sign-off, and only
this note has changed after it.

Calibration engine
------------------

The engine is at release 1.0. Its sign-off ran ``make ci``, ``make synth``
(``synth-engine``) and ``make pnr`` (``pnr-check``, ``pnr-equivalence``,
``pnr-reset`` and ``pnr-netlist-test``) on its current RTL, with the results
below.

.. list-table:: Calibration engine results
   :header-rows: 1
   :widths: 18 34 48

   * - Figure
     - Target
     - Measured
   * - Throughput
     - 64 jets in every 72-cycle slot, no loss
     - met, back-to-back full slots with the idle cycles placed anywhere
   * - Jet latency L
     - fixed, at most 48 cycles
     - 37 cycles for every jet, every build
   * - Summary latency
     - at most 16 cycles after the last jet
     - S = 43 (S - L = 6), at most 13 cycles after the last jet of a full
       event
   * - Bit-exactness
     - every corrected jet equal to the fixed-point model
     - 21,504 of 21,504 random jets on four random table sets
   * - Accuracy
     - within 0.5 GeV + 0.2% of the float64 model for 99.9% of jets
     - 100% of 20,385 jets, the 99.9th percentile at 47% of the tolerance
   * - Robustness
     - 2,000 events, one in ten corrupted, every event in order and exact,
       every fault counted
     - met on the full build and with either unit left out (200 events on
       the bare build)
   * - Formal
     - framer event invariant, sorter order and permutation at four cells
     - both proved by k-induction, and the Horner clamp flag proved to need
       no term for a clamp inside the accumulator
   * - Mutants
     - 30 one-line faults caught, at most two waived
     - 30 of 30 caught, none waived
   * - Coverage
     - 90% of lines and branches, every cover point hit
     - 100% of 796 lines and 180 branches after the listed exclusions, 4 of
       4 cover points
   * - Synthesis
     - no negative slack
     - met by the synthesis layout estimate (+34 ps), 70,104 cells, 18,927
       registers, 13 RAM macros

The float64 model of the accuracy row (``FloatModel`` in ``dv/model``)
takes the same table contents in double precision, without rounding or
saturation:

* eta is clamped to edge 0 to edge 64 - 1, and the bin is found as the
  specification finds it;
* pt_sub = max(pt - rho x area x factor / 2^20, 0);
* the response is the polynomial of the segment that the exact log2 of
  pt_sub selects, with log2 held at k0 and k4 and the response floored at
  zero;
* the residual is interpolated linearly by SciPy's
  ``RegularGridInterpolator`` on nodes at eta edges 0 to 63 and u = 0 to 31,
  with u = 2 log2(pt_sub) held at 0 and 31 and eta held at edge 63;
* the result is pt_sub x response x residual, and 0 when pt_sub is 0.

Saturated inputs and overflowed results are checked bit-exact only. The
target is claimed for responses that are continuous at the knots. The
test's tables come close, because each bin's four segments are fits of one
smooth response and meet at the knots to within the fit error. Where a
response jumps at a knot by more than the tolerance, a jet whose fixed-point
log2 and exact log2 fall on either side of that knot takes another segment
in each model, and no design that keeps the specification's rounding can
meet the target there.

Synthesis trades spare time for area, so its +34 ps is not a measure of the
margin. It estimates about 629 ps to spare for a build for speed.

The whole engine is laid out from one configuration and one set of
constraints, with the ports timed from the register behind ``apb_pready_o``
as in the companion blocks. All 78,196 of 78,196 nets are routed with 0 DRC
violations from the router. The layout has 79,350 cells, of which 930 are
hold buffers, and the layout step took 121 s on 8 cores.

.. list-table:: Calibration engine layout slack
   :header-rows: 1

   * - Slack
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup
     - +229.9 ps
     - +924.1 ps
   * - Hold
     - +33.9 ps
     - +16.2 ps
   * - Recovery
     - +660.7 ps
     - +1,105.7 ps
   * - Removal
     - +95.3 ps
     - +54.5 ps

The routed netlist is proved equivalent to the synthesized netlist and to
the RTL, and both netlists leave reset with every control output known.
``test_top_throughput`` passes on the synthesized netlist with 19,500
jet-stream beats and 300 summaries, L = 37 and S = 43. The netlist test runs
``back_to_back_full_slots`` of that module and took 26 minutes on a machine
shared with other jobs.

Cone finder
-----------

The cone finder is at release 1.0. Its sign-off ran ``make ci``, ``make
synth`` (``synth-cone``) and ``make pnr`` (``pnr-cone-check``,
``pnr-cone-equivalence``, ``pnr-cone-reset`` and ``pnr-cone-netlist-test``)
with the results below, on the RTL of that release. After the shared framer
took its parameter (see Common to all blocks), ``pnr-cone-check``,
``pnr-cone-equivalence`` and ``pnr-cone-reset`` were run again with the
figures below, and for the tagger's release the whole of ``make pnr-cone``
was run again, netlist test included.

.. list-table:: Cone finder results
   :header-rows: 1
   :widths: 18 34 48

   * - Figure
     - Target
     - Measured
   * - Throughput
     - one event of 64 candidates in every 72-cycle slot, idle cycles
       anywhere, no loss
     - met on 300 back-to-back full slots with headers at the first and last
       position of their slots and short events before full ones: one jet
       and one tau record per slot, no overrun, results queue at most 3 deep
   * - Record latency
     - fixed, below 160 cycles after the header
     - 150 cycles for every jet and tau record in every top-level test
   * - Bit-exactness
     - jets and taus equal to the fixed-point model
     - every record word of every top-level test, including 320 random
       events on 8 random register sets
   * - Membership against the float64 model
     - equal outside the specification's quantization bound
     - 96,512 decisions, 230 differ, all within the bound. The largest jet
       pt difference (26,919 counts of 0.25 GeV) comes from one high-pt
       candidate near a cone edge.
   * - Robustness
     - 2,000 events, one in ten corrupted, every complete event in order at
       its latency, every fault counted, clean events after bad ones exact
     - met: the counters equal the injected counts, and each of the 198
       clean events after a bad one equals the same event run alone
   * - Chained with the engine
     - the finder's jet records into the engine, both against their models
     - 200 events, both exact, no link fault counted by the engine
   * - Formal
     - nothing lost or duplicated, order, exclusive membership
     - proved by k-induction at full size: one jet and one tau record per
       results-queue entry in order at its latency, seeds and members of
       both engines, the distance rule, and the sorter's order. The covers
       reach found jets and taus with members, distances on both sides of a
       radius, a record start, an entry released after both records and a
       full sorter.
   * - Mutants
     - 30 one-line faults caught, at most two waived
     - 29 of 30 caught, one waived as equivalent at every use, after six
       rows left with the lines that moved into the seed loop and six new
       rows were drawn
   * - Coverage
     - 90% of lines and branches, every cover point hit
     - 100% of 669 lines and 180 branches, the shared leaves it uses
       included, 36 of 36 cover points after one unreachable cover point was
       excluded with its reason
   * - Synthesis
     - no negative slack
     - met by the synthesis layout estimate, 108,632 cells, 16,469
       registers, area 15,462 um2

Synthesis reports the finder's clock as met with 6 ps to spare and estimates
that a build for speed would have about 1 ns.

The whole finder is laid out from one configuration with the engine's clock
and port constraints. All 130,846 of 130,846 nets are routed with 0 DRC
violations from the router. The layout has 118,438 cells, of which 163 are
hold buffers.

.. list-table:: Cone finder layout slack
   :header-rows: 1

   * - Slack
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup
     - +274.6 ps
     - +988.8 ps
   * - Hold
     - +28.0 ps
     - +17.2 ps
   * - Recovery
     - +686.5 ps
     - +1,107.7 ps
   * - Removal
     - +256.1 ps
     - +134.3 ps

The routed netlist is proved equivalent to the synthesized netlist and to
the RTL, and both netlists leave reset with every control output known.
``full_slots`` of ``test_cone_throughput`` passes on the synthesized netlist
with 300 full slots, one jet and one tau record each at 150 cycles, and the
results queue at most 3 deep. The netlist test takes about 15 minutes.

Pile-up weighting unit
----------------------

The weighting unit is at release 1.0. Its sign-off ran ``make ci``, ``make
synth`` (``synth-puw``) and ``make pnr`` (``pnr-puw-check``,
``pnr-puw-equivalence``, ``pnr-puw-reset`` and ``pnr-puw-netlist-test``)
with the results below, on the RTL of that release.

.. list-table:: Pile-up weighting unit results
   :header-rows: 1
   :widths: 18 34 48

   * - Figure
     - Target
     - Measured
   * - Throughput
     - one word per cycle for any stream, 64 candidates in every 72-cycle
       slot with idle cycles anywhere, no loss
     - met on back-to-back full slots with headers first and last in their
       slots, short events two edges apart and a stream source with TVALID
       low at random
   * - Latency L
     - fixed, at most 120 cycles, the vertex record with its trailer
     - 112 cycles for every forwarded header, candidate and trailer (12,021
       words), and every vertex record 112 cycles after its trailer
   * - Bit-exactness
     - output words and vertex records equal to the fixed-point model
     - every word, record and counter of every top-level test
   * - Accuracy
     - weights within the specification's quantization bound of the float64
       model for 99.9% of neutrals, vertex and association equal
     - 100% of 24,061 neutrals, none outside the bound, the 70 with a
       differing annulus neighbour all inside the distance band. Vertex and
       association equal for every event.
   * - Robustness
     - 2,000 events, one in ten corrupted, every complete event in order at
       its latency, every fault counted, clean events after bad ones exact
     - met: the counters equal the injected counts, and each of the 198
       clean events after a bad one equals the same event run alone
   * - Chained with the finder and the engine
     - the weighting unit into the cone finder into the engine, each against
       its own model
     - 200 events, the three blocks exact
   * - Formal
     - what simulation misses most easily, where the block has it
     - proved by k-induction at full size, and all 46 runs of the formal
       script pass, the weighting unit's 30 in at most 312 s each (details
       below)
   * - Mutants
     - 30 one-line faults caught, at most two waived
     - 25 of 30 caught (one after a new test of wide association windows),
       three proved equivalent by eqy (rows that change only a compare at a
       difference of 0, an unread sum-tree row and an assertion-only
       register), two waived as equivalent with their reasons
   * - Coverage
     - 90% of lines and branches, every cover point hit
     - 100% of 663 lines and 164 branches, the shared leaves it uses
       included, 22 of 22 cover points, after the generated tables and three
       constant functions were excluded with their reasons
   * - Synthesis
     - no negative slack
     - met by the synthesis layout estimate, 135,605 cells, 28,634
       registers, area 19,754 um2

The proofs show that the front and the decision give every complete event
one run of pass beats 84 edges after its words and an incomplete one none,
with its vertex in place one edge before the decision and no lane reloaded
while a candidate can read it. Every vertex result is the specification's
choice among the 64 bins, 8 edges after its search. The pass hands on every
beat 24 edges later, with weights of 0 to 128, no kept neutral above its
input pt and associated charged candidates unchanged with weight 128. The
writer sends exactly one word for each header, kept candidate and trailer,
and one record per trailer, with counts equal to the beats. The covers reach
a trailer at position 72, a header beat right after a trailer beat, a lane
load two edges after a candidate beat, vertices at bins 0 and 63, a
lone-peak tie, kept neutrals of weight 64 and 128 and a record with every
count non-zero.

The whole weighting unit is laid out from one configuration with the
engine's clock and port constraints. All 157,106 of 157,106 nets are routed
with 0 DRC violations from the router. The layout has 146,827 cells, of
which 1,213 are hold buffers.

.. list-table:: Pile-up weighting unit layout slack
   :header-rows: 1

   * - Slack
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup
     - +169.0 ps
     - +1,012.6 ps
   * - Hold
     - +27.4 ps
     - +16.5 ps
   * - Recovery
     - +828.4 ps
     - +1,176.2 ps
   * - Removal
     - +98.9 ps
     - +59.9 ps

The routed netlist is proved equivalent to the synthesized netlist and to
the RTL, and both netlists leave reset with every control output known.
``full_slots`` of ``test_puw_throughput`` passes on the synthesized netlist
with 536 events of which 300 are full, 12,021 words and 536 vertex records,
L = 112 for every one. The netlist test runs ``full_slots`` of the
throughput module and took 66 minutes on a machine shared with other jobs.

Jet tagger
----------

The tagger is at release 1.0. Its sign-off ran ``make ci``, ``make synth``
(``synth-tag``) and ``make pnr`` (``pnr-tag-check``, ``pnr-tag-equivalence``,
``pnr-tag-reset`` and ``pnr-tag-netlist-test``) with the results below, on
the RTL of this release.

.. list-table:: Jet tagger results
   :header-rows: 1
   :widths: 18 34 48

   * - Figure
     - Target
     - Measured
   * - Throughput
     - one word per cycle for any stream, 16 jets in every 72-cycle slot
       with idle cycles anywhere, no loss
     - met on 320 back-to-back slots of 16-jet events and 181 short events,
       with idle cycles inside jets and headers first and last in their
       slots, and on bursts of 60 to 200 headers on consecutive edges
   * - Latency L
     - fixed, at most 120 cycles
     - 104 cycles for every header, result and trailer (6,218 words in the
       throughput test, 19,428 in the campaign)
   * - Bit-exactness
     - every output word equal to the fixed-point model
     - every word, APB answer and counter of every top-level test
   * - Accuracy
     - scores within the specification's bound (32.5) of the float64
       forest for 99.9% of jets, working-point decisions equal outside it
     - 100% of 20,480 jets of a scikit-learn forest (64 trees, depth up to
       4, 45 of them at full depth), the 99.9th percentile at 7.39 and the
       largest at 8.64. No working-point decision differs.
   * - Robustness
     - 2,000 events, one in ten corrupted, every complete event in order at
       its latency, every fault counted, clean events after bad ones exact
     - met: 196 corrupted events of every fault class, the six counters
       equal to the injected counts, and each of the 179 clean events after
       a bad one equal to the same event run alone
   * - Formal
     - what simulation misses most easily, where the block has it
     - proved by k-induction: every header read of the release line finds
       its own fate, a complete event leaves whole at its latency with the
       trailer counting the results sent, and an incomplete one leaves
       nothing. The front hands the forest one jet per completed run-mode
       jet in order, counts a broken-jet event once and stays busy from a
       run-mode header to its close. Every lane's leaf is the walk of its
       tree on its own jet's features at any legal jet spacing, and the
       score is BIAS plus the 64 leaves, proved at full size in seven
       tasks. Fifteen covers are reached, four jets in flight among them.
   * - Mutants
     - 30 one-line faults caught, at most two waived
     - 29 of 30 caught (one by the mode test instead of the fault test it
       was drawn with), one waived as equivalent at every read
   * - Coverage
     - 90% of lines and branches, every cover point hit
     - 100% of 611 lines and 162 branches, the shared leaves it uses
       included, 38 of 38 cover points, with no exclusion
   * - Synthesis
     - no negative slack
     - met by the synthesis layout estimate, 174,017 cells, 40,986
       registers, area 25,471.8 um2, the release line on the register-file
       macro

The whole tagger is laid out at full size from ``syn/tag_config.mk`` with
the engine's clock and port constraints, and the release line on the
platform's 128 by 64 register file, placed as a macro with a 2 um halo. All
183,960 of 183,960 nets are routed with 0 DRC violations from the router.
The layout has 190,279 cells, of which 552 are hold buffers, and the layout
step took 160 s on 8 cores. The clock tree latency is 269.6 to 322.4 ps at
the slow corner and 155.2 to 191.8 ps at the fast corner. The worst IR drop
reported at the slow corner is 85.4 mV on VDD and 88.8 mV on VSS.

.. list-table:: Jet tagger layout slack
   :header-rows: 1

   * - Slack
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup
     - +309.9 ps
     - +1,178.1 ps
   * - Hold
     - +40.5 ps
     - +17.0 ps
   * - Recovery
     - +985.3 ps
     - +1,237.2 ps
   * - Removal
     - +55.3 ps
     - +33.4 ps

The routed netlist is proved equivalent to the synthesized netlist register
by register, and to the RTL with the register-file macro compared at its
pins. Both netlists leave reset with every control output known.
``full_slots`` of ``test_tag_throughput`` passes on the synthesized netlist,
with the project's own model of the register file, on 501 events of which
320 have 16 jets: 6,218 output words matched, L = 104 for every header,
result and trailer. The netlist test runs ``full_slots`` only and took 48
minutes. The macro's enable and mask polarity is an assumption that the
model shares (Known issues, section Jet tagger).


Level-1 menu unit
-----------------

The menu unit is not released. It ran ``make ci`` and ``make synth``
(``synth-menu``) with the results below. It has not been laid out, so it has
no layout, equivalence, netlist reset or netlist test figures.

.. list-table:: Level-1 menu unit results
   :header-rows: 1
   :widths: 18 34 48

   * - Figure
     - Target
     - Measured
   * - Throughput
     - one word per cycle for any stream, every event answered
     - met on 900 full events back to back (header, 20 objects, a sums
       word and a trailer), events with idle cycles anywhere, events one
       cycle long and bursts of up to 200 headers on consecutive edges
   * - Latency L
     - every record exactly L after its header, L fixed and at most 128
     - 100 cycles for every record of every top-level test
   * - Bit-exactness
     - every record equal to the fixed-point model
     - every record, APB answer and counter of every top-level test
   * - Accuracy
     - every pair decision equal to the float64 model for pairs outside the
       specification's bounds
     - 71,115 of 71,115 pair decisions outside every bound equal, among
       them 11,869 read from two-object records; worst distance error
       1.76 against its bound of 1.84, worst mass error 0.997 of its bound
   * - Robustness
     - 2,000 events, one in ten corrupted, every clean event after a bad
       one exact
     - met: 1,979 records at L, the five counters equal to the injected
       faults, and each of the 208 clean events after a bad one equal to the
       same event run alone
   * - Formal
     - one record per header in order at L, and every pair of an event
       evaluated once and never mixed with the next event's
     - proved by k-induction: every close of the decision's input makes one
       line write at c + 20, every header not cut by reset gets exactly one
       record at h + 100 carrying what its own event wrote, and nothing else
       leaves (depth 2, the record's content register cut); the pair array
       starts every pair of an event once and each close leaves with the OR
       of its own event's pairs only (depth 14, the pass bits cut). Eleven
       covers are reached, among them a close at h + 72, records on
       consecutive edges and an event of 20 objects.
   * - Mutants
     - 30 one-line faults caught, at most two waived
     - 26 caught, 3 proved equivalent by eqy, 1 waived as equivalent
   * - Coverage
     - 90% of lines and branches, every cover point hit
     - 99.4% of 1,426 lines, 100% of 236 branches, 52 of 52 cover points,
       with no exclusion
   * - Synthesis
     - no negative slack at 480 MHz
     - met by the synthesis layout estimate (+48 ps), 166,053 cells, 21,660
       registers, area 23,911 um2, the decision line on two register-file
       macros
