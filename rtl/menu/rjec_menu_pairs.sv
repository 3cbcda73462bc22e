// Pair array of the menu unit: every pair of an event's objects against the eight pair conditions.
`include "rjec_assert.svh"

module rjec_menu_pairs
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // The sums and the object type are read by other units.
    // verilator lint_off UNUSEDSIGNAL
    input  path_t                          path_i,        // loaded at t + 2 or c + 2
    // verilator lint_on UNUSEDSIGNAL
    input  pair_cond_t  [NumPairConds-1:0] pair_conds_i,
    output close_info_t                    close_o,       // loaded at c + 15
    output logic        [NumPairConds-1:0] pair_o         // with close_o.valid
);

  localparam int unsigned TagWidth = 4;
  localparam int unsigned CellsPerGroup = 5;
  localparam int unsigned NumGroups = (NumCells + CellsPerGroup - 1) / CellsPerGroup;
  localparam int unsigned CloseDataWidth = $bits(close_info_t) - 1;

  // Edge at which each step loads its register, counted from the edge that
  // loads the beat into path_i
  localparam int unsigned BroadcastStage = 1;
  localparam int unsigned CellLatency = 6;  // broadcast register to the cell's pass bits
  localparam int unsigned OrStage = BroadcastStage + CellLatency + 1;
  localparam int unsigned TakeStage = OrStage + 1;  // a close takes the accumulated bits
  localparam int unsigned OutputStage = CondOffset - 1 - PathOffset;
  localparam int unsigned PadStages = OutputStage - TakeStage;

  if (CondOffset < PathOffset + 1 || TakeStage > OutputStage) begin : g_latency_check
    $error("pair pipeline is longer than the condition offset allows");
  end

  // CUT SELECTION
  // Each object is reduced to the A and B bits of the eight conditions before
  // the broadcast, so the cells never see a cut index.
  logic [NumPairConds-1:0] cut_a;
  logic [NumPairConds-1:0] cut_b;

  always_comb begin
    for (int unsigned p = 0; p < NumPairConds; p++) begin
      cut_a[p] = path_i.object.cuts[pair_conds_i[p].cut_a];
      cut_b[p] = path_i.object.cuts[pair_conds_i[p].cut_b];
    end
  end

  // EVENT TAG
  // Stepped by every header, so objects carry the tag of the event that the
  // last header opened and a close carries the tag of the event it ends.
  logic [TagWidth-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (path_i.header) begin
      tag_q <= tag_q + 1'b1;
    end
  end

  // BROADCAST
  // Each group of cells has its own copy of the new object, loaded only when
  // the object is written into one of the group's cells or pairs with one of
  // them. The copies therefore differ and are not merged as twins, and a group
  // that has nothing to do stays still.
  typedef struct packed {
    logic [ObjectIndexWidth-1:0] index;
    logic [PtWidth-1:0]          pt;
    logic signed [EtaWidth-1:0]  eta;
    logic [PhiWidth-1:0]         phi;
    logic [NumPairConds-1:0]     cut_a;
    logic [NumPairConds-1:0]     cut_b;
  } broadcast_t;

  logic       [NumGroups-1:0]               broadcast_load;
  logic       [NumGroups-1:0]               broadcast_valid_q;
  logic       [NumGroups-1:0]               broadcast_header_q;
  logic       [NumGroups-1:0][TagWidth-1:0] broadcast_tag_q;
  broadcast_t [NumGroups-1:0]               broadcast_q;

  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      broadcast_load[group] = path_i.object.valid
          && path_i.object.index >= ObjectIndexWidth'(group * CellsPerGroup);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_valid_q  <= '0;
      broadcast_header_q <= '0;
      broadcast_tag_q    <= '0;
    end else begin
      broadcast_valid_q <= broadcast_load;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        broadcast_header_q[group] <= path_i.header;
        broadcast_tag_q[group]    <= tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      if (broadcast_load[group]) begin
        broadcast_q[group].index <= path_i.object.index;
        broadcast_q[group].pt    <= path_i.object.pt;
        broadcast_q[group].eta   <= path_i.object.eta;
        broadcast_q[group].phi   <= path_i.object.phi;
        broadcast_q[group].cut_a <= cut_a;
        broadcast_q[group].cut_b <= cut_b;
      end
    end
  end

  // CELLS
  logic [NumCells-1:0]                   held;
  logic [NumCells-1:0]                   cell_valid;
  logic [NumCells-1:0][    TagWidth-1:0] cell_tag;
  logic [NumCells-1:0][NumPairConds-1:0] cell_pass;

  for (genvar j = 0; j < NumCells; j++) begin : g_cell
    localparam int unsigned Group = j / CellsPerGroup;

    rjec_menu_pair_cell #(
        .CellIndex(j),
        .TagWidth (TagWidth)
    ) u_cell (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .header_i      (broadcast_header_q[Group]),
        .object_valid_i(broadcast_valid_q[Group]),
        .object_index_i(broadcast_q[Group].index),
        .object_tag_i  (broadcast_tag_q[Group]),
        .object_pt_i   (broadcast_q[Group].pt),
        .object_eta_i  (broadcast_q[Group].eta),
        .object_phi_i  (broadcast_q[Group].phi),
        .object_cut_a_i(broadcast_q[Group].cut_a),
        .object_cut_b_i(broadcast_q[Group].cut_b),
        .pair_conds_i  (pair_conds_i),
        .held_o        (held[j]),
        .valid_o       (cell_valid[j]),
        .tag_o         (cell_tag[j]),
        .pass_o        (cell_pass[j])
    );
  end

  // OR OVER THE CELLS
  // The tag is only read by the assertions, and every cell with a result
  // carries the same one.
  logic [NumPairConds-1:0] any_pass;
  logic [    TagWidth-1:0] any_tag;
  logic [NumPairConds-1:0] or_pass_q;
  logic                    or_valid_q;
  logic [    TagWidth-1:0] or_tag_q;

  always_comb begin
    any_pass = '0;
    any_tag  = '0;
    for (int unsigned j = 0; j < NumCells; j++) begin
      any_pass = any_pass | cell_pass[j];
      any_tag  = any_tag | (cell_tag[j] & {TagWidth{cell_valid[j]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      or_pass_q  <= '0;
      or_valid_q <= 1'b0;
      or_tag_q   <= '0;
    end else begin
      or_pass_q  <= any_pass;
      or_valid_q <= |cell_valid;
      or_tag_q   <= any_tag;
    end
  end

  // CLOSE LINE
  // The close enters its line at the broadcast stage, so it stays behind
  // every object of its event and ahead of the next event's objects.
  logic                      close_valid;
  logic [      TagWidth-1:0] close_tag;
  logic [CloseDataWidth-1:0] close_data;

  rjec_delay #(
      .Width(1 + TagWidth),
      .Depth(OrStage),
      .Reset(1'b1)
  ) u_close_valid_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({path_i.close.valid, tag_q}),
      .data_o({close_valid, close_tag})
  );

  rjec_delay #(
      .Width(CloseDataWidth),
      .Depth(OutputStage)
  ) u_close_data_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(path_i.close[CloseDataWidth-1:0]),
      .data_o(close_data)
  );

  // ACCUMULATORS
  // The close reaches them one edge after the results of its event's last
  // object and one edge before those of the next event's first object.
  logic [NumPairConds-1:0] accumulated_q;
  logic [    TagWidth-1:0] open_tag_q;
  logic                    take_valid_q;
  logic [NumPairConds-1:0] take_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulated_q <= '0;
      open_tag_q    <= TagWidth'(1);  // the first header after reset steps the tag to 1
      take_valid_q  <= 1'b0;
    end else begin
      take_valid_q <= close_valid;
      if (close_valid) begin
        accumulated_q <= '0;
        open_tag_q    <= close_tag + 1'b1;
      end else begin
        accumulated_q <= accumulated_q | or_pass_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    take_pair_q <= accumulated_q;
  end

  // OUTPUT PAD
  logic                    out_valid;
  logic [NumPairConds-1:0] out_pair;

  rjec_delay #(
      .Width(1),
      .Depth(PadStages),
      .Reset(1'b1)
  ) u_valid_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(take_valid_q),
      .data_o(out_valid)
  );

  rjec_delay #(
      .Width(NumPairConds),
      .Depth(PadStages)
  ) u_pair_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(take_pair_q),
      .data_o(out_pair)
  );

  assign close_o = close_info_t'({out_valid, close_data});
  assign pair_o  = out_pair;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ControlKnown_A, {path_i.header, path_i.object.valid, path_i.close.valid,
                                      close_o.valid})
  `RJEC_ASSERT(ObjectAlone_A, path_i.object.valid |-> !path_i.header && !path_i.close.valid)
  `RJEC_ASSERT(ObjectIndexRange_A,
               path_i.object.valid |-> path_i.object.index < ObjectIndexWidth'(MaxObjects))
  `RJEC_ASSERT(CellsInOrder_A,
               broadcast_valid_q[0] |-> held == NumCells'((1 << broadcast_q[0].index) - 1'b1))
  `RJEC_ASSERT(ResultOfOpenEvent_A, or_valid_q |-> or_tag_q == open_tag_q)
  `RJEC_ASSERT(CloseInOrder_A, close_valid |-> close_tag == open_tag_q)
  `RJEC_ASSERT_NEVER(ResultWithClose_A, close_valid && or_valid_q)

  // verilator lint_off TICKCOUNT
  for (genvar j = 0; j < NumCells; j++) begin : g_cell_check
    logic paired;  // cell j pairs with the object in the broadcast register

    assign paired = broadcast_valid_q[0] && broadcast_q[0].index > ObjectIndexWidth'($unsigned(j));

    `RJEC_ASSERT(CellTag_A, cell_valid[j] |-> cell_tag[j] == any_tag)
    `RJEC_ASSERT(PairOrder_A, cell_valid[j] |-> $past(paired, CellLatency))
  end

  `RJEC_ASSERT(CloseDepth_A, path_i.close.valid |-> ##OutputStage close_o.valid)
  `RJEC_ASSERT(CloseData_A, close_o.valid |-> close_o == $past(path_i.close, OutputStage))
  // verilator lint_on TICKCOUNT

  `RJEC_COVER(TwentyObjects_C,
              path_i.object.valid && path_i.object.index == ObjectIndexWidth'(MaxObjects - 1))
  `RJEC_COVER(PairInEveryCell_C, &cell_valid)
  `RJEC_COVER(HeaderAfterObject_C, path_i.header && $past(path_i.object.valid))
  `RJEC_COVER(ObjectAfterClose_C, path_i.object.valid && $past(path_i.header && path_i.close.valid))
  `RJEC_COVER(ClosesBackToBack_C, path_i.close.valid && $past(path_i.close.valid))

endmodule
