// Concurrent checks of the menu unit's decision stages and line, bound into the menu unit's top level.
`include "rjec_assert.svh"

module rjec_menu_line_sva
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
#(
    localparam int unsigned RamWidth = 64
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [  TimeWidth-1:0] cycle_i,
    input logic                          header_i,
    input logic                          close_i,
    input line_addr_t                    close_addr_i,
    input line_write_t                   line_write_i,
    input logic                          m_axis_dec_tvalid_o,
    input logic        [RecordWidth-1:0] m_axis_dec_tdata_o,
    input logic        [    BxWidth-1:0] m_axis_dec_tuser_o,
    input logic                          m_axis_dec_tlast_o,
    input logic                          cond_valid_q,
    input logic                          algo_valid_q,
    input logic                          prescale_valid_q,
    input logic                          final_valid_q,
    input line_addr_t                    cond_addr_q,
    input line_addr_t                    algo_addr_q,
    input line_addr_t                    prescale_addr_q,
    input line_addr_t                    final_addr_q,
    input line_addr_t                    mark_addr_q,
    input line_addr_t                    read_addr_q,
    input logic        [  LineDepth-1:0] expected_q,
    input logic                          read_valid_q,
    input logic        [   RamWidth-1:0] read_lower,
    input logic        [   RamWidth-1:0] read_upper,
    input logic        [   RamWidth-1:0] lower_mem_q        [LineDepth],
    input logic        [   RamWidth-1:0] upper_mem_q        [LineDepth]
);

  // REFERENCE
  // A write is followed whenever none is pending, so a sample of the records
  // is checked for its content. Every record is checked for its timing.
  line_addr_t watched_addr;
  logic       cycle_ok;
  logic       header_ok;
  logic       close_ok;
  logic       write_ok;
  logic       valid_ok;
  logic       last_ok;
  logic       record_ok;
  logic       write_free_ok;
  logic       read_stored_ok;
  logic       quiet_ok;
  logic       release_link;
  logic       address_link;
  logic       ages_link;
  logic       stages_link;
  logic       decision_link;
  logic       expected_link;
  logic       stored_link;
  logic       watched_link;

  rjec_menu_line_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cycle_i         (cycle_i),
      .header_i        (header_i),
      .close_i         (close_i),
      .close_addr_i    (close_addr_i),
      .write_i         (line_write_i),
      .watch_i         (1'b1),
      .tvalid_i        (m_axis_dec_tvalid_o),
      .tdata_i         (m_axis_dec_tdata_o),
      .tuser_i         (m_axis_dec_tuser_o),
      .tlast_i         (m_axis_dec_tlast_o),
      .mark_addr_i     (mark_addr_q),
      .read_addr_i     (read_addr_q),
      .expected_i      (expected_q),
      .read_valid_i    (read_valid_q),
      .stage_valid_i   ({final_valid_q, prescale_valid_q, algo_valid_q, cond_valid_q}),
      .stage_addr_i    ({final_addr_q, prescale_addr_q, algo_addr_q, cond_addr_q}),
      .watched_lower_i (lower_mem_q[watched_addr]),
      .watched_upper_i (upper_mem_q[watched_addr]),
      .read_lower_i    (read_lower),
      .read_upper_i    (read_upper),
      .watched_addr_o  (watched_addr),
      .cycle_ok_o      (cycle_ok),
      .header_ok_o     (header_ok),
      .close_ok_o      (close_ok),
      .write_ok_o      (write_ok),
      .valid_ok_o      (valid_ok),
      .last_ok_o       (last_ok),
      .record_ok_o     (record_ok),
      .write_free_ok_o (write_free_ok),
      .read_stored_ok_o(read_stored_ok),
      .quiet_ok_o      (quiet_ok),
      .release_link_o  (release_link),
      .address_link_o  (address_link),
      .ages_link_o     (ages_link),
      .stages_link_o   (stages_link),
      .decision_link_o (decision_link),
      .expected_link_o (expected_link),
      .stored_link_o   (stored_link),
      .watched_link_o  (watched_link)
  );

  // INPUTS
  `RJEC_ASSERT(CycleStep_M, cycle_ok)
  `RJEC_ASSERT(Header_M, header_ok)
  `RJEC_ASSERT(Close_M, close_ok)

  // PROPERTIES
  // Quiet_A also holds in reset, so it is not disabled there. It is checked
  // from the second edge on, because a reset that is low from time zero gives
  // the registers no event before the first edge.
  Quiet_A :
  assert property (@(posedge clk_i) 1'b1 |=> quiet_ok)
  else $error("assertion %m failed");

  `RJEC_ASSERT(Write_A, write_ok)
  `RJEC_ASSERT(Valid_A, valid_ok)
  `RJEC_ASSERT(Last_A, last_ok)
  `RJEC_ASSERT(Record_A, record_ok)
  `RJEC_ASSERT(WriteFree_A, write_free_ok)
  `RJEC_ASSERT(ReadStored_A, read_stored_ok)
  `RJEC_ASSERT(Release_L, release_link)
  `RJEC_ASSERT(Address_L, address_link)
  `RJEC_ASSERT(Ages_L, ages_link)
  `RJEC_ASSERT(Stages_L, stages_link)
  `RJEC_ASSERT(Decision_L, decision_link)
  `RJEC_ASSERT(Expected_L, expected_link)
  `RJEC_ASSERT(Stored_L, stored_link)
  `RJEC_ASSERT(Watched_L, watched_link)

endmodule

bind rjec_menu_top rjec_menu_line_sva u_line_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cycle_i            (cycle),
    .header_i           (path.header),
    .close_i            (cond.close.valid),
    .close_addr_i       (cond.close.line_addr),
    .line_write_i       (line_write),
    .m_axis_dec_tvalid_o(m_axis_dec_tvalid_o),
    .m_axis_dec_tdata_o (m_axis_dec_tdata_o),
    .m_axis_dec_tuser_o (m_axis_dec_tuser_o),
    .m_axis_dec_tlast_o (m_axis_dec_tlast_o),
    .cond_valid_q       (u_decision.cond_valid_q),
    .algo_valid_q       (u_decision.algo_valid_q),
    .prescale_valid_q   (u_decision.prescale_valid_q),
    .final_valid_q      (u_decision.final_valid_q),
    .cond_addr_q        (u_decision.cond_addr_q),
    .algo_addr_q        (u_decision.algo_addr_q),
    .prescale_addr_q    (u_decision.prescale_addr_q),
    .final_addr_q       (u_decision.final_addr_q),
    .mark_addr_q        (u_line.mark_addr_q),
    .read_addr_q        (u_line.read_addr_q),
    .expected_q         (u_line.expected_q),
    .read_valid_q       (u_line.read_valid_q),
    .read_lower         (u_line.read_lower),
    .read_upper         (u_line.read_upper),
    .lower_mem_q        (u_line.u_ram_lower.g_model.mem_q),
    .upper_mem_q        (u_line.u_ram_upper.g_model.mem_q)
);
