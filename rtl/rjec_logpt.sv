// Log2 of the subtracted pt, knot segment, Horner variable and residual log-pt cell.
`include "rjec_assert.svh"

// The assertions read rst_ni in their disable condition, which is not a synchronous use.
// verilator lint_off SYNCASYNCNET
module rjec_logpt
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

  localparam int unsigned ExponentWidth = $clog2(PtWidth);
  localparam int unsigned MantissaIndexWidth = 10;
  localparam int unsigned MantissaWidth = LogPtWidth - ExponentWidth;
  localparam int unsigned KnotSelectWidth = 3;
  localparam int unsigned KnotRowWidth = $clog2(NumBins);
  localparam int unsigned SegmentWidth = $clog2(NumSegments);
  localparam int unsigned SegmentCountWidth = SegmentWidth + 1;
  localparam int unsigned CellWidth = 5;
  localparam logic [CellWidth-1:0] TopCell = '1;
  localparam logic [CellWidth-1:0] LastCell = TopCell - 1'b1;

  // BEAT DELAY
  beat_t beat_s1;
  beat_t beat_s2;
  beat_t beat_s5;
  beat_t beat_d;

  rjec_beat_delay #(
      .Depth(1)
  ) u_delay_s1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_i),
      .beat_o(beat_s1)
  );

  rjec_beat_delay #(
      .Depth(1)
  ) u_delay_s2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_s1),
      .beat_o(beat_s2)
  );

  rjec_beat_delay #(
      .Depth(3)
  ) u_delay_s5 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat_i(beat_s2),
      .beat_o(beat_s5)
  );

  // KNOT RAMS
  // The datapath reads the knots of the beat in stage 2, so they arrive
  // together with its log-pt in stage 3.
  logic [KnotSelectWidth-1:0] loader_knot;
  logic [KnotRowWidth-1:0] loader_row;
  logic knot_hit;
  logic datapath_read;
  logic [NumKnots-1:0] loader_en;
  logic [KnotWidth-1:0] knot[NumKnots];
  logic read_pending_q;
  logic [KnotSelectWidth-1:0] read_knot_q;

  assign loader_knot = table_req_i.addr[KnotSelectWidth-1:0];
  assign loader_row = table_req_i.addr[KnotSelectWidth+:KnotRowWidth];
  assign knot_hit = table_req_i.id == TBL_KNOT
      && table_req_i.addr < TableAddrWidth'(NumBins << KnotSelectWidth)
      && loader_knot < KnotSelectWidth'(NumKnots);
  assign datapath_read = beat_s2.valid && !beat_s2.is_end;

  for (genvar m = 0; m < NumKnots; m++) begin : g_knot
    logic en;
    logic [KnotRowWidth-1:0] addr;

    assign loader_en[m] = knot_hit && (table_req_i.we || table_req_i.re)
        && loader_knot == KnotSelectWidth'(unsigned'(m));
    assign en = loader_en[m] || datapath_read;
    assign addr = loader_en[m] ? loader_row : beat_s2.bin;

    rjec_ram_sp #(
        .Depth(NumBins),
        .Width(KnotWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en),
        .we_i   (loader_en[m] && table_req_i.we),
        .addr_i (addr),
        .wdata_i(table_req_i.wdata[KnotWidth-1:0]),
        .rdata_o(knot[m])
    );

    `RJEC_ASSERT_NEVER(KnotPortShared_A, loader_en[m] && datapath_read)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_knot_q <= '0;
    end else begin
      read_pending_q <= knot_hit && table_req_i.re && !table_req_i.we;
      read_knot_q <= loader_knot;
    end
  end

  always_comb begin
    table_rdata_o = '0;
    if (read_pending_q) begin
      table_rdata_o[KnotWidth-1:0] = knot[read_knot_q];
    end
  end

  // STAGE 1 LEADING ONE
  logic [PtWidth-1:0] pt_s0;
  logic [ExponentWidth-1:0] exponent_d;
  logic [ExponentWidth-1:0] exponent_s1_q;

  assign pt_s0 = beat_i.pt_sub;

  always_comb begin
    exponent_d = '0;
    for (int unsigned i = 1; i < PtWidth; i++) begin
      if (pt_s0[i]) begin
        exponent_d = ExponentWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    exponent_s1_q <= exponent_d;
  end

  // STAGE 2 NORMALIZATION
  // The leading one and the bits below the table index are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [PtWidth-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [MantissaIndexWidth-1:0] mantissa_index_q;
  logic [ExponentWidth-1:0] exponent_s2_q;
  logic zero_s2_q;

  // The shift is 15 - exponent, which is the leading-zero count.
  assign normalized = beat_s1.pt_sub << ~exponent_s1_q;

  always_ff @(posedge clk_i) begin
    mantissa_index_q <= normalized[PtWidth-2-:MantissaIndexWidth];
    exponent_s2_q <= exponent_s1_q;
    zero_s2_q <= beat_s1.pt_sub == '0;
  end

  // STAGE 3 MANTISSA TABLE
  logic [MantissaWidth-1:0] mantissa;
  logic [LogPtWidth-1:0] log_pt_d;
  logic [LogPtWidth-1:0] log_pt_s3_q;

  rjec_mantissa_rom u_mantissa_rom (
      .index_i(mantissa_index_q),
      .value_o(mantissa)
  );

  assign log_pt_d = zero_s2_q ? '0 : {exponent_s2_q, mantissa};

  always_ff @(posedge clk_i) begin
    log_pt_s3_q <= log_pt_d;
  end

  // STAGE 4 CLAMP TO THE KNOTS
  logic [KnotWidth-1:0] clamped_d;
  logic [KnotWidth-1:0] clamped_s4_q;
  logic [KnotWidth-1:0] knot_s4_q[NumSegments];
  logic [LogPtWidth-1:0] log_pt_s4_q;

  always_comb begin
    if (log_pt_s3_q < knot[0]) begin
      clamped_d = knot[0];
    end else if (log_pt_s3_q > knot[NumKnots-1]) begin
      clamped_d = knot[NumKnots-1];
    end else begin
      clamped_d = log_pt_s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    clamped_s4_q <= clamped_d;
    log_pt_s4_q  <= log_pt_s3_q;
    for (int unsigned s = 0; s < NumSegments; s++) begin
      knot_s4_q[s] <= knot[s];
    end
  end

  // STAGE 5 SEGMENT
  logic [SegmentCountWidth-1:0] segment_count;
  logic [SegmentWidth-1:0] segment_s5_q;
  logic [KnotWidth-1:0] base_knot_s5_q;
  logic [KnotWidth-1:0] clamped_s5_q;
  logic [LogPtWidth-1:0] log_pt_s5_q;

  always_comb begin
    segment_count = '0;
    for (int unsigned s = 1; s < NumSegments; s++) begin
      segment_count = segment_count + SegmentCountWidth'(knot_s4_q[s] <= clamped_s4_q);
    end
  end

  always_ff @(posedge clk_i) begin
    segment_s5_q <= segment_count[SegmentWidth-1:0];
    base_knot_s5_q <= knot_s4_q[segment_count[SegmentWidth-1:0]];
    clamped_s5_q <= clamped_s4_q;
    log_pt_s5_q <= log_pt_s4_q;
  end

  // STAGE 6 HORNER VARIABLE AND RESIDUAL CELL
  logic signed [HornerXWidth-1:0] horner_x;
  logic [CellWidth-1:0] u_cell;
  logic [WeightWidth-1:0] u_weight;

  assign horner_x = signed'(HornerXWidth'(clamped_s5_q) - HornerXWidth'(base_knot_s5_q));

  // u = 2 log_pt, so its integer part is the top five bits of log_pt.
  always_comb begin
    if (log_pt_s5_q[LogPtWidth-1-:CellWidth] == TopCell) begin
      u_cell   = LastCell;
      u_weight = WeightOne;
    end else begin
      u_cell   = log_pt_s5_q[LogPtWidth-1-:CellWidth];
      u_weight = {1'b0, log_pt_s5_q[WeightFrac-2:0], 1'b0};
    end
  end

  always_comb begin
    beat_d = beat_s5;
    if (beat_s5.valid && !beat_s5.is_end) begin
      beat_d.log_pt   = log_pt_s5_q;
      beat_d.coef_row = {beat_s5.bin, segment_s5_q};
      beat_d.horner_x = horner_x;
      beat_d.u_cell   = u_cell;
      beat_d.u_weight = u_weight;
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
  logic jet_out;

  assign jet_out = beat_o.valid && !beat_o.is_end;

  `RJEC_ASSERT_KNOWN(BeatControlKnown_A, {beat_o.valid, beat_o.is_end})
  `RJEC_ASSERT_NEVER(UWeightRange_A, jet_out && beat_o.u_weight > WeightOne)
  `RJEC_ASSERT_NEVER(SegmentRange_A, segment_count > SegmentCountWidth'(NumSegments - 1))

endmodule
