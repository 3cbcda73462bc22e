// Systolic insertion sorter for the top-jet list of each event.
`include "rjec_assert.svh"

module rjec_sorter
  import rjec_pkg::*;
#(
    parameter int unsigned Cells = TopJets  // the formal proof uses four
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // The jet flags, bin, area and quality are not kept in the list.
    // verilator lint_off UNUSEDSIGNAL
    input  result_t                result_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   list_valid_o,
    output top_entry_t [Cells-1:0] list_o,
    output logic       [      3:0] list_count_o
);

  localparam int unsigned KeyWidth = PtWidth + 1;
  localparam int unsigned CountWidth = 4;

  typedef logic [KeyWidth-1:0] sort_key_t;

  // INCOMING JET
  logic jet_valid;
  logic end_valid;
  top_entry_t incoming;
  sort_key_t incoming_key;

  assign jet_valid = result_i.valid && !result_i.is_end;
  assign end_valid = result_i.valid && result_i.is_end;

  always_comb begin
    incoming       = '0;
    incoming.valid = 1'b1;
    incoming.index = result_i.payload.jet.index;
    incoming.phi   = result_i.payload.jet.jet.phi;
    incoming.eta   = result_i.payload.jet.jet.eta;
    incoming.pt    = result_i.payload.jet.jet.pt;
  end

  assign incoming_key = {incoming.valid, incoming.pt};

  // CELLS
  // A cell holds its entry while its key is at least the new one, so equal keys keep input order.
  top_entry_t [Cells-1:0] cell_q;
  top_entry_t [Cells-1:0] cell_d;
  logic [Cells-1:0] holds;

  for (genvar k = 0; k < Cells; k++) begin : g_cell
    assign holds[k] = {cell_q[k].valid, cell_q[k].pt} >= incoming_key;

    if (k == 0) begin : g_first
      assign cell_d[k] = holds[k] ? cell_q[k] : incoming;
    end else begin : g_next
      always_comb begin
        if (holds[k]) begin
          cell_d[k] = cell_q[k];
        end else if (holds[k-1]) begin
          cell_d[k] = incoming;
        end else begin
          cell_d[k] = cell_q[k-1];
        end
      end
    end
  end

  // An END copies the cells to the list and clears them at the same edge, so the next event can
  // start in the following cycle.
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q  <= '0;
      count_q <= '0;
    end else if (end_valid) begin
      cell_q  <= '0;
      count_q <= '0;
    end else if (jet_valid) begin
      cell_q <= cell_d;
      if (count_q != CountWidth'(Cells)) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // LIST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_o <= 1'b0;
    end else begin
      list_valid_o <= end_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_valid) begin
      list_o       <= cell_q;
      list_count_o <= count_q;
    end
  end

  // ASSERTIONS
  logic [Cells-1:0] list_entry_valid;
  logic [Cells-1:0] cell_valid;
  logic [CountWidth-1:0] list_entries;
  logic [CountWidth-1:0] cell_entries;

  for (genvar k = 0; k < Cells; k++) begin : g_check
    assign list_entry_valid[k] = list_o[k].valid;
    assign cell_valid[k] = cell_q[k].valid;

    `RJEC_ASSERT_NEVER(EmptyEntryNotZero_A, list_valid_o && !list_o[k].valid && list_o[k] != '0)

    if (k > 0) begin : g_order
      `RJEC_ASSERT(
          ListOrdered_A,
          list_valid_o |-> {list_o[k-1].valid, list_o[k-1].pt} >= {list_o[k].valid, list_o[k].pt})
      `RJEC_ASSERT(CellsOrdered_A,
                   {cell_q[k-1].valid, cell_q[k-1].pt} >= {cell_q[k].valid, cell_q[k].pt})
    end
  end

  assign list_entries = CountWidth'($unsigned($countones(list_entry_valid)));
  assign cell_entries = CountWidth'($unsigned($countones(cell_valid)));

  `RJEC_ASSERT_KNOWN(ListValidKnown_A, list_valid_o)
  `RJEC_ASSERT(CountMatchesEntries_A, list_valid_o |-> list_count_o == list_entries)
  `RJEC_ASSERT(CountMatchesCells_A, count_q == cell_entries)

endmodule
