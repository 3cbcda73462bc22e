// Pipelined masked pt sums and member counts over the process buffer.
`include "rjec_assert.svh"

module rjec_cone_sums
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
#(
    parameter int unsigned Sums = 1,
    parameter int unsigned Counts = 1,
    parameter int unsigned CountLimit = MaxCands
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  logic [    Sums-1:0][        MaxCands-1:0] sum_masks_i,
    input  logic [  Counts-1:0][        MaxCands-1:0] count_masks_i,
    input  logic [MaxCands-1:0][         PtWidth-1:0] values_i,
    output logic                                      valid_o,
    output logic [    Sums-1:0][         PtWidth-1:0] sums_o,
    output logic [    Sums-1:0]                       saturated_o,
    output logic [  Counts-1:0][MemberCountWidth-1:0] counts_o
);

  // Four-input adders in three levels, then the saturation stage.
  localparam int unsigned Fanin = 4;
  localparam int unsigned FaninWidth = $clog2(Fanin);
  localparam int unsigned Groups1 = MaxCands / Fanin;
  localparam int unsigned Groups2 = Groups1 / Fanin;
  localparam int unsigned Width1 = PtWidth + FaninWidth;
  localparam int unsigned Width2 = Width1 + FaninWidth;
  localparam int unsigned Width3 = Width2 + FaninWidth;

  // Counts take sixteen bits per group, then one four-input add.
  localparam int unsigned CountGroups = Fanin;
  localparam int unsigned CountGroupSize = MaxCands / CountGroups;
  localparam int unsigned CountWidth1 = $clog2(CountGroupSize + 1);

  localparam logic [MemberCountWidth-1:0] CountCap = MemberCountWidth'(CountLimit);

  // VALID
  logic [SumsLatency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SumsLatency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[SumsLatency-1];

  // SUMS
  for (genvar s = 0; s < Sums; s++) begin : g_sum
    logic [Groups1-1:0][Width1-1:0] level1_d;
    logic [Groups1-1:0][Width1-1:0] level1_q;
    logic [Groups2-1:0][Width2-1:0] level2_d;
    logic [Groups2-1:0][Width2-1:0] level2_q;
    logic [Width3-1:0] level3_d;
    logic [Width3-1:0] level3_q;
    logic saturated;

    always_comb begin
      for (int unsigned g = 0; g < Groups1; g++) begin
        level1_d[g] = '0;
        for (int unsigned k = 0; k < Fanin; k++) begin
          if (sum_masks_i[s][Fanin*g+k]) begin
            level1_d[g] = level1_d[g] + Width1'(values_i[Fanin*g+k]);
          end
        end
      end
    end

    always_comb begin
      for (int unsigned g = 0; g < Groups2; g++) begin
        level2_d[g] = '0;
        for (int unsigned k = 0; k < Fanin; k++) begin
          level2_d[g] = level2_d[g] + Width2'(level1_q[Fanin*g+k]);
        end
      end
    end

    always_comb begin
      level3_d = '0;
      for (int unsigned k = 0; k < Groups2; k++) begin
        level3_d = level3_d + Width3'(level2_q[k]);
      end
    end

    assign saturated = level3_q >= Width3'(PtSaturated);

    always_ff @(posedge clk_i) begin
      level1_q       <= level1_d;
      level2_q       <= level2_d;
      level3_q       <= level3_d;
      sums_o[s]      <= saturated ? PtSaturated : level3_q[PtWidth-1:0];
      saturated_o[s] <= saturated;
    end
  end

  // COUNTS
  for (genvar c = 0; c < Counts; c++) begin : g_count
    logic [CountGroups-1:0][CountWidth1-1:0] level1_d;
    logic [CountGroups-1:0][CountWidth1-1:0] level1_q;
    logic [MemberCountWidth-1:0] level2_d;
    logic [MemberCountWidth-1:0] level2_q;
    logic [MemberCountWidth-1:0] level3_q;

    always_comb begin
      for (int unsigned g = 0; g < CountGroups; g++) begin
        level1_d[g] = '0;
        for (int unsigned k = 0; k < CountGroupSize; k++) begin
          level1_d[g] = level1_d[g] + CountWidth1'(count_masks_i[c][CountGroupSize*g+k]);
        end
      end
    end

    always_comb begin
      level2_d = '0;
      for (int unsigned g = 0; g < CountGroups; g++) begin
        level2_d = level2_d + MemberCountWidth'(level1_q[g]);
      end
    end

    always_ff @(posedge clk_i) begin
      level1_q    <= level1_d;
      level2_q    <= level2_d;
      level3_q    <= level2_q;
      counts_o[c] <= (level3_q > CountCap) ? CountCap : level3_q;
    end
  end

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `RJEC_ASSERT(InputKnown_A, valid_i |-> !$isunknown({sum_masks_i, count_masks_i}))

endmodule
