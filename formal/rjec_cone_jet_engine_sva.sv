// Concurrent checks of the jet engine's seed and member masks, bound into the engine.
`include "rjec_assert.svh"

module rjec_cone_jet_engine_sva
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          start_i,
    input logic        [   EntryWidth-1:0]               entry_i,
    input cell_t       [     MaxCands-1:0]               cells_i,
    input logic        [     MaxCands-1:0]               seeds_i,
    input logic        [  RadiusWidth-1:0]               radius2_i,
    input logic        [JetLimitWidth-1:0]               limit_i,
    input logic                                          s2_valid_q,
    input logic signed [     EtaWidth-1:0]               s2_eta_q,
    input logic        [     PhiWidth-1:0]               s2_phi_q,
    input logic                                          s3_valid_q,
    input logic        [     MaxCands-1:0]               s3_seed_q,
    input logic        [     MaxCands-1:0]               members,
    input logic        [     MaxCands-1:0][Dr2Width-1:0] dr2,
    input jet_write_t                                    write_o
);

  // REFERENCE
  logic stage_ok;
  logic seed_first;
  logic broadcast_ok;
  logic members_disjoint;
  logic members_inside;
  logic members_valid;
  logic members_complete;
  logic write_ok;

  rjec_cone_jet_engine_ref u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .entry_i           (entry_i),
      .cells_i           (cells_i),
      .seeds_i           (seeds_i),
      .radius2_i         (radius2_i),
      .limit_i           (limit_i),
      .s2_valid_i        (s2_valid_q),
      .s2_eta_i          (s2_eta_q),
      .s2_phi_i          (s2_phi_q),
      .s3_valid_i        (s3_valid_q),
      .s3_seed_i         (s3_seed_q),
      .members_i         (members),
      .dr2_i             (dr2),
      .write_i           (write_o),
      .since_o           (),
      .clustered_o       (),
      .seed_o            (),
      .iteration_o       (),
      .stage_ok_o        (stage_ok),
      .seed_first_o      (seed_first),
      .broadcast_ok_o    (broadcast_ok),
      .members_disjoint_o(members_disjoint),
      .members_inside_o  (members_inside),
      .members_valid_o   (members_valid),
      .members_complete_o(members_complete),
      .write_ok_o        (write_ok)
  );

  // PROPERTIES
  `RJEC_ASSERT(Stages_A, stage_ok)
  `RJEC_ASSERT(SeedFirst_A, seed_first)
  `RJEC_ASSERT(SeedBroadcast_A, broadcast_ok)
  `RJEC_ASSERT(MembersDisjoint_A, members_disjoint)
  `RJEC_ASSERT(MembersInside_A, members_inside)
  `RJEC_ASSERT(MembersValid_A, members_valid)
  `RJEC_ASSERT(MembersComplete_A, members_complete)
  `RJEC_ASSERT(Write_A, write_ok)

endmodule

bind rjec_cone_jet_engine rjec_cone_jet_engine_sva u_jet_engine_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (start_i),
    .entry_i   (entry_i),
    .cells_i   (cells_i),
    .seeds_i   (seeds_i),
    .radius2_i (radius2_i),
    .limit_i   (limit_i),
    .s2_valid_q(u_loop.s2_valid_q),
    .s2_eta_q  (u_loop.s2_eta_q),
    .s2_phi_q  (u_loop.s2_phi_q),
    .s3_valid_q(s3_valid),
    .s3_seed_q (s3_seed),
    .members   (members),
    .dr2       (dr2),
    .write_o   (write_o)
);
