// Broadcast insertion sorter of the cone finder, with the hand-off of each event to the search.
`include "rjec_assert.svh"

module rjec_cone_sorter
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cand_beat_t                   cand_i,
    input  close_beat_t                  close_i,
    input  logic        [ TimeWidth-1:0] cycle_i,
    input  logic                         search_free_i,
    input  logic                         queue_full_i,
    input  logic        [EntryWidth-1:0] alloc_entry_i,
    output allocate_t                    alloc_o,
    output handoff_t                     handoff_o,
    output cell_t       [  MaxCands-1:0] cells_o,
    output logic        [           1:0] overrun_o
);

  localparam int unsigned KeyWidth = PtWidth + 1;
  localparam logic [TimeWidth-1:0] AgeLimit = TimeWidth'(StartLimit);

  typedef logic [KeyWidth-1:0] sort_key_t;

  // HELD EVENT STATE
  logic                  held_q;
  logic [EntryWidth-1:0] held_entry_q;
  logic [ TimeWidth-1:0] held_time_q;
  logic                  blocked_q;
  logic                  drop_pending_q;
  logic [EntryWidth-1:0] drop_entry_q;

  // STEP 1: HELD EVENT
  logic [ TimeWidth-1:0] held_age;
  logic                  release_held;
  logic                  age_drop;
  logic                  release_search;
  logic                  holding;

  assign held_age = cycle_i + TimeWidth'(1'b1) - held_time_q;
  assign release_held = held_q && search_free_i;
  assign age_drop = release_held && held_age > AgeLimit;
  assign release_search = release_held && !age_drop;
  assign holding = held_q && !search_free_i;

  // STEP 2: CANDIDATE
  logic cand_insert;
  logic cand_blocks;

  assign cand_insert = cand_i.valid && !holding && !blocked_q;
  assign cand_blocks = cand_i.valid && holding;

  // STEPS 3 AND 4: CLOSE
  logic close_any;
  logic queue_drop;
  logic alloc_valid;
  logic close_overrun;
  logic close_search;
  logic close_hold;
  logic close_empties;

  assign close_any = close_i.complete || close_i.incomplete;
  assign queue_drop = close_i.complete && queue_full_i;
  assign alloc_valid = close_i.complete && !queue_full_i;
  assign close_overrun = alloc_valid && (blocked_q || holding);
  assign close_search = alloc_valid && !blocked_q && !holding && search_free_i && !release_search;
  assign close_hold = alloc_valid && !blocked_q && !holding && !close_search;
  assign close_empties = (close_i.incomplete || queue_drop) && !holding;

  // CELLS
  // Every cell compares its key with the new one. A cell keeps its candidate
  // while its key is at least the new key, so equal pt keeps arrival order.
  cell_t     [MaxCands-1:0] cell_q;
  cell_t     [MaxCands-1:0] cell_d;
  cell_t     [MaxCands-1:0] inserted;
  logic      [MaxCands-1:0] holds;
  cell_t                    incoming;
  sort_key_t                incoming_key;
  logic                     clear;

  always_comb begin
    incoming       = '0;
    incoming.valid = 1'b1;
    incoming.cand  = cand_i.cand;
  end

  assign incoming_key = {incoming.valid, incoming.cand.pt};
  assign clear = release_held || close_search || close_empties;

  for (genvar k = 0; k < MaxCands; k++) begin : g_cell
    assign holds[k] = {cell_q[k].valid, cell_q[k].cand.pt} >= incoming_key;

    if (k == 0) begin : g_first
      assign inserted[k] = holds[k] ? cell_q[k] : incoming;
    end else begin : g_next
      always_comb begin
        if (holds[k]) begin
          inserted[k] = cell_q[k];
        end else if (holds[k-1]) begin
          inserted[k] = incoming;
        end else begin
          inserted[k] = cell_q[k-1];
        end
      end
    end

    // A release and a candidate can meet at one edge, and the candidate then
    // starts the emptied cells.
    always_comb begin
      cell_d[k] = cell_q[k];
      if (clear) begin
        cell_d[k] = (k == 0 && cand_insert) ? incoming : '0;
      end else if (cand_insert) begin
        cell_d[k] = inserted[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q <= '0;
    end else begin
      cell_q <= cell_d;
    end
  end

  // A close handed off at the edge of an age drop has no candidates, because
  // any candidate of it would have met the held event and blocked it, so the
  // dropped event's cells must not reach the search at that edge.
  always_comb begin
    cells_o = cell_q;
    if (age_drop) begin
      cells_o = '0;
    end
  end

  // NEXT HELD EVENT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= 1'b0;
      held_entry_q   <= '0;
      held_time_q    <= '0;
      blocked_q      <= 1'b0;
      drop_pending_q <= 1'b0;
      drop_entry_q   <= '0;
    end else begin
      if (release_held) begin
        held_q <= 1'b0;
      end
      if (close_hold) begin
        held_q       <= 1'b1;
        held_entry_q <= alloc_entry_i;
        held_time_q  <= close_i.event_info.header_time;
      end

      if (cand_blocks) begin
        blocked_q <= 1'b1;
      end
      if (close_any) begin
        blocked_q <= 1'b0;
      end

      drop_pending_q <= age_drop && close_search;
      if (age_drop) begin
        drop_entry_q <= held_entry_q;
      end
    end
  end

  // ALLOCATION
  always_comb begin
    alloc_o            = '0;
    alloc_o.valid      = alloc_valid;
    alloc_o.overrun    = close_overrun;
    alloc_o.event_info = close_i.event_info;
  end

  // HAND-OFF PORT
  // An age drop and a close hand-off can meet at one edge. The hand-off goes
  // out at that edge and the drop one edge later, when the search is busy and
  // nothing else can use the port.
  always_comb begin
    handoff_o        = '0;
    handoff_o.valid  = release_held || close_search || drop_pending_q;
    handoff_o.search = release_search || close_search;
    if (close_search) begin
      handoff_o.entry = alloc_entry_i;
    end else if (drop_pending_q) begin
      handoff_o.entry = drop_entry_q;
    end else begin
      handoff_o.entry = held_entry_q;
    end
  end

  // OVERRUN COUNT
  logic [1:0] overrun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= '0;
    end else begin
      overrun_q <= 2'(age_drop) + 2'(close_overrun || queue_drop);
    end
  end

  assign overrun_o = overrun_q;

  // ASSERTIONS
  `RJEC_ASSERT_NEVER(CandWithClose_A, cand_i.valid && close_any)
  `RJEC_ASSERT_NEVER(CloseBothKinds_A, close_i.complete && close_i.incomplete)
  `RJEC_ASSERT(HandoffWhenFree_A, handoff_o.valid && handoff_o.search |-> search_free_i)
  `RJEC_ASSERT(OneHandoff_A, $onehot0({release_search, close_search}))
  `RJEC_ASSERT(DropPendingAlone_A, drop_pending_q |-> !release_held && !close_search)
  `RJEC_ASSERT(BusyAfterHandoff_A, handoff_o.valid && handoff_o.search |=> !search_free_i)
  `RJEC_ASSERT(HeldCellsStable_A, holding |=> $stable(cell_q))
  `RJEC_ASSERT(HeldAfterHandoffEmpty_A, release_search && close_hold |=> !cell_q[0].valid)
  `RJEC_ASSERT_NEVER(HeldWithCandidate_A, holding && cand_insert)
  `RJEC_ASSERT(AllocNotFull_A, alloc_o.valid |-> !queue_full_i)
  `RJEC_ASSERT_KNOWN(HandoffKnown_A, handoff_o.valid)
  `RJEC_ASSERT_KNOWN(AllocKnown_A, alloc_o.valid)
  `RJEC_ASSERT_KNOWN(OverrunKnown_A, overrun_o)
  `RJEC_ASSERT_KNOWN(CellsKnown_A, cell_q)

  for (genvar k = 1; k < MaxCands; k++) begin : g_order
    `RJEC_ASSERT(CellsSorted_A,
                 {cell_q[k-1].valid, cell_q[k-1].cand.pt} >= {cell_q[k].valid, cell_q[k].cand.pt})
  end

  for (genvar k = 0; k < MaxCands; k++) begin : g_empty
    `RJEC_ASSERT_NEVER(EmptyCellClear_A, !cell_q[k].valid && cell_q[k] != '0)
  end

  // COVER POINTS
  `RJEC_COVER(HandoffWithCand_C, release_search && cand_i.valid)
  `RJEC_COVER(DropWithCand_C, age_drop && cand_i.valid)
  `RJEC_COVER(HandoffWithClose_C, release_search && close_any)
  `RJEC_COVER(DropWithClose_C, age_drop && close_any)
  `RJEC_COVER(HeldAtHandoff_C, release_search && close_hold)
  `RJEC_COVER(DropThenSearch_C, age_drop && close_search)
  `RJEC_COVER(AgeAtLimit_C, release_search && held_age == AgeLimit)
  `RJEC_COVER(QueueFullDrop_C, queue_drop)
  `RJEC_COVER(QueueFullWhileHeld_C, queue_drop && holding)
  `RJEC_COVER(BlockedOverrun_C, close_overrun && blocked_q)
  `RJEC_COVER(HeldOverrun_C, close_overrun && !blocked_q)
  `RJEC_COVER(CandBlocks_C, cand_blocks)
  `RJEC_COVER(BlockedCandDropped_C, cand_i.valid && blocked_q && !holding)
  `RJEC_COVER(IncompleteWhileHeld_C, close_i.incomplete && holding)
  `RJEC_COVER(FullCandDropped_C, cand_insert && holds[MaxCands-1])
  `RJEC_COVER(FullCandPushes_C, cand_insert && cell_q[MaxCands-1].valid && !holds[MaxCands-1])
  `RJEC_COVER(TwoOverruns_C, age_drop && (close_overrun || queue_drop))

endmodule
