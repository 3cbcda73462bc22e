// Formal harness that holds the menu unit's decision stages and line to the header and close schedule.
module rjec_menu_line_fv
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic       [TimeWidth-1:0] cycle_i,
    input logic                       header_i,
    input cond_beat_t                 cond_i,
    input algo_t      [ NumAlgos-1:0] algos_i,
    input prescale_t  [ NumAlgos-1:0] prescales_i,
    input algo_bits_t                 final_mask_i,
    input algo_bits_t                 veto_mask_i,
    input logic                       watch_i
);

  // UNITS UNDER PROOF
  rate_increments_t                   increments;
  line_write_t                        line_write;
  logic                               tvalid;
  logic             [RecordWidth-1:0] tdata;
  logic             [    BxWidth-1:0] tuser;
  logic                               tlast;

  rjec_menu_decision u_decision (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cond_i           (cond_i),
      .algos_i          (algos_i),
      .prescales_i      (prescales_i),
      .final_mask_i     (final_mask_i),
      .veto_mask_i      (veto_mask_i),
      .rate_increments_o(increments),
      .line_write_o     (line_write)
  );

  rjec_menu_line u_line (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (line_write),
      .header_i           (header_i),
      .cycle_i            (cycle_i),
      .m_axis_dec_tvalid_o(tvalid),
      .m_axis_dec_tdata_o (tdata),
      .m_axis_dec_tuser_o (tuser),
      .m_axis_dec_tlast_o (tlast)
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
  // The decision's stage registers, the line's addresses, expected bits and
  // read register and the RAM words are read by name.
  localparam int unsigned Stages = CountOffset - CondOffset;
  localparam int unsigned RamWidth = 64;

  logic       [  Stages-1:0] stage_valid;
  line_addr_t [  Stages-1:0] stage_addr;
  line_addr_t                watched_addr;
  logic       [RamWidth-1:0] watched_lower;
  logic       [RamWidth-1:0] watched_upper;
  logic                      cycle_ok;
  logic                      header_ok;
  logic                      close_ok;
  logic                      write_ok;
  logic                      valid_ok;
  logic                      last_ok;
  logic                      record_ok;
  logic                      write_free_ok;
  logic                      read_stored_ok;
  logic                      quiet_ok;
  logic                      release_link;
  logic                      address_link;
  logic                      ages_link;
  logic                      stages_link;
  logic                      decision_link;
  logic                      expected_link;
  logic                      stored_link;
  logic                      watched_link;

  assign stage_valid = {
    u_decision.final_valid_q,
    u_decision.prescale_valid_q,
    u_decision.algo_valid_q,
    u_decision.cond_valid_q
  };
  assign stage_addr = {
    u_decision.final_addr_q,
    u_decision.prescale_addr_q,
    u_decision.algo_addr_q,
    u_decision.cond_addr_q
  };
  assign watched_lower = u_line.u_ram_lower.g_model.mem_q[watched_addr];
  assign watched_upper = u_line.u_ram_upper.g_model.mem_q[watched_addr];

  rjec_menu_line_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cycle_i         (cycle_i),
      .header_i        (header_i),
      .close_i         (cond_i.close.valid),
      .close_addr_i    (cond_i.close.line_addr),
      .write_i         (line_write),
      .watch_i         (watch_i),
      .tvalid_i        (tvalid),
      .tdata_i         (tdata),
      .tuser_i         (tuser),
      .tlast_i         (tlast),
      .mark_addr_i     (u_line.mark_addr_q),
      .read_addr_i     (u_line.read_addr_q),
      .expected_i      (u_line.expected_q),
      .read_valid_i    (u_line.read_valid_q),
      .stage_valid_i   (stage_valid),
      .stage_addr_i    (stage_addr),
      .watched_lower_i (watched_lower),
      .watched_upper_i (watched_upper),
      .read_lower_i    (u_line.read_lower),
      .read_upper_i    (u_line.read_upper),
      .watched_addr_o  (watched_addr),
      .cycle_ok_o      (cycle_ok),
      .header_ok_o     (header_ok),
      .close_ok_o      (close_ok),
      .write_ok_o      (write_ok),
      .valid_ok_o      (valid_ok),
      .last_ok_o       (last_ok),
      .record_ok_o     (record_ok),
      .write_free_ok_o (write_free_ok),
      .read_stored_ok_o(read_stored_ok),
      .quiet_ok_o      (quiet_ok),
      .release_link_o  (release_link),
      .address_link_o  (address_link),
      .ages_link_o     (ages_link),
      .stages_link_o   (stages_link),
      .decision_link_o (decision_link),
      .expected_link_o (expected_link),
      .stored_link_o   (stored_link),
      .watched_link_o  (watched_link)
  );

  // The cycle count steps by one at every edge out of reset and is free in
  // reset. Headers come at any edge after the first one after release, and
  // every header closes once at the decision's input, 17 to 88 edges after
  // it. The rest of the close beat and every configuration input are free.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    CycleStep_M : assume (cycle_ok);
    if (rst_ni) begin
      Header_M : assume (header_ok);
      Close_M : assume (close_ok);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    Quiet_A : assert (quiet_ok);
    if (rst_ni) begin
      Write_A : assert (write_ok);
      Valid_A : assert (valid_ok);
      Last_A : assert (last_ok);
      Record_A : assert (record_ok);
      WriteFree_A : assert (write_free_ok);
      ReadStored_A : assert (read_stored_ok);
      Release_L : assert (release_link);
      Address_L : assert (address_link);
      Ages_L : assert (ages_link);
      Stages_L : assert (stages_link);
      Decision_L : assert (decision_link);
      Expected_L : assert (expected_link);
      Stored_L : assert (stored_link);
      Watched_L : assert (watched_link);
    end
  end

  // COVERS
  localparam line_addr_t EarliestWriteAge = line_addr_t'(CountOffset);
  localparam line_addr_t LatestCloseAge = line_addr_t'(SlotCycles + CondOffset - 1);
  localparam line_addr_t LatestWriteAge = line_addr_t'(SlotCycles + CountOffset - 1);
  localparam logic [2:0] FirstHeaderAfterRelease = 3'(PathOffset + 1);

  line_addr_t       close_age;
  line_addr_t       write_age;
  logic             tvalid_q;
  logic             in_flight_q;
  logic             flight_reset_q;
  logic       [2:0] since_release_q;

  assign close_age = line_addr_t'(cycle_i) - cond_i.close.line_addr;
  assign write_age = line_addr_t'(cycle_i) - line_write.addr;

  always_ff @(posedge clk_i) begin
    tvalid_q    <= tvalid && rst_ni;
    in_flight_q <= u_line.expected_q != '0;
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      flight_reset_q <= 1'b0;
    end else if (!rst_ni && in_flight_q) begin
      flight_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_release_q <= '0;
    end else if (since_release_q != '1) begin
      since_release_q <= since_release_q + 1'b1;
    end
  end

`ifdef COVER
  // The cover tasks hold the cycle count at zero in reset and in the first
  // cycle after release, as the framer does, so that the solver does not
  // search over its start.
  always_comb begin
    if (since_release_q == '0) begin
      assume (cycle_i == '0);
    end
  end
`endif

`ifdef COVER_RECORDS
  // Reset stays released and headers reach the line in the first 12 cycles
  // only. Their records leave from step 99 on, and the solver has little
  // left to search at that depth.
  always_comb begin
    if (!first_q) begin
      assume (rst_ni);
      assume (!header_i || cycle_i < TimeWidth'(12));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RecordsBackToBack_C : cover (tvalid && tvalid_q);
      LatestClose_C : cover (cond_i.close.valid && close_age == LatestCloseAge);
      LatestWrite_C : cover (line_write.valid && write_age == LatestWriteAge);
      WriteWithRead_C : cover (line_write.valid && u_line.read_valid);
    end
  end
`else
  // A reset with headers in the line, then a header transferred at the first
  // edge after release, which reaches the line two edges later.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      EarliestWrite_C : cover (line_write.valid && write_age == EarliestWriteAge);
      HeaderAfterReset_C :
      cover (flight_reset_q && header_i && since_release_q == FirstHeaderAfterRelease);
    end
  end
`endif
`endif

endmodule
