// Event order and latency assertions of the framer, bound into it for simulation.
`include "rjec_assert.svh"

module rjec_framer_sva
  import rjec_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    valid_i,
    input logic    [WordWidth-1:0] data_i,
    input logic                    last_i,
    input config_t                 cfg_i,
    // Only the beat fields under test are read.
    // verilator lint_off UNUSEDSIGNAL
    input beat_t                   beat_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    event_open_i
);

  localparam int unsigned Depth = FramerLatency;
  localparam int unsigned OutstandingWidth = 4;

  // REFERENCE EVENT
  logic                        end_out;
  logic                        jet_out;
  logic                        open_q;
  logic [         BxWidth-1:0] bx_q;
  logic                        close;
  logic                        jet_in_event;
  logic                        jet_forward;
  logic [      IndexWidth-1:0] jet_index;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] in_flight;

  // The proof alone reads these.
  // verilator lint_off UNUSEDSIGNAL
  logic                        trailer_ok;
  logic                        run_q;
  logic [    TimeoutWidth-1:0] age_q;
  logic [   JetCountWidth-1:0] received_q;
  logic [           Depth-1:0] close_pipe_q;
  // verilator lint_on UNUSEDSIGNAL

  assign end_out = beat_i.valid && beat_i.is_end;
  assign jet_out = beat_i.valid && !beat_i.is_end;

  rjec_framer_ref #(
      .OutstandingWidth(OutstandingWidth)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_i),
      .data_i        (data_i),
      .last_i        (last_i),
      .cfg_i         (cfg_i),
      .end_beat_i    (end_out),
      .header_ok_o   (),
      .trailer_ok_o  (trailer_ok),
      .open_o        (open_q),
      .run_o         (run_q),
      .age_o         (age_q),
      .received_o    (received_q),
      .bx_o          (bx_q),
      .close_o       (close),
      .jet_in_event_o(jet_in_event),
      .jet_forward_o (jet_forward),
      .jet_index_o   (jet_index),
      .close_pipe_o  (close_pipe_q),
      .outstanding_o (outstanding_q),
      .in_flight_o   (in_flight)
  );

  // BEAT FIELDS
  logic [   BxWidth-1:0] end_bx_out;
  logic [   BxWidth-1:0] jet_bx_out;
  logic [IndexWidth-1:0] index_out;

  assign end_bx_out = beat_i.payload.close.bx;
  assign jet_bx_out = beat_i.payload.jet.bx;
  assign index_out  = beat_i.payload.jet.index;

  // END BEATS
  `RJEC_ASSERT(EndHasClose_A, end_out |-> $past(close, Depth))
  `RJEC_ASSERT(CloseHasEnd_A, close |-> ##Depth end_out)
  `RJEC_ASSERT(EndBx_A, close |-> ##Depth end_bx_out == $past(bx_q, Depth))

  // ONE EVENT OPEN
  `RJEC_ASSERT(Balance_A, outstanding_q == OutstandingWidth'(open_q) + in_flight)
  `RJEC_ASSERT(OneOpen_A, outstanding_q <= in_flight + OutstandingWidth'(1'b1))
  `RJEC_ASSERT(OpenStatus_A, event_open_i == open_q)

  // JET BEATS
  `RJEC_ASSERT(JetInEvent_A, jet_out |-> $past(jet_in_event, Depth))
  `RJEC_ASSERT(JetForwarded_A, jet_forward |-> ##Depth jet_out)
  `RJEC_ASSERT(JetHasForward_A, jet_out |-> $past(jet_forward, Depth))
  `RJEC_ASSERT(JetBx_A, jet_forward |-> ##Depth jet_bx_out == $past(bx_q, Depth))
  `RJEC_ASSERT(JetIndex_A, jet_forward |-> ##Depth index_out == $past(jet_index, Depth))

endmodule

bind rjec_framer rjec_framer_sva u_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (valid_i),
    .data_i      (data_i),
    .last_i      (last_i),
    .cfg_i       (cfg_i),
    .beat_i      (beat_o),
    .event_open_i(event_open_o)
);
