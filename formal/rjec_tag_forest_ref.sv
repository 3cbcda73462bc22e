// Reference walk, score and working points of the tagger's forest, read straight from its tables.
module rjec_tag_forest_ref
  import rjec_tag_pkg::*;
#(
    parameter logic [NumLanes-1:0] WalkLanes = '1,  // lanes whose walks are checked
    parameter bit ScoreFromWalk = 1'b1,  // else from the lanes' own leaves
    // Stage i holds a jet in the cycle after edge s + i, where s is the edge
    // that samples it. Level l of slot k reads its node at s + 2l + 1 + k and
    // decides at the next edge, and slot k's leaf is read at s + 9 + k. BIAS
    // is read at s + 12, two adder stages after slot 0's leaves, and the
    // working points at the compare, s + 16, the jet's last read of any table.
    localparam int unsigned LeafStage = 1 + 2 * TreeDepth,
    localparam int unsigned BiasStage = LeafStage + 3,
    localparam int unsigned CompareStage = BiasStage + NumSlots,
    localparam int unsigned Stages = ForestLatency,
    localparam int unsigned WalkWidth = SlotWidth + TreeDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input jet_t jet_i,
    input logic signed [BiasWidth-1:0] bias_i,
    input working_point_t [NumWorkingPoints-1:0] working_points_i,
    input table_write_t table_write_i,
    input table_addr_t table_read_addr_i,
    input logic [TableDataWidth-1:0] table_read_data_i,
    input result_t result_i,
    input logic busy_i,
    input node_t [NumTrees-1:0][NodesPerTree-1:0] nodes_i,  // by tree, node
    input logic [NumTrees-1:0][LeavesPerTree-1:0][LeafWidth-1:0] leaves_i,  // by tree, leaf
    input logic [NumLanes-1:0][LeafWidth-1:0] lane_leaves_i,
    input logic [CompareStage-1:0] start_i,
    input feature_t [NumFeatures-1:0] jet_features_i,
    input feature_t [NumLanes-1:0][TreeDepth-1:0][NumFeatures-1:0] lane_features_i,
    input logic [NumLanes-1:0][TreeDepth-1:0][WalkWidth-1:0] read_index_i,
    input node_t [NumLanes-1:0][TreeDepth-1:0] node_i,
    input logic [NumLanes-1:0][TreeDepth-1:0][WalkWidth-1:0] walk_index_i,
    output logic spacing_ok_o,
    output logic write_ok_o,
    output logic table_write_ok_o,
    output logic table_held_ok_o,
    output logic table_read_ok_o,
    output logic leaf_ok_o,
    output logic direct_ok_o,
    output logic result_valid_ok_o,
    output logic result_ok_o,
    output logic busy_ok_o,
    output logic start_link_o,
    output logic copy_link_o,
    output logic walk_link_o,
    output logic four_in_flight_o,  // for covers
    output logic tie_o,
    output logic wider_spacing_o,
    output logic score_on_point_o
);

  localparam int unsigned LanesPerGroup = 4;
  localparam int unsigned NumGroups = NumLanes / LanesPerGroup;

  typedef logic signed [ScoreWidth-1:0] score_t;

  typedef struct packed {
    logic [OrdinalWidth-1:0]     ordinal;
    feature_t [NumFeatures-1:0]  features;
    score_t [NumSlots-1:0]       slot_sums;
    logic signed [BiasWidth-1:0] bias;
    score_t                      score;
    wp_bits_t                    passes;
  } flight_t;

  // One tree's walk as it moves down the stages
  typedef struct packed {
    logic [EntryWidth-1:0] path;  // decisions so far as a number, the first most significant
    node_t                 node;  // node of the next decision
    logic                  tie;   // a feature met its threshold on the way
    logic [LeafWidth-1:0]  leaf;
  } track_t;

  typedef struct packed {
    logic                  tie;
    logic [EntryWidth-1:0] leaf;
  } walk_t;

  typedef struct packed {
    logic tie;    // the feature equals the threshold
    logic right;
  } decision_t;

  // WALK
  // Node 2^l - 1 + p is read after decisions d0 ... d(l-1) = p. Left when the
  // feature is less than or equal to the threshold. Nodes, features and
  // leaves are picked by comparing their numbers, which keeps the selects
  // plain multiplexers for the solver.
  function automatic node_t node_at(node_t [NodesPerTree-1:0] nodes, int unsigned level,
                                    logic [EntryWidth-1:0] path);
    node_t node;
    node = '0;
    for (int unsigned index = 0; index < (1 << level); index++) begin
      if (path == EntryWidth'(index)) begin
        node = nodes[(1<<level)-1+index];
      end
    end
    return node;
  endfunction

  function automatic feature_t feature_at(feature_t [NumFeatures-1:0] features,
                                          logic [FeatureIndexWidth-1:0] number);
    feature_t feature;
    feature = '0;
    for (int unsigned index = 0; index < NumFeatures; index++) begin
      if (number == FeatureIndexWidth'(index)) begin
        feature = features[index];
      end
    end
    return feature;
  endfunction

  function automatic logic [LeafWidth-1:0] leaf_at(logic [LeavesPerTree-1:0][LeafWidth-1:0] leaves,
                                                   logic [EntryWidth-1:0] number);
    logic [LeafWidth-1:0] leaf;
    leaf = '0;
    for (int unsigned index = 0; index < LeavesPerTree; index++) begin
      if (number == EntryWidth'(index)) begin
        leaf = leaves[index];
      end
    end
    return leaf;
  endfunction

  // Decisions so far moved to the top bits, as the lane's indices hold them
  function automatic logic [EntryWidth-1:0] aligned(logic [EntryWidth-1:0] path,
                                                    int unsigned decisions);
    return EntryWidth'({path, EntryWidth'(0)} >> decisions);
  endfunction

  function automatic decision_t decide(node_t node, feature_t [NumFeatures-1:0] features);
    feature_t  feature;
    decision_t result;
    feature = feature_at(features, node.feature);
    result.tie = feature == node.threshold;
    result.right = !(feature <= node.threshold);
    return result;
  endfunction

  function automatic walk_t walk(node_t [NodesPerTree-1:0] nodes,
                                 feature_t [NumFeatures-1:0] features);
    walk_t     result;
    decision_t decision;
    result = '0;
    for (int unsigned level = 0; level < TreeDepth; level++) begin
      decision = decide(node_at(nodes, level, result.leaf), features);
      result.tie = result.tie || decision.tie;
      result.leaf = {result.leaf[EntryWidth-2:0], decision.right};
    end
    return result;
  endfunction

  // JETS IN FLIGHT
  logic    [  Stages-1:0]               valid_q;
  flight_t [  Stages-1:0]               stage_q;
  score_t                               score;

  // TREES
  // Each tree is walked on the jet's own features, reading every node and
  // its leaf from the tables at the edge at which the forest reads them. The
  // tables are held from s to the compare, so this is the direct walk, and
  // direct_ok_o compares the two at the leaf.
  score_t  [NumSlots-1:0]               slot_sum;
  logic    [NumSlots-1:0]               slot_leaf_ok;
  logic    [NumSlots-1:0]               slot_direct_ok;
  logic    [NumSlots-1:0]               slot_tie;
  logic    [NumSlots-1:0][NumLanes-1:0] slot_index_ok;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    localparam int unsigned Last = LeafStage + slot;

    logic   [ NumLanes-1:0][LeafWidth-1:0] leaves;
    logic   [ NumLanes-1:0]                lane_ok;
    logic   [ NumLanes-1:0]                lane_direct_ok;
    logic   [ NumLanes-1:0]                lane_tie;
    logic   [ NumLanes-1:0]                lane_index_ok;
    score_t [ NumLanes-1:0]                values;
    score_t [NumGroups-1:0]                group_sum;

    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      localparam int unsigned Tree = slot * NumLanes + lane;

      if (WalkLanes[lane] || ScoreFromWalk) begin : g_walk
        track_t    [       Last:0]                 track_q;
        logic      [TreeDepth-1:0][EntryWidth-1:0] prior;  // decisions ahead of each level
        node_t     [TreeDepth-1:0]                 node_read;
        decision_t [TreeDepth-1:0]                 decision;
        logic      [TreeDepth-1:0]                 index_ok;
        walk_t                                     direct;
        logic      [LeafWidth-1:0]                 direct_leaf;

        // The lane's indices hold the decisions so far in their top bits.
        for (genvar level = 0; level < TreeDepth; level++) begin : g_level
          localparam int unsigned Read = 2 * level + slot + 1;  // node register loaded

          logic [WalkWidth-1:0] read_expected;
          logic [WalkWidth-1:0] walk_expected;

          assign prior[level] = level == 0 ? '0 : track_q[Read].path;
          assign node_read[level] = node_at(
              nodes_i[Tree], level, level == 0 ? EntryWidth'(0) : track_q[Read-1].path
          );
          assign decision[level] = decide(track_q[Read].node, stage_q[Read].features);

          assign read_expected = {SlotWidth'(slot), aligned(prior[level], level)};
          assign walk_expected = {SlotWidth'(slot), aligned(track_q[Read+1].path, level + 1)};
          assign index_ok[level] = (!valid_q[Read] || (read_index_i[lane][level] == read_expected
              && node_i[lane][level] == track_q[Read].node))
              && (!valid_q[Read+1] || walk_index_i[lane][level] == walk_expected);
        end

        always_ff @(posedge clk_i) begin
          track_q[0] <= '0;
          for (int unsigned stage = 1; stage <= Last; stage++) begin
            track_q[stage] <= track_q[stage-1];
          end
          for (int unsigned level = 0; level < TreeDepth; level++) begin
            track_q[2*level+slot+1].node <= node_read[level];
            track_q[2*level+slot+2].path <= {prior[level][EntryWidth-2:0], decision[level].right};
            track_q[2*level+slot+2].tie <= (level != 0 && track_q[2*level+slot+1].tie)
                || decision[level].tie;
          end
          track_q[Last].leaf <= leaf_at(leaves_i[Tree], track_q[Last-1].path);
        end

        assign direct = walk(nodes_i[Tree], stage_q[Last].features);
        assign leaves[lane] = ScoreFromWalk ? track_q[Last].leaf : lane_leaves_i[lane];
        assign lane_ok[lane] = !WalkLanes[lane] || lane_leaves_i[lane] == track_q[Last].leaf;
        assign direct_leaf = leaf_at(leaves_i[Tree], direct.leaf);
        assign lane_direct_ok[lane] = direct.leaf == track_q[Last].path
            && direct_leaf == track_q[Last].leaf;
        assign lane_tie[lane] = WalkLanes[lane] && track_q[Last].tie;
        assign lane_index_ok[lane] = !WalkLanes[lane] || &index_ok;
      end else begin : g_observed
        assign leaves[lane] = lane_leaves_i[lane];
        assign lane_ok[lane] = 1'b1;
        assign lane_direct_ok[lane] = 1'b1;
        assign lane_tie[lane] = 1'b0;
        assign lane_index_ok[lane] = 1'b1;
      end
    end

    // Summed by groups of four lanes in the forest's own order, so that the
    // solver can match the two sums term by term.
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_value
      assign values[lane] = score_t'($signed(leaves[lane]));
    end

    for (genvar group = 0; group < NumGroups; group++) begin : g_group
      localparam int unsigned First = LanesPerGroup * group;

      assign group_sum[group] = (values[First] + values[First+1])
          + (values[First+2] + values[First+3]);
    end

    assign slot_sum[slot] = (group_sum[0] + group_sum[1]) + (group_sum[2] + group_sum[3]);
    assign slot_leaf_ok[slot] = !valid_q[Last] || &lane_ok;
    assign slot_direct_ok[slot] = !valid_q[Last] || &lane_direct_ok;
    assign slot_tie[slot] = valid_q[Last] && |lane_tie;
    assign slot_index_ok[slot] = lane_index_ok;
  end

  // SCORE
  // BIAS, then the slots in order, as the forest accumulates them
  assign score = (((score_t'(stage_q[CompareStage-1].bias) + stage_q[CompareStage-1].slot_sums[0])
      + stage_q[CompareStage-1].slot_sums[1]) + stage_q[CompareStage-1].slot_sums[2])
      + stage_q[CompareStage-1].slot_sums[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], jet_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0]          <= '0;
    stage_q[0].ordinal  <= jet_i.ordinal;
    stage_q[0].features <= jet_i.features;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      stage_q[LeafStage+slot+1].slot_sums[slot] <= slot_sum[slot];
    end
    stage_q[BiasStage].bias <= bias_i;
    stage_q[CompareStage].score <= score;
    for (int unsigned point = 0; point < NumWorkingPoints; point++) begin
      stage_q[CompareStage].passes[point] <= score >= working_points_i[point];
    end
  end

  // ENVIRONMENT
  // Jets come at least four edges apart, and no table is written from the
  // edge after a jet is sampled up to its compare.
  assign spacing_ok_o = !(jet_i.valid && |valid_q[WordsPerJet-2:0]);
  assign write_ok_o   = !(table_write_i.valid && |valid_q[CompareStage-1:0]);

  // TABLES
  // The image seen through the ports must be the one the table bus wrote:
  // a write lands at its tree and entry, every other entry keeps its value,
  // and the read port returns the image, zero for the missing node 15.
  table_write_t                                                        write_q;
  logic                                                                written_q;
  node_t        [      NumTrees-1:0][ NodesPerTree-1:0]                nodes_q;
  logic         [      NumTrees-1:0][LeavesPerTree-1:0][LeafWidth-1:0] leaves_q;
  logic         [TableDataWidth-1:0]                                   read_image;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else begin
      written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q  <= table_write_i;
    nodes_q  <= nodes_i;
    leaves_q <= leaves_i;
  end

  always_comb begin
    table_write_ok_o = 1'b1;
    table_held_ok_o  = 1'b1;
    for (int unsigned tree = 0; tree < NumTrees; tree++) begin
      for (int unsigned node = 0; node < NodesPerTree; node++) begin
        if (write_q.valid && !write_q.addr.leaf && write_q.addr.tree == TreeWidth'(tree)
            && write_q.addr.entry == EntryWidth'(node)) begin
          table_write_ok_o = table_write_ok_o && nodes_i[tree][node] == node_t'(write_q.data);
        end else begin
          table_held_ok_o = table_held_ok_o && nodes_i[tree][node] == nodes_q[tree][node];
        end
      end
      for (int unsigned leaf = 0; leaf < LeavesPerTree; leaf++) begin
        if (write_q.valid && write_q.addr.leaf && write_q.addr.tree == TreeWidth'(tree)
            && write_q.addr.entry == EntryWidth'(leaf)) begin
          table_write_ok_o = table_write_ok_o
              && leaves_i[tree][leaf] == write_q.data[LeafWidth-1:0];
        end else begin
          table_held_ok_o = table_held_ok_o && leaves_i[tree][leaf] == leaves_q[tree][leaf];
        end
      end
    end
    table_write_ok_o = !written_q || table_write_ok_o;
    table_held_ok_o  = !written_q || table_held_ok_o;
  end

  always_comb begin
    if (table_read_addr_i.leaf) begin
      read_image = TableDataWidth'(leaves_i[table_read_addr_i.tree][table_read_addr_i.entry]);
    end else if (table_read_addr_i.entry == EntryWidth'(NodesPerTree)) begin
      read_image = '0;
    end else begin
      read_image = nodes_i[table_read_addr_i.tree][table_read_addr_i.entry];
    end
  end

  assign table_read_ok_o = table_read_data_i == read_image;

  // LINKS
  // The start bits, the jet register, and the features each checked lane
  // compares at each level, against the jets in flight. Jets in flight stay
  // at least four stages apart.
  logic [NumLanes-1:0] lane_copy_ok;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_link_lane
    logic [TreeDepth-1:0][NumSlots-1:0] copy_ok;

    for (genvar level = 0; level < TreeDepth; level++) begin : g_copy_level
      for (genvar slot = 0; slot < NumSlots; slot++) begin : g_copy_slot
        localparam int unsigned Stage = 2 * level + 1 + slot;

        assign copy_ok[level][slot] = !WalkLanes[lane] || !valid_q[Stage]
            || lane_features_i[lane][level] == stage_q[Stage].features;
      end
    end

    assign lane_copy_ok[lane] = &copy_ok;
  end

  always_comb begin
    start_link_o = start_i == valid_q[CompareStage-1:0]
        && (!valid_q[0] || jet_features_i == stage_q[0].features);
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      for (int unsigned behind = 1; behind < WordsPerJet && behind <= stage; behind++) begin
        if (valid_q[stage] && valid_q[stage-behind]) begin
          start_link_o = 1'b0;
        end
      end
    end
  end

  assign copy_link_o = &lane_copy_ok;
  assign walk_link_o = &slot_index_ok;

  // CHECKS
  flight_t out;

  assign out = stage_q[Stages-1];

  assign leaf_ok_o = &slot_leaf_ok;
  assign direct_ok_o = &slot_direct_ok;
  assign result_valid_ok_o = result_i.valid == valid_q[Stages-1];
  assign result_ok_o = !valid_q[Stages-1] || (result_i.ordinal == out.ordinal
      && result_i.feature0 == out.features[0] && result_i.feature1 == out.features[1]
      && result_i.score == out.score && result_i.passes == out.passes);
  assign busy_ok_o = !(|valid_q[CompareStage-1:0]) || busy_i;

  // COVER HELPERS
  assign four_in_flight_o = valid_q[0] && valid_q[4] && valid_q[8] && valid_q[12];
  assign tie_o = |slot_tie;
  assign wider_spacing_o = jet_i.valid && valid_q[WordsPerJet] && !valid_q[WordsPerJet-1];

  always_comb begin
    score_on_point_o = 1'b0;
    for (int unsigned point = 0; point < NumWorkingPoints; point++) begin
      if (valid_q[CompareStage-1] && score == working_points_i[point]) begin
        score_on_point_o = 1'b1;
      end
    end
  end

endmodule
