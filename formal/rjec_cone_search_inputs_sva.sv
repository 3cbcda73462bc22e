// Inputs of the jet and tau engines, checked against the assumptions of their proofs where the search drives them.
`include "rjec_assert.svh"

module rjec_cone_search_inputs_sva
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               load,
    input cell_t          [     MaxCands-1:0] cells_i,
    input search_config_t                     config_i,
    input cell_t          [     MaxCands-1:0] buffer_q,
    input logic           [     MaxCands-1:0] jet_seeds_q,
    input logic           [     MaxCands-1:0] tau_seeds_q,
    input logic           [  RadiusWidth-1:0] jet_radius2_q,
    input logic           [JetLimitWidth-1:0] jet_limit_q,
    input logic           [  RadiusWidth-1:0] tau_signal_radius2_q,
    input logic           [  RadiusWidth-1:0] tau_isolation_radius2_q,
    input logic           [TauLimitWidth-1:0] tau_limit_q
);

  // SEARCH TIME
  logic [7:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else if (load) begin
      since_q <= 8'd1;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // SEED FLAGS AT THE LOAD
  logic [MaxCands-1:0] jet_seeds;
  logic [MaxCands-1:0] tau_seeds;

  for (genvar k = 0; k < MaxCands; k++) begin : g_seed
    assign jet_seeds[k] = cells_i[k].valid && cells_i[k].cand.pt >= config_i.jet_seed_pt;
    assign tau_seeds[k] = cells_i[k].valid && cells_i[k].cand.pt >= config_i.tau_seed_pt
        && (cells_i[k].cand.pid == PID_CHARGED_HADRON || cells_i[k].cand.pid == PID_ELECTRON);
  end

  // ENGINE INPUTS
  StartWhenFree_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) load |-> since_q >= 8'(SearchCycles))
  else $error("assertion %m failed");

  BufferHeld_M :
  // verilog_format: off (Verible wraps inside $stable here)
  assume property (@(posedge clk_i) disable iff (!rst_ni) !load |=> $stable(buffer_q)
      && $stable(jet_seeds_q) && $stable(tau_seeds_q) && $stable(jet_radius2_q)
      && $stable(jet_limit_q) && $stable(tau_signal_radius2_q)
      && $stable(tau_isolation_radius2_q) && $stable(tau_limit_q))
  else $error("assertion %m failed");
  // verilog_format: on

  JetSeeds_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) load |=> jet_seeds_q == $past(jet_seeds))
  else $error("assertion %m failed");

  TauSeeds_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) load |=> tau_seeds_q == $past(tau_seeds))
  else $error("assertion %m failed");

endmodule

bind rjec_cone_search rjec_cone_search_inputs_sva u_search_inputs_sva (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .load                   (load),
    .cells_i                (cells_i),
    .config_i               (config_i),
    .buffer_q               (buffer_q),
    .jet_seeds_q            (jet_seeds_q),
    .tau_seeds_q            (tau_seeds_q),
    .jet_radius2_q          (jet_radius2_q),
    .jet_limit_q            (jet_limit_q),
    .tau_signal_radius2_q   (tau_signal_radius2_q),
    .tau_isolation_radius2_q(tau_isolation_radius2_q),
    .tau_limit_q            (tau_limit_q)
);
