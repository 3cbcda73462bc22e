// Vertex histogram of the open event and the pipelined window-sum search at each complete close.
`include "rjec_assert.svh"

module rjec_puw_vertex
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  hist_beat_t     hist_i,
    input  logic           clear_i,
    input  logic           search_i,
    output vertex_result_t vertex_o
);

  // The window sums are taken at the search, then three stages of two compare
  // levels each and a format stage. The rest of the latency is a plain delay.
  localparam int unsigned SearchStages = 5;
  localparam int unsigned OutputDelay = VertexSearchLatency - SearchStages;
  localparam int unsigned Fanin = 4;
  localparam int unsigned Groups1 = NumBins / Fanin;
  localparam int unsigned Groups2 = Groups1 / Fanin;
  localparam logic [Z0Width-1:0] Z0Offset = 10'd512;  // z0 of -512 falls in bin 0

  typedef struct packed {
    logic [HistWidth-1:0] total;
    logic [HistWidth-1:0] peak;
    logic [BinWidth-1:0]  bin;
  } entry_t;

  // The key is the window sum, then the bin's own content. The higher bin
  // wins only on a larger key, so full ties go to the lowest bin.
  function automatic entry_t pick(entry_t low, entry_t high);
    return {high.total, high.peak} > {low.total, low.peak} ? high : low;
  endfunction

  function automatic entry_t best_of_four(entry_t [Fanin-1:0] entries);
    return pick(pick(entries[0], entries[1]), pick(entries[2], entries[3]));
  endfunction

  // HISTOGRAM
  logic [BinWidth-1:0] hist_bin;
  logic [PtWidth-1:0] capped_pt;
  logic [HistWidth:0] bin_sum;
  logic [NumBins-1:0][HistWidth-1:0] bins_d;
  logic [NumBins-1:0][HistWidth-1:0] bins_q;

  assign hist_bin  = BinWidth'((unsigned'(hist_i.z0) + Z0Offset) >> BinShift);
  assign capped_pt = hist_i.pt > PtCap ? PtCap : hist_i.pt;
  assign bin_sum   = (HistWidth + 1)'(bins_q[hist_bin]) + (HistWidth + 1)'(capped_pt);

  always_comb begin
    bins_d = bins_q;
    if (hist_i.valid) begin
      bins_d[hist_bin] = bin_sum[HistWidth-1:0];
    end
    if (clear_i || search_i) begin
      bins_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q <= '0;
    end else begin
      bins_q <= bins_d;
    end
  end

  // VALID
  logic [VertexSearchLatency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[VertexSearchLatency-2:0], search_i};
    end
  end

  // WINDOW SUMS
  // The sums are the snapshot of the searched event, so the bins are free for
  // the next event from the edge of the search on.
  logic [NumBins-1:0][HistWidth+1:0] window_d;
  entry_t [NumBins-1:0] window_q;

  for (genvar i = 0; i < NumBins; i++) begin : g_window
    logic [HistWidth-1:0] below;
    logic [HistWidth-1:0] above;

    if (i == 0) begin : g_first
      assign below = '0;
    end else begin : g_below
      assign below = bins_q[i-1];
    end

    if (i == NumBins - 1) begin : g_last
      assign above = '0;
    end else begin : g_above
      assign above = bins_q[i+1];
    end

    assign window_d[i] = (HistWidth + 2)'(below) + (HistWidth + 2)'(bins_q[i])
        + (HistWidth + 2)'(above);

    always_ff @(posedge clk_i) begin
      if (search_i) begin
        window_q[i].total <= window_d[i][HistWidth-1:0];
        window_q[i].peak  <= bins_q[i];
        window_q[i].bin   <= BinWidth'(i);
      end
    end
  end

  // COMPARE TREE
  entry_t [Groups1-1:0] level2_q;
  entry_t [Groups2-1:0] level4_q;
  // The winner's own bin content is not needed past the last compare, and
  // synthesis drops its register.
  // verilator lint_off UNUSEDSIGNAL
  entry_t best_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Groups1; g++) begin
      level2_q[g] <= best_of_four(window_q[g*Fanin+:Fanin]);
    end
    for (int unsigned g = 0; g < Groups2; g++) begin
      level4_q[g] <= best_of_four(level2_q[g*Fanin+:Fanin]);
    end
    best_q <= best_of_four(level4_q);
  end

  // FORMAT
  // Every window sum is zero exactly when every bin is, and the tree then
  // leaves bin 0 with a zero sum, so only z needs the found gate. The centre
  // wraps in Z0Width bits, which still gives 16 bin - 504 for every bin.
  vertex_t vertex_d;
  vertex_t vertex_q;

  always_comb begin
    vertex_d.found      = best_q.total != '0;
    vertex_d.bin        = best_q.bin;
    vertex_d.window_sum = best_q.total;
    vertex_d.z          = '0;
    if (vertex_d.found) begin
      vertex_d.z = signed'({best_q.bin, {BinShift{1'b0}}}) + BinCentreOffset;
    end
  end

  always_ff @(posedge clk_i) begin
    vertex_q <= vertex_d;
  end

  // OUTPUT DELAY
  vertex_t vertex_delayed;

  rjec_delay #(
      .Width($bits(vertex_t)),
      .Depth(OutputDelay)
  ) u_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(vertex_q),
      .data_o(vertex_delayed)
  );

  assign vertex_o.valid  = valid_q[VertexSearchLatency-1];
  assign vertex_o.vertex = vertex_delayed;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ControlKnown_A, {hist_i.valid, clear_i, search_i})
  `RJEC_ASSERT_NEVER(HistWithClear_A, hist_i.valid && (clear_i || search_i))
  `RJEC_ASSERT_NEVER(BinOverflow_A, hist_i.valid && bin_sum[HistWidth])
  `RJEC_ASSERT_KNOWN(ValidKnown_A, vertex_o.valid)
  `RJEC_ASSERT(
      NoVertexZero_A,
      vertex_o.valid && !vertex_o.vertex.found |-> vertex_o.vertex.bin == '0 && vertex_o.vertex.z == '0 && vertex_o.vertex.window_sum == '0)

  for (genvar i = 0; i < NumBins; i++) begin : g_window_checks
    `RJEC_ASSERT_NEVER(WindowOverflow_A, search_i && window_d[i][HistWidth+1:HistWidth] != '0)
  end

  `RJEC_COVER(BackToBackSearch_C, search_i ##1 search_i)
  `RJEC_COVER(NoVertex_C, vertex_o.valid && !vertex_o.vertex.found)
  `RJEC_COVER(LastBin_C, vertex_o.valid && vertex_o.vertex.bin == BinWidth'(NumBins - 1))
  `RJEC_COVER(HistBeforeSearch_C, hist_i.valid ##1 search_i)

endmodule
