// Top of the jet tagger.
`include "rjec_assert.svh"

module rjec_tag_top
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 s_axis_jet_tvalid_i,
    input logic [WordWidth-1:0] s_axis_jet_tdata_i,
    input logic                 s_axis_jet_tlast_i,

    output logic                 m_axis_tag_tvalid_o,
    output logic [WordWidth-1:0] m_axis_tag_tdata_o,
    output logic [  BxWidth-1:0] m_axis_tag_tuser_o,
    output logic                 m_axis_tag_tlast_o,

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
  tag_faults_t                           faults;
  logic                                  front_busy;
  logic                                  forest_busy;
  logic                                  mode;
  logic                                  config_active;
  logic signed    [       BiasWidth-1:0] bias;
  working_point_t [NumWorkingPoints-1:0] working_points;
  table_write_t                          table_write;
  table_addr_t                           table_read_addr;
  logic           [  TableDataWidth-1:0] table_read_data;

  rjec_tag_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (apb_psel_i),
      .penable_i        (apb_penable_i),
      .pwrite_i         (apb_pwrite_i),
      .paddr_i          (apb_paddr_i),
      .pwdata_i         (apb_pwdata_i),
      .pstrb_i          (apb_pstrb_i),
      .pprot_i          (apb_pprot_i),
      .prdata_o         (apb_prdata_o),
      .pready_o         (apb_pready_o),
      .pslverr_o        (apb_pslverr_o),
      .faults_i         (faults),
      .run_busy_i       (front_busy || forest_busy),
      .mode_o           (mode),
      .config_active_o  (config_active),
      .bias_o           (bias),
      .working_points_o (working_points),
      .table_write_o    (table_write),
      .table_read_addr_o(table_read_addr),
      .table_read_data_i(table_read_data)
  );

  // FRONT
  jet_t        jet;
  line_addr_t  line_addr;
  line_entry_t entry;
  fate_write_t fate;

  rjec_tag_front u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s_axis_jet_tvalid_i),
      .data_i     (s_axis_jet_tdata_i),
      .last_i     (s_axis_jet_tlast_i),
      .mode_i     (mode),
      .line_addr_i(line_addr),
      .faults_o   (faults),
      .jet_o      (jet),
      .entry_o    (entry),
      .fate_o     (fate),
      .busy_o     (front_busy)
  );

  // FOREST
  result_t result;

  rjec_tag_forest u_forest (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .jet_i            (jet),
      .bias_i           (bias),
      .working_points_i (working_points),
      .table_write_i    (table_write),
      .table_read_addr_i(table_read_addr),
      .table_read_data_o(table_read_data),
      .result_o         (result),
      .busy_o           (forest_busy)
  );

  // RELEASE LINE
  line_read_t line_read;

  rjec_tag_release u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .entry_i    (entry),
      .result_i   (result),
      .fate_i     (fate),
      .line_addr_o(line_addr),
      .read_o     (line_read)
  );

  // OUTPUT WRITER
  rjec_tag_out u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .entry_i            (line_read),
      .m_axis_tag_tvalid_o(m_axis_tag_tvalid_o),
      .m_axis_tag_tdata_o (m_axis_tag_tdata_o),
      .m_axis_tag_tuser_o (m_axis_tag_tuser_o),
      .m_axis_tag_tlast_o (m_axis_tag_tlast_o)
  );

  // ASSERTIONS
  localparam int unsigned LineReadStages = 1;  // the line's read register
  localparam int unsigned WriterStages = 3;  // input, word and output registers

  if (WriterLatency != LineReadStages + WriterStages) begin : g_latency_check
    $error("release line and writer do not match WriterLatency");
  end

  `RJEC_ASSERT_KNOWN(OutputValidKnown_A, m_axis_tag_tvalid_o)
  `RJEC_ASSERT_KNOWN(BusyKnown_A, {front_busy, forest_busy})
  `RJEC_ASSERT_NEVER(TableWriteWhileBusy_A, table_write.valid && (forest_busy || front_busy))
  `RJEC_ASSERT_NEVER(ConfigWhileBusy_A, config_active && (forest_busy || front_busy))

`ifndef SYNTHESIS
  // Input words L edges back, for the latency checks only
  logic sent_valid;
  logic sent_last;
  logic [WordWidth-1:0] sent_word;
  word_kind_e sent_kind;
  word_kind_e out_kind;
  logic sent_jet_end;
  // verilator lint_off UNUSEDSIGNAL
  feature_word_t sent_feature;
  header_word_t out_header;
  out_trailer_word_t out_trailer;
  // verilator lint_on UNUSEDSIGNAL

  rjec_delay #(
      .Width(2),
      .Depth(OutputLatency),
      .Reset(1'b1)
  ) u_sent_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({s_axis_jet_tvalid_i, s_axis_jet_tlast_i}),
      .data_o({sent_valid, sent_last})
  );

  rjec_delay #(
      .Width(WordWidth),
      .Depth(OutputLatency)
  ) u_sent_word (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(s_axis_jet_tdata_i),
      .data_o(sent_word)
  );

  assign sent_kind = word_kind_e'(sent_word[WordWidth-1-:KindWidth]);
  assign sent_feature = feature_word_t'(sent_word);
  assign out_kind = word_kind_e'(m_axis_tag_tdata_o[WordWidth-1-:KindWidth]);
  assign out_header = header_word_t'(m_axis_tag_tdata_o);
  assign out_trailer = out_trailer_word_t'(m_axis_tag_tdata_o);
  assign sent_jet_end = !sent_last && sent_feature.index == WordIndexWidth'(WordsPerJet - 1);

  // An output word leaves L edges after a header, a word with index 3 or a
  // trailer of the same kind.
  `RJEC_ASSERT(OutputAtLatency_A, m_axis_tag_tvalid_o |-> sent_valid && out_kind == sent_kind)
  `RJEC_ASSERT(HeaderUnchanged_A,
               m_axis_tag_tvalid_o && out_kind == KIND_HEADER |-> m_axis_tag_tdata_o == sent_word)
  `RJEC_ASSERT(
      HeaderUser_A,
      m_axis_tag_tvalid_o && out_kind == KIND_HEADER |-> m_axis_tag_tuser_o == out_header.bx)
  `RJEC_ASSERT(ResultFromLastWord_A, m_axis_tag_tvalid_o && out_kind == KIND_CAND |-> sent_jet_end)
  `RJEC_ASSERT(TrailerFromTrailer_A, m_axis_tag_tvalid_o && out_kind == KIND_TRAILER |-> sent_last)

  // Entries of the front's beats, L edges on
  // Every beat names the entry it makes and the event it belongs to, and a
  // trailer carries the event's count of completed jets. An event is marked
  // complete at its close, which comes before its header reaches the output.
  localparam int unsigned BeatToOutput = OutputLatency - FramerLatency;
  localparam int unsigned EventIdWidth = 8;
  localparam int unsigned JetCountWidth = OrdinalWidth + 1;

  typedef logic [EventIdWidth-1:0] event_id_t;

  typedef struct packed {
    entry_kind_e              kind;
    event_id_t                event_id;
    logic [JetCountWidth-1:0] jets;
  } expected_entry_t;

  event_id_t                           event_id_q;
  logic                                event_complete_q[1 << EventIdWidth];
  logic            [JetCountWidth-1:0] jets_q;
  expected_entry_t                     beat_entry;
  expected_entry_t                     expected_entry;
  logic                                expected_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_id_q <= '0;
      jets_q     <= '0;
    end else begin
      if (u_front.open) begin
        event_id_q <= event_id_q + 1'b1;
        jets_q     <= '0;
      end else if (u_front.completes) begin
        jets_q <= jets_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_front.close.complete) begin
      event_complete_q[event_id_q] <= 1'b1;
    end
    if (u_front.open) begin
      event_complete_q[event_id_q+1'b1] <= 1'b0;
    end
  end

  always_comb begin
    beat_entry          = '0;
    beat_entry.event_id = event_id_q;
    if (u_front.open) begin
      beat_entry.kind     = ENTRY_HEADER;
      beat_entry.event_id = event_id_q + 1'b1;
    end else if (u_front.completes && u_front.run_mode_q) begin
      beat_entry.kind = ENTRY_RESULT;
    end else if (u_front.close.complete) begin
      beat_entry.kind = ENTRY_TRAILER;
      beat_entry.jets = u_front.run_mode_q ? jets_q : '0;
    end
  end

  rjec_delay #(
      .Width($bits(expected_entry_t)),
      .Depth(BeatToOutput),
      .Reset(1'b1)
  ) u_expected (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(beat_entry),
      .data_o(expected_entry)
  );

  assign expected_send = expected_entry.kind != ENTRY_NONE
      && event_complete_q[expected_entry.event_id];

  `RJEC_ASSERT(EntryLeaves_A, expected_send |-> m_axis_tag_tvalid_o)
  `RJEC_ASSERT(OnlyCompleteLeaves_A, m_axis_tag_tvalid_o |-> expected_send)
  `RJEC_ASSERT(ResultPerJet_A,
               m_axis_tag_tlast_o |-> CountWidth'(expected_entry.jets) == out_trailer.count)
`endif

endmodule
