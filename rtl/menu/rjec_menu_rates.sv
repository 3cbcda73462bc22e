// Rate counters of the menu, with a read copy of every count taken by LATCH.
`include "rjec_assert.svh"

module rjec_menu_rates
  import rjec_menu_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  rate_increments_t                      increments_i,
    input  logic                                  latch_i,
    input  logic             [RateIndexWidth-1:0] read_index_i,
    output logic             [  CounterWidth-1:0] read_data_o
);

  localparam logic [CounterWidth-1:0] CountMax = '1;

  // RUNNING COUNTS
  // A latch restarts every count from the increment of its own edge, so an
  // event counted at that edge opens the new interval.
  logic [CounterWidth-1:0] running_q[NumRates];
  logic [CounterWidth-1:0] running_d[NumRates];

  always_comb begin
    for (int unsigned i = 0; i < NumRates; i++) begin
      running_d[i] = running_q[i];
      if (latch_i) begin
        running_d[i] = CounterWidth'(increments_i[i]);
      end else if (increments_i[i] && running_q[i] != CountMax) begin
        running_d[i] = running_q[i] + CounterWidth'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRates; i++) begin
        running_q[i] <= '0;
      end
    end else begin
      running_q <= running_d;
    end
  end

  // READ COPIES
  logic [CounterWidth-1:0] copy_q[NumRates];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRates; i++) begin
        copy_q[i] <= '0;
      end
    end else if (latch_i) begin
      copy_q <= running_q;
    end
  end

  // READ MUX
  always_comb begin
    read_data_o = '0;
    if (32'(read_index_i) < NumRates) begin
      read_data_o = copy_q[read_index_i];
    end
  end

  // ASSERTIONS
  algo_bits_t                    fired;
  algo_bits_t                    passed;
  logic       [CounterWidth-1:0] evaluated_running;
  logic       [CounterWidth-1:0] evaluated_copy;
  logic       [CounterWidth-1:0] evaluated_increment;

  assign fired               = increments_i[NumAlgos-1:0];
  assign passed              = increments_i[2*NumAlgos-1:NumAlgos];
  assign evaluated_running   = running_q[RateEvaluated];
  assign evaluated_copy      = copy_q[RateEvaluated];
  assign evaluated_increment = CounterWidth'(increments_i[RateEvaluated]);

  `RJEC_ASSERT_KNOWN(IncrementsKnown_A, increments_i)
  `RJEC_ASSERT_KNOWN(LatchKnown_A, latch_i)
  `RJEC_ASSERT(IncrementOfEvaluated_A, increments_i != '0 |-> increments_i[RateEvaluated])
  `RJEC_ASSERT_NEVER(PassedNotFired_A, (passed & ~fired) != '0)
  `RJEC_ASSERT(LatchCopies_A, latch_i |=> evaluated_copy == $past(evaluated_running))
  `RJEC_ASSERT(LatchRestarts_A, latch_i |=> evaluated_running == $past(evaluated_increment))

  `RJEC_COVER(LatchAtIncrement_C, latch_i && increments_i[RateEvaluated])
  `RJEC_COVER(LatchBeforeIncrement_C, latch_i ##1 increments_i[RateEvaluated])
  `RJEC_COVER(LatchAfterIncrement_C, increments_i[RateEvaluated] ##1 latch_i)
  `RJEC_COVER(CountSaturated_C, increments_i[RateEvaluated] && evaluated_running == CountMax)

endmodule
