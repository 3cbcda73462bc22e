// Seed loop of a cone engine: iterations, seed search and broadcast, distances and the side band.
`include "rjec_assert.svh"

module rjec_cone_seed_loop
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
#(
    parameter int unsigned Iterations = MaxJets,
    parameter int unsigned IndexWidth = JetIndexWidth,
    parameter int unsigned LimitWidth = JetLimitWidth
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,          // buffer loaded
    input  logic        [EntryWidth-1:0]               entry_i,
    // Only the coordinates are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cell_t       [  MaxCands-1:0]               cells_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cand_mask_t                                 seeds_i,          // cells that may seed
    input  logic        [LimitWidth-1:0]               limit_i,
    input  cand_mask_t                                 claim_i,          // cells taken at S3
    output logic                                       s3_valid_o,
    output logic                                       s3_found_o,
    output cand_mask_t                                 s3_seed_o,
    output cand_mask_t                                 taken_o,
    output logic        [  MaxCands-1:0][Dr2Width-1:0] dr2_o,
    output logic                                       members_valid_o,
    output logic                                       result_found_o,
    output logic        [IndexWidth-1:0]               result_index_o,
    output logic        [EntryWidth-1:0]               result_entry_o,
    output logic        [  PhiWidth-1:0]               result_phi_o,
    output logic signed [  EtaWidth-1:0]               result_eta_o,
    output logic                                       result_last_o,
    output logic                                       busy_o
);

  localparam int unsigned PhaseWidth = $clog2(IterationCycles);
  localparam logic [IndexWidth-1:0] LastIteration = IndexWidth'(Iterations - 1);

  typedef struct packed {
    logic                       found;
    logic [IndexWidth-1:0]      index;
    logic [EntryWidth-1:0]      entry;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
  } side_t;

  // ITERATION CONTROL
  logic running_q;
  logic [PhaseWidth-1:0] phase_q;
  logic [IndexWidth-1:0] iteration_q;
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
  // seed, so it takes nothing and writes found = 0.
  cand_mask_t taken_q;
  cand_mask_t eligible;
  logic found;

  assign eligible = seeds_i & ~taken_q;
  assign found = (|eligible) && (LimitWidth'(iteration_q) < limit_i);

  logic s1_valid_q;
  logic s1_found_q;
  logic [IndexWidth-1:0] s1_index_q;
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
  logic [IndexWidth-1:0] s2_index_q;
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
  for (genvar k = 0; k < MaxCands; k++) begin : g_dr2
    rjec_dr2 u_dr2 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cand_eta_i(cells_i[k].cand.eta),
        .cand_phi_i(cells_i[k].cand.phi),
        .seed_eta_i(s2_eta_q),
        .seed_phi_i(s2_phi_q),
        .dr2_o     (dr2_o[k])
    );
  end

  logic s3_valid_q;
  side_t s3_side_q;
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

  assign s3_valid_o = s3_valid_q;
  assign s3_found_o = s3_side_q.found;
  assign s3_seed_o  = s3_seed_q;

  // S3 TAKEN CELLS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (start_i) begin
      taken_q <= '0;
    end else if (s3_valid_q) begin
      taken_q <= taken_q | claim_i;
    end
  end

  assign taken_o = taken_q;

  // MEMBER REGISTER AND SIDE BAND
  // The engine registers its masks at the same edge and sums them over
  // SumsLatency edges, beside which the side record waits.
  logic  members_valid_q;
  side_t members_side_q;
  side_t result_side;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      members_valid_q <= 1'b0;
    end else begin
      members_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    members_side_q <= s3_side_q;
  end

  rjec_delay #(
      .Width($bits(side_t)),
      .Depth(SumsLatency),
      .Reset(1'b0)
  ) u_side_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(members_side_q),
      .data_o(result_side)
  );

  assign members_valid_o = members_valid_q;
  assign result_found_o  = result_side.found;
  assign result_index_o  = result_side.index;
  assign result_entry_o  = result_side.entry;
  assign result_phi_o    = result_side.phi;
  assign result_eta_o    = result_side.eta;
  assign result_last_o   = result_side.index == LastIteration;

  // The buffer is read from S0 up to the first sums stage.
  assign busy_o = running_q || s1_valid_q || s2_valid_q || s3_valid_q || members_valid_q;

  // ASSERTIONS
  `RJEC_ASSERT(StartWhenIdle_A, start_i |-> !running_q)
  `RJEC_ASSERT(BufferReleased_A,
               start_i |=> !(s1_valid_q || s2_valid_q || s3_valid_q || members_valid_q))
  `RJEC_ASSERT(SeedOneHot_A, s1_valid_q |-> $onehot0(s1_seed_q))
  `RJEC_ASSERT(SeedMatchesFound_A, s1_valid_q |-> (|s1_seed_q) == s1_found_q)
  `RJEC_ASSERT(SeedNotTaken_A, s1_valid_q |-> (s1_seed_q & taken_q) == '0)
  `RJEC_ASSERT(SeedInSeeds_A, s1_valid_q |-> (s1_seed_q & ~seeds_i) == '0)
  `RJEC_ASSERT(ClaimNotTaken_A, s3_valid_q |-> (claim_i & taken_q) == '0)
  `RJEC_ASSERT(ClaimMeansFound_A, s3_valid_q |-> (|claim_i) == s3_side_q.found)

endmodule
