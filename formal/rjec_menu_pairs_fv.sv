// Formal harness that holds the menu unit's pair array to one evaluation of every pair inside its own event.
module rjec_menu_pairs_fv
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input path_t                                                 path_i,
    input pair_cond_t [        NumPairConds-1:0]                 pair_conds_i,
    input logic                                                  watch_i,
    input logic       [    ObjectIndexWidth-1:0]                 first_i,
    input logic       [    ObjectIndexWidth-1:0]                 second_i,
    input logic       [$clog2(NumPairConds)-1:0]                 cond_i,
    input logic       [            NumCells-1:0][MaxObjects-1:0] value_i
);

  // UNIT UNDER PROOF
  close_info_t                    close;
  logic        [NumPairConds-1:0] pair;

  rjec_menu_pairs u_pairs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .path_i      (path_i),
      .pair_conds_i(pair_conds_i),
      .close_o     (close),
      .pair_o      (pair)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // CELLS, READ BY NAME
  // Each cell's pass bits are a cut point, so the harness reads the cut wire
  // and the valid bit that gates it.
  logic [NumCells-1:0]                       start;
  logic [NumCells-1:0][ObjectIndexWidth-1:0] start_index;
  logic [NumCells-1:0]                       pass_valid;
  logic [NumCells-1:0][    NumPairConds-1:0] pass;

  for (genvar j = 0; j < NumCells; j++) begin : g_cell
    assign start[j]       = u_pairs.g_cell[j].u_cell.start;
    assign start_index[j] = u_pairs.g_cell[j].u_cell.object_index_i;
    assign pass_valid[j]  = u_pairs.g_cell[j].u_cell.valid;
    assign pass[j]        = u_pairs.g_cell[j].u_cell.pass;
  end

  // REFERENCE
  localparam int unsigned TagWidth = 4;  // the array's event tag

  logic                        path_ok;
  logic                        start_ok;
  logic                        pair_once_ok;
  logic                        cell_result_ok;
  logic                        result_ok;
  logic                        tag_ok;
  logic                        close_ok;
  logic                        pair_ok;
  logic                        separate_ok;
  logic                        held_link;
  logic                        tag_link;
  logic                        accumulated_link;
  logic                        pair_count_link;
  logic                        line_link;
  logic                        valid_watched;
  logic [ObjectIndexWidth-1:0] valid_index;
  logic                        acc_watched;
  logic [ObjectIndexWidth-1:0] acc_count;
  logic [    NumPairConds-1:0] acc;
  logic                        out_watched;
  logic [ObjectIndexWidth-1:0] out_count;
  logic                        all_cells;
  logic                        header_close;
  logic                        short_event;
  logic                        event_open;

  // verilator lint_off PINCONNECTEMPTY
  rjec_menu_pairs_ref #(
      .TagWidth(TagWidth)
  ) u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .path_i            (path_i),
      .watch_i           (watch_i),
      .first_i           (first_i),
      .second_i          (second_i),
      .start_i           (start),
      .start_index_i     (start_index),
      .held_i            (u_pairs.held),
      .cell_valid_i      (u_pairs.cell_valid),
      .cell_pass_i       (u_pairs.cell_pass),
      .tag_i             (u_pairs.tag_q),
      .or_valid_i        (u_pairs.or_valid_q),
      .or_tag_i          (u_pairs.or_tag_q),
      .close_valid_i     (u_pairs.close_valid),
      .close_tag_i       (u_pairs.close_tag),
      .open_tag_i        (u_pairs.open_tag_q),
      .accumulated_i     (u_pairs.accumulated_q),
      .close_i           (close),
      .pair_i            (pair),
      .watch_ready_o     (),
      .path_ok_o         (path_ok),
      .start_ok_o        (start_ok),
      .pair_once_ok_o    (pair_once_ok),
      .cell_result_ok_o  (cell_result_ok),
      .result_ok_o       (result_ok),
      .tag_ok_o          (tag_ok),
      .close_ok_o        (close_ok),
      .pair_ok_o         (pair_ok),
      .separate_ok_o     (separate_ok),
      .held_link_o       (held_link),
      .tag_link_o        (tag_link),
      .accumulated_link_o(accumulated_link),
      .pair_count_link_o (pair_count_link),
      .line_link_o       (line_link),
      .valid_watched_o   (valid_watched),
      .valid_index_o     (valid_index),
      .acc_watched_o     (acc_watched),
      .acc_count_o       (acc_count),
      .acc_o             (acc),
      .out_watched_o     (out_watched),
      .out_count_o       (out_count),
      .all_cells_o       (all_cells),
      .header_close_o    (header_close),
      .short_event_o     (short_event),
      .event_open_o      (event_open)
  );
  // verilator lint_on PINCONNECTEMPTY

  // SYMBOLIC PASS BITS
  // Bit cond_i of pair (j, k) of the watched event is value_i[j][k], and
  // reach[n] is the OR of it over the pairs of the first n objects.
  logic [MaxObjects-1:0] column;
  logic [  MaxObjects:0] reach;
  logic                  any_pair;

  always_comb begin
    any_pair = 1'b0;
    reach[0] = 1'b0;
    for (int unsigned k = 0; k < MaxObjects; k++) begin
      column[k] = 1'b0;
      for (int unsigned j = 0; j < k; j++) begin
        column[k] = column[k] | value_i[j][k];
      end
      any_pair   = any_pair | column[k];
      reach[k+1] = any_pair;
    end
  end

  // The watched pair, condition bit and pass bits are free but fixed.
  logic [    ObjectIndexWidth-1:0]                 fixed_first_q;
  logic [    ObjectIndexWidth-1:0]                 fixed_second_q;
  logic [$clog2(NumPairConds)-1:0]                 fixed_cond_q;
  logic [            NumCells-1:0][MaxObjects-1:0] fixed_value_q;

  always_ff @(posedge clk_i) begin
    fixed_first_q  <= first_i;
    fixed_second_q <= second_i;
    fixed_cond_q   <= cond_i;
    fixed_value_q  <= value_i;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      WatchFixed_M :
      assume (first_i == fixed_first_q && second_i == fixed_second_q && cond_i == fixed_cond_q
              && value_i == fixed_value_q);
    end
    WatchedPair_M : assume (first_i < second_i && second_i < ObjectIndexWidth'(MaxObjects));
    if (rst_ni) begin
      Path_M : assume (path_ok);
    end
  end

  // A cell's pass bits are zero without its valid bit, as in the cell.
  for (genvar j = 0; j < NumCells; j++) begin : g_pass
    always_comb begin
      PassGated_M : assume (pass_valid[j] || pass[j] == '0);
      if (pass_valid[j] && valid_watched && valid_index > ObjectIndexWidth'(j)) begin
        PassValue_M : assume (pass[j][cond_i] == value_i[j][valid_index]);
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Start_A : assert (start_ok);
      PairOnce_A : assert (pair_once_ok);
      CellResult_A : assert (cell_result_ok);
      Result_A : assert (result_ok);
      Tag_A : assert (tag_ok);
      Close_A : assert (close_ok);
      Pair_A : assert (pair_ok);
      Separate_A : assert (separate_ok);
      Symbolic_A : assert (!out_watched || pair[cond_i] == reach[out_count]);
      Held_L : assert (held_link);
      TagLink_L : assert (tag_link);
      Accumulated_L : assert (accumulated_link);
      PairCount_L : assert (pair_count_link);
      Line_L : assert (line_link);
      Symbolic_L : assert (!acc_watched || acc[cond_i] == reach[acc_count]);
    end
  end

  // COVERS
  // A reset that hits an open event with pair results in flight, and a close
  // that leaves after it.
  logic busy_q;
  logic reset_hit_q;

  always_ff @(posedge clk_i) begin
    busy_q <= rst_ni && event_open && |u_pairs.cell_valid;
    if (first_q) begin
      reset_hit_q <= 1'b0;
    end else if (!rst_ni && busy_q) begin
      reset_hit_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      AllCells_C : cover (all_cells);
      HeaderClose_C : cover (header_close && out_watched && pair[cond_i]);
      ShortEvent_C : cover (short_event);
      CloseAfterReset_C : cover (close.valid && reset_hit_q);
    end
    if (!first_q) begin
      ResetInEvent_C : cover (!rst_ni && busy_q);
    end
  end
`endif

endmodule
