// Delay line for pipeline beats that resets only their valid and end bits.
`include "rjec_assert.svh"

module rjec_beat_delay
  import rjec_pkg::*;
#(
    parameter int unsigned Depth = 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  beat_t beat_i,
    output beat_t beat_o
);

  localparam int unsigned DataWidth = $bits(beat_t) - 2;

  logic [1:0] control_out;
  logic [DataWidth-1:0] data_out;

  rjec_delay #(
      .Width(2),
      .Depth(Depth),
      .Reset(1'b1)
  ) u_control (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({beat_i.valid, beat_i.is_end}),
      .data_o(control_out)
  );

  rjec_delay #(
      .Width(DataWidth),
      .Depth(Depth),
      .Reset(1'b0)
  ) u_data (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(beat_i[DataWidth-1:0]),
      .data_o(data_out)
  );

  assign beat_o = {control_out, data_out};

  `RJEC_ASSERT_KNOWN(ValidKnown_A, beat_o.valid)

endmodule
