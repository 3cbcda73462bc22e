Level-1 menu unit interface specification
=========================================

The menu unit turns each event's jets, taus and energy sums into one
Level-1 decision record. It compares every object with 16 object cuts as it
arrives, pairs it in one cycle with every earlier object of its event for 8
pair conditions, and compares the sums with 4 sum conditions. At the close of
the event 32 algorithms are formed from the 28 condition bits, prescaled and
combined by a final OR with a veto into the accept bit. Every well-formed
header transferred outside reset gets exactly one record, a fixed number of
cycles after it, whatever happens to its event. The unit also keeps a rate counter of every algorithm.

This document is the contract for the RTL, the reference model and the tests.
What is seen at the ports and registers is specified here. Where it and any
other document disagree, this one decides.

Conventions
-----------

We number rising edges of ``clk_i``. A signal is *sampled at edge e* when its
value just before edge e is taken by the logic. A transfer on a stream happens
at the edge at which ``TVALID`` is sampled high. For an event, h is the edge
at which its header is transferred and c the edge at which it closes (see
Framing). Its *age* at edge e is e - h.

Bit ranges are written high to low. Signed fields are two's complement.
``floor`` rounds towards minus infinity and ``>>`` is a floor division by a
power of two. pt is in units of 0.25 GeV, eta in 1/256 and phi in
2 pi / 1024.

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
   * - ``s_axis_obj_tvalid_i``
     - in
     - 1
     - Input word valid
   * - ``s_axis_obj_tdata_i``
     - in
     - 64
     - Input word
   * - ``s_axis_obj_tlast_i``
     - in
     - 1
     - Set on a trailer
   * - ``m_axis_dec_tvalid_o``
     - out
     - 1
     - Record valid
   * - ``m_axis_dec_tdata_o``
     - out
     - 128
     - Decision record
   * - ``m_axis_dec_tuser_o``
     - out
     - 12
     - BX id of the record's event
   * - ``m_axis_dec_tlast_o``
     - out
     - 1
     - Set with every record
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

Neither stream has ``TREADY``. The unit never stalls its source, and its sink
must take every record. When ``TVALID`` is low the other signals of that
stream are don't-care. The top level is ``rjec_menu_top``, which has no build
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

An object word (kind ``01``) carries its object type in bits 61:60: ``00``
jet, ``01`` tau, ``10`` sums, ``11`` reserved. A jet or a tau has the
calibration engine's jet word layout below the type bits, so an engine jet
word is a jet here.

.. list-table:: Jet or tau word (kind ``01``, type ``00`` or ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 59:53
     - reserved, zero
   * - 52:45
     - quality
   * - 44:37
     - area, any value, not used
   * - 36:27
     - phi, 0 to 1023
   * - 26:16
     - eta, signed, -1024 to 1023
   * - 15:0
     - pt, 0xFFFF means saturated

.. list-table:: Sums word (kind ``01``, type ``10``)
   :header-rows: 1

   * - Bits
     - Field
   * - 59:40
     - MHTy, signed
   * - 39:20
     - MHTx, signed
   * - 19:0
     - HT, unsigned

HT, MHTx and MHTy are in 0.25 GeV, the units of the calibration engine's
summary.

.. list-table:: Trailer (kind ``11``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:39
     - reserved, zero
   * - 38:32
     - number of object words
   * - 31:0
     - CRC-32

Kind ``00`` is invalid. A word is *well formed* when its kind is not ``00``,
a header's or trailer's reserved bits are zero, and ``TLAST`` is 1 exactly
when the kind is trailer. An object word with ``TLAST`` low is well formed
for framing whatever its type and reserved bits. Every other word is
*malformed*.

The CRC is the CRC-32 of zlib (reflected polynomial ``0xEDB88320``, initial
value and final XOR ``0xFFFFFFFF``) over the eight-byte little-endian image
(``TDATA[7:0]`` first) of the header and of every word transferred after it in
the event, up to but not including the trailer. Malformed words inside an
event are part of the CRC. Cycles with ``TVALID`` low are not.

Framing
-------

Headers, trailers and the timeout follow the rules of the other companion
blocks. Unlike the cone finder, the framing looks only at the kind and
``TLAST`` of an object word, and the object rules below decide what becomes
of it. Outside an event only a well-formed header counts. Every other word transferred there is a *stray*
word, which is dropped and counted.

A well-formed header opens an event. Inside an event a word is handled as
follows.

* A well-formed object word is *received*. Received words are numbered from 1
  in the order of transfer.
* A well-formed trailer closes the event as *complete*. The length flag is
  set when the trailer's count differs from the number of received object
  words, whatever became of them. The CRC flag is set when the trailer's CRC
  differs from the computed one.
* A well-formed header closes the open event as *incomplete* with the
  missing-trailer flag, and opens its own event at the same edge.
* A malformed word is stray. It is dropped, counted and kept in the CRC. The
  event stays open.

An event still open at age 72 is closed as incomplete with the
missing-trailer flag at that edge, unless a well-formed trailer or header is
sampled at that edge, which has priority. Any other word sampled at that edge
is handled as outside an event, so it is stray. The timeout is fixed and is
not a register.

The *closing edge* c of an event is the edge at which its trailer or the next
header is transferred, or h + 72 for the timeout. So c <= h + 72 for every
event, and c can be h + 1.

Objects
-------

Each received object word of an event is handled as follows. The first rule
that matches decides, and the later ones are not applied to that word.

* Received words 65 and later are dropped whatever their type. The first of
  them gives the event the over-length flag. They are not counted as stray.
* A word of type ``11``, and a jet or tau word whose bits 59:53 are not zero,
  is a *malformed object*. It is dropped and counted as a stray word. It stays
  a received word for the length check, and it does not count towards the
  limits below.
* A jet is kept when the event has fewer than 12 kept jets, a tau when it has
  fewer than 8 kept taus, a sums word when it has no kept sums word.
  Otherwise the word is dropped and gives the event the over-length flag.

The over-length flag is counted once per event, at the first word that sets
it. Over-length events are evaluated on the objects kept.

Kept jets and taus are the event's *objects*. They are numbered 0 to 19 in
order of arrival, jets and taus together. The kept sums word gives the event
its HT, MHTx and MHTy. An event without one has all three zero.

Object cuts and multiplicity
----------------------------

There are 16 object cuts. Cut k has a type (jet or tau), a minimum pt
``PT_MIN``, a largest abs(eta) ``ETA_MAX``, a quality mask and value, and a
multiplicity N. An object *passes* cut k when all of the following hold:

* its type is the cut's type;
* pt >= ``PT_MIN`` (a saturated pt of 0xFFFF therefore passes every minimum);
* abs(eta) <= ``ETA_MAX``, where abs(-1024) is 1024;
* (quality AND ``QUALITY_MASK``) = ``QUALITY_VALUE``.

The *multiplicity condition* k is true when at least N objects of the event
pass cut k. With N = 0 it is always true, and with N above 20 never.

Sum conditions
--------------

There are 4 sum conditions. Sum condition s compares one quantity with its
20-bit unsigned ``THRESHOLD`` T:

* HT: true when HT >= T;
* MHT: true when MHTx^2 + MHTy^2 >= T^2, computed exactly as integers, so no
  square root is taken.

Pair conditions
---------------

There are 8 pair conditions. Pair condition p names two cuts, A and B (which
may be the same cut). A pair of two different objects j < k of an event
*qualifies* when one passes cut A and the other passes cut B, in either
order. The condition is true when at least one qualifying pair lies inside
every enabled window of the condition. With no window enabled, every
qualifying pair counts.

.. list-table::
   :header-rows: 1

   * - Window
     - Inside when
   * - delta eta
     - ``DETA_MIN`` <= a <= ``DETA_MAX``
   * - delta phi
     - ``DPHI_MIN`` <= m <= ``DPHI_MAX``
   * - distance
     - ``DR2_MIN`` <= dR2 < ``DR2_MAX``
   * - mass
     - ``MASS_MIN`` <= M2 <= ``MASS_MAX``

Kinematics of a pair
~~~~~~~~~~~~~~~~~~~~

For objects 1 and 2 of a pair:

* a = abs(eta1 - eta2), 0 to 2047.
* m = abs(d), where d is (phi1 - phi2) mod 1024 taken as a signed 10-bit
  value in -512 to 511. So m is 0 to 512.
* dR2 is the cone finder's distance: ad = min(a, 256),
  b = min((25 m + 8) >> 4, 256), dR2 = min(ad^2 + b^2, 131071). A magnitude
  of 256 on either axis gives dR2 >= 65536.
* M2 is the squared invariant mass of two massless objects,
  2 pt1 pt2 (cosh(delta eta) - cos(delta phi)), in GeV^2, computed as
  follows.

  - The cosh table holds 512 entries, C[i] = round(4096 cosh((4 i + 1.5) /
    256)) for i = 0 to 511, rounded half up, so C[0] = 4096 and
    C[511] = 6,045,674 (23 bits). The index is i = a >> 2, so each entry
    serves the four values of a around its centre.
  - The cosine comes from the calibration engine's quarter-wave sine table,
    S[j] = round(16384 sin(2 pi j / 1024)) for j = 0 to 256, rounded half
    up: K = S[256 - m] for m <= 256 and K = -S[m - 256] for m > 256. K is
    cos(2 pi m / 1024) in 1/16384, -16384 to 16384.
  - W = 4 C[i] - K, in 1/16384. Because C[i] >= 4096, W is never negative
    and fits 25 bits.
  - Q = pt1 pt2, exact in 32 bits.
  - M2 = (Q W) >> 17, saturated at 0xFFFFFFFF. When pt1 or pt2 is 0xFFFF,
    M2 = 0xFFFFFFFF, the largest mass.

The shift of 17 takes the units apart: pt1 pt2 is in 1/16 GeV^2, W in
1/16384 and the factor 2 of the formula cancels one bit.

Quantization bounds
~~~~~~~~~~~~~~~~~~~

A float64 model computes the same quantities from the same integer fields
with delta eta = a / 256, delta phi = 2 pi m / 1024 and pt in GeV, with no
table, rounding or saturation: d = sqrt(a^2 + (pi/2 m)^2) in 1/256 eta units
and M2f = 2 (pt1 / 4) (pt2 / 4) (cosh(a / 256) - cos(2 pi m / 1024)).

* The delta eta and delta phi windows are exact in both models.
* For a pair with a < 256 and b < 256, the fixed distance differs from the
  float one only by the rounding and the ratio 25/16 in place of pi/2:
  abs(sqrt(dR2) - d) <= 0.5 + 0.0084 m. A distance window edge E is decided
  alike by both models when abs(d - sqrt(E)) exceeds that bound.
* For a pair with neither pt saturated and M2 below 0xFFFFFFFF,
  abs(M2 - M2f) <= Bm = 2 (pt1 / 4) (pt2 / 4) (sinh((a + 1.5) / 256)
  x 1.5 / 256 + 0.5 / 4096 + 0.5 / 16384) + 1. The first term is the table's
  step in delta eta, the next two are the roundings of C and S, and the last
  is the final floor. A mass window edge E is decided alike by both models
  when abs(M2f - E) > Bm.

A pair outside these bounds at every enabled edge has the same decision in
both models, so a difference there is a fault. The distance bound serves
only window edges of 65,536 or less. Pairs with a >= 256 or b = 256 under an
enabled distance window, and pairs with a saturated pt or M2 = 0xFFFFFFFF
under an enabled mass window, have no float counterpart, because the fixed
rule clamps them on purpose. They are checked against the fixed-point model
only.

Algorithms, prescales and the final OR
--------------------------------------

The 28 condition bits of an event are, from bit 0: the multiplicity
conditions of cuts 0 to 15 (bits 15:0), the sum conditions 0 to 3 (bits
19:16) and the pair conditions 0 to 7 (bits 27:20).

Algorithm a has a mask ``TRUE`` of conditions that must be true and a mask
``FALSE`` of conditions that must be false. It *fires* when at least one bit
of either mask is set, every condition in ``TRUE`` is true and every
condition in ``FALSE`` is false. A bit set in both masks keeps the algorithm
from firing.

Each algorithm has a 24-bit prescale value P and a 24-bit prescale counter.
For an evaluated event, in which algorithm a fires:

* P = 0: the algorithm does not pass, and its counter keeps its value;
* otherwise the counter takes count + 1, and when that is P or more the
  algorithm passes and the counter returns to 0.

So P = 1 passes every firing and P = 3 passes the third, sixth and so on
after a restart. A counter advances only for evaluated events in which its
algorithm fires. All counters restart at 0 at reset and at the prescale stage
of an event that carries the restart mark (see Modes), before that event's
own advance. A restart also happens for a marked event that is not
evaluated.

The *accept* bit of an evaluated event is set when at least one algorithm in
``FINAL_MASK`` passes its prescale and no algorithm in ``VETO_MASK`` fires.

Evaluated events and the record
-------------------------------

An event is *evaluated* when it is a run-mode event closed as complete with
neither the length nor the CRC flag. Over-length does not stop evaluation.

.. list-table::
   :header-rows: 1

   * - Event
     - Fired bits
     - Passed bits, accept
     - Prescale and rate counters
   * - evaluated
     - from its conditions
     - from the prescales and the final OR
     - advanced
   * - run mode, not evaluated
     - from the conditions of what arrived
     - zero
     - none (a restart still acts)
   * - configuration mode
     - zero
     - zero
     - none

An incomplete event is evaluated on nothing, but its conditions are formed
from the objects and sums that arrived before its close, so its fired bits
show what the menu saw. Framing, the object rules, the record's flags and
the fault counters are the same in both modes.

Schedule
--------

Every record leaves at a fixed offset from its header, so the schedule never
slips and records leave in header order. Headers on consecutive edges are
legal, so records can leave on consecutive edges.

.. list-table::
   :header-rows: 1

   * - Edge
     - What happens
   * - t + 3
     - A fault caused by the word transferred at edge t, or by the timeout at
       edge t, is added to its counter
   * - c + 16
     - The event's 28 condition bits are complete
   * - c + 17
     - Its fired bits are formed (reads of ``TRUE`` and ``FALSE``)
   * - c + 18
     - Prescale stage: its passed bits are formed and the prescale counters
       restart and advance (reads of the prescales)
   * - c + 19
     - Final stage: its accept bit is formed (reads of ``FINAL_MASK`` and
       ``VETO_MASK``). This is the event's last read of a configuration
       register.
   * - c + 20
     - Counting edge: the rate counters take the event's increments, and its
       record is written into the decision line (D = 20)
   * - h + L
     - The record is sampled by the sink, L = 100

Object cuts are read when an object's word is two edges past its transfer,
pair windows within a few edges after that, and sum thresholds within a few
edges after the close. All of them are read before c + 19.

The decision line holds 128 entries, addressed by h mod 128. Because
c <= h + 72, every record is written by h + 92 and is read in time for
h + L. The entry's previous owner, the header transferred 128 edges earlier,
has left at h - 28. The line never needs a depth proof, and a queue by close
order or a table by event number is not used, since events can be one edge
long and event numbers can repeat. At every edge at most one header is read
and at most one record written.

Invariants: exactly one record per header, in header order, each exactly
L edges after its header; the accept bit only for evaluated events; every
prescale and rate counter advanced once per evaluated event at most.

Output stream
-------------

One record per event, on one beat with ``TLAST`` set. ``TUSER`` carries the
event's BX id.

.. list-table:: Decision record (``m_axis_dec_tdata_o``)
   :header-rows: 1

   * - Bits
     - Field
   * - 127:116
     - zero
   * - 115:104
     - BX id of the header
   * - 103:80
     - event number of the header
   * - 79:72
     - zero
   * - 71
     - restart: the event carried the prescale restart mark
   * - 70
     - configuration-mode event
   * - 69
     - CRC flag
   * - 68
     - length flag
   * - 67
     - over-length flag
   * - 66
     - missing-trailer flag (incomplete event)
   * - 65
     - evaluated
   * - 64
     - accept
   * - 63:32
     - passed bits, bit 32 + a for algorithm a after prescale
   * - 31:0
     - fired bits, bit a for algorithm a before prescale

Modes
-----

``CONTROL.MODE`` selects configuration mode (0) or run mode (1). Reset puts
the unit in configuration mode with ``STATUS.CONFIG_ACTIVE`` set.

* An event is a *run-mode event* when ``MODE`` was 1 just before the edge at
  which its header was transferred. A ``MODE`` write that takes effect at the
  header's edge therefore does not reach that event. The event keeps its
  mode to its record.
* Writing ``MODE`` = 1 clears ``CONFIG_ACTIVE`` at the edge at which the
  write takes effect, also when it would rise at that edge.
* After a write of ``MODE`` = 0 changes ``MODE`` from 1 to 0 at edge w,
  ``CONFIG_ACTIVE`` rises once no run-mode event is open and every run-mode
  event has passed its final stage.
  With X the later of w and c + 19 of the last run-mode event (an open event
  closes at h + 72 at the latest), it rises at an edge from X + 1 to X + 3.
  The edge within that window is free, so software polls ``STATUS`` before it
  writes a configuration register, and a write inside the window may end
  either way.
* ``CONFIG_ACTIVE`` never rises while ``MODE`` is 1. A write of ``MODE`` = 0
  while ``MODE`` is already 0 changes nothing.

Every write of ``CONTROL`` with ``MODE`` = 1 arms the prescale restart. The
first run-mode event whose header is transferred after the edge at which the
write takes effect carries the *restart mark*, and that takes the restart
away, so a later event carries no mark until ``MODE`` = 1 is written again.
Events of the earlier run that are still in flight advance the counters as
before, and the restart acts at the marked event's own prescale stage, so no
write edge ever meets an advance.

Configuration registers (cuts, pair and sum conditions, algorithm masks,
prescales, ``FINAL_MASK`` and ``VETO_MASK``) can be written only while
``CONFIG_ACTIVE`` is set, so a run-mode event is always decided with one set
of values. They can be read at any time.

Rate counters
-------------

There are 66 rate counters: algorithm a before prescale (counter a) and after
prescale (counter 32 + a), accepts (counter 64) and evaluated events (counter
65). Each has a running count and a read copy of 32 bits. At the counting
edge of an evaluated event every running count adds its increment (fired bit,
passed bit, accept bit, and 1 for the evaluated count). A count at
0xFFFFFFFF stays there.

A write of 1 to ``LATCH`` bit 0 that takes effect at edge e copies every
running count, as it stood just before e, into its read copy, and restarts
every running count at e from e's own increment (0 or 1). An event counted at
e therefore lands in the new interval, and the sum of all intervals equals
the total with no event lost or counted twice. Software reads the copies at
``RATE_i``. The running counts are not readable.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Unused bits
read zero and ignore writes. Every configuration register resets to zero, so
after reset no algorithm fires and no event is accepted.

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
     - 0x4D454E55
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Interface version
   * - 0x008
     - LATENCY
     - RO
     - 0x00101464
     - Bits 7:0 L (100), 15:8 D (20), 23:16 the offset of the condition
       bits from the closing edge (16)
   * - 0x00C
     - COUNTER_CLEAR
     - WO
     - reads 0
     - Writing 1 to bit k clears fault counter k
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
     - LATCH
     - WO
     - reads 0
     - Writing 1 to bit 0 latches the rate counters
   * - 0x020
     - FINAL_MASK
     - RW, configuration
     - 0
     - Bit a selects algorithm a for the final OR
   * - 0x024
     - VETO_MASK
     - RW, configuration
     - 0
     - Bit a makes algorithm a a veto
   * - 0x040 + 4 s
     - SUM_s
     - RW, configuration
     - 0
     - Sum condition s (0 to 3): bits 19:0 ``THRESHOLD``, bit 31 quantity
       (0 HT, 1 MHT)
   * - 0x080 + 4 k
     - COUNTER_k
     - RO
     - 0
     - Fault counters, k = 0 to 4
   * - 0x100 + 16 k
     - CUT_CTRL_k
     - RW, configuration
     - 0
     - Cut k (0 to 15): bit 0 type (0 jet, 1 tau), bits 12:8 multiplicity N,
       bits 23:16 ``QUALITY_MASK``, bits 31:24 ``QUALITY_VALUE``
   * - 0x104 + 16 k
     - CUT_PT_k
     - RW, configuration
     - 0
     - Bits 15:0 ``PT_MIN``
   * - 0x108 + 16 k
     - CUT_ETA_k
     - RW, configuration
     - 0
     - Bits 10:0 ``ETA_MAX``
   * - 0x200 + 32 p
     - PAIR_CTRL_p
     - RW, configuration
     - 0
     - Pair condition p (0 to 7): bits 3:0 cut A, bits 7:4 cut B, bit 8
       delta eta window enable, bit 9 delta phi, bit 10 distance, bit 11 mass
   * - 0x204 + 32 p
     - PAIR_DETA_p
     - RW, configuration
     - 0
     - Bits 11:0 ``DETA_MIN``, bits 27:16 ``DETA_MAX``
   * - 0x208 + 32 p
     - PAIR_DPHI_p
     - RW, configuration
     - 0
     - Bits 9:0 ``DPHI_MIN``, bits 25:16 ``DPHI_MAX``
   * - 0x20C + 32 p
     - PAIR_DR2_MIN_p
     - RW, configuration
     - 0
     - Bits 16:0 ``DR2_MIN``
   * - 0x210 + 32 p
     - PAIR_DR2_MAX_p
     - RW, configuration
     - 0
     - Bits 16:0 ``DR2_MAX``
   * - 0x214 + 32 p
     - PAIR_MASS_MIN_p
     - RW, configuration
     - 0
     - ``MASS_MIN`` in GeV^2
   * - 0x218 + 32 p
     - PAIR_MASS_MAX_p
     - RW, configuration
     - 0
     - ``MASS_MAX`` in GeV^2
   * - 0x300 + 8 a
     - ALGO_TRUE_a
     - RW, configuration
     - 0
     - Algorithm a (0 to 31): bits 27:0 ``TRUE`` mask
   * - 0x304 + 8 a
     - ALGO_FALSE_a
     - RW, configuration
     - 0
     - Bits 27:0 ``FALSE`` mask
   * - 0x400 + 4 a
     - PRESCALE_a
     - RW, configuration
     - 0
     - Bits 23:0 prescale value P of algorithm a
   * - 0x500 + 4 i
     - RATE_i
     - RO
     - 0
     - Read copy of rate counter i, i = 0 to 65 (0x500 to 0x604)

Every address not listed is unmapped, including 0x10C + 16 k and
0x21C + 32 p. "RW, configuration" registers can be read at any time and
written only while ``CONFIG_ACTIVE`` is set.

.. list-table:: Fault counters
   :header-rows: 1

   * - k
     - Counts
   * - 0
     - stray words and malformed objects
   * - 1
     - missing trailers (incomplete events)
   * - 2
     - over-length events
   * - 3
     - length mismatches
   * - 4
     - CRC mismatches

A fault is added at edge t + 3 as given in the schedule. Increments that meet
at one edge are all added. A counter at 0xFFFFFFFF stays there. A fault never
changes the record schedule.

APB4 behaviour
--------------

Every transfer takes one wait state: ``PREADY`` is low in the first cycle of
the access phase and high in the second. A write takes effect at the edge at
which ``PENABLE`` is first sampled high (the *access edge*), and a read
returns the state as it stood just before that edge. ``PRDATA`` is zero on a
write, and on any transfer that ends with ``PSLVERR``.

A transfer ends with ``PSLVERR`` and has no effect when:

* the address is unmapped, or ``PADDR[1:0]`` is not zero;
* it writes a read-only register;
* it is a write with ``PSTRB`` other than ``1111``;
* it writes a configuration register while ``CONFIG_ACTIVE`` is clear, as it
  stood just before the access edge.

``PSTRB`` is ignored on reads and ``PPROT`` is ignored. While ``rst_ni`` is
low ``PREADY`` is low and no transfer completes. A transfer whose setup phase
is sampled while ``rst_ni`` is low is never answered, and neither is one
whose access phase is cut by reset, so the master must be reset with the
block. A transfer whose setup phase is in the first cycle after release is
handled normally.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - ``LATCH`` write at the counting edge of an event
     - The copy holds the counts before that event, and the event is the
       first count of the new interval
   * - ``LATCH`` write one edge before or after a counting edge
     - The event lands in the interval that contains its counting edge, the
       one closed by the write when it counts before the write
   * - ``MODE`` write at a header's edge
     - The header takes the old mode. A write of ``MODE`` = 1 there arms the
       restart for the next run-mode header. A restart armed by an earlier
       write still marks this header when it is a run-mode header
   * - ``MODE`` = 0 then ``MODE`` = 1 before ``CONFIG_ACTIVE`` rises
     - ``CONFIG_ACTIVE`` stays clear. Events of the old run advance the
       prescale counters as before, and the first event after the second
       write restarts them at its own prescale stage
   * - ``COUNTER_CLEAR`` at the edge of a fault increment
     - The counter is left at the increment, so no fault is lost
   * - Prescale write while its counter holds a value
     - The counter keeps its value. A prescale can be written only while
       ``CONFIG_ACTIVE`` is set, and the next run starts with a restart, so
       the new P counts from 0
   * - Configuration write at the edge at which ``CONFIG_ACTIVE`` rises
     - The write is judged by ``CONFIG_ACTIVE`` just before its access edge,
       so it is refused
   * - Rate read at a counting edge
     - The read returns the copy as it stood just before its access edge
   * - Fault counter read at an increment edge
     - The read returns the count before the increment

Reset
-----

Reset clears every control state: the framer's event, the object counts and
cells' valid bits, the pair pipelines' valid bits, the accumulators, the
decision pipeline, the decision line's valid bits, the prescale counters, the
rate counters and their copies, the fault counters and every register, and
returns the unit to configuration mode with ``CONFIG_ACTIVE`` set and no
restart armed. While ``rst_ni`` is low ``TVALID`` of the output is low, input
words are ignored and ``PREADY`` is low. The output stays quiet in the first
cycle after release. That cycle is a working cycle for the input and the APB
port, so a header sampled at the first edge after release opens an event.

Reset acts at every edge at which ``rst_ni`` is sampled low. Records, events
and counts in flight when reset is asserted are lost, and no record of a
header transferred before the reset leaves after it. A reset that falls
inside an input event leaves the unit waiting for a header, so the rest of
that event is counted as stray words.
