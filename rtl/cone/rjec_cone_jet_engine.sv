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

  localparam int unsigned PhaseWidth = $clog2(IterationCycles);
  localparam logic [JetIndexWidth-1:0] LastIteration = JetIndexWidth'(MaxJets - 1);

  typedef struct packed {
    logic                       found;
    logic [JetIndexWidth-1:0]   index;
    logic [EntryWidth-1:0]      entry;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
  } jet_side_t;

  // BUFFER FIELDS
  cand_mask_t valid_cells;

  for (genvar k = 0; k < MaxCands; k++) begin : g_valid
    assign valid_cells[k] = cells_i[k].valid;
  end

  // ITERATION CONTROL
  logic running_q;
  logic [PhaseWidth-1:0] phase_q;
  logic [JetIndexWidth-1:0] iteration_q;
  logic [EntryWidth-1:0] entry_q;
  logic select;

  assign select = running_q && phase_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      phase_q     <= '0;
      iteration_q <= '0;
      entry_q     <= '0;
    end else if (start_i) begin
      running_q   <= 1'b1;
      phase_q     <= '0;
      iteration_q <= '0;
      entry_q     <= entry_i;
    end else if (running_q) begin
      phase_q <= phase_q + 1'b1;
      if (select) begin
        iteration_q <= iteration_q + 1'b1;
        running_q   <= iteration_q != LastIteration;
      end
    end
  end

  // S0 SEED SEARCH
  // An iteration past the limit or without an eligible cell carries an empty
  // seed, so it clusters nothing and writes found = 0.
  cand_mask_t clustered_q;
  cand_mask_t eligible;
  logic found;

  assign eligible = seeds_i & ~clustered_q;
  assign found = (|eligible) && (JetLimitWidth'(iteration_q) < limit_i);

  logic s1_valid_q;
  logic s1_found_q;
  logic [JetIndexWidth-1:0] s1_index_q;
  cand_mask_t s1_seed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= select;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_found_q <= found;
    s1_index_q <= iteration_q;
    s1_seed_q  <= found ? first_set(eligible) : '0;
  end

  // S1 SEED SELECT AND BROADCAST
  logic [EtaWidth-1:0] seed_eta;
  logic [PhiWidth-1:0] seed_phi;

  always_comb begin
    seed_eta = '0;
    seed_phi = '0;
    for (int unsigned k = 0; k < MaxCands; k++) begin
      seed_eta = seed_eta | (s1_seed_q[k] ? $unsigned(cells_i[k].cand.eta) : '0);
      seed_phi = seed_phi | (s1_seed_q[k] ? cells_i[k].cand.phi : '0);
    end
  end

  logic s2_valid_q;
  logic s2_found_q;
  logic [JetIndexWidth-1:0] s2_index_q;
  cand_mask_t s2_seed_q;
  logic signed [EtaWidth-1:0] s2_eta_q;
  logic [PhiWidth-1:0] s2_phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_found_q <= s1_found_q;
    s2_index_q <= s1_index_q;
    s2_seed_q  <= s1_seed_q;
    s2_eta_q   <= $signed(seed_eta);
    s2_phi_q   <= seed_phi;
  end

  // S2 AND S3 DISTANCES
  logic [MaxCands-1:0][Dr2Width-1:0] dr2;

  for (genvar k = 0; k < MaxCands; k++) begin : g_dr2
    rjec_dr2 u_dr2 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cand_eta_i(cells_i[k].cand.eta),
        .cand_phi_i(cells_i[k].cand.phi),
        .seed_eta_i(s2_eta_q),
        .seed_phi_i(s2_phi_q),
        .dr2_o     (dr2[k])
    );
  end

  logic s3_valid_q;
  jet_side_t s3_side_q;
  cand_mask_t s3_seed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_side_q.found <= s2_found_q;
    s3_side_q.index <= s2_index_q;
    s3_side_q.entry <= entry_q;
    s3_side_q.phi   <= s2_phi_q;
    s3_side_q.eta   <= s2_eta_q;
    s3_seed_q       <= s2_seed_q;
  end

  // S3 MEMBERS
  cand_mask_t in_cone;
  cand_mask_t members;

  for (genvar k = 0; k < MaxCands; k++) begin : g_inside
    assign in_cone[k] = dr2[k] < Dr2Width'(radius2_i);
  end

  assign members = s3_seed_q | ({MaxCands{s3_side_q.found}} & valid_cells & ~clustered_q & in_cone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clustered_q <= '0;
    end else if (start_i) begin
      clustered_q <= '0;
    end else if (s3_valid_q) begin
      clustered_q <= clustered_q | members;
    end
  end

  logic members_valid_q;
  cand_mask_t members_q;
  jet_side_t members_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      members_valid_q <= 1'b0;
    end else begin
      members_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    members_q      <= members;
    members_side_q <= s3_side_q;
  end

  // SUMS
  logic [MaxCands-1:0][PtWidth-1:0] pts;
  logic sums_valid;
  logic [PtWidth-1:0] sum;
  logic saturated;
  logic [MemberCountWidth-1:0] count;
  jet_side_t sums_side;

  for (genvar k = 0; k < MaxCands; k++) begin : g_pt
    assign pts[k] = cells_i[k].cand.pt;
  end

  rjec_cone_sums #(
      .Sums      (1),
      .Counts    (1),
      .CountLimit(MaxCands)
  ) u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (members_valid_q),
      .sum_masks_i  (members_q),
      .count_masks_i(members_q),
      .values_i     (pts),
      .valid_o      (sums_valid),
      .sums_o       (sum),
      .saturated_o  (saturated),
      .counts_o     (count)
  );

  rjec_delay #(
      .Width($bits(jet_side_t)),
      .Depth(SumsLatency),
      .Reset(1'b0)
  ) u_side_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(members_side_q),
      .data_o(sums_side)
  );

  // WRITE
  always_comb begin
    write_o                  = '0;
    write_o.valid            = sums_valid;
    write_o.entry            = sums_side.entry;
    write_o.index            = sums_side.index;
    write_o.result.found     = sums_side.found;
    write_o.result.saturated = saturated;
    write_o.result.members   = count;
    write_o.result.phi       = sums_side.phi;
    write_o.result.eta       = sums_side.eta;
    write_o.result.pt        = sum;
  end

  assign done_o = sums_valid && sums_side.index == LastIteration;

  // The buffer is read from S0 up to the first sums stage.
  assign busy_o = running_q || s1_valid_q || s2_valid_q || s3_valid_q || members_valid_q;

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
  `RJEC_ASSERT(StartWhenIdle_A, start_i |-> !running_q)
  `RJEC_ASSERT(BufferReleased_A,
               start_i |=> !(s1_valid_q || s2_valid_q || s3_valid_q || members_valid_q))
  `RJEC_ASSERT(SeedOneHot_A, s1_valid_q |-> $onehot0(s1_seed_q))
  `RJEC_ASSERT(SeedMatchesFound_A, s1_valid_q |-> (|s1_seed_q) == s1_found_q)
  `RJEC_ASSERT(SeedNotClustered_A, s1_valid_q |-> (s1_seed_q & clustered_q) == '0)
  `RJEC_ASSERT(SeedIsValid_A, s1_valid_q |-> (s1_seed_q & ~valid_cells) == '0)
  `RJEC_ASSERT(MembersUnclustered_A, s3_valid_q |-> (members & clustered_q) == '0)
  `RJEC_ASSERT(FoundMeansMembers_A, s3_valid_q |-> (|members) == s3_side_q.found)
  `RJEC_ASSERT(FoundOnlyInPrefix_A,
               write_o.valid && write_o.index != '0 && write_o.result.found |-> last_found_q)
  `RJEC_ASSERT(WriteSpacing_A, write_o.valid |=> !write_o.valid [* IterationCycles - 1])

endmodule
