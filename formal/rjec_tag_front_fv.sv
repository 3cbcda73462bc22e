// Formal harness that holds the tagger's front to the jet rules, the broken-jet count and the busy window.
module rjec_tag_front_fv
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       valid_i,
    input logic       [WordWidth-1:0] data_i,
    input logic                       last_i,
    input logic                       mode_i,
    input line_addr_t                 line_addr_i
);

  // UNIT UNDER PROOF
  tag_faults_t faults;
  jet_t        jet;
  line_entry_t entry;
  fate_write_t fate;
  logic        busy;

  rjec_tag_front u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .last_i     (last_i),
      .mode_i     (mode_i),
      .line_addr_i(line_addr_i),
      .faults_o   (faults),
      .jet_o      (jet),
      .entry_o    (entry),
      .fate_o     (fate),
      .busy_o     (busy)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // REFERENCE
  // The framer's event state, the front's event state and its part buffer
  // are read by name.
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
  logic jet_out;
  logic break_to_zero;
  logic trailer_break;
  logic timeout;
  logic run_open;

  for (genvar k = 0; k < WordsPerJet - 1; k++) begin : g_parts
    assign parts[k] = u_front.parts_q[k];
  end

  rjec_tag_front_ref u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (valid_i),
      .data_i             (data_i),
      .last_i             (last_i),
      .mode_i             (mode_i),
      .line_addr_i        (line_addr_i),
      .jet_i              (jet),
      .broken_pulse_i     (faults.broken_jet),
      .fate_i             (fate),
      .busy_i             (busy),
      .framer_open_i      (u_front.u_framer.state_q),
      .framer_age_i       (u_front.u_framer.age_q),
      .front_open_i       (u_front.event_open_q),
      .front_run_mode_i   (u_front.run_mode_q),
      .front_used_i       (u_front.used_q),
      .front_expected_i   (u_front.expected_q),
      .front_skipping_i   (u_front.skipping_q),
      .front_broken_i     (u_front.broken_q),
      .front_ordinal_i    (u_front.ordinal_q),
      .front_header_addr_i(u_front.header_addr_q),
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
      .jet_out_o          (jet_out),
      .break_to_zero_o    (break_to_zero),
      .trailer_break_o    (trailer_break),
      .timeout_o          (timeout),
      .run_open_o         (run_open)
  );

  // The input words, TVALID, TLAST and MODE are free in every cycle.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      LineStep_M : assume (line_step_ok);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Jet_A : assert (jet_ok);
      JetFeatures_A : assert (jet_features_ok);
      BrokenCount_A : assert (broken_count_ok);
      Fate_A : assert (fate_ok);
      Busy_A : assert (busy_ok);
      Framer_L : assert (framer_link);
      Front_L : assert (front_link);
      Parts_L : assert (parts_link);
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      LastJet_C : cover (jet.valid && jet.ordinal == 4'd15);
      BreakToZero_C : cover (break_to_zero && run_open);
      TrailerBreak_C : cover (trailer_break && faults.broken_jet);
      BrokenCompleteFate_C :
      cover (fate.valid && fate.fate.complete && fate.fate.broken_jet && !fate.fate.config_mode);
      Timeout_C : cover (timeout && run_open && busy);
    end
  end
`endif

endmodule
