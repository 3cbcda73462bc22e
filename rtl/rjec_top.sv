// Jet energy calibration engine: framer, calibration pipeline, sorter and sums, registers.
`include "rjec_assert.svh"

module rjec_top
  import rjec_pkg::*;
#(
    parameter bit PileupPresent   = 1'b1,
    parameter bit ResidualPresent = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 s_axis_jet_tvalid_i,
    input logic [WordWidth-1:0] s_axis_jet_tdata_i,
    input logic                 s_axis_jet_tlast_i,

    output logic                 m_axis_jet_tvalid_o,
    output logic [WordWidth-1:0] m_axis_jet_tdata_o,
    output logic [  BxWidth-1:0] m_axis_jet_tuser_o,
    output logic                 m_axis_jet_tlast_o,

    output logic                    m_axis_sum_tvalid_o,
    output logic [SummaryWidth-1:0] m_axis_sum_tdata_o,
    output logic                    m_axis_sum_tlast_o,

    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [            31:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [            31:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o
);

  // REGISTERS AND TABLE BUS
  config_t cfg;
  table_req_t table_req;
  logic [TableDataWidth-1:0] edge_rdata;
  logic [TableDataWidth-1:0] pileup_rdata;
  logic [TableDataWidth-1:0] logpt_rdata;
  logic [TableDataWidth-1:0] residual_rdata;
  logic [TableDataWidth-1:0] horner_rdata;
  logic [TableDataWidth-1:0] table_rdata;
  framer_events_t framer_events;
  logic event_open;
  logic run_event_open;
  logic run_beat;

  assign table_rdata = edge_rdata | pileup_rdata | logpt_rdata | residual_rdata | horner_rdata;

  rjec_regs #(
      .PileupPresent  (PileupPresent),
      .ResidualPresent(ResidualPresent)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (apb_psel_i),
      .penable_i       (apb_penable_i),
      .pwrite_i        (apb_pwrite_i),
      .paddr_i         (apb_paddr_i),
      .pwdata_i        (apb_pwdata_i),
      .pstrb_i         (apb_pstrb_i),
      .pprot_i         (apb_pprot_i),
      .prdata_o        (apb_prdata_o),
      .pready_o        (apb_pready_o),
      .pslverr_o       (apb_pslverr_o),
      .cfg_o           (cfg),
      .table_req_o     (table_req),
      .table_rdata_i   (table_rdata),
      .events_i        (framer_events),
      .event_open_i    (event_open),
      .run_event_open_i(run_event_open),
      .run_beat_i      (run_beat)
  );

  // FRAMER
  beat_t framer_beat;
  logic signed [EdgeWidth-1:0] edge_low;
  logic signed [EdgeWidth-1:0] edge_high;

  rjec_framer u_framer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (s_axis_jet_tvalid_i),
      .data_i          (s_axis_jet_tdata_i),
      .last_i          (s_axis_jet_tlast_i),
      .cfg_i           (cfg),
      .edge_low_i      (edge_low),
      .edge_high_i     (edge_high),
      .beat_o          (framer_beat),
      .events_o        (framer_events),
      .event_open_o    (event_open),
      .run_event_open_o(run_event_open),
      .run_beat_o      (run_beat)
  );

  // BIN SEARCH
  beat_t bin_beat;

  rjec_bin_search u_bin_search (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (framer_beat),
      .beat_o       (bin_beat),
      .table_req_i  (table_req),
      .table_rdata_o(edge_rdata),
      .edge_low_o   (edge_low),
      .edge_high_o  (edge_high)
  );

  // PILE-UP SUBTRACTION
  beat_t pileup_beat;

  if (PileupPresent) begin : g_pileup
    rjec_pileup u_pileup (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .beat_i       (bin_beat),
        .beat_o       (pileup_beat),
        .table_req_i  (table_req),
        .table_rdata_o(pileup_rdata)
    );
  end else begin : g_no_pileup
    beat_t bypass_beat;

    always_comb begin
      bypass_beat          = bin_beat;
      bypass_beat.pt_sub   = bin_beat.payload.jet.jet.pt;
      bypass_beat.sub_zero = 1'b0;
    end

    rjec_beat_delay #(
        .Depth(PileupLatency)
    ) u_pileup_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .beat_i(bypass_beat),
        .beat_o(pileup_beat)
    );

    assign pileup_rdata = '0;
  end

  // LOG-PT STAGE
  beat_t logpt_beat;

  rjec_logpt u_logpt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (pileup_beat),
      .beat_o       (logpt_beat),
      .table_req_i  (table_req),
      .table_rdata_o(logpt_rdata)
  );

  // HORNER EVALUATION AND RESIDUAL INTERPOLATION
  beat_t horner_beat;
  logic [GridWidth-1:0] residual;

  rjec_horner u_horner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (logpt_beat),
      .beat_o       (horner_beat),
      .table_req_i  (table_req),
      .table_rdata_o(horner_rdata)
  );

  if (ResidualPresent) begin : g_residual
    rjec_residual u_residual (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .beat_i       (logpt_beat),
        .residual_o   (residual),
        .table_req_i  (table_req),
        .table_rdata_o(residual_rdata)
    );
  end else begin : g_no_residual
    assign residual       = ResidualOne;
    assign residual_rdata = '0;
  end

  // APPLY AND JET STREAM
  beat_t   apply_beat;
  result_t result;

  always_comb begin
    apply_beat          = horner_beat;
    apply_beat.residual = residual;
  end

  rjec_apply u_apply (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (apply_beat),
      .jet_valid_o(m_axis_jet_tvalid_o),
      .jet_data_o (m_axis_jet_tdata_o),
      .jet_user_o (m_axis_jet_tuser_o),
      .jet_last_o (m_axis_jet_tlast_o),
      .result_o   (result)
  );

  // SORTER, SUMS AND SUMMARY STREAM
  logic list_valid;
  top_entry_t [TopJets-1:0] list;
  logic [3:0] list_count;

  rjec_sorter u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .result_i    (result),
      .list_valid_o(list_valid),
      .list_o      (list),
      .list_count_o(list_count)
  );

  rjec_sums u_sums (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .result_i    (result),
      .cfg_i       (cfg),
      .list_valid_i(list_valid),
      .list_i      (list),
      .list_count_i(list_count),
      .sum_valid_o (m_axis_sum_tvalid_o),
      .sum_data_o  (m_axis_sum_tdata_o),
      .sum_last_o  (m_axis_sum_tlast_o)
  );

  // ASSERTIONS
  logic jet_end;

  assign jet_end = m_axis_jet_tvalid_o && m_axis_jet_tlast_o;

  `RJEC_ASSERT_KNOWN(JetValidKnown_A, m_axis_jet_tvalid_o)
  `RJEC_ASSERT_KNOWN(SumValidKnown_A, m_axis_sum_tvalid_o)
  `RJEC_ASSERT_KNOWN(ReadyKnown_A, apb_pready_o)
  `RJEC_ASSERT(JetLastWithValid_A, m_axis_jet_tlast_o |-> m_axis_jet_tvalid_o)
  `RJEC_ASSERT(SumLastIsValid_A, m_axis_sum_tlast_o == m_axis_sum_tvalid_o)
  `RJEC_ASSERT(SummaryFollowsEnd_A, jet_end |-> ##SummaryLatency m_axis_sum_tvalid_o)
  `RJEC_ASSERT(SummaryHasEnd_A, m_axis_sum_tvalid_o |-> $past(jet_end, SummaryLatency)
                                && m_axis_sum_tdata_o[BxWidth-1:0] == $past(m_axis_jet_tuser_o,
                                                                            SummaryLatency))

endmodule
