// Formal harness that holds the pass beats of the weighting unit's front and decision to the events of its input words.
module rjec_puw_front_fv
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           valid_i,
    input logic           [WordWidth-1:0] data_i,
    input logic                           last_i,
    input vertex_t                        vertex_i,  // result of the search that is due
    input weight_config_t                 config_i
);

  // UNITS UNDER PROOF
  framer_faults_t                           faults;
  hist_beat_t                               hist;
  logic                                     clear;
  logic                                     search;
  vertex_result_t                           vertex;
  line_entry_t    [          LineDepth-1:0] line;
  vertex_result_t [          LineDepth-1:0] line_vertex;
  pass_beat_t                               pass;
  lane_t          [           NumLanes-1:0] lanes;
  weight_config_t                           event_config;
  logic           [VertexSearchLatency-1:0] search_q;

  rjec_puw_front u_front (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .data_i       (data_i),
      .last_i       (last_i),
      .faults_o     (faults),
      .hist_o       (hist),
      .clear_o      (clear),
      .search_o     (search),
      .vertex_i     (vertex),
      .line_o       (line),
      .line_vertex_o(line_vertex)
  );

  // VERTEX SEARCH
  // The search is replaced by its proved timing: a result leaves exactly
  // VertexSearchLatency edges after each search beat. The result itself is
  // free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= '0;
    end else begin
      search_q <= {search_q[VertexSearchLatency-2:0], search};
    end
  end

  assign vertex = '{valid: search_q[VertexSearchLatency-1], vertex: vertex_i};

  rjec_puw_decide u_decide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_i       (line),
      .line_vertex_i(line_vertex),
      .config_i     (config_i),
      .pass_o       (pass),
      .lanes_o      (lanes),
      .config_o     (event_config)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // REFERENCE
  // The framer's, the front's and the decision's state is read by name.
  logic                                  beat_ok;
  logic                                  position_ok;
  logic                                  word_ok;
  logic                                  vertex_ok;
  logic                                  reload_ok;
  logic                                  load_ok;
  logic                                  framer_ok;
  logic                                  front_ok;
  logic                                  tag_ok;
  logic                                  id_ok;
  logic                                  latest_ok;
  logic                                  prev_ok;
  logic                                  entry_ok;
  logic                                  scan_ok;
  logic [           14:0]                match_ok;
  logic                                  vertex_line_ok;
  logic                                  decide_ok;
  logic                                  word_line_ok;
  logic [BeatLatency-1:0][WordWidth-1:0] align;

  for (genvar k = 0; k < BeatLatency; k++) begin : g_align
    assign align[k] = u_front.u_word_delay.g_stages.stage_q[k];
  end

  rjec_puw_front_ref u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_i),
      .data_i           (data_i),
      .last_i           (last_i),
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
      .search_delay_i   (search_q),
      .align_i          (align),
      .line_i           (line),
      .line_vertex_i    (line_vertex),
      .decision_i       (u_decide.decision),
      .match_i          (u_decide.match_q),
      .complete_i       (u_decide.complete_q),
      .vertex_valid_i   (u_decide.vertex_valid_q),
      .decide_id_i      (u_decide.event_id_q),
      .event_complete_i (u_decide.event_complete_q),
      .position_i       (u_decide.position_q),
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
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Beat_A : assert (beat_ok);
      Position_A : assert (position_ok);
      Word_A : assert (word_ok);
      VertexBeforeDecision_A : assert (vertex_ok);
      Reload_A : assert (reload_ok);
      LoadOwnEvent_A : assert (load_ok);
      Framer_L : assert (framer_ok);
      Front_L : assert (front_ok);
      Tag_L : assert (tag_ok);
      Id_L : assert (id_ok);
      Latest_L : assert (latest_ok);
      Prev_L : assert (prev_ok);
      Entry_L : assert (entry_ok);
      Scan_L : assert (scan_ok);
      Match0_L : assert (match_ok[0]);
      Match1_L : assert (match_ok[1]);
      Match2_L : assert (match_ok[2]);
      Match3_L : assert (match_ok[3]);
      Match4_L : assert (match_ok[4]);
      Match5_L : assert (match_ok[5]);
      Match6_L : assert (match_ok[6]);
      Match7_L : assert (match_ok[7]);
      Match8_L : assert (match_ok[8]);
      Match9_L : assert (match_ok[9]);
      Match10_L : assert (match_ok[10]);
      Match11_L : assert (match_ok[11]);
      Match12_L : assert (match_ok[12]);
      Match13_L : assert (match_ok[13]);
      Match14_L : assert (match_ok[14]);
      VertexLine_L : assert (vertex_line_ok);
      Decide_L : assert (decide_ok);
      WordLine_L : assert (word_line_ok);
    end
  end

  // COVERS
  // The covers read the unit alone, so the reference drops out of the cover
  // task.
  logic trailer_prev_q;
  logic cand_prev_q;

  always_ff @(posedge clk_i) begin
    trailer_prev_q <= pass.kind == BEAT_TRAILER;
    cand_prev_q    <= pass.kind == BEAT_CAND;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Trailer_C : cover (pass.kind == BEAT_TRAILER);
      BackToBack_C : cover (trailer_prev_q && pass.kind == BEAT_HEADER);
      LoadAfterCand_C : cover (cand_prev_q && u_decide.decision);
      Incomplete_C : cover (u_decide.decision && !u_decide.complete_q);
      LastPosition_C : cover (line[EndStage-1].tag.opens && u_decide.match_q[MaxPosition]);
      OverLength_C :
      cover (u_decide.decision && u_decide.complete_q && u_decide.fate_q.over_length);
    end
  end
`endif

endmodule
