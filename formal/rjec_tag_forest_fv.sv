// Formal harness that holds the tagger's forest to a direct walk of its tables and to the score of the leaves.
module rjec_tag_forest_fv
  import rjec_tag_pkg::*;
#(
    parameter logic [NumLanes-1:0] WalkLanes = '1,    // lanes whose four trees are walked
    parameter bit                  Score     = 1'b0,  // score, working points, result and busy
    parameter bit                  Tables    = 1'b0,  // table image against the table bus
    parameter bit                  ReadPort  = 1'b0   // read port against the table image
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input jet_t                                  jet_i,
    input logic signed    [       BiasWidth-1:0] bias_i,
    input working_point_t [NumWorkingPoints-1:0] working_points_i,
    input table_write_t                          table_write_i,
    input table_addr_t                           table_read_addr_i
);

  // UNIT UNDER PROOF
  logic    [TableDataWidth-1:0] table_read_data;
  result_t                      result;
  logic                         busy;

  rjec_tag_forest u_forest (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .jet_i            (jet_i),
      .bias_i           (bias_i),
      .working_points_i (working_points_i),
      .table_write_i    (table_write_i),
      .table_read_addr_i(table_read_addr_i),
      .table_read_data_o(table_read_data),
      .result_o         (result),
      .busy_o           (busy)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // TABLE IMAGE
  // Lane l holds tree 16 k + l at slot k. Its level table holds node
  // 2^level - 1 + path at {slot, path}, and its leaf table leaf j at {slot, j}.
  node_t [NumTrees-1:0][ NodesPerTree-1:0]                nodes;
  logic  [NumTrees-1:0][LeavesPerTree-1:0][LeafWidth-1:0] leaves;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_image_lane
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_image_slot
      localparam int unsigned Tree = slot * NumLanes + lane;

      for (genvar level = 0; level < TreeDepth; level++) begin : g_image_level
        for (genvar path = 0; path < (1 << level); path++) begin : g_image_path
          assign nodes[Tree][(1<<level)-1+path] =
              u_forest.g_lane[lane].u_lane.g_level[level].table_q[slot*(1<<level)+path];
        end
      end

      for (genvar leaf = 0; leaf < LeavesPerTree; leaf++) begin : g_image_leaf
        assign leaves[Tree][leaf] = u_forest.g_lane[lane].u_lane.leaf_table_q[slot*LeavesPerTree+leaf];
      end
    end
  end

  // Walk registers of each lane, read by name
  feature_t [NumLanes-1:0][TreeDepth-1:0][NumFeatures-1:0] lane_features;
  logic [NumLanes-1:0][TreeDepth-1:0][SlotWidth+TreeDepth-1:0] read_index;
  node_t [NumLanes-1:0][TreeDepth-1:0] node;
  logic [NumLanes-1:0][TreeDepth-1:0][SlotWidth+TreeDepth-1:0] walk_index;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_walk_lane
    assign lane_features[lane] = u_forest.g_lane[lane].u_lane.features_i;
    for (genvar level = 0; level < TreeDepth; level++) begin : g_walk_level
      assign read_index[lane][level] = u_forest.g_lane[lane].u_lane.read_index_q[level];
      assign node[lane][level] = u_forest.g_lane[lane].u_lane.node_q[level];
      assign walk_index[lane][level] = u_forest.g_lane[lane].u_lane.walk_index_q[level];
    end
  end

  // REFERENCE
  // The score is checked against the lanes' leaf registers, so the proof of
  // the sum can cut them loose from the walk.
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
      .WalkLanes    (WalkLanes),
      .ScoreFromWalk(1'b0)
  ) u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .jet_i            (jet_i),
      .bias_i           (bias_i),
      .working_points_i (working_points_i),
      .table_write_i    (table_write_i),
      .table_read_addr_i(table_read_addr_i),
      .table_read_data_i(table_read_data),
      .result_i         (result),
      .busy_i           (busy),
      .nodes_i          (nodes),
      .leaves_i         (leaves),
      .lane_leaves_i    (u_forest.leaves),
      .start_i          (u_forest.start_q),
      .jet_features_i   (u_forest.jet_features_q),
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

  // The features, the table contents, BIAS and the working points are free.
  // Jets are only held apart and tables unwritten while a jet is in flight.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      JetSpacing_M : assume (spacing_ok);
      WriteWhileBusy_M : assume (write_ok);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (WalkLanes != '0) begin
        Leaf_A : assert (leaf_ok);
        Start_L : assert (start_link);
        Copy_L : assert (copy_link);
        Walk_L : assert (walk_link);
      end
      if (Score) begin
        ResultValid_A : assert (result_valid_ok);
        Result_A : assert (result_ok);
        Busy_A : assert (busy_ok);
      end
      if (Tables) begin
        TableWrite_A : assert (table_write_ok);
        TableHeld_A : assert (table_held_ok);
      end
      if (ReadPort) begin
        TableRead_A : assert (table_read_ok);
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FourInFlight_C : cover (four_in_flight);
      WiderSpacing_C : cover (wider_spacing);
      WriteWithJet_C : cover (table_write_i.valid && jet_i.valid);
      Tie_C : cover (tie);
      ScoreOnPoint_C : cover (score_on_point);
    end
  end
`endif

endmodule
