// Concurrent check of the cone distance unit against the distance rules, bound into every instance.
`include "rjec_assert.svh"

module rjec_dr2_sva
  import rjec_cand_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic signed [EtaWidth-1:0] cand_eta_i,
    input logic        [PhiWidth-1:0] cand_phi_i,
    input logic signed [EtaWidth-1:0] seed_eta_i,
    input logic        [PhiWidth-1:0] seed_phi_i,
    input logic        [Dr2Width-1:0] dr2_o
);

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

  // PROPERTIES
  `RJEC_ASSERT(Distance_A, dr2_o == dr2_expected)

endmodule

bind rjec_dr2 rjec_dr2_sva u_dr2_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cand_eta_i(cand_eta_i),
    .cand_phi_i(cand_phi_i),
    .seed_eta_i(seed_eta_i),
    .seed_phi_i(seed_phi_i),
    .dr2_o     (dr2_o)
);
