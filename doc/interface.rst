Rendezvous-JEC interface specification
======================================

Rendezvous-JEC corrects the energy of Level-1 trigger jets. Events arrive on a
64-bit stream, one word per cycle, and every jet leaves on the jet stream a
fixed number of cycles later with its corrected pt. One summary record per
event follows on the summary stream with a sorted top-12 list and the HT and
missing-HT sums. Tables and thresholds are loaded through an APB4 port.

This document is the contract for the RTL, the reference model and the tests.
What is seen at the ports and registers is specified here. Where it and any
other document disagree, this one decides.

Conventions
-----------

We number rising edges of ``clk_i``. A signal is *sampled at edge e* when its
value just before edge e is taken by the logic. A transfer on a stream happens
at the edge at which ``TVALID`` is sampled high. A latency of N cycles means
that a word sampled at edge t produces its result sampled at edge t + N.

Bit ranges are written high to low. Signed fields are two's complement.
``floor`` rounds towards minus infinity and ``>>`` on a signed value is an
arithmetic shift, which is the same thing. ``sat(v, lo, hi)`` clamps v to the
closed range.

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
   * - ``m_axis_jet_tvalid_o``
     - out
     - 1
     - Jet stream beat valid
   * - ``m_axis_jet_tdata_o``
     - out
     - 64
     - Corrected jet or end beat
   * - ``m_axis_jet_tuser_o``
     - out
     - 12
     - BX id of the beat's event
   * - ``m_axis_jet_tlast_o``
     - out
     - 1
     - Set on the end beat
   * - ``m_axis_sum_tvalid_o``
     - out
     - 1
     - Summary valid
   * - ``m_axis_sum_tdata_o``
     - out
     - 768
     - Summary record
   * - ``m_axis_sum_tlast_o``
     - out
     - 1
     - Always set with ``TVALID``
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 16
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

None of the streams has ``TREADY``. The engine never stalls its source, and
its sinks must take every beat. When ``TVALID`` is low the other signals of
that stream are don't-care.

The top level ``rjec_top`` has two build parameters. ``PileupPresent`` and
``ResidualPresent`` (both 1 by default) leave out the pile-up subtractor and
the residual interpolator when 0. A left-out pile-up subtractor is replaced by
a delay line of the same depth and gives ``pt_sub = pt``. A left-out residual
interpolator, which runs beside the Horner evaluator, gives a residual of
exactly 1.0. The latencies are equal in all four builds.

Input stream
------------

Bits 63:62 of a word give its kind.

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
     - rho, 0.25 GeV per unit area
   * - 7:0
     - vertex count

.. list-table:: Jet (kind ``01``)
   :header-rows: 1

   * - Bits
     - Field
   * - 61:53
     - reserved, zero
   * - 52:45
     - quality
   * - 44:37
     - area, 1/64 unit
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
     - jet count
   * - 31:0
     - CRC-32

Kind ``00`` is invalid. A word is *well formed* when its kind is not ``00``,
its reserved bits are zero, and ``TLAST`` is 1 exactly when the kind is
trailer. Every other word is *malformed*.

The CRC is the CRC-32 of zlib (reflected polynomial ``0xEDB88320``, initial
value and final XOR ``0xFFFFFFFF``) over the eight-byte little-endian image
(``TDATA[7:0]`` first) of the header and of every word transferred after it in
the event, up to but not including the trailer. Malformed words and
over-length jets inside an event are part of the CRC. Cycles with ``TVALID``
low are not.

Framer rules
------------

Outside an event the framer looks only for a well-formed header. Every other
word transferred there is a *stray* word. It is dropped and counted.

A well-formed header opens an event. The event takes its mode from
``CONTROL.MODE`` as it stood just before the edge at which the header was
sampled, so a ``MODE`` write that takes effect at that same edge applies from
the next header. The header's rho is clamped to ``RHO_LIMIT`` when it is
larger, with the bad-rho flag and count.

Inside an event a word is handled as follows.

* A well-formed jet is counted as received (the count saturates at 127). The
  first 64 are forwarded with indexes 0 to 63 in a run-mode event, and none
  is forwarded in a configuration-mode event. The 65th and later are dropped
  in either mode, and the event gets the over-length flag and count once.
* A well-formed trailer closes the event. The length flag is set when the
  trailer's jet count differs from the received count after its saturation.
  The CRC flag is set when the trailer's CRC differs from the computed one.
* A well-formed header closes the open event with the missing-trailer flag and
  opens its own event at the same edge.
* A malformed word is stray. It is dropped, counted and kept in the CRC. The
  event stays open.

The framer also closes an event by *timeout*. It counts edges from the one at
which the header was sampled (count 0). At the first edge at which the count is
at least ``EVENT_TIMEOUT`` the event is closed with the missing-trailer flag,
unless a well-formed trailer or header is sampled at that edge, which has
priority. Lowering ``EVENT_TIMEOUT`` below the count of an open
configuration-mode event therefore closes it at the next edge. A word sampled at the timeout edge
that is not a well-formed trailer or header is handled as outside an event,
so it is stray. ``EVENT_TIMEOUT`` of 0 disables the timeout. The count stops
at 255.

A forwarded jet whose eta is below edge 0 is given eta = edge 0. One whose eta
is at or above edge 64 is given eta = edge 64 minus 1. Both take the low 11
bits of the result, read as signed, which every later step uses. They set the
jet's eta-clamped flag and count one eta-range fault each. The lower test is
made first. Jets that are not forwarded are not tested. Software must keep
edge 0 at or above -1024 and edge 64 at or below +1024.

An event flag is set once per event. Each fault is counted in its class when
it is detected. A trailer with a wrong count and a wrong CRC counts in both
classes, and a header that closes an event and carries a bad rho counts in
both.

Pipeline and latency
--------------------

The framer emits at most one beat per cycle. A forwarded jet makes a JET beat
and the word that closes an event (trailer, header or the timeout edge) makes
its END beat. A header opens no beat of its own. Beats travel a fixed pipeline
that advances every cycle.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Definition
   * - L
     - 37
     - A jet sampled at edge t leaves on ``m_axis_jet`` at edge t + L
   * - S
     - 43
     - An event closed at edge t has its summary on ``m_axis_sum`` at edge t + S

The end beat of an event closed at edge t leaves at edge t + L. The ``LATENCY``
register reads both figures, which are equal in every build. S - L is 6.

The latency target of a summary within 16 cycles after the event's last jet
leaves holds whenever the closing word follows the last jet by at most 10
cycles, which covers a full 64-jet event with its six idle cycles anywhere in
the slot. A summary cannot leave before its closing word has been seen, so for
a sparser event the bound is S from the closing word.

Per unit, the depths are framer 2, bin search 5, pile-up 4, log-pt 6, Horner
14 (the residual interpolator runs beside it at the same depth), apply 6, and
sorter and sums 6 after the jet stream.

Arithmetic
----------

The pseudocode below is exact. Integers are unbounded unless a width is given.

Bin search
~~~~~~~~~~

``edge[0..64]`` are 12-bit signed, ``invw[0..63]`` 16-bit unsigned. With the
clamped eta of the jet::

    bin = count of k in 1..63 with edge[k] <= eta
    if bin == 63:
        eta_weight = 4096
    else:
        eta_weight = sat((eta - edge[bin]) * invw[bin] >> 4, 0, 4096)

A jet on an edge belongs to the upper bin. ``invw`` is the inverse bin width
in units of 2^-16 per eta code. Software should load
``min(65535, round(65536 / (edge[b+1] - edge[b])))``. The eta weight is UQ1.12.

Pile-up subtraction
~~~~~~~~~~~~~~~~~~~

``factor[0..63]`` is UQ2.14 (16384 is 1.0)::

    if pt == 0xFFFF:
        pt_sub = 0xFFFF; sub_zero = 0
    else:
        offset = (rho * area * factor[bin] + 2**19) >> 20
        pt_sub = max(pt - offset, 0)
        sub_zero = (pt_sub == 0) and (pt != 0)

Without the pile-up subtractor ``pt_sub = pt`` and ``sub_zero = 0``.

Log-pt, segment and residual index
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mantissa table has 1024 entries,
``MANT[i] = min(4095, floor(4096 * log2(1 + (i + 0.5) / 1024) + 0.5))`` in
IEEE double precision. log2 of pt_sub is UQ4.12::

    if pt_sub == 0:
        log_pt = 0
    else:
        p = floor(log2(pt_sub))              # 0..15, from a leading-zero count
        frac = (pt_sub << (15 - p)) & 0x7FFF
        log_pt = p * 4096 + MANT[frac >> 5]

The knots ``k[b][0..4]`` are UQ4.12 and should be non-decreasing::

    u1 = k0 if log_pt < k0 else (k4 if log_pt > k4 else log_pt)
    seg = (k1 <= u1) + (k2 <= u1) + (k3 <= u1)
    x = u1 - k[seg]                           # 17-bit signed, SQ4.12
    coef_row = bin * 4 + seg

    u = 2 * log_pt                            # UQ5.12
    if (u >> 12) >= 31:
        u_cell = 30; u_weight = 4096
    else:
        u_cell = u >> 12; u_weight = u & 0xFFF

Horner evaluation
~~~~~~~~~~~~~~~~~

Coefficient ``c[row][n]`` is the 20-bit signed coefficient of x^n, SQ3.16.
The accumulator is 28-bit signed with six guard bits (LSB 2^-22)::

    acc = c[row][4] << 6
    for n in 3, 2, 1, 0:
        t = (acc * x + 2**11) >> 12
        acc = sat(t + (c[row][n] << 6), -2**27, 2**27 - 1)
        clamped |= (acc was clamped)
    r = (acc + 32) >> 6
    response = sat(r, 0, 2**20 - 1)           # UQ4.16, 65536 is 1.0
    response_clamped = clamped or (r was clamped)

Outside the knots x is measured from k0 or k4, so the edge value holds.

Residual interpolation
~~~~~~~~~~~~~~~~~~~~~~

The grid ``G[i][j]``, i = 0..63 on eta edges 0 to 63 and j = 0..31 on
u = 2 log2(pt_sub) = j, is 16-bit unsigned UQ2.14 (16384 is 1.0)::

    i = 62 if bin == 63 else bin
    j = u_cell
    lerp(a, b, w) = a + ((w * (b - a)) >> 12)
    r0 = lerp(G[i][j],   G[i+1][j],   eta_weight)
    r1 = lerp(G[i][j+1], G[i+1][j+1], eta_weight)
    residual = lerp(r0, r1, u_weight)

The result never leaves the range of the four corners. Without the residual
interpolator ``residual = 16384``.

Apply and saturate
~~~~~~~~~~~~~~~~~~

::

    if pt == 0xFFFF:
        pt_out = 0xFFFF; saturated = 1        # overflow and sub_zero stay 0, and
                                              # response_clamped is that of pt_sub = 0xFFFF
    else:
        q = round_half_even(pt_sub * response * residual / 2**30)
        if q >= 0xFFFF:
            pt_out = 0xFFFF; overflow = 1
        else:
            pt_out = q

An unsaturated result is therefore at most ``0xFFFE``, and ``0xFFFF`` always
means saturated or overflowed.

Sums
~~~~

The trig table has 257 entries, ``T[i] = floor(16384 * sin(2 pi i / 1024) + 0.5)``.
For phi with quadrant ``q = phi >> 8`` and ``r = phi & 255``:

.. list-table::
   :header-rows: 1

   * - q
     - sin
     - cos
   * - 0
     - T[r]
     - T[256 - r]
   * - 1
     - T[256 - r]
     - -T[r]
   * - 2
     - -T[r]
     - -T[256 - r]
   * - 3
     - -T[256 - r]
     - T[r]

Every forwarded jet of the event is taken in input order, with its pt_out and
clamped eta::

    if pt_out >= HT_PT_MIN and abs(eta) <= HT_ETA_MAX:
        if pt_out == 0xFFFF or ht + pt_out > 2**20 - 1:
            ht = 2**20 - 1; ht_sat = 1
        else:
            ht = ht + pt_out
    if pt_out >= MHT_PT_MIN and abs(eta) <= MHT_ETA_MAX:
        tx = sign(cos) * ((pt_out * abs(cos) + 8192) >> 14)
        ty = sign(sin) * ((pt_out * abs(sin) + 8192) >> 14)
        mhtx = sat(mhtx - tx, -2**19, 2**19 - 1); mhtx_sat |= (mhtx - tx was outside)
        mhty = sat(mhty - ty, -2**19, 2**19 - 1); mhty_sat |= (mhty - ty was outside)
        if pt_out == 0xFFFF: mhtx_sat = 1; mhty_sat = 1

HT, MHTx and MHTy start at zero in every event.

Top-12 list
~~~~~~~~~~~

The list holds the 12 highest jets of the event by pt_out. A jet with the same
pt_out as an earlier jet ranks below it. Every jet, a zero-pt one included,
ranks above an empty entry. Entry 0 is the highest.

Output streams
--------------

.. list-table:: Jet stream, corrected jet (``TLAST`` = 0)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:62
     - ``01``
   * - 61:56
     - eta bin
   * - 55
     - response clamped
   * - 54
     - pt subtracted to zero
   * - 53
     - overflow
   * - 52
     - saturated input
   * - 51
     - eta clamped
   * - 50:43
     - quality, as received
   * - 42:37
     - index in the event
   * - 36:27
     - phi
   * - 26:16
     - eta, clamped
   * - 15:0
     - pt_out

.. list-table:: Jet stream, end beat (``TLAST`` = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:62
     - ``11``
   * - 61:57
     - zero
   * - 56:50
     - event flags
   * - 49:43
     - forwarded jet count
   * - 42:36
     - received jet count
   * - 35:12
     - event number
   * - 11:0
     - BX id

.. list-table:: Event flags (7 bits)
   :header-rows: 1

   * - Bit
     - Flag
   * - 0
     - missing trailer
   * - 1
     - over-length
   * - 2
     - length mismatch
   * - 3
     - CRC mismatch
   * - 4
     - bad rho
   * - 5
     - at least one jet eta-clamped
   * - 6
     - configuration-mode event

An event closed by a header or a timeout has no length or CRC flag.
``TUSER`` carries the BX id on every beat, jets and end beat alike.

.. list-table:: Summary record (768 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - BX id
   * - 35:12
     - event number
   * - 47:36
     - rho, clamped
   * - 55:48
     - vertex count
   * - 62:56
     - received jet count
   * - 69:63
     - forwarded jet count
   * - 76:70
     - event flags
   * - 77
     - HT saturated
   * - 78
     - MHTx saturated
   * - 79
     - MHTy saturated
   * - 99:80
     - HT, 0.25 GeV
   * - 119:100
     - MHTx, signed, 0.25 GeV
   * - 139:120
     - MHTy, signed, 0.25 GeV
   * - 143:140
     - number of valid list entries
   * - 144 + 44k + 43 : 144 + 44k
     - list entry k (0 to 11)
   * - 767:672
     - zero

.. list-table:: List entry (44 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - pt_out
   * - 26:16
     - eta, clamped
   * - 36:27
     - phi
   * - 42:37
     - index
   * - 43
     - valid

An empty entry is all zero.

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
   * - 0x0000
     - ID
     - RO
     - 0x524A4543
     - Block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - Interface version
   * - 0x0008
     - BUILD_OPTIONS
     - RO
     - per build
     - Bit 0 pile-up subtractor present, bit 1 residual interpolator present
   * - 0x000C
     - LATENCY
     - RO
     - 0x00002B25
     - Bits 7:0 L, bits 15:8 S
   * - 0x0010
     - CONTROL
     - RW
     - 0
     - Bit 0 MODE, 0 configuration, 1 run
   * - 0x0014
     - STATUS
     - RO
     - 0x1
     - Bit 0 CONFIG_ACTIVE, bit 1 an event is open, bit 2 draining (set while
       a run-mode event is open or its beats are in flight, and cleared at the
       edge after the summary of the last run-mode event)
   * - 0x0018
     - COUNTER_CLEAR
     - WO
     - reads 0
     - Writing 1 to bit k clears counter k
   * - 0x0020
     - HT_PT_MIN
     - config
     - 0
     - Bits 15:0, pt_out threshold for HT
   * - 0x0024
     - HT_ETA_MAX
     - config
     - 1024
     - Bits 10:0, largest abs(eta) for HT
   * - 0x0028
     - MHT_PT_MIN
     - config
     - 0
     - Bits 15:0
   * - 0x002C
     - MHT_ETA_MAX
     - config
     - 1024
     - Bits 10:0
   * - 0x0030
     - RHO_LIMIT
     - config
     - 1024
     - Bits 11:0
   * - 0x0034
     - EVENT_TIMEOUT
     - config
     - 80
     - Bits 7:0, 0 disables the timeout
   * - 0x0040 + 4k
     - COUNTER k
     - RO
     - 0
     - 32-bit saturating counters, k = 0 to 7

.. list-table:: Counters
   :header-rows: 1

   * - k
     - Counts
   * - 0
     - stray words
   * - 1
     - missing trailers (closed by a header or a timeout)
   * - 2
     - over-length events
   * - 3
     - length mismatches
   * - 4
     - CRC mismatches
   * - 5
     - bad rho
   * - 6
     - eta-range faults (one per clamped jet)
   * - 7
     - events closed

Every increment caused at edge t (a fault of the word sampled at t, a timeout
at t, or the event closed at t) is added to its counter at edge t + 3. A clear
that takes effect at the same edge as an increment leaves the counter at 1. A
counter at 0xFFFFFFFF stays there. An increment not yet added when reset is
asserted is lost.

Tables
------

.. list-table::
   :header-rows: 1

   * - Base
     - Table
     - Entry at base + 4n
     - Value bits
   * - 0x0400
     - eta edges
     - n = k for edge k, 0 to 64
     - 11:0, signed
   * - 0x0600
     - inverse bin widths
     - n = bin
     - 15:0
   * - 0x0800
     - pile-up factors
     - n = bin
     - 15:0
   * - 0x1000
     - knots
     - n = 8 bin + m for knot m, 0 to 4
     - 15:0
   * - 0x2000
     - residual grid
     - n = 32 i + j
     - 15:0
   * - 0x4000
     - coefficients
     - n = 8 (4 bin + seg) + power, power 0 to 4
     - 19:0, signed

Table values read back in their value bits with the upper bits zero. Edges
65 to 127, knots 5 to 7 and powers 5 to 7 are unmapped. The tables of a
left-out unit (pile-up factors, residual grid) are unmapped in that build.

Table contents are not defined after a reset. An asynchronous reset can meet
a table write or a datapath read at a RAM's clock edge, and nothing recovers
the row that was hit, so software must reload every table after each reset
before it writes RUN.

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
* it reads or writes a table while CONFIG_ACTIVE is clear;
* it writes a configuration register while CONFIG_ACTIVE is clear.

``CONTROL``, ``STATUS``, ``COUNTER_CLEAR`` and the counters are accessible at
any time, and configuration registers can be read at any time. ``PSTRB`` is
ignored on reads and ``PPROT`` is ignored.

While ``rst_ni`` is low ``PREADY`` is low and no transfer completes. A transfer
in progress when reset is asserted has no effect, and an access phase that
started before release is never answered, so the master must be reset with the
block. A transfer whose setup phase is in the first cycle after release is
handled normally.

Configuration and run modes
---------------------------

Reset puts the block in configuration mode with CONFIG_ACTIVE set.

* Writing ``MODE = 1`` (run) clears CONFIG_ACTIVE at the edge at which the
  write takes effect, also when CONFIG_ACTIVE would rise at that edge. Events
  opened by later headers are run-mode events.
* Writing ``MODE = 0`` (configuration) lets CONFIG_ACTIVE rise once no
  run-mode event is open and no run-mode beat is left between the framer and
  the summary output. It rises between 1 and 4 edges after the summary of the
  last run-mode event leaves, or within 4 edges of the write if none is in
  flight.
* A configuration-mode event forwards no jets, tests no eta, and still gives
  its end beat and summary, with the configuration-mode flag set and empty
  sums and list. Its faults are counted as usual.

The datapath reads a table only for a JET beat, which only a run-mode event
makes, and the loader reaches a table only while CONFIG_ACTIVE is set, so the
two never meet on a RAM port. An assertion on every table RAM checks this, and
one on the table bus checks that no table is reached while CONFIG_ACTIVE is
clear.

Reset
-----

Reset clears every control state: the framer's event, every pipeline valid
bit, the sorter, the sums, the counters, the configuration registers and the
mode. While ``rst_ni`` is low both output ``TVALID`` are low, input words are
ignored and ``PREADY`` is low. The first cycle after release is a working
cycle on every port, so a header sampled at the first edge after release opens
an event.

Beats in flight when reset is asserted are lost. Jets of an event that had
already left stay sent, and that event gets no end beat and no summary. A jet
packet can therefore end without ``TLAST``. A consumer must be reset with the
block, or drop a partial packet when it sees the block's reset. A reset that
falls inside an input event leaves the framer waiting for a header, so the
rest of that event is counted as stray words.
