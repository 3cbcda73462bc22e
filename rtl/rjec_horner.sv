// Response polynomial of the jet's segment, evaluated by Horner's rule.
module rjec_horner
  import rjec_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  beat_t                           beat_i,
    output beat_t                           beat_o,
    input  table_req_t                      table_req_i,
    output logic       [TableDataWidth-1:0] table_rdata_o
);

  `include "rjec_assert.svh"

  localparam int unsigned NumSteps = NumCoefs - 1;
  localparam int unsigned TableRows = NumBins * NumSegments;
  localparam int unsigned PowerWidth = TableAddrWidth - CoefRowWidth;  // low address bits
  localparam int unsigned XFrac = 12;  // horner_x is SQ4.12

  // The 28 x 17 product is formed from two partial products split at bit 14.
  localparam int unsigned SplitWidth = 14;
  localparam int unsigned HighWidth = HornerAccWidth - SplitWidth;
  localparam int unsigned HighProductWidth = HighWidth + HornerXWidth;
  localparam int unsigned LowProductWidth = SplitWidth + 1 + HornerXWidth;
  localparam int unsigned ProductWidth = HornerAccWidth + HornerXWidth;
  localparam int unsigned ShiftedWidth = ProductWidth - XFrac;
  localparam int unsigned ScaledCoefWidth = CoefWidth + HornerGuard;
  localparam int unsigned StepSumWidth = ShiftedWidth + 1;
  localparam int unsigned RoundSumWidth = HornerAccWidth + 1;
  localparam int unsigned RoundedWidth = RoundSumWidth - HornerGuard;

  localparam logic signed [LowProductWidth-1:0] ProductRound = 1 <<< (XFrac - 1);
  localparam logic signed [StepSumWidth-1:0] AccLimit = StepSumWidth'(1) <<< (HornerAccWidth - 1);
  localparam logic signed [StepSumWidth-1:0] AccMax = AccLimit - 1;
  localparam logic signed [StepSumWidth-1:0] AccMin = -AccLimit;
  localparam logic signed [RoundSumWidth-1:0] AccRound = RoundSumWidth'(1) <<< (HornerGuard - 1);
  localparam logic signed [RoundedWidth-1:0] ResponseMax = (RoundedWidth'(1) <<< ResponseWidth) - 1;

  // BEAT PIPELINE
  // Each step starts with a beat on mul_beat and reads its coefficient with the beat on read_beat.
  beat_t mul_beat [NumSteps+1];
  beat_t read_beat[  NumSteps];

  rjec_beat_delay #(
      .Depth(1)
  ) u_first_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_i),
      .beat_o(mul_beat[0])
  );

  for (genvar step = 0; step < NumSteps; step++) begin : g_beat
    rjec_beat_delay #(
        .Depth(1)
    ) u_read_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .beat_i(mul_beat[step]),
        .beat_o(read_beat[step])
    );

    rjec_beat_delay #(
        .Depth(2)
    ) u_step_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .beat_i(read_beat[step]),
        .beat_o(mul_beat[step+1])
    );
  end

  // COEFFICIENT TABLES
  logic                           table_hit;
  logic        [CoefRowWidth-1:0] table_row;
  logic        [  PowerWidth-1:0] table_power;
  logic                           table_read_q;
  logic        [  PowerWidth-1:0] table_power_q;
  logic                           coef_read     [NumCoefs];
  logic        [CoefRowWidth-1:0] coef_row      [NumCoefs];
  logic        [   CoefWidth-1:0] coef_raw      [NumCoefs];
  logic signed [   CoefWidth-1:0] coef          [NumCoefs];

  assign table_hit = (table_req_i.id == TBL_COEF) && (table_req_i.we || table_req_i.re);
  assign table_row = table_req_i.addr[TableAddrWidth-1:PowerWidth];
  assign table_power = table_req_i.addr[PowerWidth-1:0];

  assign coef_read[NumCoefs-1] = beat_i.valid && !beat_i.is_end;
  assign coef_row[NumCoefs-1] = beat_i.coef_row;

  for (genvar step = 0; step < NumSteps; step++) begin : g_coef_read
    assign coef_read[NumSteps-1-step] = read_beat[step].valid && !read_beat[step].is_end;
    assign coef_row[NumSteps-1-step]  = read_beat[step].coef_row;
  end

  for (genvar power = 0; power < NumCoefs; power++) begin : g_coef
    localparam logic [PowerWidth-1:0] PowerIndex = power;

    logic load;

    assign load = table_hit && (table_power == PowerIndex);

    rjec_ram_sp #(
        .Depth(TableRows),
        .Width(CoefWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (load || coef_read[power]),
        .we_i   (load && table_req_i.we),
        .addr_i (load ? table_row : coef_row[power]),
        .wdata_i(table_req_i.wdata[CoefWidth-1:0]),
        .rdata_o(coef_raw[power])
    );

    assign coef[power] = signed'(coef_raw[power]);

    `RJEC_ASSERT_NEVER(LoadMeetsRead_A, load && coef_read[power])
  end

  // TABLE READ RETURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_q  <= 1'b0;
      table_power_q <= '0;
    end else begin
      table_read_q  <= table_hit && table_req_i.re && !table_req_i.we
          && (table_power < PowerWidth'(NumCoefs));
      table_power_q <= table_power;
    end
  end

  always_comb begin
    table_rdata_o = '0;
    for (int unsigned power = 0; power < NumCoefs; power++) begin
      if (table_read_q && (table_power_q == PowerWidth'(power))) begin
        table_rdata_o = coef_raw[power];
      end
    end
  end

  // HORNER STEPS
  logic signed [ScaledCoefWidth-1:0] first_coef;
  logic signed [HornerAccWidth-1:0] acc[NumSteps+1];

  assign first_coef = signed'({coef[NumCoefs-1], HornerGuard'(0)});
  assign acc[0]     = HornerAccWidth'(first_coef);

  for (genvar step = 0; step < NumSteps; step++) begin : g_step
    localparam int unsigned Power = NumSteps - 1 - step;

    logic signed [HighWidth-1:0] acc_high;
    logic signed [SplitWidth:0] acc_low;
    logic signed [HornerXWidth-1:0] x;
    logic signed [HighProductWidth-1:0] high_product_q;
    logic signed [LowProductWidth-1:0] low_product_q;
    logic signed [ProductWidth-1:0] high_shifted;
    logic signed [ProductWidth-1:0] low_extended;
    // verilator lint_off UNUSEDSIGNAL
    logic signed [ProductWidth-1:0] product;  // low bits only carry into the rounded value
    // verilator lint_on UNUSEDSIGNAL
    logic signed [ShiftedWidth-1:0] shifted_q;
    logic signed [ScaledCoefWidth-1:0] scaled_coef;
    logic signed [StepSumWidth-1:0] step_sum;
    logic signed [HornerAccWidth-1:0] acc_d;
    logic signed [HornerAccWidth-1:0] acc_q;

    // Partial products, with the rounding half added to the low one
    assign acc_high = signed'(acc[step][HornerAccWidth-1:SplitWidth]);
    assign acc_low  = signed'({1'b0, acc[step][SplitWidth-1:0]});
    assign x        = mul_beat[step].horner_x;

    always_ff @(posedge clk_i) begin
      high_product_q <= HighProductWidth'(acc_high) * HighProductWidth'(x);
      low_product_q  <= LowProductWidth'(acc_low) * LowProductWidth'(x) + ProductRound;
    end

    // Product sum and round shift
    assign high_shifted = ProductWidth'(high_product_q) <<< SplitWidth;
    assign low_extended = ProductWidth'(low_product_q);
    assign product      = high_shifted + low_extended;

    always_ff @(posedge clk_i) begin
      shifted_q <= signed'(product[ProductWidth-1:XFrac]);
    end

    // Coefficient add and saturation
    // A saturated step needs no flag of its own, because every jet that
    // saturates here also rounds outside the response range and is flagged by
    // the round clamp. The Horner proof in formal/ shows this.
    assign scaled_coef = signed'({coef[Power], HornerGuard'(0)});
    assign step_sum    = StepSumWidth'(shifted_q) + StepSumWidth'(scaled_coef);

    always_comb begin
      if (step_sum > AccMax) begin
        acc_d = signed'(AccMax[HornerAccWidth-1:0]);
      end else if (step_sum < AccMin) begin
        acc_d = signed'(AccMin[HornerAccWidth-1:0]);
      end else begin
        acc_d = signed'(step_sum[HornerAccWidth-1:0]);
      end
    end

    always_ff @(posedge clk_i) begin
      acc_q <= acc_d;
    end

    assign acc[step+1] = acc_q;
  end

  // FINAL ROUND
  // verilator lint_off UNUSEDSIGNAL
  logic signed [RoundSumWidth-1:0] round_sum;  // low bits only carry into the rounded value
  // verilator lint_on UNUSEDSIGNAL
  logic signed [RoundedWidth-1:0] rounded;
  logic signed [RoundedWidth-1:0] response;
  logic round_clamp;
  logic round_jet;
  beat_t round_beat;

  assign round_sum = RoundSumWidth'(acc[NumSteps]) + AccRound;
  assign rounded   = signed'(round_sum[RoundSumWidth-1:HornerGuard]);

  always_comb begin
    round_clamp = 1'b1;
    if (rounded < 0) begin
      response = '0;
    end else if (rounded > ResponseMax) begin
      response = ResponseMax;
    end else begin
      response    = rounded;
      round_clamp = 1'b0;
    end
  end

  assign round_jet = mul_beat[NumSteps].valid && !mul_beat[NumSteps].is_end;

  always_comb begin
    round_beat = mul_beat[NumSteps];
    if (round_jet) begin
      round_beat.response         = response[ResponseWidth-1:0];
      round_beat.response_clamped = round_clamp;
    end
  end

  rjec_beat_delay #(
      .Depth(1)
  ) u_round_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(round_beat),
      .beat_o(beat_o)
  );

  // ASSERTIONS
  logic output_jet;

  assign output_jet = beat_o.valid && !beat_o.is_end;

  `RJEC_ASSERT(ResponseInRange_A, round_jet |-> (response >= 0) && (response <= ResponseMax))
  `RJEC_ASSERT_KNOWN(BeatControlKnown_A, {beat_o.valid, beat_o.is_end})
  `RJEC_ASSERT_KNOWN(TableRdataKnown_A, table_rdata_o)
  `RJEC_ASSERT(ResponseKnown_A, output_jet |-> !$isunknown(beat_o.response))

endmodule
