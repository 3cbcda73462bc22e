// Concurrent checks of the weighting unit's pass-beat schedule against its input events, bound into the unit's top.
`include "rjec_assert.svh"

module rjec_puw_front_sva
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     valid_i,
    input logic           [          WordWidth-1:0] data_i,
    input logic                                     last_i,
    input pass_beat_t                               pass_i,
    input logic                                     framer_valid_i,
    input logic                                     framer_last_i,
    input logic           [          WordWidth-1:0] framer_word_i,
    input logic                                     framer_open_i,
    input logic           [      PositionWidth-1:0] framer_age_i,
    input logic           [         CountWidth-1:0] framer_received_i,
    input logic                                     open_beat_i,
    input logic                                     cand_beat_i,
    input logic                                     close_beat_i,
    input logic           [     UsedIndexWidth-1:0] used_index_i,
    input logic           [       EventIdWidth-1:0] event_id_i,
    input logic                                     search_i,
    input logic           [VertexSearchLatency-1:0] search_delay_i,
    input logic           [          WordWidth-1:0] align_i          [BeatLatency],
    input line_entry_t    [          LineDepth-1:0] line_i,
    input vertex_result_t [          LineDepth-1:0] line_vertex_i,
    input logic                                     decision_i,
    input logic           [          MaxPosition:1] match_i,
    input logic                                     complete_i,
    input logic                                     vertex_valid_i,
    input logic           [       EventIdWidth-1:0] decide_id_i,
    input logic                                     event_complete_i,
    input logic           [      PositionWidth-1:0] position_i
);

  // REFERENCE
  logic beat_ok;
  logic position_ok;
  logic word_ok;
  logic vertex_ok;
  logic reload_ok;
  logic load_ok;
  logic framer_ok;
  logic front_ok;
  logic tag_ok;
  logic id_ok;
  logic latest_ok;
  logic prev_ok;
  logic entry_ok;
  logic scan_ok;
  logic [14:0] match_ok;
  logic vertex_line_ok;
  logic decide_ok;
  logic word_line_ok;
  logic [BeatLatency-1:0][WordWidth-1:0] align;

  for (genvar k = 0; k < BeatLatency; k++) begin : g_align
    assign align[k] = align_i[k];
  end

  rjec_puw_front_ref u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_i),
      .data_i           (data_i),
      .last_i           (last_i),
      .pass_i           (pass_i),
      .framer_valid_i   (framer_valid_i),
      .framer_last_i    (framer_last_i),
      .framer_word_i    (framer_word_i),
      .framer_open_i    (framer_open_i),
      .framer_age_i     (framer_age_i),
      .framer_received_i(framer_received_i),
      .open_beat_i      (open_beat_i),
      .cand_beat_i      (cand_beat_i),
      .close_beat_i     (close_beat_i),
      .used_index_i     (used_index_i),
      .event_id_i       (event_id_i),
      .search_i         (search_i),
      .search_delay_i   (search_delay_i),
      .align_i          (align),
      .line_i           (line_i),
      .line_vertex_i    (line_vertex_i),
      .decision_i       (decision_i),
      .match_i          (match_i),
      .complete_i       (complete_i),
      .vertex_valid_i   (vertex_valid_i),
      .decide_id_i      (decide_id_i),
      .event_complete_i (event_complete_i),
      .position_i       (position_i),
      .beat_ok_o        (beat_ok),
      .position_ok_o    (position_ok),
      .word_ok_o        (word_ok),
      .vertex_ok_o      (vertex_ok),
      .reload_ok_o      (reload_ok),
      .load_ok_o        (load_ok),
      .framer_ok_o      (framer_ok),
      .front_ok_o       (front_ok),
      .tag_ok_o         (tag_ok),
      .id_ok_o          (id_ok),
      .latest_ok_o      (latest_ok),
      .prev_ok_o        (prev_ok),
      .entry_ok_o       (entry_ok),
      .scan_ok_o        (scan_ok),
      .match_ok_o       (match_ok),
      .vertex_line_ok_o (vertex_line_ok),
      .decide_ok_o      (decide_ok),
      .word_line_ok_o   (word_line_ok)
  );

  // PROPERTIES
  `RJEC_ASSERT(Beat_A, beat_ok)
  `RJEC_ASSERT(Position_A, position_ok)
  `RJEC_ASSERT(Word_A, word_ok)
  `RJEC_ASSERT(VertexBeforeDecision_A, vertex_ok)
  `RJEC_ASSERT(Reload_A, reload_ok)
  `RJEC_ASSERT(LoadOwnEvent_A, load_ok)
  `RJEC_ASSERT(Framer_L, framer_ok)
  `RJEC_ASSERT(Front_L, front_ok)
  `RJEC_ASSERT(Tag_L, tag_ok)
  `RJEC_ASSERT(Id_L, id_ok)
  `RJEC_ASSERT(Latest_L, latest_ok)
  `RJEC_ASSERT(Prev_L, prev_ok)
  `RJEC_ASSERT(Entry_L, entry_ok)
  `RJEC_ASSERT(Scan_L, scan_ok)
  `RJEC_ASSERT(Match_L, &match_ok)
  `RJEC_ASSERT(VertexLine_L, vertex_line_ok)
  `RJEC_ASSERT(Decide_L, decide_ok)
  `RJEC_ASSERT(WordLine_L, word_line_ok)

endmodule

bind rjec_puw_top rjec_puw_front_sva u_front_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .valid_i          (s_axis_cand_tvalid_i),
    .data_i           (s_axis_cand_tdata_i),
    .last_i           (s_axis_cand_tlast_i),
    .pass_i           (pass),
    .framer_valid_i   (u_front.u_framer.word_valid_q),
    .framer_last_i    (u_front.u_framer.word_last_q),
    .framer_word_i    (u_front.u_framer.word_q),
    .framer_open_i    (u_front.u_framer.state_q),
    .framer_age_i     (u_front.u_framer.age_q),
    .framer_received_i(u_front.u_framer.received_q),
    .open_beat_i      (u_front.open),
    .cand_beat_i      (u_front.cand.valid),
    .close_beat_i     (u_front.close.complete),
    .used_index_i     (u_front.received_q),
    .event_id_i       (u_front.event_id_q),
    .search_i         (search),
    .search_delay_i   (u_vertex.valid_q),
    .align_i          (u_front.u_word_delay.g_stages.stage_q),
    .line_i           (line),
    .line_vertex_i    (line_vertex),
    .decision_i       (u_decide.decision),
    .match_i          (u_decide.match_q),
    .complete_i       (u_decide.complete_q),
    .vertex_valid_i   (u_decide.vertex_valid_q),
    .decide_id_i      (u_decide.event_id_q),
    .event_complete_i (u_decide.event_complete_q),
    .position_i       (u_decide.position_q)
);
