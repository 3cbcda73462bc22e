// One-port table RAM with a one-cycle read, mapped to ASAP7 macros where one fits.
module rjec_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 16,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef RJEC_ASAP7_MACROS
  localparam bit UseRam512x8 = (Depth == 512) && (Width % 8 == 0);
  localparam bit UseRam256x32 = (Depth == 256) && (Width <= 32);
`else
  localparam bit UseRam512x8 = 1'b0;
  localparam bit UseRam256x32 = 1'b0;
`endif

  if (UseRam512x8) begin : g_ram512x8
`ifdef RJEC_ASAP7_MACROS
    for (genvar slice = 0; slice < Width / 8; slice++) begin : g_slice
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[slice*8+:8]),
          .rd_out (rdata_o[slice*8+:8])
      );
    end
`endif
  end else if (UseRam256x32) begin : g_ram256x32
`ifdef RJEC_ASAP7_MACROS
    logic [31:0] wide_rdata;

    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (32'(wdata_i)),
        .rd_out (wide_rdata)
    );

    assign rdata_o = wide_rdata[Width-1:0];
`endif
  end else begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // A write leaves the read register as it was, as the macros do.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // The wrapper has no reset, so this check is immediate and starts once the
  // enable is known.
  always_ff @(posedge clk_i) begin
    if (en_i === 1'b1) begin
      AddressInRange_A :
      assert (32'(addr_i) < Depth)
      else $error("assertion %m failed");
    end
  end
`endif

endmodule
