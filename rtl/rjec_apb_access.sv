// APB4 slave phases with one wait state, a registered response and the bus protocol checks.
`include "rjec_assert.svh"

module rjec_apb_access #(
    parameter int unsigned AddrWidth = 12,
    parameter int unsigned DataWidth = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [  AddrWidth-1:0] paddr_i,
    input  logic [  DataWidth-1:0] pwdata_i,
    input  logic [DataWidth/8-1:0] pstrb_i,
    // PPROT is ignored. Only a protocol assertion reads it.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [            2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  DataWidth-1:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    input  logic                   error_i,       // the block refuses the transfer on the bus
    input  logic [  DataWidth-1:0] read_value_i,  // the addressed register, before the access edge
    output logic                   access_o,      // first cycle of the access phase
    output logic                   write_o        // a write that takes effect at this edge
);

  // APB PHASES
  // An access is taken only after its setup phase was seen, so a transfer that
  // was under way when reset was asserted is never answered.
  logic setup_q;

  assign access_o = psel_i && penable_i && setup_q;
  assign write_o  = access_o && pwrite_i && !error_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel_i && !penable_i;
    end
  end

  // RESPONSE
  logic pready_q;
  logic pslverr_q;
  logic [DataWidth-1:0] prdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access_o;
      pslverr_q <= access_o && error_i;
      prdata_q  <= access_o && !pwrite_i && !error_i ? read_value_i : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // ASSERTIONS
  // The hold checks follow only transfers whose setup phase was sampled out of
  // reset. A transfer set up during reset is never answered, and the master
  // leaves it when it is reset itself, which the checks must not take for a
  // protocol fault.
  logic transfer_open;

`ifndef SYNTHESIS
  logic setup_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
    end else begin
      setup_seen_q <= psel_i && !(penable_i && pready_o) && (setup_seen_q || !penable_i);
    end
  end

  assign transfer_open = psel_i && !(penable_i && pready_o) && (setup_seen_q || !penable_i);
`else
  assign transfer_open = 1'b0;
`endif

  `RJEC_ASSERT_KNOWN(ApbSelKnown_A, psel_i)
  `RJEC_ASSERT_KNOWN(ApbEnableKnown_A, penable_i)
  `RJEC_ASSERT_NEVER(ApbEnableWithoutSel_A, penable_i && !psel_i)
  `RJEC_ASSERT(ApbSetupFirst_A, $rose(psel_i) |-> !penable_i)
  `RJEC_ASSERT(ApbAccessFollows_A, transfer_open |=> psel_i && penable_i)
  `RJEC_ASSERT(ApbAddressHeld_A, transfer_open |=> $stable(paddr_i) && $stable(pwrite_i))
  `RJEC_ASSERT(ApbProtHeld_A, transfer_open |=> $stable(pprot_i))
  `RJEC_ASSERT(ApbWriteHeld_A, transfer_open && pwrite_i |=> $stable(pwdata_i) && $stable(pstrb_i))
  `RJEC_ASSERT_NEVER(ReadyOutsideAccess_A, pready_o && !(psel_i && penable_i))
  `RJEC_ASSERT_NEVER(ErrorWithoutReady_A, pslverr_o && !pready_o)
  `RJEC_ASSERT_NEVER(DataWithoutRead_A, prdata_o != '0 && !pready_o)

endmodule
