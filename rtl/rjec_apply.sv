// Applies response and residual to pt_sub, rounds and saturates, and drives the jet stream.
`include "rjec_assert.svh"

module rjec_apply
  import rjec_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // The search, log-pt and Horner fields of the beat end here unread.
    // verilator lint_off UNUSEDSIGNAL
    input  beat_t                   beat_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                    jet_valid_o,
    output logic    [WordWidth-1:0] jet_data_o,
    output logic    [  BxWidth-1:0] jet_user_o,
    output logic                    jet_last_o,
    output result_t                 result_o
);

  // WIDTHS
  localparam int unsigned ResponseLowWidth = ResponseWidth / 2;
  localparam int unsigned ResponseHighWidth = ResponseWidth - ResponseLowWidth;
  localparam int unsigned ResidualLowWidth = GridWidth / 2;
  localparam int unsigned ResidualHighWidth = GridWidth - ResidualLowWidth;
  localparam int unsigned ScaledLowWidth = PtWidth + ResponseLowWidth;
  localparam int unsigned ScaledHighWidth = PtWidth + ResponseHighWidth;
  localparam int unsigned ScaledWidth = PtWidth + ResponseWidth;
  localparam int unsigned ProductLowWidth = ScaledWidth + ResidualLowWidth;
  localparam int unsigned ProductHighWidth = ScaledWidth + ResidualHighWidth;
  localparam int unsigned ProductWidth = ScaledWidth + GridWidth;
  localparam int unsigned ProductShift = ResponseFrac + ResidualFrac;
  localparam int unsigned QuotientWidth = ProductWidth - ProductShift;

  // PIPELINE
  // Stages 1 to 5 carry the beat, and stage 5 fills in the corrected pt and the overflow flag.
  localparam int unsigned CarryStages = ApplyLatency - 1;
  localparam int unsigned RoundStage = CarryStages - 2;  // carry register that meets the sum

  typedef struct packed {
    payload_u payload;
    jet_flags_t flags;
    logic [BinWidth-1:0] bin;
  } carry_t;

  logic [CarryStages-1:0] valid_q;
  logic [CarryStages-1:0] end_q;
  carry_t carry_d;
  carry_t carry_q[CarryStages];

  // STAGE 1: PT_SUB TIMES RESPONSE, PARTIAL PRODUCTS
  logic [ScaledLowWidth-1:0] scaled_low_q;
  logic [ScaledHighWidth-1:0] scaled_high_q;
  logic [GridWidth-1:0] residual_q[2];
  logic input_saturated;
  logic [ResponseLowWidth-1:0] response_low;
  logic [ResponseHighWidth-1:0] response_high;

  assign input_saturated = beat_i.payload.jet.jet.pt == PtSaturated;
  assign {response_high, response_low} = beat_i.response;

  always_comb begin
    carry_d         = '0;
    carry_d.payload = beat_i.payload;
    if (!beat_i.is_end) begin
      carry_d.bin                    = beat_i.bin;
      carry_d.flags.response_clamped = beat_i.response_clamped;
      carry_d.flags.sub_zero         = beat_i.sub_zero;
      carry_d.flags.saturated        = input_saturated;
      carry_d.flags.eta_clamped      = beat_i.payload.jet.eta_clamped;
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_low_q  <= ScaledLowWidth'(beat_i.pt_sub) * ScaledLowWidth'(response_low);
    scaled_high_q <= ScaledHighWidth'(beat_i.pt_sub) * ScaledHighWidth'(response_high);
    residual_q[0] <= beat_i.residual;
  end

  // STAGE 2: PT_SUB TIMES RESPONSE, SUM
  logic [ScaledWidth-1:0] scaled_q;

  always_ff @(posedge clk_i) begin
    scaled_q      <= ScaledWidth'(scaled_low_q) + (ScaledWidth'(scaled_high_q) << ResponseLowWidth);
    residual_q[1] <= residual_q[0];
  end

  // STAGE 3: TIMES RESIDUAL, PARTIAL PRODUCTS
  logic [  ProductLowWidth-1:0] product_low_q;
  logic [ ProductHighWidth-1:0] product_high_q;
  logic [ ResidualLowWidth-1:0] residual_low;
  logic [ResidualHighWidth-1:0] residual_high;

  assign {residual_high, residual_low} = residual_q[1];

  always_ff @(posedge clk_i) begin
    product_low_q  <= ProductLowWidth'(scaled_q) * ProductLowWidth'(residual_low);
    product_high_q <= ProductHighWidth'(scaled_q) * ProductHighWidth'(residual_high);
  end

  // STAGE 4: TIMES RESIDUAL, SUM
  // The sum is split at the rounding point. The fraction half gives the half
  // and sticky bits and a carry, and the quotient half is formed both with and
  // without that carry, so no carry runs through all 52 bits in one cycle.
  localparam int unsigned HighFractionWidth = ProductShift - ResidualLowWidth;

  logic [ProductShift:0] fraction_sum;
  logic [QuotientWidth-1:0] quotient_sum;
  logic [QuotientWidth-1:0] quotient_plain_q;
  logic [QuotientWidth-1:0] quotient_carried_q;
  logic half_q;
  logic sticky_q;
  logic fraction_carry_q;

  assign fraction_sum = (ProductShift + 1)'(product_low_q[ProductShift-1:0])
      + (ProductShift + 1)'({product_high_q[HighFractionWidth-1:0], ResidualLowWidth'(0)});
  assign quotient_sum = QuotientWidth'(product_low_q[ProductLowWidth-1:ProductShift])
      + QuotientWidth'(product_high_q[ProductHighWidth-1:HighFractionWidth]);

  always_ff @(posedge clk_i) begin
    half_q             <= fraction_sum[ProductShift-1];
    sticky_q           <= |fraction_sum[ProductShift-2:0];
    fraction_carry_q   <= fraction_sum[ProductShift];
    quotient_plain_q   <= quotient_sum;
    quotient_carried_q <= quotient_sum + 1'b1;
  end

  // STAGE 5: ROUND HALF TO EVEN AND SATURATE
  logic [QuotientWidth-1:0] quotient;
  logic round_up;
  logic overflow;
  logic [PtWidth-1:0] pt_rounded;
  logic [PtWidth-1:0] pt_out;
  carry_t rounded_d;

  assign quotient = fraction_carry_q ? quotient_carried_q : quotient_plain_q;
  assign round_up = half_q && (sticky_q || quotient[0]);

  // The overflow test looks at the truncated quotient so that it does not wait for the increment.
  assign overflow = (quotient >= QuotientWidth'(PtSaturated))
      || (quotient == QuotientWidth'(PtSaturated - 1'b1) && round_up);
  assign pt_rounded = quotient[PtWidth-1:0] + PtWidth'(round_up);

  always_comb begin
    pt_out = pt_rounded;
    if (carry_q[RoundStage].flags.saturated || overflow) begin
      pt_out = PtSaturated;
    end
  end

  always_comb begin
    rounded_d = carry_q[RoundStage];
    if (!end_q[RoundStage]) begin
      rounded_d.payload.jet.jet.pt = pt_out;
      rounded_d.flags.overflow     = overflow && !carry_q[RoundStage].flags.saturated;
    end
  end

  // CARRIED BEAT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      end_q   <= '0;
    end else begin
      valid_q <= {valid_q[CarryStages-2:0], beat_i.valid};
      end_q   <= {end_q[CarryStages-2:0], beat_i.is_end};
    end
  end

  always_ff @(posedge clk_i) begin
    carry_q[0] <= carry_d;
    for (int unsigned i = 1; i < CarryStages - 1; i++) begin
      carry_q[i] <= carry_q[i-1];
    end
    carry_q[CarryStages-1] <= rounded_d;
  end

  // STAGE 6: JET STREAM AND RESULT
  carry_t last_stage;
  logic last_valid;
  logic last_end;
  out_jet_word_t jet_word;
  out_end_word_t end_word;
  logic [WordWidth-1:0] data_d;
  logic [BxWidth-1:0] user_d;
  result_t result_d;

  assign last_stage = carry_q[CarryStages-1];
  assign last_valid = valid_q[CarryStages-1];
  assign last_end   = end_q[CarryStages-1];

  always_comb begin
    jet_word                = '0;
    jet_word.kind           = OUT_JET;
    jet_word.bin            = last_stage.bin;
    jet_word.flags          = last_stage.flags;
    jet_word.quality        = last_stage.payload.jet.jet.quality;
    jet_word.index          = last_stage.payload.jet.index;
    jet_word.phi            = last_stage.payload.jet.jet.phi;
    jet_word.eta            = last_stage.payload.jet.jet.eta;
    jet_word.pt             = last_stage.payload.jet.jet.pt;

    end_word                = '0;
    end_word.kind           = OUT_END;
    end_word.flags          = last_stage.payload.close.flags;
    end_word.jets_forwarded = last_stage.payload.close.jets_forwarded;
    end_word.jets_received  = last_stage.payload.close.jets_received;
    end_word.event_number   = last_stage.payload.close.event_number;
    end_word.bx             = last_stage.payload.close.bx;
  end

  always_comb begin
    data_d   = '0;
    user_d   = '0;
    result_d = '0;
    if (last_valid) begin
      result_d.valid   = 1'b1;
      result_d.is_end  = last_end;
      result_d.payload = last_stage.payload;
      result_d.flags   = last_stage.flags;
      result_d.bin     = last_stage.bin;
      if (last_end) begin
        data_d = end_word;
        user_d = last_stage.payload.close.bx;
      end else begin
        data_d = jet_word;
        user_d = last_stage.payload.jet.bx;
      end
    end
  end

  // The output flops are reset so that the stream reads zero between beats and during reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_valid_o <= 1'b0;
      jet_data_o  <= '0;
      jet_user_o  <= '0;
      jet_last_o  <= 1'b0;
      result_o    <= '0;
    end else begin
      jet_valid_o <= last_valid;
      jet_data_o  <= data_d;
      jet_user_o  <= user_d;
      jet_last_o  <= last_valid && last_end;
      result_o    <= result_d;
    end
  end

  // ASSERTIONS
  logic result_jet;
  logic full_scale;
  logic flagged;

  assign result_jet = result_o.valid && !result_o.is_end;
  assign full_scale = result_o.payload.jet.jet.pt == PtSaturated;
  assign flagged = result_o.flags.saturated || result_o.flags.overflow;

  `RJEC_ASSERT_KNOWN(ValidKnown_A, jet_valid_o)
  `RJEC_ASSERT(ValidMatchesResult_A, jet_valid_o == result_o.valid)
  `RJEC_ASSERT(LastMatchesResult_A, jet_last_o == (result_o.valid && result_o.is_end))
  `RJEC_ASSERT(FullScaleOnlyWhenFlagged_A, result_jet && full_scale |-> flagged)
  `RJEC_ASSERT(UnflaggedBelowFullScale_A,
               result_jet && !flagged |-> result_o.payload.jet.jet.pt <= PtSaturated - 1'b1)
  `RJEC_ASSERT(FlaggedIsFullScale_A, result_jet && flagged |-> full_scale)
  `RJEC_ASSERT_NEVER(OverflowOnSaturated_A,
                     result_jet && result_o.flags.saturated && result_o.flags.overflow)
  `RJEC_ASSERT_NEVER(DataWithoutValid_A, !jet_valid_o && jet_data_o != '0)

endmodule
