// Formal harness that holds the cone distance unit to the distance rules for every pair of coordinates.
module rjec_dr2_fv
  import rjec_cand_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic signed [EtaWidth-1:0] cand_eta_i,
    input logic        [PhiWidth-1:0] cand_phi_i,
    input logic signed [EtaWidth-1:0] seed_eta_i,
    input logic        [PhiWidth-1:0] seed_phi_i,
    // only for the covers
    // verilator lint_off UNUSEDSIGNAL
    input logic        [Dr2Width-2:0] radius2_i
    // verilator lint_on UNUSEDSIGNAL
);

  // UNIT UNDER PROOF
  logic [Dr2Width-1:0] dr2;

  rjec_dr2 u_dr2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cand_eta_i(cand_eta_i),
      .cand_phi_i(cand_phi_i),
      .seed_eta_i(seed_eta_i),
      .seed_phi_i(seed_phi_i),
      .dr2_o     (dr2)
  );

`ifdef FORMAL
  // REFERENCE
  logic [Dr2Width-1:0] dr2_expected;

  rjec_dr2_ref u_ref (
      .clk_i     (clk_i),
      .cand_eta_i(cand_eta_i),
      .cand_phi_i(cand_phi_i),
      .seed_eta_i(seed_eta_i),
      .seed_phi_i(seed_phi_i),
      .dr2_o     (dr2_expected)
  );

  // The unit has no reset, so the check waits for one edge of inputs.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (!first_q) begin
      Distance_A : assert (dr2 == dr2_expected);
    end
  end

  // COVERS
  // A radius register is one bit narrower than dR2, as in the engines. The
  // inputs of the edge before are those that gave the dR2 now.
  logic [Dr2Width-1:0] radius2_q;
  logic [PhiWidth-1:0] cand_phi_q;
  logic [PhiWidth-1:0] seed_phi_q;

  always_ff @(posedge clk_i) begin
    radius2_q  <= Dr2Width'(radius2_i);
    cand_phi_q <= cand_phi_i;
    seed_phi_q <= seed_phi_i;
  end

  always_ff @(posedge clk_i) begin
    if (!first_q) begin
      Inside_C : cover (dr2 != '0 && dr2 < radius2_q);
      OnRadius_C : cover (dr2 != '0 && dr2 == radius2_q);
      Outside_C : cover (dr2 > radius2_q && radius2_q != '0 && dr2 != Dr2Max);
      Saturated_C : cover (dr2 == Dr2Max);
      AcrossPhiZero_C :
      cover (dr2 != '0 && dr2 < radius2_q && cand_phi_q < PhiWidth'(16)
                               && seed_phi_q > PhiWidth'(1007));
    end
  end
`endif

endmodule
