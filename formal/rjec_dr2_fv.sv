// Formal harness that holds the cone distance unit to the distance rules for every pair of coordinates.
module rjec_dr2_fv
  import rjec_cand_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic signed [EtaWidth-1:0] cand_eta_i,
    input logic        [PhiWidth-1:0] cand_phi_i,
    input logic signed [EtaWidth-1:0] seed_eta_i,
    input logic        [PhiWidth-1:0] seed_phi_i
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
`endif

endmodule
