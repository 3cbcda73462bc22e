// Formal harness that holds the sorter's list to the top jets of each event, in rank order.
module rjec_sorter_fv
  import rjec_pkg::*;
  import rjec_sorter_ref_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input result_t result_i
);

  localparam int unsigned Cells = 4;
  localparam int unsigned EventJets = 6;  // longest event the solver sees
  localparam int unsigned TagWidth = $clog2(EventJets + 1);
  localparam int unsigned CountWidth = 4;

  typedef logic [TagWidth-1:0] tag_t;

  // UNIT UNDER PROOF
  logic                        list_valid;
  top_entry_t [     Cells-1:0] list;
  logic       [CountWidth-1:0] list_count;

  rjec_sorter #(
      .Cells(Cells)
  ) u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .result_i    (result_i),
      .list_valid_o(list_valid),
      .list_o      (list),
      .list_count_o(list_count)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // REFERENCE
  tag_t           jets_q;
  tag_t           closed_jets_q;
  logic           end_prev_q;
  sorter_checks_t list_checks;
  sorter_checks_t cell_checks;

  rjec_sorter_ref #(
      .Cells     (Cells),
      .Jets      (EventJets),
      .MatchIndex(1'b1)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .result_i     (result_i),
      .list_i       (list),
      .list_count_i (list_count),
      .cells_i      (u_sorter.cell_q),
      .cell_count_i (u_sorter.count_q),
      .jets_o       (jets_q),
      .closed_jets_o(closed_jets_q),
      .end_prev_o   (end_prev_q),
      .list_checks_o(list_checks),
      .cell_checks_o(cell_checks)
  );

  // The index counts the jets of the event, as the framer numbers them, so it
  // serves as the arrival tag. An event holds at most EventJets jets.
  logic jet_in;

  assign jet_in = result_i.valid && !result_i.is_end;

  always_comb begin
    if (rst_ni && jet_in) begin
      assume (jets_q < tag_t'(EventJets));
      assume (result_i.payload.jet.index == IndexWidth'(jets_q));
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ListPerEnd_A : assert (list_valid == end_prev_q);
      JetsInRange_A : assert (jets_q <= tag_t'(EventJets) && closed_jets_q <= tag_t'(EventJets));
    end
    if (rst_ni && list_valid) begin
      ListFromEvent_A : assert (list_checks.from_event);
      ListNoJetTwice_A : assert (list_checks.no_jet_twice);
      ListOrdered_A : assert (list_checks.ordered);
      ListTiesInOrder_A : assert (list_checks.ties_in_order);
      ListEmptyZero_A : assert (list_checks.empty_zero);
      ListValidCount_A : assert (list_checks.valid_count);
      ListCountMatches_A : assert (list_checks.count_matches);
      ListLeftOutBelow_A : assert (list_checks.left_out_below);
    end
    // The same checks on the cells make the proof inductive.
    if (rst_ni) begin
      CellsFromEvent_A : assert (cell_checks.from_event);
      CellsNoJetTwice_A : assert (cell_checks.no_jet_twice);
      CellsOrdered_A : assert (cell_checks.ordered);
      CellsTiesInOrder_A : assert (cell_checks.ties_in_order);
      CellsEmptyZero_A : assert (cell_checks.empty_zero);
      CellsValidCount_A : assert (cell_checks.valid_count);
      CellsCountMatches_A : assert (cell_checks.count_matches);
      CellsLeftOutBelow_A : assert (cell_checks.left_out_below);
    end
  end
`endif

endmodule
