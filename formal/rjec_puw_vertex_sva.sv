// Concurrent checks of the vertex search against the specification's choice, bound into the vertex unit.
`include "rjec_assert.svh"

module rjec_puw_vertex_sva
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
#(
    localparam int unsigned EntryWidth = 2 * HistWidth + BinWidth,
    localparam int unsigned Groups1 = NumBins / 4,
    localparam int unsigned Groups2 = Groups1 / 4
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input hist_beat_t                                               hist_i,
    input logic                                                     clear_i,
    input logic                                                     search_i,
    input vertex_result_t                                           vertex_o,
    input logic           [            NumBins-1:0][ HistWidth-1:0] bins_q,
    input logic           [VertexSearchLatency-1:0]                 valid_q,
    input logic           [            NumBins-1:0][EntryWidth-1:0] window_q,
    input logic           [            Groups1-1:0][EntryWidth-1:0] level2_q,
    input logic           [            Groups2-1:0][EntryWidth-1:0] level4_q,
    input logic           [         EntryWidth-1:0]                 best_q,
    input vertex_t                                                  vertex_q,
    input vertex_t                                                  delay0_q,
    input vertex_t                                                  delay1_q
);

  vertex_t [1:0] delay;

  assign delay = {delay1_q, delay0_q};

  // Eight references, each following every eighth search, so every search in
  // flight is followed and checked against every bin.
  localparam int unsigned Watches = VertexSearchLatency;

  logic [$clog2(Watches)-1:0] searches_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searches_q <= '0;
    end else if (search_i) begin
      searches_q <= searches_q + 1'b1;
    end
  end

  // REFERENCES
  logic [Watches-1:0] full;
  logic [Watches-1:0] result_ok;
  logic [Watches-1:0] choice_ok;
  logic [Watches-1:0] sum_ok;
  logic [Watches-1:0] found_ok;
  logic [Watches-1:0] centre_ok;
  logic [Watches-1:0] limit_ok;
  logic [Watches-1:0] bins_ok;
  logic [Watches-1:0] snapshot_ok;
  logic [Watches-1:0] valid_ok;
  logic [Watches-1:0] window_ok;
  logic [Watches-1:0] level2_ok;
  logic [Watches-1:0] level4_ok;
  logic [Watches-1:0] best_ok;
  logic [Watches-1:0] format_ok;

  for (genvar w = 0; w < Watches; w++) begin : g_watch
    rjec_puw_vertex_ref #(
        .Probe(1'b0)
    ) u_ref (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .hist_i          (hist_i),
        .clear_i         (clear_i),
        .search_i        (search_i),
        .watch_i         (searches_q == w),
        .probe_i         ('0),
        .bins_i          (bins_q),
        .valid_i         (valid_q),
        .window_i        (window_q),
        .level2_i        (level2_q),
        .level4_i        (level4_q),
        .best_i          (best_q),
        .vertex_i        (vertex_q),
        .delay_i         (delay),
        .vertex_o_i      (vertex_o),
        .full_o          (full[w]),
        .result_ok_o     (result_ok[w]),
        .choice_ok_o     (choice_ok[w]),
        .sum_ok_o        (sum_ok[w]),
        .found_ok_o      (found_ok[w]),
        .centre_ok_o     (centre_ok[w]),
        .limit_ok_o      (limit_ok[w]),
        .bins_ok_o       (bins_ok[w]),
        .snapshot_ok_o   (snapshot_ok[w]),
        .valid_ok_o      (valid_ok[w]),
        .window_ok_o     (window_ok[w]),
        .level2_ok_o     (level2_ok[w]),
        .level4_ok_o     (level4_ok[w]),
        .best_ok_o       (best_ok[w]),
        .format_ok_o     (format_ok[w]),
        .watched_out_o   (),
        .watched_vertex_o(),
        .window_tie_o    (),
        .full_tie_o      ()
    );
  end

  // INPUTS
  `RJEC_ASSERT_NEVER(HistAlone_M, hist_i.valid && (clear_i || search_i))
  `RJEC_ASSERT_NEVER(UsedLimit_M, hist_i.valid && full[0])
  `RJEC_ASSERT(WindowLimit_M, limit_ok[0])

  // PROPERTIES
  `RJEC_ASSERT(Result_A, result_ok[0])
  `RJEC_ASSERT(Choice_A, &choice_ok)
  `RJEC_ASSERT(WindowSum_A, &sum_ok)
  `RJEC_ASSERT(NoVertex_A, &found_ok)
  `RJEC_ASSERT(Centre_A, &centre_ok)
  `RJEC_ASSERT(Bins_L, bins_ok[0])
  `RJEC_ASSERT(Snapshot_L, &snapshot_ok)
  `RJEC_ASSERT(Valid_L, valid_ok[0])
  `RJEC_ASSERT(Window_L, &window_ok)
  `RJEC_ASSERT(Level2_L, &level2_ok)
  `RJEC_ASSERT(Level4_L, &level4_ok)
  `RJEC_ASSERT(Best_L, &best_ok)
  `RJEC_ASSERT(Format_L, &format_ok)

endmodule

bind rjec_puw_vertex rjec_puw_vertex_sva u_vertex_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .hist_i  (hist_i),
    .clear_i (clear_i),
    .search_i(search_i),
    .vertex_o(vertex_o),
    .bins_q  (bins_q),
    .valid_q (valid_q),
    .window_q(window_q),
    .level2_q(level2_q),
    .level4_q(level4_q),
    .best_q  (best_q),
    .vertex_q(vertex_q),
    .delay0_q(u_delay.g_stages.stage_q[0]),
    .delay1_q(u_delay.g_stages.stage_q[1])
);
