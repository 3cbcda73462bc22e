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

  localparam int unsigned PhaseWidth = $clog2(IterationCycles);
  localparam logic [TauIndexWidth-1:0] LastIteration = TauIndexWidth'(MaxTaus - 1);

  typedef struct packed {
    logic                       found;
    logic [TauIndexWidth-1:0]   index;
    logic [EntryWidth-1:0]      entry;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
  } tau_side_t;

  // BUFFER FIELDS
  cand_mask_t valid_cells;
  cand_mask_t charged_cells;
  cand_mask_t neutral_cells;

  for (genvar k = 0; k < MaxCands; k++) begin : g_fields
    assign valid_cells[k] = cells_i[k].valid;
    assign charged_cells[k] = cells_i[k].cand.pid <= PID_MUON;
    assign neutral_cells[k] = cells_i[k].cand.pid == PID_PHOTON ||
        cells_i[k].cand.pid == PID_NEUTRAL_HADRON;
  end

  // ITERATION CONTROL
  logic running_q;
  logic [PhaseWidth-1:0] phase_q;
  logic [TauIndexWidth-1:0] iteration_q;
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
  cand_mask_t in_tau_q;
  cand_mask_t eligible;
  logic found;

  assign eligible = seeds_i & ~in_tau_q;
  assign found = (|eligible) && (TauLimitWidth'(iteration_q) < limit_i);

  logic s1_valid_q;
  logic s1_found_q;
  logic [TauIndexWidth-1:0] s1_index_q;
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
  logic [TauIndexWidth-1:0] s2_index_q;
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
  tau_side_t s3_side_q;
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

  // S3 SIGNAL AND ISOLATION MEMBERS
  // Isolation members may sit in an earlier tau, but never in this one's signal cone.
  cand_mask_t inside_signal;
  cand_mask_t inside_isolation;
  cand_mask_t signal;
  cand_mask_t isolation;

  for (genvar k = 0; k < MaxCands; k++) begin : g_inside
    assign inside_signal[k] = dr2[k] < Dr2Width'(signal_radius2_i);
    assign inside_isolation[k] = dr2[k] < Dr2Width'(isolation_radius2_i);
  end

  assign signal = s3_seed_q |
      ({MaxCands{s3_side_q.found}} & valid_cells & ~in_tau_q & inside_signal);
  assign isolation = {MaxCands{s3_side_q.found}} & valid_cells & inside_isolation & ~signal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tau_q <= '0;
    end else if (start_i) begin
      in_tau_q <= '0;
    end else if (s3_valid_q) begin
      in_tau_q <= in_tau_q | signal;
    end
  end

  logic members_valid_q;
  cand_mask_t signal_q;
  cand_mask_t isolation_q;
  tau_side_t members_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      members_valid_q <= 1'b0;
    end else begin
      members_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    signal_q       <= signal;
    isolation_q    <= isolation;
    members_side_q <= s3_side_q;
  end

  // SUMS
  localparam int unsigned SumSignal = 0;
  localparam int unsigned SumIsolation = 1;
  localparam int unsigned CountCharged = 0;
  localparam int unsigned CountNeutral = 1;

  logic [MaxCands-1:0][PtWidth-1:0] pts;
  logic sums_valid;
  logic [1:0][PtWidth-1:0] sums;
  logic [1:0] saturated;
  logic [1:0][MemberCountWidth-1:0] counts;
  tau_side_t sums_side;

  for (genvar k = 0; k < MaxCands; k++) begin : g_pt
    assign pts[k] = cells_i[k].cand.pt;
  end

  rjec_cone_sums #(
      .Sums      (2),
      .Counts    (2),
      .CountLimit(32'(TauCountMax))
  ) u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (members_valid_q),
      .sum_masks_i  ({isolation_q, signal_q}),
      .count_masks_i({signal_q & neutral_cells, signal_q & charged_cells}),
      .values_i     (pts),
      .valid_o      (sums_valid),
      .sums_o       (sums),
      .saturated_o  (saturated),
      .counts_o     (counts)
  );

  rjec_delay #(
      .Width($bits(tau_side_t)),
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
    write_o.result.saturated = |saturated;
    write_o.result.neutral   = TauCountWidth'(counts[CountNeutral]);
    write_o.result.charged   = TauCountWidth'(counts[CountCharged]);
    write_o.result.isolation = sums[SumIsolation];
    write_o.result.phi       = sums_side.phi;
    write_o.result.eta       = sums_side.eta;
    write_o.result.pt        = sums[SumSignal];
  end

  assign done_o = sums_valid && sums_side.index == LastIteration;

  // The buffer is read from S0 up to the first sums stage.
  assign busy_o = running_q || s1_valid_q || s2_valid_q || s3_valid_q || members_valid_q;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(WriteValidKnown_A, write_o.valid)
  `RJEC_ASSERT_KNOWN(DoneKnown_A, done_o)
  `RJEC_ASSERT(StartWhenIdle_A, start_i |-> !running_q)
  `RJEC_ASSERT(BufferReleased_A,
               start_i |=> !(s1_valid_q || s2_valid_q || s3_valid_q || members_valid_q))
  `RJEC_ASSERT(SeedOneHot_A, s1_valid_q |-> $onehot0(s1_seed_q))
  `RJEC_ASSERT(SeedMatchesFound_A, s1_valid_q |-> (|s1_seed_q) == s1_found_q)
  `RJEC_ASSERT(SeedNotInTau_A, s1_valid_q |-> (s1_seed_q & in_tau_q) == '0)
  `RJEC_ASSERT(SeedIsCharged_A, s1_valid_q |-> (s1_seed_q & ~(valid_cells & charged_cells)) == '0)
  `RJEC_ASSERT(SignalNotInTau_A, s3_valid_q |-> (signal & in_tau_q) == '0)
  `RJEC_ASSERT(FoundMeansSignal_A, s3_valid_q |-> (|signal) == s3_side_q.found)
  `RJEC_ASSERT(CountsWithinSignal_A,
               members_valid_q |-> (signal_q & ~(charged_cells | neutral_cells)) == '0)
  `RJEC_ASSERT(WriteSpacing_A, write_o.valid |=> !write_o.valid [* IterationCycles - 1])

endmodule
