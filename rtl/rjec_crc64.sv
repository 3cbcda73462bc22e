// Running zlib CRC-32 of an input event, one 64-bit word per cycle with the low byte first.
`include "rjec_assert.svh"

module rjec_crc64 #(
    parameter  int unsigned WordWidth = 64,
    localparam int unsigned CrcWidth  = 32
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,   // take data_i this cycle
    input  logic                 restart_i,  // data_i is the first word of a new event
    input  logic [WordWidth-1:0] data_i,
    output logic [ CrcWidth-1:0] crc_o       // register before the final inversion
);

  localparam logic [CrcWidth-1:0] Polynomial = 32'hEDB8_8320;
  localparam logic [CrcWidth-1:0] Seed = '1;

  // The bit loop is unrolled, so every result bit becomes one XOR tree over the
  // word and the old register.
  function automatic logic [CrcWidth-1:0] crc_update(logic [CrcWidth-1:0] crc,
                                                     logic [WordWidth-1:0] data);
    logic [CrcWidth-1:0] next;
    next = crc;
    for (int unsigned i = 0; i < WordWidth; i++) begin
      next = {1'b0, next[CrcWidth-1:1]} ^ ((next[0] ^ data[i]) ? Polynomial : '0);
    end
    return next;
  endfunction

  // NEXT VALUE
  logic [CrcWidth-1:0] crc_q;
  logic [CrcWidth-1:0] crc_d;
  logic [CrcWidth-1:0] running;
  logic [CrcWidth-1:0] fresh;

  assign running = crc_update(crc_q, data_i);
  assign fresh   = crc_update(Seed, data_i);

  // The restart select is the late header decode, so both updates are built
  // in parallel and the choice is made after the XOR trees.
  always_comb begin
    crc_d = crc_q;
    if (enable_i) begin
      crc_d = restart_i ? fresh : running;
    end
  end

  // REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= Seed;
    end else begin
      crc_q <= crc_d;
    end
  end

  assign crc_o = crc_q;

  // ASSERTIONS
  `RJEC_ASSERT(RestartEnabled_A, restart_i |-> enable_i)
  `RJEC_ASSERT_KNOWN(CrcKnown_A, crc_q)

endmodule
