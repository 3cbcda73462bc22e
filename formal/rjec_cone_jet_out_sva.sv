// Concurrent checks of the jet record writer against the expected record of each start.
`include "rjec_assert.svh"

module rjec_cone_jet_out_sva
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input logic                              entry_valid_i,
    input event_context_t                    next_info_i,
    input logic           [   AreaWidth-1:0] jet_area_i,
    input jet_result_t    [     MaxJets-1:0] jets_i,
    input logic           [NumJetsWidth-1:0] num_jets_i,
    input logic                              last_o,
    input logic                              tvalid_o,
    input logic           [   WordWidth-1:0] tdata_o,
    input logic           [     BxWidth-1:0] tuser_o,
    input logic                              tlast_o
);

  // REFERENCE
  // The header comes from the queue one cycle before the start, and the queue
  // checks that this is the context of the entry that starts.
  event_context_t start_info_q;

  always_ff @(posedge clk_i) begin
    start_info_q <= next_info_i;
  end

  logic last_ok;
  logic valid_ok;
  logic word_ok;
  logic start_idle;
  logic count_range;
  logic held;

  rjec_cone_jet_out_ref u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .watch_i      ('0),
      .start_i      (start_i),
      .entry_valid_i(entry_valid_i),
      .info_i       (start_info_q),
      .jets_i       (jets_i),
      .jet_area_i   (jet_area_i),
      .num_jets_i   (num_jets_i),
      .last_i       (last_o),
      .tvalid_i     (tvalid_o),
      .tdata_i      (tdata_o),
      .tuser_i      (tuser_o),
      .tlast_i      (tlast_o),
      .last_ok_o    (last_ok),
      .valid_ok_o   (valid_ok),
      .word_ok_o    (word_ok),
      .start_idle_o (start_idle),
      .count_range_o(count_range),
      .held_o       (held),
      .active_o     (),
      .next_o       ()
  );

  // RESULTS QUEUE
  JetStartIdle_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) start_idle)
  else $error("assertion %m failed");
  JetCountRange_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) count_range)
  else $error("assertion %m failed");
  JetHeld_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) held)
  else $error("assertion %m failed");

  // PROPERTIES
  `RJEC_ASSERT(JetLast_A, last_ok)
  `RJEC_ASSERT(JetValid_A, valid_ok)
  `RJEC_ASSERT(JetWord_A, word_ok)

endmodule

bind rjec_cone_jet_out rjec_cone_jet_out_sva u_jet_out_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .entry_valid_i(entry_valid_i),
    .next_info_i  (next_info_i),
    .jet_area_i   (jet_area_i),
    .jets_i       (jets_i),
    .num_jets_i   (num_jets_i),
    .last_o       (last_o),
    .tvalid_o     (tvalid_o),
    .tdata_o      (tdata_o),
    .tuser_o      (tuser_o),
    .tlast_o      (tlast_o)
);
