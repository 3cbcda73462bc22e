// Pipelined sum of the leaves that the sixteen lanes read for one slot.
`include "rjec_assert.svh"

module rjec_tag_leaf_sum
  import rjec_tag_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  logic                                        first_i,   // slot 0 of a jet
    input  logic        [  NumLanes-1:0][LeafWidth-1:0] leaves_i,
    output logic                                        valid_o,
    output logic                                        first_o,
    output logic signed [ScoreWidth-1:0]                sum_o
);

  // Two levels of two-input adds in each of the two stages
  localparam int unsigned Fanin = 4;
  localparam int unsigned FaninWidth = $clog2(Fanin);
  localparam int unsigned Groups = NumLanes / Fanin;
  localparam int unsigned GroupWidth = LeafWidth + FaninWidth;
  localparam int unsigned SumWidth = GroupWidth + FaninWidth;

  localparam int SumMin = int'(NumLanes) * -(1 << (LeafWidth - 1));
  localparam int SumMax = int'(NumLanes) * ((1 << (LeafWidth - 1)) - 1);

  // CONTROL
  rjec_delay #(
      .Width(2),
      .Depth(2),
      .Reset(1'b1)
  ) u_control_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({valid_i, first_i}),
      .data_o({valid_o, first_o})
  );

  // GROUPS OF FOUR
  logic signed [GroupWidth-1:0] group_d[Groups];
  logic signed [GroupWidth-1:0] group_q[Groups];

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      group_d[group] = (GroupWidth'($signed(leaves_i[Fanin*group])) +
                        GroupWidth'($signed(leaves_i[Fanin*group+1]))) +
          (GroupWidth'($signed(leaves_i[Fanin*group+2])) +
           GroupWidth'($signed(leaves_i[Fanin*group+3])));
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  // TOTAL
  logic signed [SumWidth-1:0] sum_d;
  logic signed [SumWidth-1:0] sum_q;

  assign sum_d = (SumWidth'(group_q[0]) + SumWidth'(group_q[1]))
      + (SumWidth'(group_q[2]) + SumWidth'(group_q[3]));

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  assign sum_o = ScoreWidth'(sum_q);

  // ASSERTIONS
  `RJEC_ASSERT(SumRange_A, valid_o |-> int'(sum_o) >= SumMin && int'(sum_o) <= SumMax)
  `RJEC_ASSERT_NEVER(FirstWithoutValid_A, first_i && !valid_i)

endmodule
