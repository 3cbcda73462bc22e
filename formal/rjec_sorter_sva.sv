// Concurrent checks that the sorter lists the top jets of each event in rank order.
`include "rjec_assert.svh"

module rjec_sorter_sva
  import rjec_pkg::*;
  import rjec_sorter_ref_pkg::*;
#(
    parameter int unsigned Cells = TopJets
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input result_t                result_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   list_valid_o,
    input top_entry_t [Cells-1:0] list_o,
    input logic       [      3:0] list_count_o,
    input top_entry_t [Cells-1:0] cell_q,
    input logic       [      3:0] count_q
);

  typedef logic [JetCountWidth-1:0] arrival_t;

  // REFERENCE
  // Content matching keeps the checks valid for any index the testbench drives.
  arrival_t       jets_q;
  logic           end_prev_q;
  sorter_checks_t list_checks;
  sorter_checks_t cell_checks;
  logic           jet_in;

  // The proof alone reads the count of the closed event.
  // verilator lint_off UNUSEDSIGNAL
  arrival_t       closed_jets_q;
  // verilator lint_on UNUSEDSIGNAL

  rjec_sorter_ref #(
      .Cells     (Cells),
      .Jets      (MaxJets),
      .MatchIndex(1'b0)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .result_i     (result_i),
      .list_i       (list_o),
      .list_count_i (list_count_o),
      .cells_i      (cell_q),
      .cell_count_i (count_q),
      .jets_o       (jets_q),
      .closed_jets_o(closed_jets_q),
      .end_prev_o   (end_prev_q),
      .list_checks_o(list_checks),
      .cell_checks_o(cell_checks)
  );

  assign jet_in = result_i.valid && !result_i.is_end;

  // ENVIRONMENT
  EventWithinMaxJets_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) jet_in |-> jets_q < arrival_t'(MaxJets))
  else $error("assertion %m failed");

  // PROPERTIES
  `RJEC_ASSERT(ListPerEnd_A, list_valid_o == end_prev_q)

  `RJEC_ASSERT(ListFromEvent_A, list_valid_o |-> list_checks.from_event)
  `RJEC_ASSERT(ListNoJetTwice_A, list_valid_o |-> list_checks.no_jet_twice)
  `RJEC_ASSERT(ListOrdered_A, list_valid_o |-> list_checks.ordered)
  `RJEC_ASSERT(ListTiesInOrder_A, list_valid_o |-> list_checks.ties_in_order)
  `RJEC_ASSERT(ListEmptyZero_A, list_valid_o |-> list_checks.empty_zero)
  `RJEC_ASSERT(ListValidCount_A, list_valid_o |-> list_checks.valid_count)
  `RJEC_ASSERT(ListCountMatches_A, list_valid_o |-> list_checks.count_matches)
  `RJEC_ASSERT(ListLeftOutBelow_A, list_valid_o |-> list_checks.left_out_below)

  `RJEC_ASSERT(CellsFromEvent_A, cell_checks.from_event)
  `RJEC_ASSERT(CellsNoJetTwice_A, cell_checks.no_jet_twice)
  `RJEC_ASSERT(CellsOrdered_A, cell_checks.ordered)
  `RJEC_ASSERT(CellsTiesInOrder_A, cell_checks.ties_in_order)
  `RJEC_ASSERT(CellsEmptyZero_A, cell_checks.empty_zero)
  `RJEC_ASSERT(CellsValidCount_A, cell_checks.valid_count)
  `RJEC_ASSERT(CellsCountMatches_A, cell_checks.count_matches)
  `RJEC_ASSERT(CellsLeftOutBelow_A, cell_checks.left_out_below)

endmodule

bind rjec_sorter rjec_sorter_sva #(
    .Cells(Cells)
) u_sorter_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .result_i    (result_i),
    .list_valid_o(list_valid_o),
    .list_o      (list_o),
    .list_count_o(list_count_o),
    .cell_q      (cell_q),
    .count_q     (count_q)
);
