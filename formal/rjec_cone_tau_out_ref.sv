// Reference tau record: the tau words and the END word expected from each start.
module rjec_cone_tau_out_ref
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
#(
    parameter bit Watch = 1'b0  // keep one tau index only
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [TauIndexWidth-1:0] watch_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               start_i,
    input  logic                               entry_valid_i,
    input  event_context_t                     info_i,
    input  logic                               overrun_i,
    input  tau_result_t    [      MaxTaus-1:0] taus_i,
    input  logic           [ NumJetsWidth-1:0] num_jets_i,
    input  logic           [ NumTausWidth-1:0] num_taus_i,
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
    output logic           [ NumTausWidth-1:0] next_o
);

  // RECORD STATE
  // Positions 0 to n - 1 are the taus and n the END word.
  logic                              active_q;
  logic           [NumTausWidth-1:0] next_q;
  logic           [NumTausWidth-1:0] count_q;
  logic           [NumJetsWidth-1:0] jets_q;
  logic                              overrun_q;
  event_context_t                    info_q;
  logic                              loading;
  logic           [NumTausWidth-1:0] position;
  logic           [NumTausWidth-1:0] count;
  logic           [NumJetsWidth-1:0] jet_count;
  logic                              overrun;
  event_context_t                    info;
  logic                              last_load;

  assign loading   = start_i || active_q;
  assign position  = start_i ? '0 : next_q;
  assign count     = start_i ? num_taus_i : count_q;
  assign jet_count = start_i ? num_jets_i : jets_q;
  assign overrun   = start_i ? overrun_i : overrun_q;
  assign info      = start_i ? info_i : info_q;
  assign last_load = loading && position == count;

  // CAPTURED TAUS
  logic        [TauIndexWidth-1:0] index;
  tau_result_t                     tau;
  logic                            tau_known;
  logic                            taus_held;

  assign index = position[TauIndexWidth-1:0];

  if (Watch) begin : g_watched
    tau_result_t watched_q;

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        watched_q <= taus_i[watch_i];
      end
    end

    assign tau       = start_i ? taus_i[watch_i] : watched_q;
    assign tau_known = index == watch_i;
    assign taus_held = taus_i[watch_i] == watched_q;
  end else begin : g_all
    tau_result_t [MaxTaus-1:0] taus_q;

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        taus_q <= taus_i;
      end
    end

    assign tau       = start_i ? taus_i[index] : taus_q[index];
    assign tau_known = 1'b1;
    assign taus_held = taus_i == taus_q;
  end

  // EXPECTED WORD
  // Bits that are not known are left out of the comparison.
  logic [WordWidth-1:0] word;
  logic [WordWidth-1:0] mask;

  always_comb begin
    mask = '1;
    if (last_load) begin
      word = {
        2'b11,
        overrun,
        info.flags.crc,
        info.flags.length,
        info.flags.over_length,
        info.bx,
        info.event_number,
        info.cand_count,
        jet_count,
        count,
        6'b0
      };
    end else begin
      word = {
        2'b01, tau.saturated, tau.neutral, tau.charged, tau.isolation, tau.phi, tau.eta, tau.pt
      };
      if (!tau_known) begin
        mask = {2'b11, 62'h0};
      end
    end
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
      count_q   <= num_taus_i;
      jets_q    <= num_jets_i;
      overrun_q <= overrun_i;
      info_q    <= info_i;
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

  // The writer reads every head field at every word.
  assign start_idle_o = !start_i || !active_q;
  assign count_range_o = !start_i
      || (entry_valid_i && num_taus_i <= NumTausWidth'(MaxTaus) && num_jets_i <= NumJetsWidth'(MaxJets));
  assign held_o        = !active_q
      || (entry_valid_i && info_i == info_q && overrun_i == overrun_q && taus_held
          && num_jets_i == jets_q && num_taus_i == count_q);

  assign active_o = active_q;
  assign next_o = next_q;

endmodule
