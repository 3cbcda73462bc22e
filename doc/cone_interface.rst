Cone finder interface specification
===================================

The cone finder builds jets and hadronic taus from the particle-flow
candidates of one event. Events arrive on a 64-bit stream, one word per
cycle, one event per 72-cycle slot. The finder sorts the candidates of each
event by pt, runs a seeded-cone jet search and a tau search over them, and
sends one jet record and one tau record per complete event that gets a
results-queue entry, each a fixed number of cycles after the event's header. The jet record has exactly the
input format of the calibration engine, so the two blocks can be chained.
Thresholds, radii and limits sit behind an APB4 port.

This document is the contract for the RTL, the reference model and the tests.
What is seen at the ports and registers is specified here. Where it and any
other document disagree, this one decides.

Conventions
-----------

We number rising edges of ``clk_i``. A signal is *sampled at edge e* when its
value just before edge e is taken by the logic. A transfer on a stream happens
at the edge at which ``TVALID`` is sampled high. For an event, t_h is the edge
at which its header is transferred, and its *age* at edge e is e - t_h.

Bit ranges are written high to low. Signed fields are two's complement.
``min``, ``max`` and ``abs`` have their usual meaning on integers, and
``>>`` is a shift towards minus infinity.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 480 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
   * - ``s_axis_cand_tvalid_i``
     - in
     - 1
     - Input word valid
   * - ``s_axis_cand_tdata_i``
     - in
     - 64
     - Input word
   * - ``s_axis_cand_tlast_i``
     - in
     - 1
     - Set on a trailer
   * - ``m_axis_jet_tvalid_o``
     - out
     - 1
     - Jet record word valid
   * - ``m_axis_jet_tdata_o``
     - out
     - 64
     - Jet record word
   * - ``m_axis_jet_tuser_o``
     - out
     - 12
     - BX id of the record's event
   * - ``m_axis_jet_tlast_o``
     - out
     - 1
     - Set on the record's trailer
   * - ``m_axis_tau_tvalid_o``
     - out
     - 1
     - Tau record word valid
   * - ``m_axis_tau_tdata_o``
     - out
     - 64
     - Tau record word
   * - ``m_axis_tau_tuser_o``
     - out
     - 12
     - BX id of the record's event
   * - ``m_axis_tau_tlast_o``
     - out
     - 1
     - Set on the record's END word
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pready_o``
     - out
     - 1
     - Transfer complete
   * - ``apb_pslverr_o``
     - out
     - 1
     - Transfer error

None of the streams has ``TREADY``. The finder never stalls its source, and
its sinks must take every word. When ``TVALID`` is low the other signals of
that stream are don't-care. The top level is ``rjec_cone_top``, which has no
build parameters.

Input stream
------------

Bits 63:62 of a word give its kind. Header and trailer are the calibration
engine's words. The trailer's count field counts candidates.

.. list-table:: Header (kind ``10``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:56
     - reserved, zero
   * - 55:44
     - BX id
   * - 43:20
     - event number
   * - 19:8
     - rho
   * - 7:0
     - vertex count

.. list-table:: Candidate (kind ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:58
     - reserved, zero
   * - 57:50
     - weight or quality, not used here
   * - 49:40
     - z0, signed, not used here
   * - 39:37
     - particle id: 0 charged hadron, 1 electron, 2 muon, 3 photon, 4 neutral
       hadron, 5 to 7 reserved
   * - 36:27
     - phi, 2 pi / 1024
   * - 26:16
     - eta, signed, 1/256
   * - 15:0
     - pt, 0.25 GeV, ``0xFFFF`` saturated

.. list-table:: Trailer (kind ``11``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:39
     - reserved, zero
   * - 38:32
     - candidate count
   * - 31:0
     - CRC-32

Kind ``00`` is invalid. A word is *well formed* when its kind is not ``00``,
its reserved bits are zero, a candidate's particle id is 0 to 4, and
``TLAST`` is 1 exactly when the kind is trailer. Every other word is
*malformed*.

The CRC is the CRC-32 of zlib (reflected polynomial ``0xEDB88320``, initial
value and final XOR ``0xFFFFFFFF``) over the eight-byte little-endian image
(``TDATA[7:0]`` first) of the header and of every word transferred after it in
the event, up to but not including the trailer. Malformed words inside an
event are part of the CRC. Cycles with ``TVALID`` low are not.

The upstream sends one event per 72-cycle slot, and every word of an event
lies inside its own slot. We call a stream *slotted* when no slot holds two
well-formed headers and the header and trailer of every complete event lie in
one slot. Slot boundaries are
not signalled, and idle cycles can fall anywhere in a slot, so two headers can
be as close as two edges. The finder is exact for every slotted stream, and
its behaviour for any other stream is also given below.

Framing
-------

Outside an event the finder looks only for a well-formed header. Every other
word transferred there is a *stray* word. It is dropped and counted.

A well-formed header opens an event. Inside an event a word is handled as
follows.

* A well-formed candidate is counted as received and goes to the sorter. The
  timeout bounds the count at 71. The 65th received candidate gives the event the
  over-length flag and count, once per event.
* A well-formed trailer closes the event as *complete*. The length flag is
  set when the trailer's count differs from the received count. The CRC flag
  is set when the trailer's CRC differs from the computed one.
* A well-formed header closes the open event as *incomplete* with the
  missing-trailer count, and opens its own event at the same edge.
* A malformed word is stray. It is dropped, counted and kept in the CRC. The
  event stays open.

An event still open at age 72 is closed as incomplete with the
missing-trailer count at that edge, unless a well-formed trailer or header is
sampled at that edge, which has priority. Any other word sampled at that edge
is handled as outside an event, so it is stray.

Only a complete event is searched and makes records. An incomplete event is
dropped whole and makes no record on either stream. Its faults are counted.
The faults found at a trailer (length, CRC) and over-length do not stop the
search, and they are flagged on the event's tau END word.

Sorter, hand-off and overrun
----------------------------

The sorter collects the open event into 64 cells ordered by the key
{valid, pt}, highest first. A candidate transferred at edge t reaches the
sorter at edge t + 2, and so does the close of an event by a word (or by the
timeout) at edge t. We write c for the edge at which a close reaches the
sorter.

* A new candidate ranks below every cell with an equal or higher key, so
  equal pt keeps the order of arrival, and any candidate (pt 0 too) ranks
  above an empty cell.
* With 64 cells full, a new candidate whose key is not above the lowest cell
  is dropped, and any other pushes the lowest cell out. The sorter therefore
  keeps the 64 highest keys, earlier arrivals first among equals.

The search is *free* at edge e when no hand-off took place at edges e - 65 to
e - 1, so a search occupies 66 edges (``LATENCY`` bits 23:16). A *hand-off*
copies the 64 cells into the process buffer and the search registers into a
register copy, and empties the sorter, all at one edge.

At every edge e the sorter takes these steps in order. A candidate and a
close never reach it at the same edge.

1. If the sorter holds an event and the search is free at e, the held event
   is handed off at e. When its age at e is above 74 (the start limit), it is
   instead an overrun: it is not searched, and the sorter is emptied at e
   without a hand-off.
2. A candidate that reaches the sorter while it still holds an event is
   dropped, and its event is *blocked* until that event closes. Any other
   candidate is inserted, unless its event is blocked.
3. An incomplete close empties the sorter, unless it holds an event.
4. A complete close takes a results-queue entry (below) and then:

   * a blocked event is an *overrun*, and the sorter is left as it is;
   * else, if the sorter still holds an event, the closing event is an
     overrun;
   * else, if the search is free at e and step 1 made no hand-off, the event
     is handed off at e;
   * else the sorter *holds* it.

A held event never shares the sorter with candidates of a later event,
because those are dropped while it is held. An event handed off or emptied in
step 1 frees the sorter for a candidate or a close at the same edge.

An overrun event makes both records, with no jets and no taus, and its tau
END word carries the overrun flag beside its other flags. It is counted once
as an overrun.

Results queue
~~~~~~~~~~~~~

The results queue has four entries. Every complete event takes one at its
close edge c, in close order, and holds it until the last word of the longer
of its two records is transferred at edge r. The entry is free for a close
at edge r and later. A complete event that finds all four entries taken at c
is dropped whole: it is not searched, makes no record and is counted once as
an overrun, and the sorter is emptied unless it holds an event. Its close
takes none of the steps in the list above, but step 1 still applies at that
edge.

Slotted streams
~~~~~~~~~~~~~~~

For a slotted stream the finder never drops a complete event, never blocks
one or holds one past the start limit, and the queue is never full. Let event k lie in slot
[s_k, s_k + 71], so s_(k+1) >= s_k + 72.

* Hand-off. A complete event k is handed off at h_k = max(c_k, h_(k-1) + 66),
  where c_k <= s_k + 73 because its trailer is at most s_k + 71. If
  h_(k-1) <= s_(k-1) + 73, then h_(k-1) + 66 <= s_k + 67, so h_k <= s_k + 73
  by induction. The age of k at its hand-off is therefore at most 73, under
  the start limit.
* No blocking. The sorter is empty again from h_k, and the first candidate of
  the next event reaches it at s_(k+1) + 3 or later, which is after
  s_k + 73. The next close is at s_(k+1) + 3 or later as well, so it never
  meets a held event.
* Queue depth. An entry taken at c_k is given back at
  r_k <= t_h,k + 150 + n_k + 1, where n_k is the event's candidate count,
  because a record is at most two words longer than the number of candidates.
  With t_h,k + n_k + 1 <= s_k + 71 this gives r_k <= s_k + 221. The close of
  event k + 4 is at s_k + 291 or later, so at most three older entries are
  taken at any close, and four entries suffice.

Search
------

The search works on the process buffer and its register copy, so an event is
never searched or written with two register values. A register write that
takes effect at the hand-off edge reaches the next hand-off, not this one.
The jet search and the tau search are independent of each other.

Distance
~~~~~~~~

The distance of a candidate from a seed is computed in (1/256)^2 eta units.

* deta = eta_cand - eta_seed, a = min(abs(deta), 256).
* dphi = ((phi_cand - phi_seed) mod 1024), taken as a signed 10-bit value in
  -512 to 511, m = abs(dphi).
* The phi difference is scaled to eta units by 25/16, the nearest ratio to
  pi/2 that three shifted terms give (16m + 8m + m), rounded half up:
  b = min((25 m + 8) >> 4, 256).
* dR2 = min(a^2 + b^2, 131071).

A candidate is *inside* a radius register R when dR2 < R, so a candidate
exactly on the boundary is outside. A magnitude of 256 on either axis gives
dR2 >= 65536, which is outside every radius register. The seed's own
membership never depends on dR2.

Against the exact rule, with pi/2 in place of 25/16 and no rounding or
saturation, the fixed rule can decide differently only for a candidate whose
exact distance d = sqrt(deta^2 + (pi/2 dphi)^2) lies within
0.5 + 0.0084 m units of 1/256 of sqrt(R). The bound is at most 1.9 units,
because a larger m makes b saturate, and then both rules place the candidate
outside.

Jets
~~~~

Cells are taken in key order, and only valid cells (those holding a
candidate) take part. Up to ``JET_LIMIT`` jets are found, one per iteration:

1. The seed is the first valid candidate that is not yet clustered and has
   pt >= ``JET_SEED_PT``. Without one, the search ends.
2. The members are the seed and every valid candidate that is not yet
   clustered and is inside ``JET_RADIUS2`` of the seed.
3. The members become clustered.

A jet has pt = min(S, 0xFFFF), where S is the sum of its members' pt, the
saturation bit set when S >= 0xFFFF (a saturated member always sets it), the
member count (1 to 64), and the eta and phi of its seed.

Taus
~~~~

Up to ``TAU_LIMIT`` taus are found, one per iteration, independently of the
jets:

1. The seed is the first valid candidate that is not yet in a tau, is a
   charged hadron or an electron, and has pt >= ``TAU_SEED_PT``. Without one,
   the search ends.
2. The signal members are the seed and every valid candidate that is not yet
   in a tau and is inside ``TAU_SIGNAL_RADIUS2`` of the seed.
3. The isolation members are the valid candidates inside
   ``TAU_ISOLATION_RADIUS2`` of the seed that are not signal members of this
   tau. They may already be in an earlier tau.
4. The signal members are now in a tau.

A tau has pt = min(S, 0xFFFF) over its signal members, isolation =
min(I, 0xFFFF) over its isolation members, the saturation bit set when
S >= 0xFFFF or I >= 0xFFFF, the charged count (signal members with particle
id 0, 1 or 2) and the neutral count (id 3 or 4), each saturating at 15, and
the eta and phi of its seed.

Output records
--------------

Both records of an event whose header was transferred at edge t_h start at
edge t_h + 150 (``LATENCY`` bits 7:0 and 15:8) and send one word per edge
without a gap. ``TUSER`` carries the event's BX id on every word. Only the
jets and taus that were found are sent.

.. list-table:: Jet record
   :header-rows: 1

   * - Edge
     - Word
   * - t_h + 150
     - header: the input header's BX id, event number, rho and vertex count,
       reserved bits zero
   * - t_h + 151 + j
     - jet j, for j = 0 to n_jets - 1 in seed order
   * - t_h + 151 + n_jets
     - trailer with ``TLAST``: count = n_jets, CRC-32 of the record's header
       and jet words computed as the input CRC, reserved bits zero

.. list-table:: Jet word (kind ``01``, the engine's jet format)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:53
     - zero
   * - 52
     - saturation bit
   * - 51:45
     - member count
   * - 44:37
     - area, the ``JET_AREA`` of the register copy
   * - 36:27
     - seed phi
   * - 26:16
     - seed eta
   * - 15:0
     - pt

The jet record is always well formed with a correct CRC of its own words, so
a fault upstream never reaches the calibration engine as a fault of its link.

.. list-table:: Tau record
   :header-rows: 1

   * - Edge
     - Word
   * - t_h + 150 + i
     - tau i, for i = 0 to n_taus - 1 in seed order
   * - t_h + 150 + n_taus
     - END word with ``TLAST``

.. list-table:: Tau word (kind ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61
     - saturation bit
   * - 60:57
     - neutral count
   * - 56:53
     - charged count
   * - 52:37
     - isolation pt
   * - 36:27
     - seed phi
   * - 26:16
     - seed eta
   * - 15:0
     - pt

.. list-table:: Tau END word (kind ``11``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61
     - overrun flag
   * - 60
     - CRC flag
   * - 59
     - length flag
   * - 58
     - over-length flag
   * - 57:46
     - BX id
   * - 45:22
     - event number
   * - 21:15
     - received candidate count
   * - 14:10
     - n_jets
   * - 9:6
     - n_taus
   * - 5:0
     - zero

A jet record is n_jets + 2 words and a tau record n_taus + 1, so neither is
longer than its event's input words from header to trailer. The next event's
header comes after that trailer, so records never overlap on either stream,
whatever the input.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Unused bits
read zero and ignore writes. There are no modes and no tables, so every
register can be written at any time.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x434F4E45
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Interface version
   * - 0x008
     - LATENCY
     - RO
     - 0x00429696
     - Bits 7:0 jet record latency (150), 15:8 tau record latency (150),
       23:16 search occupancy (66)
   * - 0x00C
     - COUNTER_CLEAR
     - WO
     - reads 0
     - Writing 1 to bit k clears counter k
   * - 0x010
     - JET_RADIUS2
     - RW
     - 10486
     - Bits 15:0, jet radius squared in (1/256)^2 (0.4)
   * - 0x014
     - JET_SEED_PT
     - RW
     - 8
     - Bits 15:0, jet seed threshold (2 GeV)
   * - 0x018
     - JET_LIMIT
     - RW
     - 16
     - Bits 4:0, most jets per event, 1 to 16
   * - 0x01C
     - JET_AREA
     - RW
     - 32
     - Bits 7:0, area of every jet in 1/64 units (a 0.4 cone)
   * - 0x020
     - TAU_SEED_PT
     - RW
     - 8
     - Bits 15:0, tau seed threshold (2 GeV)
   * - 0x024
     - TAU_SIGNAL_RADIUS2
     - RW
     - 656
     - Bits 15:0 (0.1)
   * - 0x028
     - TAU_ISOLATION_RADIUS2
     - RW
     - 10486
     - Bits 15:0 (0.4)
   * - 0x02C
     - TAU_LIMIT
     - RW
     - 8
     - Bits 3:0, most taus per event, 1 to 8
   * - 0x040 + 4k
     - COUNTER k
     - RO
     - 0
     - 32-bit saturating counters, k = 0 to 5

Every 16-bit and 8-bit field takes any value. A radius of 0 leaves only the
seed in its cone, and 0xFFFF takes every candidate with dR2 <= 65534. A seed
threshold of 0 lets any candidate seed a jet, and any charged hadron or
electron seed a tau. ``JET_LIMIT`` and ``TAU_LIMIT`` are the exception to the
rule on unused bits: the whole 32-bit value written must be 1 to 16 (1 to 8
for ``TAU_LIMIT``).

.. list-table:: Counters
   :header-rows: 1

   * - k
     - Counts
   * - 0
     - stray words
   * - 1
     - missing trailers (incomplete events)
   * - 2
     - over-length events
   * - 3
     - length mismatches
   * - 4
     - CRC mismatches
   * - 5
     - overrun events, including those dropped for a full results queue

A fault caused by a word transferred at edge t, or by the timeout at edge t,
is added to its counter at edge t + 3. An overrun found at a close is added
at t + 3, where t is the edge of the trailer. An overrun found at a held
event's hand-off edge h is added at h + 1. Increments that meet at one edge
are all added. A clear that takes effect at the same edge as an increment
leaves the counter at the increment. A counter at 0xFFFFFFFF stays there.
An increment not yet added when reset is asserted is lost.

APB4 behaviour
--------------

Every transfer takes one wait state: ``PREADY`` is low in the first cycle of
the access phase and high in the second. A write takes effect at the edge at
which ``PENABLE`` is first sampled high, and a read returns the state as it
stood just before that edge. ``PRDATA`` is zero on a write, and on any
transfer that ends with ``PSLVERR``.

A transfer ends with ``PSLVERR`` and has no effect when:

* the address is unmapped, or ``PADDR[1:0]`` is not zero;
* it writes a read-only register;
* it is a write with ``PSTRB`` other than ``1111``;
* it writes ``JET_LIMIT`` or ``TAU_LIMIT`` with a value outside its range, and
  the register is then unchanged.

``PSTRB`` is ignored on reads and ``PPROT`` is ignored. While ``rst_ni`` is
low ``PREADY`` is low and no transfer completes. A transfer whose setup phase
is sampled while ``rst_ni`` is low is never answered, so the master must be
reset with the block. A transfer whose setup phase is in the first cycle after
release is handled normally.

Reset
-----

Reset clears every control state: the framer's event, the sorter, the
search, the results queue, the record writers, the counters and the
registers. While ``rst_ni`` is low both output ``TVALID`` are low, input words
are ignored and ``PREADY`` is low. Both outputs stay quiet in the first cycle
after release. That cycle is a working cycle for the input and the APB port,
so a header sampled at the first edge after release opens an event.

Events and records in flight when reset is asserted are lost. A record that
had started stops without its last word, so a consumer must be reset with the
block or drop a partial record when it sees the block's reset. A reset that
falls inside an input event leaves the finder waiting for a header, so the
rest of that event is counted as stray words.
