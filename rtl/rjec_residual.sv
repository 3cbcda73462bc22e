// Bilinear residual correction from the four grid nodes around the jet.
module rjec_residual
  import rjec_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the control bits, the bin, the two weights and u_cell are used.
    // verilator lint_off UNUSEDSIGNAL
    input  beat_t                           beat_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [     GridWidth-1:0] residual_o,
    // Grid values are 16 bits wide, so the top bits of wdata are unused.
    // verilator lint_off UNUSEDSIGNAL
    input  table_req_t                      table_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [TableDataWidth-1:0] table_rdata_o
);

  `include "rjec_assert.svh"

  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned RowWidth = $clog2(GridEta);
  localparam int unsigned ColumnWidth = $clog2(GridLogPt);
  localparam int unsigned HalfRowWidth = RowWidth - 1;
  localparam int unsigned HalfColumnWidth = ColumnWidth - 1;
  localparam int unsigned BankAddrWidth = HalfRowWidth + HalfColumnWidth;
  localparam int unsigned BankDepth = 2 ** BankAddrWidth;
  localparam int unsigned DeltaWidth = GridWidth + 1;
  localparam int unsigned ProductWidth = WeightWidth + 1 + DeltaWidth;
  localparam int unsigned LerpDepth = 6;  // read, corners, two lerps of multiply and add
  localparam int unsigned EtaMultiplyStage = 2;
  localparam int unsigned LogPtMultiplyStage = 5;
  localparam int unsigned PadDepth = ResidualLatency - LerpDepth;

  localparam logic [BinWidth-1:0] LastBin = BinWidth'(NumBins - 1);
  localparam logic [RowWidth-1:0] LastCellRow = RowWidth'(GridEta - 2);
  localparam logic [ColumnWidth-1:0] LastCellColumn = ColumnWidth'(GridLogPt - 2);

  // CELL AND BANK ADDRESSES
  // Bank {row parity, column parity} holds node (i, j) at {i[5:1], j[4:1]}. Of the
  // rows i and i + 1 of a cell, the odd one is at i >> 1 and the even one at (i + 1) >> 1,
  // which is (i >> 1) + i[0].
  logic read_jet;
  logic [RowWidth-1:0] row;
  logic [ColumnWidth-1:0] column;
  logic [HalfRowWidth-1:0] even_row_half;
  logic [HalfRowWidth-1:0] odd_row_half;
  logic [HalfColumnWidth-1:0] even_column_half;
  logic [HalfColumnWidth-1:0] odd_column_half;

  assign read_jet         = beat_i.valid && !beat_i.is_end;
  assign row              = (beat_i.bin == LastBin) ? LastCellRow : beat_i.bin;
  assign column           = beat_i.u_cell;
  assign odd_row_half     = row[RowWidth-1:1];
  assign even_row_half    = odd_row_half + HalfRowWidth'(row[0]);
  assign odd_column_half  = column[ColumnWidth-1:1];
  assign even_column_half = odd_column_half + HalfColumnWidth'(column[0]);

  // GRID BANKS
  logic table_hit;
  logic [RowWidth-1:0] table_row;
  logic [ColumnWidth-1:0] table_column;
  logic [BankWidth-1:0] table_bank;
  logic [BankAddrWidth-1:0] table_bank_addr;
  logic table_read_q;
  logic [BankWidth-1:0] table_bank_q;
  logic [GridWidth-1:0] bank_data[NumBanks];

  assign table_hit = (table_req_i.id == TBL_RESIDUAL) && (table_req_i.we || table_req_i.re);
  assign table_row = table_req_i.addr[RowWidth+ColumnWidth-1:ColumnWidth];
  assign table_column = table_req_i.addr[ColumnWidth-1:0];
  assign table_bank = {table_row[0], table_column[0]};
  assign table_bank_addr = {table_row[RowWidth-1:1], table_column[ColumnWidth-1:1]};

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam logic [BankWidth-1:0] BankIndex = bank;
    localparam bit RowOdd = BankIndex[1];
    localparam bit ColumnOdd = BankIndex[0];

    logic load;
    logic [BankAddrWidth-1:0] read_addr;

    assign load = table_hit && (table_bank == BankIndex);
    assign read_addr = {
      RowOdd ? odd_row_half : even_row_half, ColumnOdd ? odd_column_half : even_column_half
    };

    rjec_ram_sp #(
        .Depth(BankDepth),
        .Width(GridWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (load || read_jet),
        .we_i   (load && table_req_i.we),
        .addr_i (load ? table_bank_addr : read_addr),
        .wdata_i(table_req_i.wdata[GridWidth-1:0]),
        .rdata_o(bank_data[bank])
    );

    `RJEC_ASSERT_NEVER(LoadMeetsRead_A, load && read_jet)
  end

  // TABLE READ RETURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_q <= 1'b0;
      table_bank_q <= '0;
    end else begin
      table_read_q <= table_hit && table_req_i.re && !table_req_i.we;
      table_bank_q <= table_bank;
    end
  end

  assign table_rdata_o = table_read_q ? TableDataWidth'(bank_data[table_bank_q]) : '0;

  // CONTROL PIPELINE
  logic [LerpDepth-1:0] jet_q;  // bit k holds the beat k + 1 stages in

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_q <= '0;
    end else begin
      jet_q <= {jet_q[LerpDepth-2:0], read_jet};
    end
  end

  // WEIGHTS
  logic [WeightWidth-1:0] eta_weight;
  logic [WeightWidth-1:0] logpt_weight;

  rjec_delay #(
      .Width(WeightWidth),
      .Depth(EtaMultiplyStage)
  ) u_eta_weight_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(beat_i.eta_weight),
      .data_o(eta_weight)
  );

  rjec_delay #(
      .Width(WeightWidth),
      .Depth(LogPtMultiplyStage)
  ) u_logpt_weight_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(beat_i.u_weight),
      .data_o(logpt_weight)
  );

  // CORNERS
  // corner[d][e] is node (i + d, j + e), found in the bank of its own parities.
  logic row_odd_q;
  logic column_odd_q;
  logic [GridWidth-1:0] corner[2][2];
  logic [GridWidth-1:0] corner_base_q[2];
  logic signed [DeltaWidth-1:0] corner_delta_q[2];

  always_ff @(posedge clk_i) begin
    row_odd_q    <= row[0];
    column_odd_q <= column[0];
  end

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned e = 0; e < 2; e++) begin
        corner[d][e] = bank_data[{row_odd_q^d[0], column_odd_q^e[0]}];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < 2; e++) begin
      corner_base_q[e]  <= corner[0][e];
      corner_delta_q[e] <= signed'(DeltaWidth'(corner[1][e]) - DeltaWidth'(corner[0][e]));
    end
  end

  // ETA LERPS
  // A lerp with a weight of at most 1.0 stays between its end points, so only the
  // low 16 bits of each weighted step are kept and the sum wraps to the exact result.
  logic signed [WeightWidth:0] eta_weight_signed;
  logic [GridWidth-1:0] eta_base_q[2];
  logic [GridWidth-1:0] eta_step_q[2];
  logic [GridWidth-1:0] eta_lerp_q[2];

  assign eta_weight_signed = signed'({1'b0, eta_weight});

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < 2; e++) begin
      eta_base_q[e] <= corner_base_q[e];
      eta_step_q[e] <= unsigned'(GridWidth'(
          (ProductWidth'(eta_weight_signed) * ProductWidth'(corner_delta_q[e])) >>> WeightFrac));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < 2; e++) begin
      eta_lerp_q[e] <= eta_base_q[e] + eta_step_q[e];
    end
  end

  // LOG-PT LERP
  logic signed [WeightWidth:0] logpt_weight_signed;
  logic [GridWidth-1:0] logpt_base_q;
  logic signed [DeltaWidth-1:0] logpt_delta_q;
  logic [GridWidth-1:0] logpt_lerp_base_q;
  logic [GridWidth-1:0] logpt_step_q;
  logic [GridWidth-1:0] result;

  always_ff @(posedge clk_i) begin
    logpt_base_q  <= eta_lerp_q[0];
    logpt_delta_q <= signed'(DeltaWidth'(eta_lerp_q[1]) - DeltaWidth'(eta_lerp_q[0]));
  end

  assign logpt_weight_signed = signed'({1'b0, logpt_weight});

  always_ff @(posedge clk_i) begin
    logpt_lerp_base_q <= logpt_base_q;
    logpt_step_q <= unsigned'(GridWidth'(
        (ProductWidth'(logpt_weight_signed) * ProductWidth'(logpt_delta_q)) >>> WeightFrac));
  end

  // Non-jet beats give zero, so the output stays known after reset.
  assign result = jet_q[LerpDepth-1] ? logpt_lerp_base_q + logpt_step_q : '0;

  // OUTPUT PAD
  rjec_delay #(
      .Width(GridWidth),
      .Depth(PadDepth),
      .Reset(1'b1)
  ) u_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(result),
      .data_o(residual_o)
  );

  // ASSERTIONS
  logic input_in_range;

  assign input_in_range = (beat_i.eta_weight <= WeightOne) && (beat_i.u_weight <= WeightOne)
      && (beat_i.u_cell <= LastCellColumn);

  `RJEC_ASSERT(InputInRange_A, read_jet |-> input_in_range)
  `RJEC_ASSERT_KNOWN(ResidualKnown_A, residual_o)
  `RJEC_ASSERT_KNOWN(TableRdataKnown_A, table_rdata_o)

`ifndef SYNTHESIS
  // CORNER RANGE CHECK
  logic [GridWidth-1:0] read_min;
  logic [GridWidth-1:0] read_max;
  logic [2*GridWidth-1:0] range_q;
  logic [GridWidth-1:0] output_min;
  logic [GridWidth-1:0] output_max;
  logic output_jet;

  always_comb begin
    read_min = bank_data[0];
    read_max = bank_data[0];
    for (int unsigned bank = 1; bank < NumBanks; bank++) begin
      if (bank_data[bank] < read_min) begin
        read_min = bank_data[bank];
      end
      if (bank_data[bank] > read_max) begin
        read_max = bank_data[bank];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    range_q <= {read_max, read_min};
  end

  rjec_delay #(
      .Width(2 * GridWidth),
      .Depth(ResidualLatency - 2)
  ) u_range_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(range_q),
      .data_o({output_max, output_min})
  );

  rjec_delay #(
      .Width(1),
      .Depth(PadDepth),
      .Reset(1'b1)
  ) u_jet_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(jet_q[LerpDepth-1]),
      .data_o(output_jet)
  );

  `RJEC_ASSERT(ResidualInCornerRange_A,
               output_jet |-> (residual_o >= output_min) && (residual_o <= output_max))
`endif

endmodule
