// Concurrent checks of the output writer's words, trailer counts and vertex records, bound into the writer.
`include "rjec_assert.svh"

module rjec_puw_out_sva
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input out_beat_t                         out_i,
    input logic                              m_axis_cand_tvalid_o,
    input logic      [        WordWidth-1:0] m_axis_cand_tdata_o,
    input logic      [          BxWidth-1:0] m_axis_cand_tuser_o,
    input logic                              m_axis_cand_tlast_o,
    input logic                              m_axis_vtx_tvalid_o,
    input logic      [VertexRecordWidth-1:0] m_axis_vtx_tdata_o,
    input logic      [          BxWidth-1:0] m_axis_vtx_tuser_o,
    input logic                              m_axis_vtx_tlast_o,
    input logic      [       CountWidth-1:0] associated_q,
    input logic      [       CountWidth-1:0] dropped_q,
    input logic      [       CountWidth-1:0] neutrals_q,
    input logic      [          BxWidth-1:0] bx_q,
    input logic      [ EventNumberWidth-1:0] event_number_q
);

  // REFERENCE
  logic cand_full;
  logic word_valid_ok;
  logic word_ok;
  logic last_ok;
  logic count_ok;
  logic user_ok;
  logic record_valid_ok;
  logic record_counts_ok;
  logic record_ok;
  logic counts_link;
  logic header_link;
  logic tally_ok;

  rjec_puw_out_ref u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .out_i             (out_i),
      .cand_tvalid_i     (m_axis_cand_tvalid_o),
      .cand_tdata_i      (m_axis_cand_tdata_o),
      .cand_tuser_i      (m_axis_cand_tuser_o),
      .cand_tlast_i      (m_axis_cand_tlast_o),
      .vtx_tvalid_i      (m_axis_vtx_tvalid_o),
      .vtx_tdata_i       (m_axis_vtx_tdata_o),
      .vtx_tuser_i       (m_axis_vtx_tuser_o),
      .vtx_tlast_i       (m_axis_vtx_tlast_o),
      .associated_i      (associated_q),
      .dropped_i         (dropped_q),
      .neutrals_i        (neutrals_q),
      .bx_i              (bx_q),
      .event_number_i    (event_number_q),
      .cand_full_o       (cand_full),
      .word_valid_ok_o   (word_valid_ok),
      .word_ok_o         (word_ok),
      .last_ok_o         (last_ok),
      .count_ok_o        (count_ok),
      .user_ok_o         (user_ok),
      .record_valid_ok_o (record_valid_ok),
      .record_counts_ok_o(record_counts_ok),
      .record_ok_o       (record_ok),
      .counts_link_o     (counts_link),
      .header_link_o     (header_link),
      .tally_ok_o        (tally_ok),
      .trailer_out_o     (),
      .out_associated_o  (),
      .out_dropped_o     (),
      .out_neutrals_o    ()
  );

  // INPUTS
  `RJEC_ASSERT_NEVER(UsedLimit_M, out_i.kind == BEAT_CAND && cand_full)

  // PROPERTIES
  `RJEC_ASSERT(WordValid_A, word_valid_ok)
  `RJEC_ASSERT(Word_A, word_ok)
  `RJEC_ASSERT(Last_A, last_ok)
  `RJEC_ASSERT(TrailerCount_A, count_ok)
  `RJEC_ASSERT(User_A, user_ok)
  `RJEC_ASSERT(RecordValid_A, record_valid_ok)
  `RJEC_ASSERT(RecordCounts_A, record_counts_ok)
  `RJEC_ASSERT(Record_A, record_ok)
  `RJEC_ASSERT(Counts_L, counts_link)
  `RJEC_ASSERT(Header_L, header_link)
  `RJEC_ASSERT(Tally_L, tally_ok)

endmodule

bind rjec_puw_out rjec_puw_out_sva u_out_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .out_i               (out_i),
    .m_axis_cand_tvalid_o(m_axis_cand_tvalid_o),
    .m_axis_cand_tdata_o (m_axis_cand_tdata_o),
    .m_axis_cand_tuser_o (m_axis_cand_tuser_o),
    .m_axis_cand_tlast_o (m_axis_cand_tlast_o),
    .m_axis_vtx_tvalid_o (m_axis_vtx_tvalid_o),
    .m_axis_vtx_tdata_o  (m_axis_vtx_tdata_o),
    .m_axis_vtx_tuser_o  (m_axis_vtx_tuser_o),
    .m_axis_vtx_tlast_o  (m_axis_vtx_tlast_o),
    .associated_q        (associated_q),
    .dropped_q           (dropped_q),
    .neutrals_q          (neutrals_q),
    .bx_q                (bx_q),
    .event_number_q      (event_number_q)
);
