// Reference timing and word rules of the weighting pass, with the stage checks that carry them through its pipeline.
module rjec_puw_pass_ref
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
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  pass_beat_t                        pass_i,
    input  out_beat_t                         out_i,
    // pass state
    input  beat_kind_e                        kind_i           [CarryStages],
    input  logic       [      CarryWidth-1:0] carry_i          [CarryStages],
    input  logic       [    ControlWidth-1:0] control_i,
    input  logic       [    OutDataWidth-1:0] data_i,
    input  logic       [    ControlWidth-1:0] control_pad_i    [  PadStages],
    input  logic       [    OutDataWidth-1:0] data_pad_i       [  PadStages],
    input  logic       [         PtWidth-1:0] pt_delay_i       [   PtStages],
    input  logic       [WeightValueWidth-1:0] s6_weight_i,
    input  logic       [WeightValueWidth-1:0] s7_weight_i,
    input  logic       [    ProductWidth-1:0] s7_product_i,
    input  logic       [WeightValueWidth-1:0] weight_i,
    input  logic       [         PtWidth-1:0] weighted_pt_i,
    // properties
    // kind of the beat PassLatency edges back
    output logic                              timing_ok_o,
    // header and trailer unchanged, with their fate
    output logic                              frame_ok_o,
    output logic                              charged_keep_ok_o,
    // unchanged but for the weight, which is 128
    output logic                              associated_ok_o,
    output logic                              weight_ok_o,
    output logic                              pt_ok_o,
    // changed only in weight and pt
    output logic                              neutral_ok_o,
    // lemmas
    output logic                              carry_ok_o,
    output logic                              weight_stage_ok_o,
    output logic                              out_stage_ok_o,
    output pass_beat_t                        past_o
);

  localparam logic [PtWidth-1:0] PtFull = '1;

  typedef struct packed {
    logic                 associated;
    logic                 neutral;
    event_fate_t          fate;
    logic [WordWidth-1:0] word;
  } carry_t;

  typedef struct packed {
    logic timing;
    logic frame;
    logic charged_keep;
    logic associated;
    logic weight;
    logic pt;
    logic neutral;
  } checks_t;

  function automatic logic is_charged(logic [PidWidth-1:0] pid);
    return pid <= PID_MUON;
  endfunction

  function automatic logic is_neutral(logic [PidWidth-1:0] pid);
    return pid == PID_PHOTON || pid == PID_NEUTRAL_HADRON;
  endfunction

  // Rules of one beat leaving the pass, against the beat that came
  function automatic checks_t check(out_beat_t out, pass_beat_t past);
    checks_t    result;
    cand_word_t word_in;
    cand_word_t word_out;
    cand_word_t expected;
    logic       frame;
    logic       charged;
    logic       neutral;

    word_in = cand_word_t'(past.word);
    word_out = cand_word_t'(out.word);
    frame = past.kind inside {BEAT_HEADER, BEAT_TRAILER};
    charged = past.kind == BEAT_CAND && is_charged(word_in.pid);
    neutral = past.kind == BEAT_CAND && is_neutral(word_in.pid);

    result.timing = out.kind == past.kind;
    result.frame = !frame || (out.word == past.word && out.fate == past.fate);
    result.charged_keep = !charged || (out.charged && out.keep == past.associated);

    expected = word_in;
    expected.weight = WeightOne;
    result.associated = !(charged && past.associated) || word_out == expected;

    result.weight = !neutral || (!out.charged && word_out.weight <= WeightOne);
    result.pt = !(neutral && out.keep) || word_out.pt <= word_in.pt;

    expected = word_out;
    expected.weight = word_in.weight;
    expected.pt = word_in.pt;
    result.neutral = !neutral
        || (expected == word_in && (word_in.pt != PtFull || word_out.pt == PtFull));
    return result;
  endfunction

  // INPUT HISTORY
  // Only the kinds are reset, as in the pass. Entry s holds the beat s + 1
  // edges back.
  beat_kind_e kind_q[PassLatency];
  pass_beat_t beat_q[PassLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < PassLatency; s++) begin
        kind_q[s] <= BEAT_NONE;
      end
    end else begin
      kind_q[0] <= pass_i.kind;
      for (int unsigned s = 1; s < PassLatency; s++) begin
        kind_q[s] <= kind_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q[0] <= pass_i;
    for (int unsigned s = 1; s < PassLatency; s++) begin
      beat_q[s] <= beat_q[s-1];
    end
  end

  pass_beat_t past[PassLatency];

  always_comb begin
    for (int unsigned s = 0; s < PassLatency; s++) begin
      past[s]      = beat_q[s];
      past[s].kind = kind_q[s];
    end
  end

  // PROPERTIES
  checks_t out_checks;

  assign out_checks        = check(out_i, past[PassLatency-1]);

  assign timing_ok_o       = out_checks.timing;
  assign frame_ok_o        = out_checks.frame;
  assign charged_keep_ok_o = out_checks.charged_keep;
  assign associated_ok_o   = out_checks.associated;
  assign weight_ok_o       = out_checks.weight;
  assign pt_ok_o           = out_checks.pt;
  assign neutral_ok_o      = out_checks.neutral;
  assign past_o            = past[PassLatency-1];

  // CARRIED BEATS
  // The data stages are not reset, so they are compared only behind a beat.
  always_comb begin
    carry_ok_o = 1'b1;
    for (int unsigned s = 0; s < CarryStages; s++) begin
      carry_t carry;
      cand_word_t word;
      carry = carry_t'(carry_i[s]);
      word  = cand_word_t'(past[s].word);
      carry_ok_o &= kind_i[s] == past[s].kind;
      if (past[s].kind != BEAT_NONE) begin
        carry_ok_o &= carry.word == past[s].word && carry.fate == past[s].fate
            && carry.associated == past[s].associated && carry.neutral == is_neutral(word.pid);
      end
    end
  end

  // WEIGHT
  // The pt delay starts behind carry stage 7, and the weight, product and
  // weighted pt line up with carry stages 13, 14 and 15.
  always_comb begin
    cand_word_t word;
    weight_stage_ok_o = 1'b1;
    for (int unsigned k = 0; k < PtStages; k++) begin
      word = cand_word_t'(past[8+k].word);
      if (past[8+k].kind != BEAT_NONE) begin
        weight_stage_ok_o &= pt_delay_i[k] == word.pt;
      end
    end
    if (past[13].kind != BEAT_NONE) begin
      weight_stage_ok_o &= s6_weight_i <= WeightOne;
    end
    word = cand_word_t'(past[14].word);
    if (past[14].kind != BEAT_NONE) begin
      weight_stage_ok_o &= s7_weight_i <= WeightOne
          && s7_product_i == ProductWidth'(word.pt) * ProductWidth'(s7_weight_i);
    end
    word = cand_word_t'(past[15].word);
    if (past[15].kind != BEAT_NONE) begin
      weight_stage_ok_o &= weight_i <= WeightOne && weighted_pt_i <= word.pt;
    end
  end

  // OUTPUT STAGES
  always_comb begin
    out_stage_ok_o = &check(out_beat_t'({control_i, data_i}), past[CarryStages]);
    for (int unsigned k = 0; k < PadStages; k++) begin
      out_stage_ok_o &=
          &check(out_beat_t'({control_pad_i[k], data_pad_i[k]}), past[CarryStages+1+k]);
    end
  end

endmodule
