// Seeded-cone jet search over the process buffer, one jet per four-cycle iteration.
`include "rjec_assert.svh"

module rjec_cone_jet_engine
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,    // buffer loaded at this edge
    input  logic       [   EntryWidth-1:0] entry_i,
    input  cell_t      [     MaxCands-1:0] cells_i,
    input  logic       [     MaxCands-1:0] seeds_i,    // valid cells at or above the seed pt
    input  logic       [  RadiusWidth-1:0] radius2_i,
    input  logic       [JetLimitWidth-1:0] limit_i,
    output jet_write_t                     write_o,
    output logic                           done_o,
    output logic                           busy_o
);

  // BUFFER FIELDS
  cand_mask_t valid_cells;
  logic [MaxCands-1:0][PtWidth-1:0] pts;

  for (genvar k = 0; k < MaxCands; k++) begin : g_fields
    assign valid_cells[k] = cells_i[k].valid;
    assign pts[k] = cells_i[k].cand.pt;
  end

  // SEED LOOP
  cand_mask_t members;
  logic s3_valid;
  logic s3_found;
  cand_mask_t s3_seed;
  cand_mask_t clustered;
  logic [MaxCands-1:0][Dr2Width-1:0] dr2;
  logic members_valid;
  logic result_found;
  logic [JetIndexWidth-1:0] result_index;
  logic [EntryWidth-1:0] result_entry;
  logic [PhiWidth-1:0] result_phi;
  logic signed [EtaWidth-1:0] result_eta;
  logic result_last;

  rjec_cone_seed_loop #(
      .Iterations(MaxJets),
      .IndexWidth(JetIndexWidth),
      .LimitWidth(JetLimitWidth)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .entry_i        (entry_i),
      .cells_i        (cells_i),
      .seeds_i        (seeds_i),
      .limit_i        (limit_i),
      .claim_i        (members),
      .s3_valid_o     (s3_valid),
      .s3_found_o     (s3_found),
      .s3_seed_o      (s3_seed),
      .taken_o        (clustered),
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

  // S3 MEMBERS
  cand_mask_t in_cone;

  for (genvar k = 0; k < MaxCands; k++) begin : g_inside
    assign in_cone[k] = dr2[k] < Dr2Width'(radius2_i);
  end

  assign members = s3_seed | ({MaxCands{s3_found}} & valid_cells & ~clustered & in_cone);

  cand_mask_t members_q;

  always_ff @(posedge clk_i) begin
    members_q <= members;
  end

  // SUMS
  logic sums_valid;
  logic [PtWidth-1:0] sum;
  logic saturated;
  logic [MemberCountWidth-1:0] count;

  rjec_cone_sums #(
      .Sums      (1),
      .Counts    (1),
      .CountLimit(MaxCands)
  ) u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (members_valid),
      .sum_masks_i  (members_q),
      .count_masks_i(members_q),
      .values_i     (pts),
      .valid_o      (sums_valid),
      .sums_o       (sum),
      .saturated_o  (saturated),
      .counts_o     (count)
  );

  // WRITE
  always_comb begin
    write_o                  = '0;
    write_o.valid            = sums_valid;
    write_o.entry            = result_entry;
    write_o.index            = result_index;
    write_o.result.found     = result_found;
    write_o.result.saturated = saturated;
    write_o.result.members   = count;
    write_o.result.phi       = result_phi;
    write_o.result.eta       = result_eta;
    write_o.result.pt        = sum;
  end

  assign done_o = sums_valid && result_last;

  // ASSERTIONS
  logic last_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_found_q <= 1'b0;
    end else if (write_o.valid) begin
      last_found_q <= write_o.result.found;
    end
  end

  `RJEC_ASSERT_KNOWN(WriteValidKnown_A, write_o.valid)
  `RJEC_ASSERT_KNOWN(DoneKnown_A, done_o)
  `RJEC_ASSERT(SeedIsValid_A, s3_valid |-> (s3_seed & ~valid_cells) == '0)
  `RJEC_ASSERT(FoundOnlyInPrefix_A,
               write_o.valid && write_o.index != '0 && write_o.result.found |-> last_found_q)
  `RJEC_ASSERT(WriteSpacing_A, write_o.valid |=> !write_o.valid [* IterationCycles - 1])

endmodule
