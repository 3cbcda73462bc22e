// Formal harness that holds the tau engine's seed, signal and isolation masks to the tau rules.
module rjec_cone_tau_engine_fv
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic  [   EntryWidth-1:0] entry_i,
    input cell_t [     MaxCands-1:0] cells_i,
    input logic  [      PtWidth-1:0] seed_pt_i,
    input logic  [  RadiusWidth-1:0] signal_radius2_i,
    input logic  [  RadiusWidth-1:0] isolation_radius2_i,
    input logic  [TauLimitWidth-1:0] limit_i
);

  typedef logic [MaxCands-1:0] cand_mask_t;

  // PROCESS BUFFER
  // Loaded at the start edge as in the search, with the seed flags formed
  // from the incoming cells.
  cell_t      [     MaxCands-1:0] buffer_q;
  cand_mask_t                     seeds_q;
  logic       [  RadiusWidth-1:0] signal_radius2_q;
  logic       [  RadiusWidth-1:0] isolation_radius2_q;
  logic       [TauLimitWidth-1:0] limit_q;
  logic       [      PtWidth-1:0] seed_pt_q;
  cand_mask_t                     seeds_expected;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buffer_q  <= cells_i;
      seed_pt_q <= seed_pt_i;
      signal_radius2_q    <= signal_radius2_i;
      isolation_radius2_q <= isolation_radius2_i;
      limit_q   <= limit_i;
      for (int unsigned k = 0; k < MaxCands; k++) begin
        seeds_q[k] <= cells_i[k].valid && cells_i[k].cand.pt >= seed_pt_i
            && (cells_i[k].cand.pid == PID_CHARGED_HADRON || cells_i[k].cand.pid == PID_ELECTRON);
      end
    end
  end

  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (start_i) begin
      loaded_q <= 1'b1;
    end
  end

  for (genvar k = 0; k < MaxCands; k++) begin : g_seed
    assign seeds_expected[k] = buffer_q[k].valid && buffer_q[k].cand.pt >= seed_pt_q
        && (buffer_q[k].cand.pid == PID_CHARGED_HADRON || buffer_q[k].cand.pid == PID_ELECTRON);
  end

  // UNIT UNDER PROOF
  // verilator lint_off UNUSEDSIGNAL
  tau_write_t write;
  logic       done;
  logic       busy;
  // verilator lint_on UNUSEDSIGNAL

  rjec_cone_tau_engine u_tau (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .entry_i            (entry_i),
      .cells_i            (buffer_q),
      .seeds_i            (seeds_q),
      .signal_radius2_i   (signal_radius2_q),
      .isolation_radius2_i(isolation_radius2_q),
      .limit_i            (limit_q),
      .write_o            (write),
      .done_o             (done),
      .busy_o             (busy)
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
  logic       [              7:0] since;
  cand_mask_t                     in_tau;
  cand_mask_t                     seed;
  logic       [TauIndexWidth-1:0] iteration;
  logic                           stage_ok;
  logic                           seed_first;
  logic                           broadcast_ok;
  logic                           signal_disjoint;
  logic                           signal_inside;
  logic                           signal_valid;
  logic                           signal_complete;
  logic                           isolation_ok;
  logic                           write_ok;

  rjec_cone_tau_engine_ref u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .entry_i            (entry_i),
      .cells_i            (buffer_q),
      .seeds_i            (seeds_q),
      .signal_radius2_i   (signal_radius2_q),
      .isolation_radius2_i(isolation_radius2_q),
      .limit_i            (limit_q),
      .s2_valid_i         (u_tau.u_loop.s2_valid_q),
      .s2_eta_i           (u_tau.u_loop.s2_eta_q),
      .s2_phi_i           (u_tau.u_loop.s2_phi_q),
      .s3_valid_i         (u_tau.u_loop.s3_valid_q),
      .s3_seed_i          (u_tau.u_loop.s3_seed_q),
      .signal_i           (u_tau.signal),
      .isolation_i        (u_tau.isolation),
      .dr2_i              (u_tau.dr2),
      .write_i            (write),
      .since_o            (since),
      .in_tau_o           (in_tau),
      .seed_o             (seed),
      .iteration_o        (iteration),
      .stage_ok_o         (stage_ok),
      .seed_first_o       (seed_first),
      .broadcast_ok_o     (broadcast_ok),
      .signal_disjoint_o  (signal_disjoint),
      .signal_inside_o    (signal_inside),
      .signal_valid_o     (signal_valid),
      .signal_complete_o  (signal_complete),
      .isolation_ok_o     (isolation_ok),
      .write_ok_o         (write_ok)
  );

  // A search starts only once the one before it has had its 66 edges.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && start_i) begin
      StartWhenFree_M : assume (since >= 8'(SearchCycles));
    end
  end

  // LINKS TO THE ENGINE
  // The loop registers follow from the time since the start. They are read
  // by name.
  typedef struct packed {
    logic                       found;
    logic [TauIndexWidth-1:0]   index;
    logic [EntryWidth-1:0]      entry;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
  } side_t;

  logic loop_ok;
  logic [7:0] phase_since;
  side_t side;
  // same layout as the reference's expected write
  typedef struct packed {
    logic                     due;
    logic                     found;
    logic [TauIndexWidth-1:0] index;
    logic [EntryWidth-1:0]    entry;
    logic [PhiWidth-1:0]      phi;
    logic [EtaWidth-1:0]      eta;
  } expected_t;

  expected_t write_stage;

  assign phase_since = since - 8'd1;

  always_comb begin
    loop_ok = u_tau.u_loop.taken_q == in_tau
        && u_tau.u_loop.running_q == (since >= 8'd1 && since <= 8'(IterationCycles * (MaxTaus - 1) + 1));
    if (u_tau.u_loop.running_q) begin
      loop_ok = loop_ok && u_tau.u_loop.phase_q == phase_since[1:0]
          && u_tau.u_loop.iteration_q == TauIndexWidth'((since + 8'd2) >> 2)
          && u_tau.u_loop.entry_q == u_ref.entry_q;
    end
    loop_ok = loop_ok && u_tau.u_loop.s1_valid_q == (since >= 8'd2 && since <= 8'(IterationCycles * (MaxTaus - 1) + 2) && since[1:0] == 2'd2);
    if (u_tau.u_loop.s1_valid_q) begin
      loop_ok = loop_ok && u_tau.u_loop.s1_seed_q == seed && u_tau.u_loop.s1_index_q == iteration
          && u_tau.u_loop.s1_found_q == (seed != '0);
    end
    if (u_tau.u_loop.s2_valid_q) begin
      loop_ok = loop_ok && u_tau.u_loop.s2_seed_q == seed && u_tau.u_loop.s2_index_q == iteration
          && u_tau.u_loop.s2_found_q == (seed != '0);
    end
    if (u_tau.u_loop.s3_valid_q) begin
      loop_ok = loop_ok && u_tau.u_loop.s3_side_q.index == iteration
          && u_tau.u_loop.s3_side_q.found == (seed != '0) && u_tau.u_loop.s3_side_q.entry == u_ref.entry_q;
    end

    // The write side goes through the member register, the sums and the side
    // delay line.
    for (int unsigned i = 0; i < SumsLatency + 1; i++) begin
      write_stage = u_ref.expected_q[i];
      if (i == 0) begin
        loop_ok = loop_ok && u_tau.u_loop.members_valid_q == write_stage.due;
        side    = u_tau.u_loop.members_side_q;
      end else begin
        loop_ok = loop_ok && u_tau.u_sums.valid_q[i-1] == write_stage.due;
        side    = u_tau.u_loop.u_side_delay.g_stages.stage_q[i-1];
      end
      if (write_stage.due) begin
        loop_ok = loop_ok && side.found == write_stage.found && side.index == write_stage.index
            && side.entry == write_stage.entry
            && (!write_stage.found || (side.phi == write_stage.phi
                                       && side.eta == $signed(write_stage.eta)));
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      Stages_A : assert (stage_ok);
      SeedFirst_A : assert (seed_first);
      SeedBroadcast_A : assert (broadcast_ok);
      SignalDisjoint_A : assert (signal_disjoint);
      SignalInside_A : assert (signal_inside);
      SignalValid_A : assert (signal_valid);
      SignalComplete_A : assert (signal_complete);
      Isolation_A : assert (isolation_ok);
      Write_A : assert (write_ok);
      Loop_L : assert (loop_ok);
      Seeds_L : assert (loaded_q ? seeds_q == seeds_expected : since == '1);
    end
  end

  // COVERS
  // The cover task reaches each of these, which shows that the properties
  // above are not met by an engine that never finds a tau.
  cand_mask_t other_signal;
  logic member_stage;

  assign other_signal = u_tau.signal & ~u_tau.s3_seed;
  assign member_stage = u_tau.s3_valid && u_tau.s3_found;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      TauWithSignalAndIsolation_C :
      cover (member_stage && other_signal != '0 && u_tau.isolation != '0);
      IsolationInEarlierTau_C : cover (member_stage && (u_tau.isolation & u_tau.in_tau) != '0);
      InTauInSignalCone_C :
      cover (member_stage && (u_tau.valid_cells & u_tau.in_tau & u_tau.inside_signal) != '0);
      LimitReached_C : cover (u_tau.s3_valid && !u_tau.s3_found && (seeds_q & ~u_tau.in_tau) != '0);
      FoundWrite_C : cover (write.valid && write.result.found && write.index == 1);
    end
  end
`endif

endmodule
