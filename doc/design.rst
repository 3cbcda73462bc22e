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

``event_open_o`` follows the input register at once. A good header there
counts as an open event, and a closing trailer there or a timeout as a
closed one, so STATUS bit 1 changes at the edge at which the close is
sampled.
``run_event_open_o`` counts such a header too, but it keeps a run-mode event
open through its closing word, and the drain count in the register block
takes over from there. ``run_beat_o`` marks a forwarded jet or the END of a
run-mode event in the beat register.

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
4, 7, 10, 13  add the coefficient times 64, saturate to 28 bits    ``acc_q``
14            ``(acc + 32) >> 6``, clamp to 0 to 2^20 - 1          ``beat_o``
============  ===================================================  ======================

The first accumulator is the RAM 4 output shifted up by six, with no register
in between. A beat enters through a 1-deep delay. Each step then holds it on a
1-deep ``read_beat`` line and a 2-deep line to the next ``mul_beat``, so every
step reads its coefficient one stage before its add.

``response_clamped`` is set by the clamp in stage 14 alone. The interface
specification also flags a saturated step, but every jet that saturates a
step rounds outside the response range and is clamped there, so the steps
carry no flag of their own. The Horner proof (Formal proofs, Horner inner
clamp) shows this for every x and every coefficient.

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
4      sum, split at bit 30: fraction with carry out,       ``half_q``, ``sticky_q``,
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
``TableWhileRunning_A`` in ``rjec_regs``. The flop tables have no port to share.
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
of its own. The constraints time the release from the clock tree on (see
Constraints under Timing notes), so recovery and removal are checked at both
corners.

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
that exists only in simulation. Labels end in ``_A`` for assertions and ``_C``
for covers, and the proofs add ``_M`` for assumptions and ``_L`` for lemmas.

===================  ======================================  ===========================================================
Module               Assertion                               Checks
===================  ======================================  ===========================================================
``rjec_crc64``       RestartEnabled_A                        a restart comes with an enable
``rjec_crc64``       CrcKnown_A                              the CRC register is known
``rjec_framer``      OneClose_A                              at most one of trailer, header and timeout closes the event
``rjec_framer``      ForwardedLimit_A                        at most 64 jets are forwarded
``rjec_framer``      JetInsideEvent_A                        a JET beat comes from an open event
``rjec_framer``      BeatValidKnown_A                        beat valid is known
``rjec_framer``      RunBeatValid_A                          a run beat is a valid beat
``rjec_framer``      IndexIncreasing_A (s)                   jet indexes rise within an event
``rjec_framer``      FirstIndexZero_A (s)                    the first jet of an event has index 0
``rjec_bin_search``  BeatControlKnown_A                      output valid and end are known
``rjec_bin_search``  EtaWeightRange_A                        eta weight at most 4096
``rjec_pileup``      BeatControlKnown_A                      output valid and end are known
``rjec_pileup``      PtSubAbovePt_A                          ``pt_sub`` never exceeds an unsaturated pt
``rjec_logpt``       g_knot[m].KnotPortShared_A              loader and datapath never share a knot RAM
``rjec_logpt``       BeatControlKnown_A                      output valid and end are known
``rjec_logpt``       UWeightRange_A                          log-pt weight at most 4096
``rjec_logpt``       SegmentRange_A                          segment at most 3
``rjec_horner``      g_coef[p].LoadMeetsRead_A               loader and datapath never share a coefficient RAM
``rjec_horner``      ResponseInRange_A                       response within 0 to 2^20 - 1
``rjec_horner``      BeatControlKnown_A                      output valid and end are known
``rjec_horner``      TableRdataKnown_A                       table read data is known
``rjec_horner``      ResponseKnown_A                         the response of an output JET is known
``rjec_residual``    g_bank[b].LoadMeetsRead_A               loader and datapath never share a grid bank
``rjec_residual``    InputInRange_A                          weights at most 4096 and ``u_cell`` at most 30
``rjec_residual``    ResidualKnown_A                         the output is known
``rjec_residual``    TableRdataKnown_A                       table read data is known
``rjec_residual``    ResidualInCornerRange_A (s)             the result lies within the four values read
``rjec_apply``       ValidKnown_A                            jet stream valid is known
``rjec_apply``       ValidMatchesResult_A                    stream valid equals result valid
``rjec_apply``       LastMatchesResult_A                     TLAST exactly on an END
``rjec_apply``       FullScaleOnlyWhenFlagged_A              0xFFFF only with saturated or overflow
``rjec_apply``       UnflaggedBelowFullScale_A               an unflagged pt is at most 0xFFFE
``rjec_apply``       FlaggedIsFullScale_A                    saturated or overflow gives 0xFFFF
``rjec_apply``       OverflowOnSaturated_A                   never both saturated and overflow
``rjec_apply``       DataWithoutValid_A                      data is zero while valid is low
``rjec_sorter``      g_check[k].EmptyEntryNotZero_A          an empty list entry is all zero
``rjec_sorter``      g_check[k].g_order.ListOrdered_A        list keys do not rise with k
``rjec_sorter``      g_check[k].g_order.CellsOrdered_A       cell keys do not rise with k
``rjec_sorter``      ListValidKnown_A                        list valid is known
``rjec_sorter``      CountMatchesEntries_A                   list count equals the valid entries
``rjec_sorter``      CountMatchesCells_A                     cell count equals the valid cells
``rjec_sums``        SumValidKnown_A                         summary valid is known
``rjec_sums``        LastWithValid_A                         TLAST equals TVALID
``rjec_sums``        ListWithEnd_A                           the list arrives with the END
``rjec_sums``        ListCountInRange_A                      list count at most 12
``rjec_sums``        HtWithinMax_A                           HT stays within 2^20 - 1
``rjec_sums``        JetAndEndTogether_A                     never a JET and an END together in stage 3
``rjec_sums``        DataWithoutValid_A                      data is zero while valid is low
``rjec_regs``        ApbSelKnown_A                           PSEL is known
``rjec_regs``        ApbEnableKnown_A                        PENABLE is known
``rjec_regs``        ApbEnableWithoutSel_A                   PENABLE only with PSEL
``rjec_regs``        ApbSetupFirst_A                         a new transfer starts with a setup phase
``rjec_regs``        ApbAccessFollows_A                      an open transfer goes on to its access phase
``rjec_regs``        ApbAddressHeld_A                        address and direction are held
``rjec_regs``        ApbProtHeld_A                           PPROT is held
``rjec_regs``        ApbWriteHeld_A                          write data and strobes are held
``rjec_regs``        ReadyOutsideAccess_A                    PREADY only in an access phase
``rjec_regs``        TableWriteAndRead_A                     never a table write and read together
``rjec_regs``        TableWhileRunning_A                     no table request while CONFIG_ACTIVE is clear
``rjec_regs``        TableIdWithoutAccess_A                  the table id is set exactly with a request
``rjec_regs``        g_counter_checks[k].CounterMonotonic_A  a counter falls only when cleared
``rjec_regs``        ConfigActiveRise_C                      CONFIG_ACTIVE rises
``rjec_regs``        TableWrite_C                            a table write
``rjec_regs``        TableRead_C                             a table read
``rjec_regs``        ClearMeetsIncrement_C                   a clear meets an increment
``rjec_top``         JetValidKnown_A, SumValidKnown_A        both stream valids are known
``rjec_top``         ReadyKnown_A                            PREADY is known
``rjec_top``         JetLastWithValid_A                      TLAST of the jet stream only with TVALID
``rjec_top``         SumLastIsValid_A                        TLAST of the summary equals its TVALID
``rjec_top``         SummaryFollowsEnd_A                     an end beat has its summary 6 cycles later
``rjec_top``         SummaryHasEnd_A                         a summary has an end beat with its BX id 6 cycles earlier
``rjec_beat_delay``  ValidKnown_A                            the delayed beat's valid is known
``rjec_ram_sp``      AddressInRange_A (immediate)            every access is inside the RAM
===================  ======================================  ===========================================================

The properties of the framer, sorter and Horner proofs are also bound into
those units in every simulation. They are listed in the Formal proofs note.

Timing notes
------------

The clock is 480 MHz (2,083 ps). No stage chains two multiplies, and a
multiply is never followed in its stage by an add or compare, apart from the
rounding constant that the Horner low partial product carries.

* Horner steps carry the widest product, 28 x 17 bits. It is split at bit 14
  into a signed 14 x 17 and a non-negative 15 x 17 partial product, summed and
  shifted in the next stage, and the coefficient add and 28-bit saturation
  take a third stage.
* The apply stage splits 16 x 20 into two 16 x 10 products and 36 x 16 into
  two 36 x 8 products, each followed by a sum stage. The second sum is split
  at the rounding point with the quotient formed for both carries. The
  overflow test runs beside the rounding increment. The high 36 x 8 product
  in stage 3 holds the latest path of the synthesis result below and of the
  routed block at the slow corner.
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
  the OR. Both are timed against the port delays below.

Constraints
~~~~~~~~~~~

``syn/rjec.sdc`` is read once for synthesis and placement. The layout reads
it again before the clock tree is built (``syn/cts_constraints.tcl`` sets
``tree_stage``), and from then on the ports and the reset follow the tree.
The file only names the design. The clock, the uncertainty, the port
reference and the port and reset model below are in
``syn/rjec_timing.sdc``, which the companion blocks' constraints source too.

================  ============================================  ==============================================
Item              Synthesis and placement                       From the clock tree on
================  ============================================  ==============================================
``clk``           ideal, 250 ps latency for the expected tree   propagated
Port clock        virtual ``clk_ports``, 250 ps source latency  ``clk`` at the clock pin of ``u_regs.pready_q``
Data ports        max 520.75 ps, min 20 ps                      max 520.75 ps, min 20 ps
``rst_ni``        false path                                    max 520.75 ps, min 20 ps
Uncertainty       setup 50 ps, hold 5 ps                        setup 50 ps, hold 5 ps
================  ============================================  ==============================================

Every input and output has its own min and max delay, and the max is a quarter
of the period. We assume that the neighbours' registers sit behind a tree like
ours. Before the tree, the virtual clock carries the expected tree delay as a
source latency, because a network latency on a virtual clock is dropped when
the clocks are propagated. From the tree on, the ports count from ``clk`` at
the clock pin of the register that drives ``apb_pready_o``, which stands for
a neighbour's register and follows the tree at each corner. The timer traces
that register back from the port, so no synthesized name is looked up. A
single virtual-clock latency for both corners made the output hold checks at
the fast corner some 200 ps too strict. The constraints stop with an error
unless the trace ends at exactly one register.

The setup uncertainty covers cycle jitter and the error of the tree and wire
estimates. A hold check compares launch and capture at one edge, so jitter
does not count, and the skew is part of the propagated clock. The hold
uncertainty therefore keeps only the wire and crosstalk error left after
routing. Hold repair aims 20 ps past it (``HOLD_SLACK_MARGIN``).

``rst_ni`` comes from the integrator's synchronizer, a register on ``clk_i``
like the sources of the data inputs. Its net is buffered only at placement,
so it is a false path until then and takes the data ports' delays from the
tree on.

Synthesis and layout
~~~~~~~~~~~~~~~~~~~~

``make synth`` (full build, macros on, slow corner, see tools/ for how it is
run) reports 70,104 cells, of which 18,927 are registers, an area of 13,702.6
in library units, and the clock of 2,083 ps met with 34 ps to spare by its
estimate of the layout. Synthesis also reports that the clock is loose, that
it spends spare time on area and that a build for speed would have about
629 ps to spare, so the small slack is not a measure of the margin. The
netlist holds the 13 macros listed above.

``make pnr`` synthesizes the block again, lays it out at the slow (WC) and
fast (BC) corners and checks the result. The layout check fails on an
unrouted net, a router DRC violation, a port without both a min and a max
delay, or negative setup, hold, recovery or removal slack at either corner.
The routed netlist is proved equivalent to the synthesized one and to the
RTL, both netlists must leave reset from an unknown state with every control
output known, and the throughput test runs on the synthesized netlist. The
Sign-off note gives the figures, from a run on the current RTL.

Cone finder
-----------

The cone finder (``rjec_cone_top``) is a second block with its own ports,
clocked at 480 MHz like the engine. It is not one pipeline. The framer and the
sorter work word by word, the search then spends a fixed 66 edges on each
event while the sorter collects the next one, and the results wait in a queue
of four entries until the record writers send them. Nothing stalls and none of
the streams has ``TREADY``, so every edge in this section is a property of the
structure. Word formats, search rules and the register map are in the cone
finder interface specification. The candidate stream's word formats, widths
and framer beats are in ``rjec_cand_pkg``, which the finder shares with every
block that reads the stream. The finder's own widths, limits and schedule
figures are in ``rjec_cone_pkg``, which builds its types from the shared ones.

The framer keeps an 8-bit cycle count (``cycle_q``) that serves as the time
base. Each event carries the count at its header (``header_time``), and the
sorter and the results queue take ages from it modulo 256. No age that is
compared reaches 256, so the wrap does no harm.

Block diagram
~~~~~~~~~~~~~

Depths are in edges. Units marked (S) read the search registers. The sorter
also reads the search's free flag and the queue's full flag and tail entry,
which are not drawn.

::

     s_axis_cand                                        APB4
         |                                                |
         v                                                v
    +------------+  fault pulses                  +------------------+
    | framer   2 |------------------------------->| rjec_cone_regs   |
    +------------+                                | search registers,|
      | candidate and close beats,                | counters         |
      | cycle count                               +------------------+
      v                                             ^           |
    +------------+  overrun count                   |           | search
    | sorter   1 |----------------------------------+           v registers
    | 64 cells   |                                       every unit marked (S)
    +------------+
      |        |  allocation, hand-off
      |        +-----------------------------+
      | cells, hand-off                      |
      v                                      v
    +-------------------------+  writes, +-------------------+
    | search   66 per event   |  done    | results queue (S) |
    | (S) buffer, copy        |--------->| 4 entries         |
    | jet engine, 64 dR2      |          +-------------------+
    | tau engine, 64 dR2      |              | head       | head
    +-------------------------+              v            v
                                        +--------+   +--------+
                                        | jet    |   | tau    |
                                        | writer |   | writer |
                                        +--------+   +--------+
                                           |            |
                                           v            v
                                       m_axis_jet   m_axis_tau

Schedule
~~~~~~~~

The table follows an event whose header is sampled at edge t_h. A candidate
or trailer of the event is sampled at t, its close reaches the sorter at
c = t + 2, and the event is handed off to the search at h. A close that finds
the search free hands off at h = c. A held event is handed off at the first
edge at which the search is free. Jet iterations are numbered i = 0 to 15 and
tau iterations i = 0 to 7.

==========================  ==============  ===================================================
Edge                        Unit            Action
==========================  ==============  ===================================================
t_h                         framer          header in the input register
t_h + 1                     framer          event open, ``age_q`` at 1, header fields and
                                            ``header_time_q`` captured, CRC seeded
t                           framer          candidate or trailer in the input register
t + 1                       framer          candidate beat (``cand_q``) or close beat
                                            (``context_q``), fault pulses (``faults_q``)
t + 2                       sorter          candidate inserted, or the close takes the sorter
                                            steps and, if complete, a results-queue entry
h                           search          process buffer, seed masks, register copy and
                                            occupancy loaded, ``JET_AREA`` copied into the
                                            entry, entry SEARCHING
h + 1 + 4i                  search          S0, seed of iteration i registered
h + 2 + 4i                  search          S1, broadcast seed eta and phi registered
h + 3 + 4i                  search          S2, magnitudes registered in every dR2 unit
h + 4 + 4i                  search          S3, member masks and the clustered or in-tau mask
                                            registered
h + 5 + 4i to h + 8 + 4i    search          sums, three adder levels and the saturation
h + 9 + 4i                  results queue   jet i and tau i written into the entry
h + 37                      results queue   tau 7 written, the last tau
h + 65                      search          last read of the process buffer, by the first sums
                                            stage of jet iteration 15
h + 66                      search          search free, earliest next hand-off
h + 69                      results queue   jet 15 written, entry DONE
t_h + 147                   results queue   soon flag of the entry set
t_h + 148                   results queue   start register set, the entry's header word staged
                                            in the jet writer
t_h + 149                   writers         first words loaded, jet CRC seeded with the header
t_h + 150                   ports           jet header and tau 0 (or the END word) transferred
t_h + 150 + n_jets          jet writer      trailer loaded with the inverted CRC
t_h + 151 + n_jets          port            jet trailer transferred
t_h + 150 + n_taus          port            tau END word transferred
==========================  ==============  ===================================================

The entry is freed at the edge that loads the last word of the longer record,
and a close can take it from the next edge on.

A close reaches the sorter at an age of at most 74, and a held event older
than 74 is dropped rather than handed off. Every hand-off is therefore at
h <= t_h + 74, jet 15 is written by t_h + 143, and the entry is DONE at least
five edges before its start register is set. The two engines always run all 16 and 8
iterations. An iteration past the limit or without an eligible seed writes
its result with ``found`` clear.

The sums of the last jet iterations run on after the next hand-off at h + 66.
They no longer read the buffer, and each write carries its own entry. The
next event's first write comes at h + 75, after this event's last.

Framer
~~~~~~

The framer (``rjec_cand_framer``) is a shared leaf in ``rtl/``, used as it
is by every block that reads the candidate stream. It is built like the
engine's framer, with the timeout fixed at 72 and no modes. Stage 1 is the input register, and every decision is made from it in
one cycle and lands in stage 2.

=====  ================================================  ==========================
Stage  Work                                              Registers of note
=====  ================================================  ==========================
1      input word, valid and last                        ``word_q``, ``word_valid_q``,
                                                         ``word_last_q``
2      word checks, close decisions, age, received       ``state_q``, ``age_q``,
       count, over-length, CRC, open pulse, candidate    ``received_q``, ``crc_q``,
       and close beats, fault pulses                     ``open_q``, ``cand_q``,
                                                         ``context_q``, ``faults_q``
3      fault pulses delayed once more                    ``u_fault_delay``
=====  ================================================  ==========================

A good header loads ``age_q`` with 1, because the next word in the input
register is one edge older than the header. The age stops at 72. At that age
the event is closed by the timeout (``close_timeout``) unless the word in the
input register is a good trailer or header, and any other word there is
treated as outside the event, so it is stray.

The close beat carries the event context (``event_context_t``). It contains
the header fields, ``header_time``, the received count and the over-length,
length and CRC flags (``frame_flags_t``). The overrun flag is not part of it,
because only the results queue knows it, and the tau writer adds it to the
END word. Weight and z0 of a candidate are dropped at the framer.

The open pulse (``open_o``) marks every good header, also one that closes the
previous event at the same beat, with the timing of the candidate and close
beats. The sorter empties its cells at every close and release and does not
need it, so the finder's top only checks it against the beats.

The received count is 7 bits and never saturates, since the timeout closes an
event after at most 71 words. The over-length flag is set by the 65th
candidate. The CRC is ``rjec_crc64``, restarted on a good header and advanced
on every further word of the event except a good trailer, which is compared
with the inverted register.

Sorter
~~~~~~

The sorter holds 64 cells of ``cell_t`` (valid, particle id, phi, eta and pt)
ordered by the 17-bit key {valid, pt}. A new candidate is broadcast to every
cell. A cell keeps its entry while its key is at least the new key, takes the
candidate when the cell above keeps, and takes the entry above otherwise. With
all cells full, the lowest cell falls out or the candidate is lost.

=====  =====================================================  ==========================
Stage  Work                                                   Registers of note
=====  =====================================================  ==========================
1      the four sorter steps, insertion or clear,             ``cell_q``, ``held_q``,
       hand-off and allocation driven to the search and       ``held_entry_q``,
       the queue without a register                           ``held_time_q``,
                                                              ``blocked_q``, ``overrun_q``
2      overrun mark of an age drop that met a close           ``drop_pending_q``,
       hand-off                                               ``drop_entry_q``
=====  =====================================================  ==========================

A complete close that is not an overrun is held when it cannot hand off,
because the search is busy or has just been taken by a release. The sorter
keeps its cells and stores its entry and header time, and the held event is
released at the first edge at which the search is free. Its age there is taken from the cycle
count and ``held_time_q``. Above ``StartLimit`` (74) the release is an age
drop, which empties the cells and marks the entry as an overrun without a
search. A candidate that arrives while an event is held is dropped and sets
``blocked_q``. The later candidates of that event are dropped as well, and
its close is an overrun. Any close clears ``blocked_q``.

The hand-off port (``handoff_t``) carries ``valid``, ``search`` and the entry.
With ``search`` set it loads the search. With ``search`` clear it only marks
the entry as an overrun in the results queue. The sorter's overrun count
(``overrun_q``, 0 to 2) adds one for an age drop and one for an overrun or
queue-full close at the same edge.

Several steps can fall on one edge. The hardware resolves them as follows.

=====================================  =========================================================
Same edge                              Result
=====================================  =========================================================
held event handed off, and a           The buffer takes the held cells. The cells are cleared
candidate                              and a candidate of an unblocked event goes into cell 0.
age drop and a candidate               The cells are cleared and a candidate of an unblocked
                                       event goes into cell 0.
held event handed off, and an          The search has just been taken, so the close is held.
unblocked complete close               Its cells are empty, because any candidate of its own
                                       would have blocked it.
age drop and a complete close that     The close hands off at that edge and its cells reach
is not blocked                         the search as zeros (``cells_o`` is forced to zero). The
                                       drop's overrun mark goes out on the hand-off port one
                                       edge later from ``drop_entry_q``, when the search is
                                       busy and nothing else uses the port.
age drop and a blocked or              Both are counted, and the overrun count is 2.
queue-full close
held event handed off or dropped,      The cells are cleared once.
and an incomplete close
held event and any close while the     The cells are kept. A complete close takes an entry as
search is busy                         an overrun, and a queue-full or incomplete close leaves
                                       the sorter as it is.
=====================================  =========================================================

The closing event in the fourth row has no candidates. While the older event
was held, each of them would have been dropped and would have blocked the
close, and a blocked close is an overrun. The cells at that edge still hold
the dropped event, which is why they are masked. A close hand-off uses the
tail entry (``alloc_entry_i``), a release the held entry, and the late mark
the dropped entry. Each case has a cover point in ``rjec_cone_sorter``
(``HandoffWithCand_C``, ``DropWithCand_C``, ``HeldAtHandoff_C``,
``DropThenSearch_C``, ``TwoOverruns_C``, ``HandoffWithClose_C``,
``DropWithClose_C``, ``HeldOverrun_C``, ``QueueFullWhileHeld_C`` and
``IncompleteWhileHeld_C``).

Search
~~~~~~

The search (``rjec_cone_search``) holds the process buffer, the register copy
and the occupancy count, and runs the jet engine and the tau engine side by
side on the same buffer. At a hand-off with ``search`` set it loads:

* the 64 cells into ``buffer_q``
* the seed masks ``jet_seeds_q`` and ``tau_seeds_q``, made from the valid
  bits, the particle ids and the live seed thresholds, so the first seed
  search starts from registers
* the radii and limits into the register copy (``jet_radius2_q``,
  ``jet_limit_q``, ``tau_signal_radius2_q``, ``tau_isolation_radius2_q``,
  ``tau_limit_q``)
* ``busy_q`` with 65, and the search is free when it reads zero

The results queue copies ``JET_AREA`` into the entry at the same edge. A
register write that takes effect at the hand-off edge is not seen by that
hand-off.

Each engine finds one result per iteration of four edges. Both engines
instantiate the same seed loop (``rjec_cone_seed_loop``) with their own
iteration count, and keep only their membership rules, masks, sums and write.
The loop holds the iteration control (``running_q``, ``phase_q``,
``iteration_q``), which starts an iteration every fourth edge, the seed
search and broadcast, the 64 dR2 units and the side record. Its taken mask
(``taken_q``) closes the loop. It is the clustered mask of the jet engine and
the in-tau mask of the tau engine, and each engine returns the cells that its
iteration takes (``claim_i``, the members or the signal members). S3 writes
the mask at h + 4 + 4i and S0 of the next iteration reads it in the following
cycle.

The loop's ports carry registers or the S3 logic unchanged, so the split adds
no logic between registers. Only the member masks and the compares with the
radii are the engines' own.

=====  =====================================================  ==========================
Stage  Work                                                   Registers of note
=====  =====================================================  ==========================
S0     eligible seeds (seed mask without the taken mask),     ``s1_seed_q``,
       lowest set bit by a prefix OR of six levels, limit     ``s1_found_q``,
       test                                                   ``s1_index_q``
S1     seed eta and phi selected by a 64-way AND-OR over      ``s2_eta_q``, ``s2_phi_q``,
       the one-hot seed                                       ``s2_seed_q``
S2     in each dR2 unit, eta and phi magnitudes of the        ``eta_magnitude_q``,
       candidate from the broadcast seed                      ``phi_magnitude_q``,
                                                              ``s3_side_q``
S3     squares and dR2, compares with the copied radii,       ``taken_q``,
       member masks (engine), taken-mask update (loop)        ``members_q`` or
                                                              ``signal_q`` and
                                                              ``isolation_q``
=====  =====================================================  ==========================

The seed joins its own members through ``s3_seed_q``, whatever the radius.
The tau engine compares each dR2 with both tau radii. Its isolation mask
excludes this tau's signal members but not earlier taus' members.

Each engine's seed loop has its own 64 distance units (``rjec_dr2``, a
shared leaf in ``rtl/``), one per cell, fed by the broadcast seed. In S2 a
unit forms both eta differences and takes the positive one by the sign of
the first, which keeps a negation out of the path. Phi works the same way on the wrapped 10-bit difference. The phi
magnitude m is scaled as 16m + 8m + m + 8 and shifted by four, and both
magnitudes are clamped to 256 before the register. In S3 the low eight bits
of each magnitude are squared as a folded sum of partial products, and a
magnitude of 256 gives the constant 65536. The two squares are added, except
that two saturated magnitudes give 131071.

The engine registers its member masks (``members_q``, or ``signal_q`` and
``isolation_q``) and the loop its side record (found, index, entry, seed eta
and phi, ``members_side_q``) at the same edge. The masks go to
``rjec_cone_sums``, which is four stages deep, and the side record travels on
a 4-deep ``rjec_delay`` in the loop beside it.

=====  =====================================================  ==========================
Stage  Work                                                   Registers of note
=====  =====================================================  ==========================
1      masked pt of four cells added in 16 groups, members    ``level1_q``
       counted in four groups of 16
2      four-input adds of the group sums, counts added        ``level2_q``
3      last four-input add, count delayed                     ``level3_q``
4      sum saturated at 0xFFFF, count capped (64 for jets,    ``sums_o``,
       15 for taus)                                           ``saturated_o``,
                                                              ``counts_o``
=====  =====================================================  ==========================

The jet engine uses one sum and one count over its member mask. The tau
engine sums the signal and isolation masks and counts the charged (id 0 to 2)
and neutral (id 3 and 4) signal members. Stage 1 is the last reader of the
buffer. The search's done flag is the write of jet 15, because the jet search
has twice the iterations of the tau search and ends last.

Results queue
~~~~~~~~~~~~~

``rjec_cone_results`` has four entries, each with the event context
(``info_q``), the jet area, 16 jet results and 8 tau results. Entries are
taken at the tail in close order and freed at the head. The found flags are
cleared at allocation, so an entry shows only what the search wrote. The
contents have no reset, because the writers only read a taken entry.

============  ==================================================  =======================
State         Entered                                             Left
============  ==================================================  =======================
FREE          at reset, or when the head is freed                 allocation
WAITING       allocation of a held event                          hand-off or age drop
SEARCHING     allocation with a close hand-off at the same edge,  done (jet 15 written)
              or the hand-off of a waiting entry
DONE          done at h + 69                                      head freed
OVERRUN       allocation of an overrun close, or an age drop      head freed
              (at its edge or one later)
============  ==================================================  =======================

``queue_full_o`` is the AND of the four taken flags. When updates meet on
one entry, a release wins over an allocation, an allocation over a hand-off
and a hand-off over a done. An allocation and its own hand-off at one edge
give SEARCHING directly.

Each entry compares its own header time with the cycle count one cycle ahead
and registers the result in ``soon_q``, which is set at t_h + 147, one cycle
before the start. The soon flags of the taken entries set the start register
(``start_q``, which is ``head_start_o``) and select, through an AND-OR, the
context of the entry that starts next (``next_info_o``, zero in every other
cycle). Neither goes through the head select. In the tightest back-to-back
case the head still holds the previous entry in that cycle, because it moves
on only at the edge that loads that entry's last word. An entry being
allocated has its soon flag forced clear, since its stored header time is
still the old one.

The head is freed when both writers have loaded their last words
(``jet_last_i`` and ``tau_last_i``, or the sticky ``jet_sent_q`` and
``tau_sent_q``). A record is never longer than its input event, so the head
is freed by t_h' + 148 at the latest, where t_h' is the next event's header,
and the next start finds its entry at the head. The number of jets and taus
is the count of found flags at the head.

Record writers
~~~~~~~~~~~~~~

Both writers start on ``head_start_o``, load their first words at t_h + 149
and then load one word per edge into their output registers. ``TUSER`` is
loaded with the BX id at the start and held.

The jet writer builds the header word from ``next_info_o`` into ``header_q``
at every edge, so it holds the header of the entry that starts in the start
cycle. At the start it loads that word and takes jet 0, the jet count and
the entry's jet area into ``jet_q``, ``num_jets_q`` and ``area_q``. Each further edge sends the jet in ``jet_q``
and fetches the next one, and when the count is reached it loads the
trailer. The jet after the last is fetched too and never sent.

The jet record's CRC is computed in the jet writer by its own ``rjec_crc64``,
the same unit that checks the input, as each word is loaded into the output
register. The header word restarts it from ``header_q`` and each jet word
advances it from ``jet_q`` and ``area_q``, so the CRC of every word starts
from registers. The trailer carries the inverted register.

The tau writer has no header and no CRC. It reads tau i straight from the
head at each edge and ends with the END word, which takes the context, the
overrun state of the entry and the found counts of the head. These paths
end at its output register.

Reset
~~~~~

``rst_ni`` is handled as in the engine. The reset flops are the control
state:

* the cycle count, the framer's event state, input valid and last, beat
  valids and fault pulses
* both CRC registers
* the sorter cells, held state and overrun count
* the register copy (to the registers' reset values), the occupancy count,
  the engines' iteration control, stage valids, clustered and in-tau masks,
  and the sums valids
* the queue pointers, entry states, soon flags and start register
* the writers' sequence state, ``TVALID`` and ``TLAST``
* every register and counter of ``rjec_cone_regs``

The input word, the captured header fields, the beat payloads, the process
buffer, the seed masks, the datapath registers of the engines and the sums,
the queue contents and the writers' data registers have no reset.

APB slave and counters
~~~~~~~~~~~~~~~~~~~~~~

``rjec_cone_regs`` takes an access only after ``setup_q`` has seen its setup
phase, as the engine's slave does. The checks and the decode are evaluated in
the first access cycle and take effect at the edge that ends it. ``PREADY``,
``PSLVERR`` and ``PRDATA`` are registered at that edge. There are no tables
and no modes, so ``PRDATA`` is always registered and every register can be
written at any time. The limit check compares the whole written word with 1
to 16 (1 to 8 for ``TAU_LIMIT``).

The search registers leave the block as ``config_o``. The search reads them
only at a hand-off, the results queue reads ``JET_AREA`` at the same edge, and
nothing else reads them.

Framer faults are registered twice in the framer (``faults_q`` and
``u_fault_delay``), and the sorter registers its overrun count once, so the
counters add them at the edge that samples them. A fault of a word sampled at
t is counted at t + 3. An overrun found by the sorter at edge e is counted at
e + 1, which is t + 3 for a close by a trailer at t. The overrun counter takes
an increment of up to 2. A clear at the same edge as an increment loads the
increment, and a counter stops at 0xFFFFFFFF.

Assertions
~~~~~~~~~~

The finder uses the engine's macros. Cover points end in ``_C`` and are not
listed. The checks of ``rjec_crc64`` are in the engine's table.

========================  ======================================  ===================================================
Module                    Assertion                               Checks
========================  ======================================  ===================================================
``rjec_cand_framer``      OneClose_A                              at most one of trailer, header and timeout closes
``rjec_cand_framer``      CandAndClose_A                          never a candidate beat and a close beat together
``rjec_cand_framer``      CloseBothKinds_A                        a close is not both complete and incomplete
``rjec_cand_framer``      OpenAndCand_A                           never an open pulse and a candidate beat together
``rjec_cand_framer``      OpenStartsEvent_A                       an open pulse comes with an open event of age 1
``rjec_cand_framer``      AgeInSlot_A                             the age stays at most 72
``rjec_cand_framer``      CandInsideEvent_A                       a candidate beat comes from an open event
``rjec_cand_framer``      CloseInsideEvent_A                      a close beat comes from an open event
``rjec_cand_framer``      OverLengthCount_A                       the over-length flag only above 64 received
``rjec_cand_framer``      CountInSlot_A                           the received count stays below 72
``rjec_cand_framer``      OpenKnown_A, CandValidKnown_A,          the open pulse, beat valids and fault pulses are
                          CloseKnown_A, FaultsKnown_A             known
``rjec_cand_framer``      CandKnown_A, ContextKnown_A             the payload of a valid beat is known
``rjec_cone_sorter``      CandWithClose_A                         never a candidate and a close at one edge
``rjec_cone_sorter``      CloseBothKinds_A                        a close is not both complete and incomplete
``rjec_cone_sorter``      HandoffWhenFree_A                       a search hand-off only while the search is free
``rjec_cone_sorter``      OneHandoff_A                            at most one of release and close hands off
``rjec_cone_sorter``      DropPendingAlone_A                      the late drop mark meets no hand-off
``rjec_cone_sorter``      BusyAfterHandoff_A                      the search is busy after a search hand-off
``rjec_cone_sorter``      HeldCellsStable_A                       the cells stay unchanged while an event is held
``rjec_cone_sorter``      HeldAfterHandoffEmpty_A                 a close held at a release edge has empty cells
``rjec_cone_sorter``      HeldWithCandidate_A                     no insertion while an event is held
``rjec_cone_sorter``      AllocNotFull_A                          an allocation only when the queue is not full
``rjec_cone_sorter``      HandoffKnown_A, AllocKnown_A,           hand-off, allocation, overrun count and cells
                          OverrunKnown_A, CellsKnown_A            are known
``rjec_cone_sorter``      g_order[k].CellsSorted_A                cell keys do not rise with k
``rjec_cone_sorter``      g_empty[k].EmptyCellClear_A             an empty cell is all zero
``rjec_cone_search``      HandoffKnown_A, FreeKnown_A,            load, free flag and done are known
                          DoneKnown_A
``rjec_cone_search``      HandoffWhenFree_A                       a load only while free
``rjec_cone_search``      FreeAfterSearchCycles_A                 free exactly from 66 edges after a load
``rjec_cone_search``      BufferNotReadAfterSearch_A              no engine reads the buffer 66 or more cycles
                                                                  after its load
``rjec_cone_search``      JetWriteInTime_A, TauWriteInTime_A      every write comes within 70 cycles of its load
``rjec_cone_search``      TauDoneFirst_A                          an entry's tau search ends before its jet search
``rjec_dr2``              EtaMagnitudeRange_A,                    both magnitudes at most 256
                          PhiMagnitudeRange_A
``rjec_cone_seed_loop``   StartWhenIdle_A                         a start only when the iterations have ended
``rjec_cone_seed_loop``   BufferReleased_A                        no buffer-reading stage of the last event is
                                                                  busy after a start
``rjec_cone_seed_loop``   SeedOneHot_A                            at most one seed
``rjec_cone_seed_loop``   SeedMatchesFound_A                      a seed exactly when found
``rjec_cone_seed_loop``   SeedNotTaken_A                          the seed is not yet clustered or in a tau
``rjec_cone_seed_loop``   SeedInSeeds_A                           the seed is one of the engine's seed cells
``rjec_cone_seed_loop``   ClaimNotTaken_A                         no member or signal member is already taken
``rjec_cone_seed_loop``   ClaimMeansFound_A                       members or signal members exactly when found
both engines              WriteValidKnown_A, DoneKnown_A          write valid and done are known
both engines              WriteSpacing_A                          writes are at least four cycles apart
``rjec_cone_jet_engine``  SeedIsValid_A                           the seed is a valid cell
``rjec_cone_jet_engine``  FoundOnlyInPrefix_A                     a found jet after jet 0 follows a found jet
``rjec_cone_tau_engine``  SeedIsCharged_A                         the seed is a valid charged cell
``rjec_cone_tau_engine``  CountsWithinSignal_A                    every signal member is charged or neutral
``rjec_cone_sums``        ValidKnown_A                            output valid is known
``rjec_cone_sums``        InputKnown_A                            the masks of a valid input are known
``rjec_cone_results``     g_entry_checks[k].LaterEntryWaits_A     an entry behind the head is younger than 148
``rjec_cone_results``     AllocKnown_A, HandoffKnown_A,           the inputs' control bits are known
                          DoneKnown_A, WriterKnown_A
``rjec_cone_results``     AllocIntoTaken_A                        never an allocation into a taken entry
``rjec_cone_results``     AllocHandoffSearches_A                  a hand-off at its own allocation starts a search
``rjec_cone_results``     HandoffWaiting_A                        any other hand-off finds its entry WAITING
``rjec_cone_results``     JetWriteSearching_A,                    writes and done go to a SEARCHING entry
                          TauWriteSearching_A, DoneSearching_A
``rjec_cone_results``     StartOnHead_A                           one start per head, at age 148
``rjec_cone_results``     StartWhenReady_A                        the head is DONE or OVERRUN at its start
``rjec_cone_results``     HeadOnTime_A                            a head not yet started is at most 148 old
``rjec_cone_results``     OneSoon_A                               at most one taken entry starts at the next edge
``rjec_cone_results``     SoonStartsHead_A                        a soon entry starts at the next edge as the head,
                                                                  with the context given a cycle earlier
``rjec_cone_results``     LastAfterStart_A                        a last word only after its head started
``rjec_cone_results``     JetLastTwice_A, TauLastTwice_A          one last word per record
``rjec_cone_results``     JetFoundInOrder_A, TauFoundInOrder_A    found flags form a prefix at the start
``rjec_cone_results``     OverrunEmpty_A                          an overrun head has no found jet or tau
``rjec_cone_results``     HeadTakenFirst_A                        the head is taken while any entry is
``rjec_cone_results``     TailFreeFirst_A                         the tail is free unless the queue is full
both writers              ValidKnown_A                            ``TVALID`` is known
both writers              StartWhileActive_A                      no start during a record
both writers              StartOnEntry_A                          a start has a taken head
both writers              EntryHeldWhileActive_A                  the head stays taken during a record
both writers              LastOnce_A                              the last-word pulse lasts one cycle
``rjec_cone_jet_out``     JetCountInRange_A                       at most 16 jets at the start
``rjec_cone_jet_out``     JetCountHeld_A                          the head's jet count holds during a record
``rjec_cone_jet_out``     SentJetFound_A                          every jet sent was found
``rjec_cone_jet_out``     RecordLength_A                          the trailer follows the start by 1 to 17 cycles
``rjec_cone_tau_out``     TauCountInRange_A                       at most 8 taus
``rjec_cone_tau_out``     SentTauFound_A                          every tau sent was found
``rjec_cone_tau_out``     RecordLength_A                          the END word follows the start by 0 to 8 cycles
``rjec_cone_regs``        ApbSelKnown_A, ApbEnableKnown_A         PSEL and PENABLE are known
``rjec_cone_regs``        ApbEnableWithoutSel_A                   PENABLE only with PSEL
``rjec_cone_regs``        ApbSetupFirst_A                         a new transfer starts with a setup phase
``rjec_cone_regs``        ApbAccessFollows_A                      an open transfer goes on to its access phase
``rjec_cone_regs``        ApbAddressHeld_A                        address and direction are held
``rjec_cone_regs``        ApbProtHeld_A                           PPROT is held
``rjec_cone_regs``        ApbWriteHeld_A                          write data and strobes are held
``rjec_cone_regs``        ReadyOutsideAccess_A                    PREADY only in an access phase
``rjec_cone_regs``        ErrorWithoutReady_A                     PSLVERR only with PREADY
``rjec_cone_regs``        DataWithoutRead_A                       PRDATA is zero without PREADY
``rjec_cone_regs``        OverrunKnown_A                          the overrun count is known
``rjec_cone_regs``        OverrunAboveTwo_A                       the overrun count is never 3
``rjec_cone_regs``        JetLimitInRange_A, TauLimitInRange_A    both limits stay in their ranges
``rjec_cone_regs``        g_counter_checks[k].CounterMonotonic_A  a counter falls only when cleared
``rjec_cone_top``         JetValidKnown_A, TauValidKnown_A        both stream valids are known
``rjec_cone_top``         JetStartsWithHeader_A                   a jet record starts with a header word
``rjec_cone_top``         JetLastOnTrailer_A                      jet ``TLAST`` exactly on a trailer word
``rjec_cone_top``         TauLastOnEnd_A                          tau ``TLAST`` exactly on an END word
``rjec_cone_top``         OpenWhenClosed_A                        an open pulse finds no open event, unless its
                                                                  header closes one at the same beat
``rjec_cone_top``         CandAfterOpen_A, CloseAfterOpen_A       candidate and close beats come after an open pulse
========================  ======================================  ===================================================

Timing notes
~~~~~~~~~~~~

The finder runs at the engine's 480 MHz with its own constraints, which time
the ports against a quarter of the period each. The loops that close in one
cycle are the framer's event state and CRC, the sorter cells (64 compares of
17-bit keys and a 3-to-1 select per cell, with the candidate broadcast to all
of them), the queue state and pointers, the jet writer's CRC and the 32-bit
counters.

* The search loop spans the four stages of an iteration, with one register in
  each. The seed thresholds are applied at the load, so S0 starts from the
  seed and taken masks without a compare.
* The seed eta and phi registers each drive 64 dR2 units per engine. S2 holds
  only the subtracts, the phi scaling and the clamps, and the squares, the
  add and the radius compare follow the magnitude register in S3.
* The sums are three levels of four-input adds and a saturation stage, off
  the loop.
* The record start and the next record's context come from a registered
  flag per entry, one cycle ahead of the start, and the jet writer stages
  the header, the next jet, the count and the area. No word reaches the jet
  CRC through the head select.

``make synth-cone`` (ASAP7 slow corner, 480 MHz, see tools/ for how it is run)
reports 108,632 cells for the whole finder, of which 16,469 are registers, an
area of 15,462 um2 and a worst slack of +6 ps. Its latest path runs from the
start register through its fan-out of about 130 loads into the jet writer's
CRC. Synthesis trades spare time for area, and its own estimate for a build
for speed is about 1,032 ps to spare, so the small slack is not a measure of
the margin. The search synthesized alone gives 76,309 cells and a worst slack of
+32 ps, with its latest path from the broadcast seed phi into the 64 dR2
units. The 128 dR2 units of the two engines make about 47,000 of the search's
cells.

``make pnr`` lays out the whole finder at the slow (WC) and fast (BC)
corners from ``syn/cone_config.mk`` (``pnr-cone-check``), with the engine's
floorplan density and hold margin. The routed block has 118,438 cells, of
which 163 are hold buffers, and meets 480 MHz with 274.6 ps to spare at the
slow corner. The latest path is the framer's CRC loop. The jet writer's CRC
from the record start register follows at 328.4 ps and the seed phi
broadcast into the dR2 units at 386.1 ps (jet engine) and 387.5 ps (tau
engine). The routed netlist is proved equal to
the RTL, both netlists leave reset with every control output known, and the
throughput test passes on the synthesized netlist. The README gives the
figures under Measured results.

Pile-up weighting unit
----------------------

The pile-up weighting unit (``rjec_puw_top``) is the third block, at 480 MHz
on its own ports. It is built around one rule: every word is handled at a
fixed offset from the edge at which it was transferred, so no two events ever
compete for a unit and nothing waits. Each edge, with or without a word, puts
one tagged entry into a delay line. When an event's header reaches the end of
the line, at its decision edge d = t_h + 84, the event's trailer is already
in the line behind it with the flags and the vertex, so the whole fate of the
event is known at once. From there every word of the line passes the pass and
the output writer and leaves at t + 112. Word formats, the weighting rules and
the register map are in the pile-up weighting unit interface specification.
Widths, schedule figures, beat types and the line geometry are in
``rjec_puw_pkg``, which builds on the shared ``rjec_cand_pkg``.

Block diagram
~~~~~~~~~~~~~

Depths are in edges from the word's transfer at t. The decision and the pass
read the register copy, which the decision takes from the live registers.

::

     s_axis_cand                                              APB4
         |                                                      |
         v                                                      v
    +------------------------+  fault pulses            +----------------+
    | front                  |------------------------->| rjec_puw_regs  |
    | rjec_cand_framer       |                          | registers,     |
    | tags, ids, used index  |  histogram, clear,       | counters       |
    | delay line, 82 stages  |  search (t + 2)          +----------------+
    | (t + 2 to t + 83)      |------------+                   | live
    +------------------------+            v                   | registers
      |      ^                    +----------------+          |
      |      | vertex (c + 10)    | vertex search  |          |
      |      +--------------------| 64 bins        |          |
      | line taps                 +----------------+          |
      v                                                       v
    +-------------------------------------------------------------+
    | decision: scan (d - 2), select (d - 1), lanes and copy (d), |
    | pass beats (t + 84)                                         |
    +-------------------------------------------------------------+
      | pass beats          | 71 lanes, register copy
      v                     v
    +-------------------------------------------------------------+
    | pass: 71 dR2 units, g table, sum tree, log2, sigmoid, keep  |
    | (t + 84 to t + 108)                                          |
    +-------------------------------------------------------------+
      | out beats
      v
    +-----------------------------------+
    | output writer (t + 109 to t + 111)|---> m_axis_vtx
    +-----------------------------------+
      |
      v
    m_axis_cand

Schedule
~~~~~~~~

The table follows a complete event whose header is transferred at t_h and
whose trailer is transferred at c <= t_h + 72. A word of the event is
transferred at t. Edges are those at which the named registers are updated.

==================  ==============  ==============================================
Edge                Unit            Action
==================  ==============  ==============================================
t                   framer          word in the framer's input register and the
                                    first alignment register
t + 1               framer          open, candidate and close beats, aligned word
t + 2               front           entry in line stage 0, histogram, clear or
                                    search beat, fault pulses
t + 3               vertex search   candidate added to its bin, or window sums of
                                    the closed event taken
t + 3               registers       fault counted
c + 10              vertex search   vertex of the event, with the trailer at
                                    ``VertexStage`` (8)
c + 11              front           vertex written into stage 9 beside the trailer
d - 2 = t_h + 82    decision        scan, trailer match per position
d - 1               decision        fate select (complete, flags, vertex)
d = t_h + 84        decision        lanes, register copy, event state, header's
                                    pass beat
t + 84              decision        pass beat of the word
t + 85, t + 86      pass            lanes and register copy read by a candidate
t + 108             pass            out beat of the word
t + 109 to t + 111  output writer   input register, word stage, output registers
t + 112             ports           word sampled by the sink, and the vertex record
                                    with the trailer
==================  ==============  ==============================================

The vertex of a trailer at position 72 arrives at c + 10 = d - 2, so it is in
a register one edge before the select reads it, and two edges before the
association compare. The specification's bound V <= 10 is met with no slack
in the line, which is why the vertex search holds its result to exactly
``VertexSearchLatency`` (8) edges after its search beat.

Front
~~~~~

The front holds the shared framer, two alignment registers for the word and
its valid bit, the tag logic and the delay line.

=====  ===================================================  ===========================
Stage  Work                                                 Registers of note
=====  ===================================================  ===========================
1      framer input register, word alignment                ``u_framer``, ``u_word_delay``
2      framer checks and beats, aligned word                ``u_framer``, ``u_word_delay``
3      tag, event id, used index, vertex search beats       ``tag_q[0]``, ``word_q[0]``,
                                                            ``event_id_q``, ``received_q``,
                                                            ``hist_valid_q``, ``clear_q``,
                                                            ``search_q``
4-84   delay line stages 1 to 81, vertex field in 9 to 79   ``tag_q``, ``word_q``,
                                                            ``vertex_valid_q``, ``vertex_q``
=====  ===================================================  ===========================

A line entry (``line_entry_t``) is the 64-bit word and a 14-bit tag
(``word_tag_t``):

* ``valid``, a word was transferred at the edge
* ``opens``, a good header that opened an event
* ``used``, one of the first 64 received candidates of the open event
* ``closes``, a good trailer that closed the event as complete, with the
  over-length, length and CRC flags of the close beat
* ``event_id``, 7 bits, incremented at every open beat, so the header's own
  entry carries the new id

The used index counts candidate beats from zero at each open beat and stops at
64. Every edge enters the line, an idle one with ``valid`` clear, so position j
of an event is always j stages behind its header. Tags are reset, and words
are not.

The histogram beat carries z0 from the aligned word and pt from the
candidate beat, for a used charged candidate only. The clear beat marks an
open or an incomplete close, and the search beat a complete close.

The vertex of a trailer arrives while the trailer sits at ``VertexStage`` and
is written into stage 9 as the trailer moves there. The vertex field then
moves with the trailer up to ``VertexLastStage`` (79), the last stage that
the select reads. Nothing can collide, because each stage holds one edge.
The line is exported whole to the decision, with the arriving vertex at stage
8 and zeros where no vertex is carried.

Decision
~~~~~~~~

The decision works on fixed taps of the line. The header of an event passes
stage 79 after d - 3, stage 80 after d - 2 and stage 81 after d - 1, and
position j of the event is always j stages behind it.

=======  ===========================================  ===========================
Edge     Work                                         Registers of note
=======  ===========================================  ===========================
d - 2    closing trailer match at positions 1 to 72   ``match_q``
d - 1    AND-OR select of flags and vertex            ``complete_q``, ``fate_q``,
                                                      ``vertex_valid_q``
d        lanes, register copy, event state, header    ``lane_*_q``, ``config_q``,
         beat                                         ``event_id_q``,
                                                      ``event_complete_q``,
                                                      ``event_fate_q``
t + 84   pass beat of the word at stage 81            ``kind_q``, ``word_beat_q``
=======  ===========================================  ===========================

The scan compares ``closes`` and the event id of each of the 72 positions with
the id of the entry at stage 79. It runs on every edge, whatever the entry at
stage 79 is, and only the result that reaches d with a header is used. At most
one position matches. An event is closed once, and the 73 entries of one
window hold at most 73 ids out of 128, so no other event shares the id. The
select is then a 72-way AND-OR over 37 bits, and ``complete_q`` is the OR of
the matches. An event with no match is incomplete, and makes no beat at all.

At d the lanes are loaded from stages 80 to 10 (positions 1 to 71). Lane j - 1
holds eta, phi and pt of position j, ``used`` when the entry is a used
candidate with the header's id, and ``associated`` when it is also charged,
the event has a vertex and abs(z0 - z_v) <= ``VERTEX_WINDOW``. The compare
takes z_v from ``fate_q`` and the window from the live registers, the value
that ``config_q`` takes at the same edge. The lanes and the copy are loaded at
every header's decision edge, complete or not, and only their ``used`` and
``associated`` bits are reset.

The pass beat of the word at stage 81 is a header when the entry opens a
complete event, a candidate when it is used and carries the id of the current
complete event, a trailer when it closes that event, and none otherwise. A
candidate beat carries its position from a counter that restarts at each
decision edge, and its ``associated`` bit recomputed from ``event_fate_q``
and ``config_q``, which equals its lane's bit (``CandLaneUsed_A``). Every beat
carries ``event_fate_q``, which the pass and the writer read on the trailer.

Lane reuse
~~~~~~~~~~

One lane set and one register copy serve every event. A candidate of event k
transferred at t has its pass beat at t + 84 and reads the lanes and the copy
at t + 85 and t + 86. Its trailer comes at c >= t + 1 and the next header at
t_h' >= c + 1, so the next load is at d' >= t + 86. A load at t + 86 updates
the lanes at that edge, after the candidate's last read has sampled them. The
same holds for the event state, which the trailer's beat reads at c + 84 <=
d' - 1. An incomplete event between two complete ones only moves the next
load later. ``LoadAfterCand_A`` checks that no load follows a candidate beat
by one edge.

Vertex search
~~~~~~~~~~~~~

``rjec_puw_vertex`` holds the 64 16-bit bins of the open event. A histogram
beat from the front adds min(pt, 1023) to its bin at t + 3, and a clear or
search beat empties every bin at the same edge. A search takes the 64 window
sums with their bins as a snapshot, so the bins are free for the next event
at once, and a search can follow on every edge.

======  ================================================  ========================
Edge    Work                                              Registers of note
======  ================================================  ========================
c + 3   window sums of the closed event                   ``window_q``
c + 4   best of four, key {window sum, bin content}       ``level2_q``
c + 5   best of four                                      ``level4_q``
c + 6   best of four                                      ``best_q``
c + 7   found, bin, z = 16 bin - 504, window sum          ``vertex_q``
c + 10  held three edges to the fixed latency             ``u_delay``, ``valid_q``
======  ================================================  ========================

A tie keeps the lower bin, because the higher one wins only on a larger key.
When every bin is zero the tree ends on bin 0 with a zero sum, so only z needs
the found gate.

Pass
~~~~

``rjec_puw_pass`` handles one beat per edge, 24 edges from its pass beat at
e = t + 84 to its out beat. A candidate's position, eta and phi are broadcast
to 71 lanes, each with its own ``rjec_dr2`` unit, and only the neighbours of
the candidate contribute to its activity sum. The activity is in
``rjec_puw_activity`` and the weight, weighted pt and cut in
``rjec_puw_weight``. The three tables (``rjec_puw_g_rom``,
``rjec_puw_log_rom``, ``rjec_puw_sigmoid_rom``) are generated by
``rtl/gen/gen_puw_roms.py``.

=============  ======================================================
Edge           Work
=============  ======================================================
e + 1          eta, phi, central flag and own-lane mask registered, one
               copy per group of nine lanes
e + 2          lanes and radii read, neighbour pt, dR2 magnitudes, the
               region's registers from the copy
e + 3          dR2 per lane
e + 4          annulus and g per lane
e + 5          pt x g per lane
e + 6, e + 7   carry-save tree, five levels of 3:2 counters per stage
e + 8          activity sum S
e + 9 to e+16  log2 of S, alpha - A0, slope products, T, x and the
               sigmoid index, w, pt x w, rounding and the cut
e + 17         assembled word, keep and charged flags
e + 24         out beat, after seven pad stages
=============  ======================================================

The pass reads the lanes and the region's registers only at e + 2, inside the
window that the lane reuse argument allows, and carries everything it needs
later. Header and trailer beats pass unchanged with their fate.

Output writer
~~~~~~~~~~~~~

``rjec_puw_out`` has three stages from the out beat at t + 108. Stage 1
(t + 109) is its input register, from which the event's counts, the header
fields and the output CRC are updated. The CRC advances on the header and on
every kept candidate. Stage 2 (t + 110) forms the word, the output trailer with the kept
count and the CRC, inverted when the input had the length or CRC flag, and
the vertex record. Stage 3 (t + 111) holds the output registers of both
streams, which the sinks sample at t + 112.

Registers
~~~~~~~~~

``rjec_puw_regs`` decodes the map of the specification with the shared
``rjec_apb_access`` (one wait state, ``PREADY``, ``PSLVERR`` and ``PRDATA``
registered) and ``rjec_fault_counters`` (five 32-bit saturating counters). The
framer registers its fault pulses twice, so a fault of a word transferred at t
is counted at t + 3. The live registers leave the block as ``config_o``. The
decision copies them at each decision edge, and nothing else reads them.

Reset
~~~~~

The reset flops are the control state: the framer's event state and fault
pulses, the alignment valid, the event id and used index, the line's tags,
the vertex valids of the line, the histogram bins and search valids, the scan
and select flags, the lanes' ``used`` and ``associated`` bits, the register
copy (to the reset values), the event state and position counter of the
decision, the beat kinds of the pass, the writer's beat kind, counts, CRC and
output valids, and every register and counter. The words of the line, the
vertex fields, the lane data, the fate registers and the datapath of the pass
and the writer have no reset. After a reset no tag opens an event, so no word
of an event from before the reset can reach the outputs.

Assertions
~~~~~~~~~~

The unit uses the engine's macros. Cover points end in ``_C`` and are not
listed. The checks of ``rjec_crc64`` and of the shared framer are in the
tables above.

==========================  =======================================  ==============================================
Module                      Assertion                                Checks
==========================  =======================================  ==============================================
``rjec_puw_front``          OpenWithCand_A, CloseWithCand_A,         the framer's beats never share an edge, except
                            CompleteWithOpen_A                       an incomplete close with an open
``rjec_puw_front``          BeatWithoutWord_A, CandWordMatches_A     every beat lines up with its aligned word
``rjec_puw_front``          UsedIndexInRange_A                       the used index stops at 64
``rjec_puw_front``          HistWithClear_A                          no histogram beat with a clear or search
``rjec_puw_front``          VertexOnTrailer_A                        a vertex arrives exactly when a closing
                                                                     trailer sits at ``VertexStage``
``rjec_puw_front``          CycleKnown_A, BeatsKnown_A,              beats, vertex valid and histogram beats are
                            VertexValidKnown_A, HistKnown_A,         known
                            HistDataKnown_A
``rjec_puw_decide``         OneTrailer_A                             at most one closing trailer per header
``rjec_puw_decide``         VertexBeforeDecision_A                   a complete event's vertex was registered at
                                                                     least one edge before d
``rjec_puw_decide``         CandPositionInLanes_A, CandLaneUsed_A,   a candidate beat's lane is used and has the
                            CandLaneAssociation_A                    beat's association
``rjec_puw_decide``         LoadAfterCand_A                          no load one edge after a candidate beat, so
                                                                     no lane read after the next load
``rjec_puw_decide``         DecisionKnown_A                          decision, completeness and beat kind known
``rjec_puw_vertex``         ControlKnown_A, ValidKnown_A             beats and vertex valid are known
``rjec_puw_vertex``         HistWithClear_A                          no histogram beat with a clear or search
``rjec_puw_vertex``         BinOverflow_A, WindowOverflow_A          bins and window sums stay in 16 bits
``rjec_puw_vertex``         NoVertexZero_A                           no vertex gives bin, z and sum zero
``rjec_puw_activity``       AssociatedUsed_A                         an associated lane is used
``rjec_puw_activity``       GIndexRange_A                            the g index is below 137
``rjec_puw_weight``         WeightRange_A                            w is at most 128
``rjec_puw_weight``         ProductHigh_A, RoundCarry_A              the weighted pt fits and its rounding never
                                                                     carries out
``rjec_puw_pass``           OutKindKnown_A                           the out beat's kind is known
``rjec_puw_pass``           CandPosition_A, CandParticle_A,          a candidate beat has a lane, a legal particle
                            AssociatedCharged_A                      id, and only a charged one is associated
``rjec_puw_pass``           BeatLeaves_A, BeatCame_A                 every beat leaves 24 edges after it came, and
                                                                     nothing else leaves
``rjec_puw_pass``           FrameUnchanged_A, FateCarried_A          headers, trailers and fate pass unchanged
``rjec_puw_pass``           ChargedKeep_A, AssociatedWeight_A,       a charged candidate is kept exactly when
                            AssociatedUnchanged_A                    associated, with weight 128 and nothing else
                                                                     changed
``rjec_puw_pass``           WeightRange_A, KeptPtBound_A,            w in 0 to 128, kept pt never above the input
                            NeutralFields_A                          pt, a neutral changed only in weight and pt
``rjec_puw_out``            BeatKindKnown_A, OutputValidKnown_A      beat kind and output valids are known
``rjec_puw_out``            HeaderKind_A, TrailerKind_A,             each beat carries a word of its kind
                            KeptCandKind_A
``rjec_puw_out``            LastOnTrailer_A, TrailerHasLast_A,       ``TLAST`` exactly on the trailer, the record
                            RecordWithTrailer_A                      with it
``rjec_puw_out``            WeightInRange_A                          every candidate sent has w at most 128
``rjec_puw_out``            RecordCountsMatch_A,                     the record's counts and the trailer count
                            CountMatchesWords_A                      equal the candidates sent
``rjec_puw_out``            KeptLimit_A, NoVertexRecord_A            at most 64 sent, a record without a vertex
                                                                     has zero fields
``rjec_puw_regs``           FaultsKnown_A                            fault pulses are known
``rjec_puw_regs``           ConfigHeldWithoutWrite_A                 the live registers change only on a write
``rjec_apb_access``         ApbSelKnown_A, ApbEnableKnown_A,         the APB4 protocol, as in the cone finder's
                            ApbEnableWithoutSel_A,                   register block
                            ApbSetupFirst_A, ApbAccessFollows_A,
                            ApbAddressHeld_A, ApbProtHeld_A,
                            ApbWriteHeld_A, ReadyOutsideAccess_A,
                            ErrorWithoutReady_A, DataWithoutRead_A
``rjec_fault_counters``     IncrementKnown_A, CounterMonotonic_A     increments known, a counter falls only when
                                                                     cleared
``rjec_puw_top``            CandValidKnown_A, VertexValidKnown_A     both stream valids are known
``rjec_puw_top``            ForwardedAtLatency_A                     every output word is a word of its kind
                                                                     transferred exactly 112 edges before
``rjec_puw_top``            HeaderUnchanged_A, CandFieldsKept_A      a header leaves unchanged, a candidate changed
                                                                     at most in weight and pt
==========================  =======================================  ==============================================

Timing notes
~~~~~~~~~~~~

The unit runs at 480 MHz with its own constraints, which give each port a
quarter of the period. The loops that close in one cycle are the framer's
event state and CRC, the event id and used index, the histogram bins (a
64-way bin select, a 16-bit add and the write back), the writer's counts and
CRC, and the 32-bit counters.

* The decision's scan, select and association each take one edge. The
  header's id at stage 79 drives 72 compares of 7 bits, the select is an
  AND-OR over 72 positions, and the association compare (an 11-bit subtract,
  its magnitude and a compare with the window) sits behind the selected
  vertex register. The association is the decision's latest path.
* The vertex search takes its window sums in one stage and compares in three
  stages of two levels each.
* The pass registers the broadcast eta and phi once per group of nine lanes.
  Each lane's dR2 is split as in the cone finder, the 71 products go through
  a carry-save tree in two stages, and the weight has one operator per stage.

``make synth-puw`` (ASAP7 slow corner, 480 MHz, see tools/ for how it is run)
reports 135,605 cells for the whole unit, of which 28,634 are registers, an
area of 19,754 um2 and a worst slack of +11 ps, under the timing constraints
that the three blocks share. The latest path runs from the word delay into
the framer's CRC. An earlier run under the unit's own constraints (135,473
cells, +6 ps) ended in the pass's weight, from the registered ``B`` slope
into the pt term's product.
Synthesis trades spare time for area, and its own estimate for a build for
speed is about 885 ps to spare, so the small slack is not a measure of the
margin. Each unit synthesized alone (``make synth-puw SYNTH_PUW_TOP=...``)
gives the figures below.

===================  ======  =========  ==========  =====  ==========  ==================================
Unit                 Cells   Registers  Area (um2)  Slack  For speed   Latest path
===================  ======  =========  ==========  =====  ==========  ==================================
``rjec_puw_front``   19,571  9,049      3,343       +64    949         the framer's CRC
``rjec_puw_decide``  16,320  3,242      2,280       +149   1,032       selected vertex to a lane's
                                                                       association
``rjec_puw_vertex``  18,887  3,906      2,758       +2     852         last compare stage
``rjec_puw_pass``    79,915  12,076     11,069      +7     971         lane input to a dR2 magnitude
``rjec_puw_out``     2,237   535        362         +6     925         the writer's CRC
``rjec_puw_regs``    1,693   398        267         +42    1,038       a fault pulse into its counter
===================  ======  =========  ==========  =====  ==========  ==================================

Slack and the speed estimate are in ps. A unit alone has its ports timed
against the quarter-period budgets, so the pass's latest path starts at the
lane inputs, which are registers in the whole unit. The delay line and the
lanes make most of the front's and the decision's registers, and the 71 dR2
units, products and the sum tree most of the pass's cells.

``make pnr-puw`` synthesizes the whole unit again, lays it out at the slow
(WC) and fast (BC) corners from ``syn/puw_config.mk`` with the shared
constraints, and runs the engine's checks on the result. After routing, the
latest path at the slow corner is again the pass's weight, from the
registered ``B`` slope into the pt term's product. The README gives the
figures under Measured results.

Jet tagger
----------

The jet tagger (``rjec_tag_top``) is the third companion block, at 480 MHz on
its own ports. It keeps the weighting unit's rule that every word is handled
at a fixed offset from the edge at which it was transferred, but the words
wait in a RAM instead of a delay line, and the fate of each event waits
beside them in a small array. Each complete jet of a run-mode event goes to
the forest 3 edges after its last word and comes back as a result 21 edges
later, at t4 + E, just when its entry is due in the release line. Headers
and trailers reach the line at t + E through a delay line in the front.
Every entry is read back P edges later, and the output writer decides at
each header, from the event's fate, whether the event leaves whole or not at
all. Word formats, the forest and the register map are in the jet tagger
interface specification. Widths, schedule figures and the unit interfaces are
in ``rjec_tag_pkg``, which builds on the shared ``rjec_cand_pkg``.

Block diagram
~~~~~~~~~~~~~

Edges are counted from the word's transfer at t, and t4 is the transfer of a
jet's word with index 3.

::

     s_axis_jet                                                 APB4
         |                                                        |
         v                                                        v
    +----------------------------+  fault pulses, busy  +-------------------+
    | front                      |--------------------->| rjec_tag_regs     |
    | rjec_cand_framer           |<---------------------| MODE, BIAS, WP,   |
    | jet assembler, jet buffers |  MODE                | counters,         |
    | fates, entry delay         |                      | table bus         |
    +----------------------------+                      +-------------------+
      |                  |                                |            ^
      | header, trailer  | jet (t4 + 3)       table bus,  |            | table read,
      | (t + 24),        v                    BIAS, WP    v            | busy
      | fate (c + 3)   +-------------------------------------------------------+
      |                | forest: 16 lanes x 4 slots, leaf sum, score, compare  |
      |                +-------------------------------------------------------+
      |                  | result (t4 + 24)
      v                  v
    +----------------------------------------------------+
    | release line: 128 x 64 RAM, kind tags, fate array  |
    | write at t + 24, read at t + 100                   |
    +----------------------------------------------------+
      |
      v
    +--------------------------------------+
    | output writer (t + 101 to t + 103)   |---> m_axis_tag
    +--------------------------------------+

Schedule
~~~~~~~~

The table follows a complete run-mode event whose header is transferred at
t_h and whose trailer is transferred at c <= t_h + 72. Edges are those at
which the named registers are updated.

==================  ==============  ===============================================
Edge                Unit            Action
==================  ==============  ===============================================
t                   front           word in the framer's input register and the
                                    first alignment register, with MODE
t + 1               front           framer beats, aligned word and MODE
t + 2               front           event state, jet buffers, broken-jet pulse,
                                    first entry delay stage
t + 3               registers       fault counted
c + 2               front           fate register of the closed event
c + 3               release line    fate written at the header's line address
t4 + 2              front           jet register, valid for a run-mode event only
t4 + 3              forest          jet sampled (s)
s + 1 to s + 9      forest          four levels of node read and compare, then the
                                    leaf read, for slot 0
s + 11              forest          leaf sum of slot 0
s + 12 to s + 15    forest          score of slots 0 to 3, BIAS read at s + 12
s + 16              forest          working-point compare, the last read of BIAS,
                                    a working point or a table
s + 20 = t4 + 23    forest          last of four pad stages, the forest's output
t + 24              release line    entry written at (t + 24) mod 128, a result
                                    taken straight from the forest
t + 100             release line    entry, kind and (with a header) fate read
t + 101 to t + 103  output writer   input register, word stage, output registers
t + 104             ports           word sampled by the sink
==================  ==============  ===============================================

Front
~~~~~

``rjec_tag_front`` holds the shared framer, two alignment registers for the
word and MODE, the jet assembler, the fate register, the entry delay and the
busy logic.

===============  ===============================================  ==================================
Edge             Work                                             Registers of note
===============  ===============================================  ==================================
t                framer input register, first alignment stage     ``u_framer``, ``early_word_q``,
                                                                  ``early_mode_q``
t + 1            framer checks and beats, second alignment stage  ``u_framer``, ``word_q``,
                                                                  ``header_mode_q``
t + 2            event state, part buffer, jet register, fate,    ``event_open_q``, ``run_mode_q``,
                 broken-jet pulse, first entry delay stage        ``used_q``, ``expected_q``,
                                                                  ``skipping_q``, ``broken_q``,
                                                                  ``ordinal_q``, ``parts_q``,
                                                                  ``jet_features_q``, ``fate_q``,
                                                                  ``broken_pulse_q``
t + 3 to t + 23  entry delay stages 2 to 22                       ``u_kind_delay``, ``u_word_delay``
===============  ===============================================  ==================================

Framer reuse
^^^^^^^^^^^^

We use the shared ``rjec_cand_framer`` in the front with ``CheckCandidate``
set to 0. The parameter drops the reserved-bit and particle-id checks of a kind-01 word, so
every kind-01 word with ``TLAST`` low is received, as the specification asks
for feature words. Its default of 1 leaves the cone finder and the weighting
unit as they were. Framing, the timeout, the CRC and the five fault pulses
are then exactly the other blocks'. The framer passes on only the candidate
fields of a word, so the front keeps its own copy of the input word through
the same two registers, and reads the features, the index and the header
from ``word_q``. A fault pulse of the framer passes two registers, so the
broken-jet pulse, which the front makes one edge after the beat, passes one.
All six meet in ``tag_faults_t`` and are counted at t + 3.

Jet assembler
^^^^^^^^^^^^^

The framer makes a candidate beat for every received feature word, also past
the 64th. The front counts the received words of the event in ``used_q`` and
ignores every beat once 64 are used. Per used word:

* ``expected_q`` holds the expected index, which is also the number of words
  in the part buffer. A word with that index, or a word with index 0 at any
  time, is accepted. Index 0 during a partial jet therefore breaks the jet and
  starts the next one at the same beat.
* Any other index breaks the jet. The expected index returns to 0 and
  ``skipping_q`` is set unless the word has index 0.
* While ``skipping_q`` is set only index 0 is accepted, and
  ``expected_q`` stays 0.
* A trailer beat with ``expected_q`` not 0 or ``skipping_q`` set also breaks.
* ``broken_q`` is the event's flag. The broken-jet pulse is sent only at a
  break that finds it clear, so the counter moves once per event.

An open beat clears every field and takes the event's mode from
``header_mode_q``, which is MODE as it stood just before t_h. A close beat
clears ``event_open_q``. When a header closes an event the open wins, and
the old event's partial jet is dropped without the flag.

Words 0 to 2 of a jet wait in the part buffer (``parts_q``, three words of
four features). The word with index 3 goes with them straight into the jet
register (``jet_features_q``, sixteen features), with the ordinal from
``ordinal_q``. The jet register is the second buffer. It is loaded once per
complete jet and holds its jet while the part buffer already fills with the
next one, so no word has to wait for the forest. Its valid bit is set for
one cycle, and only in a run-mode event. The forest samples it at t4 + 3.
Since a jet takes four used words, ``jet_o.valid`` is high at most once in
any four edges, which the forest relies on.

Fates and entries
^^^^^^^^^^^^^^^^^

The line address of the header's own entry is taken at the open beat as the
release line's write pointer plus E - 2 and kept in ``header_addr_q``. At a
close beat the front registers a fate write (``fate_write_t``) to that
address with the completeness, the mode, the broken-jet flag including the
trailer's own check, and the framer's CRC, length and over-length flags. A
header that closes an event writes the old event's fate at its own beat,
because the register still holds the old address.

The beat kind (header for an open beat, trailer for a complete close, none
otherwise) and the aligned word go through 22 delay stages to the line. Only
the kind stages are reset. Results never pass this delay, because they come
from the forest.

Busy and the mode race
^^^^^^^^^^^^^^^^^^^^^^

``busy_o`` is high while a run-mode event may be open or a run-mode jet sits
in the jet register. Three terms cover a run-mode header from the edge at
which it is transferred:

* ``early_run_header``, a good header in the first alignment stage with
  ``early_mode_q`` set, decoded with the framer's own header rule
* an open beat with ``header_mode_q`` set
* ``event_open_q`` with ``run_mode_q`` set

The first term is needed for this case. MODE = 0 takes effect at edge w while
a header transferred at w was still a run-mode header (MODE was 1 just before
w). At w + 1 the registers see MODE = 0 and would raise CONFIG_ACTIVE, but
the header is only in the framer's input register, and neither the beat nor
the event state shows it yet. ``RunHeaderCovered_A`` checks that every
run-mode open beat was covered at this edge and the one before, and
``ConfigWhileBusy_A`` at the top that CONFIG_ACTIVE is never set while the
front or the forest is busy.

Forest
~~~~~~

``rjec_tag_forest`` walks the 64 trees in 16 lanes (``rjec_tag_lane``). Tree
t is in lane t mod 16 at slot t div 16, and a lane evaluates its four slots
on four consecutive edges, all lanes in lockstep on one jet. A jet sets
``start_q[0]`` at s, and ``start_q[i]`` follows it one edge per stage. Slot k
runs k edges behind slot 0.

Each lane has one node table per level, of 4 x 2^l entries addressed by
{slot, path so far}, and a leaf table of 64 entries addressed by
{slot, leaf}. All tables are flops without reset. Per level, one edge reads
the node and the next selects the feature and compares it, so the walk index
gains one decision bit every two edges and ends as the leaf address. The
features are copied per group of four lanes and per level, loaded when slot 0
reaches that level and held for the four slots, so no feature register drives
more than four lanes.

``rjec_tag_leaf_sum`` adds the 16 leaves of a slot in two stages of two adder
levels each. The score register starts from BIAS on slot 0 and adds the
three other slots on the following edges. After slot 3 the score waits one
edge and the three working-point compares load the result register at s + 16.
Four pad stages then bring the result to the forest's output at s + 21. The
ordinal and features 0 and 1 pass on a delay line beside the walk.
``busy_o`` is the OR of ``start_q``, which covers the jet up to the compare.

The table bus writes one entry per edge. The lane of a write is decoded from
the tree number, and every table of that lane compares the node number with
its level. The read port is combinational. Each lane forms a view of all its
entries addressed {leaf, slot, entry}, and the forest selects the lane. Node
15 of each tree has no entry and reads 0.

Release line
~~~~~~~~~~~~

``rjec_tag_release`` holds the line's two pointers, the entry RAM, the kind
tags and the fate array. The write pointer starts at 0 and the read pointer
at 128 - P, and both step at every edge, so an entry written at edge w is read
at w + P (``ReadTrailsWrite_A``). A result and a header or trailer entry never
meet, because they come from different input words.

The RAM is ``rjec_ram_1r1w``, a shared wrapper with one write port and one
registered read port. At 128 x 64 it maps to the platform's
``fakeregfile_128x64`` under ``RJEC_ASAP7_MACROS``, with both clocks on
``clk_i``. Its Liberty file states no polarity for the enables and the write
mask. We take them as active high, because no pin name ends in ``_n`` and the
write data's power is given for ``(wen_in)`` and its negation. The platform's
Verilog model of that macro has the pins of a one-port RAM, so netlist
simulations use ``dv/gate/rjec_fakeregfile_model.v`` instead. That model
makes the same assumption, so a netlist simulation cannot catch a wrong
polarity. Otherwise the wrapper is a flop model with the same read register,
which holds its value while the read port is idle. The RAM is written only
for an entry and read only where a kind tag is set. P is not a multiple of
128, so a read never meets the write of its own address.

The kind tags (128 x 2 bits, reset) are written at every edge, an idle edge
writing none, so the tag that the read finds is always the one written P
edges before. The fate array (128 x 6 bits) is written by the front's fate
write and read into a register together with the header. A written bit per
entry, reset, is set by the fate write and cleared by every read of its
address. ``FateBeforeHeaderRead_A`` checks that every header read finds its
fate written, and ``SecondFate_A`` that no header gets two.

Why the fate stays in place
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fate of an event with header at t_h is written at c + 3 <= t_h + 75 and
read at t_h + E + P = t_h + 100. Its address is the header's entry,
(t_h + 24) mod 128. The previous owner of that address is a header at
t_h - 128, read at t_h - 28, which is before any close of the new event, and
its written bit is cleared there. The next owner is a header at t_h + 128 or
later, which cannot close before t_h + 129. Between the write and the read,
the only fate write that can reach the address is therefore this event's
own, and the array needs no depth argument. The header's entry in the RAM is
written at t_h + 24, so for an event of one or two edges the fate arrives
before the header's entry does. That is harmless, because the two are in
different arrays and only the read clears the written bit. The specification
allows the fate write up to 27 edges after the close, and we use 3.

Output writer
~~~~~~~~~~~~~

``rjec_tag_out`` has three stages after the line's read register. Stage 1
(t + 101) is its input register with the kind, word and fate. A header there
sets ``sending_q`` from the fate's completeness, keeps the fate and the BX id,
clears the result count and is sent if the event is complete. Results and the
trailer are sent while ``sending_q`` is set, so every entry of an incomplete
event, up to the next header, leaves an idle cycle. The CRC (``rjec_crc64``)
takes the header and every sent result from the input register, one edge
ahead of the word stage. Stage 2 (t + 102) forms the word, the output
trailer with the count, the CRC inverted for a length or CRC flag, the four
flags and the configuration bit, and ``TUSER``. Stage 3 (t + 103) holds the
output registers. A configuration-mode event has no results in the line, so
its trailer has count 0.

Registers
~~~~~~~~~

``rjec_tag_regs`` decodes the map with the shared ``rjec_apb_access`` and
``rjec_fault_counters`` (six counters). ``CONFIG_ACTIVE`` is cleared by an
accepted MODE = 1 write and set at an edge where MODE is 0 and
``run_busy_i`` (front busy OR forest busy, in the top) is low. Accepted table
writes leave on a registered table bus one edge after the access.

APB4 holds ``PADDR``, ``PWRITE`` and ``PSTRB`` from the setup phase to the
end of the access, so the block decodes them at every edge into registers
and the access edge uses only these. The registers hold the select, the
counter and working-point indices, the table read address and one error bit
for an unmapped, misaligned, read-only or partial-strobe access. At the
access edge only the configuration rule is added, from the ``CONFIG_ACTIVE``
register as it stood just before that edge. The response still comes after
one wait state. The forest's combinational read data is then ready well
before the access edge and meets only the final read-data select.

Reset
~~~~~

The reset flops are the control state: the framer's event state and fault
pulses, the alignment valids and MODE copies, the event state of the jet
assembler, the jet valid, the fate write valid, the broken-jet pulse, the
kind stages of the entry delay, the forest's start bits and result valid, the
line's pointers, kind tags and written bits, the read kind, the writer's
kind, event state, count, CRC and output valids, and every register and
counter. The words, the jet buffers, the tables, the RAM, the fates and the
datapath of the forest and the writer have no reset. After a reset the kind
tags are all clear, so no entry from before the reset can reach the output.

Assertions
~~~~~~~~~~

The tagger uses the engine's macros. Cover points end in ``_C`` and are not
listed. The checks of ``rjec_crc64``, ``rjec_apb_access``,
``rjec_fault_counters`` and the shared framer are as in the weighting unit.
``rjec_ram_1r1w`` has no reset, so its address and collision checks are
immediate assertions.

==========================  =========================================  ==============================================
Module                      Assertion                                  Checks
==========================  =========================================  ==============================================
``rjec_tag_front``          RunHeaderCovered_A,                        a run-mode header is covered by busy from its
                            EarlyHeaderMatchesFramer_A                 transfer, and the early decode agrees with
                                                                       the framer
``rjec_tag_front``          BeatHasWord_A, CandIsFeatureWord_A,        every beat lines up with its aligned word
                            BeatInsideEvent_A                          inside an open event
``rjec_tag_front``          SkipStartsAtZero_A, UsedInRange_A,         assembler state stays legal, at most 16 jets
                            OrdinalInRange_A                           per event
``rjec_tag_front``          JetSpacing_A, JetOfRunEvent_A              a jet at most once in four edges, only in a
                                                                       run-mode event
``rjec_tag_front``          BrokenOncePerEvent_A                       one broken-jet pulse per event
``rjec_tag_front``          BeatsKnown_A, ModeKnown_A,                 beats, MODE, busy, faults, jet, fate and
                            BusyKnown_A,                               entries are known
                            FaultsKnown_A, JetValidKnown_A,
                            JetKnown_A, FateValidKnown_A,
                            FateKnown_A, EntryKindKnown_A,
                            HeaderEntryKnown_A
``rjec_tag_forest``         ControlKnown_A                             jet, write and result valids and busy known
``rjec_tag_forest``         JetSpacing_A, WriteWhileBusy_A             jets four edges apart, no table write while
                                                                       busy
``rjec_tag_forest``         SumAligned_A, ResultOnTime_A,              the slot sums line up, every jet gives one
                            ResultOfJet_A, ScoreRange_A                result 21 edges later with its ordinal and
                                                                       features, and the score is in range
``rjec_tag_lane``           WriteValidKnown_A, WriteNodeFifteen_A      write valid known, no write to the missing
                                                                       node 15
``rjec_tag_leaf_sum``       SumRange_A, FirstWithoutValid_A            the slot sum stays in range, slot 0 is a
                                                                       valid slot
``rjec_tag_release``        ReadTrailsWrite_A                          the read is P edges behind the write
``rjec_tag_release``        ResultMeetsEntry_A, FrontSendsResult_A     one entry per edge
``rjec_tag_release``        FateBeforeHeaderRead_A, FateMeetsRead_A,   every header read finds its fate, written
                            SecondFate_A                               once and never at the read edge
``rjec_tag_release``        EntryKindKnown_A, ResultValidKnown_A,      kinds, valids, written words and read
                            FateValidKnown_A, WriteKnown_A,            entries are known
                            ReadKindKnown_A, ReadWordKnown_A,
                            ReadFateKnown_A
``rjec_tag_out``            EntryKindKnown_A, HeaderFateKnown_A,       kind, a header's fate and the output are
                            OutputValidKnown_A, OutputKnown_A          known
``rjec_tag_out``            HeaderKind_A, ResultKind_A                 each entry carries a word of its kind
``rjec_tag_out``            SendingComplete_A,                         only a complete event is sent, a
                            ResultOfConfigEvent_A,                     configuration-mode event has no results, a
                            TrailerOfIncomplete_A                      trailer belongs to a complete event
``rjec_tag_out``            LastOnTrailer_A, TrailerHasLast_A          ``TLAST`` exactly on the trailer
``rjec_tag_out``            CountMatchesWords_A, ResultOrdinal_A,      the trailer count equals the results sent,
                            ResultLimit_A                              whose ordinals run 0, 1, 2, ... up to 15
``rjec_tag_regs``           FaultsKnown_A, RunBusyKnown_A              fault pulses and run busy are known
``rjec_tag_regs``           ConfigActiveInRunMode_A,                   CONFIG_ACTIVE never with MODE = 1, table
                            TableWriteOutsideConfig_A,                 writes and scoring registers change only in
                            ScoringHeldOutsideConfig_A,                configuration, the read address holds the
                            TableAddressHeld_A                         transfer's table address
``rjec_tag_regs``           ConfigActiveRises_A                        CONFIG_ACTIVE is set one edge after MODE = 0
                                                                       with ``run_busy_i`` low, unless a MODE = 1
                                                                       write takes effect
``rjec_tag_top``            OutputValidKnown_A, BusyKnown_A            output valid and both busy signals known
``rjec_tag_top``            TableWriteWhileBusy_A,                     the loader and the forest never meet on a
                            ConfigWhileBusy_A                          table
``rjec_tag_top``            OutputAtLatency_A, HeaderUnchanged_A,      every output word is a header, a word with
                            HeaderUser_A, ResultFromLastWord_A,        index 3 or a trailer transferred exactly 104
                            TrailerFromTrailer_A                       edges before, a header unchanged with its BX
                                                                       id in ``TUSER``
``rjec_tag_top``            EntryLeaves_A, OnlyCompleteLeaves_A        every header, result and trailer of a
                                                                       complete event leaves exactly at t + L, and
                                                                       nothing of an incomplete event leaves
``rjec_tag_top``            ResultPerJet_A                             the trailer count equals the jets completed
                                                                       in a run-mode event and is 0 in a
                                                                       configuration-mode event
==========================  =========================================  ==============================================

Timing notes
~~~~~~~~~~~~

The loops that close in one cycle are the framer's event state and CRC, the
jet assembler's state, the line pointers, the writer's count and CRC, and the
32-bit counters. The kind tags and the fate array are read through a 128-way
select from a pointer register, and written through a decode of the write
pointer or the fate address. The result word goes from the forest's pad
register straight into the RAM's write data. The APB inputs end at the decode
registers of ``rjec_tag_regs``, and the read-data register is fed from the
table read address through the forest's read select.

Each unit of the front and back, synthesized alone at the ASAP7 slow corner
under the tagger's constraints, gives the figures below. The release line was
taken with the register file macro, since its flop model is over the
synthesis limit for inferred memories.

=====================  =====  =========  ==========  =====  ====================================
Unit                   Cells  Registers  Area (um2)  Slack  Latest path
=====================  =====  =========  ==========  =====  ====================================
``rjec_tag_front``     5,818  2,112      946         +36    first alignment stage into the
                                                            framer's CRC
``rjec_tag_release``   4,228  1,043      892         +746   result port to a kind tag
``rjec_tag_out``       1,657  285        270         +25    the writer's CRC
=====================  =====  =========  ==========  =====  ====================================

Slack is in ps. Synthesis trades spare time for area, and its estimate for a
build for speed is about 1 ns to spare on each of the three, so the small
slacks are not a measure of the margin. The entry delay makes most of the
front's registers.
These unit runs were made before the register block's decode was
registered and before the simulation-only checks and named widths were
added to the front and the writer.

``make synth-tag`` takes the whole tagger with the release line on the
macro: 174,017 cells, of which 40,986 are registers, an area of 25,471.8
um2, and the clock met with 54 ps to spare by the layout estimate. Its
latest path is the writer's CRC, and the estimate for a build for speed is
about 800 ps to spare. Before the register block's address decode was
registered, the latest path ran from ``apb_paddr_i`` through the decode into
the read-data register with 28 ps to spare. The forest alone
(``SYNTH_TAG_TOP=rjec_tag_forest``) gives 153,974 cells, 37,200 registers,
22,449.7 um2 and 30 ps, with its latest path on the table read select, which
there starts at a port with a quarter-period budget instead of at the
register block's address register. The tables and their read selects are
most of the forest's cells.

``make pnr-tag`` lays out the whole tagger at full size at the slow (WC) and
fast (BC) corners from ``syn/tag_config.mk``, with the register file of the
release line placed as a macro and the engine's floorplan density and hold
margin. The routed block has 190,279 cells, of which 552 are hold buffers,
and meets 480 MHz with 309.9 ps to spare at the slow corner, on the writer's
CRC loop. The routed netlist is proved equal to the synthesized one and to
the RTL, both netlists leave reset with every control output known, and the
throughput test passes on the synthesized netlist. The Sign-off note gives
the figures.

Menu unit
---------

The Level-1 menu unit (``rjec_menu_top``) is the fourth companion block, at
480 MHz on its own ports. It runs on two fixed schedules. The conditions of an
event are formed and decided at fixed offsets from its closing edge c, and its
record leaves at a fixed offset from its header edge h. The decision line,
addressed by the header's edge, joins the two. Every record is written at
c + 20 and read in time for h + 100, whatever the length of its event, so
nothing waits and no queue is needed. Objects are compared with the cuts as
they arrive and paired at once with every earlier object of their event, so
the condition bits of an event are complete a fixed number of edges after its
close. Word formats, the menu rules and the register map are in the Level-1
menu unit interface specification. Widths, schedule figures, the unit
interfaces and the register map are in ``rjec_menu_pkg``, which builds on the
shared ``rjec_cand_pkg``.

We use the specification's edge names. A word is transferred at t, an event's
header at h and its close at c, and c <= h + 72. The framer's 8-bit cycle
count (``cycle_o``) is the time base, and the low seven bits of the count at
the header (``header_time``) are the event's line address h mod 128.

============================  ============================================================
Module                        Contents
============================  ============================================================
``rjec_menu_front``           shared framer, object rules, 16 cut compares, multiplicity
                              counts, the event's sums, restart mark, busy
``rjec_menu_pairs``           19 ``rjec_menu_pair_cell`` instances, the OR over the cells
                              and the accumulator of the 8 pair conditions
``rjec_menu_sums``            the 4 sum conditions
``rjec_menu_decision``        fired bits, prescale counters, passed bits, accept, rate
                              increments and the line write
``rjec_menu_rates``           66 running counts and their read copies
``rjec_menu_line``            decision line and output registers
``rjec_menu_regs``            APB4 register block, MODE and CONFIG_ACTIVE, fault counters
============================  ============================================================

Block diagram
~~~~~~~~~~~~~

Edges are those at which the named values are registered.

::

     s_axis_obj                                                 APB4
         |                                                        |
         v                                                        v
    +-------------------------------+  fault pulses, busy  +------------------+
    | front                         |--------------------->| rjec_menu_regs   |
    | rjec_cand_framer              |<---------------------| MODE, registers, |
    | object rules, cuts, counts,   |  MODE, MODE = 1      | fault counters   |
    | sums, restart mark, busy      |  write, cuts         +------------------+
    +-------------------------------+                        |            ^
      |           | objects (t + 2),       configuration     |            |
      |           | closes (c + 2)         to every unit     |            |
      |           v                                          v            |
      |   +-------------------------------------------------------+       |
      |   | pair array: 19 cells, OR over the cells, accumulator  |  rate |
      |   | sum conditions: HT compare, MHT squares               |  copy |
      |   +-------------------------------------------------------+       |
      |           | close, pair and sum bits (c + 15)                     |
      |           v                                                       |
      |   +----------------------------------+                +---------------+
      |   | decision: conditions (c + 16),   |--------------->| rate          |
      |   | fired (c + 17), prescale         |  increments    | counters,     |
      |   | (c + 18), accept (c + 19)        |   (c + 19)     | read copies   |
      |   +----------------------------------+                +---------------+
      |           | record (c + 20)
      | header    |
      | (h + 2)   v
      |   +----------------------------------+
      |   | decision line: two 128 x 64      |
      +-->| RAMs, expected bits, read at     |---> m_axis_dec (h + 100)
          | h + 97, output at h + 99         |
          +----------------------------------+

Schedule
~~~~~~~~

The table follows an event with header at h and close at c, and one of its
objects transferred at t. Edges are those at which the named registers are
updated.

================  ====================  ==================================================
Edge              Unit                  Action
================  ====================  ==================================================
t                 front                 word in the framer's input register and the first
                                        alignment stage, with MODE and the MODE = 1 write
                                        of that edge
t + 1             front                 framer beats, aligned word, abs(eta), the header's
                                        mode
t + 2             front                 cut bits, event state, object on the path
t + 3             registers             fault counted
t + 3             pair array            object in its group's broadcast register, read of
                                        the cut indices
t + 4             pair array            object written into its cell, pairs started in
                                        every earlier cell
t + 5 to t + 9    pair array            kinematics, windows and mass, pass bits at t + 9
t + 10            pair array            OR over the cells
t + 11            pair array            pass bits added to the event's accumulated bits
h + 3             decision line         expected bit of entry h mod 128 set
c + 2             front                 close on the path, with flags, multiplicity bits
                                        and sums
c + 3 to c + 7    sum conditions        HT compare, MHT squared and compared
c + 11            pair array            accumulated bits taken by the close, accumulator
                                        cleared
c + 15            pair array, sum       close, pair bits and sum bits at the decision's
                  conditions            input
c + 16            decision              28 condition bits
c + 17            decision              fired bits, reads of ``TRUE`` and ``FALSE``
c + 18            decision              prescale counters and passed bits, reads of the
                                        prescales
c + 19            decision              accept, rate increments and line write, reads of
                                        ``FINAL_MASK`` and ``VETO_MASK``
c + 20            rates, decision line  counting edge, record written at h mod 128
h + 97            decision line         read address reaches h mod 128
h + 98            decision line         RAM read registers, expected bit cleared
h + 99            decision line         output registers
h + 100           ports                 record sampled by the sink
================  ====================  ==================================================

The close of an event comes after its last object has left the path, and the
next event's first object comes after the close. Since every unit after the
front works at a fixed offset from the path, this order holds in every later
unit, and no unit needs a tag to tell events apart.

Front
~~~~~

``rjec_menu_front`` holds the shared framer, two alignment stages for the
word, MODE and the MODE = 1 write, the object rules, the event state and the
path register that feeds the pair array, the sum conditions and the line.

========  ========================================  ========================================
Edge      Work                                      Registers of note
========  ========================================  ========================================
t         framer input register, first alignment    ``u_framer``, ``early_word_q``,
          stage                                     ``early_mode_q``, ``early_run_write_q``
t + 1     framer checks and beats, second           ``u_framer``, ``word_q``,
          alignment stage, abs(eta)                 ``header_mode_q``, ``run_write_q``,
                                                    ``abs_eta_q``
t + 2     cut compares, event state, counts and     ``event_open_q``, ``run_mode_q``,
          sums, restart mark, path register, the    ``armed_q``, ``restart_q``, ``words_q``,
          front's own fault pulses, drain count     ``jets_q``, ``taus_q``, ``objects_q``,
                                                    ``cut_counts_q``, ``sums_q``,
                                                    ``header_q``, ``object_q``, ``close_q``,
                                                    ``close_sums_q``, ``malformed_pulse_q``,
                                                    ``over_length_pulse_q``, ``drain_q``
========  ========================================  ========================================

Framer and object rules
^^^^^^^^^^^^^^^^^^^^^^^

We use ``rjec_cand_framer`` with ``CheckCandidate`` set to 0, as in the jet
tagger, so every kind-01 word with ``TLAST`` low is received. Framing, the
timeout, the CRC and the length check are then the shared framer's. The framer
passes on only candidate fields, so the front reads each object from its own
copy of the word, which passes two registers beside the framer's. The framer's
candidate beat is used only as the sign that a word was received. abs(eta) is
formed from the first copy into ``abs_eta_q``, one stage ahead of the cut
compare. The negation of -1024 wraps to the same bit pattern, which reads 1024
as an unsigned number.

Each received word is counted in ``words_q``, which stops at 64. A word past
the 64th only sets the over-length flag. Within the first 64, a malformed
object is dropped and sent as a stray pulse. Otherwise a jet is kept while
``jets_q`` is below 12, a tau while ``taus_q`` is below 8 and a sums word
while ``sums_seen_q`` is clear. A jet, tau or sums word over its limit sets
the over-length flag. The over-length pulse is sent only at the word that
first sets the flag in the event. The framer's own over-length pulse is left
unused, because it knows only the 65th word.

Cuts and multiplicity
^^^^^^^^^^^^^^^^^^^^^

The 16 cut compares read ``word_q``, ``abs_eta_q`` and the live cut registers
at every beat. A kept object adds its 16 cut bits to the 5-bit counts in
``cut_counts_q``, and its index is the number of jets and taus kept before it
(``objects_q``). A count reaches at most 20, so it needs no saturation. At a
close the front compares each count with the multiplicity N of its cut, and
the 16 multiplicity bits travel with the close.

Path and close
^^^^^^^^^^^^^^

The path (``path_t``) carries a header bit, an object and a close, the last
two with their own valid bits. An object never shares the path with a header
or a close. A header that closes an event sets the header and the close at the
same beat, and the close then still carries the old event's state. The object
carries its type, index, pt, eta, phi and cut bits. The close
(``close_info_t``) carries the event's mode and restart mark, its line address
from the framer's ``header_time``, the BX id and event number, the five flags
of the record and the multiplicity bits. The event's sums (``sums_q``) start
at zero at every open, take the kept sums word and travel beside the close.

Faults
^^^^^^

The framer's stray, missing-trailer, length and CRC pulses pass two registers
inside the framer. The front's malformed-object and over-length pulses are
registered once from the beat, so all five reach the counters at t + 3. A
malformed object uses the stray counter. Its pulse never meets a framer stray
pulse, because both are counted at t + 3 of their own word and a received word
is never stray.

Restart mark and busy
^^^^^^^^^^^^^^^^^^^^^

``run_write_o`` of the register block is high in the access cycle of an
accepted ``CONTROL`` write with MODE = 1. The front registers it twice beside
the word, as it does MODE, so at the framer's beat ``run_write_q`` tells
whether such a write took effect at the edge that transferred the word.
``armed_q`` is set by that bit and cleared by every run-mode open beat. A
run-mode header takes the mark (``restart_q``) when ``armed_q`` is set at its
beat.

``busy_o`` is the OR of a run-mode header in the framer's input register
(``early_run_header``, decoded with the framer's own header rule), a run-mode
open beat, an open run-mode event and a non-zero ``drain_q``. The drain count
is loaded with 17 (``FinalOffset - PathOffset``) at every close of a run-mode
event and counts down to zero.

Pair array
~~~~~~~~~~

``rjec_menu_pairs`` forms the eight pair conditions of an event while its
objects arrive. Object k is written into cell k, and on arrival it also starts
its pair with every cell j < k. The 19 cells (``rjec_menu_pair_cell``) hold
objects 0 to 18, and object 19 only pairs. Every pair is evaluated once, in
the cell of its earlier object, and up to 19 pairs start at one edge.

========  ============================================  ====================================
Edge      Work                                          Registers of note
========  ============================================  ====================================
t + 3     cut A and B bits of the 8 conditions,         ``broadcast_q``,
          broadcast to the groups                       ``broadcast_valid_q``,
                                                        ``broadcast_header_q``,
                                                        ``broadcast_tag_q``
t + 4     object written into its cell, or pair start:  ``held_q``, ``held_*_q``,
          qualify bits, abs(delta eta), wrapped         ``qualify_q``, ``deta_q``,
          abs(delta phi), both pt, saturation, dR2      ``dphi_q``, ``pt_held_q``,
          magnitudes                                    ``pt_object_q``, ``saturated_q``,
                                                        ``u_dr2``
t + 5     cosh and sine tables, P = pt1 pt2, dR2,       ``cosh_q``, ``sine_q``,
          delta eta and delta phi windows               ``cos_negative_q``, ``product_q``,
                                                        ``dr2_q``, ``angle_inside_q``
t + 6     W = 4 C - K, distance window                  ``term_q``, ``term_product_q``,
                                                        ``near_inside_q``
t + 7     P times the low and high slices of W          ``low_top_q``, ``high_q``
t + 8     sum of the two products, shift by 5           ``raw_mass_q``
t + 9     saturation, mass window, pass bits            ``valid_q``, ``pass_q``
t + 10    OR over the 19 cells                          ``or_pass_q``, ``or_valid_q``
t + 11    OR into the event's bits                      ``accumulated_q``
c + 11    close takes the accumulated bits and clears   ``take_pair_q``, ``take_valid_q``
          them
c + 15    close and pair bits after four pad stages     ``u_close_data_line``,
                                                        ``u_valid_pad``, ``u_pair_pad``
========  ============================================  ====================================

Broadcast
^^^^^^^^^

Before the broadcast each object's 16 cut bits are reduced to eight A bits and
eight B bits, one of each per condition, through the cut indices of
``PAIR_CTRL``. The cells never see a cut index. The cells are in four groups
of five, the last with four, and each group has its own broadcast register
with the object, the header bit and the event tag. A group's register loads
only for an object whose index is at least that of the group's first cell,
since no other object is written into its cells or pairs with them. The header
bit clears every cell's ``held_q`` at h + 4, before the first object of the
event can be written at h + 5.

Cell
^^^^

At a pair start the cell registers the qualify bits, (held A and new B) or
(held B and new A), beside the magnitudes of the two differences, both pt and
the saturation flag. These registers load only at a pair start, so the
datapath behind them stays still while the cell has nothing to do, and the
held object is copied with the new one, so no later write into the cell
reaches a pair in flight. dR2 comes from the shared ``rjec_dr2``, whose
magnitude register takes the pair at its start and whose squares are
registered in ``dr2_q``.

The windows are applied one after the other, each stage ANDing the next window
into the bits of the stage before (``angle_inside_q``, ``near_inside_q``, then
the pass bits), and a disabled window passes. The windows read the live pair
registers.

The cosh table is ``rjec_menu_cosh_rom``, 512 entries of 23 bits, indexed by
bits 10:2 of abs(delta eta). ``rtl/gen/gen_menu_roms.py`` writes it
(``make roms``), and changes go into the generator. The sine is the engine's
``rjec_trig_rom`` at abs(m - 256), with the sign of K taken from m > 256. Each
cell has its own copy of both tables, which synthesize to logic.

The mass is formed in four stages after the table read. W is cut at bit 12,
and t + 7 forms P times bits 11:0 (44 bits) and P times bits 24:12 (45 bits)
side by side, keeping bits 43:12 of the first. t + 8 adds the two and shifts
the sum right by 5, which gives (P W) >> 17. The result has 40 bits. At t + 9
it becomes 0xFFFFFFFF when bits 39:32 are not zero or when either pt was
saturated, and then meets the mass window. A 5-stage valid and tag line runs
beside the datapath, and the cell's pass bits are registered with reset at
t + 9, gated by the valid bit.

Collection
^^^^^^^^^^

The pass bits of all 19 cells are ORed into ``or_pass_q`` at t + 10 and into
the event's ``accumulated_q`` at t + 11. The close's valid bit and tag enter a
line of eight reset stages at the path and reach the accumulator at c + 11,
where the accumulated bits move into ``take_pair_q`` and the accumulator is
cleared. The rest of the close passes a 13-stage line without reset, and the
taken bits and their valid bit four pad stages, so the close and the pair bits
are at the decision's input together at c + 15.

Sum conditions
~~~~~~~~~~~~~~

``rjec_menu_sums`` takes the sums of every close from the path at c + 2 and
delivers the four condition bits at c + 15, beside the pair array's close.

========  ==================================================  ==============================
Edge      Work                                                Registers of note
========  ==================================================  ==============================
c + 3     HT compares, partial products of MHTx and MHTy      ``ht_pass_q``,
                                                              ``mhtx_parts_q``,
                                                              ``mhty_parts_q``
c + 4     squares                                             ``mhtx_square_q``,
                                                              ``mhty_square_q``
c + 5     low 20 bits of MHTx^2 + MHTy^2 with the carry       ``low_sum_q``
c + 6     high 21 bits                                        ``mht_square_q``
c + 7     MHT compare, or the HT result carried along         ``result_q``
c + 15    after eight delay stages, masked outside a close    ``u_result_delay``,
                                                              ``u_valid_delay``
========  ==================================================  ==============================

Every square is taken of a 21-bit signed value cut into a signed high part of
11 bits and an unsigned low part of 10 bits, so MHTx, MHTy and the unsigned
thresholds share one layout of three partial products. The high and low
squares do not overlap and are joined, and the middle product is added to
them. The squares of the four thresholds are formed at every edge, two edges
behind the registers, without regard to the events. A threshold can change
only while CONFIG_ACTIVE is set, so its square is settled long before a
run-mode event needs it. The 41-bit sum of the two squares is split at bit 20
over two stages with the carry registered.

Decision
~~~~~~~~

``rjec_menu_decision`` is four stages deep. Each stage holds the event's
record (``record_t``), its line address and a valid bit, and fills its own
fields. Every stage takes an event per edge, so closes on consecutive edges
pass without a gap.

========  ==================================================  ==============================
Edge      Work                                                Registers of note
========  ==================================================  ==============================
c + 16    28 condition bits, header fields, flags, evaluated  ``cond_bits_q``,
                                                              ``cond_record_q``
c + 17    fired bits from ``TRUE`` and ``FALSE``, zero for a  ``algo_record_q``
          configuration-mode event
c + 18    restart and advance of the prescale counters,       ``reach_q``,
          passed bits                                         ``prescale_record_q``
c + 19    accept from ``FINAL_MASK`` and ``VETO_MASK``, rate  ``final_record_q``,
          increments, line write                              ``increments_q``
========  ==================================================  ==============================

``evaluated`` is formed from the close at the input. A prescale counter
advances only for an evaluated event in which its algorithm fires and its
prescale value is not 0, and a restart acts for every marked event, evaluated
or not. The increments are the fired bits, the passed bits, the accept bit and
1 for an evaluated event, and zero for any other.

Rate counters
~~~~~~~~~~~~~

``rjec_menu_rates`` holds 66 running counts and 66 read copies of 32 bits. A
running count adds its increment at the counting edge and stops at 0xFFFFFFFF.
``latch_i`` is high in the access cycle of an accepted ``LATCH`` write, and at
the access edge every copy takes its running count and every running count
restarts from the increment of that edge. The copies are read through a 66-way
select addressed by the register block's rate index.

Decision line
~~~~~~~~~~~~~

``rjec_menu_line`` keeps no pointer of its own. Its two address registers
follow the framer's cycle count, the mark address two edges behind it and the
read address 97 edges behind it, so both speak the numbering of
``header_time``.

========  ==================================================  ==============================
Edge      Work                                                Registers of note
========  ==================================================  ==============================
h + 3     expected bit of the header's entry set, from the    ``mark_addr_q``,
          path's header bit and the mark address              ``expected_q``
c + 20    record written at h mod 128                         ``u_ram_lower``,
                                                              ``u_ram_upper``
h + 97    read address at h mod 128, read enabled by the      ``read_addr_q``
          expected bit
h + 98    RAM read registers, read valid, expected bit        ``read_valid_q``
          cleared
h + 99    output registers, zero data without a record        ``tvalid_q``, ``tdata_q``,
                                                              ``tuser_q``
========  ==================================================  ==============================

The record is stored in two halves, the passed and fired bits in
``u_ram_lower`` and the BX id, event number, restart mark, flags, evaluated
and accept bits in ``u_ram_upper``, whose top 20 bits are written as zero. The
record's zero fields are not stored. ``TUSER`` is the stored BX id and
``TLAST`` is the valid bit. The write of a record and the read of another
entry never meet at one address, because a record is written 21 to 92 edges
after its header and an entry is read 98 edges after its own.

Registers
~~~~~~~~~

``rjec_menu_regs`` decodes the map with the shared ``rjec_apb_access`` (one
wait state, registered response) and ``rjec_fault_counters`` (five 32-bit
saturating counters). APB4 holds ``PADDR``, ``PWRITE`` and ``PSTRB`` from the
setup phase to the end of the access, so the block decodes them into
``decode_q`` in the setup phase. The register holds the select, the read
group, the array indices and word offsets, and one error bit for an unmapped,
misaligned, read-only or partial-strobe access. Each array is found by its
offset from its base, and an address below the base wraps to a large offset,
so one compare bounds both ends. At the access edge only the configuration
rule is added, from ``config_active_q`` as it stood before that edge.

A write to a word of a cut, pair condition or algorithm replaces that word's
fields and keeps the rest of the entry, which comes from the read select of
the same decode. The configuration registers drive the units directly, with no
copy, because they change only while CONFIG_ACTIVE is set. ``run_write_o`` and
``latch_o`` are high in the access cycle of an accepted MODE = 1 write and of
an accepted ``LATCH`` write with bit 0 set.

``config_active_q`` is cleared by a MODE = 1 write and set at an edge where
``mode_q`` was 0 and ``run_busy_i`` was low. The write wins when both meet.
``run_busy_i`` is the front's ``busy_o``.

Each read group (the single registers, cuts, pair conditions, algorithms,
prescales and rate copies) is selected with the registered decode. The rate
index leaves the block as ``rate_index_o`` from ``decode_q``, and the rate
copy from the rate counters meets only the final group select.

Reset
~~~~~

The reset flops are the control state: the framer's event state, cycle count
and fault pulses, the alignment valids and the copies of MODE and of the
MODE = 1 write, the front's event state with the restart mark and ``armed_q``,
the path's valid bits, the front's fault pulses and drain count, the pair
array's event tag, broadcast valids, header bits and tags, the cells' held
bits, valid lines and pass registers, the OR registers, the accumulator and
the close's valid line and pad, the valid lines of the sum conditions, the
decision's stage valids, prescale counters (to 1) and increments, the rate
counts and their copies, the line's address registers, expected bits, read
valid and output valid, and every register and counter of the register block.
The words, the object and close data, the sums, the cells' objects and
datapaths, the decision records, the RAMs and the output data have no reset.
After a reset every expected bit is clear, so no record of a header from
before the reset is read.

Assertions
~~~~~~~~~~

The unit uses the engine's macros. Cover points end in ``_C`` and are not
listed. The checks of ``rjec_cand_framer``, ``rjec_crc64``, ``rjec_dr2``,
``rjec_apb_access``, ``rjec_fault_counters`` and ``rjec_ram_1r1w`` are as in
the other blocks. ``WrittenBeforeRead_A``, ``WriteOnWaiting_A`` and the three
record checks of the top are built for simulation only. The pair array, the
line and the top also stop elaboration when the schedule figures of the
package leave no room for their stages.

========================  ========================================  ==============================================
Module                    Assertion                                 Checks
========================  ========================================  ==============================================
``rjec_menu_front``       EarlyHeaderMatchesFramer_A,               the early header decode agrees with the
                          RunHeaderCovered_A, RunEventCovered_A,    framer, and busy covers a run-mode event from
                          RunCloseCovered_A                         its header's transfer to 17 edges after its
                                                                    close
``rjec_menu_front``       BeatHasWord_A, CandIsObjectWord_A,        every beat lines up with its aligned word
                          BeatInsideEvent_A                         inside an open event
``rjec_menu_front``       ObjectAndHeader_A, ObjectAndClose_A,      an object is alone on the path, and a header
                          HeaderCloseIsIncomplete_A                 with a close closes an incomplete event
``rjec_menu_front``       ObjectIndexInRange_A, JetsInRange_A,      the counts stay within the limits, and the
                          TausInRange_A, ObjectsAreJetsAndTaus_A,   object count is the sum of jets and taus
                          WordsInRange_A
``rjec_menu_front``       RestartOnlyInRun_A,                       only a run-mode event carries the mark, and
                          RestartOnlyOnRunClose_A,                  the configuration flag is the inverse of the
                          ConfigFlagIsMode_A                        mode
``rjec_menu_front``       OverLengthOncePerEvent_A, StrayTwice_A    one over-length pulse per event, a malformed
                                                                    object never with a framer stray
``rjec_menu_front``       RunWriteSetsMode_A, WriteAtHeaderEdge_A,  a MODE = 1 write at a header's edge marks the
                          MarkedHeaderRearmed_A, MarkDisarms_A      next run-mode header, not this one, and every
                                                                    run-mode header disarms unless a write meets
                                                                    it
``rjec_menu_front``       BeatsKnown_A, ModeKnown_A, BusyKnown_A,   beats, MODE, busy, faults and the path are
                          FaultsKnown_A, PathValidKnown_A,          known
                          ObjectKnown_A, CloseKnown_A
``rjec_menu_pairs``       ObjectAlone_A, ObjectIndexRange_A,        objects arrive alone and in index order, with
                          CellsInOrder_A                            every earlier cell held
``rjec_menu_pairs``       ResultOfOpenEvent_A, CloseInOrder_A,      every result belongs to the event being
                          ResultWithClose_A, CellTag_A              accumulated, every close ends it, and no
                                                                    result meets the close at the accumulator
``rjec_menu_pairs``       PairOrder_A                               a cell's result comes six edges after a later
                                                                    object reached it
``rjec_menu_pairs``       CloseDepth_A, CloseData_A                 every close leaves 13 edges after the path,
                                                                    unchanged
``rjec_menu_pairs``       ControlKnown_A                            path valids and the close valid are known
``rjec_menu_pair_cell``   HeaderWithObject_A, Overwrite_A           no object with a header, no write into a held
                                                                    cell
``rjec_menu_pair_cell``   TermPositive_A                            4 C is never below K
``rjec_menu_pair_cell``   PassAfterStart_A                          pass bits only six edges after a pair start
``rjec_menu_pair_cell``   ControlKnown_A                            header, object valid, held bit and result
                                                                    valid are known
``rjec_menu_sums``        MhtInRange_A                              MHTx^2 + MHTy^2 is at most 2^39
``rjec_menu_sums``        CloseValidKnown_A, SumsKnown_A,           close valid, sums, conditions and results are
                          ConditionsKnown_A, ResultKnown_A          known
``rjec_menu_decision``    RestartInRunMode_A, ConfigFlagIsMode_A    the mark only on run-mode events, the
                                                                    configuration flag from the mode
``rjec_menu_decision``    AcceptNotEvaluated_A, PassedNotFired_A,   accept only when evaluated, passed only when
                          FiredInConfigMode_A                       fired, nothing fired in configuration mode
``rjec_menu_decision``    IncrementsFromRecord_A                    the rate increments match the record written
                                                                    at the same edge
``rjec_menu_decision``    ReachZero_A                               no counter ever holds 0
``rjec_menu_decision``    CondValidKnown_A, CondKnown_A,            inputs, counters, increments and the line
                          ReachKnown_A, IncrementsKnown_A,          write are known
                          WriteValidKnown_A, WriteKnown_A
``rjec_menu_rates``       IncrementOfEvaluated_A, PassedNotFired_A  increments only with the evaluated count,
                                                                    passed only when fired
``rjec_menu_rates``       LatchCopies_A, LatchRestarts_A            a latch copies the count from before its edge
                                                                    and restarts from that edge's increment
``rjec_menu_rates``       IncrementsKnown_A, LatchKnown_A           increments and latch are known
``rjec_menu_line``        MarkTrailsCount_A, ReadTrailsCount_A      the addresses trail the cycle count by 2 and
                                                                    97
``rjec_menu_line``        MarkOnExpected_A, WriteOnExpected_A       a header never finds its entry still expected,
                                                                    and a record is written only to an expected
                                                                    entry
``rjec_menu_line``        WriteMeetsRead_A, WriteReservedBits_A     no write to the entry being read, zero fields
                                                                    written as zero
``rjec_menu_line``        WrittenBeforeRead_A, WriteOnWaiting_A     every read finds its record written, and no
                                                                    record overwrites one not yet read
``rjec_menu_line``        HeaderKnown_A, WriteValidKnown_A,         header, write and output are known
                          WriteKnown_A, OutputValidKnown_A,
                          OutputKnown_A
``rjec_menu_regs``        ConfigActiveInRunMode_A,                  CONFIG_ACTIVE never with MODE = 1, set one
                          ConfigActiveRises_A,                      edge after MODE = 0 without busy unless a MODE
                          RunWriteClearsConfig_A                    = 1 write takes effect, cleared by that write
``rjec_menu_regs``        DecodeHeld_A, ConfigHeldOutsideConfig_A   the decode register holds the transfer's
                                                                    decode, and no configuration register changes
                                                                    while CONFIG_ACTIVE is clear
``rjec_menu_regs``        FaultsKnown_A, RunBusyKnown_A             fault pulses and busy are known
``rjec_menu_top``         ConfigWhileBusy_A                         CONFIG_ACTIVE is never set while the front is
                                                                    busy
``rjec_menu_top``         RecordPerHeader_A, RecordOfHeader_A       a record leaves exactly L edges after every
                                                                    well-formed header and at no other edge, with
                                                                    the header's BX id and event number
``rjec_menu_top``         AcceptOnlyEvaluated_A, LastWithRecord_A   accept only when evaluated, ``TLAST`` with
                                                                    every record
``rjec_menu_top``         OutputValidKnown_A, BusyKnown_A           output valid and busy are known
========================  ========================================  ==============================================

Design choices
~~~~~~~~~~~~~~

The specification fixes the schedule at the ports and registers and leaves the
following to the RTL.

Decision line on two register files
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A record has 108 bits besides its 20 zero bits, so one entry fills two 64-bit
words. The line is two ``rjec_ram_1r1w`` instances of 128 x 64, which map to
the platform's ``fakeregfile_128x64`` under ``RJEC_ASAP7_MACROS``
(``make synth-menu`` defines it). This is the register file of the jet
tagger's release line, with the same assumption on the polarity of its enables
(Jet tagger, Release line). In flops the line would be 13,824 bits behind a
128-way read select. The macro has no reset, so the line keeps one reset
expected bit per entry, set by the header at h + 3 and cleared by the read,
and reads only where it is set. An edge without a header and an entry written
before a reset are thus never sent.

Prescale counter holding count + 1
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``reach_q`` holds count + 1, the value that the next firing reaches. The pass
test is then ``reach_q`` at or above the prescale value, with no adder in
front of the compare, and the increment runs beside it. Reset and a restart
load 1 (count 0), and a marked event that fires itself loads 2, or 1 when it
passes at once with a prescale value of 1. A counter advances only while it is
below the prescale value, so it never wraps. A counter left above a lowered
value passes at its next firing, as the specification's rule asks.

Busy as a count after each run-mode close
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We track no valid bits through the pair array, the sums and the decision to
decide CONFIG_ACTIVE. Busy covers a run-mode event from the edge that
transferred its header to its close, and ``drain_q`` then keeps it high up to
the cycle that ends at c + 19, the final stage. Closes come in header order,
so the count reloaded by the last run-mode close covers every earlier event.
CONFIG_ACTIVE therefore rises at X + 1, the first edge of the window that the
specification allows. The early term covers a run-mode header transferred at
the edge of a MODE = 0 write, which the framer shows only one edge later, as
in the jet tagger.

Restart mark aligned with the header
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The mark depends on the order of a ``CONTROL`` write and a header, and the two
can take effect at the same edge. Registering the write beside the word turns
that order into a plain sequence at the framer's beat. ``armed_q`` holds the
writes before the header's edge and ``run_write_q`` the write at it, so taking
the mark from ``armed_q`` and re-arming after the clear gives the
specification's rule with no comparison of edge numbers. The mark then travels
with the close and acts at the marked event's prescale stage, c + 18. Every
event of the old run closes before it, so its stage comes earlier, and no
write edge meets an advance.

Mass product split in two slices
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The exact product P W is 57 bits wide. We keep every stage of the cell to one
multiplier or one wide adder, so P is formed beside the table reads, W in the
next stage, P times the two slices of W in parallel after that and their sum
one stage later. The 12 low bits of the low product are dropped before the
sum. They cannot change the result, because the rest of P W is a multiple of
2^12 and so is every multiple of 2^17, so the mass is exactly the
specification's (P W) >> 17.

The OR over the cells and the accumulator restart
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every pair result reaches ``or_pass_q`` eight edges after its object was on
the path, and the close reaches the accumulator through a line of the same
length, so the path order of objects and closes holds at the accumulator. The
last object of an event is on the path at c + 1 at the latest, so its bits are
in the accumulator by c + 10. The close takes them at c + 11 and clears the
accumulator at the same edge. The first object of the next event is on the
path at c + 3 at the earliest, so its bits reach the accumulator at c + 12.
One OR over all cells and one 8-bit accumulator are therefore enough, and the
cells keep no state of the event besides their held objects.

Event tag on pair results
^^^^^^^^^^^^^^^^^^^^^^^^^

A 4-bit tag, stepped by every header on the path, goes with each broadcast,
with each pair through its cell and with each close. Nothing in the datapath
reads it. It lets the assertions check the ordering argument above on every
run (``ResultOfOpenEvent_A``, ``CloseInOrder_A``, ``CellTag_A``). A result
trails its event's close by at most nine edges, and at most one header passes
per edge, so four bits cannot alias.

Timing notes
~~~~~~~~~~~~

The unit runs at 480 MHz under the shared constraints, which give each port a
quarter of the period. The input stream goes straight into the framer's input
register and the front's first alignment stage, the APB address ends at the
decode register, and every output comes from a register.

The loops that close in one cycle are the framer's event state and CRC, the
front's counts (the 16 cut compares into the 5-bit counts), the restart mark
and drain count, the pair accumulator, the prescale counters (a 24-bit
compare, increment and select), the 66 rate counters and five fault counters
(32-bit saturating increments), and the line's address registers and expected
bits (a 128-way select from the read address). The widest logic between two
registers is the following.

* In a cell, the 16 x 16 pt product and the cosh and sine tables at t + 5, the
  32 x 13 product at t + 7, the 45-bit sum at t + 8, and the saturation select
  with two 32-bit compares per condition at t + 9.
* The 19-input OR per condition at t + 10.
* The partial products of at most 11 x 11 bits and the joined 40-bit squares
  of the sum conditions.
* In the decision, 32 mask compares of 28 bits at c + 17, and the prescale
  compare and select at c + 18.
* On the APB side, the 66-way select of the rate copies behind the rate index,
  then the group select into ``PRDATA``.

Each window register of a pair condition drives its compare in all 19 cells,
and the timing constraints treat these paths like any other, although the
registers change only in configuration mode.

The RTL holds the following storage, counted from the declarations.

================================  ========================  ====================  ====================
Storage                           Module                    Size                  Reset
================================  ========================  ====================  ====================
configuration registers           ``rjec_menu_regs``        4,724 flops           to zero
fault counters                    ``rjec_menu_regs``        5 x 32 flops          yes
held objects and held bits        ``rjec_menu_pair_cell``   19 x 54 flops         held bit
pair pipelines                    ``rjec_menu_pair_cell``   19 x 417 flops        valid, tag and pass
broadcast registers               ``rjec_menu_pairs``       4 x 64 flops          valid, header and
                                                                                  tag
close line                        ``rjec_menu_pairs``       13 x 66 flops         valid line of 8 x 5
decision stages                   ``rjec_menu_decision``    4 x 135 flops         valid bits
prescale counters                 ``rjec_menu_decision``    32 x 24 flops         to 1
running counts and read copies    ``rjec_menu_rates``       2 x 66 x 32 flops     yes
line entries                      ``rjec_menu_line``        2 RAMs of 128 x 64    no
expected bits                     ``rjec_menu_line``        128 flops             yes
================================  ========================  ====================  ====================

A cell holds 471 flops, of which 24 carry the event tag that only the
assertions read, so the 19 cells hold 8,949 and the pair array 10,177 with its
broadcast registers, OR registers, accumulator and lines. Of the 128 data bits
of the output register, 20 are always zero.

The synthesis figures of the whole unit are given in the Sign-off note and the
README once ``make synth-menu`` has run.
