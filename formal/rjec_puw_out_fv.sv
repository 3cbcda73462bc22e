// Formal harness that holds the output writer's words, trailer counts and vertex records to its input beats.
module rjec_puw_out_fv
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input out_beat_t out_i
);

  // UNIT UNDER PROOF
  logic                         cand_tvalid;
  logic [        WordWidth-1:0] cand_tdata;
  logic [          BxWidth-1:0] cand_tuser;
  logic                         cand_tlast;
  logic                         vtx_tvalid;
  logic [VertexRecordWidth-1:0] vtx_tdata;
  logic [          BxWidth-1:0] vtx_tuser;
  logic                         vtx_tlast;

  rjec_puw_out u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .out_i               (out_i),
      .m_axis_cand_tvalid_o(cand_tvalid),
      .m_axis_cand_tdata_o (cand_tdata),
      .m_axis_cand_tuser_o (cand_tuser),
      .m_axis_cand_tlast_o (cand_tlast),
      .m_axis_vtx_tvalid_o (vtx_tvalid),
      .m_axis_vtx_tdata_o  (vtx_tdata),
      .m_axis_vtx_tuser_o  (vtx_tuser),
      .m_axis_vtx_tlast_o  (vtx_tlast)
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

  // REFERENCE
  // The writer's counts and header fields are read by name.
  logic                  cand_full;
  logic                  word_valid_ok;
  logic                  word_ok;
  logic                  last_ok;
  logic                  count_ok;
  logic                  user_ok;
  logic                  record_valid_ok;
  logic                  record_counts_ok;
  logic                  record_ok;
  logic                  counts_link;
  logic                  header_link;
  logic                  tally_ok;
  logic                  trailer_out;
  logic [CountWidth-1:0] out_associated;
  logic [CountWidth-1:0] out_dropped;
  logic [CountWidth-1:0] out_neutrals;

  rjec_puw_out_ref u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .out_i             (out_i),
      .cand_tvalid_i     (cand_tvalid),
      .cand_tdata_i      (cand_tdata),
      .cand_tuser_i      (cand_tuser),
      .cand_tlast_i      (cand_tlast),
      .vtx_tvalid_i      (vtx_tvalid),
      .vtx_tdata_i       (vtx_tdata),
      .vtx_tuser_i       (vtx_tuser),
      .vtx_tlast_i       (vtx_tlast),
      .associated_i      (u_out.associated_q),
      .dropped_i         (u_out.dropped_q),
      .neutrals_i        (u_out.neutrals_q),
      .bx_i              (u_out.bx_q),
      .event_number_i    (u_out.event_number_q),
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
      .trailer_out_o     (trailer_out),
      .out_associated_o  (out_associated),
      .out_dropped_o     (out_dropped),
      .out_neutrals_o    (out_neutrals)
  );

  // An event has at most 64 used candidates, each one candidate beat. The
  // order of the beats is free.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      UsedLimit_M : assume (!(out_i.kind == BEAT_CAND && cand_full));
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      WordValid_A : assert (word_valid_ok);
      Word_A : assert (word_ok);
      Last_A : assert (last_ok);
      TrailerCount_A : assert (count_ok);
      User_A : assert (user_ok);
      RecordValid_A : assert (record_valid_ok);
      RecordCounts_A : assert (record_counts_ok);
      Record_A : assert (record_ok);
      Counts_L : assert (counts_link);
      Header_L : assert (header_link);
      Tally_L : assert (tally_ok);
    end
  end

  // COVERS
  logic trailer_prev_q;
  logic header_prev_q;

  always_ff @(posedge clk_i) begin
    trailer_prev_q <= cand_tvalid && cand_tlast;
    header_prev_q  <= cand_tvalid && cand_tdata[63:62] == 2'b10;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      AllCounts_C :
      cover (trailer_out && out_associated >= 7'd2 && out_dropped != '0 && out_neutrals != '0);
      EmptyEvent_C : cover (trailer_out && header_prev_q);
      BackToBack_C : cover (trailer_prev_q && cand_tvalid && cand_tdata[63:62] == 2'b10);
      LongEvent_C : cover (trailer_out && cand_tdata[38:32] == 7'd8);
      NoVertex_C : cover (trailer_out && vtx_tdata[3] && vtx_tdata[1:0] == 2'b11);
    end
  end
`endif

endmodule
