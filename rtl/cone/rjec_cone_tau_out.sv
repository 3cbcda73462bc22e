// Tau record writer: found taus in seed order, then the END word with the event's counts and flags.
`include "rjec_assert.svh"

module rjec_cone_tau_out
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              entry_valid_i,
    // The header time, rho and vertex count are not sent here, and the
    // framer leaves the overrun flag clear.
    // verilator lint_off UNUSEDSIGNAL
    input  event_context_t                    info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              overrun_i,
    input  tau_result_t    [     MaxTaus-1:0] taus_i,
    input  logic           [NumJetsWidth-1:0] num_jets_i,
    input  logic           [NumTausWidth-1:0] num_taus_i,
    output logic                              last_o,
    output logic                              tvalid_o,
    output logic           [   WordWidth-1:0] tdata_o,
    output logic           [     BxWidth-1:0] tuser_o,
    output logic                              tlast_o
);

  // SEQUENCE
  // The record has no header, so the first word loaded is tau 0 or, for an
  // event without taus, the END word.
  logic active_q;
  logic [NumTausWidth-1:0] index_q;
  logic [NumTausWidth-1:0] position;
  logic loading;
  logic send_tau;

  assign loading  = start_i || active_q;
  assign position = start_i ? '0 : index_q;
  assign send_tau = loading && position < num_taus_i;
  assign last_o   = loading && !send_tau;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else begin
      active_q <= send_tau;
      if (loading) begin
        index_q <= position + 1'b1;
      end
    end
  end

  // WORDS
  tau_word_t tau_word;
  tau_result_t tau;
  tau_end_word_t end_word;

  assign tau = taus_i[position[TauIndexWidth-1:0]];

  always_comb begin
    tau_word               = '0;
    tau_word.kind          = KIND_CAND;
    tau_word.saturated     = tau.saturated;
    tau_word.neutral       = tau.neutral;
    tau_word.charged       = tau.charged;
    tau_word.isolation     = tau.isolation;
    tau_word.phi           = tau.phi;
    tau_word.eta           = tau.eta;
    tau_word.pt            = tau.pt;

    end_word               = '0;
    end_word.kind          = KIND_TRAILER;
    end_word.flags.overrun = overrun_i;
    end_word.flags.frame   = info_i.flags;
    end_word.bx            = info_i.bx;
    end_word.event_number  = info_i.event_number;
    end_word.cand_count    = info_i.cand_count;
    end_word.num_jets      = num_jets_i;
    end_word.num_taus      = num_taus_i;
  end

  // OUTPUT REGISTER
  logic tvalid_q;
  logic tlast_q;
  logic [WordWidth-1:0] tdata_q;
  logic [BxWidth-1:0] tuser_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
    end else begin
      tvalid_q <= loading;
      tlast_q  <= last_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loading) begin
      tdata_q <= send_tau ? WordWidth'(tau_word) : WordWidth'(end_word);
    end
    if (start_i) begin
      tuser_q <= info_i.bx;
    end
  end

  assign tvalid_o = tvalid_q;
  assign tlast_o  = tlast_q;
  assign tdata_o  = tdata_q;
  assign tuser_o  = tuser_q;

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(ValidKnown_A, tvalid_o)
  `RJEC_ASSERT_NEVER(StartWhileActive_A, start_i && active_q)
  `RJEC_ASSERT(StartOnEntry_A, start_i |-> entry_valid_i)
  `RJEC_ASSERT(TauCountInRange_A, num_taus_i <= NumTausWidth'(MaxTaus))
  `RJEC_ASSERT(EntryHeldWhileActive_A, active_q |-> entry_valid_i)
  `RJEC_ASSERT(SentTauFound_A, send_tau |-> tau.found)
  `RJEC_ASSERT(LastOnce_A, last_o |=> !last_o)
  `RJEC_ASSERT(RecordLength_A, start_i |-> ##[0:MaxTaus] last_o)
  `RJEC_COVER(EmptyRecord_C, start_i && last_o)
  `RJEC_COVER(FullRecord_C, last_o && num_taus_i == NumTausWidth'(MaxTaus))
  `RJEC_COVER(BackToBack_C, last_o ##1 start_i)

endmodule
