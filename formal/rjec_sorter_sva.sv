// Concurrent checks that the sorter lists the top jets of each event in rank order.
`include "rjec_assert.svh"

module rjec_sorter_sva
  import rjec_pkg::*;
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

  localparam int unsigned CountWidth = 4;
  localparam int unsigned SlotWidth = $clog2(MaxJets);

  typedef logic [JetCountWidth-1:0] arrival_t;

  // INPUT BEATS
  logic       jet_in;
  logic       end_in;
  top_entry_t incoming;

  assign jet_in = result_i.valid && !result_i.is_end;
  assign end_in = result_i.valid && result_i.is_end;

  always_comb begin
    incoming       = '0;
    incoming.valid = 1'b1;
    incoming.index = result_i.payload.jet.index;
    incoming.phi   = result_i.payload.jet.jet.phi;
    incoming.eta   = result_i.payload.jet.jet.eta;
    incoming.pt    = result_i.payload.jet.jet.pt;
  end

  // EVENT JETS BY ARRIVAL
  // An END leaves the store alone. The list is checked in the next cycle, and
  // a JET in that cycle is written only at its end.
  arrival_t                 jets_q;
  arrival_t                 closed_jets_q;
  logic                     end_prev_q;
  top_entry_t [MaxJets-1:0] arrival_q;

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
      end else if (jet_in && jets_q < arrival_t'(MaxJets)) begin
        jets_q <= jets_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && jet_in && jets_q < arrival_t'(MaxJets)) begin
      arrival_q[jets_q[SlotWidth-1:0]] <= incoming;
    end
  end

  // LIST CHECKS
  // The same checks apply to the list against the event it closes, and to the
  // cells against the event so far.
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

  function automatic logic outranks(logic [PtWidth-1:0] pt_a, arrival_t arrival_a,
                                    logic [PtWidth-1:0] pt_b, arrival_t arrival_b);
    return pt_a > pt_b || (pt_a == pt_b && arrival_a < arrival_b);
  endfunction

  // An entry is matched to a jet by its whole content. The m-th copy of an
  // entry in the list stands for the m-th jet of that content, so jets that
  // are exactly alike still map to distinct arrivals. When the index counts
  // the jets of the event, as the framer numbers them, the arrival is the index.
  function automatic checks_t check_list(top_entry_t [Cells-1:0] entries,
                                         logic [CountWidth-1:0] count,
                                         top_entry_t [MaxJets-1:0] jets, arrival_t jet_count);
    checks_t                      result;
    arrival_t [        Cells-1:0] arrival;  // MaxJets if none
    logic     [      MaxJets-1:0] kept;
    logic     [   CountWidth-1:0] valid_entries;
    logic     [   CountWidth-1:0] expected_entries;
    logic     [   CountWidth-1:0] copies_before;
    logic     [   CountWidth-1:0] copies_in_list;
    logic     [JetCountWidth-1:0] copies_in_event;

    result = '1;
    kept = '0;
    valid_entries = '0;

    // entries against the event
    for (int unsigned k = 0; k < Cells; k++) begin
      arrival[k] = arrival_t'(MaxJets);
      if (entries[k].valid) begin
        valid_entries += 1'b1;

        copies_before  = '0;
        copies_in_list = '0;
        for (int unsigned j = 0; j < Cells; j++) begin
          if (entries[j].valid && entries[j] == entries[k]) begin
            copies_in_list += 1'b1;
            if (j < k) begin
              copies_before += 1'b1;
            end
          end
        end

        copies_in_event = '0;
        for (int unsigned a = 0; a < MaxJets; a++) begin
          if (arrival_t'(a) < jet_count && jets[a] == entries[k]) begin
            if (copies_in_event == JetCountWidth'(copies_before)) begin
              arrival[k] = arrival_t'(a);
            end
            copies_in_event += 1'b1;
          end
        end

        if (copies_in_event == '0) begin
          result.from_event = 1'b0;
        end
        if (JetCountWidth'(copies_in_list) > copies_in_event) begin
          result.no_jet_twice = 1'b0;
        end
        if (arrival[k] < arrival_t'(MaxJets)) begin
          kept[arrival[k][SlotWidth-1:0]] = 1'b1;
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
          && arrival[k-1] >= arrival[k]) begin
        result.ties_in_order = 1'b0;
      end
    end

    // counts
    expected_entries = jet_count < arrival_t'(Cells) ? CountWidth'(jet_count) : CountWidth'(Cells);
    result.valid_count = valid_entries == expected_entries;
    result.count_matches = count == valid_entries;

    // jets left out
    for (int unsigned a = 0; a < MaxJets; a++) begin
      if (arrival_t'(a) < jet_count && !kept[a]) begin
        for (int unsigned k = 0; k < Cells; k++) begin
          if (entries[k].valid && arrival[k] < arrival_t'(MaxJets) && outranks(
                  jets[a].pt, arrival_t'(a), entries[k].pt, arrival[k]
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

  assign list_checks = check_list(list_o, list_count_o, arrival_q, closed_jets_q);
  assign cell_checks = check_list(cell_q, count_q, arrival_q, jets_q);

  // ENVIRONMENT
  EventWithinMaxJets :
  assume property (@(posedge clk_i) disable iff (!rst_ni) jet_in |-> jets_q < arrival_t'(MaxJets))
  else $error("assertion %m failed");

  // PROPERTIES
  `RJEC_ASSERT(ListPerEnd, list_valid_o == end_prev_q)

  `RJEC_ASSERT(ListFromEvent, list_valid_o |-> list_checks.from_event)
  `RJEC_ASSERT(ListNoJetTwice, list_valid_o |-> list_checks.no_jet_twice)
  `RJEC_ASSERT(ListOrdered, list_valid_o |-> list_checks.ordered)
  `RJEC_ASSERT(ListTiesInOrder, list_valid_o |-> list_checks.ties_in_order)
  `RJEC_ASSERT(ListEmptyZero, list_valid_o |-> list_checks.empty_zero)
  `RJEC_ASSERT(ListValidCount, list_valid_o |-> list_checks.valid_count)
  `RJEC_ASSERT(ListCountMatches, list_valid_o |-> list_checks.count_matches)
  `RJEC_ASSERT(ListLeftOutBelow, list_valid_o |-> list_checks.left_out_below)

  `RJEC_ASSERT(CellsFromEvent, cell_checks.from_event)
  `RJEC_ASSERT(CellsNoJetTwice, cell_checks.no_jet_twice)
  `RJEC_ASSERT(CellsOrdered, cell_checks.ordered)
  `RJEC_ASSERT(CellsTiesInOrder, cell_checks.ties_in_order)
  `RJEC_ASSERT(CellsEmptyZero, cell_checks.empty_zero)
  `RJEC_ASSERT(CellsValidCount, cell_checks.valid_count)
  `RJEC_ASSERT(CellsCountMatches, cell_checks.count_matches)
  `RJEC_ASSERT(CellsLeftOutBelow, cell_checks.left_out_below)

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
