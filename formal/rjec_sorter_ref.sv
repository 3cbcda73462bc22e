// Reference store of the open event of the sorter, and the checks of a list against it.
module rjec_sorter_ref
  import rjec_pkg::*;
  import rjec_sorter_ref_pkg::*;
#(
    parameter int unsigned Cells = TopJets,
    parameter int unsigned Jets = MaxJets,  // longest event kept
    parameter bit MatchIndex = 1'b0,  // match entries by index instead of content
    localparam int unsigned CountWidth = 4,
    localparam int unsigned JetsWidth = $clog2(Jets + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  result_t                         result_i,
    // verilator lint_on UNUSEDSIGNAL
    input  top_entry_t     [     Cells-1:0] list_i,
    input  logic           [CountWidth-1:0] list_count_i,
    input  top_entry_t     [     Cells-1:0] cells_i,
    input  logic           [CountWidth-1:0] cell_count_i,
    output logic           [ JetsWidth-1:0] jets_o,
    output logic           [ JetsWidth-1:0] closed_jets_o,
    output logic                            end_prev_o,
    output sorter_checks_t                  list_checks_o,
    output sorter_checks_t                  cell_checks_o
);

  localparam int unsigned SlotWidth = $clog2(Jets);

  typedef logic [JetsWidth-1:0] jets_t;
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
  jets_t                 jets_q;
  jets_t                 closed_jets_q;
  logic                  end_prev_q;
  top_entry_t [Jets-1:0] event_jet_q;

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
      end else if (jet_in && jets_q < jets_t'(Jets)) begin
        jets_q <= jets_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && jet_in && jets_q < jets_t'(Jets)) begin
      event_jet_q[jets_q[SlotWidth-1:0]] <= incoming;
    end
  end

  // LIST CHECKS
  function automatic logic outranks(logic [PtWidth-1:0] pt_a, arrival_t arrival_a,
                                    logic [PtWidth-1:0] pt_b, arrival_t arrival_b);
    return pt_a > pt_b || (pt_a == pt_b && arrival_a < arrival_b);
  endfunction

  // With MatchIndex the index of an entry is its arrival, which holds when
  // the index counts the jets of the event as the framer numbers them.
  // Otherwise an entry is matched to a jet by its whole content. The m-th copy
  // of an entry in the list then stands for the m-th jet of that content, so
  // jets that are exactly alike still map to distinct arrivals.
  function automatic sorter_checks_t check_list(top_entry_t [Cells-1:0] entries,
                                                logic [CountWidth-1:0] count,
                                                top_entry_t [Jets-1:0] jets, jets_t jet_count);
    sorter_checks_t                     result;
    arrival_t       [        Cells-1:0] arrival;  // MaxJets if none
    logic           [         Jets-1:0] kept;
    logic           [   CountWidth-1:0] valid_entries;
    logic           [   CountWidth-1:0] expected_entries;
    logic           [   CountWidth-1:0] copies_before;
    logic           [   CountWidth-1:0] copies_in_list;
    logic           [JetCountWidth-1:0] copies_in_event;

    result = '1;
    kept = '0;
    valid_entries = '0;

    // entries against the event
    for (int unsigned k = 0; k < Cells; k++) begin
      arrival[k] = arrival_t'(MaxJets);
      if (entries[k].valid) begin
        valid_entries += 1'b1;

        if (MatchIndex) begin
          arrival[k] = arrival_t'(entries[k].index);
          if (entries[k].index >= IndexWidth'(jet_count)) begin
            result.from_event = 1'b0;
          end else begin
            kept[entries[k].index[SlotWidth-1:0]] = 1'b1;
            if (entries[k] != jets[entries[k].index[SlotWidth-1:0]]) begin
              result.from_event = 1'b0;
            end
          end
          for (int unsigned j = 0; j < k; j++) begin
            if (entries[j].valid && entries[j].index == entries[k].index) begin
              result.no_jet_twice = 1'b0;
            end
          end
        end else begin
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
          for (int unsigned a = 0; a < Jets; a++) begin
            if (jets_t'(a) < jet_count && jets[a] == entries[k]) begin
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
    expected_entries = jet_count < jets_t'(Cells) ? CountWidth'(jet_count) : CountWidth'(Cells);
    result.valid_count = valid_entries == expected_entries;
    result.count_matches = count == valid_entries;

    // jets left out
    for (int unsigned a = 0; a < Jets; a++) begin
      if (jets_t'(a) < jet_count && !kept[a]) begin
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

  // The list is held to the event it closes, and the cells to the event so far.
  assign list_checks_o = check_list(list_i, list_count_i, event_jet_q, closed_jets_q);
  assign cell_checks_o = check_list(cells_i, cell_count_i, event_jet_q, jets_q);

  assign jets_o = jets_q;
  assign closed_jets_o = closed_jets_q;
  assign end_prev_o = end_prev_q;

endmodule
