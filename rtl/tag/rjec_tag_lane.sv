// One lane of the tagger forest: the tables of four trees and the pipelined walk through them.
`include "rjec_assert.svh"

module rjec_tag_lane
  import rjec_tag_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Walk
    // slot whose root is read
    input  logic     [     SlotWidth-1:0]                  slot_i,
    // jet at each level's compare
    input  feature_t [     TreeDepth-1:0][NumFeatures-1:0] features_i,
    output logic     [     LeafWidth-1:0]                  leaf_o,
    // Table access
    input  logic                                           write_valid_i,
    input  logic                                           write_leaf_i,
    input  logic     [     SlotWidth-1:0]                  write_slot_i,
    input  logic     [    EntryWidth-1:0]                  write_entry_i,
    input  logic     [TableDataWidth-1:0]                  write_data_i,
    input  logic                                           read_leaf_i,
    input  logic     [     SlotWidth-1:0]                  read_slot_i,
    input  logic     [    EntryWidth-1:0]                  read_entry_i,
    output logic     [TableDataWidth-1:0]                  read_data_o
);

  // The walk index is {slot, d0, ..., d3}, so after the last level it is the
  // leaf table address. Level l reads its table at the top SlotWidth + l bits.
  localparam int unsigned WalkWidth = SlotWidth + TreeDepth;
  localparam int unsigned LeafEntries = NumSlots * LeavesPerTree;
  localparam int unsigned ViewEntries = 2 * LeafEntries;
  localparam int unsigned ViewWidth = $clog2(ViewEntries);

  // Read view of the lane, addressed {leaf, slot, entry}
  logic [ViewEntries-1:0][TableDataWidth-1:0] view;

  // LEVELS
  // Node n sits on level l when n + 1 lies in [2^l, 2^(l+1)).
  logic [EntryWidth:0] node_number;

  assign node_number = (EntryWidth + 1)'(write_entry_i) + 1'b1;

  logic  [WalkWidth-1:0] read_index_q[TreeDepth];  // index of the node in node_q
  node_t                 node_q      [TreeDepth];
  logic  [WalkWidth-1:0] walk_index_q[TreeDepth];  // index after the level's decision

  for (genvar level = 0; level < TreeDepth; level++) begin : g_level
    localparam int unsigned Paths = 1 << level;
    localparam int unsigned Entries = NumSlots * Paths;
    localparam int unsigned IndexWidth = SlotWidth + level;
    localparam int unsigned FirstNode = Paths - 1;

    node_t                     table_q     [Entries];
    logic                      write_hit;
    logic     [IndexWidth-1:0] write_index;
    logic     [ WalkWidth-1:0] index;
    feature_t                  feature;
    logic                      right;

    // Table write
    assign write_hit = write_valid_i && !write_leaf_i && (node_number >> level) == 1;
    assign write_index = (IndexWidth'(write_slot_i) << level)
        | IndexWidth'(write_entry_i - EntryWidth'(FirstNode));

    always_ff @(posedge clk_i) begin
      if (write_hit) begin
        table_q[write_index] <= node_t'(write_data_i);
      end
    end

    // Node read
    if (level == 0) begin : g_root
      assign index = {slot_i, TreeDepth'(0)};
    end else begin : g_inner
      assign index = walk_index_q[level-1];
    end

    always_ff @(posedge clk_i) begin
      node_q[level]       <= table_q[index[WalkWidth-1-:IndexWidth]];
      read_index_q[level] <= index;
    end

    // Feature select and compare
    assign feature = features_i[level][node_q[level].feature];
    assign right   = feature > node_q[level].threshold;

    always_ff @(posedge clk_i) begin
      walk_index_q[level] <= read_index_q[level];
      walk_index_q[level][TreeDepth-1-level] <= right;
    end

    // Read view
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_view_slot
      for (genvar path = 0; path < Paths; path++) begin : g_view_path
        assign view[slot*LeavesPerTree+FirstNode+path] = TableDataWidth'(table_q[slot*Paths+path]);
      end
    end
  end

  // LEAVES
  logic [LeafWidth-1:0] leaf_table_q[LeafEntries];
  logic [LeafWidth-1:0] leaf_q;

  always_ff @(posedge clk_i) begin
    if (write_valid_i && write_leaf_i) begin
      leaf_table_q[{write_slot_i, write_entry_i}] <= write_data_i[LeafWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    leaf_q <= leaf_table_q[walk_index_q[TreeDepth-1]];
  end

  assign leaf_o = leaf_q;

  // READ PORT
  // Node 15 of a tree has no table entry and reads zero.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_view_unmapped
    assign view[slot*LeavesPerTree+NodesPerTree] = '0;
  end

  for (genvar entry = 0; entry < LeafEntries; entry++) begin : g_view_leaf
    assign view[LeafEntries+entry] = TableDataWidth'(leaf_table_q[entry]);
  end

  assign read_data_o = view[ViewWidth'({read_leaf_i, read_slot_i, read_entry_i})];

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(WriteValidKnown_A, write_valid_i)
  `RJEC_ASSERT_NEVER(WriteNodeFifteen_A,
                     write_valid_i && !write_leaf_i && write_entry_i == EntryWidth'(NodesPerTree))

endmodule
