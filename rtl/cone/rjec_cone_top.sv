// Seeded-cone jet and tau finder: framer, sorter, search, results queue, record writers, registers.
`include "rjec_assert.svh"

module rjec_cone_top
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 s_axis_cand_tvalid_i,
    input logic [WordWidth-1:0] s_axis_cand_tdata_i,
    input logic                 s_axis_cand_tlast_i,

    output logic                 m_axis_jet_tvalid_o,
    output logic [WordWidth-1:0] m_axis_jet_tdata_o,
    output logic [  BxWidth-1:0] m_axis_jet_tuser_o,
    output logic                 m_axis_jet_tlast_o,

    output logic                 m_axis_tau_tvalid_o,
    output logic [WordWidth-1:0] m_axis_tau_tdata_o,
    output logic [  BxWidth-1:0] m_axis_tau_tuser_o,
    output logic                 m_axis_tau_tlast_o,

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
  search_config_t search_config;
  framer_faults_t faults;
  logic [1:0] overruns;

  rjec_cone_regs u_regs (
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
      .overrun_i(overruns),
      .config_o (search_config)
  );

  // FRAMER
  // The sorter empties its cells at every close and release, so the open
  // pulse is only checked against the beats below.
  logic event_open;
  cand_beat_t cand;
  close_beat_t close;
  logic [TimeWidth-1:0] cycle;

  rjec_cand_framer u_framer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s_axis_cand_tvalid_i),
      .data_i  (s_axis_cand_tdata_i),
      .last_i  (s_axis_cand_tlast_i),
      .open_o  (event_open),
      .cand_o  (cand),
      .close_o (close),
      .faults_o(faults),
      .cycle_o (cycle)
  );

  // SORTER
  logic search_free;
  logic queue_full;
  logic [EntryWidth-1:0] alloc_entry;
  allocate_t alloc;
  handoff_t handoff;
  cell_t [MaxCands-1:0] cells;

  rjec_cone_sorter u_sorter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand),
      .close_i      (close),
      .cycle_i      (cycle),
      .search_free_i(search_free),
      .queue_full_i (queue_full),
      .alloc_entry_i(alloc_entry),
      .alloc_o      (alloc),
      .handoff_o    (handoff),
      .cells_o      (cells),
      .overrun_o    (overruns)
  );

  // SEARCH
  jet_write_t jet_write;
  tau_write_t tau_write;
  logic search_done;
  logic [EntryWidth-1:0] done_entry;

  rjec_cone_search u_search (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .handoff_i    (handoff),
      .cells_i      (cells),
      .config_i     (search_config),
      .search_free_o(search_free),
      .jet_write_o  (jet_write),
      .tau_write_o  (tau_write),
      .done_o       (search_done),
      .done_entry_o (done_entry)
  );

  // RESULTS QUEUE
  logic head_valid;
  logic head_start;
  event_context_t head_info;
  logic head_overrun;
  logic [AreaWidth-1:0] head_jet_area;
  jet_result_t [MaxJets-1:0] head_jets;
  tau_result_t [MaxTaus-1:0] head_taus;
  logic [NumJetsWidth-1:0] head_num_jets;
  logic [NumTausWidth-1:0] head_num_taus;
  event_context_t next_info;
  logic jet_last;
  logic tau_last;

  rjec_cone_results u_results (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle),
      .alloc_i        (alloc),
      .handoff_i      (handoff),
      .config_i       (search_config),
      .jet_write_i    (jet_write),
      .tau_write_i    (tau_write),
      .done_i         (search_done),
      .done_entry_i   (done_entry),
      .queue_full_o   (queue_full),
      .alloc_entry_o  (alloc_entry),
      .head_valid_o   (head_valid),
      .head_start_o   (head_start),
      .head_info_o    (head_info),
      .head_overrun_o (head_overrun),
      .head_jet_area_o(head_jet_area),
      .head_jets_o    (head_jets),
      .head_taus_o    (head_taus),
      .head_num_jets_o(head_num_jets),
      .head_num_taus_o(head_num_taus),
      .next_info_o    (next_info),
      .jet_last_i     (jet_last),
      .tau_last_i     (tau_last)
  );

  // RECORD WRITERS
  rjec_cone_jet_out u_jet_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (head_start),
      .entry_valid_i(head_valid),
      .next_info_i  (next_info),
      .jet_area_i   (head_jet_area),
      .jets_i       (head_jets),
      .num_jets_i   (head_num_jets),
      .last_o       (jet_last),
      .tvalid_o     (m_axis_jet_tvalid_o),
      .tdata_o      (m_axis_jet_tdata_o),
      .tuser_o      (m_axis_jet_tuser_o),
      .tlast_o      (m_axis_jet_tlast_o)
  );

  rjec_cone_tau_out u_tau_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (head_start),
      .entry_valid_i(head_valid),
      .info_i       (head_info),
      .overrun_i    (head_overrun),
      .taus_i       (head_taus),
      .num_jets_i   (head_num_jets),
      .num_taus_i   (head_num_taus),
      .last_o       (tau_last),
      .tvalid_o     (m_axis_tau_tvalid_o),
      .tdata_o      (m_axis_tau_tdata_o),
      .tuser_o      (m_axis_tau_tuser_o),
      .tlast_o      (m_axis_tau_tlast_o)
  );

  // ASSERTIONS
  word_kind_e jet_kind;
  word_kind_e tau_kind;
  logic event_opened_q;

  assign jet_kind = word_kind_e'(m_axis_jet_tdata_o[WordWidth-1-:2]);
  assign tau_kind = word_kind_e'(m_axis_tau_tdata_o[WordWidth-1-:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_opened_q <= 1'b0;
    end else if (event_open) begin
      event_opened_q <= 1'b1;
    end else if (close.complete || close.incomplete) begin
      event_opened_q <= 1'b0;
    end
  end

  // A header that closes an event opens the next one at the same beat.
  `RJEC_ASSERT(OpenWhenClosed_A, event_open |-> event_opened_q == close.incomplete)
  `RJEC_ASSERT(CandAfterOpen_A, cand.valid |-> event_opened_q)
  `RJEC_ASSERT(CloseAfterOpen_A, close.complete || close.incomplete |-> event_opened_q)

  `RJEC_ASSERT_KNOWN(JetValidKnown_A, m_axis_jet_tvalid_o)
  `RJEC_ASSERT_KNOWN(TauValidKnown_A, m_axis_tau_tvalid_o)
  `RJEC_ASSERT(JetStartsWithHeader_A, m_axis_jet_tvalid_o && !($past(m_axis_jet_tvalid_o) && !$past
                                      (m_axis_jet_tlast_o)) |-> jet_kind == KIND_HEADER)
  `RJEC_ASSERT_NEVER(JetLastOnTrailer_A,
                     m_axis_jet_tvalid_o && m_axis_jet_tlast_o != (jet_kind == KIND_TRAILER))
  `RJEC_ASSERT_NEVER(TauLastOnEnd_A,
                     m_axis_tau_tvalid_o && m_axis_tau_tlast_o != (tau_kind == KIND_TRAILER))

endmodule
