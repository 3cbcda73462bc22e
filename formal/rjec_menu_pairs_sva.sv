// Concurrent checks of the menu unit's pair array against its path schedule, bound into the pair array.
`include "rjec_assert.svh"

module rjec_menu_pairs_sva
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
#(
    parameter int unsigned TagWidth = 4
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input path_t                                            path_i,
    input close_info_t                                      close_o,
    input logic        [NumPairConds-1:0]                   pair_o,
    input logic        [    NumCells-1:0]                   held,
    input logic        [    NumCells-1:0]                   cell_valid,
    input logic        [    NumCells-1:0][NumPairConds-1:0] cell_pass,
    input logic        [    TagWidth-1:0]                   tag_q,
    input logic                                             or_valid_q,
    input logic        [    TagWidth-1:0]                   or_tag_q,
    input logic                                             close_valid,
    input logic        [    TagWidth-1:0]                   close_tag,
    input logic        [    TagWidth-1:0]                   open_tag_q,
    input logic        [NumPairConds-1:0]                   accumulated_q
);

  // CELLS
  // The bind places this module inside the pair array, so the cells are
  // reached by their names there.
  logic [NumCells-1:0]                       start;
  logic [NumCells-1:0][ObjectIndexWidth-1:0] start_index;
  logic [NumCells-1:0]                       pass_valid;
  logic [NumCells-1:0][    NumPairConds-1:0] pass;
  logic [NumCells-1:0]                       pass_gated;

  for (genvar j = 0; j < NumCells; j++) begin : g_cell_view
    assign start[j]       = g_cell[j].u_cell.start;
    assign start_index[j] = g_cell[j].u_cell.object_index_i;
    assign pass_valid[j]  = g_cell[j].u_cell.valid;
    assign pass[j]        = g_cell[j].u_cell.pass;
    assign pass_gated[j]  = pass_valid[j] || pass[j] == '0;
  end

  // WATCHED PAIR
  // Every event is watched that starts while none is in flight, and each
  // watch moves on to the next pair (j, k), so all 190 pairs take turns.
  typedef logic [ObjectIndexWidth-1:0] index_t;

  index_t first_q;
  index_t second_q;
  logic   watch_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= index_t'(1);
    end else if (path_i.header && watch_ready) begin
      if (first_q + 1'b1 < second_q) begin
        first_q <= first_q + 1'b1;
      end else begin
        first_q  <= '0;
        second_q <= second_q == index_t'(MaxObjects - 1) ? index_t'(1) : second_q + 1'b1;
      end
    end
  end

  // REFERENCE
  logic path_ok;
  logic start_ok;
  logic pair_once_ok;
  logic cell_result_ok;
  logic result_ok;
  logic tag_ok;
  logic close_ok;
  logic pair_ok;
  logic separate_ok;
  logic held_link;
  logic tag_link;
  logic accumulated_link;
  logic pair_count_link;
  logic line_link;
  logic all_cells;
  logic header_close;
  logic short_event;

  // The stage views serve the proof's symbolic pass bits only.
  // verilator lint_off PINCONNECTEMPTY
  rjec_menu_pairs_ref #(
      .TagWidth(TagWidth)
  ) u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .path_i            (path_i),
      .watch_i           (1'b1),
      .first_i           (first_q),
      .second_i          (second_q),
      .start_i           (start),
      .start_index_i     (start_index),
      .held_i            (held),
      .cell_valid_i      (cell_valid),
      .cell_pass_i       (cell_pass),
      .tag_i             (tag_q),
      .or_valid_i        (or_valid_q),
      .or_tag_i          (or_tag_q),
      .close_valid_i     (close_valid),
      .close_tag_i       (close_tag),
      .open_tag_i        (open_tag_q),
      .accumulated_i     (accumulated_q),
      .close_i           (close_o),
      .pair_i            (pair_o),
      .watch_ready_o     (watch_ready),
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
      .valid_watched_o   (),
      .valid_index_o     (),
      .acc_watched_o     (),
      .acc_count_o       (),
      .acc_o             (),
      .out_watched_o     (),
      .out_count_o       (),
      .all_cells_o       (all_cells),
      .header_close_o    (header_close),
      .short_event_o     (short_event),
      .event_open_o      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // INPUTS
  `RJEC_ASSERT(Path_M, path_ok)
  `RJEC_ASSERT(PassGated_M, &pass_gated)

  // PROPERTIES
  `RJEC_ASSERT(Start_A, start_ok)
  `RJEC_ASSERT(PairOnce_A, pair_once_ok)
  `RJEC_ASSERT(CellResult_A, cell_result_ok)
  `RJEC_ASSERT(Result_A, result_ok)
  `RJEC_ASSERT(Tag_A, tag_ok)
  `RJEC_ASSERT(Close_A, close_ok)
  `RJEC_ASSERT(Pair_A, pair_ok)
  `RJEC_ASSERT(Separate_A, separate_ok)
  `RJEC_ASSERT(Held_L, held_link)
  `RJEC_ASSERT(TagLink_L, tag_link)
  `RJEC_ASSERT(Accumulated_L, accumulated_link)
  `RJEC_ASSERT(PairCount_L, pair_count_link)
  `RJEC_ASSERT(Line_L, line_link)

  // COVERS
  `RJEC_COVER(AllCells_C, all_cells)
  `RJEC_COVER(HeaderClose_C, header_close)
  `RJEC_COVER(ShortEvent_C, short_event)

endmodule

bind rjec_menu_pairs rjec_menu_pairs_sva #(
    .TagWidth(TagWidth)
) u_pairs_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .path_i       (path_i),
    .close_o      (close_o),
    .pair_o       (pair_o),
    .held         (held),
    .cell_valid   (cell_valid),
    .cell_pass    (cell_pass),
    .tag_q        (tag_q),
    .or_valid_q   (or_valid_q),
    .or_tag_q     (or_tag_q),
    .close_valid  (close_valid),
    .close_tag    (close_tag),
    .open_tag_q   (open_tag_q),
    .accumulated_q(accumulated_q)
);
