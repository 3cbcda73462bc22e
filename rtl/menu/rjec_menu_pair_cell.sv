// One cell of the pair array: the object it holds and the pipeline of its pairs with later objects.
`include "rjec_assert.svh"

module rjec_menu_pair_cell
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
#(
    parameter int unsigned CellIndex = 0,
    parameter int unsigned TagWidth  = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // New object, from the group's broadcast register
    input  logic                               header_i,        // clears the held object
    input  logic                               object_valid_i,
    input  logic        [ObjectIndexWidth-1:0] object_index_i,
    input  logic        [        TagWidth-1:0] object_tag_i,
    input  logic        [         PtWidth-1:0] object_pt_i,
    input  logic signed [        EtaWidth-1:0] object_eta_i,
    input  logic        [        PhiWidth-1:0] object_phi_i,
    input  logic        [    NumPairConds-1:0] object_cut_a_i,  // passes cut A of condition p
    input  logic        [    NumPairConds-1:0] object_cut_b_i,
    // The cut indices are resolved before the broadcast.
    // verilator lint_off UNUSEDSIGNAL
    input  pair_cond_t  [    NumPairConds-1:0] pair_conds_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               held_o,
    output logic                               valid_o,         // six edges after the object
    output logic        [        TagWidth-1:0] tag_o,
    output logic        [    NumPairConds-1:0] pass_o
);

  localparam int unsigned Latency = 6;
  localparam int unsigned TermLowWidth = 12;
  localparam int unsigned TermHighWidth = MassTermWidth - TermLowWidth;
  localparam int unsigned LowWidth = PtProductWidth + TermLowWidth;
  localparam int unsigned HighWidth = PtProductWidth + TermHighWidth;
  localparam int unsigned RawMassWidth = HighWidth - (MassShift - TermLowWidth);
  localparam int unsigned SineIndexWidth = 9;
  localparam int unsigned SineWidth = 15;
  localparam logic [DphiWidth-1:0] QuarterTurn = DphiWidth'(256);

  // HELD OBJECT
  logic                           held_q;
  logic        [     PtWidth-1:0] held_pt_q;
  logic signed [    EtaWidth-1:0] held_eta_q;
  logic        [    PhiWidth-1:0] held_phi_q;
  logic        [NumPairConds-1:0] held_cut_a_q;
  logic        [NumPairConds-1:0] held_cut_b_q;
  logic                           write;

  assign write = object_valid_i && object_index_i == ObjectIndexWidth'(CellIndex);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (header_i) begin
      held_q <= 1'b0;
    end else if (write) begin
      held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      held_pt_q    <= object_pt_i;
      held_eta_q   <= object_eta_i;
      held_phi_q   <= object_phi_i;
      held_cut_a_q <= object_cut_a_i;
      held_cut_b_q <= object_cut_b_i;
    end
  end

  assign held_o = held_q;

  // PAIR START
  // The held object is copied beside the new one, so a later object written
  // into the cell never reaches a pair in flight.
  logic                           start;
  logic signed [   DetaWidth-1:0] eta_up;
  logic signed [   DetaWidth-1:0] eta_down;
  logic        [    PhiWidth-1:0] phi_up;
  logic        [    PhiWidth-1:0] phi_down;
  logic        [NumPairConds-1:0] qualify_q;
  logic        [   DetaWidth-1:0] deta_q;
  logic        [   DphiWidth-1:0] dphi_q;
  logic        [     PtWidth-1:0] pt_held_q;
  logic        [     PtWidth-1:0] pt_object_q;
  logic                           saturated_q;

  assign start = object_valid_i && held_q && object_index_i > ObjectIndexWidth'(CellIndex);

  assign eta_up = DetaWidth'(held_eta_q) - DetaWidth'(object_eta_i);
  assign eta_down = DetaWidth'(object_eta_i) - DetaWidth'(held_eta_q);
  assign phi_up = held_phi_q - object_phi_i;
  assign phi_down = object_phi_i - held_phi_q;

  // Registers hold while no pair starts, so the datapath below stays still.
  always_ff @(posedge clk_i) begin
    if (start) begin
      qualify_q   <= (held_cut_a_q & object_cut_b_i) | (held_cut_b_q & object_cut_a_i);
      deta_q      <= $unsigned(eta_up[DetaWidth-1] ? eta_down : eta_up);
      dphi_q      <= phi_up[PhiWidth-1] ? phi_down : phi_up;
      pt_held_q   <= held_pt_q;
      pt_object_q <= object_pt_i;
      saturated_q <= held_pt_q == PtSaturated || object_pt_i == PtSaturated;
    end
  end

  logic [Dr2Width-1:0] dr2;

  rjec_dr2 u_dr2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cand_eta_i(held_eta_q),
      .cand_phi_i(held_phi_q),
      .seed_eta_i(object_eta_i),
      .seed_phi_i(object_phi_i),
      .dr2_o     (dr2)
  );

  // VALID AND TAG LINE
  logic                valid;
  logic [TagWidth-1:0] tag;

  rjec_delay #(
      .Width(1 + TagWidth),
      .Depth(Latency - 1),
      .Reset(1'b1)
  ) u_valid_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({start, object_tag_i}),
      .data_o({valid, tag})
  );

  // TABLES, PT PRODUCT AND ANGLE WINDOWS
  // K is S[256 - m] up to a quarter turn and -S[m - 256] beyond it.
  logic [SineIndexWidth-1:0] sine_index;
  logic [     CoshWidth-1:0] cosh;
  logic [     SineWidth-1:0] sine;
  logic [  NumPairConds-1:0] angle_inside;

  assign sine_index = (dphi_q > QuarterTurn) ? SineIndexWidth'(dphi_q - QuarterTurn)
                                             : SineIndexWidth'(QuarterTurn - dphi_q);

  rjec_menu_cosh_rom u_cosh_rom (
      .index_i(deta_q[2+:CoshIndexWidth]),
      .value_o(cosh)
  );

  rjec_trig_rom u_trig_rom (
      .index_i(sine_index),
      .value_o(sine)
  );

  always_comb begin
    for (int unsigned p = 0; p < NumPairConds; p++) begin
      angle_inside[p] = qualify_q[p]
          && (!pair_conds_i[p].enables.deta
              || (deta_q >= pair_conds_i[p].deta_min && deta_q <= pair_conds_i[p].deta_max))
          && (!pair_conds_i[p].enables.dphi
              || (dphi_q >= pair_conds_i[p].dphi_min && dphi_q <= pair_conds_i[p].dphi_max));
    end
  end

  logic [     CoshWidth-1:0] cosh_q;
  logic [     SineWidth-1:0] sine_q;
  logic                      cos_negative_q;
  logic [PtProductWidth-1:0] product_q;
  logic [      Dr2Width-1:0] dr2_q;
  logic [  NumPairConds-1:0] angle_inside_q;
  logic                      table_saturated_q;

  always_ff @(posedge clk_i) begin
    cosh_q            <= cosh;
    sine_q            <= sine;
    cos_negative_q    <= dphi_q > QuarterTurn;
    product_q         <= PtProductWidth'(pt_held_q) * PtProductWidth'(pt_object_q);
    dr2_q             <= dr2;
    angle_inside_q    <= angle_inside;
    table_saturated_q <= saturated_q;
  end

  // MASS TERM AND DISTANCE WINDOW
  logic [ MassTermWidth-1:0] cosh_scaled;
  logic [ MassTermWidth-1:0] term;
  logic [  NumPairConds-1:0] near_inside;
  logic [ MassTermWidth-1:0] term_q;
  logic [PtProductWidth-1:0] term_product_q;
  logic [  NumPairConds-1:0] near_inside_q;
  logic                      term_saturated_q;

  assign cosh_scaled = {cosh_q, 2'b00};
  assign term = cos_negative_q ? cosh_scaled + MassTermWidth'(sine_q)
                               : cosh_scaled - MassTermWidth'(sine_q);

  always_comb begin
    for (int unsigned p = 0; p < NumPairConds; p++) begin
      near_inside[p] = angle_inside_q[p]
          && (!pair_conds_i[p].enables.dr2
              || (dr2_q >= pair_conds_i[p].dr2_min && dr2_q < pair_conds_i[p].dr2_max));
    end
  end

  always_ff @(posedge clk_i) begin
    term_q           <= term;
    term_product_q   <= product_q;
    near_inside_q    <= near_inside;
    term_saturated_q <= table_saturated_q;
  end

  // PARTIAL PRODUCTS
  // The term is cut in two slices, multiplied side by side in one stage
  // into registers of their own. The low twelve bits of the low product never carry into the
  // mass, so only the rest is kept.
  logic [      LowWidth-1:0] low_product;
  logic [     HighWidth-1:0] high_product;
  logic [     HighWidth-1:0] high_q;
  logic [PtProductWidth-1:0] low_top_q;
  logic [  NumPairConds-1:0] partial_inside_q;
  logic                      partial_saturated_q;

  assign low_product = LowWidth'(term_product_q) * LowWidth'(term_q[TermLowWidth-1:0]);
  assign high_product = HighWidth'(term_product_q)
      * HighWidth'(term_q[MassTermWidth-1:TermLowWidth]);

  always_ff @(posedge clk_i) begin
    high_q              <= high_product;
    low_top_q           <= PtProductWidth'(low_product >> TermLowWidth);
    partial_inside_q    <= near_inside_q;
    partial_saturated_q <= term_saturated_q;
  end

  // MASS SUM
  logic [   HighWidth-1:0] sum;
  logic [RawMassWidth-1:0] raw_mass_q;
  logic [NumPairConds-1:0] sum_inside_q;
  logic                    sum_saturated_q;

  assign sum = high_q + HighWidth'(low_top_q);

  always_ff @(posedge clk_i) begin
    raw_mass_q      <= RawMassWidth'(sum >> (MassShift - TermLowWidth));
    sum_inside_q    <= partial_inside_q;
    sum_saturated_q <= partial_saturated_q;
  end

  // MASS WINDOW
  logic                    overflow;
  logic [   MassWidth-1:0] mass;
  logic [NumPairConds-1:0] pass;

  assign overflow = raw_mass_q[RawMassWidth-1:MassWidth] != '0;
  assign mass = (sum_saturated_q || overflow) ? MassMax : raw_mass_q[MassWidth-1:0];

  always_comb begin
    for (int unsigned p = 0; p < NumPairConds; p++) begin
      pass[p] = valid && sum_inside_q[p]
          && (!pair_conds_i[p].enables.mass
              || (mass >= pair_conds_i[p].mass_min && mass <= pair_conds_i[p].mass_max));
    end
  end

  logic                    valid_q;
  logic [    TagWidth-1:0] tag_q;
  logic [NumPairConds-1:0] pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      tag_q   <= '0;
      pass_q  <= '0;
    end else begin
      valid_q <= valid;
      tag_q   <= tag;
      pass_q  <= pass;
    end
  end

  assign valid_o = valid_q;
  assign tag_o   = tag_q;
  assign pass_o  = pass_q;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ControlKnown_A, {header_i, object_valid_i, held_q, valid_o})
  `RJEC_ASSERT_NEVER(HeaderWithObject_A, header_i && object_valid_i)
  `RJEC_ASSERT_NEVER(Overwrite_A, write && held_q)
  `RJEC_ASSERT(TermPositive_A, !$isunknown(cosh_q) |-> cosh_scaled >= MassTermWidth'(sine_q))
  // verilator lint_off TICKCOUNT
  `RJEC_ASSERT(PassAfterStart_A, valid_o |-> $past(start, Latency))
  // verilator lint_on TICKCOUNT

  `RJEC_COVER(SaturatedPair_C, valid && sum_saturated_q)
  `RJEC_COVER(MassOverflow_C, valid && !sum_saturated_q && overflow)
  `RJEC_COVER(PairPasses_C, |pass_o)

endmodule
