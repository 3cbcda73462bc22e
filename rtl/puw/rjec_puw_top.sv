// Pile-up weighting unit: front and delay line, vertex search, decision, pass, output writer, registers.
`include "rjec_assert.svh"

module rjec_puw_top
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 s_axis_cand_tvalid_i,
    input logic [WordWidth-1:0] s_axis_cand_tdata_i,
    input logic                 s_axis_cand_tlast_i,

    output logic                 m_axis_cand_tvalid_o,
    output logic [WordWidth-1:0] m_axis_cand_tdata_o,
    output logic [  BxWidth-1:0] m_axis_cand_tuser_o,
    output logic                 m_axis_cand_tlast_o,

    output logic                         m_axis_vtx_tvalid_o,
    output logic [VertexRecordWidth-1:0] m_axis_vtx_tdata_o,
    output logic [          BxWidth-1:0] m_axis_vtx_tuser_o,
    output logic                         m_axis_vtx_tlast_o,

    input  logic                   apb_psel_i,
    input  logic                   apb_penable_i,
    input  logic                   apb_pwrite_i,
    input  logic [  AddrWidth-1:0] apb_paddr_i,
    input  logic [  DataWidth-1:0] apb_pwdata_i,
    input  logic [DataWidth/8-1:0] apb_pstrb_i,
    input  logic [            2:0] apb_pprot_i,
    output logic [  DataWidth-1:0] apb_prdata_o,
    output logic                   apb_pready_o,
    output logic                   apb_pslverr_o
);

  // REGISTERS
  weight_config_t live_config;
  framer_faults_t faults;

  rjec_puw_regs u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (apb_psel_i),
      .penable_i(apb_penable_i),
      .pwrite_i (apb_pwrite_i),
      .paddr_i  (apb_paddr_i),
      .pwdata_i (apb_pwdata_i),
      .pstrb_i  (apb_pstrb_i),
      .pprot_i  (apb_pprot_i),
      .prdata_o (apb_prdata_o),
      .pready_o (apb_pready_o),
      .pslverr_o(apb_pslverr_o),
      .faults_i (faults),
      .config_o (live_config)
  );

  // FRONT
  hist_beat_t hist;
  logic clear;
  logic search;
  vertex_result_t vertex;
  line_entry_t [LineDepth-1:0] line;
  vertex_result_t [LineDepth-1:0] line_vertex;

  rjec_puw_front u_front (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (s_axis_cand_tvalid_i),
      .data_i       (s_axis_cand_tdata_i),
      .last_i       (s_axis_cand_tlast_i),
      .faults_o     (faults),
      .hist_o       (hist),
      .clear_o      (clear),
      .search_o     (search),
      .vertex_i     (vertex),
      .line_o       (line),
      .line_vertex_o(line_vertex)
  );

  // VERTEX SEARCH
  rjec_puw_vertex u_vertex (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .hist_i  (hist),
      .clear_i (clear),
      .search_i(search),
      .vertex_o(vertex)
  );

  // DECISION
  pass_beat_t pass;
  lane_t [NumLanes-1:0] lanes;
  weight_config_t event_config;

  rjec_puw_decide u_decide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_i       (line),
      .line_vertex_i(line_vertex),
      .config_i     (live_config),
      .pass_o       (pass),
      .lanes_o      (lanes),
      .config_o     (event_config)
  );

  // PASS
  out_beat_t out;

  rjec_puw_pass u_pass (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pass_i  (pass),
      .lanes_i (lanes),
      .config_i(event_config),
      .out_o   (out)
  );

  // OUTPUT WRITER
  rjec_puw_out u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .out_i               (out),
      .m_axis_cand_tvalid_o(m_axis_cand_tvalid_o),
      .m_axis_cand_tdata_o (m_axis_cand_tdata_o),
      .m_axis_cand_tuser_o (m_axis_cand_tuser_o),
      .m_axis_cand_tlast_o (m_axis_cand_tlast_o),
      .m_axis_vtx_tvalid_o (m_axis_vtx_tvalid_o),
      .m_axis_vtx_tdata_o  (m_axis_vtx_tdata_o),
      .m_axis_vtx_tuser_o  (m_axis_vtx_tuser_o),
      .m_axis_vtx_tlast_o  (m_axis_vtx_tlast_o)
  );

  // ASSERTIONS
  // The output sampled at edge e is the word transferred at edge e - L. A
  // header leaves unchanged, and a candidate keeps every field but its
  // weight and pt.
  localparam logic [WordWidth-1:0] CandFixedBits = ~(WordWidth'({WeightWidth{1'b1}}) << 50
      | WordWidth'({PtWidth{1'b1}}));

  word_kind_e out_kind;

  assign out_kind = word_kind_e'(m_axis_cand_tdata_o[WordWidth-1-:2]);

  `RJEC_ASSERT_KNOWN(CandValidKnown_A, m_axis_cand_tvalid_o)
  `RJEC_ASSERT_KNOWN(VertexValidKnown_A, m_axis_vtx_tvalid_o)

`ifndef SYNTHESIS
  // Input words L edges back, for the latency checks only
  logic sent_valid;
  logic [WordWidth-1:0] sent_word;
  word_kind_e sent_kind;

  rjec_delay #(
      .Width(1),
      .Depth(OutputLatency),
      .Reset(1'b1)
  ) u_sent_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(s_axis_cand_tvalid_i),
      .data_o(sent_valid)
  );

  rjec_delay #(
      .Width(WordWidth),
      .Depth(OutputLatency)
  ) u_sent_word (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(s_axis_cand_tdata_i),
      .data_o(sent_word)
  );

  logic [WordWidth-1:0] out_fixed;
  logic [WordWidth-1:0] sent_fixed;

  assign sent_kind  = word_kind_e'(sent_word[WordWidth-1-:2]);
  assign out_fixed  = m_axis_cand_tdata_o & CandFixedBits;
  assign sent_fixed = sent_word & CandFixedBits;

  `RJEC_ASSERT(ForwardedAtLatency_A, m_axis_cand_tvalid_o |-> sent_valid && out_kind == sent_kind)
  `RJEC_ASSERT(HeaderUnchanged_A,
               m_axis_cand_tvalid_o && out_kind == KIND_HEADER |-> m_axis_cand_tdata_o == sent_word)
  `RJEC_ASSERT(CandFieldsKept_A,
               m_axis_cand_tvalid_o && out_kind == KIND_CAND |-> out_fixed == sent_fixed)
`endif

endmodule
