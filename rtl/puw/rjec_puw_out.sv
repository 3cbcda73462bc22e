// Output writer: forwards headers and kept candidates, rewrites the trailer and sends the vertex record.
`include "rjec_assert.svh"

module rjec_puw_out
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  out_beat_t                         out_i,
    output logic                              m_axis_cand_tvalid_o,
    output logic      [        WordWidth-1:0] m_axis_cand_tdata_o,
    output logic      [          BxWidth-1:0] m_axis_cand_tuser_o,
    output logic                              m_axis_cand_tlast_o,
    output logic                              m_axis_vtx_tvalid_o,
    output logic      [VertexRecordWidth-1:0] m_axis_vtx_tdata_o,
    output logic      [          BxWidth-1:0] m_axis_vtx_tuser_o,
    output logic                              m_axis_vtx_tlast_o
);

  // INPUT REGISTER
  beat_kind_e kind_q;
  logic keep_q;
  logic charged_q;
  event_fate_t fate_q;
  logic [WordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= BEAT_NONE;
    end else begin
      kind_q <= out_i.kind;
    end
  end

  always_ff @(posedge clk_i) begin
    keep_q    <= out_i.keep;
    charged_q <= out_i.charged;
    fate_q    <= out_i.fate;
    word_q    <= out_i.word;
  end

  logic is_header;
  logic is_cand;
  logic is_trailer;
  logic kept;
  word_kind_e word_kind;
  // Only the BX id and the event number are read from the header.
  // verilator lint_off UNUSEDSIGNAL
  header_word_t header_word;
  // verilator lint_on UNUSEDSIGNAL

  assign is_header   = kind_q == BEAT_HEADER;
  assign is_cand     = kind_q == BEAT_CAND;
  assign is_trailer  = kind_q == BEAT_TRAILER;
  assign kept        = is_cand && keep_q;
  assign word_kind   = word_kind_e'(word_q[WordWidth-1-:2]);
  assign header_word = header_word_t'(word_q);

  // EVENT STATE
  logic [BxWidth-1:0] bx_q;
  logic [EventNumberWidth-1:0] event_number_q;
  logic [CountWidth-1:0] associated_q;
  logic [CountWidth-1:0] dropped_q;
  logic [CountWidth-1:0] neutrals_q;

  always_ff @(posedge clk_i) begin
    if (is_header) begin
      bx_q           <= header_word.bx;
      event_number_q <= header_word.event_number;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      associated_q <= '0;
      dropped_q    <= '0;
      neutrals_q   <= '0;
    end else if (is_header) begin
      associated_q <= '0;
      dropped_q    <= '0;
      neutrals_q   <= '0;
    end else if (is_cand) begin
      if (keep_q && charged_q) begin
        associated_q <= associated_q + 1'b1;
      end
      if (!keep_q && charged_q) begin
        dropped_q <= dropped_q + 1'b1;
      end
      if (keep_q && !charged_q) begin
        neutrals_q <= neutrals_q + 1'b1;
      end
    end
  end

  // CRC
  // The CRC register takes each word from the input register, one edge ahead
  // of the word stage, so a candidate right before the trailer is in the CRC
  // by the time the trailer is built.
  logic [CrcWidth-1:0] crc;

  rjec_crc64 u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (is_header || kept),
      .restart_i(is_header),
      .data_i   (word_q),
      .crc_o    (crc)
  );

  // TRAILER AND RECORD
  logic faulty;
  trailer_word_t trailer_word;
  vertex_record_t record;

  assign faulty = fate_q.length || fate_q.crc;

  always_comb begin
    trailer_word        = '0;
    trailer_word.kind   = KIND_TRAILER;
    trailer_word.count  = associated_q + neutrals_q;
    trailer_word.crc    = ~crc ^ {CrcWidth{faulty}};

    record              = '0;
    record.bx           = bx_q;
    record.event_number = event_number_q;
    record.z            = fate_q.vertex.z;
    record.bin          = fate_q.vertex.bin;
    record.window_sum   = fate_q.vertex.window_sum;
    record.associated   = associated_q;
    record.dropped      = dropped_q;
    record.neutrals     = neutrals_q;
    record.no_vertex    = !fate_q.vertex.found;
    record.over_length  = fate_q.over_length;
    record.length       = fate_q.length;
    record.crc          = fate_q.crc;
  end

  // WORD STAGE
  logic send_valid_q;
  logic send_last_q;
  logic [WordWidth-1:0] send_word_q;
  logic [BxWidth-1:0] send_bx_q;
  vertex_record_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_last_q  <= 1'b0;
    end else begin
      send_valid_q <= is_header || kept || is_trailer;
      send_last_q  <= is_trailer;
    end
  end

  always_ff @(posedge clk_i) begin
    send_word_q <= is_trailer ? WordWidth'(trailer_word) : word_q;
    send_bx_q <= is_header ? header_word.bx : bx_q;
    record_q <= record;
  end

  // OUTPUT REGISTERS
  logic cand_tvalid_q;
  logic cand_tlast_q;
  logic [WordWidth-1:0] cand_tdata_q;
  logic [BxWidth-1:0] tuser_q;
  logic vtx_tvalid_q;
  vertex_record_t vtx_tdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_tvalid_q <= 1'b0;
      cand_tlast_q  <= 1'b0;
      vtx_tvalid_q  <= 1'b0;
    end else begin
      cand_tvalid_q <= send_valid_q;
      cand_tlast_q  <= send_last_q;
      vtx_tvalid_q  <= send_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_tdata_q <= send_word_q;
    tuser_q      <= send_bx_q;
    vtx_tdata_q  <= record_q;
  end

  assign m_axis_cand_tvalid_o = cand_tvalid_q;
  assign m_axis_cand_tdata_o  = cand_tdata_q;
  assign m_axis_cand_tuser_o  = tuser_q;
  assign m_axis_cand_tlast_o  = cand_tlast_q;
  assign m_axis_vtx_tvalid_o  = vtx_tvalid_q;
  assign m_axis_vtx_tdata_o   = VertexRecordWidth'(vtx_tdata_q);
  assign m_axis_vtx_tuser_o   = tuser_q;
  assign m_axis_vtx_tlast_o   = vtx_tvalid_q;

  // ASSERTIONS
  // The checks read only some fields of the output words.
  // verilator lint_off UNUSEDSIGNAL
  word_kind_e out_kind;
  cand_word_t out_cand;
  trailer_word_t out_trailer;
  vertex_record_t out_record;
  // verilator lint_on UNUSEDSIGNAL

  assign out_kind    = word_kind_e'(m_axis_cand_tdata_o[WordWidth-1-:2]);
  assign out_cand    = cand_word_t'(m_axis_cand_tdata_o);
  assign out_trailer = trailer_word_t'(m_axis_cand_tdata_o);
  assign out_record  = vertex_record_t'(m_axis_vtx_tdata_o);

  `RJEC_ASSERT_KNOWN(BeatKindKnown_A, kind_q)
  `RJEC_ASSERT_KNOWN(OutputValidKnown_A, {m_axis_cand_tvalid_o, m_axis_vtx_tvalid_o})
  `RJEC_ASSERT(HeaderKind_A, is_header |-> word_kind == KIND_HEADER)
  `RJEC_ASSERT(TrailerKind_A, is_trailer |-> word_kind == KIND_TRAILER)
  `RJEC_ASSERT(KeptCandKind_A, kept |-> word_kind == KIND_CAND)
  `RJEC_ASSERT(LastOnTrailer_A,
               m_axis_cand_tlast_o |-> m_axis_cand_tvalid_o && out_kind == KIND_TRAILER)
  `RJEC_ASSERT(TrailerHasLast_A,
               m_axis_cand_tvalid_o && out_kind == KIND_TRAILER |-> m_axis_cand_tlast_o)
  `RJEC_ASSERT(RecordWithTrailer_A, m_axis_vtx_tvalid_o == m_axis_cand_tlast_o)
  `RJEC_ASSERT(WeightInRange_A,
               m_axis_cand_tvalid_o && out_kind == KIND_CAND |-> out_cand.weight <= WeightOne)
  `RJEC_ASSERT(
      RecordCountsMatch_A,
      m_axis_vtx_tvalid_o |-> out_record.associated + out_record.neutrals == out_trailer.count)
  `RJEC_ASSERT(
      NoVertexRecord_A,
      m_axis_vtx_tvalid_o && out_record.no_vertex |-> out_record.z == '0 && out_record.bin == '0 && out_record.window_sum == '0)

`ifndef SYNTHESIS
  // Candidate words sent since the last header, for the count check only.
  logic [CountWidth:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (m_axis_cand_tvalid_o && out_kind == KIND_HEADER) begin
      sent_q <= '0;
    end else if (m_axis_cand_tvalid_o && out_kind == KIND_CAND) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  `RJEC_ASSERT(CountMatchesWords_A,
               m_axis_cand_tlast_o |-> (CountWidth + 1)'(out_trailer.count) == sent_q)
  `RJEC_ASSERT(KeptLimit_A, sent_q <= (CountWidth + 1)'(MaxCands))
`endif

  `RJEC_COVER(CandBeforeTrailer_C, kept ##1 is_trailer)
  `RJEC_COVER(FaultyTrailer_C, is_trailer && faulty)
  `RJEC_COVER(EmptyEvent_C, is_header ##1 is_trailer)

endmodule
