// Inner clamps of the Horner steps and the bounds that tie them to the final clamp.
module rjec_horner_ref
  import rjec_pkg::*;
#(
    parameter  int unsigned SumWidth = HornerAccWidth + 6,  // step sum before saturation
    localparam int unsigned NumSteps = NumCoefs - 1
) (
    input  logic                                    clk_i,
    // beat at the input of each step
    input  logic [NumSteps-1:0]                     valid_i,
    input  logic [NumSteps-1:0][  HornerXWidth-1:0] x_i,
    input  logic [NumSteps-1:0][HornerAccWidth-1:0] acc_i,
    input  logic [NumSteps-1:0][      SumWidth-1:0] step_sum_i,
    // step sum after saturation
    input  logic [NumSteps-1:0][HornerAccWidth-1:0] acc_next_i,
    input  logic                                    jet_out_i,
    input  logic                                    clamped_out_i,
    output logic [  NumSteps:0]                     inner_o,
    output logic [NumSteps-1:0]                     small_ok_o,
    output logic [NumSteps-1:0]                     middle_ok_o,
    output logic [NumSteps-1:0]                     saturated_ok_o,
    output logic                                    flag_ok_o
);

  // Accumulator LSB 2^-22, x LSB 2^-12
  localparam int unsigned MagnitudeWidth = HornerAccWidth + 1;
  localparam logic [HornerXWidth:0] XOne = 18'd4096;  // 1.0
  localparam logic [HornerXWidth:0] XMiddle = 18'd5120;  // 1.25
  localparam logic signed [HornerAccWidth-1:0] AccMax = {1'b0, {(HornerAccWidth - 1) {1'b1}}};
  localparam logic signed [HornerAccWidth-1:0] AccMin = {1'b1, {(HornerAccWidth - 1) {1'b0}}};
  localparam logic [MagnitudeWidth-1:0] CoefBound = 29'd33554432;  // 8.0

  // Bound of |acc| at step inputs 0 to 2 while |x| <= 1.0, and while |x| <= 1.25
  localparam logic [2:0][MagnitudeWidth-1:0] SmallBound = {29'd100663296, 29'd67108864, CoefBound};
  localparam logic [2:0][MagnitudeWidth-1:0] MiddleBound = {29'd127926272, 29'd75497472, CoefBound};

  // INNER CLAMP CHAIN
  // A step clamps when saturation changes its sum. The flag rides with the
  // beat through the three stages of each step, as the specification keeps it.
  logic inner_out_q;

  assign inner_o[0] = 1'b0;

  for (genvar step = 0; step < NumSteps; step++) begin : g_chain
    logic signed [      SumWidth-1:0] sum;
    logic signed [HornerAccWidth-1:0] saturated_sum;
    logic                             clamp;
    logic        [               1:0] carry_q;
    logic                             inner_q;

    assign sum           = step_sum_i[step];
    assign saturated_sum = acc_next_i[step];
    assign clamp         = sum != SumWidth'(saturated_sum);

    always_ff @(posedge clk_i) begin
      carry_q <= {carry_q[0], inner_o[step]};
      inner_q <= carry_q[1] || clamp;
    end

    assign inner_o[step+1] = inner_q;
  end

  always_ff @(posedge clk_i) begin
    inner_out_q <= inner_o[NumSteps];
  end

  // BOUNDS
  logic [NumSteps-1:0][HornerXWidth:0] x_magnitude;
  logic [NumSteps-1:0][MagnitudeWidth-1:0] acc_magnitude;
  logic [NumSteps-1:0] saturated;

  for (genvar stage = 0; stage < NumSteps; stage++) begin : g_magnitude
    logic signed [  HornerXWidth-1:0] x;
    logic signed [HornerAccWidth-1:0] acc;

    assign x                    = x_i[stage];
    assign acc                  = acc_i[stage];

    assign x_magnitude[stage]   = x < 0 ? -(HornerXWidth + 1)'(x) : (HornerXWidth + 1)'(x);
    assign acc_magnitude[stage] = acc < 0 ? -MagnitudeWidth'(acc) : MagnitudeWidth'(acc);
    assign saturated[stage]     = acc == AccMax || acc == AccMin;
  end

  // With |x| <= 1.0 no step before the last can clamp. With |x| <= 1.25 the
  // first two cannot. After a clamp the accumulator is at a rail, and a rail
  // times |x| > 1.25 saturates again whatever the coefficient.
  for (genvar stage = 0; stage < NumSteps; stage++) begin : g_bounds
    logic small_x;
    logic middle_x;

    assign small_x  = valid_i[stage] && x_magnitude[stage] <= XOne;
    assign middle_x = valid_i[stage] && x_magnitude[stage] <= XMiddle;

    if (stage < 3) begin : g_early
      assign small_ok_o[stage]  = !small_x || (!inner_o[stage] && acc_magnitude[stage] <= SmallBound[stage]);
      assign middle_ok_o[stage] = !middle_x || (!inner_o[stage] && acc_magnitude[stage] <= MiddleBound[stage]);
    end else begin : g_late
      assign small_ok_o[stage]  = !small_x || !inner_o[stage];
      assign middle_ok_o[stage] = 1'b1;
    end

    assign saturated_ok_o[stage] = !(valid_i[stage] && inner_o[stage]) || saturated[stage];
  end

  // A clamp at any step ends in a clamped response
  assign flag_ok_o = !(jet_out_i && inner_out_q) || clamped_out_i;

endmodule
