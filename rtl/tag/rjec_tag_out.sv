// Output writer of the jet tagger, which sends complete events whole.
`include "rjec_assert.svh"

module rjec_tag_out
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  line_read_t                 entry_i,
    output logic                       m_axis_tag_tvalid_o,
    output logic       [WordWidth-1:0] m_axis_tag_tdata_o,
    output logic       [  BxWidth-1:0] m_axis_tag_tuser_o,
    output logic                       m_axis_tag_tlast_o
);

  // INPUT REGISTER
  entry_kind_e                 kind_q;
  fate_t                       fate_q;
  logic        [WordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= ENTRY_NONE;
    end else begin
      kind_q <= entry_i.kind;
    end
  end

  always_ff @(posedge clk_i) begin
    fate_q <= entry_i.fate;
    word_q <= entry_i.word;
  end

  logic is_header;
  logic is_result;
  logic is_trailer;
  // Only the BX id is read from the header.
  // verilator lint_off UNUSEDSIGNAL
  header_word_t header_word;
  // verilator lint_on UNUSEDSIGNAL

  assign is_header   = kind_q == ENTRY_HEADER;
  assign is_result   = kind_q == ENTRY_RESULT;
  assign is_trailer  = kind_q == ENTRY_TRAILER;
  assign header_word = header_word_t'(word_q);

  // EVENT STATE
  // The header's fate decides for every entry up to the next header, so an
  // incomplete event and the results of its jets leave idle cycles.
  logic                   sending_q;
  logic                   send_header;
  logic                   send_result;
  logic                   send_trailer;
  fate_t                  event_fate_q;
  logic  [   BxWidth-1:0] bx_q;
  logic  [CountWidth-1:0] count_q;

  assign send_header  = is_header && fate_q.complete;
  assign send_result  = is_result && sending_q;
  assign send_trailer = is_trailer && sending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      count_q   <= '0;
    end else if (is_header) begin
      sending_q <= fate_q.complete;
      count_q   <= '0;
    end else if (send_result) begin
      count_q <= count_q + CountWidth'(1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_header) begin
      event_fate_q <= fate_q;
      bx_q         <= header_word.bx;
    end
  end

  // CRC
  // The CRC register takes each word from the input register, one edge ahead
  // of the word stage, so the last result is in it when the trailer is built.
  logic [CrcWidth-1:0] crc;

  rjec_crc64 u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (send_header || send_result),
      .restart_i(send_header),
      .data_i   (word_q),
      .crc_o    (crc)
  );

  // TRAILER
  logic              faulty;
  out_trailer_word_t trailer_word;

  assign faulty = event_fate_q.length || event_fate_q.crc;

  always_comb begin
    trailer_word             = '0;
    trailer_word.kind        = KIND_TRAILER;
    trailer_word.config_mode = event_fate_q.config_mode;
    trailer_word.broken_jet  = event_fate_q.broken_jet;
    trailer_word.crc         = event_fate_q.crc;
    trailer_word.length      = event_fate_q.length;
    trailer_word.over_length = event_fate_q.over_length;
    trailer_word.count       = count_q;
    trailer_word.crc_value   = ~crc ^ {CrcWidth{faulty}};
  end

  // WORD STAGE
  logic                 send_valid_q;
  logic                 send_last_q;
  logic [WordWidth-1:0] send_word_q;
  logic [  BxWidth-1:0] send_bx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_last_q  <= 1'b0;
    end else begin
      send_valid_q <= send_header || send_result || send_trailer;
      send_last_q  <= send_trailer;
    end
  end

  always_ff @(posedge clk_i) begin
    send_word_q <= is_trailer ? WordWidth'(trailer_word) : word_q;
    send_bx_q   <= is_header ? header_word.bx : bx_q;
  end

  // OUTPUT REGISTERS
  logic                 tvalid_q;
  logic                 tlast_q;
  logic [WordWidth-1:0] tdata_q;
  logic [  BxWidth-1:0] tuser_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
    end else begin
      tvalid_q <= send_valid_q;
      tlast_q  <= send_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tdata_q <= send_word_q;
    tuser_q <= send_bx_q;
  end

  assign m_axis_tag_tvalid_o = tvalid_q;
  assign m_axis_tag_tdata_o  = tdata_q;
  assign m_axis_tag_tuser_o  = tuser_q;
  assign m_axis_tag_tlast_o  = tlast_q;

  // ASSERTIONS
  // The checks read only some fields of the output words.
  // verilator lint_off UNUSEDSIGNAL
  word_kind_e        out_kind;
  out_trailer_word_t out_trailer;
  result_word_t      out_result;
  // verilator lint_on UNUSEDSIGNAL

  assign out_kind    = word_kind_e'(m_axis_tag_tdata_o[WordWidth-1-:KindWidth]);
  assign out_trailer = out_trailer_word_t'(m_axis_tag_tdata_o);
  assign out_result  = result_word_t'(m_axis_tag_tdata_o);

  `RJEC_ASSERT_KNOWN(EntryKindKnown_A, kind_q)
  `RJEC_ASSERT_KNOWN(HeaderFateKnown_A, is_header ? fate_q : '0)
  `RJEC_ASSERT_KNOWN(OutputValidKnown_A, {m_axis_tag_tvalid_o, m_axis_tag_tlast_o})
  `RJEC_ASSERT_KNOWN(OutputKnown_A,
                     m_axis_tag_tvalid_o ? {m_axis_tag_tdata_o, m_axis_tag_tuser_o} : '0)
  `RJEC_ASSERT(HeaderKind_A,
               is_header |-> word_kind_e'(word_q[WordWidth-1-:KindWidth]) == KIND_HEADER)
  `RJEC_ASSERT(ResultKind_A,
               is_result |-> word_kind_e'(word_q[WordWidth-1-:KindWidth]) == KIND_CAND)
  `RJEC_ASSERT(SendingComplete_A, sending_q |-> event_fate_q.complete)
  `RJEC_ASSERT_NEVER(ResultOfConfigEvent_A, send_result && event_fate_q.config_mode)
  `RJEC_ASSERT_NEVER(TrailerOfIncomplete_A, is_trailer && !sending_q)
  `RJEC_ASSERT(LastOnTrailer_A,
               m_axis_tag_tlast_o |-> m_axis_tag_tvalid_o && out_kind == KIND_TRAILER)
  `RJEC_ASSERT(TrailerHasLast_A,
               m_axis_tag_tvalid_o && out_kind == KIND_TRAILER |-> m_axis_tag_tlast_o)

`ifndef SYNTHESIS
  // Result words sent since the last header, for the count checks only.
  logic [  CountWidth:0] sent_q;
  logic [OrdinalWidth:0] next_ordinal;
  logic [OrdinalWidth:0] out_ordinal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (m_axis_tag_tvalid_o && out_kind == KIND_HEADER) begin
      sent_q <= '0;
    end else if (m_axis_tag_tvalid_o && out_kind == KIND_CAND) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  assign next_ordinal = (OrdinalWidth + 1)'(sent_q);
  assign out_ordinal  = (OrdinalWidth + 1)'(out_result.ordinal);

  `RJEC_ASSERT(CountMatchesWords_A,
               m_axis_tag_tlast_o |-> (CountWidth + 1)'(out_trailer.count) == sent_q)
  `RJEC_ASSERT(ResultOrdinal_A,
               m_axis_tag_tvalid_o && out_kind == KIND_CAND |-> out_ordinal == next_ordinal)
  `RJEC_ASSERT(ResultLimit_A, sent_q <= (CountWidth + 1)'(MaxJets))
`endif

  `RJEC_COVER(ResultBeforeTrailer_C, send_result ##1 send_trailer)
  `RJEC_COVER(FaultyTrailer_C, send_trailer && faulty)
  `RJEC_COVER(ConfigTrailer_C, send_trailer && event_fate_q.config_mode)
  `RJEC_COVER(IncompleteHeader_C, is_header && !fate_q.complete)
  `RJEC_COVER(DroppedResult_C, is_result && !sending_q)
  `RJEC_COVER(EmptyEvent_C, send_header ##1 send_trailer)

endmodule
