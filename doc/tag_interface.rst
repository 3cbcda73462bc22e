Jet tagger interface specification
==================================

The jet tagger scores every jet of an event with a forest of 64 boosted
decision trees of depth four. For each jet it adds the leaf values of all
trees to a bias, compares the score with three working points and sends one
result word. Every word that produces output leaves a fixed number of cycles
after it entered: a header as itself, the last feature word of a jet as that
jet's result, and a trailer as a new trailer with its own count and CRC. Only
complete events leave, so every output packet is whole. The trees, the bias
and the working points are loaded over an APB4 port in configuration mode.

This document is the contract for the RTL, the reference model and the tests.
What is seen at the ports and registers is specified here. Where it and any
other document disagree, this one decides.

Conventions
-----------

We number rising edges of ``clk_i``. A signal is *sampled at edge e* when its
value just before edge e is taken by the logic. A transfer on a stream happens
at the edge at which ``TVALID`` is sampled high. For an event, t_h is the edge
at which its header is transferred, and its *age* at edge e is e - t_h.

Bit ranges are written high to low. Signed fields are two's complement, and
``floor`` rounds towards minus infinity.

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
   * - ``s_axis_jet_tvalid_i``
     - in
     - 1
     - Input word valid
   * - ``s_axis_jet_tdata_i``
     - in
     - 64
     - Input word
   * - ``s_axis_jet_tlast_i``
     - in
     - 1
     - Set on a trailer
   * - ``m_axis_tag_tvalid_o``
     - out
     - 1
     - Output word valid
   * - ``m_axis_tag_tdata_o``
     - out
     - 64
     - Output word
   * - ``m_axis_tag_tuser_o``
     - out
     - 12
     - BX id of the word's event
   * - ``m_axis_tag_tlast_o``
     - out
     - 1
     - Set on the output trailer
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 14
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

Neither stream has ``TREADY``. The tagger never stalls its source, and its
sink must take every word. When ``TVALID`` is low the other signals of that
stream are don't-care. The top level is ``rjec_tag_top``, which has no build
parameters.

Input stream
------------

Bits 63:62 of a word give its kind. Header and trailer are the calibration
engine's words.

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
     - rho, not used here
   * - 7:0
     - vertex count, not used here

.. list-table:: Feature word (kind ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:60
     - index i of the word within its jet, 0 to 3
   * - 59:45
     - feature 4i + 3, signed
   * - 44:30
     - feature 4i + 2, signed
   * - 29:15
     - feature 4i + 1, signed
   * - 14:0
     - feature 4i, signed

.. list-table:: Trailer (kind ``11``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:39
     - reserved, zero
   * - 38:32
     - number of feature words
   * - 31:0
     - CRC-32

Kind ``00`` is invalid. A word is *well formed* when its kind is not ``00``,
a header's or trailer's reserved bits are zero, and ``TLAST`` is 1 exactly
when the kind is trailer. Every bit of a feature word is a field, so a
feature word with ``TLAST`` low is always well formed. Every other word is
*malformed*.

The CRC is the CRC-32 of zlib (reflected polynomial ``0xEDB88320``, initial
value and final XOR ``0xFFFFFFFF``) over the eight-byte little-endian image
(``TDATA[7:0]`` first) of the header and of every word transferred after it in
the event, up to but not including the trailer. Malformed words inside an
event are part of the CRC. Cycles with ``TVALID`` low are not.

Framing
-------

Framing is the one of the other companion blocks. Outside an event only a
well-formed header counts. Every other word transferred there is a *stray*
word, which is dropped and counted.

A well-formed header opens an event. Inside an event a word is handled as
follows.

* A well-formed feature word is *received*. The first 64 received feature
  words of an event are its *used* words. The 65th gives the event the
  over-length flag and count, once per event, and it and later feature words
  are dropped.
* A well-formed trailer closes the event as *complete*. The length flag is
  set when the trailer's count differs from the number of received feature
  words, used or not. The CRC flag is set when the trailer's CRC differs from
  the computed one.
* A well-formed header closes the open event as *incomplete* with the
  missing-trailer count, and opens its own event at the same edge.
* A malformed word is stray. It is dropped, counted and kept in the CRC. The
  event stays open.

An event still open at age 72 is closed as incomplete with the
missing-trailer count at that edge, unless a well-formed trailer or header is
sampled at that edge, which has priority. Any other word sampled at that edge
is handled as outside an event, so it is stray. Every event therefore closes
at most 72 edges after its header.

Only a complete event makes output. An incomplete event makes no output word.
Its faults are counted.

Jets
----

The used feature words of an event form its jets. A jet is four used words
with indices 0, 1, 2 and 3 in that order. Idle cycles and stray words may
fall between them. Jets are built by this rule, applied to each used word in
order:

* The *expected* index is 0 after the header and after a complete jet, and
  the previous index + 1 inside a jet.
* A word with the expected index joins the jet. The word with index 3
  completes it.
* A word with another index *breaks* the jet. The event gets the broken-jet
  flag, and the words of the partial jet are dropped. When the breaking word
  has index 0, it starts a new jet itself. Any other index starts nothing,
  and every following used word is skipped until one with index 0 starts a
  new jet.
* A trailer that closes the event while a jet has one to three words, or
  while words are being skipped after a break, also sets the broken-jet flag.

The broken-jet count goes up once per event, at the first break or trailer
that sets the flag, for complete and incomplete events alike. A header or the
timeout that closes an event inside a jet drops that jet without the flag,
because the whole event is dropped.

Complete jets are numbered 0 to 15 in the order in which they complete. This
number is the jet's *ordinal*. Since an event has at most 64 used words, it
has at most 16 complete jets. Feature f of a jet (0 to 15) is feature f of
its word with index floor(f / 4).

Forest
------

The forest holds 64 trees. Each tree has 15 internal nodes, numbered 0 to 14
in heap order (node n has children 2n + 1 on the left and 2n + 2 on the
right), and 16 leaves, numbered 0 to 15.

* A node holds a feature index (0 to 15) and a threshold (15 bits signed).
* At a node the jet goes left when its feature is less than or equal to the
  threshold, and right otherwise. Both are compared as signed integers.
* The walk starts at node 0 and makes four decisions d0 (at the root) to d3,
  with d = 0 for left and 1 for right. After decisions d0 to d(l-1) it is at
  node 2^l - 1 + (d0 ... d(l-1)), read as a binary number with d0 as its most
  significant bit. The leaf is the four-bit number d0 d1 d2 d3.
* A leaf holds a value of 12 bits, signed.

The score of a jet is BIAS plus the leaf values that the jet reaches in the
64 trees, as an integer. BIAS is 18 bits signed and each leaf 12 bits signed,
so the score lies between BIAS - 131,072 and BIAS + 131,008, always inside
20 bits signed. It is never wrapped or saturated.

Working point k (0 to 2) passes when the score is greater than or equal to
``WP_k``, a 20-bit signed register.

A jet of a configuration-mode event is not scored (see Modes).

Loading a trained forest
~~~~~~~~~~~~~~~~~~~~~~~~

A forest trained in floating point on integer features maps onto the tables
as follows. The testbench's loader and both models follow these rules.

* A trained threshold t, such as 13.5, is loaded as floor(t). For every
  integer feature x, x <= floor(t) exactly when x <= t, so the decision is
  the same. Thresholds of a forest trained on features in -16,384 to 16,383
  lie between -16,383.5 and 16,382.5, so floor(t) always fits.
* A tree of depth below four is padded. Every node below one of its leaves
  gets the feature 0 and the threshold 16,383, so the walk always goes left
  there, and every leaf under it gets its value.
* With the trained leaf values v (learning rate included) and the trained
  initial score f0, a scale S is chosen so that every round(S v) lies in
  -2,048 to 2,047 and round(S f0) in -131,072 to 131,071. S is positive. The
  leaves are loaded as round(S v) and BIAS as round(S f0), where round goes
  to the nearest integer and halves go to the even one.
* A forest of fewer than 64 trees is filled with trees whose nodes hold the
  feature 0 and the threshold 16,383 and whose leaves are all 0.

Quantization bound
~~~~~~~~~~~~~~~~~~

Because both forests take the same path in every tree, the score differs
from S times the float score only by the 65 roundings, so

    abs(score - S x float score) <= 32.5.

A float working point w is loaded as ``WP`` = round(S w), clamped to the
20-bit range. Every score lies in -262,144 to 262,079, so the clamp changes
no decision. The fixed and the float decision of that working point are
then equal for every jet whose scaled float score S x float score lies more
than 33 away from ``WP``.

The bound holds for every jet, so a jet outside it is a fault, although the
accuracy target asks only for 99.9% of jets within it. No working-point
decision may differ for a jet more than 33 from its working point.

Schedule
--------

Every word that produces output leaves at a fixed offset from the edge at
which it was transferred, so events never compete for a unit, whatever the
spacing of the input. There is no hold, no overrun and no queue.

.. list-table::
   :header-rows: 1

   * - Figure
     - Edges
     - Meaning
   * - L
     - 104
     - A word transferred at edge t that produces output leaves at edge t + L
   * - E
     - 24
     - Its entry is written into the release line at edge t + E
   * - P
     - 76
     - The entry is read back P edges after its write

A complete event whose header is transferred at edge t_h and trailer at edge
c leaves as follows. Nothing else leaves.

.. list-table::
   :header-rows: 1

   * - Edge
     - ``m_axis_tag``
   * - t_h + L
     - the header, unchanged
   * - t + L
     - the result word of each complete jet whose word with index 3 was
       transferred at edge t, in a run-mode event
   * - c + L
     - the output trailer with ``TLAST``

Every other cycle is idle: cycles of stray and malformed words, of feature
words that do not complete a jet, of dropped and skipped words, of every word
of an incomplete event, and of idle input cycles. Output events therefore
never overlap, and an output event is never longer than its input event.

The release line is a memory of 128 entries. The entry of a word transferred
at edge t is written at edge t + E at address (t + E) mod 128, so at most one
entry is written per edge, and read back at edge t + E + P. Headers,
results and trailers are its only entries.

The fate of an event (complete or not, its mode and its flags) is known when
it closes, at most 72 edges after its header. It is written into a fate
array of 128 entries at the address of its own header's entry, at most
E + P - 72 - 1 = 27 edges after the close, and read together with the header
at t_h + E + P. The previous owner of the address, if it was a header at all, was
transferred 128 or more edges earlier and read back by t_h + E + P - 128,
before the close of any event whose header is at t_h. Headers on consecutive edges are legal (the
second closes the first as incomplete), so events can be one edge long. A
queue of fates in close order could overflow, and a table indexed by event
number would confuse two events with one number, but an array indexed by the
header's line address holds exactly one fate per header in flight and needs
no depth proof.

A fate can be written before its header enters the line, because an event
can close one edge after its header. An entry of the fate array therefore
counts as written from its fate write to its read with the header, and the
line write of the header does not touch it.

At the header's read the output writer takes the fate. A complete event
leaves whole. Every entry of an incomplete event, from its header up to the
next header, leaves an idle cycle.

Invariant: exactly one output packet per complete input event, in order,
every output word exactly L edges after its input word; no output word of an
incomplete event; one result word per complete jet of a complete run-mode
event.

Output stream
-------------

The output has the input's framing. ``TUSER`` carries the event's BX id on
every word. An output packet is the header, the result words in ordinal order
and a trailer.

.. list-table:: Result word (kind ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:57
     - zero
   * - 56:53
     - ordinal of the jet, 0 to 15
   * - 52:50
     - working-point bits, bit 50 + k set when working point k passes
   * - 49:30
     - score, 20 bits signed
   * - 29:15
     - feature 1 of the jet, unchanged
   * - 14:0
     - feature 0 of the jet, unchanged

.. list-table:: Output trailer (kind ``11``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:44
     - zero
   * - 43
     - configuration-mode event
   * - 42
     - broken-jet flag
   * - 41
     - CRC flag
   * - 40
     - length flag
   * - 39
     - over-length flag
   * - 38:32
     - number of result words
   * - 31:0
     - CRC-32 of the output packet's header and result words, computed as
       the input CRC, inverted bit by bit when the input event had the length
       or the CRC flag

An input length or CRC fault therefore stays visible downstream as a CRC
fault of the output packet.

Modes
-----

``CONTROL.MODE`` selects configuration mode (0) or run mode (1). Reset puts
the tagger in configuration mode with ``STATUS.CONFIG_ACTIVE`` set.

* An event is a *run-mode event* when ``MODE`` was 1 just before the edge at
  which its header was transferred, and keeps that mode to its close. Other
  events are *configuration-mode events*.
* Only the complete jets of run-mode events are scored. A complete
  configuration-mode event leaves its header and a trailer with count 0 and
  bit 43 set, and no result words. Framing, jets and their faults are the
  same in both modes.
* Writing ``MODE`` = 1 clears ``CONFIG_ACTIVE`` at the edge at which the
  write takes effect, also when ``CONFIG_ACTIVE`` would rise at that edge.
* After ``MODE`` = 0 takes effect, ``CONFIG_ACTIVE`` rises once no run-mode
  event is open and the last jet of every run-mode event has passed the
  working-point compare, its last read of a table, of ``BIAS`` or of a
  working point. A run-mode jet whose words are still arriving counts as in
  flight. ``CONFIG_ACTIVE`` rises no earlier than one edge after the later
  of the edge at which ``MODE`` = 0 took effect and the close of the last
  run-mode event (a run-mode event closed by the timeout closes at age 72),
  and at most 28 edges after it. The edge within that window is free, so
  software polls ``STATUS`` before it accesses a table, and an access inside
  the window may end either way.
* ``CONFIG_ACTIVE`` never rises while ``MODE`` is 1.

The tables, ``BIAS`` and the working points can be written and read only
while ``CONFIG_ACTIVE`` is set. Every other access to them ends with
``PSLVERR``. The forest reads them only for jets of run-mode events, so a
run-mode event is always scored with one set of values.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Unused bits
read zero and ignore writes.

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
     - 0x54414720
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Interface version
   * - 0x008
     - LATENCY
     - RO
     - 0x004C1868
     - Bits 7:0 L (104), 15:8 E (24), 23:16 P (76)
   * - 0x00C
     - COUNTER_CLEAR
     - WO
     - reads 0
     - Writing 1 to bit k clears counter k
   * - 0x010
     - CONTROL
     - RW
     - 0
     - Bit 0 MODE: 0 configuration, 1 run
   * - 0x014
     - STATUS
     - RO
     - 1
     - Bit 0 CONFIG_ACTIVE
   * - 0x018
     - BIAS
     - RW, configuration
     - 0
     - Bits 17:0, signed
   * - 0x01C + 4k
     - WP_k
     - RW, configuration
     - 0
     - Bits 19:0, signed, k = 0 to 2
   * - 0x080 + 4k
     - COUNTER k
     - RO
     - 0
     - 32-bit saturating counters, k = 0 to 5
   * - 0x1000 + 64 t + 4 n
     - NODE t.n
     - RW, configuration
     - undefined
     - Node n (0 to 14) of tree t (0 to 63): bits 14:0 threshold, signed,
       bits 19:16 feature index
   * - 0x2000 + 64 t + 4 j
     - LEAF t.j
     - RW, configuration
     - undefined
     - Leaf j (0 to 15) of tree t: bits 11:0 value, signed

Signed fields read back as written, with the unused bits above them zero.
Address 0x1000 + 64 t + 60 (node 15) is unmapped, and so is every address
from 0x3000 up and every address below 0x1000 not listed. "RW,
configuration" registers are accessible only while ``CONFIG_ACTIVE`` is set.

The tables are not reset and hold no defined value after reset. Software
must write every node and leaf before it writes ``MODE`` = 1. A table write
takes effect before the next transfer can read it.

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
     - events with a broken jet

A fault caused by a word transferred at edge t, or by the timeout at edge t,
is added to its counter at edge t + 3. Increments that meet at one edge are
all added. A clear that takes effect at the same edge as an increment leaves
the counter at the increment. A counter at 0xFFFFFFFF stays there. An
increment not yet added when reset is asserted is lost. There is no overrun
counter, because the schedule cannot be overrun.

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
* it reads or writes a table, ``BIAS`` or a working point while
  ``CONFIG_ACTIVE`` is clear, as it stood just before the access edge.

``PSTRB`` is ignored on reads and ``PPROT`` is ignored. While ``rst_ni`` is
low ``PREADY`` is low and no transfer completes. A transfer whose setup phase
is sampled while ``rst_ni`` is low is never answered, and neither is one
whose access phase is cut by reset, so the master must be reset with the
block. A transfer whose setup phase is in the first cycle after release is
handled normally.

Reset
-----

Reset clears every control state: the framer's event, the jet assembler, the
forest's valid bits, the kind tags of the release line, the fate array, the
output writer, the counters and the registers, and returns the tagger to
configuration mode with ``CONFIG_ACTIVE`` set. The data of the release line
and the tables are not reset. While ``rst_ni`` is low ``TVALID`` of the
output is low, input words are ignored and ``PREADY`` is low. The output
stays quiet in the first cycle after release. That cycle is a working cycle
for the input and the APB port, so a header sampled at the first edge after
release opens an event.

Reset acts at every edge at which ``rst_ni`` is sampled low. Words, jets and
events in flight when reset is asserted are lost, and no output word of an
event whose header came before the reset leaves after it. An output packet
that had started stops without its trailer, so a consumer must be reset with
the block or drop a partial packet when it sees the block's reset. A reset
that falls inside an input event leaves the tagger waiting for a header, so
the rest of that event is counted as stray words.
