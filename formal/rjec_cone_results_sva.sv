// Concurrent checks of the cone results queue against its reference.
`include "rjec_assert.svh"

module rjec_cone_results_sva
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
    input logic                              queue_full_o,
    input logic           [  EntryWidth-1:0] alloc_entry_o,
    input logic                              head_valid_o,
    input logic                              head_start_o,
    input event_context_t                    head_info_o,
    input logic                              head_overrun_o,
    input logic           [   AreaWidth-1:0] head_jet_area_o,
    input jet_result_t    [     MaxJets-1:0] head_jets_o,
    input tau_result_t    [     MaxTaus-1:0] head_taus_o,
    input logic           [NumJetsWidth-1:0] head_num_jets_o,
    input logic           [NumTausWidth-1:0] head_num_taus_o,
    input logic                              jet_last_i,
    input logic                              tau_last_i
);

  // REFERENCE
  // The inputs and lemmas are checked in the top level, where the sorter and
  // the search drive the queue.
  results_checks_t checks;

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
      .queue_full_i   (queue_full_o),
      .alloc_entry_i  (alloc_entry_o),
      .head_valid_i   (head_valid_o),
      .head_start_i   (head_start_o),
      .head_info_i    (head_info_o),
      .head_overrun_i (head_overrun_o),
      .head_jet_area_i(head_jet_area_o),
      .head_jets_i    (head_jets_o),
      .head_taus_i    (head_taus_o),
      .head_num_jets_i(head_num_jets_o),
      .head_num_taus_i(head_num_taus_o),
      .jet_last_i     (jet_last_i),
      .tau_last_i     (tau_last_i),
      .checks_o       (checks),
      .inputs_o       (),
      .lemmas_o       ()
  );

  // PROPERTIES
  `RJEC_ASSERT(QueueFull_A, checks.full)
  `RJEC_ASSERT(AllocIntoFree_A, checks.alloc_free)
  `RJEC_ASSERT(HeadValid_A, checks.head_valid)
  `RJEC_ASSERT(StartOnTime_A, checks.start_on_time)
  `RJEC_ASSERT(StartDue_A, checks.start_due)
  `RJEC_ASSERT(StartReady_A, checks.start_ready)
  `RJEC_ASSERT(HeadInfo_A, checks.head_info)
  `RJEC_ASSERT(HeadCounts_A, checks.head_counts)
  `RJEC_ASSERT(HeadResults_A, checks.head_results)

endmodule

bind rjec_cone_results rjec_cone_results_sva u_results_sva (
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
    .queue_full_o   (queue_full_o),
    .alloc_entry_o  (alloc_entry_o),
    .head_valid_o   (head_valid_o),
    .head_start_o   (head_start_o),
    .head_info_o    (head_info_o),
    .head_overrun_o (head_overrun_o),
    .head_jet_area_o(head_jet_area_o),
    .head_jets_o    (head_jets_o),
    .head_taus_o    (head_taus_o),
    .head_num_jets_o(head_num_jets_o),
    .head_num_taus_o(head_num_taus_o),
    .jet_last_i     (jet_last_i),
    .tau_last_i     (tau_last_i)
);
