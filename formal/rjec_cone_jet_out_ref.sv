// Reference jet record: the words expected from each start, built from the record format with its own CRC.
module rjec_cone_jet_out_ref
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
#(
    parameter bit Watch = 1'b0  // keep one jet index only and leave the CRC out
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [JetIndexWidth-1:0] watch_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               start_i,
    input  logic                               entry_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  event_context_t                     info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  jet_result_t    [      MaxJets-1:0] jets_i,
    input  logic           [    AreaWidth-1:0] jet_area_i,
    input  logic           [ NumJetsWidth-1:0] num_jets_i,
    input  logic                               last_i,
    input  logic                               tvalid_i,
    input  logic           [    WordWidth-1:0] tdata_i,
    input  logic           [      BxWidth-1:0] tuser_i,
    input  logic                               tlast_i,
    // checks
    output logic                               last_ok_o,
    output logic                               valid_ok_o,
    output logic                               word_ok_o,
    // inputs from the results queue
    output logic                               start_idle_o,
    output logic                               count_range_o,
    output logic                               held_o,
    // state for the harness
    output logic                               active_o,
    output logic           [ NumJetsWidth-1:0] next_o
);

  function automatic logic [CrcWidth-1:0] crc_step(logic [CrcWidth-1:0] crc,
                                                   logic [WordWidth-1:0] data);
    for (int unsigned i = 0; i < WordWidth; i++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data[i]) ? 32'hEDB8_8320 : 32'h0);
    end
    return crc;
  endfunction

  // RECORD STATE
  // Position 0 is the header, 1 to n the jets and n + 1 the trailer.
  logic                     active_q;
  logic [ NumJetsWidth-1:0] next_q;
  logic [ NumJetsWidth-1:0] count_q;
  logic [    AreaWidth-1:0] area_q;
  logic [     CrcWidth-1:0] crc_q;
  logic                     loading;
  logic [ NumJetsWidth-1:0] position;
  logic [ NumJetsWidth-1:0] count;
  logic                     last_load;
  logic [JetIndexWidth-1:0] index;

  assign loading   = start_i || active_q;
  assign position  = start_i ? '0 : next_q;
  assign count     = start_i ? num_jets_i : count_q;
  assign last_load = loading && position == count + 1'b1;
  assign index     = position[JetIndexWidth-1:0] - 1'b1;

  // CAPTURED JETS
  jet_result_t jet;
  logic        jet_known;
  logic        jets_held;

  if (Watch) begin : g_watched
    jet_result_t watched_q;

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        watched_q <= jets_i[watch_i];
      end
    end

    assign jet       = watched_q;
    assign jet_known = index == watch_i;
    assign jets_held = jets_i[watch_i] == watched_q;
  end else begin : g_all
    jet_result_t [MaxJets-1:0] jets_q;

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        jets_q <= jets_i;
      end
    end

    assign jet       = jets_q[index];
    assign jet_known = 1'b1;
    assign jets_held = jets_i == jets_q;
  end

  // EXPECTED WORD
  // Bits that are not known are left out of the comparison.
  logic [WordWidth-1:0] word;
  logic [WordWidth-1:0] mask;
  logic [ CrcWidth-1:0] crc_d;

  always_comb begin
    mask = '1;
    if (start_i) begin
      word = {2'b10, 6'b0, info_i.bx, info_i.event_number, info_i.rho, info_i.vertices};
    end else if (last_load) begin
      word = {2'b11, 23'b0, CountWidth'(count_q), ~crc_q};
      if (Watch) begin
        mask = {{(WordWidth - CrcWidth) {1'b1}}, {CrcWidth{1'b0}}};
      end
    end else begin
      word = {2'b01, 9'b0, jet.saturated, jet.members, area_q, jet.phi, jet.eta, jet.pt};
      if (!jet_known) begin
        mask = {11'h7FF, 8'h00, {AreaWidth{1'b1}}, 37'h0};
      end
    end
    crc_d = crc_step(start_i ? '1 : crc_q, word);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      next_q   <= '0;
    end else if (loading) begin
      active_q <= !last_load;
      next_q   <= position + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      count_q <= num_jets_i;
      area_q  <= jet_area_i;
    end
    if (loading && !Watch) begin
      crc_q <= crc_d;
    end
  end

  // OUTPUT REGISTER
  logic                 out_valid_q;
  logic                 out_last_q;
  logic [WordWidth-1:0] out_word_q;
  logic [WordWidth-1:0] out_mask_q;
  logic [  BxWidth-1:0] out_bx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= loading;
    end
  end

  always_ff @(posedge clk_i) begin
    out_last_q <= last_load;
    out_word_q <= word;
    out_mask_q <= mask;
    if (start_i) begin
      out_bx_q <= info_i.bx;
    end
  end

  // CHECKS
  assign last_ok_o = last_i == last_load;
  assign valid_ok_o = tvalid_i == out_valid_q;
  assign word_ok_o  = !out_valid_q
      || (((tdata_i ^ out_word_q) & out_mask_q) == '0 && tlast_i == out_last_q
          && tuser_i == out_bx_q);

  // The writer reads the jets and the count at every word, the rest only at
  // the start.
  assign start_idle_o = !start_i || !active_q;
  assign count_range_o = !start_i || (entry_valid_i && num_jets_i <= NumJetsWidth'(MaxJets));
  assign held_o = !active_q || (entry_valid_i && jets_held && num_jets_i == count_q);

  assign active_o = active_q;
  assign next_o = next_q;

endmodule
