// Front of the weighting unit: framer, word tags, delay line with the vertex field and the vertex unit's beats.
`include "rjec_assert.svh"

module rjec_puw_front
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic           [WordWidth-1:0] data_i,
    input  logic                           last_i,
    output framer_faults_t                 faults_o,
    output hist_beat_t                     hist_o,
    output logic                           clear_o,
    output logic                           search_o,
    input  vertex_result_t                 vertex_i,
    output line_entry_t    [LineDepth-1:0] line_o,
    output vertex_result_t [LineDepth-1:0] line_vertex_o
);

  localparam int unsigned AlignDepth = BeatLatency;

  // FRAMER
  cand_beat_t cand;
  logic open;
  close_beat_t close;
  logic [TimeWidth-1:0] cycle;

  rjec_cand_framer u_framer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .data_i  (data_i),
      .last_i  (last_i),
      .cand_o  (cand),
      .open_o  (open),
      .close_o (close),
      .faults_o(faults_o),
      .cycle_o (cycle)
  );

  // WORD ALIGNMENT
  // The framer's beats come one edge after its input register, so the word
  // passes the same two registers.
  logic word_valid;
  logic [WordWidth-1:0] word;
  // Only z0 is taken from the word, the rest comes with the candidate beat.
  // verilator lint_off UNUSEDSIGNAL
  cand_word_t cand_word;
  // verilator lint_on UNUSEDSIGNAL

  rjec_delay #(
      .Width(1),
      .Depth(AlignDepth),
      .Reset(1'b1)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(valid_i),
      .data_o(word_valid)
  );

  rjec_delay #(
      .Width(WordWidth),
      .Depth(AlignDepth),
      .Reset(1'b0)
  ) u_word_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data_i),
      .data_o(word)
  );

  assign cand_word = cand_word_t'(word);

  // EVENT ID AND USED INDEX
  // The header's own entry carries the id of the event it opens.
  logic [  EventIdWidth-1:0] event_id_q;
  logic [  EventIdWidth-1:0] event_id;
  logic [UsedIndexWidth-1:0] received_q;
  logic [UsedIndexWidth-1:0] received_d;
  logic                      used;
  logic                      charged;

  assign event_id = open ? event_id_q + EventIdWidth'(1'b1) : event_id_q;
  assign used = cand.valid && received_q < UsedIndexWidth'(MaxCands);
  assign charged = cand.cand.pid <= PID_MUON;

  always_comb begin
    received_d = received_q;
    if (open) begin
      received_d = '0;
    end else if (used) begin
      received_d = received_q + UsedIndexWidth'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_id_q <= '0;
      received_q <= '0;
    end else begin
      event_id_q <= event_id;
      received_q <= received_d;
    end
  end

  // TAG
  word_tag_t tag;

  always_comb begin
    tag             = '0;
    tag.valid       = word_valid;
    tag.opens       = open;
    tag.used        = used;
    tag.closes      = close.complete;
    tag.over_length = close.complete && close.event_info.flags.over_length;
    tag.length      = close.complete && close.event_info.flags.length;
    tag.crc         = close.complete && close.event_info.flags.crc;
    tag.event_id    = event_id;
  end

  // DELAY LINE
  // Tags are reset, words are not.
  word_tag_t tag_q[LineDepth];
  logic [WordWidth-1:0] word_q[LineDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < LineDepth; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[0] <= tag;
      for (int unsigned k = 1; k < LineDepth; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    word_q[0] <= word;
    for (int unsigned k = 1; k < LineDepth; k++) begin
      word_q[k] <= word_q[k-1];
    end
  end

  for (genvar k = 0; k < LineDepth; k++) begin : g_line_out
    assign line_o[k].tag  = tag_q[k];
    assign line_o[k].word = word_q[k];
  end

  // VERTEX FIELD
  // The vertex of a trailer arrives while the trailer sits at VertexStage and
  // is written into the next stage with it. Stages outside VertexStage to
  // VertexLastStage carry no vertex.
  logic    vertex_valid_q[VertexLastStage:VertexStage+1];
  vertex_t vertex_q      [VertexLastStage:VertexStage+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = VertexStage + 1; k <= VertexLastStage; k++) begin
        vertex_valid_q[k] <= 1'b0;
      end
    end else begin
      vertex_valid_q[VertexStage+1] <= vertex_i.valid;
      for (int unsigned k = VertexStage + 2; k <= VertexLastStage; k++) begin
        vertex_valid_q[k] <= vertex_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    vertex_q[VertexStage+1] <= vertex_i.vertex;
    for (int unsigned k = VertexStage + 2; k <= VertexLastStage; k++) begin
      vertex_q[k] <= vertex_q[k-1];
    end
  end

  for (genvar k = 0; k < LineDepth; k++) begin : g_vertex_out
    if (k == VertexStage) begin : g_arriving
      assign line_vertex_o[k] = vertex_i;
    end else if (k > VertexStage && k <= VertexLastStage) begin : g_stored
      assign line_vertex_o[k].valid  = vertex_valid_q[k];
      assign line_vertex_o[k].vertex = vertex_q[k];
    end else begin : g_none
      assign line_vertex_o[k] = '0;
    end
  end

  // VERTEX UNIT BEATS
  // Only a used charged candidate fills the histogram. The data is not reset.
  logic                      hist_valid_q;
  logic signed [Z0Width-1:0] hist_z0_q;
  logic        [PtWidth-1:0] hist_pt_q;
  logic                      clear_q;
  logic                      search_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= 1'b0;
      clear_q      <= 1'b0;
      search_q     <= 1'b0;
    end else begin
      hist_valid_q <= used && charged;
      clear_q      <= open || close.incomplete;
      search_q     <= close.complete;
    end
  end

  always_ff @(posedge clk_i) begin
    hist_z0_q <= cand_word.z0;
    hist_pt_q <= cand.cand.pt;
  end

  always_comb begin
    hist_o       = '0;
    hist_o.valid = hist_valid_q;
    hist_o.z0    = hist_z0_q;
    hist_o.pt    = hist_pt_q;
  end

  assign clear_o  = clear_q;
  assign search_o = search_q;

  // ASSERTIONS
  `RJEC_ASSERT_NEVER(OpenWithCand_A, open && cand.valid)
  `RJEC_ASSERT_NEVER(CloseWithCand_A, (close.complete || close.incomplete) && cand.valid)
  `RJEC_ASSERT_NEVER(CompleteWithOpen_A, close.complete && open)
  `RJEC_ASSERT_NEVER(BeatWithoutWord_A, (open || cand.valid || close.complete) && !word_valid)
  `RJEC_ASSERT(CandWordMatches_A,
               cand.valid |-> cand_word.pt == cand.cand.pt && cand_word.pid == cand.cand.pid)
  `RJEC_ASSERT(UsedIndexInRange_A, received_q <= UsedIndexWidth'(MaxCands))
  `RJEC_ASSERT_NEVER(HistWithClear_A, hist_valid_q && (clear_q || search_q))
  `RJEC_ASSERT(VertexOnTrailer_A, vertex_i.valid == tag_q[VertexStage].closes)
  // The schedule is kept by the line, and the cycle count is only checked.
  `RJEC_ASSERT_KNOWN(CycleKnown_A, cycle)
  `RJEC_ASSERT_KNOWN(BeatsKnown_A, {open, cand.valid, close.complete, close.incomplete})
  `RJEC_ASSERT_KNOWN(VertexValidKnown_A, vertex_i.valid)
  `RJEC_ASSERT_KNOWN(HistKnown_A, {hist_valid_q, clear_q, search_q})
  `RJEC_ASSERT_KNOWN(HistDataKnown_A, hist_valid_q ? {hist_z0_q, hist_pt_q} : '0)

  `RJEC_COVER(HeaderClosesEvent_C, open && close.incomplete)
  `RJEC_COVER(CandPastUsed_C, cand.valid && !used)

endmodule
