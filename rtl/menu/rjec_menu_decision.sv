// Decision unit of the menu, which forms the algorithm bits, prescales and accept of each event.
`include "rjec_assert.svh"

module rjec_menu_decision
  import rjec_menu_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cond_beat_t                      cond_i,
    input  algo_t            [NumAlgos-1:0] algos_i,
    input  prescale_t        [NumAlgos-1:0] prescales_i,
    input  algo_bits_t                      final_mask_i,
    input  algo_bits_t                      veto_mask_i,
    output rate_increments_t                rate_increments_o,
    output line_write_t                     line_write_o
);

  // CONDITION STAGE
  logic evaluated;
  record_t cond_record_d;

  assign evaluated = cond_i.close.run_mode && !cond_i.close.flags.missing_trailer
      && !cond_i.close.flags.length && !cond_i.close.flags.crc;

  always_comb begin
    cond_record_d              = '0;
    cond_record_d.bx           = cond_i.close.bx;
    cond_record_d.event_number = cond_i.close.event_number;
    cond_record_d.restart      = cond_i.close.restart;
    cond_record_d.flags        = cond_i.close.flags;
    cond_record_d.evaluated    = evaluated;
  end

  logic       cond_valid_q;
  logic       cond_run_mode_q;
  line_addr_t cond_addr_q;
  cond_bits_t cond_bits_q;
  record_t    cond_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_valid_q <= 1'b0;
    end else begin
      cond_valid_q <= cond_i.close.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cond_i.close.valid) begin
      cond_run_mode_q <= cond_i.close.run_mode;
      cond_addr_q     <= cond_i.close.line_addr;
      cond_bits_q     <= {cond_i.pair, cond_i.sum, cond_i.close.multiplicity};
      cond_record_q   <= cond_record_d;
    end
  end

  // ALGORITHM STAGE
  algo_bits_t fired;
  record_t    algo_record_d;

  always_comb begin
    for (int unsigned a = 0; a < NumAlgos; a++) begin
      fired[a] = cond_run_mode_q && (algos_i[a].true_mask | algos_i[a].false_mask) != '0
          && (cond_bits_q & algos_i[a].true_mask) == algos_i[a].true_mask
          && (cond_bits_q & algos_i[a].false_mask) == '0;
    end
  end

  always_comb begin
    algo_record_d       = cond_record_q;
    algo_record_d.fired = fired;
  end

  logic       algo_valid_q;
  line_addr_t algo_addr_q;
  record_t    algo_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      algo_valid_q <= 1'b0;
    end else begin
      algo_valid_q <= cond_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cond_valid_q) begin
      algo_addr_q   <= cond_addr_q;
      algo_record_q <= algo_record_d;
    end
  end

  // PRESCALE COUNTERS
  // Each counter holds its count plus one, the value that the next firing
  // reaches, so the compare with N has no adder in front of it. A counter
  // steps only while it is below N, so it never wraps.
  localparam prescale_t ReachOne = prescale_t'(1);  // count 0
  localparam prescale_t ReachTwo = prescale_t'(2);  // count 1

  logic                      restart;
  algo_bits_t                advance;
  algo_bits_t                reached;
  algo_bits_t                passed;
  prescale_t  [NumAlgos-1:0] reach_q;
  prescale_t  [NumAlgos-1:0] reach_d;

  assign restart = algo_valid_q && algo_record_q.restart;

  always_comb begin
    for (int unsigned a = 0; a < NumAlgos; a++) begin
      advance[a] = algo_valid_q && algo_record_q.evaluated && algo_record_q.fired[a]
          && prescales_i[a] != '0;
      reached[a] = restart ? prescales_i[a] == ReachOne : reach_q[a] >= prescales_i[a];
      passed[a] = advance[a] && reached[a];

      reach_d[a] = reach_q[a];
      if (passed[a]) begin
        reach_d[a] = ReachOne;
      end else if (restart) begin
        reach_d[a] = advance[a] ? ReachTwo : ReachOne;
      end else if (advance[a]) begin
        reach_d[a] = reach_q[a] + ReachOne;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < NumAlgos; a++) begin
        reach_q[a] <= ReachOne;
      end
    end else begin
      reach_q <= reach_d;
    end
  end

  // PRESCALE STAGE
  record_t prescale_record_d;

  always_comb begin
    prescale_record_d        = algo_record_q;
    prescale_record_d.passed = passed;
  end

  logic       prescale_valid_q;
  line_addr_t prescale_addr_q;
  record_t    prescale_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_valid_q <= 1'b0;
    end else begin
      prescale_valid_q <= algo_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (algo_valid_q) begin
      prescale_addr_q   <= algo_addr_q;
      prescale_record_q <= prescale_record_d;
    end
  end

  // FINAL STAGE
  logic    accept;
  logic    counted;
  record_t final_record_d;

  assign accept = prescale_record_q.evaluated
      && (prescale_record_q.passed & final_mask_i) != '0
      && (prescale_record_q.fired & veto_mask_i) == '0;
  assign counted = prescale_valid_q && prescale_record_q.evaluated;

  always_comb begin
    final_record_d        = prescale_record_q;
    final_record_d.accept = accept;
  end

  logic             final_valid_q;
  line_addr_t       final_addr_q;
  record_t          final_record_q;
  rate_increments_t increments_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
      increments_q  <= '0;
    end else begin
      final_valid_q <= prescale_valid_q;
      increments_q  <= counted ? {1'b1, accept, prescale_record_q.passed,
                                  prescale_record_q.fired} : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prescale_valid_q) begin
      final_addr_q   <= prescale_addr_q;
      final_record_q <= final_record_d;
    end
  end

  assign rate_increments_o = increments_q;

  always_comb begin
    line_write_o        = '0;
    line_write_o.valid  = final_valid_q;
    line_write_o.addr   = final_addr_q;
    line_write_o.record = final_record_q;
  end

  // ASSERTIONS
  // The checks read only some fields of the record.
  // verilator lint_off UNUSEDSIGNAL
  record_t out_record;
  // verilator lint_on UNUSEDSIGNAL
  rate_increments_t out_increments;

  assign out_record = line_write_o.record;
  assign out_increments = {1'b1, out_record.accept, out_record.passed, out_record.fired};

  `RJEC_ASSERT_KNOWN(CondValidKnown_A, cond_i.close.valid)
  `RJEC_ASSERT_KNOWN(CondKnown_A, cond_i.close.valid ? cond_i : '0)
  `RJEC_ASSERT_KNOWN(ReachKnown_A, reach_q)
  `RJEC_ASSERT_KNOWN(IncrementsKnown_A, rate_increments_o)
  `RJEC_ASSERT_KNOWN(WriteValidKnown_A, line_write_o.valid)
  `RJEC_ASSERT_KNOWN(WriteKnown_A, line_write_o.valid ? line_write_o : '0)
  `RJEC_ASSERT(RestartInRunMode_A,
               cond_i.close.valid && cond_i.close.restart |-> cond_i.close.run_mode)
  `RJEC_ASSERT(ConfigFlagIsMode_A,
               cond_i.close.valid |-> cond_i.close.flags.config_mode == !cond_i.close.run_mode)
  `RJEC_ASSERT_NEVER(AcceptNotEvaluated_A,
                     line_write_o.valid && out_record.accept && !out_record.evaluated)
  `RJEC_ASSERT_NEVER(PassedNotFired_A,
                     line_write_o.valid && (out_record.passed & ~out_record.fired) != '0)
  `RJEC_ASSERT_NEVER(FiredInConfigMode_A,
                     line_write_o.valid && out_record.flags.config_mode && out_record.fired != '0)
  `RJEC_ASSERT(
      IncrementsFromRecord_A,
      rate_increments_o == (line_write_o.valid && out_record.evaluated ? out_increments : '0))

  for (genvar a = 0; a < NumAlgos; a++) begin : g_reach_checks
    `RJEC_ASSERT_NEVER(ReachZero_A, reach_q[a] == '0)
    `RJEC_COVER(PassAfterCount_C, !restart && passed[a] && prescales_i[a] > ReachOne)
  end

  `RJEC_COVER(RestartNotEvaluated_C, restart && !algo_record_q.evaluated)
  `RJEC_COVER(RestartAndPass_C, restart && passed != '0)
  `RJEC_COVER(VetoBlocksAccept_C,
              counted && !accept && (prescale_record_q.passed & final_mask_i) != '0)
  `RJEC_COVER(EventsBackToBack_C, cond_valid_q && algo_valid_q)

endmodule
