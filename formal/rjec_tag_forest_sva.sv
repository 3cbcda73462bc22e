// Concurrent checks of the tagger's forest against a direct walk of its tables, bound into the forest.
`include "rjec_assert.svh"

module rjec_tag_forest_sva
  import rjec_tag_pkg::*;
#(
    localparam int unsigned StartStages = 1 + 2 * TreeDepth + 3 + NumSlots  // up to the compare
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input jet_t                                                 jet_i,
    input logic signed    [       BiasWidth-1:0]                bias_i,
    input working_point_t [NumWorkingPoints-1:0]                working_points_i,
    input table_write_t                                         table_write_i,
    input table_addr_t                                          table_read_addr_i,
    input logic           [  TableDataWidth-1:0]                table_read_data_o,
    input result_t                                              result_o,
    input logic                                                 busy_o,
    input logic           [        NumLanes-1:0][LeafWidth-1:0] leaves,
    input logic           [     StartStages-1:0]                start_q,
    input feature_t       [     NumFeatures-1:0]                jet_features_q
);

  // TABLE IMAGE AND LANES
  // The bind places this module inside the forest, so the lanes are reached
  // by their names there. Lane l holds tree 16 k + l at slot k, node
  // 2^level - 1 + path at {slot, path} of its level table and leaf j at
  // {slot, j} of its leaf table.
  node_t    [NumTrees-1:0][ NodesPerTree-1:0]                          nodes;
  logic     [NumTrees-1:0][LeavesPerTree-1:0][          LeafWidth-1:0] tree_leaves;
  feature_t [NumLanes-1:0][    TreeDepth-1:0][        NumFeatures-1:0] lane_features;
  logic     [NumLanes-1:0][    TreeDepth-1:0][SlotWidth+TreeDepth-1:0] read_index;
  node_t    [NumLanes-1:0][    TreeDepth-1:0]                          node;
  logic     [NumLanes-1:0][    TreeDepth-1:0][SlotWidth+TreeDepth-1:0] walk_index;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_image_lane
    assign lane_features[lane] = g_lane[lane].u_lane.features_i;

    for (genvar level = 0; level < TreeDepth; level++) begin : g_image_walk
      assign read_index[lane][level] = g_lane[lane].u_lane.read_index_q[level];
      assign node[lane][level] = g_lane[lane].u_lane.node_q[level];
      assign walk_index[lane][level] = g_lane[lane].u_lane.walk_index_q[level];
    end

    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_image_slot
      localparam int unsigned Tree = slot * NumLanes + lane;

      for (genvar level = 0; level < TreeDepth; level++) begin : g_image_level
        for (genvar path = 0; path < (1 << level); path++) begin : g_image_path
          assign nodes[Tree][(1<<level)-1+path] =
              g_lane[lane].u_lane.g_level[level].table_q[slot*(1<<level)+path];
        end
      end

      for (genvar leaf = 0; leaf < LeavesPerTree; leaf++) begin : g_image_leaf
        assign tree_leaves[Tree][leaf] = g_lane[lane].u_lane.leaf_table_q[slot*LeavesPerTree+leaf];
      end
    end
  end

  // REFERENCE
  logic spacing_ok;
  logic write_ok;
  logic table_write_ok;
  logic table_held_ok;
  logic table_read_ok;
  logic leaf_ok;
  logic direct_ok;
  logic result_valid_ok;
  logic result_ok;
  logic busy_ok;
  logic start_link;
  logic copy_link;
  logic walk_link;
  logic four_in_flight;
  logic tie;
  logic wider_spacing;
  logic score_on_point;

  rjec_tag_forest_ref #(
      .WalkLanes    ('1),
      .ScoreFromWalk(1'b1)
  ) u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .jet_i            (jet_i),
      .bias_i           (bias_i),
      .working_points_i (working_points_i),
      .table_write_i    (table_write_i),
      .table_read_addr_i(table_read_addr_i),
      .table_read_data_i(table_read_data_o),
      .result_i         (result_o),
      .busy_i           (busy_o),
      .nodes_i          (nodes),
      .leaves_i         (tree_leaves),
      .lane_leaves_i    (leaves),
      .start_i          (start_q),
      .jet_features_i   (jet_features_q),
      .lane_features_i  (lane_features),
      .read_index_i     (read_index),
      .node_i           (node),
      .walk_index_i     (walk_index),
      .spacing_ok_o     (spacing_ok),
      .write_ok_o       (write_ok),
      .table_write_ok_o (table_write_ok),
      .table_held_ok_o  (table_held_ok),
      .table_read_ok_o  (table_read_ok),
      .leaf_ok_o        (leaf_ok),
      .direct_ok_o      (direct_ok),
      .result_valid_ok_o(result_valid_ok),
      .result_ok_o      (result_ok),
      .busy_ok_o        (busy_ok),
      .start_link_o     (start_link),
      .copy_link_o      (copy_link),
      .walk_link_o      (walk_link),
      .four_in_flight_o (four_in_flight),
      .tie_o            (tie),
      .wider_spacing_o  (wider_spacing),
      .score_on_point_o (score_on_point)
  );

  // INPUTS
  `RJEC_ASSERT(JetSpacing_M, spacing_ok)
  `RJEC_ASSERT(WriteWhileBusy_M, write_ok)

  // PROPERTIES
  `RJEC_ASSERT(Leaf_A, leaf_ok)
  `RJEC_ASSERT(Direct_A, direct_ok)
  `RJEC_ASSERT(ResultValid_A, result_valid_ok)
  `RJEC_ASSERT(Result_A, result_ok)
  `RJEC_ASSERT(Busy_A, busy_ok)
  `RJEC_ASSERT(TableWrite_A, table_write_ok)
  `RJEC_ASSERT(TableHeld_A, table_held_ok)
  `RJEC_ASSERT(TableRead_A, table_read_ok)
  `RJEC_ASSERT(Start_L, start_link)
  `RJEC_ASSERT(Copy_L, copy_link)
  `RJEC_ASSERT(Walk_L, walk_link)

  // COVERS
  `RJEC_COVER(FourInFlight_C, four_in_flight)
  `RJEC_COVER(WiderSpacing_C, wider_spacing)
  `RJEC_COVER(WriteWithJet_C, table_write_i.valid && jet_i.valid)
  `RJEC_COVER(Tie_C, tie)
  `RJEC_COVER(ScoreOnPoint_C, score_on_point)

  // Neither simulator reports cover statements by itself, so the cycles with
  // four jets in flight are counted and printed at the end of the run.
  // verilator lint_off PROCASSINIT
  int unsigned four_in_flight_cycles = 0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk_i) begin
    if (rst_ni && four_in_flight) begin
      four_in_flight_cycles <= four_in_flight_cycles + 1;
    end
  end

  final $display("%m: FourInFlight_C reached in %0d cycles", four_in_flight_cycles);

endmodule

bind rjec_tag_forest rjec_tag_forest_sva u_forest_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .jet_i            (jet_i),
    .bias_i           (bias_i),
    .working_points_i (working_points_i),
    .table_write_i    (table_write_i),
    .table_read_addr_i(table_read_addr_i),
    .table_read_data_o(table_read_data_o),
    .result_o         (result_o),
    .busy_o           (busy_o),
    .leaves           (leaves),
    .start_q          (start_q),
    .jet_features_q   (jet_features_q)
);
