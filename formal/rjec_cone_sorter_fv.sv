// Formal harness that holds the cone sorter's cells to key order, each candidate at its rank.
module rjec_cone_sorter_fv
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input cand_beat_t                   cand_i,
    input close_beat_t                  close_i,
    input logic        [ TimeWidth-1:0] cycle_i,
    input logic                         search_free_i,
    input logic                         queue_full_i,
    input logic        [EntryWidth-1:0] alloc_entry_i,
    input logic                         watch_i
);

  // UNIT UNDER PROOF
  // verilator lint_off UNUSEDSIGNAL
  allocate_t                alloc;
  handoff_t                 handoff;
  cell_t     [MaxCands-1:0] cells;
  logic      [         1:0] overrun;
  // verilator lint_on UNUSEDSIGNAL

  rjec_cone_sorter u_sorter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand_i),
      .close_i      (close_i),
      .cycle_i      (cycle_i),
      .search_free_i(search_free_i),
      .queue_full_i (queue_full_i),
      .alloc_entry_i(alloc_entry_i),
      .alloc_o      (alloc),
      .handoff_o    (handoff),
      .cells_o      (cells),
      .overrun_o    (overrun)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The framer never sends a candidate and a close at one edge, nor a close
  // of both kinds.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      CandOrClose_M : assume (!(cand_i.valid && (close_i.complete || close_i.incomplete)));
      OneCloseKind_M : assume (!(close_i.complete && close_i.incomplete));
    end
  end

  // REFERENCE
  // The cells, and the insert and clear decisions of the sorter's steps, are
  // read by name. The proof covers where a candidate goes, not whether. The
  // cell register is read rather than the port, which shows no cells at the
  // edge of an age drop.
  logic [CountWidth-1:0] count;
  logic                  sorted;
  logic                  empty_zero;
  logic                  count_ok;
  logic                  rank_ok;
  logic                  rank_range;

  rjec_cone_sorter_ref u_ref (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .insert_i    (u_sorter.cand_insert),
      .clear_i     (u_sorter.clear),
      .watch_i     (watch_i),
      .cand_i      (cand_i.cand),
      .cells_i     (u_sorter.cell_q),
      .count_o     (count),
      .sorted_o    (sorted),
      .empty_zero_o(empty_zero),
      .count_ok_o  (count_ok),
      .rank_ok_o   (rank_ok),
      .rank_range_o(rank_range)
  );

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Sorted_A : assert (sorted);
      EmptyZero_A : assert (empty_zero);
      Count_A : assert (count_ok);
      Rank_A : assert (rank_ok);
      RankRange_L : assert (rank_range);
    end
  end

  // COVERS
  // Covers that read the cells are reached a few steps from reset. Those of a
  // full sorter read only the count and the control, because a cover that
  // read the cells 66 steps deep did not finish in ten minutes. The cover
  // task keeps reset released after the first cycle.
`ifdef COVER
  always_comb begin
    if (!first_q) begin
      assume (rst_ni);
    end
  end
`endif

  localparam logic [CountWidth-1:0] Full = CountWidth'(MaxCands);

  logic [MaxCands-1:0] ties;

  for (genvar k = 0; k < MaxCands; k++) begin : g_tie
    assign ties[k] = u_sorter.cell_q[k].valid && u_sorter.cell_q[k].cand.pt == cand_i.cand.pt;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      WatchedTie_C : cover (u_sorter.cand_insert && !u_sorter.clear && watch_i && |ties);
      WatchedPassed_C :
      cover (u_ref.watched_q && u_sorter.cand_insert && !u_sorter.clear
                               && cand_i.cand.pt > u_ref.watched_cand_q.pt);
      LimitHandoff_C :
      cover (u_sorter.release_search && u_sorter.held_age == TimeWidth'(StartLimit));
      AgeDrop_C : cover (u_sorter.age_drop);
      Full_C : cover (count == Full);
      FullArrival_C : cover (u_sorter.cand_insert && !u_sorter.clear && count == Full);
      FullHandoff_C : cover (handoff.valid && handoff.search && count == Full);
    end
  end
`endif

endmodule
