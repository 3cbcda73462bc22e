// Tau search over the process buffer with signal and isolation cones, one tau per iteration.
`include "rjec_assert.svh"

module rjec_cone_tau_engine
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,              // buffer loaded at this edge
    input  logic       [   EntryWidth-1:0] entry_i,
    input  cell_t      [     MaxCands-1:0] cells_i,
    input  logic       [     MaxCands-1:0] seeds_i,              // charged seed candidates
    input  logic       [  RadiusWidth-1:0] signal_radius2_i,
    input  logic       [  RadiusWidth-1:0] isolation_radius2_i,
    input  logic       [TauLimitWidth-1:0] limit_i,
    output tau_write_t                     write_o,
    output logic                           done_o,
    output logic                           busy_o
);

  // BUFFER FIELDS
  cand_mask_t valid_cells;
  cand_mask_t charged_cells;
  cand_mask_t neutral_cells;
  logic [MaxCands-1:0][PtWidth-1:0] pts;

  for (genvar k = 0; k < MaxCands; k++) begin : g_fields
    assign valid_cells[k] = cells_i[k].valid;
    assign charged_cells[k] = cells_i[k].cand.pid <= PID_MUON;
    assign neutral_cells[k] = cells_i[k].cand.pid == PID_PHOTON ||
        cells_i[k].cand.pid == PID_NEUTRAL_HADRON;
    assign pts[k] = cells_i[k].cand.pt;
  end

  // SEED LOOP
  cand_mask_t signal;
  logic s3_valid;
  logic s3_found;
  cand_mask_t s3_seed;
  cand_mask_t in_tau;
  logic [MaxCands-1:0][Dr2Width-1:0] dr2;
  logic members_valid;
  logic result_found;
  logic [TauIndexWidth-1:0] result_index;
  logic [EntryWidth-1:0] result_entry;
  logic [PhiWidth-1:0] result_phi;
  logic signed [EtaWidth-1:0] result_eta;
  logic result_last;

  rjec_cone_seed_loop #(
      .Iterations(MaxTaus),
      .IndexWidth(TauIndexWidth),
      .LimitWidth(TauLimitWidth)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .entry_i        (entry_i),
      .cells_i        (cells_i),
      .seeds_i        (seeds_i),
      .limit_i        (limit_i),
      .claim_i        (signal),
      .s3_valid_o     (s3_valid),
      .s3_found_o     (s3_found),
      .s3_seed_o      (s3_seed),
      .taken_o        (in_tau),
      .dr2_o          (dr2),
      .members_valid_o(members_valid),
      .result_found_o (result_found),
      .result_index_o (result_index),
      .result_entry_o (result_entry),
      .result_phi_o   (result_phi),
      .result_eta_o   (result_eta),
      .result_last_o  (result_last),
      .busy_o         (busy_o)
  );

  // S3 SIGNAL AND ISOLATION MEMBERS
  // Isolation members may sit in an earlier tau, but never in this one's signal cone.
  cand_mask_t inside_signal;
  cand_mask_t inside_isolation;
  cand_mask_t isolation;

  for (genvar k = 0; k < MaxCands; k++) begin : g_inside
    assign inside_signal[k] = dr2[k] < Dr2Width'(signal_radius2_i);
    assign inside_isolation[k] = dr2[k] < Dr2Width'(isolation_radius2_i);
  end

  assign signal = s3_seed | ({MaxCands{s3_found}} & valid_cells & ~in_tau & inside_signal);
  assign isolation = {MaxCands{s3_found}} & valid_cells & inside_isolation & ~signal;

  cand_mask_t signal_q;
  cand_mask_t isolation_q;

  always_ff @(posedge clk_i) begin
    signal_q    <= signal;
    isolation_q <= isolation;
  end

  // SUMS
  localparam int unsigned SumSignal = 0;
  localparam int unsigned SumIsolation = 1;
  localparam int unsigned CountCharged = 0;
  localparam int unsigned CountNeutral = 1;

  logic sums_valid;
  logic [1:0][PtWidth-1:0] sums;
  logic [1:0] saturated;
  logic [1:0][MemberCountWidth-1:0] counts;

  rjec_cone_sums #(
      .Sums      (2),
      .Counts    (2),
      .CountLimit(32'(TauCountMax))
  ) u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (members_valid),
      .sum_masks_i  ({isolation_q, signal_q}),
      .count_masks_i({signal_q & neutral_cells, signal_q & charged_cells}),
      .values_i     (pts),
      .valid_o      (sums_valid),
      .sums_o       (sums),
      .saturated_o  (saturated),
      .counts_o     (counts)
  );

  // WRITE
  always_comb begin
    write_o                  = '0;
    write_o.valid            = sums_valid;
    write_o.entry            = result_entry;
    write_o.index            = result_index;
    write_o.result.found     = result_found;
    write_o.result.saturated = |saturated;
    write_o.result.neutral   = TauCountWidth'(counts[CountNeutral]);
    write_o.result.charged   = TauCountWidth'(counts[CountCharged]);
    write_o.result.isolation = sums[SumIsolation];
    write_o.result.phi       = result_phi;
    write_o.result.eta       = result_eta;
    write_o.result.pt        = sums[SumSignal];
  end

  assign done_o = sums_valid && result_last;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(WriteValidKnown_A, write_o.valid)
  `RJEC_ASSERT_KNOWN(DoneKnown_A, done_o)
  `RJEC_ASSERT(SeedIsCharged_A, s3_valid |-> (s3_seed & ~(valid_cells & charged_cells)) == '0)
  `RJEC_ASSERT(CountsWithinSignal_A,
               members_valid |-> (signal_q & ~(charged_cells | neutral_cells)) == '0)
  `RJEC_ASSERT(WriteSpacing_A, write_o.valid |=> !write_o.valid [* IterationCycles - 1])

endmodule
