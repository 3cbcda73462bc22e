// Results queue: event context and search results of each complete event until its records leave.
`include "rjec_assert.svh"

module rjec_cone_results
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic           [   TimeWidth-1:0] cycle_i,
    input  allocate_t                         alloc_i,
    input  handoff_t                          handoff_i,
    // Only the jet area is kept here. The search takes its own copy of the rest.
    // verilator lint_off UNUSEDSIGNAL
    input  search_config_t                    config_i,
    // verilator lint_on UNUSEDSIGNAL
    input  jet_write_t                        jet_write_i,
    input  tau_write_t                        tau_write_i,
    input  logic                              done_i,
    input  logic           [  EntryWidth-1:0] done_entry_i,
    output logic                              queue_full_o,
    output logic           [  EntryWidth-1:0] alloc_entry_o,
    // head entry, read by both record writers
    output logic                              head_valid_o,
    output logic                              head_start_o,
    output event_context_t                    head_info_o,
    output logic                              head_overrun_o,
    output logic           [   AreaWidth-1:0] head_jet_area_o,
    output jet_result_t    [     MaxJets-1:0] head_jets_o,
    output tau_result_t    [     MaxTaus-1:0] head_taus_o,
    output logic           [NumJetsWidth-1:0] head_num_jets_o,
    output logic           [NumTausWidth-1:0] head_num_taus_o,
    // context of the entry whose records start at the next edge, else zero
    output event_context_t                    next_info_o,
    input  logic                              jet_last_i,
    input  logic                              tau_last_i
);

  // Age of an entry in the cycle before the edge at which the writers load
  // the first words of its records, and one cycle before that
  localparam logic [TimeWidth-1:0] StartAge = TimeWidth'(RecordLatency - 2);
  localparam logic [TimeWidth-1:0] SoonAge = TimeWidth'(RecordLatency - 3);

  typedef enum logic [2:0] {
    ENTRY_FREE,
    ENTRY_WAITING,    // allocated, not yet handed to the search
    ENTRY_SEARCHING,
    ENTRY_DONE,
    ENTRY_OVERRUN     // records go out empty with the overrun flag
  } entry_state_e;

  // POINTERS AND STATE
  logic [EntryWidth-1:0] head_q;
  logic [EntryWidth-1:0] tail_q;
  entry_state_e [QueueDepth-1:0] state_q;
  entry_state_e [QueueDepth-1:0] state_d;
  logic [QueueDepth-1:0] taken;
  logic jet_sent_q;
  logic tau_sent_q;
  logic started_q;
  logic release_head;

  for (genvar k = 0; k < QueueDepth; k++) begin : g_taken
    assign taken[k] = state_q[k] != ENTRY_FREE;
  end

  assign queue_full_o  = &taken;
  assign alloc_entry_o = tail_q;

  // The head goes back to the queue at the edge that loads the last word of
  // the longer record, so a close at the next edge can take it.
  assign release_head  = taken[head_q] && (jet_sent_q || jet_last_i) && (tau_sent_q || tau_last_i);

  always_comb begin
    state_d = state_q;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (done_i && done_entry_i == EntryWidth'(k)) begin
        state_d[k] = ENTRY_DONE;
      end
      if (handoff_i.valid && handoff_i.entry == EntryWidth'(k)) begin
        state_d[k] = handoff_i.search ? ENTRY_SEARCHING : ENTRY_OVERRUN;
      end
      if (alloc_i.valid && tail_q == EntryWidth'(k)) begin
        if (alloc_i.overrun) begin
          state_d[k] = ENTRY_OVERRUN;
        end else if (handoff_i.valid && handoff_i.search && handoff_i.entry == EntryWidth'(k)) begin
          state_d[k] = ENTRY_SEARCHING;
        end else begin
          state_d[k] = ENTRY_WAITING;
        end
      end
      if (release_head && head_q == EntryWidth'(k)) begin
        state_d[k] = ENTRY_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        state_q[k] <= ENTRY_FREE;
      end
      jet_sent_q <= 1'b0;
      tau_sent_q <= 1'b0;
      started_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (alloc_i.valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_head) begin
        head_q     <= head_q + 1'b1;
        jet_sent_q <= 1'b0;
        tau_sent_q <= 1'b0;
        started_q  <= 1'b0;
      end else begin
        jet_sent_q <= jet_sent_q || jet_last_i;
        tau_sent_q <= tau_sent_q || tau_last_i;
        started_q  <= started_q || head_start_o;
      end
    end
  end

  // ENTRY CONTENTS
  // Found flags are cleared at allocation, so the writers see only the
  // iterations that the search wrote. The contents need no reset, because the
  // writers read only a taken entry.
  event_context_t [QueueDepth-1:0] info_q;
  logic [QueueDepth-1:0][AreaWidth-1:0] jet_area_q;
  jet_result_t [QueueDepth-1:0][MaxJets-1:0] jets_q;
  tau_result_t [QueueDepth-1:0][MaxTaus-1:0] taus_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (alloc_i.valid && tail_q == EntryWidth'(k)) begin
        info_q[k] <= alloc_i.event_info;
        for (int unsigned j = 0; j < MaxJets; j++) begin
          jets_q[k][j].found <= 1'b0;
        end
        for (int unsigned j = 0; j < MaxTaus; j++) begin
          taus_q[k][j].found <= 1'b0;
        end
      end
      if (handoff_i.valid && handoff_i.search && handoff_i.entry == EntryWidth'(k)) begin
        jet_area_q[k] <= config_i.jet_area;
      end
      for (int unsigned j = 0; j < MaxJets; j++) begin
        if (jet_write_i.valid && jet_write_i.entry == EntryWidth'(k)
            && jet_write_i.index == JetIndexWidth'(j)) begin
          jets_q[k][j] <= jet_write_i.result;
        end
      end
      for (int unsigned j = 0; j < MaxTaus; j++) begin
        if (tau_write_i.valid && tau_write_i.entry == EntryWidth'(k)
            && tau_write_i.index == TauIndexWidth'(j)) begin
          taus_q[k][j] <= tau_write_i.result;
        end
      end
    end
  end

  // RECORD START
  // Each entry flags the cycle before its start, so the start and the next
  // record's context come from registers and not through the head select.
  // In the tightest back-to-back case the head has not moved on by then. An
  // entry being allocated still holds the old header time.
  logic [QueueDepth-1:0] soon_q;
  logic [QueueDepth-1:0] soon;
  logic start_q;

  assign soon = soon_q & taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soon_q  <= '0;
      start_q <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        soon_q[k] <= !(alloc_i.valid && tail_q == EntryWidth'(k))
            && cycle_i + 1'b1 - info_q[k].header_time == SoonAge;
      end
      start_q <= |soon;
    end
  end

  always_comb begin
    next_info_o = '0;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (soon[k]) begin
        next_info_o = next_info_o | info_q[k];
      end
    end
  end

  // HEAD READ PORT
  logic [MaxJets-1:0] head_jet_found;
  logic [MaxTaus-1:0] head_tau_found;

  assign head_valid_o    = taken[head_q];
  assign head_start_o    = start_q;
  assign head_info_o     = info_q[head_q];
  assign head_overrun_o  = state_q[head_q] == ENTRY_OVERRUN;
  assign head_jet_area_o = jet_area_q[head_q];
  assign head_jets_o     = jets_q[head_q];
  assign head_taus_o     = taus_q[head_q];

  for (genvar j = 0; j < MaxJets; j++) begin : g_jet_found
    assign head_jet_found[j] = jets_q[head_q][j].found;
  end

  for (genvar j = 0; j < MaxTaus; j++) begin : g_tau_found
    assign head_tau_found[j] = taus_q[head_q][j].found;
  end

  assign head_num_jets_o = NumJetsWidth'($unsigned($countones(head_jet_found)));
  assign head_num_taus_o = NumTausWidth'($unsigned($countones(head_tau_found)));

  // ASSERTIONS
  logic [QueueDepth-1:0][TimeWidth-1:0] age;
  logic alloc_handoff;

  for (genvar k = 0; k < QueueDepth; k++) begin : g_entry_checks
    assign age[k] = cycle_i - info_q[k].header_time;

    // Records of later entries start only after the head has gone, because
    // records never overlap on a stream.
    `RJEC_ASSERT(LaterEntryWaits_A,
                 taken[k] && head_q != EntryWidth'(unsigned'(k)) |-> age[k] < StartAge)
  end

  assign alloc_handoff = alloc_i.valid && handoff_i.valid && handoff_i.entry == tail_q;

  `RJEC_ASSERT_KNOWN(AllocKnown_A, alloc_i.valid)
  `RJEC_ASSERT_KNOWN(HandoffKnown_A, handoff_i.valid)
  `RJEC_ASSERT_KNOWN(DoneKnown_A, done_i)
  `RJEC_ASSERT_KNOWN(WriterKnown_A, {jet_last_i, tau_last_i})
  `RJEC_ASSERT_NEVER(AllocIntoTaken_A, alloc_i.valid && taken[tail_q])
  `RJEC_ASSERT(AllocHandoffSearches_A, alloc_handoff |-> handoff_i.search && !alloc_i.overrun)
  `RJEC_ASSERT(HandoffWaiting_A,
               handoff_i.valid && !alloc_handoff |-> state_q[handoff_i.entry] == ENTRY_WAITING)
  `RJEC_ASSERT(JetWriteSearching_A,
               jet_write_i.valid |-> state_q[jet_write_i.entry] == ENTRY_SEARCHING)
  `RJEC_ASSERT(TauWriteSearching_A,
               tau_write_i.valid |-> state_q[tau_write_i.entry] == ENTRY_SEARCHING)
  `RJEC_ASSERT(DoneSearching_A, done_i |-> state_q[done_entry_i] == ENTRY_SEARCHING)
  `RJEC_ASSERT(StartOnHead_A, head_start_o |-> !started_q && age[head_q] == StartAge)
  `RJEC_ASSERT(StartWhenReady_A,
               head_start_o |-> state_q[head_q] inside {ENTRY_DONE, ENTRY_OVERRUN})
  `RJEC_ASSERT(HeadOnTime_A, head_valid_o && !started_q |-> age[head_q] <= StartAge)
  `RJEC_ASSERT(OneSoon_A, $onehot0(soon))
  `RJEC_ASSERT(SoonStartsHead_A, |soon |=> head_start_o && head_info_o == $past(next_info_o))
  `RJEC_ASSERT(LastAfterStart_A,
               jet_last_i || tau_last_i |-> head_valid_o && (started_q || head_start_o))
  `RJEC_ASSERT_NEVER(JetLastTwice_A, jet_last_i && jet_sent_q)
  `RJEC_ASSERT_NEVER(TauLastTwice_A, tau_last_i && tau_sent_q)
  `RJEC_ASSERT(JetFoundInOrder_A, head_start_o |-> (head_jet_found & (head_jet_found + 1'b1)) == '0)
  `RJEC_ASSERT(TauFoundInOrder_A, head_start_o |-> (head_tau_found & (head_tau_found + 1'b1)) == '0)
  `RJEC_ASSERT(OverrunEmpty_A,
               head_start_o && head_overrun_o |-> head_jet_found == '0 && head_tau_found == '0)
  `RJEC_ASSERT(HeadTakenFirst_A, |taken |-> taken[head_q])
  `RJEC_ASSERT(TailFreeFirst_A, !queue_full_o |-> !taken[tail_q])

  `RJEC_COVER(QueueFull_C, queue_full_o)
  `RJEC_COVER(AllocAndRelease_C, alloc_i.valid && release_head)
  `RJEC_COVER(AllocWithHandoff_C, alloc_handoff)
  `RJEC_COVER(AgeDrop_C, handoff_i.valid && !handoff_i.search)
  `RJEC_COVER(TwoLastsAtOnce_C, jet_last_i && tau_last_i)

endmodule
