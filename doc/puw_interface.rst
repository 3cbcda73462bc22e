Pile-up weighting unit interface specification
==============================================

The pile-up weighting unit takes the particle-flow candidates of one event
per 72-cycle slot, finds the event's primary vertex from the charged
candidates, keeps the charged candidates that come from that vertex and drops
the others, and gives every neutral candidate a weight from the activity of
primary-vertex particles around it. Its output is the same candidate stream
with pile-up removed and pt weighted, so it can feed the cone finder. Every
word that is forwarded leaves a fixed number of cycles after it entered. A
second output carries one vertex record per event. Radii, slopes and cuts sit
behind an APB4 port.

This document is the contract for the RTL, the reference model and the tests.
What is seen at the ports and registers is specified here. Where it and any
other document disagree, this one decides.

Conventions
-----------

We number rising edges of ``clk_i``. A signal is *sampled at edge e* when its
value just before edge e is taken by the logic. A transfer on a stream happens
at the edge at which ``TVALID`` is sampled high. For an event, t_h is the edge
at which its header is transferred, and its *age* at edge e is e - t_h. The
word transferred at edge t_h + j is at *position* j of the event.

Bit ranges are written high to low. Signed fields are two's complement.
``min``, ``max`` and ``abs`` have their usual meaning on integers, ``>>`` is
a shift towards minus infinity, and ``lo(v)`` is the position of the leading
one of a positive integer v (``lo(1) = 0``).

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
   * - ``m_axis_cand_tvalid_o``
     - out
     - 1
     - Output word valid
   * - ``m_axis_cand_tdata_o``
     - out
     - 64
     - Output word
   * - ``m_axis_cand_tuser_o``
     - out
     - 12
     - BX id of the word's event
   * - ``m_axis_cand_tlast_o``
     - out
     - 1
     - Set on the output trailer
   * - ``m_axis_vtx_tvalid_o``
     - out
     - 1
     - Vertex record valid
   * - ``m_axis_vtx_tdata_o``
     - out
     - 96
     - Vertex record
   * - ``m_axis_vtx_tuser_o``
     - out
     - 12
     - BX id of the record's event
   * - ``m_axis_vtx_tlast_o``
     - out
     - 1
     - Set on every record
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

None of the streams has ``TREADY``. The unit never stalls its source, and its
sinks must take every word. When ``TVALID`` is low the other signals of that
stream are don't-care. The top level is ``rjec_puw_top``, which has no build
parameters.

Input stream
------------

The input is the cone finder's candidate stream. Bits 63:62 of a word give
its kind. Header and trailer are the calibration engine's words, and the
trailer's count field counts candidates.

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

.. list-table:: Candidate (kind ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:58
     - reserved, zero
   * - 57:50
     - weight or quality, ignored on input
   * - 49:40
     - z0, signed, 0.05 cm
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
*malformed*. Particle ids 0, 1 and 2 are *charged*, 3 and 4 *neutral*.

The CRC is the CRC-32 of zlib (reflected polynomial ``0xEDB88320``, initial
value and final XOR ``0xFFFFFFFF``) over the eight-byte little-endian image
(``TDATA[7:0]`` first) of the header and of every word transferred after it in
the event, up to but not including the trailer. Malformed words inside an
event are part of the CRC. Cycles with ``TVALID`` low are not.

Framing
-------

Framing is the cone finder's. Outside an event only a well-formed header
counts. Every other word transferred there is a *stray* word, which is
dropped and counted.

A well-formed header opens an event. Inside an event a word is handled as
follows.

* A well-formed candidate is *received*. The first 64 received candidates of
  an event are its *used* candidates. The 65th gives the event the
  over-length flag and count, once per event, and it and later candidates are
  not used.
* A well-formed trailer closes the event as *complete*. The length flag is
  set when the trailer's count differs from the number of received
  candidates. The CRC flag is set when the trailer's CRC differs from the
  computed one.
* A well-formed header closes the open event as *incomplete* with the
  missing-trailer count, and opens its own event at the same edge.
* A malformed word is stray. It is dropped, counted and kept in the CRC. The
  event stays open.

An event still open at age 72 is closed as incomplete with the
missing-trailer count at that edge, unless a well-formed trailer or header is
sampled at that edge, which has priority. Any other word sampled at that edge
is handled as outside an event, so it is stray. A complete event therefore
lies at positions 0 to at most 72, and its used candidates at positions 1 to
at most 71.

Only a complete event makes output. An incomplete event makes no word on
either output. Its faults are counted.

Schedule
--------

The unit handles every word at a fixed offset from the edge at which it was
transferred, so events never compete for a unit, whatever the spacing of the
input. There is no hold, no overrun and no queue.

.. list-table::
   :header-rows: 1

   * - Figure
     - Edges
     - Meaning
   * - L
     - 112
     - A forwarded word transferred at edge t leaves at edge t + L
   * - D
     - 84
     - The decision edge of an event is d = t_h + D
   * - V
     - at most 10
     - The vertex of a complete event whose trailer is transferred at edge c
       is in a register updated at edge c + V

At the decision edge d of an event, everything about it is known: whether it
is complete, its vertex and its flags, and which positions hold its used
candidates. Because c <= t_h + 72, the vertex is registered by
t_h + 82 = d - 2. The association compare of every used charged candidate
takes that vertex and the window as it stood just before d, and its result
is registered at d, together with the copy of the registers that weight the
event (see Registers).

A complete event whose header is transferred at edge t_h and trailer at edge
c leaves as follows. Nothing else leaves on either output.

.. list-table::
   :header-rows: 1

   * - Edge
     - ``m_axis_cand``
     - ``m_axis_vtx``
   * - t_h + L
     - the header, unchanged
     -
   * - t + L
     - each kept candidate transferred at edge t (below)
     -
   * - c + L
     - the output trailer with ``TLAST``
     - the vertex record

Every other cycle is idle on both outputs: cycles of stray and malformed
words, of dropped candidates, of candidates past the 64th, of every word of
an incomplete event, and of idle input cycles. Output events therefore never
overlap, and an output event is never longer than its input event.

Nothing can overflow for any input stream. The stores are the word delay line
(one entry per edge, D deep), the vertex search (one close per edge, fixed
depth), the histogram (cleared at every header and close) and the lane set.
There is no queue of results. The vertex of an event is written into its
trailer's entry of the delay line at the edge it is found, and the decision
reads it there. Up to 37 vertices can be waiting at once (events of a header
and a trailer on back-to-back edges), one in each of their trailers' entries,
so the line itself bounds them. From the decision edge on, the event's flags
and vertex travel with its trailer to the output writer, and its BX id and
event number with its header, so a later decision never overwrites them.
The lanes of event k are loaded at d_k and read by the event's candidates.
The next event's header comes at least one edge after event k's trailer,
which comes at least one edge after its last candidate, so the next lane load
is at least two edges after event k's last candidate reaches the pass. Every
read of the lanes and of the register copy by a candidate ends within those
two edges.

Invariant: exactly one output event and one vertex record per complete input
event, in order, every forwarded word at latency L, and no output word of an
incomplete event.

Vertex
------

The vertex histogram has 64 bins of 16 z0 units (0.8 cm). A used charged
candidate with z0 = z adds min(pt, 1023) to bin (z + 512) >> 4. With 64 used
candidates a bin holds at most 64 x 1023 = 65,472, so the 16-bit bins never
overflow. The histogram holds only the open event. It is cleared at every
header and every close.

At a complete close the histogram is searched:

* The window sum of bin i is W_i = H_(i-1) + H_i + H_(i+1), where a bin
  outside 0 to 63 counts as zero. Because every candidate is in one bin,
  W_i <= 65,472.
* The vertex bin is the i with the largest W_i. Among bins with equal W_i
  the one with the largest H_i is taken, and among those the lowest i. The
  second key keeps a lone peak in its own bin, because its two neighbours
  have the same window sum and the lowest of the three would be one bin
  low.
* When every bin is zero the event has *no vertex*.
* The vertex z is z_v = 16 i - 504 in z0 units. Bin i holds z0 from
  16 i - 512 to 16 i - 497, so z_v is its centre rounded up.

A used charged candidate of the event is *associated* when the event has a
vertex and abs(z0 - z_v) <= ``VERTEX_WINDOW``. Candidates past the 64th are
never associated and never neighbours. A candidate exactly on the window's
edge is associated.

Weighting
---------

Every used candidate of a complete event is handled as follows. A candidate
that is kept is forwarded. A dropped one leaves an idle cycle.

* An associated charged candidate is kept unchanged, with the weight field
  set to 128.
* Any other charged candidate is dropped as pile-up.
* A neutral candidate is weighted as below and kept when its weighted pt is
  at least the ``CUT`` of its region.

Regions and neighbours
~~~~~~~~~~~~~~~~~~~~~~

A neutral candidate is *central* when abs(eta) < ``REGION_EDGE``, else
*forward* (eta = -1024 has abs(eta) = 1024). A neutral on the edge is forward.
Each region has its own registers ``A0``, ``A``, ``P0``, ``B`` and ``CUT``.

The *neighbours* of a central neutral are the associated (so used) charged
candidates of its event. The neighbours of a forward neutral are all used candidates of
its event other than itself, charged or neutral, associated or not, because
there is no tracking there.

Distance
~~~~~~~~

The distance is the cone finder's rule, in (1/256)^2 eta units:

* deta = eta_j - eta, a = min(abs(deta), 256);
* dphi = ((phi_j - phi) mod 1024) taken as a signed value in -512 to 511,
  m = abs(dphi), b = min((25 m + 8) >> 4, 256);
* dR2 = min(a^2 + b^2, 131071).

A neighbour j is in the *annulus* when ``RMIN2`` <= dR2 < ``R02``. A
neighbour exactly on the inner radius is inside, one on the outer radius is
outside.

Inverse distance
~~~~~~~~~~~~~~~~

g approximates 8 / Delta R, with Delta R in units of eta, from a constant
table of 137 entries indexed by a coarse logarithm of dR2:

* index 0 is dR2 = 0, with g = 255;
* for dR2 >= 1, p = lo(dR2) (0 to 16) and f is the three bits below the
  leading one (zero-filled on the right when p < 3), and the index is
  1 + 8 p + f.

For p >= 3 the entry holds g = min(255, round(2048 / sqrt(D))) with
D = 2^p (1 + (f + 0.5) / 8), the middle of the cell. For p < 3 a cell holds
at most one dR2 value, and D is that value. The cells of p < 3 that no dR2
reaches hold 255. ``round`` is to nearest with
halves up. Every g with dR2 below 64 is 255, g is 248 at dR2 = 64, and g is 6
at the largest dR2.

Activity
~~~~~~~~

The activity sum of a neutral is S = sum over its neighbours j in the annulus
of pt_j x g_j, with pt_j the 16-bit pt (``0xFFFF`` counts as 65,535). Each
term is at most 65,535 x 255, and even 71 terms (one per lane, where at most
63 can be neighbours) stay below 2^31, so S has 31 bits and never
saturates.

alpha is log2(S) as unsigned with six fraction bits (UQ5.6):

* S = 0 gives alpha = 0. This holds for an empty annulus and for neighbours
  that all have pt 0.
* Else p = lo(S) (0 to 30), m is the six bits below the leading one
  (zero-filled on the right when p < 6), and alpha = 64 p + M[m] with
  M[m] = round(64 log2(1 + m / 64)), a constant table of 64 entries
  (M[0] = 0, M[63] = 63).

alpha is at most 1,983.

Weight
~~~~~~

With the registers of the neutral's region:

* T = (alpha - A0) x A + 4 (pt - P0) x B, a signed integer in units of
  2^-14. ``A0`` is UQ5.6, ``A`` signed Q7.8, ``B`` signed Q3.12 per pt count,
  and pt and ``P0`` are in pt counts. abs(T) stays below 8.7 x 10^9, so T
  needs 35 bits with its sign and is never wrapped or saturated.
* x = (T + 256) >> 9, in units of 1/32 (round half up), clamped to -256 to
  255 (x from -8 to 7.97).
* The weight is w = Σ[x + 256] from a constant table of 512 entries,
  Σ[i] = round(128 / (1 + exp(-(i - 256) / 32))) with halves up. w is 0 to
  128, 128 standing for 1.0. Σ[0] = 0 and Σ[511] = 128.
* The weighted pt is q = round_even(pt x w / 128): with P = pt x w,
  q = P >> 7, plus 1 when the low seven bits of P are above 64, or equal to
  64 with q odd. q is never above pt.

A kept neutral leaves with bits 15:0 set to q, or to ``0xFFFF`` when its input
pt was ``0xFFFF``, and bits 57:50 set to w. Every other bit is the input
word's. Note that a saturated neutral is kept or dropped on q like any other.

Accuracy
~~~~~~~~

The float64 model runs the same algorithm in real numbers: Delta R from
deta and (pi / 2) dphi in 1/256 units with no rounding or saturation, the
annulus on Delta R against sqrt(``RMIN2``) / 256 and sqrt(``R02``) / 256,
g = min(255, 8 / Delta R) (255 at Delta R = 0), S as above, alpha = log2(S)
(0 for S = 0), x = (A / 256)(alpha - A0 / 64) + (B / 4096)(pt - P0) clamped to
-8 to 8, and w = 128 / (1 + exp(-x)). Its vertex and associations are the
fixed-point ones, because the histogram is integer.

For a neutral whose neighbours in the annulus are the same in both models,
abs(w - w_float) <= 1 + 8 abs(A / 256). The terms are:

* g from the fixed distance and the table against g from the exact distance,
  a ratio within 2^0.073 for every dR2 below 5,898 (the reset ``R02``) and
  within 2^0.101 for every dR2 below 65,536, found by going through every
  pair of a (0 to 256) and m (0 to 512); the sum S is a sum of positive terms,
  so it is off by the same ratio at most;
* the mantissa table, at most 0.029 in alpha;

so alpha is off by at most 0.13, x by at most 0.13 abs(A / 256) + 1/64, and
the sigmoid, whose slope is at most 32 per unit of x, adds its own rounding of
0.5. That gives 1 + 4.2 abs(A / 256), and the bound keeps the rest as
margin.

A neighbour can be in the annulus of one model and not the other only when
its exact distance lies within 0.5 + 0.0084 m units of 1/256 of either radius
(the cone finder's distance bound). Such neutrals are reported apart, each
with the neighbours that differ. The target is that 99.9% of neutrals are
within the weight bound, or have a differing neighbour set in which every
differing neighbour lies inside that distance band.

Output stream
-------------

The output has the input's format. ``TUSER`` carries the event's BX id on
every word. An output event is the header, the kept candidates in input order
and a trailer:

.. list-table:: Output trailer (kind ``11``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:39
     - zero
   * - 38:32
     - number of kept candidates
   * - 31:0
     - CRC-32 of the output event's header and kept candidates, computed as
       the input CRC, inverted bit by bit when the input event had the length
       or the CRC flag

An input length or CRC fault therefore stays visible downstream as a CRC
fault of the output event. An over-length event leaves with a correct CRC,
since its output holds at most 64 candidates.

Vertex record
-------------

.. list-table:: Vertex record (``m_axis_vtx``, 96 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 95:84
     - BX id
   * - 83:60
     - event number
   * - 59:50
     - vertex z, signed, 0.05 cm (0 when there is no vertex)
   * - 49:44
     - vertex bin (0 when there is no vertex)
   * - 43:28
     - window sum of the vertex bin, in pt counts capped at 1023 each
   * - 27:21
     - associated charged candidates
   * - 20:14
     - dropped charged candidates
   * - 13:7
     - kept neutral candidates
   * - 6:4
     - zero
   * - 3
     - no vertex
   * - 2
     - over-length flag
   * - 1
     - length flag
   * - 0
     - CRC flag

The counts are over used candidates. The sum of the associated and the kept
neutral counts is the count field of the output trailer.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Unused bits
read zero and ignore writes. There are no modes and no tables, so every
register can be written at any time, and every value of a field is legal.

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
     - 0x50555720
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Interface version
   * - 0x008
     - LATENCY
     - RO
     - 0x00005470
     - Bits 7:0 L (112), 15:8 D (84)
   * - 0x00C
     - COUNTER_CLEAR
     - WO
     - reads 0
     - Writing 1 to bit k clears counter k
   * - 0x010
     - VERTEX_WINDOW
     - RW
     - 20
     - Bits 9:0, association window in z0 units (1.0 cm)
   * - 0x014
     - RMIN2
     - RW
     - 7
     - Bits 15:0, inner radius squared in (1/256)^2 (0.01)
   * - 0x018
     - R02
     - RW
     - 5898
     - Bits 15:0, outer radius squared (0.3)
   * - 0x01C
     - REGION_EDGE
     - RW
     - 614
     - Bits 10:0, central region edge in abs(eta), 1/256 (2.4)
   * - 0x020
     - CENTRAL_A0
     - RW
     - 640
     - Bits 10:0, UQ5.6 (10.0)
   * - 0x024
     - CENTRAL_A
     - RW
     - 512
     - Bits 15:0, signed Q7.8 (2.0)
   * - 0x028
     - CENTRAL_P0
     - RW
     - 8
     - Bits 15:0, pt counts (2 GeV)
   * - 0x02C
     - CENTRAL_B
     - RW
     - 256
     - Bits 15:0, signed Q3.12 per pt count (0.25 per GeV)
   * - 0x030
     - CENTRAL_CUT
     - RW
     - 4
     - Bits 15:0, pt counts (1 GeV)
   * - 0x040
     - FORWARD_A0
     - RW
     - 768
     - Bits 10:0 (12.0)
   * - 0x044
     - FORWARD_A
     - RW
     - 384
     - Bits 15:0 (1.5)
   * - 0x048
     - FORWARD_P0
     - RW
     - 8
     - Bits 15:0 (2 GeV)
   * - 0x04C
     - FORWARD_B
     - RW
     - 256
     - Bits 15:0 (0.25 per GeV)
   * - 0x050
     - FORWARD_CUT
     - RW
     - 8
     - Bits 15:0 (2 GeV)
   * - 0x080 + 4k
     - COUNTER k
     - RO
     - 0
     - 32-bit saturating counters, k = 0 to 4

The signed fields ``A`` and ``B`` read back as written (bits 31:16 zero).

Every register from ``VERTEX_WINDOW`` to ``FORWARD_CUT`` is copied for an
event at its decision edge d, as it stood just before d, and the event's
association and weighting use only that copy. A write that takes effect at
edge d reaches the next event whose decision edge is after d, not this one.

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
* it is a write with ``PSTRB`` other than ``1111``.

``PSTRB`` is ignored on reads and ``PPROT`` is ignored. While ``rst_ni`` is
low ``PREADY`` is low and no transfer completes. A transfer whose setup phase
is sampled while ``rst_ni`` is low is never answered, and neither is one
whose access phase is cut by reset, so the master must be reset with the
block. A transfer whose setup phase is in the first cycle after
release is handled normally.

Reset
-----

Reset clears every control state: the framer's event, the tags of the delay
line, the histogram, the vertex search, the lane set's valid state, the pass
and the output writer, the counters and the registers. The data of the delay
line and of the lanes are not reset. While ``rst_ni`` is low both output
``TVALID`` are low, input words are ignored and ``PREADY`` is low. Both
outputs stay quiet in the first cycle after release. That cycle is a working
cycle for the input and the APB port, so a header sampled at the first edge
after release opens an event.

Reset acts at every edge at which ``rst_ni`` is sampled low. Words and
events in flight when reset is asserted are lost, and no output
word of an event whose header came before the reset leaves after it. An
output event that had started stops without its trailer, so a consumer must
be reset with the block or drop a partial event when it sees the block's
reset. A reset that falls inside an input event leaves the unit waiting for a
header, so the rest of that event is counted as stray words.
