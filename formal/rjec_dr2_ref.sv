// Reference cone distance: the squared distance of one candidate from a seed, written from the distance rules.
module rjec_dr2_ref
  import rjec_cand_pkg::*;
(
    input  logic                       clk_i,
    input  logic signed [EtaWidth-1:0] cand_eta_i,
    input  logic        [PhiWidth-1:0] cand_phi_i,
    input  logic signed [EtaWidth-1:0] seed_eta_i,
    input  logic        [PhiWidth-1:0] seed_phi_i,
    output logic        [Dr2Width-1:0] dr2_o        // one edge after the inputs
);

  // DISTANCE
  logic signed [  EtaWidth:0] deta;
  logic        [  EtaWidth:0] deta_abs;
  logic        [         8:0] a;
  logic signed [PhiWidth-1:0] dphi;
  logic        [PhiWidth-1:0] m;
  logic        [PhiWidth+4:0] scaled;
  logic        [         8:0] b;
  logic        [        18:0] sum;
  logic        [Dr2Width-1:0] dr2;

  always_comb begin
    deta     = (EtaWidth + 1)'(cand_eta_i) - (EtaWidth + 1)'(seed_eta_i);
    deta_abs = deta < 0 ? -deta : deta;
    a        = deta_abs > 256 ? 9'd256 : 9'(deta_abs);

    dphi     = $signed(cand_phi_i - seed_phi_i);
    m        = dphi < 0 ? PhiWidth'(-(PhiWidth + 1)'(dphi)) : PhiWidth'(dphi);
    scaled   = (25 * (PhiWidth + 5)'(m) + 8) >> 4;
    b        = scaled > 256 ? 9'd256 : 9'(scaled);

    sum      = 19'(a) * 19'(a) + 19'(b) * 19'(b);
    dr2      = sum > 131071 ? Dr2Width'(131071) : Dr2Width'(sum);
  end

  always_ff @(posedge clk_i) begin
    dr2_o <= dr2;
  end

endmodule
