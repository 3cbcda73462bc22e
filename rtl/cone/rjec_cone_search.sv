// Process buffer, register copy and the jet and tau engines of the cone finder.
`include "rjec_assert.svh"

module rjec_cone_search
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  handoff_t                        handoff_i,
    input  cell_t          [  MaxCands-1:0] cells_i,
    // The jet area is copied by the results queue.
    // verilator lint_off UNUSEDSIGNAL
    input  search_config_t                  config_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            search_free_o,
    output jet_write_t                      jet_write_o,
    output tau_write_t                      tau_write_o,
    output logic                            done_o,
    output logic           [EntryWidth-1:0] done_entry_o
);

  localparam int unsigned BusyWidth = $clog2(SearchCycles);
  localparam logic [BusyWidth-1:0] BusyCycles = BusyWidth'(SearchCycles - 1);

  logic load;

  assign load = handoff_i.valid && handoff_i.search;

  // PROCESS BUFFER AND REGISTER COPY
  // The seed thresholds are applied as the cells arrive, so the first seed
  // search starts from registers in the cycle after the hand-off. The copy
  // keeps only the radii and limits, which the engines read later.
  cell_t [MaxCands-1:0] buffer_q;
  cand_mask_t jet_seeds_q;
  cand_mask_t tau_seeds_q;
  logic [RadiusWidth-1:0] jet_radius2_q;
  logic [JetLimitWidth-1:0] jet_limit_q;
  logic [RadiusWidth-1:0] tau_signal_radius2_q;
  logic [RadiusWidth-1:0] tau_isolation_radius2_q;
  logic [TauLimitWidth-1:0] tau_limit_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      buffer_q <= cells_i;
      for (int unsigned k = 0; k < MaxCands; k++) begin
        jet_seeds_q[k] <= cells_i[k].valid && cells_i[k].cand.pt >= config_i.jet_seed_pt;
        tau_seeds_q[k] <= cells_i[k].valid && cells_i[k].cand.pt >= config_i.tau_seed_pt &&
            (cells_i[k].cand.pid == PID_CHARGED_HADRON || cells_i[k].cand.pid == PID_ELECTRON);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_radius2_q           <= SearchConfigReset.jet_radius2;
      jet_limit_q             <= SearchConfigReset.jet_limit;
      tau_signal_radius2_q    <= SearchConfigReset.tau_signal_radius2;
      tau_isolation_radius2_q <= SearchConfigReset.tau_isolation_radius2;
      tau_limit_q             <= SearchConfigReset.tau_limit;
    end else if (load) begin
      jet_radius2_q           <= config_i.jet_radius2;
      jet_limit_q             <= config_i.jet_limit;
      tau_signal_radius2_q    <= config_i.tau_signal_radius2;
      tau_isolation_radius2_q <= config_i.tau_isolation_radius2;
      tau_limit_q             <= config_i.tau_limit;
    end
  end

  // OCCUPANCY
  logic [BusyWidth-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (load) begin
      busy_q <= BusyCycles;
    end else if (busy_q != '0) begin
      busy_q <= busy_q - 1'b1;
    end
  end

  assign search_free_o = busy_q == '0;

  // ENGINES
  logic jet_done;
  logic jet_busy;
  logic tau_done;
  logic tau_busy;

  rjec_cone_jet_engine u_jet_engine (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (load),
      .entry_i  (handoff_i.entry),
      .cells_i  (buffer_q),
      .seeds_i  (jet_seeds_q),
      .radius2_i(jet_radius2_q),
      .limit_i  (jet_limit_q),
      .write_o  (jet_write_o),
      .done_o   (jet_done),
      .busy_o   (jet_busy)
  );

  rjec_cone_tau_engine u_tau_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (load),
      .entry_i            (handoff_i.entry),
      .cells_i            (buffer_q),
      .seeds_i            (tau_seeds_q),
      .signal_radius2_i   (tau_signal_radius2_q),
      .isolation_radius2_i(tau_isolation_radius2_q),
      .limit_i            (tau_limit_q),
      .write_o            (tau_write_o),
      .done_o             (tau_done),
      .busy_o             (tau_busy)
  );

  // DONE
  // The jet search has twice the iterations of the tau search, so its last
  // write is the last of the event.
  assign done_o = jet_done;
  assign done_entry_o = jet_write_o.entry;

  // ASSERTIONS
  // Each hand-off is checked against the time of the one before it, which is
  // tracked here apart from the occupancy counter.
  logic [TimeWidth-1:0] since_load_q;
  logic tau_done_seen_q;
  logic [EntryWidth-1:0] tau_done_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_load_q     <= '1;
      tau_done_seen_q  <= 1'b0;
      tau_done_entry_q <= '0;
    end else begin
      if (load) begin
        since_load_q <= '0;
      end else if (since_load_q != '1) begin
        since_load_q <= since_load_q + 1'b1;
      end
      if (tau_done) begin
        tau_done_seen_q  <= 1'b1;
        tau_done_entry_q <= tau_write_o.entry;
      end else if (jet_done) begin
        tau_done_seen_q <= 1'b0;
      end
    end
  end

  `RJEC_ASSERT_KNOWN(HandoffKnown_A, load)
  `RJEC_ASSERT_KNOWN(FreeKnown_A, search_free_o)
  `RJEC_ASSERT_KNOWN(DoneKnown_A, done_o)
  `RJEC_ASSERT(HandoffWhenFree_A, load |-> search_free_o)
  `RJEC_ASSERT(FreeAfterSearchCycles_A,
               search_free_o == (since_load_q >= TimeWidth'(SearchCycles - 1)))
  `RJEC_ASSERT(BufferNotReadAfterSearch_A,
               jet_busy || tau_busy |-> since_load_q < TimeWidth'(SearchCycles))
  `RJEC_ASSERT(JetWriteInTime_A, jet_write_o.valid |-> since_load_q < TimeWidth'(SearchCycles + 4))
  `RJEC_ASSERT(TauWriteInTime_A, tau_write_o.valid |-> since_load_q < TimeWidth'(SearchCycles + 4))
  `RJEC_ASSERT(TauDoneFirst_A, done_o |-> tau_done_seen_q && tau_done_entry_q == done_entry_o)

endmodule
