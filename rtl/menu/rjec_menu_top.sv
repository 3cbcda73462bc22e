// Top of the Level-1 menu unit.
`include "rjec_assert.svh"

module rjec_menu_top
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 s_axis_obj_tvalid_i,
    input logic [WordWidth-1:0] s_axis_obj_tdata_i,
    input logic                 s_axis_obj_tlast_i,

    output logic                   m_axis_dec_tvalid_o,
    output logic [RecordWidth-1:0] m_axis_dec_tdata_o,
    output logic [    BxWidth-1:0] m_axis_dec_tuser_o,
    output logic                   m_axis_dec_tlast_o,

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
  menu_faults_t                      faults;
  logic                              busy;
  logic                              mode;
  logic                              config_active;
  logic                              run_write;
  logic                              latch;
  cut_t         [       NumCuts-1:0] cuts;
  pair_cond_t   [  NumPairConds-1:0] pair_conds;
  sum_cond_t    [   NumSumConds-1:0] sum_conds;
  algo_t        [      NumAlgos-1:0] algos;
  prescale_t    [      NumAlgos-1:0] prescales;
  algo_bits_t                        final_mask;
  algo_bits_t                        veto_mask;
  logic         [RateIndexWidth-1:0] rate_index;
  logic         [  CounterWidth-1:0] rate_data;

  rjec_menu_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (apb_psel_i),
      .penable_i      (apb_penable_i),
      .pwrite_i       (apb_pwrite_i),
      .paddr_i        (apb_paddr_i),
      .pwdata_i       (apb_pwdata_i),
      .pstrb_i        (apb_pstrb_i),
      .pprot_i        (apb_pprot_i),
      .prdata_o       (apb_prdata_o),
      .pready_o       (apb_pready_o),
      .pslverr_o      (apb_pslverr_o),
      .faults_i       (faults),
      .run_busy_i     (busy),
      .mode_o         (mode),
      .config_active_o(config_active),
      .run_write_o    (run_write),
      .latch_o        (latch),
      .cuts_o         (cuts),
      .pair_conds_o   (pair_conds),
      .sum_conds_o    (sum_conds),
      .algos_o        (algos),
      .prescales_o    (prescales),
      .final_mask_o   (final_mask),
      .veto_mask_o    (veto_mask),
      .rate_index_o   (rate_index),
      .rate_data_i    (rate_data)
  );

  // FRONT
  path_t                 path;
  logic  [TimeWidth-1:0] cycle;

  rjec_menu_front u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s_axis_obj_tvalid_i),
      .data_i     (s_axis_obj_tdata_i),
      .last_i     (s_axis_obj_tlast_i),
      .mode_i     (mode),
      .run_write_i(run_write),
      .cuts_i     (cuts),
      .path_o     (path),
      .faults_o   (faults),
      .busy_o     (busy),
      .cycle_o    (cycle)
  );

  // PAIR ARRAY
  close_info_t                    close;
  logic        [NumPairConds-1:0] pair;

  rjec_menu_pairs u_pairs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .path_i      (path),
      .pair_conds_i(pair_conds),
      .close_o     (close),
      .pair_o      (pair)
  );

  // SUM CONDITIONS
  logic [NumSumConds-1:0] sum;

  rjec_menu_sums u_sums (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .path_i     (path),
      .sum_conds_i(sum_conds),
      .sum_o      (sum)
  );

  // DECISION
  cond_beat_t       cond;
  rate_increments_t rate_increments;
  line_write_t      line_write;

  always_comb begin
    cond       = '0;
    cond.close = close;
    cond.pair  = pair;
    cond.sum   = sum;
  end

  rjec_menu_decision u_decision (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cond_i           (cond),
      .algos_i          (algos),
      .prescales_i      (prescales),
      .final_mask_i     (final_mask),
      .veto_mask_i      (veto_mask),
      .rate_increments_o(rate_increments),
      .line_write_o     (line_write)
  );

  // RATE COUNTERS
  rjec_menu_rates u_rates (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .increments_i(rate_increments),
      .latch_i     (latch),
      .read_index_i(rate_index),
      .read_data_o (rate_data)
  );

  // DECISION LINE AND RECORD WRITER
  rjec_menu_line u_line (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (line_write),
      .header_i           (path.header),
      .cycle_i            (cycle),
      .m_axis_dec_tvalid_o(m_axis_dec_tvalid_o),
      .m_axis_dec_tdata_o (m_axis_dec_tdata_o),
      .m_axis_dec_tuser_o (m_axis_dec_tuser_o),
      .m_axis_dec_tlast_o (m_axis_dec_tlast_o)
  );

  // SCHEDULE CHECK
  // A record is written at c + D <= h + 72 + D and must be in the line
  // before its read, which feeds the output register loaded at h + L - 1.
  localparam int unsigned LineReadStages = 2;

  if (OutputLatency <= SlotCycles + DecisionDelay + LineReadStages
      || OutputLatency > LineDepth) begin : g_latency_check
    $error("decision line: L must exceed 72 + D + the read stages and stay within the line");
  end

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(OutputValidKnown_A, m_axis_dec_tvalid_o)
  `RJEC_ASSERT_KNOWN(BusyKnown_A, busy)
  `RJEC_ASSERT_NEVER(ConfigWhileBusy_A, config_active && busy)
  `RJEC_ASSERT(LastWithRecord_A, m_axis_dec_tvalid_o |-> m_axis_dec_tlast_o)

`ifndef SYNTHESIS
  // Headers L edges back, for the one-record-per-header check only
  // The checks read only the kind, reserved and event fields of the words.
  // verilator lint_off UNUSEDSIGNAL
  header_word_t input_header;
  header_word_t sent_word;
  record_t      out_record;
  // verilator lint_on UNUSEDSIGNAL
  logic         input_header_ok;
  logic         sent_header;

  assign input_header = header_word_t'(s_axis_obj_tdata_i);
  assign input_header_ok = s_axis_obj_tvalid_i && !s_axis_obj_tlast_i
      && input_header.kind == KIND_HEADER && input_header.reserved == '0;

  rjec_delay #(
      .Width(1),
      .Depth(OutputLatency),
      .Reset(1'b1)
  ) u_sent_header (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(input_header_ok),
      .data_o(sent_header)
  );

  rjec_delay #(
      .Width(WordWidth),
      .Depth(OutputLatency)
  ) u_sent_word (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(s_axis_obj_tdata_i),
      .data_o(sent_word)
  );

  assign out_record = record_t'(m_axis_dec_tdata_o);

  // The delay line is reset with the block, so a header transferred before a
  // reset is dropped from the check exactly as its record is.
  `RJEC_ASSERT(RecordPerHeader_A, m_axis_dec_tvalid_o == sent_header)
  `RJEC_ASSERT(
      RecordOfHeader_A,
      m_axis_dec_tvalid_o |-> out_record.bx == sent_word.bx && out_record.event_number == sent_word.event_number && m_axis_dec_tuser_o == sent_word.bx)
  `RJEC_ASSERT(AcceptOnlyEvaluated_A,
               m_axis_dec_tvalid_o && out_record.accept |-> out_record.evaluated)
`endif

endmodule
