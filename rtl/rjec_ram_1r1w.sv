// RAM with one write port and one registered read port, on the ASAP7 register file where it fits.
module rjec_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 write_en_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic                 read_en_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

`ifdef RJEC_ASAP7_MACROS
  localparam bit UseRegfile128x64 = (Depth == 128) && (Width == 64);
`else
  localparam bit UseRegfile128x64 = 1'b0;
`endif

  if (UseRegfile128x64) begin : g_regfile128x64
`ifdef RJEC_ASAP7_MACROS
    // The Liberty file states no polarity for the enables or the mask. All
    // three are taken as active high, because no pin name ends in _n and the
    // write data's power is given for (wen_in) and its negation. The
    // platform's Verilog model of this macro has other pins and is not used.
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_en_i),
        .wen_in   (write_en_i),
        .raddr_in (read_addr_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in ({Width{1'b1}}),
        .rdata_out(read_data_o)
    );
`endif
  end else begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_en_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    // The read register holds its value while the read port is idle.
    always_ff @(posedge clk_i) begin
      if (read_en_i) begin
        read_data_q <= mem_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;
  end

`ifndef SYNTHESIS
  // The wrapper has no reset, so these checks are immediate and start once
  // the enables are known. A read of the address written at the same edge
  // has no defined result in the macro.
  always_ff @(posedge clk_i) begin
    if (write_en_i === 1'b1) begin
      WriteAddressInRange_A :
      assert (32'(write_addr_i) < Depth)
      else $error("assertion %m failed");
    end
    if (read_en_i === 1'b1) begin
      ReadAddressInRange_A :
      assert (32'(read_addr_i) < Depth)
      else $error("assertion %m failed");
    end
    if (write_en_i === 1'b1 && read_en_i === 1'b1) begin
      NoReadOfWrittenAddress_A :
      assert (write_addr_i != read_addr_i)
      else $error("assertion %m failed");
    end
  end
`endif

endmodule
