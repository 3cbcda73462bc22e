// Concurrent checks of the tagger's release line and output writer, bound into the tagger's top level.
`include "rjec_assert.svh"

module rjec_tag_line_sva
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input line_entry_t                  entry_i,
    input result_t                      result_i,
    input fate_write_t                  fate_i,
    input line_addr_t                   line_addr_i,
    input line_read_t                   read_i,
    input logic                         m_axis_tag_tvalid_o,
    input logic        [ WordWidth-1:0] m_axis_tag_tdata_o,
    input logic                         m_axis_tag_tlast_o,
    input line_addr_t                   read_addr_q,
    input entry_kind_e                  kind_q             [LineDepth],
    input fate_t                        fate_q             [LineDepth],
    input logic                         sending_q,
    input logic        [CountWidth-1:0] count_q,
    input fate_t                        event_fate_q
);

  // REFERENCE
  // Each fate is followed when no other is pending, so a sample of the
  // events is checked at the line's read. Every entry is checked at the port.
  entry_kind_e [LineDepth-1:0] kinds;
  line_addr_t                  watched_addr;
  logic                        entry_ok;
  logic                        fate_window_ok;
  logic                        fate_once_ok;
  logic                        fate_header_ok;
  logic                        fate_read_ok;
  logic                        valid_ok;
  logic                        last_ok;
  logic                        trailer_ok;
  logic                        pointer_link;
  logic                        kinds_link;
  logic                        fate_held;
  logic                        pending_header;
  logic                        writer_link;

  always_comb begin
    for (int unsigned k = 0; k < LineDepth; k++) begin
      kinds[k] = kind_q[k];
    end
  end

  rjec_tag_line_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_i         (entry_i),
      .result_valid_i  (result_i.valid),
      .fate_i          (fate_i),
      .watch_i         (1'b1),
      .line_addr_i     (line_addr_i),
      .read_i          (read_i),
      .tvalid_i        (m_axis_tag_tvalid_o),
      .tdata_i         (m_axis_tag_tdata_o),
      .tlast_i         (m_axis_tag_tlast_o),
      .read_addr_i     (read_addr_q),
      .kinds_i         (kinds),
      .watched_fate_i  (fate_q[watched_addr]),
      .sending_i       (sending_q),
      .count_i         (count_q),
      .event_fate_i    (event_fate_q),
      .watched_addr_o  (watched_addr),
      .entry_ok_o      (entry_ok),
      .fate_window_ok_o(fate_window_ok),
      .fate_once_ok_o  (fate_once_ok),
      .fate_header_ok_o(fate_header_ok),
      .fate_read_ok_o  (fate_read_ok),
      .valid_ok_o      (valid_ok),
      .last_ok_o       (last_ok),
      .trailer_ok_o    (trailer_ok),
      .pointer_link_o  (pointer_link),
      .kinds_link_o    (kinds_link),
      .fate_held_o     (fate_held),
      .pending_header_o(pending_header),
      .writer_link_o   (writer_link),
      .fate_checked_o  (),
      .fate_offset_o   (),
      .dropped_out_o   (),
      .out_count_o     ()
  );

  // INPUTS
  `RJEC_ASSERT(OneEntry_M, entry_ok)
  `RJEC_ASSERT(FateWindow_M, fate_window_ok)
  `RJEC_ASSERT(FateOnce_M, fate_once_ok)
  `RJEC_ASSERT(FateHeader_M, fate_header_ok)

  // PROPERTIES
  `RJEC_ASSERT(FateRead_A, fate_read_ok)
  `RJEC_ASSERT(Valid_A, valid_ok)
  `RJEC_ASSERT(Last_A, last_ok)
  `RJEC_ASSERT(Trailer_A, trailer_ok)
  `RJEC_ASSERT(Pointer_L, pointer_link)
  `RJEC_ASSERT(Kinds_L, kinds_link)
  `RJEC_ASSERT(FateHeld_L, fate_held)
  `RJEC_ASSERT(PendingHeader_L, pending_header)
  `RJEC_ASSERT(Writer_L, writer_link)

endmodule

bind rjec_tag_top rjec_tag_line_sva u_line_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .entry_i            (entry),
    .result_i           (result),
    .fate_i             (fate),
    .line_addr_i        (line_addr),
    .read_i             (line_read),
    .m_axis_tag_tvalid_o(m_axis_tag_tvalid_o),
    .m_axis_tag_tdata_o (m_axis_tag_tdata_o),
    .m_axis_tag_tlast_o (m_axis_tag_tlast_o),
    .read_addr_q        (u_release.read_addr_q),
    .kind_q             (u_release.kind_q),
    .fate_q             (u_release.fate_q),
    .sending_q          (u_out.sending_q),
    .count_q            (u_out.count_q),
    .event_fate_q       (u_out.event_fate_q)
);
