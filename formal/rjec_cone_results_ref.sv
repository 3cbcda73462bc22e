// Reference of the cone results queue: entries in allocation order, their search results and the checks of the head.
package rjec_cone_results_ref_pkg;
  import rjec_cand_pkg::*, rjec_cone_pkg::*;

  localparam int unsigned SlotCountWidth = $clog2(QueueDepth + 1);

  // Age of an entry in the cycle before the edge that loads the first words
  // of its records
  localparam logic [TimeWidth-1:0] StartAge = TimeWidth'(RecordLatency - 2);

  // Latest ages that the sorter and the search allow. A close reaches the
  // sorter at age 74 at the latest. A held event is handed off or dropped by
  // the end of the search before it, at most 65 edges after its close, and a
  // search writes its last result 70 edges after its hand-off.
  localparam logic [TimeWidth-1:0] CloseAgeMin = TimeWidth'(FramerLatency);
  localparam logic [TimeWidth-1:0] CloseAgeMax = TimeWidth'(StartLimit - 1);
  localparam logic [TimeWidth-1:0] HandoffAgeMax = TimeWidth'(StartLimit - 1);
  localparam logic [TimeWidth-1:0] WaitingAgeMax = TimeWidth'(StartLimit + SearchCycles - 1);
  localparam logic [TimeWidth-1:0] SearchingAgeMax = TimeWidth'(StartLimit + 69);
  localparam logic [TimeWidth-1:0] RecordAgeMax = TimeWidth'(RecordLatency + MaxJets + 1);

  // An event spans its candidates and two more words, and so does its jet
  // record, which is the longer of its two records.
  localparam logic [TimeWidth-1:0] EventOverhead = TimeWidth'(FramerLatency);

  typedef enum logic [1:0] {
    SLOT_WAITING,
    SLOT_SEARCHING,
    SLOT_DONE,
    SLOT_OVERRUN
  } slot_state_e;

  typedef struct packed {
    logic [EntryWidth-1:0]   entry;
    slot_state_e             state;
    event_context_t          info;
    logic [AreaWidth-1:0]    area;
    logic [NumJetsWidth-1:0] jet_writes;
    logic [NumJetsWidth-1:0] jets_found;
    logic [NumTausWidth-1:0] tau_writes;
    logic [NumTausWidth-1:0] taus_found;
  } slot_t;

  // Properties of the queue
  typedef struct packed {
    logic full;
    logic alloc_free;
    logic head_valid;
    logic start_on_time;
    logic start_due;
    logic start_ready;
    logic head_info;
    logic head_counts;
    logic head_results;
  } results_checks_t;

  // What the sorter, the search and the record writers guarantee
  typedef struct packed {
    logic cycle_step;
    logic alloc_not_full;
    logic alloc_age;
    logic alloc_count;
    logic alloc_after_previous;
    logic handoff_target;
    logic handoff_age;
    logic waiting_age;
    logic searching_age;
    logic jet_write;
    logic tau_write;
    logic done;
    logic jet_last;
    logic tau_last;
  } results_inputs_t;

  // Consequences of the inputs that the induction needs
  typedef struct packed {
    logic records;
    logic ages;
    logic spacing;
    logic counts;
    logic stored;
  } results_lemmas_t;

endpackage

module rjec_cone_results_ref
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
  import rjec_cone_results_ref_pkg::*;
#(
    parameter bit Watch = 1'b0  // keep the results of one jet and one tau index only
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [JetIndexWidth-1:0] watch_jet_i,
    input  logic            [TauIndexWidth-1:0] watch_tau_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [    TimeWidth-1:0] cycle_i,
    input  allocate_t                           alloc_i,
    input  handoff_t                            handoff_i,
    // verilator lint_off UNUSEDSIGNAL
    input  search_config_t                      config_i,
    // verilator lint_on UNUSEDSIGNAL
    input  jet_write_t                          jet_write_i,
    input  tau_write_t                          tau_write_i,
    input  logic                                done_i,
    input  logic            [   EntryWidth-1:0] done_entry_i,
    input  logic                                queue_full_i,
    input  logic            [   EntryWidth-1:0] alloc_entry_i,
    input  logic                                head_valid_i,
    input  logic                                head_start_i,
    input  event_context_t                      head_info_i,
    input  logic                                head_overrun_i,
    input  logic            [    AreaWidth-1:0] head_jet_area_i,
    input  jet_result_t     [      MaxJets-1:0] head_jets_i,
    input  tau_result_t     [      MaxTaus-1:0] head_taus_i,
    input  logic            [ NumJetsWidth-1:0] head_num_jets_i,
    input  logic            [ NumTausWidth-1:0] head_num_taus_i,
    input  logic                                jet_last_i,
    input  logic                                tau_last_i,
    output results_checks_t                     checks_o,
    output results_inputs_t                     inputs_o,
    output results_lemmas_t                     lemmas_o
);

  typedef logic [SlotCountWidth-1:0] slot_count_t;
  typedef logic [QueueDepth-1:0] slot_mask_t;

  // SLOTS, OLDEST FIRST
  slot_t       [QueueDepth-1:0]                slot_q;
  slot_t       [QueueDepth-1:0]                slot_d;
  slot_count_t                                 count_q;
  slot_count_t                                 count_d;
  slot_mask_t                                  live;
  logic        [QueueDepth-1:0][TimeWidth-1:0] age;

  // Only the oldest entry can have started its records.
  logic                                        started_q;
  logic                                        jet_ended_q;
  logic                                        tau_ended_q;

  for (genvar s = 0; s < QueueDepth; s++) begin : g_slot
    assign live[s] = slot_count_t'(s) < count_q;
    assign age[s]  = cycle_i - slot_q[s].info.header_time;
  end

  function automatic slot_mask_t slots_of(logic [EntryWidth-1:0] entry);
    slot_mask_t hits;
    for (int unsigned s = 0; s < QueueDepth; s++) begin
      hits[s] = live[s] && slot_q[s].entry == entry;
    end
    return hits;
  endfunction

  // RESULT STORE BY ENTRY
  // The found flags are kept for every index. A proof keeps the rest of one
  // jet and one tau index only, and that index is free, so every index is
  // covered all the same.
  logic        [QueueDepth-1:0][MaxJets-1:0] jet_found_q;
  logic        [QueueDepth-1:0][MaxTaus-1:0] tau_found_q;
  logic        [   MaxJets-1:0]              jet_known;
  logic        [   MaxTaus-1:0]              tau_known;
  jet_result_t [QueueDepth-1:0][MaxJets-1:0] jets;
  tau_result_t [QueueDepth-1:0][MaxTaus-1:0] taus;

  always_ff @(posedge clk_i) begin
    if (jet_write_i.valid) begin
      jet_found_q[jet_write_i.entry][jet_write_i.index] <= jet_write_i.result.found;
    end
    if (tau_write_i.valid) begin
      tau_found_q[tau_write_i.entry][tau_write_i.index] <= tau_write_i.result.found;
    end
  end

  if (Watch) begin : g_watched
    jet_result_t [QueueDepth-1:0] jet_q;
    tau_result_t [QueueDepth-1:0] tau_q;

    always_ff @(posedge clk_i) begin
      if (jet_write_i.valid && jet_write_i.index == watch_jet_i) begin
        jet_q[jet_write_i.entry] <= jet_write_i.result;
      end
      if (tau_write_i.valid && tau_write_i.index == watch_tau_i) begin
        tau_q[tau_write_i.entry] <= tau_write_i.result;
      end
    end

    for (genvar k = 0; k < QueueDepth; k++) begin : g_entry
      for (genvar j = 0; j < MaxJets; j++) begin : g_jet
        assign jets[k][j] = jet_q[k];
      end
      for (genvar j = 0; j < MaxTaus; j++) begin : g_tau
        assign taus[k][j] = tau_q[k];
      end
    end

    for (genvar j = 0; j < MaxJets; j++) begin : g_jet_known
      assign jet_known[j] = watch_jet_i == JetIndexWidth'(j);
    end
    for (genvar j = 0; j < MaxTaus; j++) begin : g_tau_known
      assign tau_known[j] = watch_tau_i == TauIndexWidth'(j);
    end
  end else begin : g_all
    jet_result_t [QueueDepth-1:0][MaxJets-1:0] jets_q;
    tau_result_t [QueueDepth-1:0][MaxTaus-1:0] taus_q;

    always_ff @(posedge clk_i) begin
      if (jet_write_i.valid) begin
        jets_q[jet_write_i.entry][jet_write_i.index] <= jet_write_i.result;
      end
      if (tau_write_i.valid) begin
        taus_q[tau_write_i.entry][tau_write_i.index] <= tau_write_i.result;
      end
    end

    assign jets      = jets_q;
    assign taus      = taus_q;
    assign jet_known = '1;
    assign tau_known = '1;
  end

  // INPUTS BY SLOT
  slot_mask_t handoff_hits;
  slot_mask_t jet_hits;
  slot_mask_t tau_hits;
  slot_mask_t done_hits;
  logic       handoff_new;
  logic       release_head;

  assign handoff_hits = handoff_i.valid ? slots_of(handoff_i.entry) : '0;
  assign jet_hits = jet_write_i.valid ? slots_of(jet_write_i.entry) : '0;
  assign tau_hits = tau_write_i.valid ? slots_of(tau_write_i.entry) : '0;
  assign done_hits = done_i ? slots_of(done_entry_i) : '0;
  assign handoff_new  = alloc_i.valid && handoff_i.valid && handoff_i.search
      && handoff_i.entry == alloc_entry_i;

  assign release_head = count_q != '0 && (started_q || head_start_i)
      && (jet_ended_q || jet_last_i) && (tau_ended_q || tau_last_i);

  // NEXT SLOTS
  slot_t       fresh;
  slot_count_t fill;

  always_comb begin
    fresh       = '0;
    fresh.entry = alloc_entry_i;
    fresh.info  = alloc_i.event_info;
    fresh.state = alloc_i.overrun ? SLOT_OVERRUN : handoff_new ? SLOT_SEARCHING : SLOT_WAITING;
    fresh.area  = config_i.jet_area;

    slot_d      = slot_q;
    for (int unsigned s = 0; s < QueueDepth; s++) begin
      if (handoff_hits[s]) begin
        slot_d[s].state = handoff_i.search ? SLOT_SEARCHING : SLOT_OVERRUN;
        if (handoff_i.search) begin
          slot_d[s].area = config_i.jet_area;
        end
      end
      if (jet_hits[s]) begin
        slot_d[s].jet_writes = slot_q[s].jet_writes + 1'b1;
        slot_d[s].jets_found = slot_q[s].jets_found + NumJetsWidth'(jet_write_i.result.found);
      end
      if (tau_hits[s]) begin
        slot_d[s].tau_writes = slot_q[s].tau_writes + 1'b1;
        slot_d[s].taus_found = slot_q[s].taus_found + NumTausWidth'(tau_write_i.result.found);
      end
      if (done_hits[s]) begin
        slot_d[s].state = SLOT_DONE;
      end
    end

    if (release_head) begin
      for (int unsigned s = 0; s + 1 < QueueDepth; s++) begin
        slot_d[s] = slot_d[s+1];
      end
    end

    fill    = count_q - slot_count_t'(release_head);
    count_d = fill;
    if (alloc_i.valid && fill < slot_count_t'(QueueDepth)) begin
      count_d = fill + 1'b1;
      for (int unsigned s = 0; s < QueueDepth; s++) begin
        if (slot_count_t'(s) == fill) begin
          slot_d[s] = fresh;
        end
      end
    end
  end

  // The slot contents need no reset, because only live slots are read.
  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  // RECORDS AND TIME
  logic [TimeWidth-1:0] cycle_q;
  logic                 running_q;
  logic [TimeWidth-1:0] since_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      started_q     <= 1'b0;
      jet_ended_q   <= 1'b0;
      tau_ended_q   <= 1'b0;
      cycle_q       <= '0;
      running_q     <= 1'b0;
      since_alloc_q <= '1;
    end else begin
      count_q   <= count_d;
      cycle_q   <= cycle_i;
      running_q <= 1'b1;
      if (release_head) begin
        started_q   <= 1'b0;
        jet_ended_q <= 1'b0;
        tau_ended_q <= 1'b0;
      end else begin
        started_q   <= started_q || head_start_i;
        jet_ended_q <= jet_ended_q || jet_last_i;
        tau_ended_q <= tau_ended_q || tau_last_i;
      end
      if (alloc_i.valid) begin
        since_alloc_q <= TimeWidth'(1);
      end else if (since_alloc_q != '1) begin
        since_alloc_q <= since_alloc_q + 1'b1;
      end
    end
  end

  // CHECKS
  slot_t                  head;
  logic  [QueueDepth-1:0] taken;
  logic                   window;
  logic                   ready;
  logic  [   MaxJets-1:0] jet_matches;
  logic  [   MaxTaus-1:0] tau_matches;

  assign head   = slot_q[0];
  assign window = count_q != '0 && (started_q || head_start_i);
  assign ready  = head.state == SLOT_DONE || head.state == SLOT_OVERRUN;

  always_comb begin
    taken = '0;
    for (int unsigned s = 0; s < QueueDepth; s++) begin
      if (live[s]) begin
        taken[slot_q[s].entry] = 1'b1;
      end
    end
  end

  for (genvar j = 0; j < MaxJets; j++) begin : g_jet_match
    assign jet_matches[j] = NumJetsWidth'(unsigned'(j)) >= head.jets_found || !jet_known[j]
        || head_jets_i[j] == jets[head.entry][j];
  end

  for (genvar j = 0; j < MaxTaus; j++) begin : g_tau_match
    assign tau_matches[j] = NumTausWidth'(unsigned'(j)) >= head.taus_found || !tau_known[j]
        || head_taus_i[j] == taus[head.entry][j];
  end

  always_comb begin
    checks_o = '0;
    checks_o.full = queue_full_i == (count_q == slot_count_t'(QueueDepth));
    checks_o.alloc_free = queue_full_i || !taken[alloc_entry_i];
    checks_o.head_valid = head_valid_i == (count_q != '0);
    checks_o.start_on_time = !head_start_i || (count_q != '0 && !started_q && age[0] == StartAge);
    checks_o.start_due = head_start_i || !(count_q != '0 && !started_q && age[0] == StartAge);
    checks_o.start_ready = !head_start_i || ready;
    checks_o.head_info     = !window || (head_info_i == head.info
                                         && head_overrun_i == (head.state == SLOT_OVERRUN));
    checks_o.head_counts   = !window || (head_num_jets_i == head.jets_found
                                         && head_num_taus_i == head.taus_found);
    checks_o.head_results  = !window || ((head.state != SLOT_DONE || head_jet_area_i == head.area)
                                         && &jet_matches && &tau_matches);
  end

  // INPUTS
  logic [TimeWidth-1:0] fresh_age;
  logic                 handoff_ok;
  logic                 handoff_young;
  logic                 waiting_ok;
  logic                 searching_ok;
  logic                 jet_write_ok;
  logic                 tau_write_ok;
  logic                 done_ok;

  assign fresh_age = cycle_i - alloc_i.event_info.header_time;

  always_comb begin
    handoff_ok    = handoff_new && !alloc_i.overrun;
    handoff_young = 1'b1;
    waiting_ok    = 1'b1;
    searching_ok  = 1'b1;
    jet_write_ok  = 1'b0;
    tau_write_ok  = 1'b0;
    done_ok       = 1'b0;
    for (int unsigned s = 0; s < QueueDepth; s++) begin
      if (handoff_hits[s] && slot_q[s].state == SLOT_WAITING) begin
        handoff_ok = 1'b1;
      end
      if (handoff_hits[s] && handoff_i.search && age[s] > HandoffAgeMax) begin
        handoff_young = 1'b0;
      end
      if (live[s] && slot_q[s].state == SLOT_WAITING && age[s] > WaitingAgeMax) begin
        waiting_ok = 1'b0;
      end
      if (live[s] && slot_q[s].state == SLOT_SEARCHING && age[s] > SearchingAgeMax) begin
        searching_ok = 1'b0;
      end

      // Results come in index order, and a found one only after found ones.
      // No event has more jets or taus than candidates.
      if (jet_hits[s] && slot_q[s].state == SLOT_SEARCHING
          && NumJetsWidth'(jet_write_i.index) == slot_q[s].jet_writes
          && slot_q[s].jet_writes < NumJetsWidth'(MaxJets)
          && (!jet_write_i.result.found
              || (slot_q[s].jets_found == slot_q[s].jet_writes
                  && CountWidth'(jet_write_i.index) < slot_q[s].info.cand_count))) begin
        jet_write_ok = 1'b1;
      end
      if (tau_hits[s] && slot_q[s].state == SLOT_SEARCHING
          && NumTausWidth'(tau_write_i.index) == slot_q[s].tau_writes
          && slot_q[s].tau_writes < NumTausWidth'(MaxTaus)
          && (!tau_write_i.result.found
              || (slot_q[s].taus_found == slot_q[s].tau_writes
                  && CountWidth'(tau_write_i.index) < slot_q[s].info.cand_count))) begin
        tau_write_ok = 1'b1;
      end
      if (done_hits[s] && slot_q[s].state == SLOT_SEARCHING) begin
        done_ok = 1'b1;
      end
    end
  end

  always_comb begin
    inputs_o = '0;
    inputs_o.cycle_step = !running_q || cycle_i == cycle_q + 1'b1;
    inputs_o.alloc_not_full = !alloc_i.valid || !queue_full_i;
    inputs_o.alloc_age = !alloc_i.valid || (fresh_age >= CloseAgeMin && fresh_age <= CloseAgeMax);
    inputs_o.alloc_count          = !alloc_i.valid
        || TimeWidth'(alloc_i.event_info.cand_count) + EventOverhead <= fresh_age;
    inputs_o.alloc_after_previous = !alloc_i.valid || fresh_age <= since_alloc_q;
    inputs_o.handoff_target = !handoff_i.valid || handoff_ok;
    inputs_o.handoff_age = handoff_young;
    inputs_o.waiting_age = waiting_ok;
    inputs_o.searching_age = searching_ok;
    inputs_o.jet_write = !jet_write_i.valid || jet_write_ok;
    inputs_o.tau_write = !tau_write_i.valid || tau_write_ok;
    inputs_o.done = !done_i || done_ok;
    inputs_o.jet_last             = !jet_last_i || (count_q != '0 && (started_q || head_start_i)
                                                    && !jet_ended_q);
    inputs_o.tau_last             = !tau_last_i || (count_q != '0 && (started_q || head_start_i)
                                                    && !tau_ended_q);
  end

  // LEMMAS
  // Ages are widened by one bit, so that a sum can not wrap.
  logic ages_ok;
  logic spacing_ok;
  logic counts_ok;
  logic stored_ok;
  logic [TimeWidth-1:0] younger;

  // The youngest entry is compared with the time since its allocation.
  always_comb begin
    ages_ok    = !started_q || (count_q != '0 && age[0] > StartAge && age[0] <= RecordAgeMax);
    spacing_ok = 1'b1;
    counts_ok  = 1'b1;
    stored_ok  = 1'b1;
    younger    = '0;
    for (int unsigned s = 0; s < QueueDepth; s++) begin
      if (live[s]) begin
        if (age[s] < CloseAgeMin || (!(s == 0 && started_q) && age[s] > StartAge)) begin
          ages_ok = 1'b0;
        end
        younger = (s + 1 < QueueDepth && live[s+1]) ? age[s+1] : since_alloc_q;
        if ({1'b0, younger} + (TimeWidth + 1)'(slot_q[s].info.cand_count) + {1'b0, EventOverhead}
            > {1'b0, age[s]}) begin
          spacing_ok = 1'b0;
        end
        if (slot_q[s].jets_found > slot_q[s].jet_writes
            || slot_q[s].jet_writes > NumJetsWidth'(MaxJets)
            || CountWidth'(slot_q[s].jets_found) > slot_q[s].info.cand_count
            || slot_q[s].taus_found > slot_q[s].tau_writes
            || slot_q[s].tau_writes > NumTausWidth'(MaxTaus)
            || CountWidth'(slot_q[s].taus_found) > slot_q[s].info.cand_count) begin
          counts_ok = 1'b0;
        end
        if ((slot_q[s].state == SLOT_WAITING || slot_q[s].state == SLOT_OVERRUN)
            && (slot_q[s].jet_writes != '0 || slot_q[s].tau_writes != '0)) begin
          counts_ok = 1'b0;
        end
        for (int unsigned j = 0; j < MaxJets; j++) begin
          if (NumJetsWidth'(j) < slot_q[s].jet_writes
              && jet_found_q[slot_q[s].entry][j] != (NumJetsWidth'(j) < slot_q[s].jets_found)) begin
            stored_ok = 1'b0;
          end
        end
        for (int unsigned j = 0; j < MaxTaus; j++) begin
          if (NumTausWidth'(j) < slot_q[s].tau_writes
              && tau_found_q[slot_q[s].entry][j] != (NumTausWidth'(j) < slot_q[s].taus_found)) begin
            stored_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    lemmas_o = '0;
    lemmas_o.records = !(jet_ended_q && tau_ended_q) && (started_q || !(jet_ended_q || tau_ended_q));
    lemmas_o.ages = ages_ok;
    lemmas_o.spacing = spacing_ok;
    lemmas_o.counts = counts_ok;
    lemmas_o.stored = stored_ok;
  end

endmodule
