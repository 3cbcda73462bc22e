// Release line of the jet tagger, which holds every entry for P edges.
`include "rjec_assert.svh"

module rjec_tag_release
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  line_entry_t entry_i,      // header or trailer at its write edge
    input  result_t     result_i,
    input  fate_write_t fate_i,
    output line_addr_t  line_addr_o,  // address written at the coming edge
    output line_read_t  read_o
);

  localparam line_addr_t ReadStart = line_addr_t'(LineDepth - ReleaseDelay);

  // ADDRESSES
  // Both pointers step at every edge, so the read trails the write by
  // exactly P edges.
  line_addr_t write_addr_q;
  line_addr_t read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= ReadStart;
    end else begin
      write_addr_q <= write_addr_q + LineAddrWidth'(1'b1);
      read_addr_q  <= read_addr_q + LineAddrWidth'(1'b1);
    end
  end

  assign line_addr_o = write_addr_q;

  // WRITE SELECT
  entry_kind_e                 write_kind;
  logic        [WordWidth-1:0] write_word;

  always_comb begin
    write_kind = entry_i.kind;
    write_word = entry_i.word;
    if (result_i.valid) begin
      write_kind = ENTRY_RESULT;
      write_word = result_word(result_i);
    end
  end

  // KIND TAGS
  // Every edge writes its tag, so an idle edge clears the entry left from
  // 128 edges earlier.
  entry_kind_e kind_q[LineDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < LineDepth; k++) begin
        kind_q[k] <= ENTRY_NONE;
      end
    end else begin
      kind_q[write_addr_q] <= write_kind;
    end
  end

  // FATE ARRAY
  // The read of an entry clears its written bit. The next fate for that
  // address belongs to a header transferred 128 edges later, so it never
  // meets the read.
  logic  fate_written_q[LineDepth];
  fate_t fate_q        [LineDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < LineDepth; k++) begin
        fate_written_q[k] <= 1'b0;
      end
    end else begin
      for (int unsigned k = 0; k < LineDepth; k++) begin
        if (fate_i.valid && fate_i.addr == line_addr_t'(k)) begin
          fate_written_q[k] <= 1'b1;
        end else if (read_addr_q == line_addr_t'(k)) begin
          fate_written_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fate_i.valid) begin
      fate_q[fate_i.addr] <= fate_i.fate;
    end
  end

  // ENTRY MEMORY
  entry_kind_e                 read_kind;
  logic        [WordWidth-1:0] read_word;

  assign read_kind = kind_q[read_addr_q];

  rjec_ram_1r1w #(
      .Depth(LineDepth),
      .Width(WordWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .write_en_i  (write_kind != ENTRY_NONE),
      .write_addr_i(write_addr_q),
      .write_data_i(write_word),
      .read_en_i   (read_kind != ENTRY_NONE),
      .read_addr_i (read_addr_q),
      .read_data_o (read_word)
  );

  // READ REGISTERS
  entry_kind_e read_kind_q;
  fate_t       read_fate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q <= ENTRY_NONE;
    end else begin
      read_kind_q <= read_kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_kind == ENTRY_HEADER) begin
      read_fate_q <= fate_q[read_addr_q];
    end
  end

  always_comb begin
    read_o      = '0;
    read_o.kind = read_kind_q;
    read_o.word = read_word;
    read_o.fate = read_fate_q;
  end

  // ASSERTIONS
  `RJEC_ASSERT(ReadTrailsWrite_A, read_addr_q == write_addr_q - LineAddrWidth'(ReleaseDelay))
  `RJEC_ASSERT_NEVER(ResultMeetsEntry_A, result_i.valid && entry_i.kind != ENTRY_NONE)
  `RJEC_ASSERT_NEVER(FrontSendsResult_A, entry_i.kind == ENTRY_RESULT)
  `RJEC_ASSERT(FateBeforeHeaderRead_A, read_kind == ENTRY_HEADER |-> fate_written_q[read_addr_q])
  `RJEC_ASSERT_NEVER(FateMeetsRead_A, fate_i.valid && fate_i.addr == read_addr_q)
  `RJEC_ASSERT_NEVER(SecondFate_A, fate_i.valid && fate_written_q[fate_i.addr])
  `RJEC_ASSERT_KNOWN(EntryKindKnown_A, entry_i.kind)
  `RJEC_ASSERT_KNOWN(ResultValidKnown_A, result_i.valid)
  `RJEC_ASSERT_KNOWN(FateValidKnown_A, fate_i.valid)
  `RJEC_ASSERT_KNOWN(WriteKnown_A, write_kind != ENTRY_NONE ? write_word : '0)
  `RJEC_ASSERT_KNOWN(ReadKindKnown_A, read_o.kind)
  `RJEC_ASSERT_KNOWN(ReadWordKnown_A, read_o.kind != ENTRY_NONE ? read_o.word : '0)
  `RJEC_ASSERT_KNOWN(ReadFateKnown_A, read_o.kind == ENTRY_HEADER ? read_o.fate : '0)

  `RJEC_COVER(HeaderRead_C, read_kind == ENTRY_HEADER)
  `RJEC_COVER(ResultWritten_C, result_i.valid)
  `RJEC_COVER(FateBeforeHeaderWrite_C,
              fate_i.valid && fate_i.addr - write_addr_q < LineAddrWidth'(EntryOffset))

endmodule
