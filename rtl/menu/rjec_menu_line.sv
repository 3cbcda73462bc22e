// Decision line of the menu, which holds each record by its header's edge and sends it at h + L.
`include "rjec_assert.svh"

module rjec_menu_line
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  line_write_t                   write_i,
    input  logic                          header_i,
    input  logic        [  TimeWidth-1:0] cycle_i,
    output logic                          m_axis_dec_tvalid_o,
    output logic        [RecordWidth-1:0] m_axis_dec_tdata_o,
    output logic        [    BxWidth-1:0] m_axis_dec_tuser_o,
    output logic                          m_axis_dec_tlast_o
);

  localparam int unsigned RamWidth = 64;

  // Lags behind the cycle count held in the same cycle
  localparam int unsigned MarkLag = PathOffset;  // header bit loaded at h + 2
  localparam int unsigned ReadLag = OutputLatency - 3;  // RAM reads at h + L - 2

  if (SlotCycles + CountOffset + 2 >= OutputLatency || OutputLatency > LineDepth)
  begin : g_schedule_check
    $error("a record is not written before its entry is read");
  end

  // RECORD HALVES
  // The lower RAM holds the passed and fired bits, the upper one the header
  // fields, flags and decision bits. The record's zero fields are not stored.
  typedef struct packed {
    algo_bits_t passed;
    algo_bits_t fired;
  } lower_t;

  typedef struct packed {
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic                        restart;
    event_flags_t                flags;
    logic                        evaluated;
    logic                        accept;
  } upper_t;

  lower_t write_lower;
  upper_t write_upper;

  always_comb begin
    write_lower.passed       = write_i.record.passed;
    write_lower.fired        = write_i.record.fired;
    write_upper.bx           = write_i.record.bx;
    write_upper.event_number = write_i.record.event_number;
    write_upper.restart      = write_i.record.restart;
    write_upper.flags        = write_i.record.flags;
    write_upper.evaluated    = write_i.record.evaluated;
    write_upper.accept       = write_i.record.accept;
  end

  // ADDRESSES
  // Each register loads the count one edge early, so it subtracts one less
  // than its lag. The reset values match the count of 0 held in reset.
  line_addr_t mark_addr_q;
  line_addr_t read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_addr_q <= line_addr_t'(LineDepth - MarkLag);
      read_addr_q <= line_addr_t'(LineDepth - ReadLag);
    end else begin
      mark_addr_q <= line_addr_t'(cycle_i - TimeWidth'(MarkLag - 1));
      read_addr_q <= line_addr_t'(cycle_i - TimeWidth'(ReadLag - 1));
    end
  end

  // EXPECTED BITS
  // Set by the header and cleared by the read of the entry. The entry's next
  // header comes 128 edges after the last, well after the read.
  logic [LineDepth-1:0] expected_q;
  logic                 read_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else begin
      for (int unsigned k = 0; k < LineDepth; k++) begin
        if (header_i && mark_addr_q == line_addr_t'(k)) begin
          expected_q[k] <= 1'b1;
        end else if (read_addr_q == line_addr_t'(k)) begin
          expected_q[k] <= 1'b0;
        end
      end
    end
  end

  assign read_valid = expected_q[read_addr_q];

  // RECORD MEMORY
  logic [RamWidth-1:0] read_lower;
  // The upper RAM's top bits are written as zero and never read.
  // verilator lint_off UNUSEDSIGNAL
  logic [RamWidth-1:0] read_upper;
  // verilator lint_on UNUSEDSIGNAL

  rjec_ram_1r1w #(
      .Depth(LineDepth),
      .Width(RamWidth)
  ) u_ram_lower (
      .clk_i       (clk_i),
      .write_en_i  (write_i.valid),
      .write_addr_i(write_i.addr),
      .write_data_i(RamWidth'(write_lower)),
      .read_en_i   (read_valid),
      .read_addr_i (read_addr_q),
      .read_data_o (read_lower)
  );

  rjec_ram_1r1w #(
      .Depth(LineDepth),
      .Width(RamWidth)
  ) u_ram_upper (
      .clk_i       (clk_i),
      .write_en_i  (write_i.valid),
      .write_addr_i(write_i.addr),
      .write_data_i(RamWidth'(write_upper)),
      .read_en_i   (read_valid),
      .read_addr_i (read_addr_q),
      .read_data_o (read_upper)
  );

  // READ RECORD
  logic    read_valid_q;
  lower_t  lower;
  upper_t  upper;
  record_t read_record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
    end
  end

  assign lower = lower_t'(read_lower);
  assign upper = upper_t'(read_upper[$bits(upper_t)-1:0]);

  always_comb begin
    read_record              = '0;
    read_record.bx           = upper.bx;
    read_record.event_number = upper.event_number;
    read_record.restart      = upper.restart;
    read_record.flags        = upper.flags;
    read_record.evaluated    = upper.evaluated;
    read_record.accept       = upper.accept;
    read_record.passed       = lower.passed;
    read_record.fired        = lower.fired;
  end

  // OUTPUT REGISTERS
  logic                   tvalid_q;
  logic [RecordWidth-1:0] tdata_q;
  logic [    BxWidth-1:0] tuser_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
    end else begin
      tvalid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tdata_q <= read_valid_q ? RecordWidth'(read_record) : '0;
    tuser_q <= read_valid_q ? upper.bx : '0;
  end

  assign m_axis_dec_tvalid_o = tvalid_q;
  assign m_axis_dec_tdata_o  = tdata_q;
  assign m_axis_dec_tuser_o  = tuser_q;
  assign m_axis_dec_tlast_o  = tvalid_q;

  // ASSERTIONS
  // A write at h + w finds the read address L - 2 - w entries behind its own.
  localparam line_addr_t EarliestGap = line_addr_t'(OutputLatency - 2 - (1 + CountOffset));
  localparam line_addr_t LatestGap = line_addr_t'(OutputLatency - 2 - (SlotCycles + CountOffset));

  line_addr_t write_gap;

  assign write_gap = write_i.addr - read_addr_q;

  `RJEC_ASSERT(MarkTrailsCount_A, mark_addr_q == line_addr_t'(cycle_i - TimeWidth'(MarkLag)))
  `RJEC_ASSERT(ReadTrailsCount_A, read_addr_q == line_addr_t'(cycle_i - TimeWidth'(ReadLag)))
  `RJEC_ASSERT_KNOWN(HeaderKnown_A, header_i)
  `RJEC_ASSERT_KNOWN(WriteValidKnown_A, write_i.valid)
  `RJEC_ASSERT_KNOWN(WriteKnown_A, write_i.valid ? write_i : '0)
  `RJEC_ASSERT_KNOWN(OutputValidKnown_A, m_axis_dec_tvalid_o)
  `RJEC_ASSERT_KNOWN(OutputKnown_A,
                     m_axis_dec_tvalid_o ? {m_axis_dec_tdata_o, m_axis_dec_tuser_o} : '0)
  `RJEC_ASSERT_NEVER(
      WriteReservedBits_A,
      write_i.valid && (write_i.record.reserved_high != '0 || write_i.record.reserved_low != '0))
  `RJEC_ASSERT_NEVER(MarkOnExpected_A, header_i && expected_q[mark_addr_q])
  `RJEC_ASSERT(WriteOnExpected_A, write_i.valid |-> expected_q[write_i.addr])
  `RJEC_ASSERT_NEVER(WriteMeetsRead_A, write_i.valid && write_i.addr == read_addr_q)

  `RJEC_COVER(RecordsBackToBack_C, read_valid ##1 read_valid)
  `RJEC_COVER(EarliestWrite_C, write_i.valid && write_gap == EarliestGap)
  `RJEC_COVER(LatestWrite_C, write_i.valid && write_gap == LatestGap)

`ifndef SYNTHESIS
  // WRITE CHECK
  // One bit per entry, set by the write and cleared by the read, for the
  // checks only.
  logic [LineDepth-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned k = 0; k < LineDepth; k++) begin
        if (write_i.valid && write_i.addr == line_addr_t'(k)) begin
          written_q[k] <= 1'b1;
        end else if (read_addr_q == line_addr_t'(k)) begin
          written_q[k] <= 1'b0;
        end
      end
    end
  end

  `RJEC_ASSERT(WrittenBeforeRead_A, read_valid |-> written_q[read_addr_q])
  `RJEC_ASSERT_NEVER(WriteOnWaiting_A, write_i.valid && written_q[write_i.addr])
`endif

endmodule
