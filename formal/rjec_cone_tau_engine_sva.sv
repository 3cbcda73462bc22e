// Concurrent checks of the tau engine's seed, signal and isolation masks, bound into the engine.
`include "rjec_assert.svh"

module rjec_cone_tau_engine_sva
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          start_i,
    input logic        [   EntryWidth-1:0]               entry_i,
    input cell_t       [     MaxCands-1:0]               cells_i,
    input logic        [     MaxCands-1:0]               seeds_i,
    input logic        [  RadiusWidth-1:0]               signal_radius2_i,
    input logic        [  RadiusWidth-1:0]               isolation_radius2_i,
    input logic        [TauLimitWidth-1:0]               limit_i,
    input logic                                          s2_valid_q,
    input logic signed [     EtaWidth-1:0]               s2_eta_q,
    input logic        [     PhiWidth-1:0]               s2_phi_q,
    input logic                                          s3_valid_q,
    input logic        [     MaxCands-1:0]               s3_seed_q,
    input logic        [     MaxCands-1:0]               signal,
    input logic        [     MaxCands-1:0]               isolation,
    input logic        [     MaxCands-1:0][Dr2Width-1:0] dr2,
    input tau_write_t                                    write_o
);

  // REFERENCE
  logic stage_ok;
  logic seed_first;
  logic broadcast_ok;
  logic signal_disjoint;
  logic signal_inside;
  logic signal_valid;
  logic signal_complete;
  logic isolation_ok;
  logic write_ok;

  rjec_cone_tau_engine_ref u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .entry_i            (entry_i),
      .cells_i            (cells_i),
      .seeds_i            (seeds_i),
      .signal_radius2_i   (signal_radius2_i),
      .isolation_radius2_i(isolation_radius2_i),
      .limit_i            (limit_i),
      .s2_valid_i         (s2_valid_q),
      .s2_eta_i           (s2_eta_q),
      .s2_phi_i           (s2_phi_q),
      .s3_valid_i         (s3_valid_q),
      .s3_seed_i          (s3_seed_q),
      .signal_i           (signal),
      .isolation_i        (isolation),
      .dr2_i              (dr2),
      .write_i            (write_o),
      .since_o            (),
      .in_tau_o           (),
      .seed_o             (),
      .iteration_o        (),
      .stage_ok_o         (stage_ok),
      .seed_first_o       (seed_first),
      .broadcast_ok_o     (broadcast_ok),
      .signal_disjoint_o  (signal_disjoint),
      .signal_inside_o    (signal_inside),
      .signal_valid_o     (signal_valid),
      .signal_complete_o  (signal_complete),
      .isolation_ok_o     (isolation_ok),
      .write_ok_o         (write_ok)
  );

  // PROPERTIES
  `RJEC_ASSERT(Stages_A, stage_ok)
  `RJEC_ASSERT(SeedFirst_A, seed_first)
  `RJEC_ASSERT(SeedBroadcast_A, broadcast_ok)
  `RJEC_ASSERT(SignalDisjoint_A, signal_disjoint)
  `RJEC_ASSERT(SignalInside_A, signal_inside)
  `RJEC_ASSERT(SignalValid_A, signal_valid)
  `RJEC_ASSERT(SignalComplete_A, signal_complete)
  `RJEC_ASSERT(Isolation_A, isolation_ok)
  `RJEC_ASSERT(Write_A, write_ok)

endmodule

bind rjec_cone_tau_engine rjec_cone_tau_engine_sva u_tau_engine_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .start_i            (start_i),
    .entry_i            (entry_i),
    .cells_i            (cells_i),
    .seeds_i            (seeds_i),
    .signal_radius2_i   (signal_radius2_i),
    .isolation_radius2_i(isolation_radius2_i),
    .limit_i            (limit_i),
    .s2_valid_q         (u_loop.s2_valid_q),
    .s2_eta_q           (u_loop.s2_eta_q),
    .s2_phi_q           (u_loop.s2_phi_q),
    .s3_valid_q         (s3_valid),
    .s3_seed_q          (s3_seed),
    .signal             (signal),
    .isolation          (isolation),
    .dr2                (dr2),
    .write_o            (write_o)
);
