// Decision of the weighting unit: trailer scan, event fate, register copy, lane load and pass beats.
`include "rjec_assert.svh"

module rjec_puw_decide
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the taps of the scan, the lanes and the end stage are read.
    // verilator lint_off UNUSEDSIGNAL
    input  line_entry_t    [LineDepth-1:0] line_i,
    input  vertex_result_t [LineDepth-1:0] line_vertex_i,
    // verilator lint_on UNUSEDSIGNAL
    input  weight_config_t                 config_i,
    output pass_beat_t                     pass_o,
    output lane_t          [ NumLanes-1:0] lanes_o,
    output weight_config_t                 config_o
);

  // The header passes ScanStage, SelectStage and EndStage at d - 2, d - 1
  // and d, with position j of its event j stages behind it.
  localparam int unsigned ScanStage = EndStage - 2;
  localparam int unsigned SelectStage = EndStage - 1;

  function automatic logic is_charged(logic [PidWidth-1:0] pid);
    return pid <= PID_MUON;
  endfunction

  // Association window, exact on the edge
  function automatic logic in_window(logic signed [Z0Width-1:0] z0, logic signed [Z0Width-1:0] z,
                                     logic [WindowWidth-1:0] window);
    logic signed [Z0Width:0] difference;
    logic [Z0Width:0] magnitude;
    difference = (Z0Width + 1)'(z0) - (Z0Width + 1)'(z);
    magnitude  = $unsigned(difference < 0 ? -difference : difference);
    return magnitude <= (Z0Width + 1)'(window);
  endfunction

  // SCAN
  // Match of the closing trailer at each position of the header at ScanStage
  logic [MaxPosition:1] match_d;
  logic [MaxPosition:1] match_q;

  always_comb begin
    for (int unsigned j = 1; j <= MaxPosition; j++) begin
      match_d[j] = line_i[ScanStage-j].tag.closes
          && line_i[ScanStage-j].tag.event_id == line_i[ScanStage].tag.event_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

  // SELECT
  // At most one position matches, so the fate is an AND-OR over the line.
  logic        complete_d;
  logic        vertex_valid_d;
  event_fate_t fate_d;
  logic        complete_q;
  logic        vertex_valid_q;
  event_fate_t fate_q;

  always_comb begin
    complete_d     = |match_q;
    vertex_valid_d = 1'b0;
    fate_d         = '0;
    for (int unsigned j = 1; j <= MaxPosition; j++) begin
      if (match_q[j]) begin
        vertex_valid_d     = vertex_valid_d | line_vertex_i[SelectStage-j].valid;
        fate_d.vertex      = fate_d.vertex | line_vertex_i[SelectStage-j].vertex;
        fate_d.over_length = fate_d.over_length | line_i[SelectStage-j].tag.over_length;
        fate_d.length      = fate_d.length | line_i[SelectStage-j].tag.length;
        fate_d.crc         = fate_d.crc | line_i[SelectStage-j].tag.crc;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q     <= 1'b0;
      vertex_valid_q <= 1'b0;
    end else begin
      complete_q     <= complete_d;
      vertex_valid_q <= vertex_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fate_q <= fate_d;
  end

  // DECISION
  line_entry_t end_entry;
  // A candidate's pid and z0 are read here, the rest of the word goes to the pass.
  // verilator lint_off UNUSEDSIGNAL
  cand_word_t end_word;
  // verilator lint_on UNUSEDSIGNAL
  logic decision;

  assign end_entry = line_i[EndStage];
  assign end_word  = cand_word_t'(end_entry.word);
  assign decision  = end_entry.tag.opens;

  // LANE LOAD
  // Lane data is not reset, only its used and associated bits.
  lane_t lanes_d[NumLanes];
  logic lane_used_q[NumLanes];
  logic lane_associated_q[NumLanes];
  logic signed [EtaWidth-1:0] lane_eta_q[NumLanes];
  logic [PhiWidth-1:0] lane_phi_q[NumLanes];
  logic [PtWidth-1:0] lane_pt_q[NumLanes];

  always_comb begin
    for (int unsigned j = 1; j <= NumLanes; j++) begin
      line_entry_t entry;
      // verilator lint_off UNUSEDSIGNAL
      cand_word_t lane_word;
      // verilator lint_on UNUSEDSIGNAL
      logic lane_used;
      entry = line_i[EndStage-j];
      lane_word = cand_word_t'(entry.word);
      lane_used = entry.tag.used && entry.tag.event_id == end_entry.tag.event_id;
      lanes_d[j-1] = '0;
      lanes_d[j-1].used = lane_used;
      lanes_d[j-1].associated = lane_used && is_charged(lane_word.pid) && fate_q.vertex.found &&
          in_window(lane_word.z0, fate_q.vertex.z, config_i.vertex_window);
      lanes_d[j-1].eta = lane_word.eta;
      lanes_d[j-1].phi = lane_word.phi;
      lanes_d[j-1].pt = lane_word.pt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < NumLanes; j++) begin
        lane_used_q[j]       <= 1'b0;
        lane_associated_q[j] <= 1'b0;
      end
    end else if (decision) begin
      for (int unsigned j = 0; j < NumLanes; j++) begin
        lane_used_q[j]       <= lanes_d[j].used;
        lane_associated_q[j] <= lanes_d[j].associated;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision) begin
      for (int unsigned j = 0; j < NumLanes; j++) begin
        lane_eta_q[j] <= lanes_d[j].eta;
        lane_phi_q[j] <= lanes_d[j].phi;
        lane_pt_q[j]  <= lanes_d[j].pt;
      end
    end
  end

  for (genvar j = 0; j < NumLanes; j++) begin : g_lanes_out
    assign lanes_o[j].used       = lane_used_q[j];
    assign lanes_o[j].associated = lane_associated_q[j];
    assign lanes_o[j].eta        = lane_eta_q[j];
    assign lanes_o[j].phi        = lane_phi_q[j];
    assign lanes_o[j].pt         = lane_pt_q[j];
  end

  // REGISTER COPY AND EVENT STATE
  weight_config_t                     config_q;
  logic           [ EventIdWidth-1:0] event_id_q;
  logic                               event_complete_q;
  event_fate_t                        event_fate_q;
  logic           [PositionWidth-1:0] position_q;
  logic           [PositionWidth-1:0] position_d;

  always_comb begin
    position_d = position_q;
    if (decision) begin
      position_d = PositionWidth'(1'b1);
    end else if (position_q != PositionWidth'(MaxPosition)) begin
      position_d = position_q + PositionWidth'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q         <= WeightConfigReset;
      event_id_q       <= '0;
      event_complete_q <= 1'b0;
      position_q       <= PositionWidth'(MaxPosition);
    end else begin
      if (decision) begin
        config_q         <= config_i;
        event_id_q       <= end_entry.tag.event_id;
        event_complete_q <= complete_q;
      end
      position_q <= position_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision) begin
      event_fate_q <= fate_q;
    end
  end

  assign config_o = config_q;

  // PASS BEATS
  // A word after the header belongs to the event while its id is the event's,
  // because the next header brings the next id.
  logic in_event;
  beat_kind_e kind_d;
  logic associated_d;
  beat_kind_e kind_q;
  logic [PositionWidth-1:0] position_beat_q;
  logic associated_q;
  event_fate_t fate_beat_q;
  logic [WordWidth-1:0] word_beat_q;

  assign in_event = event_complete_q && end_entry.tag.event_id == event_id_q;

  always_comb begin
    kind_d = BEAT_NONE;
    if (decision) begin
      kind_d = complete_q ? BEAT_HEADER : BEAT_NONE;
    end else if (in_event && end_entry.tag.used) begin
      kind_d = BEAT_CAND;
    end else if (in_event && end_entry.tag.closes) begin
      kind_d = BEAT_TRAILER;
    end
  end

  logic end_in_window;

  assign end_in_window = in_window(end_word.z0, event_fate_q.vertex.z, config_q.vertex_window);
  assign associated_d  = is_charged(end_word.pid) && event_fate_q.vertex.found && end_in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= BEAT_NONE;
    end else begin
      kind_q <= kind_d;
    end
  end

  always_ff @(posedge clk_i) begin
    position_beat_q <= position_q;
    associated_q    <= associated_d;
    fate_beat_q     <= event_fate_q;
    word_beat_q     <= end_entry.word;
  end

  always_comb begin
    pass_o            = '0;
    pass_o.kind       = kind_q;
    pass_o.position   = position_beat_q;
    pass_o.associated = associated_q;
    pass_o.fate       = fate_beat_q;
    pass_o.word       = word_beat_q;
  end

  // ASSERTIONS
  logic [PositionWidth-1:0] lane_index;

  assign lane_index = pass_o.position - PositionWidth'(1'b1);

  `RJEC_ASSERT(OneTrailer_A, $onehot0(match_q))
  `RJEC_ASSERT(VertexBeforeDecision_A, decision && complete_q |-> vertex_valid_q)
  `RJEC_ASSERT(CandPositionInLanes_A,
               pass_o.kind == BEAT_CAND |-> lane_index < PositionWidth'(NumLanes))
  `RJEC_ASSERT(CandLaneUsed_A, pass_o.kind == BEAT_CAND |-> lanes_o[lane_index].used)
  `RJEC_ASSERT(CandLaneAssociation_A,
               pass_o.kind == BEAT_CAND |-> lanes_o[lane_index].associated == pass_o.associated)
  `RJEC_ASSERT_NEVER(LoadAfterCand_A, pass_o.kind == BEAT_CAND && decision)
  `RJEC_ASSERT_KNOWN(DecisionKnown_A, {decision, complete_q, kind_q})

  `RJEC_COVER(CompleteDecision_C, decision && complete_q)
  `RJEC_COVER(IncompleteDecision_C, decision && !complete_q)
  `RJEC_COVER(TrailerAtLastPosition_C, line_i[SelectStage].tag.opens && match_q[MaxPosition])
  `RJEC_COVER(BackToBackEvents_C, kind_q == BEAT_TRAILER && decision)

endmodule
