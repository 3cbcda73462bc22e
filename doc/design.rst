Rendezvous-JEC microarchitecture
================================

The engine is a single pipeline in one clock domain. Every word that makes a
beat enters the pipeline at the framer, and every register stage moves on every
cycle. Nothing stalls and nothing waits on a handshake, so the latencies are
properties of the structure. Cycles without a beat travel down the pipeline
as bubbles with the valid bit low.

A beat is one ``beat_t`` (``rjec_pkg``, 219 bits). It is either a JET, made by
a forwarded jet, or the END of an event, made by the word or timeout that
closes it. Both share the 85-bit ``payload`` union, so the header fields of an
event ride in its END beat and no side FIFO is needed. Each unit fills its own
fields of JET beats and passes END beats and every field it does not own
unchanged. After the apply stage the beat shrinks to a ``result_t`` that feeds
the sorter and the sums.

Tables are loaded through the APB slave in ``rjec_regs``, which drives one
table bus to every unit that owns a table. The formats at the ports and the
exact arithmetic are in the interface specification and are not repeated here.

Block diagram
-------------

Depths are in cycles. Units marked (T) own tables on the table bus.

::

     s_axis_jet                                         APB4
         |                                                |
         v                                                v
    +------------+  fault pulses, open, run beat   +------------------+
    | framer   2 |-------------------------------->| rjec_regs        |
    |            |<-- mode, timeout, rho limit ----| registers, mode, |
    +------------+                                 | counters, loader |
      |       ^                                    +------------------+
      |       | edges 0 and 64                        |           ^
      v       |                                       | table     | read data,
    +------------+                                    | bus       | ORed
    | bin search |  5  (T)                            v           |
    +------------+                              every unit marked (T)
      v
    +------------+
    | pile-up    |  4  (T)  or a 4-deep beat delay
    +------------+
      v
    +------------+
    | log-pt     |  6  (T)
    +------------+
      |----------------------+
      v                      v
    +------------+     +-------------+
    | Horner     |     | residual    |  14 each, both (T)
    +------------+     +-------------+  residual, or the constant 1.0
      | beat_t               | residual
      v                      v
    +----------------------------+
    | apply                    6 |-------------------> m_axis_jet
    +----------------------------+
      | result_t
      v
    +------------+ list +-------------+
    | sorter     |----->| sums        |----------------> m_axis_sum
    +------------+      +-------------+
          6 cycles together    ^
                               | HT and MHT cuts from rjec_regs

Pipeline and latency
--------------------

We number stages inside a unit from 1. Stage k of a unit is the k-th register
that a beat passes in it. A unit of depth D samples a beat at edge e into its
stage 1 and the next unit samples the same beat at edge e + D. The table below
follows a word sampled at edge t.

=====================  =====  ===============================
Unit                   Depth  Beat sampled at its input
=====================  =====  ===============================
framer                 2      t
bin search             5      t + 2
pile-up subtractor     4      t + 7
log-pt stage           6      t + 11
Horner and residual    14     t + 17
apply and saturate     6      t + 31
sorter and sums        6      t + 37, the jet stream sink too
summary sink                  t + 43
=====================  =====  ===============================

L = 2 + 5 + 4 + 6 + 14 + 6 = 37 and S = L + 6 = 43. ``JetLatency`` and
``SumLatency`` in ``rjec_pkg`` are these sums, and the LATENCY register reads
them. The depth constants are not a free knob. The bin search, residual
interpolator and sums pad their output to them, but every other unit has its
stages written out, and its constant must be kept equal to the RTL by hand.

The residual interpolator takes the same beat as the Horner evaluator and
returns only its result, which ``rjec_top`` writes into ``beat_t.residual`` at
the apply input. The sorter works on the jet stream's result register, and the
sums take its list on the END.

The fields of ``beat_t`` are filled as follows.

========================  ===============================================================
Filled by (stage)         Fields
========================  ===============================================================
framer (2)                ``valid``, ``is_end``, ``payload`` (JET or END union)
bin search (5)            ``bin``, ``eta_weight``
pile-up subtractor (4)    ``pt_sub``, ``sub_zero``
log-pt stage (6)          ``log_pt``, ``coef_row``, ``horner_x``, ``u_cell``, ``u_weight``
Horner evaluator (14)     ``response``, ``response_clamped``
``rjec_top``              ``residual``, from the residual interpolator, at the apply input
========================  ===============================================================

The framer clears every field it does not fill, so a field reads zero before
its owner has written it. The JET payload holds the BX id, the clamped rho, the
index in the event, the eta-clamped and saturated bits and the input jet fields
with eta already clamped. The END payload holds the header fields with the
clamped rho, both jet counts and the seven event flags. The apply stage writes
``pt_out`` over ``payload.jet.jet.pt`` in ``result_t``.

Every unit carries its beat on ``rjec_beat_delay`` lines. Only ``valid`` and
``is_end`` are reset there, and the 217 data bits are plain flops.

Units
-----

Framer
~~~~~~

Stage 1 is the input register. It also samples MODE, EVENT_TIMEOUT and
RHO_LIMIT, so a write that takes effect at edge E applies from the word sampled
at E + 1 on. All decisions are made from these registers in one cycle and land
in stage 2 together with the beat.

=====  ================================================  ==========================
Stage  Work                                              Registers of note
=====  ================================================  ==========================
1      input word, valid and last, configuration copy    ``word_q``, ``word_run_q``,
                                                         ``word_timeout_q``,
                                                         ``word_rho_limit_q``
2      decode, close and forward decisions, rho and eta  ``state_q``, ``age_q``,
       clamps, trailer checks, CRC update, fault pulses  ``received_q``,
                                                         ``forwarded_q``, ``crc_q``,
                                                         ``beat_payload_q``,
                                                         ``events_q``, ``run_beat_q``
=====  ================================================  ==========================

The event state is ``state_q`` (idle or in an event), ``run_event_q``, the age
``age_q`` (saturating at 255), the received count (saturating at 127), the
forwarded count and three sticky flags. A good header loads ``age_q`` with 1,
because the next word in the input register is one edge younger than the
header's. The header fields are captured without reset on a good header.

``rjec_crc64`` keeps the CRC before its final inversion, seeded with all ones.
It restarts on a good header and advances on each further word of the event
except a good trailer. The trailer is compared with the inverted register.

The eta clamp compares with ``edge_low_i`` and ``edge_high_i``, which are
edges 0 and 64 straight from the bin search flops. The jet index is the low six
bits of the forwarded count.

``event_open_o`` and ``run_event_open_o`` count a good header that sits in the
input register as an open event. ``run_beat_o`` marks a forwarded jet or the
END of a run-mode event in the beat register.

Bin search
~~~~~~~~~~

The edge and inverse-width tables are flop arrays in this unit.

=====  ====================================================  ======================
Stage  Work                                                  Registers of note
=====  ====================================================  ======================
1      63 compares ``edge[k] <= eta``, counted in eight      ``group_count_q``
       groups of eight
2      sum of the eight counts                               ``bin_s2_q``
3      ``eta - edge[bin]`` (13 bits), ``invw[bin]`` select   ``diff_q``,
                                                             ``inv_width_s3_q``
4      difference times inverse width                        ``product_q``
5      shift by 4, clamp to 0 to 4096, 4096 for bin 63       ``beat_o``
=====  ====================================================  ======================

Pile-up subtractor
~~~~~~~~~~~~~~~~~~

The factor table is a flop array in this unit. The rounding constant of the
offset is an increment by product bit 19, since adding 2^19 before the shift
carries only into the kept bits.

=====  ===============================================  =============================
Stage  Work                                             Registers of note
=====  ===============================================  =============================
1      rho times area (12 x 8), ``factor[bin]`` select  ``density_q``, ``factor_s1_q``
2      density times factor (20 x 16)                   ``product_q``
3      rounded offset, product bits 35:20 plus bit 19   ``offset_q``
4      ``pt - offset`` floored at 0, saturated pt kept  ``beat_o``
=====  ===============================================  =============================

Log-pt stage
~~~~~~~~~~~~

The knots sit in five RAMs of 64 x 16, one per knot. The datapath reads them
with the bin of the beat in stage 2, so the five knots arrive together with
``log_pt`` in stage 3.

=====  ================================================  ==========================
Stage  Work                                              Registers of note
=====  ================================================  ==========================
1      leading one of ``pt_sub``                         ``exponent_s1_q``
2      normalize, shift by the 4-bit inverse of the      ``mantissa_index_q``,
       exponent (15 - p)                                 ``zero_s2_q``
3      mantissa ROM (1024 x 12), knot RAM read           ``log_pt_s3_q``, RAM read
                                                         registers
4      clamp to k0 and k4, keep k0 to k3                 ``clamped_s4_q``,
                                                         ``knot_s4_q``
5      segment count over k1 to k3, base knot select     ``segment_s5_q``,
                                                         ``base_knot_s5_q``
6      ``horner_x``, ``u_cell``, ``u_weight``            ``beat_o``
=====  ================================================  ==========================

Since u = 2 log_pt, ``u_cell`` is the top five bits of ``log_pt`` and
``u_weight`` is its bits 10:0 shifted up by one. When the top five bits are
all ones the cell is 30 with a weight of 4096.

Horner evaluator
~~~~~~~~~~~~~~~~

The coefficients sit in five RAMs of 256 x 20, one per power, addressed by
``coef_row``. Each power is read once per jet at its own stage, so the five
reads of consecutive jets never collide. Each of the four steps takes three
stages.

============  ===================================================  ======================
Stage         Work                                                 Registers of note
============  ===================================================  ======================
1             read c4                                              RAM 4 read register
2, 5, 8, 11   partial products of ``acc x x``, split at bit 14,    ``high_product_q``,
              rounding half added to the low one                   ``low_product_q``
3, 6, 9, 12   sum of the partial products, shift by 12, read the   ``shifted_q``,
              coefficient of this step (c3, c2, c1, c0)            RAM read register
4, 7, 10, 13  add the coefficient times 64, saturate to 28 bits    ``acc_q``, ``clamped_q``
14            ``(acc + 32) >> 6``, clamp to 0 to 2^20 - 1          ``beat_o``
============  ===================================================  ======================

The first accumulator is the RAM 4 output shifted up by six, with no register
in between. A beat enters through a 1-deep delay. Each step then holds it on a
1-deep ``read_beat`` line and a 2-deep line to the next ``mul_beat``, so every
step reads its coefficient one stage before its add.

Residual interpolator
~~~~~~~~~~~~~~~~~~~~~

The grid is held in four banks of 512 x 16, chosen by the parities of row and
column. Bank {i[0], j[0]} holds node (i, j) at address {i[5:1], j[4:1]}. Of
the two rows of a cell, the odd one is at ``i >> 1`` and the even one at
``(i >> 1) + i[0]``, and the columns work the same way. The four corners of
any cell therefore lie in four different banks and are read in one cycle.

=====  =====================================================  ========================
Stage  Work                                                   Registers of note
=====  =====================================================  ========================
1      four bank reads, row and column parities kept          bank read registers,
                                                              ``row_odd_q``
2      corners sorted by parity, differences along eta        ``corner_base_q``,
                                                              ``corner_delta_q``
3      eta weight times difference, shift by 12               ``eta_step_q``
4      two eta lerps                                          ``eta_lerp_q``
5      difference along log-pt                                ``logpt_delta_q``
6      log-pt weight times difference, shift by 12            ``logpt_step_q``
7-14   final add into an 8-deep reset pad                     ``u_pad``
=====  =====================================================  ========================

Each lerp keeps only the low 16 bits of its weighted step and adds modulo
2^16. A weight of at most 1.0 keeps the exact result between the end points,
so the wrap gives the right value. Bin 63 uses row 62 with the eta weight of
4096 from the bin search. The output is zero for anything but a JET beat, which
keeps it known after reset.

Apply and saturate
~~~~~~~~~~~~~~~~~~

=====  ===================================================  ========================
Stage  Work                                                 Registers of note
=====  ===================================================  ========================
1      ``pt_sub`` times the two 10-bit halves of response   ``scaled_low_q``,
                                                            ``scaled_high_q``
2      sum, 36 bits                                         ``scaled_q``
3      times the two 8-bit halves of residual               ``product_low_q``,
                                                            ``product_high_q``
4      sum, split at bit 30: fraction with carry out,        ``half_q``, ``sticky_q``,
       quotient with and without that carry                 ``quotient_plain_q``,
                                                            ``quotient_carried_q``
5      round half to even at bit 30, overflow, saturation   ``carry_q[4]``
6      jet stream word, ``result_t``                        ``jet_data_o``,
                                                            ``result_o``
=====  ===================================================  ========================

The beat fields that survive (payload, jet flags, bin) travel on ``carry_q``,
and ``carry_q[3]`` meets the split sum in stage 5, where the fraction's carry
selects the quotient. The split keeps the longest carry of stage 4 at 30 bits
instead of 44. The overflow test looks at
the truncated quotient (at least 0xFFFF, or 0xFFFE with a round-up) so that it
does not wait for the increment. Stage 6 is reset and drives zero data between
beats.

Sorter and sums
~~~~~~~~~~~~~~~

The sorter has 12 cells with the key {valid, pt}. A cell keeps its entry while
its key is at least the new one, takes the new jet when the cell above keeps,
and takes the entry above otherwise. Equal keys thus stay in input order, and a
zero-pt jet outranks an empty cell. An END copies the cells and the count into
``list_o`` and clears them at the same edge, so a jet of the next event can
follow directly. ``Cells`` is a parameter for the formal harness.

=====  ========================================================  ======================
Stage  Work                                                      Registers of note
=====  ========================================================  ======================
1      sorter insert or list copy, and for the sums the cuts,    ``cell_q``, ``list_o``,
       quadrant and sine and cosine lookups (two ROM copies)     ``cut_q``
2      pt times the magnitudes of cos and sin (16 x 15)          ``product_q``,
                                                                 ``list_q[0]``
3      round at bit 14 and apply the sign                        ``term_q``,
                                                                 ``list_q[1]``
4      JET: accumulate with saturation. END: take the sums into  ``ht_q``, ``mhtx_q``,
       the record and clear them                                 ``summary_q[0]``
5      record delay                                              ``summary_q[1]``
6      summary stream, zero between records                      ``sum_data_o``
=====  ========================================================  ======================

The END and the last jet of its event can be one cycle apart, and the
accumulator that the END reads in stage 4 already holds that jet. The cuts read
the threshold registers directly, which is safe because they can change only
while CONFIG_ACTIVE is set.

Table bus and table storage
---------------------------

``rjec_regs`` drives ``table_req_t`` (table id, ``we``, ``re``, an 11-bit entry
address and 20 bits of write data) in the first access cycle of a table
transfer and zero otherwise. The bus is combinational from the APB inputs.
Every owner decodes its own id and entry range, and answers a read on its
``table_rdata_o`` in the next cycle with zero in every other cycle. ``rjec_top``
ORs the five answers, and ``rjec_regs`` masks the result to the value bits of
the table read and ORs it into PRDATA.

================  =====================  ==================  ==================================
Table             Owner                  Shape               Storage with the macros
================  =====================  ==================  ==================================
eta edges         ``rjec_bin_search``    65 x 12 signed      flops
inverse widths    ``rjec_bin_search``    64 x 16             flops
pile-up factors   ``rjec_pileup``        64 x 16             flops
knots             ``rjec_logpt``         5 RAMs of 64 x 16   flops (model, no macro shape)
residual grid     ``rjec_residual``      4 RAMs of 512 x 16  2 ``fakeram_512x8`` per bank
coefficients      ``rjec_horner``        5 RAMs of 256 x 20  1 ``fakeram7_256x32`` per power
================  =====================  ==================  ==================================

The flop tables are read through wide multiplexers by the datapath at any time.
The RAM tables sit behind ``rjec_ram_sp``, a one-port RAM with a registered
read, no reset and no write mask. A write leaves the read register as it was,
which is how the macros behave, and the model does the same.

Without ``RJEC_ASAP7_MACROS`` every instance is the behavioural model. With it
defined (``make synth`` defines it), a RAM of depth 512 and a width that is a
multiple of 8 becomes Width / 8 slices of ``fakeram_512x8``, and a RAM of
depth 256 and at most 32 bits becomes one ``fakeram7_256x32`` with the write
data zero-extended and the read data truncated. Any other shape keeps the model
and synthesizes to flops, which is what happens to the knots. The full build
therefore holds eight ``fakeram_512x8`` and five ``fakeram7_256x32``, and 12
bits of every coefficient word are unused.

The mantissa and sine tables are constants. ``rtl/gen/gen_roms.py`` (``make
roms``) writes them as case statements in ``rjec_mantissa_rom`` and
``rjec_trig_rom``, which synthesize to logic. Changes go into the
generator.

Loader and datapath
~~~~~~~~~~~~~~~~~~~

Each RAM port is shared. The enable is the OR of the loader hit and the
datapath read, and the loader selects the address when it hits. The datapath
enables a read only for a JET beat at the reading stage (knots in log-pt stage
3, coefficients in Horner stages 1, 3, 6, 9 and 12, residual banks in stage 1).
JET beats come only from run-mode events. The loader gets a request only while
CONFIG_ACTIVE is set, and CONFIG_ACTIVE rises only after the last run-mode beat
has left the summary output, so the two never meet.

This is checked at every RAM, by ``KnotPortShared_A`` in each knot RAM and
``LoadMeetsRead_A`` in each coefficient RAM and residual bank, and at the bus by
``TableWhileRunning`` in ``rjec_regs``. The flop tables have no port to share.
The same rule keeps them stable under every beat in flight.

Build options
-------------

``rjec_top`` has two parameters, and ``make lint`` and ``make elab`` check all
four combinations (``full``, ``no_pileup``, ``no_residual``, ``bare``).

* ``PileupPresent = 0`` replaces ``rjec_pileup`` with a 4-deep
  ``rjec_beat_delay``. At its input ``pt_sub`` is set to the input pt and
  ``sub_zero`` to 0. The factor window is unmapped in ``rjec_regs`` and the
  unit's read data is tied to zero.
* ``ResidualPresent = 0`` drops ``rjec_residual`` and drives the constant
  16384 (1.0) into the apply input. No delay line is needed because the
  residual runs beside the Horner evaluator and adds no depth. The grid window
  is unmapped.

BUILD_OPTIONS reads ``{ResidualPresent, PileupPresent}``. The latencies are
the same in all four builds.

Reset and modes
---------------

Reset
~~~~~

``rst_ni`` resets flops asynchronously. Its release must be synchronous to
``clk_i`` and is done by the integrator's synchronizer, and the block has none
of its own. The timing constraints treat ``rst_ni`` as a false path.

The reset flops are the control state: framer event state and CRC register,
every beat ``valid`` and ``is_end``, the residual control and output pad, the
sorter cells and count, the sums accumulators, both output streams, every
register of ``rjec_regs`` and the table read-return registers. Beat payloads,
datapath intermediates, the captured header fields, the flop tables and the
RAMs have no reset. Table contents are therefore undefined after power-up and
may be damaged by a reset that meets a write or read.

CONFIG_ACTIVE and the drain count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset sets ``mode_q`` to 0 and ``config_active_q`` to 1. A MODE = 1 write
clears CONFIG_ACTIVE at its own edge. With MODE at 0, CONFIG_ACTIVE rises once
the block is not draining, where draining is a run-mode event open in the
framer or a non-zero drain count ``drain_q``.

The drain count is reloaded with ``DrainCycles`` = S - 2 + 1 = 42 in every
cycle in which a run-mode event is open or a run-mode beat sits in the framer's
beat register, and counts down otherwise. For a last run-mode event closed at
edge t its END enters the beat register at t + 1, the count is reloaded at t + 2 and reaches zero at
t + 44, and CONFIG_ACTIVE rises at t + 45. The summary is sampled at t + 43, so
the rise comes two edges after it. STATUS bit 2 reads the draining term.

The mode race at a header's edge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The framer takes the mode of an event from ``word_run_q``, which sampled
``mode_q`` together with the header. A MODE write that takes effect at the
header's edge therefore applies from the next header.

The rise of CONFIG_ACTIVE tests ``mode_q`` as it stood before the edge, not
the value being written. A MODE = 0 write can meet a run-mode header at the
same edge E, and the framer shows that event as open only in the cycle after
E. Testing the old mode keeps CONFIG_ACTIVE low at E, and from E + 1 the open
event holds it low.

APB slave
~~~~~~~~~

An access is taken only when ``setup_q`` shows that its setup phase was seen,
with PSEL high and PENABLE low in the previous cycle. A transfer that was in
its access phase when reset was asserted is not taken after release. PREADY
then stays low until the master starts a new transfer, so the master must be
reset with the block.

The access checks and the register and table decode are evaluated in the
first access cycle and take effect at the edge that ends it. PREADY, PSLVERR
and the register read data are registered at that edge. Table read data
arrives from its owner in the second cycle and is merged into PRDATA without a
register.

Counters
~~~~~~~~

The framer registers its fault pulses (``events_q``), and ``rjec_regs``
registers them once more (``event_pulse``) before it adds them, so a fault of
the word sampled at edge t reaches its counter at edge t + 3, as the interface
specification gives. A clear at the same edge as an increment loads the counter
with that increment.

Assertions
----------

The macros in ``rjec_assert.svh`` sample at ``clk_i``, are disabled while
``rst_ni`` is low and compile to nothing under ``SYNTHESIS``. Names inside
generate loops are shown with their scope. Checks marked (s) use helper logic
that exists only in simulation.

===================  ====================================  ===========================================================
Module               Assertion                             Checks
===================  ====================================  ===========================================================
``rjec_crc64``       RestartEnabled_A                      a restart comes with an enable
``rjec_crc64``       CrcKnown_A                            the CRC register is known
``rjec_framer``      OneClose_A                            at most one of trailer, header and timeout closes the event
``rjec_framer``      ForwardedLimit_A                      at most 64 jets are forwarded
``rjec_framer``      JetInsideEvent_A                      a JET beat comes from an open event
``rjec_framer``      BeatValidKnown_A                      beat valid is known
``rjec_framer``      RunBeatValid_A                        a run beat is a valid beat
``rjec_framer``      IndexIncreasing_A (s)                 jet indexes rise within an event
``rjec_framer``      FirstIndexZero_A (s)                  the first jet of an event has index 0
``rjec_bin_search``  BeatControlKnown_A                    output valid and end are known
``rjec_bin_search``  EtaWeightRange_A                      eta weight at most 4096
``rjec_pileup``      BeatControlKnown_A                    output valid and end are known
``rjec_pileup``      PtSubAbovePt_A                        ``pt_sub`` never exceeds an unsaturated pt
``rjec_logpt``       g_knot[m].KnotPortShared_A            loader and datapath never share a knot RAM
``rjec_logpt``       BeatControlKnown_A                    output valid and end are known
``rjec_logpt``       UWeightRange_A                        log-pt weight at most 4096
``rjec_logpt``       SegmentRange_A                        segment at most 3
``rjec_horner``      g_coef[p].LoadMeetsRead_A             loader and datapath never share a coefficient RAM
``rjec_horner``      ResponseInRange_A                     response within 0 to 2^20 - 1
``rjec_horner``      BeatControlKnown_A                    output valid and end are known
``rjec_horner``      TableRdataKnown_A                     table read data is known
``rjec_horner``      ResponseKnown_A                       the response of an output JET is known
``rjec_residual``    g_bank[b].LoadMeetsRead_A             loader and datapath never share a grid bank
``rjec_residual``    InputInRange_A                        weights at most 4096 and ``u_cell`` at most 30
``rjec_residual``    ResidualKnown_A                       the output is known
``rjec_residual``    TableRdataKnown_A                     table read data is known
``rjec_residual``    ResidualInCornerRange_A (s)           the result lies within the four values read
``rjec_apply``       ValidKnown                            jet stream valid is known
``rjec_apply``       ValidMatchesResult                    stream valid equals result valid
``rjec_apply``       LastMatchesResult                     TLAST exactly on an END
``rjec_apply``       FullScaleOnlyWhenFlagged              0xFFFF only with saturated or overflow
``rjec_apply``       UnflaggedBelowFullScale               an unflagged pt is at most 0xFFFE
``rjec_apply``       FlaggedIsFullScale                    saturated or overflow gives 0xFFFF
``rjec_apply``       OverflowOnSaturated                   never both saturated and overflow
``rjec_apply``       DataWithoutValid                      data is zero while valid is low
``rjec_sorter``      g_check[k].EmptyEntryNotZero          an empty list entry is all zero
``rjec_sorter``      g_check[k].g_order.ListOrdered        list keys do not rise with k
``rjec_sorter``      g_check[k].g_order.CellsOrdered       cell keys do not rise with k
``rjec_sorter``      ListValidKnown                        list valid is known
``rjec_sorter``      CountMatchesEntries                   list count equals the valid entries
``rjec_sorter``      CountMatchesCells                     cell count equals the valid cells
``rjec_sums``        SumValidKnown                         summary valid is known
``rjec_sums``        LastWithValid                         TLAST equals TVALID
``rjec_sums``        ListWithEnd                           the list arrives with the END
``rjec_sums``        ListCountInRange                      list count at most 12
``rjec_sums``        HtWithinMax                           HT stays within 2^20 - 1
``rjec_sums``        JetAndEndTogether                     never a JET and an END together in stage 3
``rjec_sums``        DataWithoutValid                      data is zero while valid is low
``rjec_regs``        ApbSelKnown                           PSEL is known
``rjec_regs``        ApbEnableKnown                        PENABLE is known
``rjec_regs``        ApbEnableWithoutSel                   PENABLE only with PSEL
``rjec_regs``        ApbSetupFirst                         a new transfer starts with a setup phase
``rjec_regs``        ApbAccessFollows                      an open transfer goes on to its access phase
``rjec_regs``        ApbAddressHeld                        address and direction are held
``rjec_regs``        ApbProtHeld                           PPROT is held
``rjec_regs``        ApbWriteHeld                          write data and strobes are held
``rjec_regs``        ReadyOutsideAccess                    PREADY only in an access phase
``rjec_regs``        TableWriteAndRead                     never a table write and read together
``rjec_regs``        TableWhileRunning                     no table request while CONFIG_ACTIVE is clear
``rjec_regs``        TableIdWithoutAccess                  the table id is set exactly with a request
``rjec_regs``        g_counter_checks[k].CounterMonotonic  a counter falls only when cleared
``rjec_regs``        ConfigActiveRise (cover)              CONFIG_ACTIVE rises
``rjec_regs``        TableWrite (cover)                    a table write
``rjec_regs``        TableRead (cover)                     a table read
``rjec_regs``        ClearMeetsIncrement (cover)           a clear meets an increment
``rjec_top``         JetValidKnown_A, SumValidKnown_A      both stream valids are known
``rjec_top``         ReadyKnown_A                          PREADY is known
``rjec_top``         JetLastWithValid_A                    TLAST of the jet stream only with TVALID
``rjec_top``         SumLastIsValid_A                      TLAST of the summary equals its TVALID
``rjec_top``         SummaryFollowsEnd_A                   an end beat has its summary 6 cycles later
``rjec_top``         SummaryHasEnd_A                       a summary has an end beat with its BX id 6 cycles earlier
``rjec_beat_delay``  ValidKnown_A                          the delayed beat's valid is known
``rjec_ram_sp``      AddressInRange_A (immediate)          every access is inside the RAM
===================  ====================================  ===========================================================

Timing notes
------------

The clock is 480 MHz (2,083 ps). No stage chains two multiplies, and a
multiply is never followed in its stage by an add or compare, apart from the
rounding constant that the Horner low partial product carries.

* Horner steps carry the widest product, 28 x 17 bits. It is split at bit 14
  into a signed 14 x 17 and a non-negative 15 x 17 partial product, summed and
  shifted in the next stage, and the coefficient add and 28-bit saturation
  take a third stage. The partial products are the tightest stage in the
  synthesis result below.
* The apply stage splits 16 x 20 into two 16 x 10 products and 36 x 16 into
  two 36 x 8 products, each followed by a sum stage. The second sum is split
  at the rounding point with the quotient formed for both carries. The
  overflow test runs beside the rounding increment.
* The bin search keeps the 63 compares and the group counts in stage 1 and the
  final count in stage 2. Stage 3 is a 64-to-1 select of 12-bit edges followed by
  a 13-bit subtract.
* The CRC is one XOR tree per bit over the word and the old register. The
  seeded and the running update are built in parallel, and the late header
  decode selects between them after the trees.
* Some loops cannot be pipelined and close in one cycle. These are the framer
  event state and the CRC register, the sorter cells (12 compares of 17-bit
  keys and a 3-to-1 select per cell), the sums accumulators, the 32-bit
  counters and the drain count.
* RAM outputs feed logic without a register. The c4 output goes straight into
  the first Horner multiplier, each later coefficient into its add and
  saturation, and the residual banks into the corner select and subtract. The
  macro clock-to-output time lands in these stages.
* The table bus is combinational from the APB port to the write enables of
  the flop tables and to the enables and address selects of the RAMs. PRDATA
  is combinational from the RAM read registers through the answer select and
  the OR. Both are timed against the port delays of the constraints, a quarter
  of the period each.

``make synth`` (full build, macros on, slow corner, see tools/ for how it is
run) reports 69,859 cells, of which 18,936 are registers, an area of 13,688.9
in library units, and the clock of 2,083 ps met with 3 ps to spare by its
estimate of the layout. Its latest path runs into the low partial product of
Horner step 4 (``g_step[3]``). Synthesis also reports that the clock is loose,
that it spends spare time on area and that a build for speed would have about
765 ps to spare, so the small slack is not a measure of the margin. The
netlist holds the 13 macros listed above. ``make pnr`` lays the whole block
out and meets setup and hold at both corners; the README gives its figures.
