// Formal harness that holds each vertex result to the specification's choice for the searched histogram.
module rjec_puw_vertex_fv
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input hist_beat_t                hist_i,
    input logic                      clear_i,
    input logic                      search_i,
    input logic                      watch_i,
    input logic       [BinWidth-1:0] probe_i
);

  // UNIT UNDER PROOF
  vertex_result_t vertex;

  rjec_puw_vertex u_vertex (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .hist_i  (hist_i),
      .clear_i (clear_i),
      .search_i(search_i),
      .vertex_o(vertex)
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

  // REFERENCE
  // The stages of the search are read by name.
  logic    result_ok;
  logic    choice_ok;
  logic    sum_ok;
  logic    found_ok;
  logic    centre_ok;
  logic    limit_ok;
  logic    bins_ok;
  logic    snapshot_ok;
  logic    valid_ok;
  logic    window_ok;
  logic    level2_ok;
  logic    level4_ok;
  logic    best_ok;
  logic    format_ok;
  logic    watched_out;
  vertex_t watched_vertex;
  logic    window_tie;
  logic    full_tie;

  vertex_t [1:0] delay;

  for (genvar k = 0; k < 2; k++) begin : g_delay
    assign delay[k] = u_vertex.u_delay.g_stages.stage_q[k];
  end

  rjec_puw_vertex_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hist_i          (hist_i),
      .clear_i         (clear_i),
      .search_i        (search_i),
      .watch_i         (watch_i),
      .probe_i         (probe_i),
      .bins_i          (u_vertex.bins_q),
      .valid_i         (u_vertex.valid_q),
      .window_i        (u_vertex.window_q),
      .level2_i        (u_vertex.level2_q),
      .level4_i        (u_vertex.level4_q),
      .best_i          (u_vertex.best_q),
      .vertex_i        (u_vertex.vertex_q),
      .delay_i         (delay),
      .vertex_o_i      (vertex),
      .full_o          (),
      .result_ok_o     (result_ok),
      .choice_ok_o     (choice_ok),
      .sum_ok_o        (sum_ok),
      .found_ok_o      (found_ok),
      .centre_ok_o     (centre_ok),
      .limit_ok_o      (limit_ok),
      .bins_ok_o       (bins_ok),
      .snapshot_ok_o   (snapshot_ok),
      .valid_ok_o      (valid_ok),
      .window_ok_o     (window_ok),
      .level2_ok_o     (level2_ok),
      .level4_ok_o     (level4_ok),
      .best_ok_o       (best_ok),
      .format_ok_o     (format_ok),
      .watched_out_o   (watched_out),
      .watched_vertex_o(watched_vertex),
      .window_tie_o    (window_tie),
      .full_tie_o      (full_tie)
  );

  // The probed bin is free but fixed for the whole trace, so the choice is
  // checked against every bin.
  logic [BinWidth-1:0] probe_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  // A beat never comes with a clear or a search. The bound that the limit of
  // 64 beats to an event gives stands in for that limit, and also admits
  // longer events of lower pt.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      ProbeFixed_M : assume (probe_i == probe_q);
    end
    if (rst_ni) begin
      HistAlone_M : assume (!(hist_i.valid && (clear_i || search_i)));
      WindowLimit_M : assume (limit_ok);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Result_A : assert (result_ok);
      Choice_A : assert (choice_ok);
      WindowSum_A : assert (sum_ok);
      NoVertex_A : assert (found_ok);
      Centre_A : assert (centre_ok);
      Bins_L : assert (bins_ok);
      Snapshot_L : assert (snapshot_ok);
      Valid_L : assert (valid_ok);
      Window_L : assert (window_ok);
      Level2_L : assert (level2_ok);
      Level4_L : assert (level4_ok);
      Best_L : assert (best_ok);
      Format_L : assert (format_ok);
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FirstBin_C : cover (watched_out && watched_vertex.found && watched_vertex.bin == '0);
      LastBin_C : cover (watched_out && watched_vertex.found && watched_vertex.bin == '1);
      LonePeak_C : cover (watched_out && watched_vertex.found && window_tie);
      LowestBin_C : cover (watched_out && watched_vertex.found && full_tie);
      NoVertex_C : cover (watched_out && !watched_vertex.found);
    end
  end
`endif

endmodule
