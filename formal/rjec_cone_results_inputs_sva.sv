// Inputs of the cone results queue, checked against the assumptions of its proof where the sorter and the search drive them.
`include "rjec_assert.svh"

module rjec_cone_results_inputs_sva
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
  import rjec_cone_results_ref_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic           [   TimeWidth-1:0] cycle_i,
    input allocate_t                         alloc_i,
    input handoff_t                          handoff_i,
    input search_config_t                    config_i,
    input jet_write_t                        jet_write_i,
    input tau_write_t                        tau_write_i,
    input logic                              done_i,
    input logic           [  EntryWidth-1:0] done_entry_i,
    input logic                              queue_full_i,
    input logic           [  EntryWidth-1:0] alloc_entry_i,
    input logic                              head_valid_i,
    input logic                              head_start_i,
    input event_context_t                    head_info_i,
    input logic                              head_overrun_i,
    input logic           [   AreaWidth-1:0] head_jet_area_i,
    input jet_result_t    [     MaxJets-1:0] head_jets_i,
    input tau_result_t    [     MaxTaus-1:0] head_taus_i,
    input logic           [NumJetsWidth-1:0] head_num_jets_i,
    input logic           [NumTausWidth-1:0] head_num_taus_i,
    input logic                              jet_last_i,
    input logic                              tau_last_i
);

  // REFERENCE
  results_inputs_t inputs;
  results_lemmas_t lemmas;

  rjec_cone_results_ref u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .watch_jet_i    ('0),
      .watch_tau_i    ('0),
      .cycle_i        (cycle_i),
      .alloc_i        (alloc_i),
      .handoff_i      (handoff_i),
      .config_i       (config_i),
      .jet_write_i    (jet_write_i),
      .tau_write_i    (tau_write_i),
      .done_i         (done_i),
      .done_entry_i   (done_entry_i),
      .queue_full_i   (queue_full_i),
      .alloc_entry_i  (alloc_entry_i),
      .head_valid_i   (head_valid_i),
      .head_start_i   (head_start_i),
      .head_info_i    (head_info_i),
      .head_overrun_i (head_overrun_i),
      .head_jet_area_i(head_jet_area_i),
      .head_jets_i    (head_jets_i),
      .head_taus_i    (head_taus_i),
      .head_num_jets_i(head_num_jets_i),
      .head_num_taus_i(head_num_taus_i),
      .jet_last_i     (jet_last_i),
      .tau_last_i     (tau_last_i),
      .checks_o       (),
      .inputs_o       (inputs),
      .lemmas_o       (lemmas)
  );

  // SORTER AND SEARCH
  CycleStep_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.cycle_step)
  else $error("assertion %m failed");
  AllocNotFull_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.alloc_not_full)
  else $error("assertion %m failed");
  AllocAge_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.alloc_age)
  else $error("assertion %m failed");
  AllocCount_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.alloc_count)
  else $error("assertion %m failed");
  AllocAfterPrevious_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.alloc_after_previous)
  else $error("assertion %m failed");
  HandoffTarget_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.handoff_target)
  else $error("assertion %m failed");
  HandoffAge_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.handoff_age)
  else $error("assertion %m failed");
  WaitingAge_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.waiting_age)
  else $error("assertion %m failed");
  SearchingAge_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.searching_age)
  else $error("assertion %m failed");
  JetWrite_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.jet_write)
  else $error("assertion %m failed");
  TauWrite_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.tau_write)
  else $error("assertion %m failed");
  Done_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) inputs.done)
  else $error("assertion %m failed");

  // RECORD WRITERS
  `RJEC_ASSERT(JetLastInRecord_A, inputs.jet_last)
  `RJEC_ASSERT(TauLastInRecord_A, inputs.tau_last)

  // LEMMAS
  `RJEC_ASSERT(Records_L, lemmas.records)
  `RJEC_ASSERT(Ages_L, lemmas.ages)
  `RJEC_ASSERT(Spacing_L, lemmas.spacing)
  `RJEC_ASSERT(Counts_L, lemmas.counts)
  `RJEC_ASSERT(Stored_L, lemmas.stored)

endmodule

bind rjec_cone_top rjec_cone_results_inputs_sva u_results_inputs_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cycle_i        (cycle),
    .alloc_i        (alloc),
    .handoff_i      (handoff),
    .config_i       (search_config),
    .jet_write_i    (jet_write),
    .tau_write_i    (tau_write),
    .done_i         (search_done),
    .done_entry_i   (done_entry),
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
    .tau_last_i     (tau_last)
);
