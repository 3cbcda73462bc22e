// Formal harness that holds the weighting pass's beats, weights and kept words to its input beats.
module rjec_puw_pass_fv
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input pass_beat_t                    pass_i,
    input lane_t          [NumLanes-1:0] lanes_i,
    input weight_config_t                config_i
);

  // UNIT UNDER PROOF
  out_beat_t out;

  rjec_puw_pass u_pass (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pass_i  (pass_i),
      .lanes_i (lanes_i),
      .config_i(config_i),
      .out_o   (out)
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

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // REFERENCE
  // The stages of the pass and of its weight are read by name.
  logic       timing_ok;
  logic       frame_ok;
  logic       charged_keep_ok;
  logic       associated_ok;
  logic       weight_ok;
  logic       pt_ok;
  logic       neutral_ok;
  logic       carry_ok;
  logic       weight_stage_ok;
  logic       out_stage_ok;
  pass_beat_t past;

  rjec_puw_pass_ref u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pass_i           (pass_i),
      .out_i            (out),
      .kind_i           (u_pass.kind_q),
      .carry_i          (u_pass.carry_q),
      .control_i        (u_pass.control_q),
      .data_i           (u_pass.data_q),
      .control_pad_i    (u_pass.u_control_pad.g_stages.stage_q),
      .data_pad_i       (u_pass.u_data_pad.g_stages.stage_q),
      .pt_delay_i       (u_pass.u_weight.u_pt_delay.g_stages.stage_q),
      .s6_weight_i      (u_pass.u_weight.s6_weight_q),
      .s7_weight_i      (u_pass.u_weight.s7_weight_q),
      .s7_product_i     (u_pass.u_weight.s7_product_q),
      .weight_i         (u_pass.weight),
      .weighted_pt_i    (u_pass.weighted_pt),
      .timing_ok_o      (timing_ok),
      .frame_ok_o       (frame_ok),
      .charged_keep_ok_o(charged_keep_ok),
      .associated_ok_o  (associated_ok),
      .weight_ok_o      (weight_ok),
      .pt_ok_o          (pt_ok),
      .neutral_ok_o     (neutral_ok),
      .carry_ok_o       (carry_ok),
      .weight_stage_ok_o(weight_stage_ok),
      .out_stage_ok_o   (out_stage_ok),
      .past_o           (past)
  );

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Timing_A : assert (timing_ok);
      Frame_A : assert (frame_ok);
      ChargedKeep_A : assert (charged_keep_ok);
      Associated_A : assert (associated_ok);
      Weight_A : assert (weight_ok);
      KeptPt_A : assert (pt_ok);
      Neutral_A : assert (neutral_ok);
      Carry_L : assert (carry_ok);
      WeightStage_L : assert (weight_stage_ok);
      OutStage_L : assert (out_stage_ok);
    end
  end

  // COVERS
  cand_word_t word_in;
  cand_word_t word_out;
  logic       out_cand;
  logic       out_neutral;

  assign word_in     = cand_word_t'(past.word);
  assign word_out    = cand_word_t'(out.word);
  assign out_cand    = out.kind == BEAT_CAND;
  assign out_neutral = out_cand && !out.charged;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Header_C : cover (out.kind == BEAT_HEADER);
      Trailer_C : cover (out.kind == BEAT_TRAILER);
      Associated_C : cover (out_cand && out.charged && out.keep);
      Dropped_C : cover (out_cand && out.charged && !out.keep);
      HalfWeight_C :
      cover (out_neutral && out.keep && word_out.weight == 8'd64 && word_out.pt != '0);
      FullWeight_C : cover (out_neutral && out.keep && word_out.weight == WeightOne);
      ZeroWeight_C : cover (out_neutral && !out.keep && word_out.weight == '0 && word_in.pt != '0);
      Saturated_C :
      cover (out_neutral && out.keep && word_in.pt == '1 && word_out.weight != WeightOne);
    end
  end
`endif

endmodule
