// Jet record writer: header, found jets in seed order and a trailer with its own CRC.
`include "rjec_assert.svh"

module rjec_cone_jet_out
  import rjec_cone_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic           [   TimeWidth-1:0] cycle_i,
    input  logic                              entry_valid_i,
    // The received count and the flags go out on the tau record only.
    // verilator lint_off UNUSEDSIGNAL
    input  event_context_t                    info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [   AreaWidth-1:0] jet_area_i,
    input  jet_result_t    [     MaxJets-1:0] jets_i,
    input  logic           [NumJetsWidth-1:0] num_jets_i,
    output logic                              start_o,
    output logic                              last_o,
    output logic                              tvalid_o,
    output logic           [   WordWidth-1:0] tdata_o,
    output logic           [     BxWidth-1:0] tuser_o,
    output logic                              tlast_o
);

  // The first word is loaded at edge t_h + 149, so the compare is made in
  // the cycle after edge t_h + 148.
  localparam logic [TimeWidth-1:0] StartAge = TimeWidth'(JetRecordLatency - 2);

  // SEQUENCE
  logic active_q;
  logic [NumJetsWidth-1:0] index_q;
  logic more_jets;
  logic send_jet;

  assign start_o   = entry_valid_i && cycle_i - info_i.header_time == StartAge;
  assign more_jets = index_q < num_jets_i;
  assign send_jet  = active_q && more_jets;
  assign last_o    = active_q && !more_jets;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (start_o) begin
      active_q <= 1'b1;
      index_q  <= '0;
    end else if (send_jet) begin
      index_q <= index_q + 1'b1;
    end else if (last_o) begin
      active_q <= 1'b0;
    end
  end

  // WORDS
  header_word_t header_word;
  jet_word_t jet_word;
  jet_result_t jet;
  trailer_word_t trailer_word;
  logic [CrcWidth-1:0] crc;
  logic [WordWidth-1:0] crc_word;

  assign jet = jets_i[index_q[JetIndexWidth-1:0]];

  always_comb begin
    header_word                = '0;
    header_word.kind           = KIND_HEADER;
    header_word.bx             = info_i.bx;
    header_word.event_number   = info_i.event_number;
    header_word.rho            = info_i.rho;
    header_word.vertices       = info_i.vertices;

    jet_word                   = '0;
    jet_word.kind              = KIND_CAND;
    jet_word.quality.saturated = jet.saturated;
    jet_word.quality.members   = jet.members;
    jet_word.area              = jet_area_i;
    jet_word.phi               = jet.phi;
    jet_word.eta               = jet.eta;
    jet_word.pt                = jet.pt;

    trailer_word               = '0;
    trailer_word.kind          = KIND_TRAILER;
    trailer_word.count         = CountWidth'(num_jets_i);
    trailer_word.crc           = ~crc;
  end

  // The CRC register takes every word as it is loaded into the output
  // register, so it covers the header and the jets when the trailer is built.
  assign crc_word = start_o ? WordWidth'(header_word) : WordWidth'(jet_word);

  rjec_crc64 u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (start_o || send_jet),
      .restart_i(start_o),
      .data_i   (crc_word),
      .crc_o    (crc)
  );

  // OUTPUT REGISTER
  logic tvalid_q;
  logic tlast_q;
  logic [WordWidth-1:0] tdata_q;
  logic [BxWidth-1:0] tuser_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
    end else begin
      tvalid_q <= start_o || active_q;
      tlast_q  <= last_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_o || send_jet) begin
      tdata_q <= crc_word;
    end else if (last_o) begin
      tdata_q <= WordWidth'(trailer_word);
    end
    if (start_o) begin
      tuser_q <= info_i.bx;
    end
  end

  assign tvalid_o = tvalid_q;
  assign tlast_o  = tlast_q;
  assign tdata_o  = tdata_q;
  assign tuser_o  = tuser_q;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ValidKnown_A, tvalid_o)
  `RJEC_ASSERT_NEVER(StartWhileActive_A, start_o && active_q)
  `RJEC_ASSERT(JetCountInRange_A, num_jets_i <= NumJetsWidth'(MaxJets))
  `RJEC_ASSERT(EntryHeldWhileActive_A, active_q |-> entry_valid_i)
  `RJEC_ASSERT(SentJetFound_A, send_jet |-> jet.found)
  `RJEC_ASSERT(LastOnce_A, last_o |=> !last_o)
  `RJEC_ASSERT(LastEndsRecord_A, tvalid_o && tlast_o |=> !tvalid_o || !tlast_o)
  `RJEC_ASSERT(RecordLength_A, start_o |-> ##[1:MaxJets+1] last_o)
  `RJEC_COVER(EmptyRecord_C, start_o ##1 last_o)
  `RJEC_COVER(FullRecord_C, last_o && num_jets_i == NumJetsWidth'(MaxJets))
  `RJEC_COVER(BackToBack_C, last_o ##1 start_o)

endmodule
