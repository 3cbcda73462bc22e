// Bank of saturating fault counters with a per-counter clear.
`include "rjec_assert.svh"

module rjec_fault_counters #(
    parameter int unsigned NumCounters = 1,
    parameter int unsigned IncrementWidth = 1,
    parameter int unsigned CounterWidth = 32
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [NumCounters-1:0][IncrementWidth-1:0] increment_i,
    input  logic [NumCounters-1:0]                     clear_i,
    output logic [NumCounters-1:0][  CounterWidth-1:0] count_o
);

  // A clear that meets an increment leaves the counter at the increment, so
  // no fault is lost to a clear.
  logic [NumCounters-1:0] counting;
  logic [NumCounters-1:0][CounterWidth-1:0] count_q;

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter
    logic [CounterWidth:0] sum;

    assign counting[k] = increment_i[k] != '0;
    assign sum = {1'b0, count_q[k]} + (CounterWidth + 1)'(increment_i[k]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= '0;
      end else if (clear_i[k]) begin
        count_q[k] <= CounterWidth'(increment_i[k]);
      end else if (sum[CounterWidth]) begin
        count_q[k] <= '1;
      end else begin
        count_q[k] <= sum[CounterWidth-1:0];
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(IncrementKnown_A, increment_i)

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter_checks
    `RJEC_ASSERT(CounterMonotonic_A, !clear_i[k] |=> count_q[k] >= $past(count_q[k]))
  end

  `RJEC_COVER(ClearMeetsIncrement_C, |(clear_i & counting))

endmodule
