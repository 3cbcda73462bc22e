// Reference rank of one watched candidate in the cone sorter, and the order checks of the cells.
module rjec_cone_sorter_ref
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   insert_i,      // the sorter takes cand_i at this edge
    input  logic                   clear_i,       // the sorter empties its cells at this edge
    input  logic                   watch_i,       // track the candidate inserted now
    input  cand_t                  cand_i,
    input  cell_t [  MaxCands-1:0] cells_i,
    output logic  [CountWidth-1:0] count_o,
    output logic                   sorted_o,
    output logic                   empty_zero_o,
    output logic                   count_ok_o,
    output logic                   rank_ok_o,
    output logic                   rank_range_o
);

  localparam int unsigned KeyWidth = PtWidth + 1;
  localparam logic [CountWidth-1:0] Full = CountWidth'(MaxCands);

  typedef logic [KeyWidth-1:0] sort_key_t;

  function automatic sort_key_t key_of(cell_t entry);
    return {entry.valid, entry.cand.pt};
  endfunction

  // RANK OF A NEW CANDIDATE
  // It goes below every cell with an equal or higher key.
  sort_key_t                  new_key;
  logic      [CountWidth-1:0] new_rank;
  logic      [  MaxCands-1:0] valid_cells;

  assign new_key = {1'b1, cand_i.pt};

  always_comb begin
    new_rank = '0;
    for (int unsigned k = 0; k < MaxCands; k++) begin
      valid_cells[k] = cells_i[k].valid;
      if (key_of(cells_i[k]) >= new_key) begin
        new_rank = new_rank + 1'b1;
      end
    end
  end

  // EVENT AND WATCHED CANDIDATE
  // The count of inserted candidates and the rank of the watched one stop
  // at 64, where a candidate is pushed out.
  logic  [CountWidth-1:0] count_q;
  logic                   watched_q;
  cand_t                  watched_cand_q;
  logic  [CountWidth-1:0] above_q;
  logic  [CountWidth-1:0] count_base;
  logic                   keep_watched;

  assign count_base   = clear_i ? '0 : count_q;
  assign keep_watched = watched_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      watched_q <= 1'b0;
      above_q   <= '0;
    end else begin
      if (insert_i) begin
        count_q <= count_base == Full ? Full : count_base + 1'b1;
      end else begin
        count_q <= count_base;
      end

      if (insert_i && watch_i) begin
        watched_q      <= clear_i || new_rank < Full;
        watched_cand_q <= cand_i;
        above_q        <= clear_i ? '0 : new_rank;
      end else begin
        watched_q <= keep_watched;
        if (keep_watched && insert_i && new_key > {1'b1, watched_cand_q.pt} && above_q != Full) begin
          above_q <= above_q + 1'b1;
        end
      end
    end
  end

  // CHECKS
  cell_t                  watched_cell;
  logic  [  MaxCands-1:0] order_ok;
  logic  [  MaxCands-1:0] zero_ok;
  logic  [CountWidth-1:0] valid_count;

  always_comb begin
    watched_cell       = '0;
    watched_cell.valid = 1'b1;
    watched_cell.cand  = watched_cand_q;
    valid_count        = '0;
    for (int unsigned k = 0; k < MaxCands; k++) begin
      order_ok[k] = k == 0 || key_of(cells_i[k-1]) >= key_of(cells_i[k]);
      zero_ok[k]  = cells_i[k].valid || cells_i[k] == '0;
      valid_count = valid_count + CountWidth'(cells_i[k].valid);
    end
  end

  assign count_o = count_q;
  assign sorted_o = &order_ok;
  assign empty_zero_o = &zero_ok;
  assign count_ok_o = valid_count == count_q;
  assign rank_ok_o    = !watched_q || above_q == Full
      || cells_i[above_q[CandIndexWidth-1:0]] == watched_cell;

  // A watched candidate still in the cells has fewer cells above it than the
  // cells hold.
  assign rank_range_o = !watched_q || above_q == Full || above_q < count_q;

endmodule
