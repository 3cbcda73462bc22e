// Reference histogram and vertex choice of the weighting unit, with the stage checks of one watched search.
module rjec_puw_vertex_ref
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
#(
    parameter bit Probe = 1'b1,  // compare the choice with probe_i alone
    localparam int unsigned Groups1 = NumBins / 4,
    localparam int unsigned Groups2 = Groups1 / 4,
    localparam int unsigned DelayStages = VertexSearchLatency - 6,
    localparam int unsigned EntryWidth = 2 * HistWidth + BinWidth
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  hist_beat_t                                               hist_i,
    input  logic                                                     clear_i,
    input  logic                                                     search_i,
    input  logic                                                     watch_i,
    input  logic           [           BinWidth-1:0]                 probe_i,
    input  logic           [            NumBins-1:0][ HistWidth-1:0] bins_i,
    input  logic           [VertexSearchLatency-1:0]                 valid_i,
    input  logic           [            NumBins-1:0][EntryWidth-1:0] window_i,
    input  logic           [            Groups1-1:0][EntryWidth-1:0] level2_i,
    input  logic           [            Groups2-1:0][EntryWidth-1:0] level4_i,
    input  logic           [         EntryWidth-1:0]                 best_i,
    input  vertex_t                                                  vertex_i,
    input  vertex_t        [        DelayStages-1:0]                 delay_i,
    input  vertex_result_t                                           vertex_o_i,
    output logic                                                     full_o,
    output logic                                                     result_ok_o,
    output logic                                                     choice_ok_o,
    output logic                                                     sum_ok_o,
    output logic                                                     found_ok_o,
    output logic                                                     centre_ok_o,
    output logic                                                     limit_ok_o,
    output logic                                                     bins_ok_o,
    output logic                                                     snapshot_ok_o,
    output logic                                                     valid_ok_o,
    output logic                                                     window_ok_o,
    output logic                                                     level2_ok_o,
    output logic                                                     level4_ok_o,
    output logic                                                     best_ok_o,
    output logic                                                     format_ok_o,
    output logic                                                     watched_out_o,
    output vertex_t                                                  watched_vertex_o,
    output logic                                                     window_tie_o,
    output logic                                                     full_tie_o
);

  localparam int unsigned BinsWidth = HistWidth + 1;
  localparam int unsigned SumWidth = HistWidth + 3;
  localparam int unsigned KeyWidth = 2 * HistWidth;
  localparam logic [PtWidth-1:0] Cap = 16'd1023;

  typedef struct packed {
    logic [HistWidth-1:0] total;
    logic [HistWidth-1:0] peak;
    logic [BinWidth-1:0]  bin;
  } entry_t;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [NumBins-1:0][BinsWidth-1:0] hist_t;

  // Bins outside 0 to 63 count as zero.
  function automatic logic [SumWidth-1:0] window_of(hist_t hist, int i);
    logic [SumWidth-1:0] sum;
    sum = SumWidth'(hist[i]);
    if (i > 0) begin
      sum = sum + SumWidth'(hist[i-1]);
    end
    if (i < NumBins - 1) begin
      sum = sum + SumWidth'(hist[i+1]);
    end
    return sum;
  endfunction

  // HISTOGRAM
  // The bins are one bit wider than the unit's, so an overflow shows as a
  // mismatch.
  int                     beat_z;
  logic  [  BinWidth-1:0] beat_bin;
  logic  [   PtWidth-1:0] beat_pt;
  hist_t                  bins_q;
  logic  [CountWidth-1:0] count_q;

  assign beat_z   = int'(hist_i.z0);
  assign beat_bin = BinWidth'((beat_z + 512) >>> BinShift);
  assign beat_pt  = hist_i.pt > Cap ? Cap : hist_i.pt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q  <= '0;
      count_q <= '0;
    end else if (clear_i || search_i) begin
      bins_q  <= '0;
      count_q <= '0;
    end else if (hist_i.valid) begin
      bins_q[beat_bin] <= bins_q[beat_bin] + BinsWidth'(beat_pt);
      count_q          <= count_q + 1'b1;
    end
  end

  assign full_o = count_q == CountWidth'(MaxCands);

  // With at most 64 beats at the cap of 1023, three neighbouring bins hold at
  // most 65,472.
  localparam logic [SumWidth-1:0] WindowMax = SumWidth'(MaxCands * 1023);

  logic [NumBins-1:0][SumWidth-1:0] bins_window;
  logic [NumBins-1:0]               limit_ok;

  always_comb begin
    bins_ok_o = 1'b1;
    for (int i = 0; i < NumBins; i++) begin
      bins_window[i] = window_of(bins_q, i);
      bins_ok_o      = bins_ok_o && BinsWidth'(bins_i[i]) == bins_q[i];
      limit_ok[i]    = bins_window[i] <= WindowMax;
    end
  end

  assign limit_ok_o = &limit_ok;

  // SEARCHES IN FLIGHT
  logic [VertexSearchLatency-1:0] search_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= '0;
    end else begin
      search_q <= {search_q[VertexSearchLatency-2:0], search_i};
    end
  end

  assign valid_ok_o  = valid_i == search_q;
  assign result_ok_o = vertex_o_i.valid == search_q[VertexSearchLatency-1];

  // WATCHED SEARCH
  // The snapshot holds the bins and window sums of the searched histogram.
  logic                              watched_q;
  logic  [        2:0]               age_q;  // 0 to VertexSearchLatency - 1
  hist_t                             snap_q;
  logic  [NumBins-1:0][SumWidth-1:0] snap_window_q;
  logic                              snap_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      age_q     <= '0;
    end else if (search_i && watch_i) begin
      watched_q     <= 1'b1;
      age_q         <= '0;
      snap_q        <= bins_q;
      snap_window_q <= bins_window;
      snap_any_q    <= bins_q != '0;
    end else begin
      watched_q <= watched_q && age_q != 3'(VertexSearchLatency - 1);
      age_q     <= age_q + 1'b1;
    end
  end

  // KEYS
  // Under the bound every window sum fits the unit's 16 bits. A window sum of
  // zero has an empty bin, and an empty histogram has only zero sums.
  key_t [NumBins-1:0] key;
  key_t               probe_key;
  logic [NumBins-1:0] snap_ok;

  always_comb begin
    for (int i = 0; i < NumBins; i++) begin
      key[i] = {HistWidth'(snap_window_q[i]), HistWidth'(snap_q[i])};
      snap_ok[i] = snap_window_q[i] <= WindowMax
          && (snap_window_q[i] != '0 || snap_q[i] == '0)
          && (snap_any_q || snap_window_q[i] == '0);
    end
  end

  assign probe_key     = key[probe_i];
  assign snapshot_ok_o = !watched_q || &snap_ok;

  // The entry holds the window sum and content of its own bin, which lies in
  // bins lo to lo + size - 1.
  function automatic logic genuine(entry_t entry, int lo, int size);
    logic ok;
    ok = 1'b0;
    for (int k = lo; k < lo + size; k++) begin
      if (int'(entry.bin) == k && key[k] == {entry.total, entry.peak}) begin
        ok = 1'b1;
      end
    end
    return ok;
  endfunction

  // No bin of lo to lo + size - 1 has a larger key than the entry, nor an
  // equal key at a lower bin. With Probe only the probed bin is compared.
  function automatic logic dominant(entry_t entry, int lo, int size);
    key_t entry_key;
    logic ok;
    entry_key = {entry.total, entry.peak};
    ok        = 1'b1;
    if (Probe) begin
      if (int'(probe_i) >= lo && int'(probe_i) < lo + size) begin
        ok = probe_key < entry_key || (probe_key == entry_key && entry.bin <= probe_i);
      end
    end else begin
      for (int j = lo; j < lo + size; j++) begin
        if (key[j] > entry_key || (key[j] == entry_key && int'(entry.bin) > j)) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // STAGES
  entry_t [NumBins-1:0] window_entry;
  entry_t [Groups1-1:0] level2_entry;
  entry_t [Groups2-1:0] level4_entry;
  entry_t               best_entry;
  logic   [NumBins-1:0] window_match;
  logic   [Groups1-1:0] level2_match;
  logic   [Groups2-1:0] level4_match;
  logic                 best_match;

  always_comb begin
    for (int unsigned i = 0; i < NumBins; i++) begin
      window_entry[i] = window_i[i];
      window_match[i] = key[i] == {window_entry[i].total, window_entry[i].peak}
          && window_entry[i].bin == BinWidth'(i);
    end
    for (int unsigned g = 0; g < Groups1; g++) begin
      level2_entry[g] = level2_i[g];
      level2_match[g] = genuine(level2_entry[g], 4 * g, 4) && dominant(level2_entry[g], 4 * g, 4);
    end
    for (int unsigned g = 0; g < Groups2; g++) begin
      level4_entry[g] = level4_i[g];
      level4_match[g] = genuine(level4_entry[g], 16 * g, 16) &&
          dominant(level4_entry[g], 16 * g, 16);
    end
    best_entry = best_i;
    best_match = genuine(best_entry, 0, NumBins) && dominant(best_entry, 0, NumBins);
  end

  assign window_ok_o = !(watched_q && age_q == 3'd0) || &window_match;
  assign level2_ok_o = !(watched_q && age_q == 3'd1) || &level2_match;
  assign level4_ok_o = !(watched_q && age_q == 3'd2) || &level4_match;
  assign best_ok_o   = !(watched_q && age_q == 3'd3) || best_match;

  // RESULT
  // Ages 4 to 7 hold the formatted result, from the unit's vertex register
  // through the delay to the port. The key of a result is its window sum and
  // the content of its bin. With Probe a result without a vertex is checked
  // against the probed bin only, which must be empty.
  vertex_t checked;
  entry_t  checked_entry;
  int      centre;
  logic    checked_choice;
  logic    checked_sum;
  logic    checked_found;
  logic    checked_centre;
  logic    checked_all;
  logic    empty;

  always_comb begin
    case (age_q)
      3'd4:    checked = vertex_i;
      3'd5:    checked = delay_i[0];
      3'd6:    checked = delay_i[1];
      default: checked = vertex_o_i.vertex;
    endcase
    checked_entry.total = checked.window_sum;
    checked_entry.peak  = HistWidth'(snap_q[checked.bin]);
    checked_entry.bin   = checked.bin;
    centre              = 16 * int'(checked.bin) - 504;
    empty               = Probe ? snap_q[probe_i] == '0 : !snap_any_q;
    checked_sum         = snap_window_q[checked.bin] == SumWidth'(checked.window_sum);
    checked_choice      = dominant(checked_entry, 0, NumBins);
    checked_found       = checked.found ? snap_any_q : empty;
    checked_centre      = checked.found ? int'(checked.z) == centre : checked.z == '0;
    checked_all         = checked_choice && checked_sum && checked_found && checked_centre;
  end

  assign watched_out_o = watched_q && age_q == 3'd7 && vertex_o_i.valid;
  assign watched_vertex_o = checked;
  assign choice_ok_o = !watched_out_o || checked_choice;
  assign sum_ok_o = !watched_out_o || checked_sum;
  assign found_ok_o = !watched_out_o || checked_found;
  assign centre_ok_o = !watched_out_o || checked_centre;
  assign format_ok_o = !(watched_q && age_q >= 3'd4 && age_q <= 3'd6) || checked_all;

  // TIES
  // For the covers: the probed bin is the result's lower neighbour with the
  // same window sum, or a higher bin with the same key.
  assign window_tie_o = checked.bin != '0 && probe_i == checked.bin - 1'b1
      && snap_window_q[probe_i] == snap_window_q[checked.bin];
  assign full_tie_o = probe_i > checked.bin && probe_key == key[checked.bin];

endmodule
