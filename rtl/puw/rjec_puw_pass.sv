// Weighting pass: keeps associated charged candidates, drops the others and weights the neutrals.
`include "rjec_assert.svh"

module rjec_puw_pass
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  pass_beat_t                    pass_i,
    input  lane_t          [NumLanes-1:0] lanes_i,   // position k + 1 in entry k
    // The vertex window is read by the association, not here.
    // verilator lint_off UNUSEDSIGNAL
    input  weight_config_t                config_i,
    // verilator lint_on UNUSEDSIGNAL
    output out_beat_t                     out_o      // PassLatency edges after pass_i
);

  localparam int unsigned ActivityLatency = 8;
  localparam int unsigned WeightLatency = 8;
  localparam int unsigned RegionStage = 2;
  localparam int unsigned AssembleStage = ActivityLatency + WeightLatency + 1;
  localparam int unsigned PadStages = PassLatency - AssembleStage;
  localparam int unsigned CarryStages = AssembleStage - 1;

  localparam logic [PtWidth-1:0] PtFull = '1;

  function automatic logic [WordWidth-1:0] weight_mask();
    cand_word_t mask;
    mask = '0;
    mask.weight = '1;
    return mask;
  endfunction

  function automatic logic [WordWidth-1:0] pt_mask();
    cand_word_t mask;
    mask = '0;
    mask.pt = '1;
    return mask;
  endfunction

  localparam logic [WordWidth-1:0] WeightMask = weight_mask();
  localparam logic [WordWidth-1:0] PtMask = pt_mask();

  typedef struct packed {
    logic                 associated;
    logic                 neutral;
    event_fate_t          fate;
    logic [WordWidth-1:0] word;
  } carry_t;

  typedef struct packed {
    beat_kind_e kind;
    logic       keep;
    logic       charged;
  } out_control_t;

  typedef struct packed {
    event_fate_t          fate;
    logic [WordWidth-1:0] word;
  } out_data_t;

  // ENTRY
  // The magnitude is unsigned, so eta = -1024 gives 1024.
  // verilator lint_off UNUSEDSIGNAL
  cand_word_t cand;
  // verilator lint_on UNUSEDSIGNAL
  logic [EtaWidth-1:0] eta_magnitude;
  logic central;

  assign cand = cand_word_t'(pass_i.word);
  assign eta_magnitude = $unsigned(cand.eta[EtaWidth-1] ? -cand.eta : cand.eta);
  assign central = RegionEdgeWidth'(eta_magnitude) < config_i.region_edge;

  // BEAT PIPELINE
  // Entry s holds the beat s + 1 edges after its pass beat.
  beat_kind_e kind_q[CarryStages];
  carry_t carry_q[CarryStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < CarryStages; s++) begin
        kind_q[s] <= BEAT_NONE;
      end
    end else begin
      kind_q[0] <= pass_i.kind;
      for (int unsigned s = 1; s < CarryStages; s++) begin
        kind_q[s] <= kind_q[s-1];
      end
    end
  end

  carry_t carry_d;

  assign carry_d = '{
          associated: pass_i.associated,
          neutral: cand.pid == PID_PHOTON || cand.pid == PID_NEUTRAL_HADRON,
          fate: pass_i.fate,
          word: pass_i.word
      };

  always_ff @(posedge clk_i) begin
    carry_q[0] <= carry_d;
    for (int unsigned s = 1; s < CarryStages; s++) begin
      carry_q[s] <= carry_q[s-1];
    end
  end

  // REGION
  // The region's registers are taken from the copy at the second edge, the
  // last one at which it still belongs to this event, and carried from there.
  logic s1_central_q;
  region_config_t region_q[RegionStage:ActivityLatency];

  always_ff @(posedge clk_i) begin
    s1_central_q <= central;
    region_q[RegionStage] <= s1_central_q ? config_i.central : config_i.forward;
    for (int unsigned s = RegionStage + 1; s <= ActivityLatency; s++) begin
      region_q[s] <= region_q[s-1];
    end
  end

  // ACTIVITY AND WEIGHT
  // verilator lint_off UNUSEDSIGNAL
  cand_word_t sum_word;
  // verilator lint_on UNUSEDSIGNAL
  logic [SumWidth-1:0] sum;
  logic [WeightValueWidth-1:0] weight;
  logic [PtWidth-1:0] weighted_pt;
  logic weight_keep;

  assign sum_word = cand_word_t'(carry_q[ActivityLatency-1].word);

  rjec_puw_activity u_activity (
      .clk_i,
      .rst_ni,
      .eta_i     (cand.eta),
      .phi_i     (cand.phi),
      .position_i(pass_i.position),
      .central_i (central),
      .lanes_i,
      .rmin2_i   (config_i.rmin2),
      .r02_i     (config_i.r02),
      .sum_o     (sum)
  );

  rjec_puw_weight u_weight (
      .clk_i,
      .rst_ni,
      .sum_i   (sum),
      .pt_i    (sum_word.pt),
      .region_i(region_q[ActivityLatency]),
      .weight_o(weight),
      .pt_o    (weighted_pt),
      .keep_o  (weight_keep)
  );

  // ASSEMBLY
  beat_kind_e last_kind;
  carry_t last;
  cand_word_t word_in;
  cand_word_t word_out;
  out_control_t control_d;
  out_data_t data_d;
  logic is_cand;

  assign last_kind = kind_q[CarryStages-1];
  assign last = carry_q[CarryStages-1];
  assign word_in = cand_word_t'(last.word);
  assign is_cand = last_kind == BEAT_CAND;

  always_comb begin
    word_out = word_in;
    if (is_cand && last.neutral) begin
      word_out.weight = weight;
      word_out.pt = (word_in.pt == PtFull) ? PtFull : weighted_pt;
    end else if (is_cand && last.associated) begin
      word_out.weight = WeightOne;
    end
  end

  assign control_d = '{
          kind: last_kind,
          keep: is_cand && (last.neutral ? weight_keep : last.associated),
          charged: is_cand && !last.neutral
      };
  assign data_d = '{fate: last.fate, word: is_cand ? WordWidth'(word_out) : last.word};

  // OUTPUT
  out_control_t control_q;
  out_data_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q <= '{kind: BEAT_NONE, keep: 1'b0, charged: 1'b0};
    end else begin
      control_q <= control_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  out_control_t control_out;
  out_data_t data_out;

  rjec_delay #(
      .Width($bits(out_control_t)),
      .Depth(PadStages),
      .Reset(1'b1)
  ) u_control_pad (
      .clk_i,
      .rst_ni,
      .data_i(control_q),
      .data_o(control_out)
  );

  rjec_delay #(
      .Width($bits(out_data_t)),
      .Depth(PadStages)
  ) u_data_pad (
      .clk_i,
      .rst_ni,
      .data_i(data_q),
      .data_o(data_out)
  );

  assign out_o = '{
          kind: control_out.kind,
          keep: control_out.keep,
          charged: control_out.charged,
          fate: data_out.fate,
          word: data_out.word
      };

  // ASSERTIONS
  // The checks look back over the whole pass, which is why $past spans
  // PassLatency edges.
  // verilator lint_off UNUSEDSIGNAL
  cand_word_t cand_out;
  // verilator lint_on UNUSEDSIGNAL
  logic out_cand;
  logic out_frame;
  logic out_kept_charged;
  logic out_neutral;
  logic [WordWidth-1:0] charged_in;
  logic [WordWidth-1:0] charged_out;
  logic [WordWidth-1:0] neutral_in;
  logic [WordWidth-1:0] neutral_out;

  assign cand_out = cand_word_t'(out_o.word);
  assign out_cand = out_o.kind == BEAT_CAND;
  assign out_frame = out_o.kind inside {BEAT_HEADER, BEAT_TRAILER};
  assign out_kept_charged = out_cand && out_o.charged && out_o.keep;
  assign out_neutral = out_cand && !out_o.charged;
  assign charged_in = pass_i.word & ~WeightMask;
  assign charged_out = out_o.word & ~WeightMask;
  assign neutral_in = pass_i.word & ~(WeightMask | PtMask);
  assign neutral_out = out_o.word & ~(WeightMask | PtMask);

  // verilator lint_off TICKCOUNT
  `RJEC_ASSERT_KNOWN(OutKindKnown_A, out_o.kind)
  `RJEC_ASSERT(CandPosition_A, pass_i.kind == BEAT_CAND |-> pass_i.position inside {[1 : NumLanes]})
  `RJEC_ASSERT(CandParticle_A, pass_i.kind == BEAT_CAND |-> cand.pid <= PidLastValid)
  `RJEC_ASSERT(AssociatedCharged_A,
               pass_i.kind == BEAT_CAND && pass_i.associated |-> !carry_d.neutral)

  // Every beat leaves exactly PassLatency edges after it came, and nothing
  // else leaves.
  `RJEC_ASSERT(BeatLeaves_A, pass_i.kind != BEAT_NONE |-> ##PassLatency out_o.kind != BEAT_NONE)
  `RJEC_ASSERT(BeatCame_A, out_o.kind != BEAT_NONE |-> $past(pass_i.kind, PassLatency)
                           == out_o.kind)
  `RJEC_ASSERT(FrameUnchanged_A, out_frame |-> $past(pass_i.word, PassLatency) == out_o.word)
  `RJEC_ASSERT(FateCarried_A, out_o.kind == BEAT_TRAILER |-> $past(pass_i.fate, PassLatency)
                              == out_o.fate)

  // Charged candidates
  `RJEC_ASSERT(ChargedKeep_A, out_cand && out_o.charged |-> $past(pass_i.associated, PassLatency)
                              == out_o.keep)
  `RJEC_ASSERT(AssociatedWeight_A, out_kept_charged |-> cand_out.weight == WeightOne)
  `RJEC_ASSERT(AssociatedUnchanged_A, out_kept_charged |-> $past(charged_in, PassLatency)
                                      == charged_out)

  // Neutral candidates
  `RJEC_ASSERT(WeightRange_A, out_neutral |-> cand_out.weight <= WeightOne)
  `RJEC_ASSERT(KeptPtBound_A, out_neutral && out_o.keep |-> $past(cand.pt, PassLatency)
                              >= cand_out.pt)
  `RJEC_ASSERT(NeutralFields_A, out_neutral |-> $past(neutral_in, PassLatency) == neutral_out)
  // verilator lint_on TICKCOUNT

endmodule
