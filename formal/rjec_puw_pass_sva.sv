// Concurrent checks of the weighting pass's timing, weights and kept words, bound into the pass.
`include "rjec_assert.svh"

module rjec_puw_pass_sva
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
#(
    localparam int unsigned CarryStages = 16,
    localparam int unsigned PadStages = PassLatency - CarryStages - 1,
    localparam int unsigned PtStages = 6,
    localparam int unsigned CarryWidth = 2 + $bits(event_fate_t) + WordWidth,
    localparam int unsigned ControlWidth = $bits(beat_kind_e) + 2,
    localparam int unsigned OutDataWidth = $bits(event_fate_t) + WordWidth,
    localparam int unsigned ProductWidth = PtWidth + WeightValueWidth
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input pass_beat_t                        pass_i,
    input out_beat_t                         out_o,
    input beat_kind_e                        kind_q       [CarryStages],
    input logic       [      CarryWidth-1:0] carry_q      [CarryStages],
    input logic       [    ControlWidth-1:0] control_q,
    input logic       [    OutDataWidth-1:0] data_q,
    input logic       [    ControlWidth-1:0] control_pad_q[  PadStages],
    input logic       [    OutDataWidth-1:0] data_pad_q   [  PadStages],
    input logic       [         PtWidth-1:0] pt_delay_q   [   PtStages],
    input logic       [WeightValueWidth-1:0] s6_weight_q,
    input logic       [WeightValueWidth-1:0] s7_weight_q,
    input logic       [    ProductWidth-1:0] s7_product_q,
    input logic       [WeightValueWidth-1:0] weight,
    input logic       [         PtWidth-1:0] weighted_pt
);

  // REFERENCE
  logic timing_ok;
  logic frame_ok;
  logic charged_keep_ok;
  logic associated_ok;
  logic weight_ok;
  logic pt_ok;
  logic neutral_ok;
  logic carry_ok;
  logic weight_stage_ok;
  logic out_stage_ok;

  rjec_puw_pass_ref u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pass_i           (pass_i),
      .out_i            (out_o),
      .kind_i           (kind_q),
      .carry_i          (carry_q),
      .control_i        (control_q),
      .data_i           (data_q),
      .control_pad_i    (control_pad_q),
      .data_pad_i       (data_pad_q),
      .pt_delay_i       (pt_delay_q),
      .s6_weight_i      (s6_weight_q),
      .s7_weight_i      (s7_weight_q),
      .s7_product_i     (s7_product_q),
      .weight_i         (weight),
      .weighted_pt_i    (weighted_pt),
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
      .past_o           ()
  );

  // PROPERTIES
  `RJEC_ASSERT(Timing_A, timing_ok)
  `RJEC_ASSERT(Frame_A, frame_ok)
  `RJEC_ASSERT(ChargedKeep_A, charged_keep_ok)
  `RJEC_ASSERT(Associated_A, associated_ok)
  `RJEC_ASSERT(Weight_A, weight_ok)
  `RJEC_ASSERT(KeptPt_A, pt_ok)
  `RJEC_ASSERT(Neutral_A, neutral_ok)
  `RJEC_ASSERT(Carry_L, carry_ok)
  `RJEC_ASSERT(WeightStage_L, weight_stage_ok)
  `RJEC_ASSERT(OutStage_L, out_stage_ok)

endmodule

bind rjec_puw_pass rjec_puw_pass_sva u_pass_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pass_i       (pass_i),
    .out_o        (out_o),
    .kind_q       (kind_q),
    .carry_q      (carry_q),
    .control_q    (control_q),
    .data_q       (data_q),
    .control_pad_q(u_control_pad.g_stages.stage_q),
    .data_pad_q   (u_data_pad.g_stages.stage_q),
    .pt_delay_q   (u_weight.u_pt_delay.g_stages.stage_q),
    .s6_weight_q  (u_weight.s6_weight_q),
    .s7_weight_q  (u_weight.s7_weight_q),
    .s7_product_q (u_weight.s7_product_q),
    .weight       (weight),
    .weighted_pt  (weighted_pt)
);
