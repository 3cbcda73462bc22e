// Pile-up offset subtraction with the per-bin factor table.
`include "rjec_assert.svh"

// The assertions read rst_ni in their disable condition, which is not a synchronous use.
// verilator lint_off SYNCASYNCNET
module rjec_pileup
  import rjec_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  beat_t                           beat_i,
    output beat_t                           beat_o,
    // Only the low bits of the write data belong to this table.
    // verilator lint_off UNUSEDSIGNAL
    input  table_req_t                      table_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [TableDataWidth-1:0] table_rdata_o
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned DensityWidth = RhoWidth + AreaWidth;
  localparam int unsigned ProductWidth = DensityWidth + FactorWidth;
  localparam int unsigned OffsetShift = 20;
  localparam int unsigned OffsetWidth = ProductWidth - OffsetShift + 1;
  localparam int unsigned DifferenceWidth = OffsetWidth + 1;

  // FACTOR TABLE
  logic [FactorWidth-1:0] factor_q[NumBins];
  logic [BinWidth-1:0] factor_index;
  logic factor_hit;
  logic [TableDataWidth-1:0] rdata_d;
  logic [TableDataWidth-1:0] rdata_q;

  assign factor_index = table_req_i.addr[BinWidth-1:0];
  assign factor_hit   = table_req_i.id == TBL_FACTOR && table_req_i.addr < TableAddrWidth'(NumBins);

  always_ff @(posedge clk_i) begin
    if (factor_hit && table_req_i.we) begin
      factor_q[factor_index] <= table_req_i.wdata[FactorWidth-1:0];
    end
  end

  always_comb begin
    rdata_d = '0;
    if (factor_hit && table_req_i.re && !table_req_i.we) begin
      rdata_d[FactorWidth-1:0] = factor_q[factor_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else begin
      rdata_q <= rdata_d;
    end
  end

  assign table_rdata_o = rdata_q;

  // BEAT DELAY
  beat_t beat_s3;
  beat_t beat_d;

  rjec_beat_delay #(
      .Depth(PileupLatency - 1)
  ) u_delay_s3 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_i),
      .beat_o(beat_s3)
  );

  // STAGE 1 RHO TIMES AREA AND FACTOR SELECTION
  logic [DensityWidth-1:0] density_d;
  logic [DensityWidth-1:0] density_q;
  logic [ FactorWidth-1:0] factor_s1_q;

  assign density_d = DensityWidth'(beat_i.payload.jet.rho) * DensityWidth'(beat_i.payload.jet.jet.area);

  always_ff @(posedge clk_i) begin
    density_q   <= density_d;
    factor_s1_q <= factor_q[beat_i.bin];
  end

  // STAGE 2 TIMES FACTOR
  logic [ProductWidth-1:0] product_d;
  logic [ProductWidth-1:0] product_q;

  assign product_d = ProductWidth'(density_q) * ProductWidth'(factor_s1_q);

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
  end

  // STAGE 3 ROUNDED OFFSET
  // Adding 2^19 before the shift only carries into the kept bits, so the
  // rounding is an increment by bit 19.
  logic [OffsetWidth-1:0] offset_d;
  logic [OffsetWidth-1:0] offset_q;

  assign offset_d = OffsetWidth'(product_q[ProductWidth-1:OffsetShift])
      + OffsetWidth'(product_q[OffsetShift-1]);

  always_ff @(posedge clk_i) begin
    offset_q <= offset_d;
  end

  // STAGE 4 SUBTRACTION
  logic [PtWidth-1:0] pt;
  logic [DifferenceWidth-1:0] difference;
  logic [PtWidth-1:0] pt_sub;
  logic sub_zero;

  assign pt = beat_s3.payload.jet.jet.pt;
  assign difference = DifferenceWidth'(pt) - DifferenceWidth'(offset_q);

  always_comb begin
    if (pt == PtSaturated) begin
      pt_sub = PtSaturated;
    end else if (difference[DifferenceWidth-1]) begin
      pt_sub = '0;
    end else begin
      pt_sub = difference[PtWidth-1:0];
    end
  end

  assign sub_zero = pt_sub == '0 && pt != '0;

  always_comb begin
    beat_d = beat_s3;
    if (beat_s3.valid && !beat_s3.is_end) begin
      beat_d.pt_sub   = pt_sub;
      beat_d.sub_zero = sub_zero;
    end
  end

  rjec_beat_delay #(
      .Depth(1)
  ) u_delay_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_d),
      .beat_o(beat_o)
  );

  // ASSERTIONS
  logic unsaturated_jet_out;

  assign unsaturated_jet_out = beat_o.valid && !beat_o.is_end
      && beat_o.payload.jet.jet.pt != PtSaturated;

  `RJEC_ASSERT_KNOWN(BeatControlKnown_A, {beat_o.valid, beat_o.is_end})
  `RJEC_ASSERT_NEVER(PtSubAbovePt_A,
                     unsaturated_jet_out && beat_o.pt_sub > beat_o.payload.jet.jet.pt)

endmodule
