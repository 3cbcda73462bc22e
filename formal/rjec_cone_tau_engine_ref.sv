// Reference of the tau engine's iterations: the seed, signal and isolation masks that each one must produce.
module rjec_cone_tau_engine_ref
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic        [   EntryWidth-1:0]               entry_i,
    input  cell_t       [     MaxCands-1:0]               cells_i,
    input  logic        [     MaxCands-1:0]               seeds_i,
    input  logic        [  RadiusWidth-1:0]               signal_radius2_i,
    input  logic        [  RadiusWidth-1:0]               isolation_radius2_i,
    input  logic        [TauLimitWidth-1:0]               limit_i,
    // the engine's stages
    input  logic                                          s2_valid_i,
    input  logic signed [     EtaWidth-1:0]               s2_eta_i,
    input  logic        [     PhiWidth-1:0]               s2_phi_i,
    input  logic                                          s3_valid_i,
    input  logic        [     MaxCands-1:0]               s3_seed_i,
    input  logic        [     MaxCands-1:0]               signal_i,
    input  logic        [     MaxCands-1:0]               isolation_i,
    input  logic        [     MaxCands-1:0][Dr2Width-1:0] dr2_i,
    input  tau_write_t                                    write_i,
    // state for the harness
    output logic        [              7:0]               since_o,
    output logic        [     MaxCands-1:0]               in_tau_o,
    output logic        [     MaxCands-1:0]               seed_o,
    output logic        [TauIndexWidth-1:0]               iteration_o,
    // checks
    output logic                                          stage_ok_o,
    output logic                                          seed_first_o,
    output logic                                          broadcast_ok_o,
    output logic                                          signal_disjoint_o,
    output logic                                          signal_inside_o,
    output logic                                          signal_valid_o,
    output logic                                          signal_complete_o,
    output logic                                          isolation_ok_o,
    output logic                                          write_ok_o
);

  typedef logic [MaxCands-1:0] cand_mask_t;

  // Iteration i reaches the member stage 4 i + 4 edges after the start.
  localparam logic [7:0] FirstMembers = 8'(IterationCycles);
  localparam logic [7:0] LastMembers = 8'(IterationCycles * MaxTaus);
  localparam int unsigned WriteDelay = SumsLatency + 1;

  // SEARCH TIME
  logic [           7:0] since_q;
  logic [EntryWidth-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
      entry_q <= '0;
    end else if (start_i) begin
      since_q <= 8'd1;
      entry_q <= entry_i;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  logic members_due;
  logic broadcast_due;

  assign members_due = since_q >= FirstMembers && since_q <= LastMembers && since_q[1:0] == 2'd0;
  assign broadcast_due = since_q + 8'd1 >= FirstMembers && since_q + 8'd1 <= LastMembers
      && since_q[1:0] == 2'd3;

  // EXPECTED SEED, SIGNAL AND ISOLATION
  cand_mask_t                     in_tau_q;
  cand_mask_t                     valid_cells;
  cand_mask_t                     eligible;
  cand_mask_t                     seed;
  cand_mask_t                     in_signal;
  cand_mask_t                     in_isolation;
  cand_mask_t                     signal;
  cand_mask_t                     isolation;
  logic                           found;
  logic       [TauIndexWidth-1:0] iteration;
  logic       [              7:0] stage_since;

  // The iteration in flight is the one whose member stage is next.
  assign stage_since = since_q + 8'd3;
  assign iteration   = TauIndexWidth'(stage_since[7:2] - 6'd1);

  for (genvar k = 0; k < MaxCands; k++) begin : g_cell
    assign valid_cells[k]  = cells_i[k].valid;
    assign in_signal[k]    = dr2_i[k] < Dr2Width'(signal_radius2_i);
    assign in_isolation[k] = dr2_i[k] < Dr2Width'(isolation_radius2_i);
  end

  always_comb begin
    eligible = seeds_i & ~in_tau_q;
    found    = eligible != '0 && TauLimitWidth'(iteration) < limit_i;
    seed     = '0;
    for (int k = MaxCands - 1; k >= 0; k--) begin
      if (found && eligible[k]) begin
        seed = '0;
        seed[k] = 1'b1;
      end
    end
    signal    = seed | (found ? valid_cells & ~in_tau_q & in_signal : '0);
    isolation = found ? valid_cells & in_isolation & ~signal : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tau_q <= '0;
    end else if (start_i) begin
      in_tau_q <= '0;
    end else if (members_due) begin
      in_tau_q <= in_tau_q | signal;
    end
  end

  // WRITES
  // The writes of a search can still come out after the next start, so the
  // expected writes go through their own delay line.
  typedef struct packed {
    logic                     due;
    logic                     found;
    logic [TauIndexWidth-1:0] index;
    logic [EntryWidth-1:0]    entry;
    logic [PhiWidth-1:0]      phi;
    logic [EtaWidth-1:0]      eta;
  } expected_write_t;

  expected_write_t                  expected;
  expected_write_t [WriteDelay-1:0] expected_q;
  expected_write_t                  write;

  always_comb begin
    expected       = '0;
    expected.due   = members_due;
    expected.found = found;
    expected.index = iteration;
    expected.entry = entry_q;
    for (int unsigned k = 0; k < MaxCands; k++) begin
      if (seed[k]) begin
        expected.phi = cells_i[k].cand.phi;
        expected.eta = cells_i[k].cand.eta;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else begin
      expected_q <= {expected_q[WriteDelay-2:0], expected};
    end
  end

  assign write = expected_q[WriteDelay-1];

  // CHECKS
  // verilog_format: off (Verible wraps inside $signed here)
  assign stage_ok_o        = s3_valid_i == members_due && s2_valid_i == broadcast_due
      && write_i.valid == write.due;
  assign seed_first_o      = !members_due || s3_seed_i == seed;
  assign broadcast_ok_o    = !broadcast_due
      || (s2_phi_i == expected.phi && s2_eta_i == $signed(expected.eta));
  assign signal_disjoint_o = !members_due || (signal_i & in_tau_q) == '0;
  assign signal_inside_o   = !members_due || (signal_i & ~seed & ~in_signal) == '0;
  assign signal_valid_o    = !members_due || (signal_i & ~valid_cells) == '0;
  assign signal_complete_o = !members_due || signal_i == signal;
  assign isolation_ok_o    = !members_due || isolation_i == isolation;
  assign write_ok_o        = !write.due
      || (write_i.entry == write.entry && write_i.index == write.index
          && write_i.result.found == write.found
          && (!write.found || (write_i.result.phi == write.phi
                               && write_i.result.eta == $signed(write.eta))));
  // verilog_format: on

  assign since_o     = since_q;
  assign in_tau_o    = in_tau_q;
  assign seed_o      = seed;
  assign iteration_o = iteration;

endmodule
