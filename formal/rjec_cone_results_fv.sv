// Formal harness that holds the results queue and both record writers to one record of each kind per entry, in order and on time.
module rjec_cone_results_fv
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
  import rjec_cone_results_ref_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic           [    TimeWidth-1:0] cycle_i,
    input allocate_t                          alloc_i,
    input handoff_t                           handoff_i,
    input search_config_t                     config_i,
    input jet_write_t                         jet_write_i,
    input tau_write_t                         tau_write_i,
    input logic                               done_i,
    input logic           [   EntryWidth-1:0] done_entry_i,
    input logic           [JetIndexWidth-1:0] watch_jet_i,
    input logic           [TauIndexWidth-1:0] watch_tau_i
);

  // UNITS UNDER PROOF
  logic                              queue_full;
  logic           [  EntryWidth-1:0] alloc_entry;
  logic                              head_valid;
  logic                              head_start;
  event_context_t                    head_info;
  logic                              head_overrun;
  logic           [   AreaWidth-1:0] head_jet_area;
  jet_result_t    [     MaxJets-1:0] head_jets;
  tau_result_t    [     MaxTaus-1:0] head_taus;
  logic           [NumJetsWidth-1:0] head_num_jets;
  logic           [NumTausWidth-1:0] head_num_taus;
  event_context_t                    next_info;
  logic                              jet_last;
  logic                              tau_last;
  logic                              jet_tvalid;
  logic           [   WordWidth-1:0] jet_tdata;
  logic           [     BxWidth-1:0] jet_tuser;
  logic                              jet_tlast;
  logic                              tau_tvalid;
  logic           [   WordWidth-1:0] tau_tdata;
  logic           [     BxWidth-1:0] tau_tuser;
  logic                              tau_tlast;

  rjec_cone_results u_results (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_i),
      .alloc_i        (alloc_i),
      .handoff_i      (handoff_i),
      .config_i       (config_i),
      .jet_write_i    (jet_write_i),
      .tau_write_i    (tau_write_i),
      .done_i         (done_i),
      .done_entry_i   (done_entry_i),
      .queue_full_o   (queue_full),
      .alloc_entry_o  (alloc_entry),
      .head_valid_o   (head_valid),
      .head_start_o   (head_start),
      .head_info_o    (head_info),
      .head_overrun_o (head_overrun),
      .head_jet_area_o(head_jet_area),
      .head_jets_o    (head_jets),
      .head_taus_o    (head_taus),
      .head_num_jets_o(head_num_jets),
      .head_num_taus_o(head_num_taus),
      .next_info_o    (next_info),
      .jet_last_i     (jet_last),
      .tau_last_i     (tau_last)
  );

  rjec_cone_jet_out u_jet_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (head_start),
      .entry_valid_i(head_valid),
      .next_info_i  (next_info),
      .jet_area_i   (head_jet_area),
      .jets_i       (head_jets),
      .num_jets_i   (head_num_jets),
      .last_o       (jet_last),
      .tvalid_o     (jet_tvalid),
      .tdata_o      (jet_tdata),
      .tuser_o      (jet_tuser),
      .tlast_o      (jet_tlast)
  );

  rjec_cone_tau_out u_tau_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (head_start),
      .entry_valid_i(head_valid),
      .info_i       (head_info),
      .overrun_i    (head_overrun),
      .taus_i       (head_taus),
      .num_jets_i   (head_num_jets),
      .num_taus_i   (head_num_taus),
      .last_o       (tau_last),
      .tvalid_o     (tau_tvalid),
      .tdata_o      (tau_tdata),
      .tuser_o      (tau_tuser),
      .tlast_o      (tau_tlast)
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

  // The watched indices are free but fixed for the whole trace.
  logic [JetIndexWidth-1:0] watch_jet_q;
  logic [TauIndexWidth-1:0] watch_tau_q;

  always_ff @(posedge clk_i) begin
    watch_jet_q <= watch_jet_i;
    watch_tau_q <= watch_tau_i;
  end

  // REFERENCES
  results_checks_t queue_checks;
  results_inputs_t queue_inputs;
  results_lemmas_t queue_lemmas;

  rjec_cone_results_ref #(
      .Watch(1'b1)
  ) u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .watch_jet_i    (watch_jet_i),
      .watch_tau_i    (watch_tau_i),
      .cycle_i        (cycle_i),
      .alloc_i        (alloc_i),
      .handoff_i      (handoff_i),
      .config_i       (config_i),
      .jet_write_i    (jet_write_i),
      .tau_write_i    (tau_write_i),
      .done_i         (done_i),
      .done_entry_i   (done_entry_i),
      .queue_full_i   (queue_full),
      .alloc_entry_i  (alloc_entry),
      .head_valid_i   (head_valid),
      .head_start_i   (head_start),
      .head_info_i    (head_info),
      .head_overrun_i (head_overrun),
      .head_jet_area_i(head_jet_area),
      .head_jets_i    (head_jets),
      .head_taus_i    (head_taus),
      .head_num_jets_i(head_num_jets),
      .head_num_taus_i(head_num_taus),
      .jet_last_i     (jet_last),
      .tau_last_i     (tau_last),
      .checks_o       (queue_checks),
      .inputs_o       (queue_inputs),
      .lemmas_o       (queue_lemmas)
  );

  logic                    jet_last_ok;
  logic                    jet_valid_ok;
  logic                    jet_word_ok;
  logic                    jet_start_idle;
  logic                    jet_count_range;
  logic                    jet_held;
  logic                    jet_active;
  logic [NumJetsWidth-1:0] jet_next;

  rjec_cone_jet_out_ref #(
      .Watch(1'b1)
  ) u_jet_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .watch_i      (watch_jet_i),
      .start_i      (head_start),
      .entry_valid_i(head_valid),
      .info_i       (head_info),
      .jets_i       (head_jets),
      .jet_area_i   (head_jet_area),
      .num_jets_i   (head_num_jets),
      .last_i       (jet_last),
      .tvalid_i     (jet_tvalid),
      .tdata_i      (jet_tdata),
      .tuser_i      (jet_tuser),
      .tlast_i      (jet_tlast),
      .last_ok_o    (jet_last_ok),
      .valid_ok_o   (jet_valid_ok),
      .word_ok_o    (jet_word_ok),
      .start_idle_o (jet_start_idle),
      .count_range_o(jet_count_range),
      .held_o       (jet_held),
      .active_o     (jet_active),
      .next_o       (jet_next)
  );

  logic                    tau_last_ok;
  logic                    tau_valid_ok;
  logic                    tau_word_ok;
  logic                    tau_start_idle;
  logic                    tau_count_range;
  logic                    tau_held;
  logic                    tau_active;
  logic [NumTausWidth-1:0] tau_next;

  rjec_cone_tau_out_ref #(
      .Watch(1'b1)
  ) u_tau_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .watch_i      (watch_tau_i),
      .start_i      (head_start),
      .entry_valid_i(head_valid),
      .info_i       (head_info),
      .overrun_i    (head_overrun),
      .taus_i       (head_taus),
      .num_jets_i   (head_num_jets),
      .num_taus_i   (head_num_taus),
      .last_i       (tau_last),
      .tvalid_i     (tau_tvalid),
      .tdata_i      (tau_tdata),
      .tuser_i      (tau_tuser),
      .tlast_i      (tau_tlast),
      .last_ok_o    (tau_last_ok),
      .valid_ok_o   (tau_valid_ok),
      .word_ok_o    (tau_word_ok),
      .start_idle_o (tau_start_idle),
      .count_range_o(tau_count_range),
      .held_o       (tau_held),
      .active_o     (tau_active),
      .next_o       (tau_next)
  );

  // SORTER AND SEARCH
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_jet_i == watch_jet_q && watch_tau_i == watch_tau_q);
    end
    if (rst_ni) begin
      CycleStep_M : assume (queue_inputs.cycle_step);
      AllocNotFull_M : assume (queue_inputs.alloc_not_full);
      AllocAge_M : assume (queue_inputs.alloc_age);
      AllocCount_M : assume (queue_inputs.alloc_count);
      AllocAfterPrevious_M : assume (queue_inputs.alloc_after_previous);
      HandoffTarget_M : assume (queue_inputs.handoff_target);
      HandoffAge_M : assume (queue_inputs.handoff_age);
      WaitingAge_M : assume (queue_inputs.waiting_age);
      SearchingAge_M : assume (queue_inputs.searching_age);
      JetWrite_M : assume (queue_inputs.jet_write);
      TauWrite_M : assume (queue_inputs.tau_write);
      Done_M : assume (queue_inputs.done);
    end
  end

  // LINKS TO THE UNITS
  // These read the registers of the queue and the writers by name. The entry
  // states are compared by their encoding: free 0, waiting 1, searching 2,
  // done 3 and overrun 4.
  slot_t                  head;
  logic  [QueueDepth-1:0] links_ok;
  logic  [ TimeWidth-1:0] head_age;

  assign head     = u_ref.slot_q[0];
  assign head_age = cycle_i - head.info.header_time;

  for (genvar k = 0; k < QueueDepth; k++) begin : g_entry_link
    logic                  found;
    slot_t                 slot;
    logic  [TimeWidth-1:0] age;
    logic  [          2:0] state;
    logic                  ok;

    always_comb begin
      found = 1'b0;
      slot  = '0;
      for (int unsigned s = 0; s < QueueDepth; s++) begin
        if (u_ref.live[s] && u_ref.slot_q[s].entry == EntryWidth'(k)) begin
          found = 1'b1;
          slot  = u_ref.slot_q[s];
        end
      end
      age = cycle_i - slot.info.header_time;
      state = found ? 3'(slot.state) + 3'd1 : 3'd0;

      ok = u_results.state_q[k] == state;
      if (found) begin
        ok = ok && u_results.info_q[k] == slot.info;
        ok = ok && u_results.soon_q[k] == (age == StartAge - 1'b1);
        if (slot.state == SLOT_SEARCHING || slot.state == SLOT_DONE) begin
          ok = ok && u_results.jet_area_q[k] == slot.area;
        end
        for (int unsigned j = 0; j < MaxJets; j++) begin
          ok = ok && u_results.jets_q[k][j].found
              == (NumJetsWidth'(j) < slot.jet_writes && u_ref.jet_found_q[k][j]);
        end
        for (int unsigned j = 0; j < MaxTaus; j++) begin
          ok = ok && u_results.taus_q[k][j].found
              == (NumTausWidth'(j) < slot.tau_writes && u_ref.tau_found_q[k][j]);
        end
        if (NumJetsWidth'(watch_jet_i) < slot.jet_writes) begin
          ok = ok && u_results.jets_q[k][watch_jet_i] == u_ref.g_watched.jet_q[k];
        end
        if (NumTausWidth'(watch_tau_i) < slot.tau_writes) begin
          ok = ok && u_results.taus_q[k][watch_tau_i] == u_ref.g_watched.tau_q[k];
        end
      end
    end

    assign links_ok[k] = ok;
  end

  logic queue_link_ok;
  logic jet_link_ok;
  logic tau_link_ok;
  header_word_t head_header;

  always_comb begin
    head_header              = '0;
    head_header.kind         = KIND_HEADER;
    head_header.bx           = head.info.bx;
    head_header.event_number = head.info.event_number;
    head_header.rho          = head.info.rho;
    head_header.vertices     = head.info.vertices;
  end

  always_comb begin
    queue_link_ok = u_results.tail_q == u_results.head_q + EntryWidth'(u_ref.count_q)
        && u_results.started_q == u_ref.started_q
        && u_results.jet_sent_q == u_ref.jet_ended_q
        && u_results.tau_sent_q == u_ref.tau_ended_q;
    for (int unsigned s = 0; s < QueueDepth; s++) begin
      if (u_ref.live[s] && u_ref.slot_q[s].entry != u_results.head_q + EntryWidth'(s)) begin
        queue_link_ok = 1'b0;
      end
    end

    // The jet writer fetches the next jet one word ahead, and its header one
    // cycle before the start.
    jet_link_ok = u_jet_out.active_q == jet_active
        && jet_active == (u_ref.started_q && !u_ref.jet_ended_q);
    if (head_start) begin
      jet_link_ok = jet_link_ok && u_jet_out.header_q == head_header;
    end
    if (jet_active) begin
      jet_link_ok = jet_link_ok
          && TimeWidth'(jet_next) == head_age - StartAge
          && u_jet_out.sent_q + 1'b1 == jet_next
          && u_jet_out.fetch_q == jet_next[JetIndexWidth-1:0]
          && u_jet_out.num_jets_q == u_jet_ref.count_q
          && u_jet_ref.count_q == head.jets_found
          && u_jet_out.area_q == u_jet_ref.area_q
          && u_jet_out.tuser_q == u_jet_ref.out_bx_q
          && u_jet_ref.g_watched.watched_q == u_results.jets_q[u_results.head_q][watch_jet_i]
          && (u_jet_out.sent_q >= u_jet_ref.count_q || u_jet_out.sent_q != NumJetsWidth'(watch_jet_i)
              || u_jet_out.jet_q == u_jet_ref.g_watched.watched_q);
    end

    tau_link_ok = u_tau_out.active_q == tau_active
        && tau_active == (u_ref.started_q && !u_ref.tau_ended_q);
    if (tau_active) begin
      tau_link_ok = tau_link_ok
          && TimeWidth'(tau_next) == head_age - StartAge
          && u_tau_out.index_q == tau_next
          && u_tau_out.tuser_q == u_tau_ref.out_bx_q
          && u_tau_ref.count_q == head.taus_found
          && u_tau_ref.jets_q == head.jets_found
          && u_tau_ref.overrun_q == (head.state == SLOT_OVERRUN)
          && u_tau_ref.info_q == head.info
          && u_tau_ref.g_watched.watched_q == u_results.taus_q[u_results.head_q][watch_tau_i];
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      QueueFull_A : assert (queue_checks.full);
      AllocIntoFree_A : assert (queue_checks.alloc_free);
      HeadValid_A : assert (queue_checks.head_valid);
      StartOnTime_A : assert (queue_checks.start_on_time);
      StartDue_A : assert (queue_checks.start_due);
      StartReady_A : assert (queue_checks.start_ready);
      HeadInfo_A : assert (queue_checks.head_info);
      HeadCounts_A : assert (queue_checks.head_counts);
      HeadResults_A : assert (queue_checks.head_results);

      JetLastInRecord_A : assert (queue_inputs.jet_last);
      TauLastInRecord_A : assert (queue_inputs.tau_last);

      JetLast_A : assert (jet_last_ok);
      JetValid_A : assert (jet_valid_ok);
      JetWord_A : assert (jet_word_ok);
      JetStartIdle_A : assert (jet_start_idle);
      JetCountRange_A : assert (jet_count_range);
      JetHeld_A : assert (jet_held);

      TauLast_A : assert (tau_last_ok);
      TauValid_A : assert (tau_valid_ok);
      TauWord_A : assert (tau_word_ok);
      TauStartIdle_A : assert (tau_start_idle);
      TauCountRange_A : assert (tau_count_range);
      TauHeld_A : assert (tau_held);

      Records_L : assert (queue_lemmas.records);
      Ages_L : assert (queue_lemmas.ages);
      Spacing_L : assert (queue_lemmas.spacing);
      Counts_L : assert (queue_lemmas.counts);
      Stored_L : assert (queue_lemmas.stored);
      EntryLink_L : assert (&links_ok);
      QueueLink_L : assert (queue_link_ok);
      JetLink_L : assert (jet_link_ok);
      TauLink_L : assert (tau_link_ok);
    end
  end

  // COVERS
`ifdef COVER_RECORDS
  // Reset stays released, the cycle count starts at zero, and one entry is
  // allocated at age 73 in the first eight cycles. Its records then start at
  // step 76 to 83, and the solver has little left to search at that depth.
  always_comb begin
    if (!first_q) begin
      assume (rst_ni);
      assume (u_ref.running_q || cycle_i == '0);
      assume (!alloc_i.valid || (cycle_i < TimeWidth'(8) && u_ref.fresh_age == HandoffAgeMax));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RecordStart_C : cover (head_start && head_num_jets != '0 && head_num_taus != '0);
      OverrunStart_C : cover (head_start && head_overrun);
      Released_C : cover (u_results.release_head && head_num_jets != '0 && head_num_taus != '0);
    end
  end
`else
  logic [TimeWidth-1:0] handoff_age;

  assign handoff_age = cycle_i - u_results.info_q[handoff_i.entry].header_time;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      QueueFull_C : cover (queue_full);
      LateHandoff_C :
      cover (handoff_i.valid && handoff_i.search && !alloc_i.valid && handoff_age == HandoffAgeMax);
      AgeDrop_C : cover (handoff_i.valid && !handoff_i.search);
    end
  end
`endif

`endif

endmodule
