// HT and missing-HT sums of each event, and the summary record with the top-jet list.
`include "rjec_assert.svh"

module rjec_sums
  import rjec_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the pt, eta and phi of a jet and the END fields are summed or reported.
    // verilator lint_off UNUSEDSIGNAL
    input  result_t                       result_i,
    input  config_t                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          list_valid_i,
    input  top_entry_t [     TopJets-1:0] list_i,
    input  logic       [             3:0] list_count_i,
    output logic                          sum_valid_o,
    output logic       [SummaryWidth-1:0] sum_data_o,
    output logic                          sum_last_o
);

  // WIDTHS AND LIMITS
  localparam int unsigned QuarterWidth = PhiWidth - 2;
  localparam int unsigned TrigIndexWidth = QuarterWidth + 1;
  localparam int unsigned TrigProductWidth = PtWidth + TrigWidth;
  localparam int unsigned TermMagnitudeWidth = TrigProductWidth - TrigFrac;
  localparam int unsigned TermWidth = TermMagnitudeWidth + 1;
  localparam int unsigned HtSumWidth = HtWidth + 1;
  localparam int unsigned MhtSumWidth = MhtWidth + 1;
  localparam int unsigned CountWidth = 4;

  localparam logic [TrigIndexWidth-1:0] QuarterTurn = TrigIndexWidth'(1 << QuarterWidth);
  localparam logic [TrigProductWidth-1:0] TrigHalf = TrigProductWidth'(1 << (TrigFrac - 1));
  localparam logic [HtWidth-1:0] HtMax = '1;
  localparam logic signed [MhtWidth-1:0] MhtMax = $signed({1'b0, {(MhtWidth - 1) {1'b1}}});
  localparam logic signed [MhtWidth-1:0] MhtMin = $signed({1'b1, {(MhtWidth - 1) {1'b0}}});

  // The accumulators take each jet from the stage 3 register. The summary is captured at the edge
  // that clears them and passes two more registers before the output register.
  localparam int unsigned AccumulateStage = 3;
  localparam int unsigned SnapshotStages = SummaryLatency - AccumulateStage - 1;

  // STAGE VALIDS
  logic [AccumulateStage-1:0] jet_q;
  logic [SummaryLatency-2:0] end_q;
  logic [SnapshotStages-1:0] snapshot_valid;
  logic jet_valid;
  logic end_valid;

  assign jet_valid = result_i.valid && !result_i.is_end;
  assign end_valid = result_i.valid && result_i.is_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_q <= '0;
      end_q <= '0;
    end else begin
      jet_q <= {jet_q[AccumulateStage-2:0], jet_valid};
      end_q <= {end_q[SummaryLatency-3:0], end_valid};
    end
  end

  assign snapshot_valid = end_q[SummaryLatency-2:AccumulateStage];

  // STAGE 1: CUTS AND TRIG LOOKUP
  typedef struct packed {
    logic [PtWidth-1:0]   pt;
    logic                 ht_pass;
    logic                 mht_pass;
    logic                 cos_negative;
    logic                 sin_negative;
    logic [TrigWidth-1:0] cos_magnitude;
    logic [TrigWidth-1:0] sin_magnitude;
  } cut_t;

  logic [PtWidth-1:0] jet_pt;
  logic signed [EtaWidth-1:0] jet_eta;
  logic [PhiWidth-1:0] jet_phi;
  logic [EtaWidth-1:0] eta_magnitude;
  logic [1:0] quadrant;
  logic [QuarterWidth-1:0] phase;
  logic [TrigIndexWidth-1:0] phase_index;
  logic [TrigIndexWidth-1:0] complement_index;
  logic [TrigIndexWidth-1:0] sin_index;
  logic [TrigIndexWidth-1:0] cos_index;
  logic [TrigWidth-1:0] sin_value;
  logic [TrigWidth-1:0] cos_value;
  cut_t cut_d;
  cut_t cut_q;
  end_payload_t close_q[AccumulateStage];

  assign jet_pt = result_i.payload.jet.jet.pt;
  assign jet_eta = result_i.payload.jet.jet.eta;
  assign jet_phi = result_i.payload.jet.jet.phi;

  // The negation of -1024 wraps to the same pattern, which reads 1024 as unsigned.
  assign eta_magnitude = $unsigned(jet_eta[EtaWidth-1] ? -jet_eta : jet_eta);

  assign quadrant = jet_phi[PhiWidth-1:QuarterWidth];
  assign phase = jet_phi[QuarterWidth-1:0];
  assign phase_index = TrigIndexWidth'(phase);
  assign complement_index = QuarterTurn - phase_index;
  assign sin_index = quadrant[0] ? complement_index : phase_index;
  assign cos_index = quadrant[0] ? phase_index : complement_index;

  rjec_trig_rom u_sin_rom (
      .index_i(sin_index),
      .value_o(sin_value)
  );

  rjec_trig_rom u_cos_rom (
      .index_i(cos_index),
      .value_o(cos_value)
  );

  always_comb begin
    cut_d.pt            = jet_pt;
    cut_d.ht_pass       = jet_pt >= cfg_i.ht_pt_min && eta_magnitude <= cfg_i.ht_eta_max;
    cut_d.mht_pass      = jet_pt >= cfg_i.mht_pt_min && eta_magnitude <= cfg_i.mht_eta_max;
    cut_d.cos_negative  = quadrant[1] ^ quadrant[0];
    cut_d.sin_negative  = quadrant[1];
    cut_d.cos_magnitude = cos_value;
    cut_d.sin_magnitude = sin_value;
  end

  always_ff @(posedge clk_i) begin
    cut_q      <= cut_d;
    close_q[0] <= result_i.payload.close;
  end

  // STAGE 2: PT TIMES COS AND SIN
  typedef struct packed {
    logic [PtWidth-1:0]          pt;
    logic                        ht_pass;
    logic                        mht_pass;
    logic                        cos_negative;
    logic                        sin_negative;
    logic [TrigProductWidth-1:0] cos_product;
    logic [TrigProductWidth-1:0] sin_product;
  } product_t;

  product_t product_q;
  top_entry_t [TopJets-1:0] list_q[2];
  logic [CountWidth-1:0] list_count_q[2];

  always_ff @(posedge clk_i) begin
    product_q.pt           <= cut_q.pt;
    product_q.ht_pass      <= cut_q.ht_pass;
    product_q.mht_pass     <= cut_q.mht_pass;
    product_q.cos_negative <= cut_q.cos_negative;
    product_q.sin_negative <= cut_q.sin_negative;
    product_q.cos_product  <= TrigProductWidth'(cut_q.pt) * TrigProductWidth'(cut_q.cos_magnitude);
    product_q.sin_product  <= TrigProductWidth'(cut_q.pt) * TrigProductWidth'(cut_q.sin_magnitude);
    close_q[1]             <= close_q[0];
    list_q[0]              <= list_i;
    list_count_q[0]        <= list_count_i;
  end

  // STAGE 3: ROUND AND SIGN
  typedef struct packed {
    logic [PtWidth-1:0]          pt;
    logic                        ht_pass;
    logic                        mht_pass;
    logic signed [TermWidth-1:0] x_term;
    logic signed [TermWidth-1:0] y_term;
  } term_t;

  logic [TermMagnitudeWidth-1:0] x_magnitude;
  logic [TermMagnitudeWidth-1:0] y_magnitude;
  term_t term_d;
  term_t term_q;

  assign x_magnitude = TermMagnitudeWidth'((product_q.cos_product + TrigHalf) >> TrigFrac);
  assign y_magnitude = TermMagnitudeWidth'((product_q.sin_product + TrigHalf) >> TrigFrac);

  always_comb begin
    term_d.pt       = product_q.pt;
    term_d.ht_pass  = product_q.ht_pass;
    term_d.mht_pass = product_q.mht_pass;
    term_d.x_term   = $signed(TermWidth'(x_magnitude));
    term_d.y_term   = $signed(TermWidth'(y_magnitude));
    if (product_q.cos_negative) begin
      term_d.x_term = -$signed(TermWidth'(x_magnitude));
    end
    if (product_q.sin_negative) begin
      term_d.y_term = -$signed(TermWidth'(y_magnitude));
    end
  end

  always_ff @(posedge clk_i) begin
    term_q          <= term_d;
    close_q[2]      <= close_q[1];
    list_q[1]       <= list_q[0];
    list_count_q[1] <= list_count_q[0];
  end

  // STAGE 4: ACCUMULATE
  logic [HtWidth-1:0] ht_q;
  logic signed [MhtWidth-1:0] mhtx_q;
  logic signed [MhtWidth-1:0] mhty_q;
  sum_flags_t sum_flags_q;

  logic term_valid;
  logic term_saturated;
  logic [HtSumWidth-1:0] ht_sum;
  logic [HtSumWidth-1:0] ht_next;
  logic signed [MhtSumWidth-1:0] mhtx_sum;
  logic signed [MhtSumWidth-1:0] mhty_sum;
  logic mhtx_in_range;
  logic mhty_in_range;
  logic [HtWidth-1:0] ht_d;
  logic signed [MhtWidth-1:0] mhtx_d;
  logic signed [MhtWidth-1:0] mhty_d;
  sum_flags_t sum_flags_d;

  assign term_valid = jet_q[AccumulateStage-1];
  assign term_saturated = term_q.pt == PtSaturated;

  assign ht_sum = HtSumWidth'(ht_q) + HtSumWidth'(term_q.pt);
  assign mhtx_sum = MhtSumWidth'(mhtx_q) - MhtSumWidth'(term_q.x_term);
  assign mhty_sum = MhtSumWidth'(mhty_q) - MhtSumWidth'(term_q.y_term);
  assign mhtx_in_range = mhtx_sum[MhtSumWidth-1] == mhtx_sum[MhtSumWidth-2];
  assign mhty_in_range = mhty_sum[MhtSumWidth-1] == mhty_sum[MhtSumWidth-2];

  always_comb begin
    ht_next     = HtSumWidth'(ht_q);
    mhtx_d      = mhtx_q;
    mhty_d      = mhty_q;
    sum_flags_d = sum_flags_q;

    if (term_valid && term_q.ht_pass) begin
      if (term_saturated || ht_sum > HtSumWidth'(HtMax)) begin
        ht_next                  = HtSumWidth'(HtMax);
        sum_flags_d.ht_saturated = 1'b1;
      end else begin
        ht_next = ht_sum;
      end
    end

    if (term_valid && term_q.mht_pass) begin
      mhtx_d = MhtWidth'(mhtx_sum);
      if (!mhtx_in_range) begin
        mhtx_d = mhtx_sum[MhtSumWidth-1] ? MhtMin : MhtMax;
      end
      mhty_d = MhtWidth'(mhty_sum);
      if (!mhty_in_range) begin
        mhty_d = mhty_sum[MhtSumWidth-1] ? MhtMin : MhtMax;
      end
      sum_flags_d.mhtx_saturated = sum_flags_q.mhtx_saturated || !mhtx_in_range || term_saturated;
      sum_flags_d.mhty_saturated = sum_flags_q.mhty_saturated || !mhty_in_range || term_saturated;
    end
  end

  assign ht_d = HtWidth'(ht_next);

  // An END takes the sums into the summary and clears them at the same edge, so a jet of the
  // next event can follow it directly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_q        <= '0;
      mhtx_q      <= '0;
      mhty_q      <= '0;
      sum_flags_q <= '0;
    end else if (end_q[AccumulateStage-1]) begin
      ht_q        <= '0;
      mhtx_q      <= '0;
      mhty_q      <= '0;
      sum_flags_q <= '0;
    end else begin
      ht_q        <= ht_d;
      mhtx_q      <= mhtx_d;
      mhty_q      <= mhty_d;
      sum_flags_q <= sum_flags_d;
    end
  end

  // SUMMARY RECORD
  summary_t summary_d;
  summary_t summary_q [SnapshotStages];

  always_comb begin
    summary_d                = '0;
    summary_d.top            = list_q[1];
    summary_d.top_count      = list_count_q[1];
    summary_d.mhty           = mhty_q;
    summary_d.mhtx           = mhtx_q;
    summary_d.ht             = ht_q;
    summary_d.sum_flags      = sum_flags_q;
    summary_d.flags          = close_q[2].flags;
    summary_d.jets_forwarded = close_q[2].jets_forwarded;
    summary_d.jets_received  = close_q[2].jets_received;
    summary_d.vertices       = close_q[2].vertices;
    summary_d.rho            = close_q[2].rho;
    summary_d.event_number   = close_q[2].event_number;
    summary_d.bx             = close_q[2].bx;
  end

  always_ff @(posedge clk_i) begin
    summary_q[0] <= summary_d;
    for (int unsigned i = 1; i < SnapshotStages; i++) begin
      summary_q[i] <= summary_q[i-1];
    end
  end

  // STAGE 6: SUMMARY STREAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_o <= 1'b0;
      sum_data_o  <= '0;
    end else begin
      sum_valid_o <= snapshot_valid[SnapshotStages-1];
      sum_data_o  <= snapshot_valid[SnapshotStages-1] ? summary_q[SnapshotStages-1] : '0;
    end
  end

  assign sum_last_o = sum_valid_o;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(SumValidKnown_A, sum_valid_o)
  `RJEC_ASSERT(LastWithValid_A, sum_last_o == sum_valid_o)
  `RJEC_ASSERT(ListWithEnd_A, list_valid_i == end_q[0])
  `RJEC_ASSERT(ListCountInRange_A, list_valid_i |-> list_count_i <= CountWidth'(TopJets))
  `RJEC_ASSERT(HtWithinMax_A, ht_next <= HtSumWidth'(HtMax))
  `RJEC_ASSERT_NEVER(JetAndEndTogether_A, jet_q[AccumulateStage-1] && end_q[AccumulateStage-1])
  `RJEC_ASSERT_NEVER(DataWithoutValid_A, !sum_valid_o && sum_data_o != '0)

endmodule
