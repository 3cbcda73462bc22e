// Formal harness that holds the sorter's list to the top jets of each event, in rank order.
module rjec_sorter_fv
  import rjec_pkg::*;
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

  logic                       jet_in;
  logic                       end_in;
  tag_t                       jets_q;
  tag_t                       closed_jets_q;
  logic                       end_prev_q;
  top_entry_t [EventJets-1:0] jet_q;
  top_entry_t                 incoming;

  assign jet_in = result_i.valid && !result_i.is_end;
  assign end_in = result_i.valid && result_i.is_end;

  // The index counts the jets of the event, as the framer numbers them, so it
  // serves as the arrival tag. An event holds at most EventJets jets.
  always_comb begin
    if (rst_ni && jet_in) begin
      assume (jets_q < tag_t'(EventJets));
      assume (result_i.payload.jet.index == IndexWidth'(jets_q));
    end
  end

  // EVENT JETS BY TAG
  // An END leaves the store alone. The list is checked in the next cycle, and
  // a JET in that cycle is written only at its end.
  always_comb begin
    incoming       = '0;
    incoming.valid = 1'b1;
    incoming.index = result_i.payload.jet.index;
    incoming.phi   = result_i.payload.jet.jet.phi;
    incoming.eta   = result_i.payload.jet.jet.eta;
    incoming.pt    = result_i.payload.jet.jet.pt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jets_q        <= '0;
      closed_jets_q <= '0;
      end_prev_q    <= 1'b0;
    end else begin
      end_prev_q <= end_in;
      if (end_in) begin
        jets_q        <= '0;
        closed_jets_q <= jets_q;
      end else if (jet_in) begin
        jets_q <= jets_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && jet_in && jets_q < tag_t'(EventJets)) begin
      jet_q[jets_q] <= incoming;
    end
  end

  // LIST CHECKS
  // The same checks apply to the list against the event it closes, and to the
  // cells against the event so far. The second set makes the proof inductive.
  typedef struct packed {
    logic from_event;
    logic no_jet_twice;
    logic ordered;
    logic ties_in_order;
    logic empty_zero;
    logic valid_count;
    logic count_matches;
    logic left_out_below;
  } checks_t;

  function automatic logic outranks(logic [PtWidth-1:0] pt_a, logic [IndexWidth-1:0] tag_a,
                                    logic [PtWidth-1:0] pt_b, logic [IndexWidth-1:0] tag_b);
    return pt_a > pt_b || (pt_a == pt_b && tag_a < tag_b);
  endfunction

  function automatic checks_t check_list(top_entry_t [Cells-1:0] entries,
                                         logic [CountWidth-1:0] count,
                                         top_entry_t [EventJets-1:0] jets, tag_t jet_count);
    checks_t                  result;
    logic    [CountWidth-1:0] valid_entries;
    logic    [CountWidth-1:0] expected_entries;
    logic    [ EventJets-1:0] kept;

    result = '1;
    valid_entries = '0;
    kept = '0;

    // entries against the event
    for (int unsigned k = 0; k < Cells; k++) begin
      if (entries[k].valid) begin
        valid_entries += 1'b1;
        if (entries[k].index >= IndexWidth'(jet_count)) begin
          result.from_event = 1'b0;
        end else begin
          kept[entries[k].index[TagWidth-1:0]] = 1'b1;
          if (entries[k] != jets[entries[k].index[TagWidth-1:0]]) begin
            result.from_event = 1'b0;
          end
        end
      end else if (entries[k] != '0) begin
        result.empty_zero = 1'b0;
      end
    end

    // pairs of entries
    for (int unsigned k = 1; k < Cells; k++) begin
      if ({entries[k-1].valid, entries[k-1].pt} < {entries[k].valid, entries[k].pt}) begin
        result.ordered = 1'b0;
      end
      if (entries[k-1].valid && entries[k].valid && entries[k-1].pt == entries[k].pt
          && entries[k-1].index >= entries[k].index) begin
        result.ties_in_order = 1'b0;
      end
      for (int unsigned j = 0; j < k; j++) begin
        if (entries[j].valid && entries[k].valid && entries[j].index == entries[k].index) begin
          result.no_jet_twice = 1'b0;
        end
      end
    end

    // counts
    expected_entries = jet_count < tag_t'(Cells) ? CountWidth'(jet_count) : CountWidth'(Cells);
    result.valid_count = valid_entries == expected_entries;
    result.count_matches = count == valid_entries;

    // jets left out
    for (int unsigned t = 0; t < EventJets; t++) begin
      if (t < jet_count && !kept[t]) begin
        for (int unsigned k = 0; k < Cells; k++) begin
          if (entries[k].valid && outranks(
                  jets[t].pt, IndexWidth'(t), entries[k].pt, entries[k].index
              )) begin
            result.left_out_below = 1'b0;
          end
        end
      end
    end

    return result;
  endfunction

  checks_t list_checks;
  checks_t cell_checks;

  assign list_checks = check_list(list, list_count, jet_q, closed_jets_q);
  assign cell_checks = check_list(u_sorter.cell_q, u_sorter.count_q, jet_q, jets_q);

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
