// Formal harness that shows every inner clamp of the Horner steps ends in a clamped response.
module rjec_horner_fv
  import rjec_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input beat_t      beat_i,
    input table_req_t table_req_i
);

  localparam int unsigned NumSteps = NumCoefs - 1;

  // UNIT UNDER PROOF
  // Only the beat is checked.
  // verilator lint_off UNUSEDSIGNAL
  beat_t                      beat;
  logic  [TableDataWidth-1:0] table_rdata;
  // verilator lint_on UNUSEDSIGNAL

  rjec_horner u_horner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (beat_i),
      .beat_o       (beat),
      .table_req_i  (table_req_i),
      .table_rdata_o(table_rdata)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset, the beats, the table bus and the RAM
  // contents are free after that, so every coefficient and x is reached.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // REFERENCE
  logic [NumSteps-1:0]                     valid;
  logic [NumSteps-1:0][  HornerXWidth-1:0] x;
  logic [NumSteps-1:0][HornerAccWidth-1:0] acc;
  logic [NumSteps-1:0][HornerAccWidth+5:0] step_sum;
  logic [NumSteps-1:0][HornerAccWidth-1:0] acc_next;
  logic [  NumSteps:0]                     inner;
  logic [NumSteps-1:0]                     small_ok;
  logic [NumSteps-1:0]                     middle_ok;
  logic [NumSteps-1:0]                     saturated_ok;
  logic                                    flag_ok;

  for (genvar step = 0; step < NumSteps; step++) begin : g_tap
    assign valid[step]    = u_horner.mul_beat[step].valid;
    assign x[step]        = u_horner.mul_beat[step].horner_x;
    assign acc[step]      = u_horner.acc[step];
    assign step_sum[step] = u_horner.g_step[step].step_sum;
    assign acc_next[step] = u_horner.g_step[step].acc_d;
  end

  rjec_horner_ref #(
      .SumWidth(HornerAccWidth + 6)
  ) u_ref (
      .clk_i         (clk_i),
      .valid_i       (valid),
      .x_i           (x),
      .acc_i         (acc),
      .step_sum_i    (step_sum),
      .acc_next_i    (acc_next),
      .jet_out_i     (beat.valid && !beat.is_end),
      .clamped_out_i (beat.response_clamped),
      .inner_o       (inner),
      .small_ok_o    (small_ok),
      .middle_ok_o   (middle_ok),
      .saturated_ok_o(saturated_ok),
      .flag_ok_o     (flag_ok)
  );

  // INDUCTION LEMMAS
  // Bounds on the accumulator at the input of each step. They carry the
  // argument from one step to the next, so the induction closes within a step.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SmallX_L : assert (&small_ok);
      MiddleX_L : assert (&middle_ok);
      Saturated_L : assert (&saturated_ok);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      InnerClampFlagged_A : assert (flag_ok);
    end
  end

  // COVER
  // An inner clamp whose last step comes back off the rails, the case where
  // the argument has the least margin, and a flagged jet at the port.
  logic signed [HornerAccWidth-1:0] last_acc;
  logic                             last_on_rail;

  assign last_acc = u_horner.acc[NumSteps];
  assign last_on_rail = last_acc == {1'b0, {(HornerAccWidth - 1) {1'b1}}}
      || last_acc == {1'b1, {(HornerAccWidth - 1) {1'b0}}};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      InnerOffRail_C :
      cover (u_horner.mul_beat[NumSteps].valid && inner[NumSteps] && !last_on_rail);
      FlaggedJet_C : cover (beat.valid && !beat.is_end && beat.response_clamped && inner[NumSteps]);
    end
  end
`endif

endmodule
