// Concurrent order checks of the cone sorter's cells, with the rank of a few candidates of each event.
`include "rjec_assert.svh"

module rjec_cone_sorter_sva
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input cand_beat_t                cand_i,
    input cell_t      [MaxCands-1:0] cell_q,
    input logic                      cand_insert,
    input logic                      clear
);

  // Arrival numbers within an event of the candidates whose rank is followed
  localparam int unsigned Watches = 3;
  localparam logic [Watches-1:0][CountWidth-1:0] WatchArrival = {7'd40, 7'd5, 7'd0};

  // REFERENCES
  logic [Watches-1:0] sorted;
  logic [Watches-1:0] empty_zero;
  logic [Watches-1:0] count_ok;
  logic [Watches-1:0] rank_ok;
  logic [Watches-1:0] rank_range;

  for (genvar w = 0; w < Watches; w++) begin : g_watch
    logic [CountWidth-1:0] count;
    logic                  watch;

    assign watch = (clear ? '0 : count) == WatchArrival[w];

    rjec_cone_sorter_ref u_ref (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .insert_i    (cand_insert),
        .clear_i     (clear),
        .watch_i     (watch),
        .cand_i      (cand_i.cand),
        .cells_i     (cell_q),
        .count_o     (count),
        .sorted_o    (sorted[w]),
        .empty_zero_o(empty_zero[w]),
        .count_ok_o  (count_ok[w]),
        .rank_ok_o   (rank_ok[w]),
        .rank_range_o(rank_range[w])
    );
  end

  // PROPERTIES
  `RJEC_ASSERT(Sorted_A, sorted[0])
  `RJEC_ASSERT(EmptyZero_A, empty_zero[0])
  `RJEC_ASSERT(Count_A, count_ok[0])
  `RJEC_ASSERT(Rank_A, &rank_ok)
  `RJEC_ASSERT(RankRange_L, &rank_range)

endmodule

bind rjec_cone_sorter rjec_cone_sorter_sva u_sorter_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cand_i     (cand_i),
    .cell_q     (cell_q),
    .cand_insert(cand_insert),
    .clear      (clear)
);
