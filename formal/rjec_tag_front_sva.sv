// Concurrent checks of the tagger's front against its jet rules and busy window, bound into the front.
`include "rjec_assert.svh"

module rjec_tag_front_sva
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              valid_i,
    input logic        [      WordWidth-1:0] data_i,
    input logic                              last_i,
    input logic                              mode_i,
    input line_addr_t                        line_addr_i,
    input jet_t                              jet_o,
    input tag_faults_t                       faults_o,
    input fate_write_t                       fate_o,
    input logic                              busy_o,
    input logic                              framer_state_q,
    input logic        [                6:0] framer_age_q,
    input logic                              event_open_q,
    input logic                              run_mode_q,
    input logic        [                6:0] used_q,
    input logic        [ WordIndexWidth-1:0] expected_q,
    input logic                              skipping_q,
    input logic                              broken_q,
    input logic        [   OrdinalWidth-1:0] ordinal_q,
    input line_addr_t                        header_addr_q,
    input feature_t    [FeaturesPerWord-1:0] parts_q       [WordsPerJet-1]
);

  // REFERENCE
  feature_t [WordsPerJet-2:0][FeaturesPerWord-1:0] parts;
  logic line_step_ok;
  logic jet_ok;
  logic jet_features_ok;
  logic broken_count_ok;
  logic fate_ok;
  logic busy_ok;
  logic framer_link;
  logic front_link;
  logic parts_link;

  always_comb begin
    for (int unsigned k = 0; k < WordsPerJet - 1; k++) begin
      parts[k] = parts_q[k];
    end
  end

  rjec_tag_front_ref u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (valid_i),
      .data_i             (data_i),
      .last_i             (last_i),
      .mode_i             (mode_i),
      .line_addr_i        (line_addr_i),
      .jet_i              (jet_o),
      .broken_pulse_i     (faults_o.broken_jet),
      .fate_i             (fate_o),
      .busy_i             (busy_o),
      .framer_open_i      (framer_state_q),
      .framer_age_i       (framer_age_q),
      .front_open_i       (event_open_q),
      .front_run_mode_i   (run_mode_q),
      .front_used_i       (used_q),
      .front_expected_i   (expected_q),
      .front_skipping_i   (skipping_q),
      .front_broken_i     (broken_q),
      .front_ordinal_i    (ordinal_q),
      .front_header_addr_i(header_addr_q),
      .front_parts_i      (parts),
      .line_step_ok_o     (line_step_ok),
      .jet_ok_o           (jet_ok),
      .jet_features_ok_o  (jet_features_ok),
      .broken_count_ok_o  (broken_count_ok),
      .fate_ok_o          (fate_ok),
      .busy_ok_o          (busy_ok),
      .framer_link_o      (framer_link),
      .front_link_o       (front_link),
      .parts_link_o       (parts_link),
      .jet_out_o          (),
      .break_to_zero_o    (),
      .trailer_break_o    (),
      .timeout_o          (),
      .run_open_o         ()
  );

  // INPUTS
  `RJEC_ASSERT(LineStep_M, line_step_ok)

  // PROPERTIES
  `RJEC_ASSERT(Jet_A, jet_ok)
  `RJEC_ASSERT(JetFeatures_A, jet_features_ok)
  `RJEC_ASSERT(BrokenCount_A, broken_count_ok)
  `RJEC_ASSERT(Fate_A, fate_ok)
  `RJEC_ASSERT(Busy_A, busy_ok)
  `RJEC_ASSERT(Framer_L, framer_link)
  `RJEC_ASSERT(Front_L, front_link)
  `RJEC_ASSERT(Parts_L, parts_link)

endmodule

bind rjec_tag_front rjec_tag_front_sva u_front_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid_i),
    .data_i        (data_i),
    .last_i        (last_i),
    .mode_i        (mode_i),
    .line_addr_i   (line_addr_i),
    .jet_o         (jet_o),
    .faults_o      (faults_o),
    .fate_o        (fate_o),
    .busy_o        (busy_o),
    .framer_state_q(u_framer.state_q),
    .framer_age_q  (u_framer.age_q),
    .event_open_q  (event_open_q),
    .run_mode_q    (run_mode_q),
    .used_q        (used_q),
    .expected_q    (expected_q),
    .skipping_q    (skipping_q),
    .broken_q      (broken_q),
    .ordinal_q     (ordinal_q),
    .header_addr_q (header_addr_q),
    .parts_q       (parts_q)
);
