// Squared cone distance of one candidate from the broadcast seed, one register stage deep.
`include "rjec_assert.svh"

module rjec_dr2
  import rjec_cand_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic signed [EtaWidth-1:0] cand_eta_i,
    input  logic        [PhiWidth-1:0] cand_phi_i,
    input  logic signed [EtaWidth-1:0] seed_eta_i,
    input  logic        [PhiWidth-1:0] seed_phi_i,
    output logic        [Dr2Width-1:0] dr2_o        // one edge after the inputs
);

  localparam int unsigned EtaDiffWidth = EtaWidth + 1;
  localparam int unsigned FractionWidth = 4;
  localparam int unsigned ScaledWidth = PhiWidth + FractionWidth;
  localparam logic [ScaledWidth-1:0] RoundHalf = ScaledWidth'(8);
  localparam int unsigned LowWidth = MagnitudeWidth - 1;
  localparam int unsigned SquareWidth = 2 * LowWidth;
  localparam logic [Dr2Width-1:0] SquareOfMax = Dr2Width'(MagnitudeMax) * Dr2Width'(MagnitudeMax);

  typedef logic [MagnitudeWidth-1:0] magnitude_t;

  // Folded square of an 8-bit magnitude: each bit adds its own diagonal term and
  // twice its products with the bits above it.
  function automatic logic [SquareWidth-1:0] square(logic [LowWidth-1:0] value);
    logic [SquareWidth-1:0] sum;
    logic [SquareWidth-1:0] row;
    sum = '0;
    for (int unsigned i = 0; i < LowWidth; i++) begin
      row = '0;
      row[2*i] = value[i];
      for (int unsigned j = i + 1; j < LowWidth; j++) begin
        row[i+j+1] = value[i] & value[j];
      end
      sum = sum + row;
    end
    return sum;
  endfunction

  // ETA MAGNITUDE
  // Both differences are formed at once and the sign of one picks the
  // positive one, to keep a negation out of the path.
  logic signed [EtaDiffWidth-1:0] eta_up;
  logic signed [EtaDiffWidth-1:0] eta_down;
  logic [EtaDiffWidth-1:0] eta_abs;
  magnitude_t eta_magnitude;

  assign eta_up = EtaDiffWidth'(cand_eta_i) - EtaDiffWidth'(seed_eta_i);
  assign eta_down = EtaDiffWidth'(seed_eta_i) - EtaDiffWidth'(cand_eta_i);
  assign eta_abs = $unsigned(eta_up[EtaDiffWidth-1] ? eta_down : eta_up);
  assign eta_magnitude = (eta_abs >= EtaDiffWidth'(MagnitudeMax)) ? MagnitudeMax
                                                                 : MagnitudeWidth'(eta_abs);

  // PHI MAGNITUDE
  // The wrapped difference is negative when its top bit is set. At -512 both
  // differences are 512.
  logic [PhiWidth-1:0] phi_up;
  logic [PhiWidth-1:0] phi_down;
  logic [PhiWidth-1:0] phi_abs;
  // The four fraction bits only carry the rounding.
  // verilator lint_off UNUSEDSIGNAL
  logic [ScaledWidth-1:0] phi_scaled;
  // verilator lint_on UNUSEDSIGNAL
  logic [PhiWidth-1:0] phi_rounded;
  magnitude_t phi_magnitude;

  assign phi_up = cand_phi_i - seed_phi_i;
  assign phi_down = seed_phi_i - cand_phi_i;
  assign phi_abs = phi_up[PhiWidth-1] ? phi_down : phi_up;

  // 25/16 as 16m + 8m + m, with 8 added for rounding half up
  assign phi_scaled = (ScaledWidth'(phi_abs) << 4) + (ScaledWidth'(phi_abs) << 3) +
      ScaledWidth'(phi_abs) + RoundHalf;
  assign phi_rounded = phi_scaled[ScaledWidth-1:FractionWidth];
  assign phi_magnitude = (phi_rounded >= PhiWidth'(MagnitudeMax)) ? MagnitudeMax
                                                                 : MagnitudeWidth'(phi_rounded);

  // MAGNITUDE REGISTER
  magnitude_t eta_magnitude_q;
  magnitude_t phi_magnitude_q;

  always_ff @(posedge clk_i) begin
    eta_magnitude_q <= eta_magnitude;
    phi_magnitude_q <= phi_magnitude;
  end

  // SQUARES
  // A saturated magnitude is exactly 256, whose square needs the seventeenth bit.
  logic eta_saturated;
  logic phi_saturated;
  logic [LowWidth-1:0] eta_low;
  logic [LowWidth-1:0] phi_low;
  logic [Dr2Width-1:0] eta_square;
  logic [Dr2Width-1:0] phi_square;

  assign eta_saturated = eta_magnitude_q[MagnitudeWidth-1];
  assign phi_saturated = phi_magnitude_q[MagnitudeWidth-1];
  assign eta_low = eta_magnitude_q[LowWidth-1:0];
  assign phi_low = phi_magnitude_q[LowWidth-1:0];
  assign eta_square = eta_saturated ? SquareOfMax : Dr2Width'(square(eta_low));
  assign phi_square = phi_saturated ? SquareOfMax : Dr2Width'(square(phi_low));

  assign dr2_o = (eta_saturated && phi_saturated) ? Dr2Max : eta_square + phi_square;

  // ASSERTIONS
  // The magnitude registers have no reset and hold no value until the first
  // seed arrives, so only known values are checked.
  `RJEC_ASSERT(EtaMagnitudeRange_A, !$isunknown(eta_magnitude_q)
                                    |-> eta_magnitude_q <= MagnitudeMax)
  `RJEC_ASSERT(PhiMagnitudeRange_A, !$isunknown(phi_magnitude_q)
                                    |-> phi_magnitude_q <= MagnitudeMax)

endmodule
