// Weight of a neutral from its activity sum and pt, its weighted pt and the cut.
`include "rjec_assert.svh"

module rjec_puw_weight
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic           [        SumWidth-1:0] sum_i,
    input  logic           [         PtWidth-1:0] pt_i,
    input  region_config_t                        region_i,
    output logic           [WeightValueWidth-1:0] weight_o,  // WeightLatency edges after sum_i
    output logic           [         PtWidth-1:0] pt_o,
    output logic                                  keep_o
);

  localparam int unsigned LeadWidth = AlphaWidth - MantissaBits;
  localparam int unsigned AlphaDiffWidth = AlphaWidth + 1;
  localparam int unsigned PtDiffWidth = PtWidth + 1;
  localparam int unsigned AlphaTermWidth = AlphaDiffWidth + SlopeWidth;
  localparam int unsigned PtTermWidth = PtDiffWidth + SlopeWidth;
  localparam int unsigned PtShift = 2;  // 4 (pt - P0) B
  localparam int unsigned TWidth = 35;  // abs(T) < 8.7e9
  localparam int unsigned XShift = 9;  // 2^-14 to 1/32
  localparam int unsigned ShiftedWidth = TWidth - XShift;
  localparam int unsigned SigmoidIndexWidth = $clog2(SigmoidEntries);
  localparam int unsigned ProductWidth = PtWidth + WeightValueWidth;
  localparam int unsigned RoundBits = 7;  // w is in 1/128

  localparam logic signed [TWidth-1:0] XRound = TWidth'(256);
  localparam logic signed [ShiftedWidth-1:0] XMin = -ShiftedWidth'(SigmoidEntries / 2);
  localparam logic signed [ShiftedWidth-1:0] XMax = ShiftedWidth'(SigmoidEntries / 2 - 1);
  localparam logic [RoundBits-1:0] RoundHalf = RoundBits'(64);

  // PT AND CUT
  // Carried alongside until the product and the cut compare.
  logic [PtWidth-1:0] pt_s6;
  logic [PtWidth-1:0] cut_s7;

  rjec_delay #(
      .Width(PtWidth),
      .Depth(6)
  ) u_pt_delay (
      .clk_i,
      .rst_ni,
      .data_i(pt_i),
      .data_o(pt_s6)
  );

  rjec_delay #(
      .Width(PtWidth),
      .Depth(7)
  ) u_cut_delay (
      .clk_i,
      .rst_ni,
      .data_i(region_i.cut),
      .data_o(cut_s7)
  );

  // LOG2
  // Leading one of the sum and the six bits below it, zero-filled on the right
  logic [SumWidth+MantissaBits-1:0] padded;
  logic [LeadWidth-1:0] lead;
  logic [MantissaBits-1:0] mantissa;

  assign padded = {sum_i, MantissaBits'(0)};

  always_comb begin
    lead = '0;
    mantissa = '0;
    for (int unsigned p = 0; p < SumWidth; p++) begin
      if (sum_i[p]) begin
        lead = LeadWidth'(p);
        mantissa = padded[p+MantissaBits-1-:MantissaBits];
      end
    end
  end

  logic [LeadWidth-1:0] s1_lead_q;
  logic [MantissaBits-1:0] s1_mantissa_q;
  logic signed [PtDiffWidth-1:0] s1_pt_diff_q;
  logic [AlphaWidth-1:0] s1_a0_q;
  logic signed [SlopeWidth-1:0] s1_a_q;
  logic signed [SlopeWidth-1:0] s1_b_q;

  always_ff @(posedge clk_i) begin
    s1_lead_q     <= lead;
    s1_mantissa_q <= mantissa;
    s1_pt_diff_q  <= $signed({1'b0, pt_i}) - $signed({1'b0, region_i.p0});
    s1_a0_q       <= region_i.a0;
    s1_a_q        <= region_i.a;
    s1_b_q        <= region_i.b;
  end

  // ALPHA
  // M[m] is below 64, so alpha = 64 p + M[m] is a concatenation.
  logic [MantissaBits-1:0] fraction;
  logic [  AlphaWidth-1:0] alpha;

  rjec_puw_log_rom u_log_rom (
      .index_i(s1_mantissa_q),
      .value_o(fraction)
  );

  assign alpha = {s1_lead_q, fraction};

  logic signed [AlphaDiffWidth-1:0] s2_alpha_diff_q;
  logic signed [PtDiffWidth-1:0] s2_pt_diff_q;
  logic signed [SlopeWidth-1:0] s2_a_q;
  logic signed [SlopeWidth-1:0] s2_b_q;

  always_ff @(posedge clk_i) begin
    s2_alpha_diff_q <= $signed({1'b0, alpha}) - $signed({1'b0, s1_a0_q});
    s2_pt_diff_q    <= s1_pt_diff_q;
    s2_a_q          <= s1_a_q;
    s2_b_q          <= s1_b_q;
  end

  // SLOPE PRODUCTS
  logic signed [AlphaTermWidth-1:0] s3_alpha_term_q;
  logic signed [PtTermWidth-1:0] s3_pt_term_q;

  always_ff @(posedge clk_i) begin
    s3_alpha_term_q <= AlphaTermWidth'(s2_alpha_diff_q) * AlphaTermWidth'(s2_a_q);
    s3_pt_term_q    <= PtTermWidth'(s2_pt_diff_q) * PtTermWidth'(s2_b_q);
  end

  // T
  logic signed [TWidth-1:0] s4_t_q;

  always_ff @(posedge clk_i) begin
    s4_t_q <= TWidth'(s3_alpha_term_q) + (TWidth'(s3_pt_term_q) <<< PtShift) + XRound;
  end

  // X
  // Clamped to -256 to 255 and offset by 256 to index the sigmoid, which
  // is the clamped value with its sign bit inverted.
  logic signed [ShiftedWidth-1:0] shifted;
  logic signed [XWidth-1:0] x;
  logic [SigmoidIndexWidth-1:0] s5_index_q;

  assign shifted = ShiftedWidth'(s4_t_q >>> XShift);

  always_comb begin
    if (shifted < XMin) begin
      x = XWidth'(XMin);
    end else if (shifted > XMax) begin
      x = XWidth'(XMax);
    end else begin
      x = XWidth'(shifted);
    end
  end

  always_ff @(posedge clk_i) begin
    s5_index_q <= {~x[XWidth-1], x[XWidth-2:0]};
  end

  // WEIGHT
  logic [WeightValueWidth-1:0] sigmoid;
  logic [WeightValueWidth-1:0] s6_weight_q;

  rjec_puw_sigmoid_rom u_sigmoid_rom (
      .index_i(s5_index_q),
      .value_o(sigmoid)
  );

  always_ff @(posedge clk_i) begin
    s6_weight_q <= sigmoid;
  end

  // WEIGHTED PT
  logic [ProductWidth-1:0] s7_product_q;
  logic [WeightValueWidth-1:0] s7_weight_q;

  always_ff @(posedge clk_i) begin
    s7_product_q <= ProductWidth'(pt_s6) * ProductWidth'(s6_weight_q);
    s7_weight_q  <= s6_weight_q;
  end

  // Round half to even. q is at most pt, so the increment never carries out.
  logic [PtWidth-1:0] truncated;
  logic [RoundBits-1:0] remainder;
  logic round_up;
  logic [PtWidth-1:0] weighted;

  assign truncated = PtWidth'(s7_product_q >> RoundBits);
  assign remainder = s7_product_q[RoundBits-1:0];
  assign round_up  = (remainder > RoundHalf) || ((remainder == RoundHalf) && truncated[0]);
  assign weighted  = truncated + PtWidth'(round_up);

  always_ff @(posedge clk_i) begin
    weight_o <= s7_weight_q;
    pt_o     <= weighted;
    keep_o   <= weighted >= cut_s7;
  end

  // ASSERTIONS
  // The data registers have no reset, so only known values are checked.
  `RJEC_ASSERT(WeightRange_A, !$isunknown(s6_weight_q) |-> s6_weight_q <= WeightOne)
  `RJEC_ASSERT_NEVER(ProductHigh_A, s7_product_q[ProductWidth-1])
  `RJEC_ASSERT_NEVER(RoundCarry_A, round_up && (truncated == '1))

endmodule
