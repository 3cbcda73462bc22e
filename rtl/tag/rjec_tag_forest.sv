// Forest of the jet tagger: sixteen lanes of four trees, the leaf sum, the score and its working points.
`include "rjec_assert.svh"

module rjec_tag_forest
  import rjec_tag_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  jet_t                                  jet_i,
    input  logic signed    [       BiasWidth-1:0] bias_i,
    input  working_point_t [NumWorkingPoints-1:0] working_points_i,
    input  table_write_t                          table_write_i,
    input  table_addr_t                           table_read_addr_i,
    output logic           [  TableDataWidth-1:0] table_read_data_o,
    output result_t                               result_o,
    output logic                                  busy_o
);

  localparam int unsigned LaneWidth = $clog2(NumLanes);
  localparam int unsigned LanesPerGroup = 4;
  localparam int unsigned NumGroups = NumLanes / LanesPerGroup;

  // Edge at which each step loads its register, counted from the edge s at
  // which the jet is sampled. Slot k runs k edges behind slot 0.
  localparam int unsigned StagesPerLevel = 2;
  localparam int unsigned LeafStage = 1 + TreeDepth * StagesPerLevel;
  localparam int unsigned SumStages = 2;  // registers of rjec_tag_leaf_sum
  localparam int unsigned SumStage = LeafStage + SumStages;
  localparam int unsigned AccumulateStage = SumStage + 1;
  localparam int unsigned CompareStage = AccumulateStage + NumSlots;
  localparam int unsigned PadStages = ForestLatency - 1 - CompareStage;

  if (CompareStage + 1 > ForestLatency) begin : g_latency_check
    $error("forest pipeline is longer than ForestLatency");
  end

  // JET
  // start_q[i] is set in the cycle after edge s + i, up to the compare.
  logic     [CompareStage-1:0] start_q;
  feature_t [ NumFeatures-1:0] jet_features_q;
  logic     [   SlotWidth-1:0] root_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[CompareStage-2:0], jet_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    jet_features_q <= jet_i.features;
  end

  // Spacing of four keeps at most one of the first four stages set.
  always_comb begin
    root_slot = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (start_q[slot]) begin
        root_slot = SlotWidth'(slot);
      end
    end
  end

  // FEATURE COPIES
  // Each group of four lanes has its own copy of the features at each level,
  // loaded when slot 0 reaches the level's compare and held for the four slots.
  feature_t [NumGroups-1:0][TreeDepth-1:0][NumFeatures-1:0] features_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      if (start_q[0]) begin
        features_q[group][0] <= jet_features_q;
      end
      for (int unsigned level = 1; level < TreeDepth; level++) begin
        if (start_q[StagesPerLevel*level]) begin
          features_q[group][level] <= features_q[group][level-1];
        end
      end
    end
  end

  // LANES
  logic [NumLanes-1:0][     LeafWidth-1:0] leaves;
  logic [NumLanes-1:0][TableDataWidth-1:0] lane_read_data;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic write_valid;

    // verilog_format: off (Verible wraps inside $unsigned here)
    assign write_valid = table_write_i.valid
        && table_write_i.addr.tree[LaneWidth-1:0] == LaneWidth'($unsigned(lane));
    // verilog_format: on

    rjec_tag_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slot_i       (root_slot),
        .features_i   (features_q[lane/LanesPerGroup]),
        .leaf_o       (leaves[lane]),
        .write_valid_i(write_valid),
        .write_leaf_i (table_write_i.addr.leaf),
        .write_slot_i (table_write_i.addr.tree[TreeWidth-1-:SlotWidth]),
        .write_entry_i(table_write_i.addr.entry),
        .write_data_i (table_write_i.data),
        .read_leaf_i  (table_read_addr_i.leaf),
        .read_slot_i  (table_read_addr_i.tree[TreeWidth-1-:SlotWidth]),
        .read_entry_i (table_read_addr_i.entry),
        .read_data_o  (lane_read_data[lane])
    );
  end

  // The lanes are merged as an AND-OR of one-hot hits, not by an indexed
  // select, because synthesis then builds a shorter path from the address
  // port to the data port, the tightest path of the forest.
  always_comb begin
    table_read_data_o = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (table_read_addr_i.tree[LaneWidth-1:0] == LaneWidth'(lane)) begin
        table_read_data_o = table_read_data_o | lane_read_data[lane];
      end
    end
  end

  // LEAF SUM
  logic                         sum_valid;
  logic                         sum_first;
  logic signed [ScoreWidth-1:0] slot_sum;

  rjec_tag_leaf_sum u_leaf_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (|start_q[LeafStage+:NumSlots]),
      .first_i (start_q[LeafStage]),
      .leaves_i(leaves),
      .valid_o (sum_valid),
      .first_o (sum_first),
      .sum_o   (slot_sum)
  );

  // SCORE
  // The score loads at every edge and needs no hold. Slot 3's total is compared
  // at the edge at which a jet four edges behind loads its slot 0 on the bias.
  logic signed [ScoreWidth-1:0] score_d;
  logic signed [ScoreWidth-1:0] score_q;

  assign score_d = (sum_first ? ScoreWidth'(bias_i) : score_q) + slot_sum;

  always_ff @(posedge clk_i) begin
    score_q <= score_d;
  end

  // WORKING POINTS
  logic     [OrdinalWidth-1:0] ordinal;
  feature_t                    feature0;
  feature_t                    feature1;
  result_t                     result_d;
  logic                        result_valid_q;
  result_t                     result_q;
  logic                        result_valid;
  result_t                     result;

  rjec_delay #(
      .Width(OrdinalWidth + 2 * FeatureWidth),
      .Depth(CompareStage)
  ) u_jet_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({jet_i.ordinal, jet_i.features[1], jet_i.features[0]}),
      .data_o({ordinal, feature1, feature0})
  );

  always_comb begin
    result_d          = '0;
    result_d.ordinal  = ordinal;
    result_d.score    = score_q;
    result_d.feature1 = feature1;
    result_d.feature0 = feature0;
    for (int unsigned point = 0; point < NumWorkingPoints; point++) begin
      result_d.passes[point] = score_q >= working_points_i[point];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= start_q[CompareStage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // OUTPUT PAD
  rjec_delay #(
      .Width(1),
      .Depth(PadStages),
      .Reset(1'b1)
  ) u_valid_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(result_valid_q),
      .data_o(result_valid)
  );

  rjec_delay #(
      .Width($bits(result_t)),
      .Depth(PadStages)
  ) u_result_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(result_q),
      .data_o(result)
  );

  always_comb begin
    result_o       = result;
    result_o.valid = result_valid;
  end

  assign busy_o = |start_q;

  // ASSERTIONS
  localparam int unsigned BiasAge = ForestLatency - AccumulateStage;

  `RJEC_ASSERT_KNOWN(ControlKnown_A, {jet_i.valid, table_write_i.valid, result_o.valid, busy_o})
  `RJEC_ASSERT_NEVER(JetSpacing_A, jet_i.valid && |start_q[NumSlots-2:0])
  `RJEC_ASSERT_NEVER(WriteWhileBusy_A, table_write_i.valid && busy_o)
  `RJEC_ASSERT(SumAligned_A, (sum_valid && sum_first) == start_q[SumStage])
  // verilator lint_off TICKCOUNT
  `RJEC_ASSERT(ResultOnTime_A, jet_i.valid |-> ##ForestLatency result_o.valid)
  `RJEC_ASSERT(ResultOfJet_A, result_o.valid |-> $past(jet_i.valid, ForestLatency)
                              && result_o.ordinal == $past(jet_i.ordinal, ForestLatency)
                              && result_o.feature0 == $past(jet_i.features[0], ForestLatency)
                              && result_o.feature1 == $past(jet_i.features[1], ForestLatency))
  // verilog_format: off (Verible wraps inside $past here)
  `RJEC_ASSERT(ScoreRange_A,
               result_o.valid |-> int'(result_o.score) >= int'($past(bias_i, BiasAge)) + LeafSumMin
      && int'(result_o.score) <= int'($past(bias_i, BiasAge)) + LeafSumMax)
  // verilog_format: on
  // verilator lint_on TICKCOUNT

  `RJEC_COVER(JetsBackToBack_C, jet_i.valid && start_q[NumSlots-1])
  `RJEC_COVER(PipelineFull_C,
              start_q[0] && start_q[NumSlots] && start_q[2*NumSlots] && start_q[3*NumSlots])
  `RJEC_COVER(AllPass_C, result_o.valid && &result_o.passes)
  `RJEC_COVER(NonePass_C, result_o.valid && result_o.passes == '0)

endmodule
