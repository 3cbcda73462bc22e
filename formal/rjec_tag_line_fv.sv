// Formal harness that holds the tagger's release line and output writer to the entry and fate schedule.
module rjec_tag_line_fv
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input line_entry_t entry_i,
    input result_t     result_i,
    input fate_write_t fate_i,
    input logic        watch_i
);

  // UNITS UNDER PROOF
  line_addr_t                 line_addr;
  line_read_t                 line_read;
  logic                       tvalid;
  logic       [WordWidth-1:0] tdata;
  logic       [  BxWidth-1:0] tuser;
  logic                       tlast;

  rjec_tag_release u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .entry_i    (entry_i),
      .result_i   (result_i),
      .fate_i     (fate_i),
      .line_addr_o(line_addr),
      .read_o     (line_read)
  );

  rjec_tag_out u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .entry_i            (line_read),
      .m_axis_tag_tvalid_o(tvalid),
      .m_axis_tag_tdata_o (tdata),
      .m_axis_tag_tuser_o (tuser),
      .m_axis_tag_tlast_o (tlast)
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
  // The kind tags, the fate array and the writer's event state are read by
  // name.
  entry_kind_e [ LineDepth-1:0] kinds;
  line_addr_t                   watched_addr;
  logic                         entry_ok;
  logic                         fate_window_ok;
  logic                         fate_once_ok;
  logic                         fate_header_ok;
  logic                         fate_read_ok;
  logic                         valid_ok;
  logic                         last_ok;
  logic                         trailer_ok;
  logic                         pointer_link;
  logic                         kinds_link;
  logic                         fate_held;
  logic                         pending_header;
  logic                         writer_link;
  logic                         fate_checked;
  logic        [           6:0] fate_offset;
  logic                         dropped_out;
  logic        [CountWidth-1:0] out_count;

  for (genvar k = 0; k < LineDepth; k++) begin : g_kinds
    assign kinds[k] = u_release.kind_q[k];
  end

  rjec_tag_line_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_i         (entry_i),
      .result_valid_i  (result_i.valid),
      .fate_i          (fate_i),
      .watch_i         (watch_i),
      .line_addr_i     (line_addr),
      .read_i          (line_read),
      .tvalid_i        (tvalid),
      .tdata_i         (tdata),
      .tlast_i         (tlast),
      .read_addr_i     (u_release.read_addr_q),
      .kinds_i         (kinds),
      .watched_fate_i  (u_release.fate_q[watched_addr]),
      .sending_i       (u_out.sending_q),
      .count_i         (u_out.count_q),
      .event_fate_i    (u_out.event_fate_q),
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
      .fate_checked_o  (fate_checked),
      .fate_offset_o   (fate_offset),
      .dropped_out_o   (dropped_out),
      .out_count_o     (out_count)
  );

  // At most one entry is written per edge, and every fate lies in its
  // header's window. Entry kinds, results, fates and their content are
  // otherwise free.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      OneEntry_M : assume (entry_ok);
      FateWindow_M : assume (fate_window_ok);
      FateOnce_M : assume (fate_once_ok);
      FateHeader_M : assume (fate_header_ok);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FateRead_A : assert (fate_read_ok);
      Valid_A : assert (valid_ok);
      Last_A : assert (last_ok);
      Trailer_A : assert (trailer_ok);
      Pointer_L : assert (pointer_link);
      Kinds_L : assert (kinds_link);
      FateHeld_L : assert (fate_held);
      PendingHeader_L : assert (pending_header);
      Writer_L : assert (writer_link);
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FateAhead_C : cover (fate_checked && fate_offset != '0 && fate_offset < 7'(EntryOffset));
      FateWithHeader_C : cover (fate_checked && fate_offset == '0);
      FateLast_C : cover (fate_checked && fate_offset == 7'(LineDepth - ReleaseDelay + 1));
      LongEvent_C : cover (tvalid && tlast && out_count >= 7'd3);
      DroppedEntry_C : cover (dropped_out);
    end
  end
`endif

endmodule
