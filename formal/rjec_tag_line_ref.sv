// Reference entries, fates and output words of the tagger's release line and output writer.
module rjec_tag_line_ref
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  line_entry_t                  entry_i,
    input  logic                         result_valid_i,
    input  fate_write_t                  fate_i,
    input  logic                         watch_i,           // follow this fate write
    input  line_addr_t                   line_addr_i,
    input  line_read_t                   read_i,
    input  logic                         tvalid_i,
    input  logic        [ WordWidth-1:0] tdata_i,
    input  logic                         tlast_i,
    input  line_addr_t                   read_addr_i,
    input  entry_kind_e [ LineDepth-1:0] kinds_i,           // kind tags by address
    input  fate_t                        watched_fate_i,    // fate array at watched_addr_o
    input  logic                         sending_i,
    input  logic        [CountWidth-1:0] count_i,
    input  fate_t                        event_fate_i,
    output line_addr_t                   watched_addr_o,
    output logic                         entry_ok_o,
    output logic                         fate_window_ok_o,
    output logic                         fate_once_ok_o,
    output logic                         fate_header_ok_o,
    output logic                         fate_read_ok_o,
    output logic                         valid_ok_o,
    output logic                         last_ok_o,
    output logic                         trailer_ok_o,
    output logic                         pointer_link_o,
    output logic                         kinds_link_o,
    output logic                         fate_held_o,
    output logic                         pending_header_o,
    output logic                         writer_link_o,
    output logic                         fate_checked_o,    // for covers
    output logic        [           6:0] fate_offset_o,     // header write minus fate write
    output logic                         dropped_out_o,
    output logic        [CountWidth-1:0] out_count_o
);

  // Entries are followed from their write through the read and the writer's
  // four stages to the port.
  localparam int unsigned Stages = ReleaseDelay + WriterLatency;
  localparam int unsigned WriterStage = ReleaseDelay + 1;

  typedef struct packed {
    entry_kind_e           kind;
    logic                  valid;
    logic                  last;
    logic [CountWidth-1:0] count;
    fate_t                 fate;
  } expected_t;

  // WRITE SIDE
  entry_kind_e              write_kind;
  line_addr_t               write_addr_q;
  entry_kind_e [Stages-1:0] history_q;  // kind written 1 + k edges back

  assign write_kind = result_valid_i ? ENTRY_RESULT : entry_i.kind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      history_q    <= '0;
    end else begin
      write_addr_q <= write_addr_q + 1'b1;
      history_q    <= {history_q[Stages-2:0], write_kind};
    end
  end

  assign entry_ok_o = !(result_valid_i && entry_i.kind != ENTRY_NONE)
      && entry_i.kind != ENTRY_RESULT;

  // WATCHED FATE
  // A fate's address lies E - 1 edges ahead of the write address at most,
  // for an event that closed right after its header, and P - 1 edges behind
  // it at most, for a fate written in the last edge before the header's read.
  line_addr_t fate_offset;
  logic       fate_ahead;
  logic       fate_behind;
  logic       watch;
  logic       read_now;
  logic       pending_q;
  logic       check_q;
  line_addr_t watched_addr_q;
  fate_t      watched_fate_q;
  line_addr_t watched_offset_q;

  assign fate_offset = fate_i.addr - write_addr_q;
  assign fate_ahead = fate_offset < line_addr_t'(EntryOffset);
  assign fate_behind = fate_offset > line_addr_t'(LineDepth - ReleaseDelay);
  assign watch = fate_i.valid && watch_i && !pending_q;
  assign read_now = write_addr_q - line_addr_t'(ReleaseDelay) == watched_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      check_q   <= 1'b0;
    end else begin
      check_q <= pending_q && read_now;
      if (watch) begin
        pending_q <= 1'b1;
      end else if (read_now) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch) begin
      watched_addr_q   <= fate_i.addr;
      watched_fate_q   <= fate_i.fate;
      watched_offset_q <= fate_offset;
    end
  end

  assign watched_addr_o = watched_addr_q;

  // Every fate belongs to a header: one at the same edge, one still to come
  // at the watched address, or one written 1 to P - 1 edges back there.
  line_addr_t behind_index;
  line_addr_t pending_index;

  assign behind_index = line_addr_t'(LineDepth - 1) - fate_offset;
  assign pending_index = write_addr_q - 1'b1 - watched_addr_q;

  assign fate_window_ok_o = !fate_i.valid || fate_ahead || fate_behind;
  assign fate_once_ok_o = !(fate_i.valid && pending_q && fate_i.addr == watched_addr_q);

  always_comb begin
    fate_header_ok_o = 1'b1;
    if (watch && fate_offset == '0) begin
      fate_header_ok_o = write_kind == ENTRY_HEADER;
    end else if (watch && fate_behind) begin
      fate_header_ok_o = history_q[behind_index] == ENTRY_HEADER;
    end
    if (pending_q && write_addr_q == watched_addr_q) begin
      fate_header_ok_o = write_kind == ENTRY_HEADER;
    end
  end

  assign fate_read_ok_o = !check_q || read_i.kind == ENTRY_HEADER && read_i.fate == watched_fate_q;

  // WRITER STAGE
  // The writer takes the fate with the header one edge after the line's read.
  entry_kind_e                  stage_kind;
  fate_t                        read_fate_q;
  logic                         sending_q;
  logic        [CountWidth-1:0] count_q;
  fate_t                        event_fate_q;
  expected_t                    stage;
  expected_t   [           1:0] expected_q;

  assign stage_kind = history_q[WriterStage];

  always_ff @(posedge clk_i) begin
    read_fate_q <= read_i.fate;
  end

  always_comb begin
    stage = '0;
    stage.kind = stage_kind;
    stage.valid = stage_kind == ENTRY_HEADER ? read_fate_q.complete
        : stage_kind != ENTRY_NONE && sending_q;
    stage.last = stage_kind == ENTRY_TRAILER && sending_q;
    stage.count = count_q;
    stage.fate = event_fate_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q  <= 1'b0;
      count_q    <= '0;
      expected_q <= '0;
    end else begin
      expected_q <= {expected_q[0], stage};
      if (stage_kind == ENTRY_HEADER) begin
        sending_q <= read_fate_q.complete;
        count_q   <= '0;
      end else if (stage_kind == ENTRY_RESULT && sending_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_kind == ENTRY_HEADER) begin
      event_fate_q <= read_fate_q;
    end
  end

  // PORT CHECKS
  // Header and result data and the trailer's CRC are not checked here.
  expected_t         out;
  out_trailer_word_t trailer;

  assign out = expected_q[1];
  assign trailer = out_trailer_word_t'(tdata_i);

  assign valid_ok_o = tvalid_i == out.valid;
  assign last_ok_o = tlast_i == out.last;
  assign trailer_ok_o = !(tvalid_i && out.last) || trailer.kind == KIND_TRAILER
      && trailer.reserved == '0 && trailer.count == out.count
      && {trailer.config_mode, trailer.broken_jet, trailer.crc, trailer.length,
          trailer.over_length} == {out.fate.config_mode, out.fate.broken_jet, out.fate.crc,
                                   out.fate.length, out.fate.over_length};

  // LINKS
  logic kinds_match;

  always_comb begin
    kinds_match = 1'b1;
    for (int unsigned k = 0; k < ReleaseDelay; k++) begin
      if (kinds_i[write_addr_q-line_addr_t'(k+1)] != history_q[k]) begin
        kinds_match = 1'b0;
      end
    end
  end

  assign pointer_link_o = line_addr_i == write_addr_q
      && read_addr_i == write_addr_q - line_addr_t'(ReleaseDelay);
  assign kinds_link_o = kinds_match && read_i.kind == history_q[ReleaseDelay];
  assign fate_held_o = !pending_q || watched_fate_i == watched_fate_q;

  // A pending fate's header is in the line, or at most E - 1 edges ahead.
  assign pending_header_o = !pending_q
      || pending_index < line_addr_t'(ReleaseDelay) && history_q[pending_index] == ENTRY_HEADER
      || pending_index >= line_addr_t'(LineDepth - EntryOffset);

  assign writer_link_o = sending_i == sending_q && count_i == count_q
      && (!sending_q || event_fate_i == event_fate_q);

  // COVER HELPERS
  assign fate_checked_o = check_q;
  assign fate_offset_o = watched_offset_q;
  assign dropped_out_o = out.kind != ENTRY_NONE && !out.valid;
  assign out_count_o = out.count;

endmodule
