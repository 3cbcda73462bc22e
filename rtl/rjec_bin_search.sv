// Eta bin search and eta interpolation weight, with the edge and inverse-width tables.
`include "rjec_assert.svh"

// The assertions read rst_ni in their disable condition, which is not a synchronous use.
// verilator lint_off SYNCASYNCNET
module rjec_bin_search
  import rjec_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  beat_t                            beat_i,
    output beat_t                            beat_o,
    // Only the low bits of the write data belong to this table.
    // verilator lint_off UNUSEDSIGNAL
    input  table_req_t                       table_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [TableDataWidth-1:0] table_rdata_o,
    output logic signed [     EdgeWidth-1:0] edge_low_o,
    output logic signed [     EdgeWidth-1:0] edge_high_o
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned EdgeIndexWidth = $clog2(NumEdges);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumBins / GroupSize;
  localparam int unsigned GroupCountWidth = $clog2(GroupSize + 1);
  localparam int unsigned DiffWidth = EdgeWidth + 1;
  localparam int unsigned ProductWidth = DiffWidth + InvWidthWidth + 1;
  localparam int unsigned WeightShift = 4;
  localparam logic [BinWidth-1:0] LastBin = BinWidth'(NumBins - 1);
  localparam logic signed [ProductWidth-1:0] WeightLimit = ProductWidth'(WeightOne);

  // TABLES
  logic signed [EdgeWidth-1:0] edge_q[NumEdges];
  logic [InvWidthWidth-1:0] inv_width_q[NumBins];
  logic [EdgeIndexWidth-1:0] edge_index;
  logic [BinWidth-1:0] inv_width_index;
  logic edge_hit;
  logic inv_width_hit;
  logic [TableDataWidth-1:0] rdata_d;
  logic [TableDataWidth-1:0] rdata_q;

  assign edge_index = table_req_i.addr[EdgeIndexWidth-1:0];
  assign inv_width_index = table_req_i.addr[BinWidth-1:0];
  assign edge_hit = table_req_i.id == TBL_EDGE && table_req_i.addr < TableAddrWidth'(NumEdges);
  assign inv_width_hit = table_req_i.id == TBL_INVWIDTH
      && table_req_i.addr < TableAddrWidth'(NumBins);

  always_ff @(posedge clk_i) begin
    if (edge_hit && table_req_i.we) begin
      edge_q[edge_index] <= signed'(table_req_i.wdata[EdgeWidth-1:0]);
    end
    if (inv_width_hit && table_req_i.we) begin
      inv_width_q[inv_width_index] <= table_req_i.wdata[InvWidthWidth-1:0];
    end
  end

  // Edges read back as their raw 12 bits, without sign extension.
  always_comb begin
    rdata_d = '0;
    if (edge_hit && table_req_i.re && !table_req_i.we) begin
      rdata_d[EdgeWidth-1:0] = unsigned'(edge_q[edge_index]);
    end
    if (inv_width_hit && table_req_i.re && !table_req_i.we) begin
      rdata_d[InvWidthWidth-1:0] = inv_width_q[inv_width_index];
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
  assign edge_low_o = edge_q[0];
  assign edge_high_o = edge_q[NumEdges-1];

  // BEAT DELAY
  beat_t beat_s2;
  beat_t beat_s4;
  beat_t beat_d;

  rjec_beat_delay #(
      .Depth(2)
  ) u_delay_s2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_i),
      .beat_o(beat_s2)
  );

  rjec_beat_delay #(
      .Depth(2)
  ) u_delay_s4 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_s2),
      .beat_o(beat_s4)
  );

  // STAGE 1 EDGE COMPARISONS AND GROUP COUNTS
  logic signed [EdgeWidth-1:0] eta_s0;
  logic [NumBins-1:0] at_or_above;
  logic [GroupCountWidth-1:0] group_count_d[NumGroups];
  logic [GroupCountWidth-1:0] group_count_q[NumGroups];

  assign eta_s0 = EdgeWidth'(signed'(beat_i.payload.jet.jet.eta));

  // Bit k-1 compares interior edge k. The top bit is padding for the last group.
  always_comb begin
    at_or_above = '0;
    for (int unsigned k = 1; k < NumBins; k++) begin
      at_or_above[k-1] = edge_q[k] <= eta_s0;
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_count_d[g] = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        group_count_d[g] = group_count_d[g] + GroupCountWidth'(at_or_above[g*GroupSize+i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_count_q <= group_count_d;
  end

  // STAGE 2 BIN
  logic [BinWidth-1:0] bin_d;
  logic [BinWidth-1:0] bin_s2_q;

  always_comb begin
    bin_d = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      bin_d = bin_d + BinWidth'(group_count_q[g]);
    end
  end

  always_ff @(posedge clk_i) begin
    bin_s2_q <= bin_d;
  end

  // STAGE 3 EDGE AND WIDTH SELECTION
  logic signed [EdgeWidth-1:0] eta_s2;
  logic signed [DiffWidth-1:0] diff_d;
  logic signed [DiffWidth-1:0] diff_q;
  logic [InvWidthWidth-1:0] inv_width_s3_q;
  logic [BinWidth-1:0] bin_s3_q;

  assign eta_s2 = EdgeWidth'(signed'(beat_s2.payload.jet.jet.eta));
  assign diff_d = DiffWidth'(eta_s2) - DiffWidth'(edge_q[EdgeIndexWidth'(bin_s2_q)]);

  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
    inv_width_s3_q <= inv_width_q[bin_s2_q];
    bin_s3_q <= bin_s2_q;
  end

  // STAGE 4 PRODUCT
  logic signed [ProductWidth-1:0] product_d;
  logic signed [ProductWidth-1:0] product_q;
  logic [BinWidth-1:0] bin_s4_q;

  assign product_d = ProductWidth'(diff_q) * ProductWidth'(signed'({1'b0, inv_width_s3_q}));

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
    bin_s4_q  <= bin_s3_q;
  end

  // STAGE 5 SHIFT AND CLAMP
  logic signed [ProductWidth-1:0] scaled;
  logic [WeightWidth-1:0] eta_weight;

  assign scaled = product_q >>> WeightShift;

  always_comb begin
    if (bin_s4_q == LastBin || scaled > WeightLimit) begin
      eta_weight = WeightOne;
    end else if (scaled < 0) begin
      eta_weight = '0;
    end else begin
      eta_weight = scaled[WeightWidth-1:0];
    end
  end

  always_comb begin
    beat_d = beat_s4;
    if (beat_s4.valid && !beat_s4.is_end) begin
      beat_d.bin = bin_s4_q;
      beat_d.eta_weight = eta_weight;
    end
  end

  rjec_beat_delay #(
      .Depth(BinLatency - 4)
  ) u_delay_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_d),
      .beat_o(beat_o)
  );

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(BeatControlKnown_A, {beat_o.valid, beat_o.is_end})
  `RJEC_ASSERT_NEVER(EtaWeightRange_A,
                     beat_o.valid && !beat_o.is_end && beat_o.eta_weight > WeightOne)

endmodule
