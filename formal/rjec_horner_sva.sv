// Concurrent checks that every inner clamp of the Horner steps ends in a clamped response.
`include "rjec_assert.svh"

module rjec_horner_sva
  import rjec_pkg::*;
#(
    parameter  int unsigned SumWidth = HornerAccWidth + 6,
    localparam int unsigned NumSteps = NumCoefs - 1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic  [NumSteps-1:0]                     valid_i,
    input logic  [NumSteps-1:0][  HornerXWidth-1:0] x_i,
    input logic  [NumSteps-1:0][HornerAccWidth-1:0] acc_i,
    input logic  [NumSteps-1:0][      SumWidth-1:0] step_sum_i,
    input logic  [NumSteps-1:0][HornerAccWidth-1:0] acc_next_i,
    input beat_t                                    beat_o
);

  // REFERENCE
  // verilator lint_off UNUSEDSIGNAL
  logic [  NumSteps:0] inner;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumSteps-1:0] small_ok;
  logic [NumSteps-1:0] middle_ok;
  logic [NumSteps-1:0] saturated_ok;
  logic                flag_ok;

  rjec_horner_ref #(
      .SumWidth(SumWidth)
  ) u_ref (
      .clk_i         (clk_i),
      .valid_i       (valid_i),
      .x_i           (x_i),
      .acc_i         (acc_i),
      .step_sum_i    (step_sum_i),
      .acc_next_i    (acc_next_i),
      .jet_out_i     (beat_o.valid && !beat_o.is_end),
      .clamped_out_i (beat_o.response_clamped),
      .inner_o       (inner),
      .small_ok_o    (small_ok),
      .middle_ok_o   (middle_ok),
      .saturated_ok_o(saturated_ok),
      .flag_ok_o     (flag_ok)
  );

  // PROPERTIES
  `RJEC_ASSERT(SmallX_L, &small_ok)
  `RJEC_ASSERT(MiddleX_L, &middle_ok)
  `RJEC_ASSERT(Saturated_L, &saturated_ok)
  `RJEC_ASSERT(InnerClampFlagged_A, flag_ok)

endmodule

bind rjec_horner rjec_horner_sva #(
    .SumWidth(StepSumWidth)
) u_horner_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i({mul_beat[3].valid, mul_beat[2].valid, mul_beat[1].valid, mul_beat[0].valid}),
    .x_i({mul_beat[3].horner_x, mul_beat[2].horner_x, mul_beat[1].horner_x, mul_beat[0].horner_x}),
    .acc_i({acc[3], acc[2], acc[1], acc[0]}),
    .step_sum_i({g_step[3].step_sum, g_step[2].step_sum, g_step[1].step_sum, g_step[0].step_sum}),
    .acc_next_i({g_step[3].acc_d, g_step[2].acc_d, g_step[1].acc_d, g_step[0].acc_d}),
    .beat_o(beat_o)
);
