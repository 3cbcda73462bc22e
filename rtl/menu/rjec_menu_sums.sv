// Sum conditions of the menu unit, HT and MHT of each closed event against the thresholds.
`include "rjec_assert.svh"

module rjec_menu_sums
  import rjec_menu_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Only the close's valid bit and the sums are read.
    // verilator lint_off UNUSEDSIGNAL
    input  path_t                       path_i,       // the front's path, the close at c + 2
    // verilator lint_on UNUSEDSIGNAL
    input  sum_cond_t [NumSumConds-1:0] sum_conds_i,
    output logic      [NumSumConds-1:0] sum_o         // loaded at c + 15
);

  // Partial products, squares, the two halves of the MHT sum and the compare
  // load at c + 3 to c + 7. The delay line brings the result to c + 15.
  localparam int unsigned MathStages = 5;
  localparam int unsigned ResultDelay = CondOffset - 1 - PathOffset - MathStages;

  // Every value is squared as a 21-bit signed number split into a signed high
  // and an unsigned low part, so MHTx, MHTy and the unsigned thresholds share
  // one multiplier layout.
  localparam int unsigned ValueWidth = SumWidth + 1;
  localparam int unsigned LowWidth = SumWidth / 2;
  localparam int unsigned HighWidth = ValueWidth - LowWidth;
  localparam int unsigned PartWidth = 2 * HighWidth;
  localparam int unsigned SquareWidth = 2 * SumWidth;  // T^2 < 2^40, MHTx^2 <= 2^38
  localparam int unsigned SplitWidth = SquareWidth / 2;
  localparam int unsigned HighSumWidth = MhtSquareWidth - SplitWidth;
  localparam logic signed [SumWidth-1:0] MhtMin = $signed({1'b1, (SumWidth - 1)'(0)});
  localparam logic [MhtSquareWidth-1:0] MhtSquareMax = MhtSquareWidth'(1) << (2 * SumWidth - 1);

  typedef struct packed {
    logic signed [PartWidth-1:0] high_square;
    logic signed [PartWidth-1:0] middle;       // high * low
    logic [2*LowWidth-1:0]       low_square;
  } square_parts_t;

  typedef logic [SquareWidth-1:0] square_t;

  function automatic square_parts_t square_parts(logic signed [ValueWidth-1:0] value);
    logic signed   [HighWidth-1:0] high_part;
    logic          [ LowWidth-1:0] low_part;
    square_parts_t                 parts;

    high_part         = $signed(value[ValueWidth-1-:HighWidth]);
    low_part          = value[LowWidth-1:0];
    parts.high_square = PartWidth'(high_part) * PartWidth'(high_part);
    parts.middle      = PartWidth'(high_part) * $signed(PartWidth'(low_part));
    parts.low_square  = (2 * LowWidth)'(low_part) * (2 * LowWidth)'(low_part);
    return parts;
  endfunction

  // The high square and the low square do not overlap, so one adder is
  // enough for the three partial products.
  function automatic square_t square_value(square_parts_t parts);
    logic signed [SquareWidth:0] joined;
    logic signed [SquareWidth:0] middle;

    joined = $signed({parts.high_square[SquareWidth-2*LowWidth:0], parts.low_square});
    middle = (SquareWidth + 1)'(parts.middle) <<< (LowWidth + 1);
    return $unsigned(SquareWidth'(joined + middle));
  endfunction

  // THRESHOLD SQUARES
  // The thresholds are stable for every run-mode event, so their squares are
  // formed without regard to the events, two edges behind the registers.
  square_parts_t [NumSumConds-1:0] threshold_parts_q;
  square_t       [NumSumConds-1:0] threshold_square_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSumConds; s++) begin
      threshold_parts_q[s]  <= square_parts($signed({1'b0, sum_conds_i[s].threshold}));
      threshold_square_q[s] <= square_value(threshold_parts_q[s]);
    end
  end

  // STAGE 1: PARTIAL PRODUCTS AND HT
  square_parts_t                   mhtx_parts_q;
  square_parts_t                   mhty_parts_q;
  logic          [NumSumConds-1:0] ht_pass_q    [MathStages-1];

  always_ff @(posedge clk_i) begin
    mhtx_parts_q <= square_parts(ValueWidth'(path_i.sums.mhtx));
    mhty_parts_q <= square_parts(ValueWidth'(path_i.sums.mhty));
    for (int unsigned s = 0; s < NumSumConds; s++) begin
      ht_pass_q[0][s] <= path_i.sums.ht >= sum_conds_i[s].threshold;
    end
  end

  // STAGE 2: SQUARES
  square_t mhtx_square_q;
  square_t mhty_square_q;

  always_ff @(posedge clk_i) begin
    mhtx_square_q <= square_value(mhtx_parts_q);
    mhty_square_q <= square_value(mhty_parts_q);
    ht_pass_q[1]  <= ht_pass_q[0];
  end

  // STAGE 3: MHT SQUARED, LOW HALF
  // The 41-bit sum is split over two stages with the carry registered. In one
  // stage it missed the clock at the slow corner in the synthesis estimate.
  logic [    SplitWidth:0] low_sum_q;
  logic [HighSumWidth-1:0] mhtx_high_q;
  logic [HighSumWidth-1:0] mhty_high_q;

  always_ff @(posedge clk_i) begin
    low_sum_q <= (SplitWidth + 1)'(mhtx_square_q[SplitWidth-1:0])
        + (SplitWidth + 1)'(mhty_square_q[SplitWidth-1:0]);
    mhtx_high_q <= HighSumWidth'(mhtx_square_q[SquareWidth-1:SplitWidth]);
    mhty_high_q <= HighSumWidth'(mhty_square_q[SquareWidth-1:SplitWidth]);
    ht_pass_q[2] <= ht_pass_q[1];
  end

  // STAGE 4: MHT SQUARED, HIGH HALF
  logic [MhtSquareWidth-1:0] mht_square_q;

  always_ff @(posedge clk_i) begin
    mht_square_q[SplitWidth-1:0] <= low_sum_q[SplitWidth-1:0];
    mht_square_q[MhtSquareWidth-1:SplitWidth] <= mhtx_high_q + mhty_high_q
        + HighSumWidth'(low_sum_q[SplitWidth]);
    ht_pass_q[3] <= ht_pass_q[2];
  end

  // STAGE 5: COMPARE
  logic [NumSumConds-1:0] result_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSumConds; s++) begin
      result_q[s] <= sum_conds_i[s].mht ? mht_square_q >= MhtSquareWidth'(threshold_square_q[s])
          : ht_pass_q[MathStages-2][s];
    end
  end

  // DELAY TO THE DECISION
  logic [NumSumConds-1:0] result;
  logic                   mht_valid;
  logic                   valid;

  rjec_delay #(
      .Width(NumSumConds),
      .Depth(ResultDelay),
      .Reset(1'b0)
  ) u_result_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(result_q),
      .data_o(result)
  );

  rjec_delay #(
      .Width(1),
      .Depth(MathStages - 1),
      .Reset(1'b1)
  ) u_mht_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(path_i.close.valid),
      .data_o(mht_valid)
  );

  rjec_delay #(
      .Width(1),
      .Depth(ResultDelay + 1),
      .Reset(1'b1)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(mht_valid),
      .data_o(valid)
  );

  // The data flops have no reset, so the result is masked outside a close.
  assign sum_o = valid ? result : '0;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(CloseValidKnown_A, path_i.close.valid)
  `RJEC_ASSERT_KNOWN(SumsKnown_A, path_i.close.valid ? path_i.sums : '0)
  `RJEC_ASSERT_KNOWN(ConditionsKnown_A, sum_conds_i)
  `RJEC_ASSERT_KNOWN(ResultKnown_A, valid ? result : '0)
  `RJEC_ASSERT(MhtInRange_A, mht_valid |-> mht_square_q <= MhtSquareMax)

  `RJEC_COVER(ConditionTrue_C, valid && result != '0)

  for (genvar s = 0; s < NumSumConds; s++) begin : g_condition_covers
    `RJEC_COVER(
        MhtAtThreshold_C,
        mht_valid && sum_conds_i[s].mht && mht_square_q == MhtSquareWidth'(threshold_square_q[s]))
  end

  `RJEC_COVER(MhtCorner_C,
              path_i.close.valid && path_i.sums.mhtx == MhtMin && path_i.sums.mhty == MhtMin)

endmodule
