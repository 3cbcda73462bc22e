// Jet record writer: header, found jets in seed order and a trailer with its own CRC.
`include "rjec_assert.svh"

module rjec_cone_jet_out
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              entry_valid_i,
    // The header time, the received count and the flags are not sent here.
    // verilator lint_off UNUSEDSIGNAL
    input  event_context_t                    next_info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [   AreaWidth-1:0] jet_area_i,
    input  jet_result_t    [     MaxJets-1:0] jets_i,
    input  logic           [NumJetsWidth-1:0] num_jets_i,
    output logic                              last_o,
    output logic                              tvalid_o,
    output logic           [   WordWidth-1:0] tdata_o,
    output logic           [     BxWidth-1:0] tuser_o,
    output logic                              tlast_o
);

  // SEQUENCE
  // The header, the jet count, the area and the next jet are taken into
  // registers, so that the CRC of every word starts from flops and not from
  // the queue's head select.
  logic active_q;
  logic [NumJetsWidth-1:0] sent_q;
  logic [NumJetsWidth-1:0] num_jets_q;
  logic [JetIndexWidth-1:0] fetch_q;
  logic more_jets;
  logic send_jet;

  assign more_jets = sent_q < num_jets_q;
  assign send_jet  = active_q && more_jets;
  assign last_o    = active_q && !more_jets;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      sent_q     <= '0;
      num_jets_q <= '0;
      fetch_q    <= '0;
    end else if (start_i) begin
      active_q   <= 1'b1;
      sent_q     <= '0;
      num_jets_q <= num_jets_i;
      fetch_q    <= JetIndexWidth'(1);
    end else if (send_jet) begin
      sent_q  <= sent_q + 1'b1;
      fetch_q <= fetch_q + 1'b1;
    end else if (last_o) begin
      active_q <= 1'b0;
    end
  end

  // The jet after the last one is fetched as well and never sent.
  jet_result_t jet_q;
  logic [AreaWidth-1:0] area_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      jet_q  <= jets_i[0];
      area_q <= jet_area_i;
    end else if (send_jet) begin
      jet_q <= jets_i[fetch_q];
    end
  end

  // The queue gives the next record's context in the cycle before its start
  // and zero otherwise, so the header register is loaded at every edge.
  header_word_t header_d;
  header_word_t header_q;

  always_comb begin
    header_d              = '0;
    header_d.kind         = KIND_HEADER;
    header_d.bx           = next_info_i.bx;
    header_d.event_number = next_info_i.event_number;
    header_d.rho          = next_info_i.rho;
    header_d.vertices     = next_info_i.vertices;
  end

  always_ff @(posedge clk_i) begin
    header_q <= header_d;
  end

  // WORDS
  jet_word_t jet_word;
  trailer_word_t trailer_word;
  logic [CrcWidth-1:0] crc;
  logic [WordWidth-1:0] crc_word;

  always_comb begin
    jet_word                   = '0;
    jet_word.kind              = KIND_CAND;
    jet_word.quality.saturated = jet_q.saturated;
    jet_word.quality.members   = jet_q.members;
    jet_word.area              = area_q;
    jet_word.phi               = jet_q.phi;
    jet_word.eta               = jet_q.eta;
    jet_word.pt                = jet_q.pt;

    trailer_word               = '0;
    trailer_word.kind          = KIND_TRAILER;
    trailer_word.count         = CountWidth'(num_jets_q);
    trailer_word.crc           = ~crc;
  end

  // The CRC register takes every word as it is loaded into the output
  // register, so it covers the header and the jets when the trailer is built.
  assign crc_word = start_i ? WordWidth'(header_q) : WordWidth'(jet_word);

  rjec_crc64 u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (start_i || send_jet),
      .restart_i(start_i),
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
      tvalid_q <= start_i || active_q;
      tlast_q  <= last_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || send_jet) begin
      tdata_q <= crc_word;
    end else if (last_o) begin
      tdata_q <= WordWidth'(trailer_word);
    end
    if (start_i) begin
      tuser_q <= header_q.bx;
    end
  end

  assign tvalid_o = tvalid_q;
  assign tlast_o  = tlast_q;
  assign tdata_o  = tdata_q;
  assign tuser_o  = tuser_q;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ValidKnown_A, tvalid_o)
  `RJEC_ASSERT_NEVER(StartWhileActive_A, start_i && active_q)
  `RJEC_ASSERT(StartOnEntry_A, start_i |-> entry_valid_i)
  `RJEC_ASSERT(JetCountInRange_A, start_i |-> num_jets_i <= NumJetsWidth'(MaxJets))
  `RJEC_ASSERT(EntryHeldWhileActive_A, active_q |-> entry_valid_i)
  `RJEC_ASSERT(JetCountHeld_A, active_q |-> num_jets_q == num_jets_i)
  `RJEC_ASSERT(SentJetFound_A, send_jet |-> jet_q.found)
  `RJEC_ASSERT(LastOnce_A, last_o |=> !last_o)
  `RJEC_ASSERT(RecordLength_A, start_i |-> ##[1:MaxJets+1] last_o)
  `RJEC_COVER(EmptyRecord_C, start_i ##1 last_o)
  `RJEC_COVER(FullRecord_C, last_o && num_jets_q == NumJetsWidth'(MaxJets))
  `RJEC_COVER(BackToBack_C, last_o ##1 start_i)

endmodule
