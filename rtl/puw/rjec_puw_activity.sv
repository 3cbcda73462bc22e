// Activity sum of one candidate over the 71 lanes: distance, annulus, inverse distance and pt.
`include "rjec_assert.svh"

module rjec_puw_activity
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic signed [     EtaWidth-1:0] eta_i,       // candidate at the pass beat
    input  logic        [     PhiWidth-1:0] phi_i,
    input  logic        [PositionWidth-1:0] position_i,
    input  logic                            central_i,
    input  lane_t       [     NumLanes-1:0] lanes_i,     // sampled two edges later
    input  logic        [  RadiusWidth-1:0] rmin2_i,     // sampled with the lanes
    input  logic        [  RadiusWidth-1:0] r02_i,
    output logic        [     SumWidth-1:0] sum_o        // eight edges after eta_i
);

  // The broadcast registers are copied once per group of lanes to keep the
  // fan-out of each copy near the group size.
  localparam int unsigned LaneGroups = 8;
  localparam int unsigned GroupSize = (NumLanes + LaneGroups - 1) / LaneGroups;

  // Carry-save compression of the 71 terms: five levels of 3:2 counters
  // before each register, then one carry-propagate add.
  localparam int unsigned LevelsPerStage = 5;
  localparam int unsigned CompressLevels = 2 * LevelsPerStage;

  localparam int unsigned CellBits = 3;
  localparam int unsigned OctaveWidth = GIndexWidth - CellBits;

  typedef logic [SumWidth-1:0] row_t;

  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = NumLanes;
    for (int unsigned l = 0; l < levels; l++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  localparam int unsigned StageRows = rows_after(LevelsPerStage);

  // Table index of dR2: 0 at zero, else 1 + 8 p + f with p the leading one
  // and f the three bits below it.
  function automatic logic [GIndexWidth-1:0] g_index(logic [Dr2Width-1:0] dr2);
    logic [Dr2Width+CellBits-1:0] padded;
    logic [GIndexWidth-1:0] entry;
    padded = {dr2, CellBits'(0)};
    entry  = '0;
    for (int unsigned p = 0; p < Dr2Width; p++) begin
      if (dr2[p]) begin
        entry = {OctaveWidth'(p), padded[p+CellBits-1-:CellBits]};
      end
    end
    return (dr2 == '0) ? '0 : entry + 1'b1;
  endfunction

  // BROADCAST
  logic signed [EtaWidth-1:0] s1_seed_eta_q[LaneGroups];
  logic [LaneGroups-1:0][PhiWidth-1:0] s1_seed_phi_q;
  logic [LaneGroups-1:0] s1_central_q;
  logic [NumLanes-1:0] s1_own_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < LaneGroups; g++) begin
      s1_seed_eta_q[g] <= eta_i;
      s1_seed_phi_q[g] <= phi_i;
      s1_central_q[g]  <= central_i;
    end
    for (int unsigned k = 0; k < NumLanes; k++) begin
      s1_own_q[k] <= position_i == PositionWidth'(k + 1);
    end
  end

  // RADII
  logic [LaneGroups-1:0][RadiusWidth-1:0] s2_rmin2_q;
  logic [LaneGroups-1:0][RadiusWidth-1:0] s2_r02_q;
  logic [LaneGroups-1:0][RadiusWidth-1:0] s3_rmin2_q;
  logic [LaneGroups-1:0][RadiusWidth-1:0] s3_r02_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < LaneGroups; g++) begin
      s2_rmin2_q[g] <= rmin2_i;
      s2_r02_q[g]   <= r02_i;
      s3_rmin2_q[g] <= s2_rmin2_q[g];
      s3_r02_q[g]   <= s2_r02_q[g];
    end
  end

  // LANES
  logic [NumLanes-1:0][TermWidth-1:0] s5_term_q;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    localparam int unsigned Group = k / GroupSize;

    logic neighbour;
    logic [PtWidth-1:0] s2_pt_q;
    logic [PtWidth-1:0] s3_pt_q;
    logic [PtWidth-1:0] s4_pt_q;
    logic [Dr2Width-1:0] dr2;
    logic [Dr2Width-1:0] s3_dr2_q;
    logic in_annulus;
    logic [GWidth-1:0] g_value;
    logic [GWidth-1:0] s4_g_q;

    // Neighbour pt, zero for any other lane
    assign neighbour = s1_central_q[Group] ? lanes_i[k].associated
                                           : lanes_i[k].used && !s1_own_q[k];

    rjec_dr2 u_dr2 (
        .clk_i,
        .rst_ni,
        .cand_eta_i(lanes_i[k].eta),
        .cand_phi_i(lanes_i[k].phi),
        .seed_eta_i(s1_seed_eta_q[Group]),
        .seed_phi_i(s1_seed_phi_q[Group]),
        .dr2_o     (dr2)
    );

    // Inverse distance, zero outside the annulus
    assign in_annulus = s3_dr2_q >= Dr2Width'(s3_rmin2_q[Group])
                        && s3_dr2_q < Dr2Width'(s3_r02_q[Group]);

    rjec_puw_g_rom u_g_rom (
        .index_i(g_index(s3_dr2_q)),
        .value_o(g_value)
    );

    always_ff @(posedge clk_i) begin
      s2_pt_q      <= neighbour ? lanes_i[k].pt : '0;
      s3_pt_q      <= s2_pt_q;
      s3_dr2_q     <= dr2;
      s4_pt_q      <= s3_pt_q;
      s4_g_q       <= in_annulus ? g_value : '0;
      s5_term_q[k] <= TermWidth'(s4_pt_q) * TermWidth'(s4_g_q);
    end

    `RJEC_ASSERT(AssociatedUsed_A, lanes_i[k].associated |-> lanes_i[k].used)

    // The lane registers have no reset, so only known values are checked.
    `RJEC_ASSERT(GIndexRange_A,
                 !$isunknown(s3_dr2_q) |-> g_index(s3_dr2_q) < GIndexWidth'(GEntries))
  end

  // SUM TREE
  // Every row is kept at the full sum width. The sum is below 2^31, so the
  // carries dropped at the top bit cancel.
  logic [CompressLevels:0][NumLanes-1:0][SumWidth-1:0] rows;
  logic [StageRows-1:0][SumWidth-1:0] s6_rows_q;
  logic [1:0][SumWidth-1:0] s7_pair_q;

  for (genvar k = 0; k < NumLanes; k++) begin : g_terms
    assign rows[0][k] = SumWidth'(s5_term_q[k]);
  end

  for (genvar l = 0; l < CompressLevels; l++) begin : g_level
    localparam int unsigned Rows = (l == LevelsPerStage) ? StageRows : rows_after(l);
    localparam int unsigned Groups = Rows / 3;
    localparam int unsigned Next = Rows - Groups;

    // Rows past the level's count are zero and left unread.
    // verilator lint_off UNUSEDSIGNAL
    row_t [NumLanes-1:0] source;
    // verilator lint_on UNUSEDSIGNAL

    if (l == LevelsPerStage) begin : g_register
      for (genvar r = 0; r < NumLanes; r++) begin : g_row
        assign source[r] = (r < StageRows) ? s6_rows_q[r] : '0;
      end
    end else begin : g_wire
      assign source = rows[l];
    end

    for (genvar c = 0; c < Groups; c++) begin : g_counter
      row_t first;
      row_t second;
      row_t third;
      assign first = source[3*c];
      assign second = source[3*c+1];
      assign third = source[3*c+2];
      assign rows[l+1][2*c] = first ^ second ^ third;
      assign rows[l+1][2*c+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar r = 3 * Groups; r < Rows; r++) begin : g_pass
      assign rows[l+1][2*Groups+r-3*Groups] = source[r];
    end

    for (genvar r = Next; r < NumLanes; r++) begin : g_unused
      assign rows[l+1][r] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < StageRows; r++) begin
      s6_rows_q[r] <= rows[LevelsPerStage][r];
    end
    s7_pair_q[0] <= rows[CompressLevels][0];
    s7_pair_q[1] <= rows[CompressLevels][1];
    sum_o        <= s7_pair_q[0] + s7_pair_q[1];
  end

endmodule
