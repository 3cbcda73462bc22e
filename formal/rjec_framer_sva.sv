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
    // Only the mode, the timeout and the beat fields under test are read.
    // verilator lint_off UNUSEDSIGNAL
    input config_t                 cfg_i,
    input beat_t                   beat_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    event_open_i
);

  localparam int unsigned Depth = FramerLatency;
  localparam int unsigned OutstandingWidth = 4;
  localparam logic [TimeoutWidth-1:0] AgeMax = '1;
  localparam logic [JetCountWidth-1:0] ReceivedMax = JetCountWidth'(MaxJets);

  // WORD CLASSES
  // Only the kind, the reserved bits and the BX id are read.
  // verilator lint_off UNUSEDSIGNAL
  header_word_t  header;
  jet_word_t     jet;
  trailer_word_t trailer;
  // verilator lint_on UNUSEDSIGNAL
  logic          header_ok;
  logic          jet_ok;
  logic          trailer_ok;

  assign header = header_word_t'(data_i);
  assign jet = jet_word_t'(data_i);
  assign trailer = trailer_word_t'(data_i);

  assign header_ok = valid_i && !last_i && header.kind == KIND_HEADER && header.reserved == '0;
  assign jet_ok = valid_i && !last_i && jet.kind == KIND_JET && jet.reserved == '0;
  assign trailer_ok = valid_i && last_i && trailer.kind == KIND_TRAILER && trailer.reserved == '0;

  // REFERENCE EVENT
  logic                     open_q;
  logic                     open_d;
  logic                     run_q;
  logic                     run_d;
  logic [ TimeoutWidth-1:0] age_q;
  logic [ TimeoutWidth-1:0] age_d;
  logic [JetCountWidth-1:0] received_q;
  logic [JetCountWidth-1:0] received_d;
  logic [      BxWidth-1:0] bx_q;
  logic [      BxWidth-1:0] bx_d;
  logic                     timeout_hit;
  logic                     close;
  logic                     jet_in_event;
  logic                     jet_forward;
  logic [   IndexWidth-1:0] jet_index;

  assign timeout_hit = open_q && cfg_i.event_timeout != '0 && age_q >= cfg_i.event_timeout;
  assign close = open_q && (trailer_ok || header_ok || timeout_hit);
  assign jet_in_event = open_q && !timeout_hit && jet_ok;
  assign jet_forward = jet_in_event && run_q && received_q < ReceivedMax;
  assign jet_index = received_q[IndexWidth-1:0];

  always_comb begin
    open_d     = open_q && !close;
    run_d      = run_q;
    age_d      = age_q;
    received_d = received_q;
    bx_d       = bx_q;

    if (open_q && age_q != AgeMax) begin
      age_d = age_q + TimeoutWidth'(1'b1);
    end
    if (jet_in_event && received_q != ReceivedMax) begin
      received_d = received_q + JetCountWidth'(1'b1);
    end

    if (header_ok) begin
      open_d     = 1'b1;
      run_d      = cfg_i.run;
      age_d      = TimeoutWidth'(1'b1);
      received_d = '0;
      bx_d       = header.bx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      run_q      <= 1'b0;
      age_q      <= '0;
      received_q <= '0;
      bx_q       <= '0;
    end else begin
      open_q     <= open_d;
      run_q      <= run_d;
      age_q      <= age_d;
      received_q <= received_d;
      bx_q       <= bx_d;
    end
  end

  // EVENT BALANCE
  logic                        end_out;
  logic                        jet_out;
  logic [         BxWidth-1:0] end_bx_out;
  logic [         BxWidth-1:0] jet_bx_out;
  logic [      IndexWidth-1:0] index_out;
  logic [           Depth-1:0] close_pipe_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] outstanding_d;
  logic [OutstandingWidth-1:0] in_flight;

  assign end_out = beat_i.valid && beat_i.is_end;
  assign jet_out = beat_i.valid && !beat_i.is_end;
  assign end_bx_out = beat_i.payload.close.bx;
  assign jet_bx_out = beat_i.payload.jet.bx;
  assign index_out = beat_i.payload.jet.index;

  assign outstanding_d = outstanding_q + OutstandingWidth'(header_ok) - OutstandingWidth'(end_out);

  always_comb begin
    in_flight = '0;
    for (int unsigned k = 0; k < Depth; k++) begin
      in_flight += OutstandingWidth'(close_pipe_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pipe_q  <= '0;
      outstanding_q <= '0;
    end else begin
      close_pipe_q  <= {close_pipe_q[Depth-2:0], close};
      outstanding_q <= outstanding_d;
    end
  end

  // END BEATS
  `RJEC_ASSERT(EndHasClose_A, end_out |-> $past(close, Depth))
  `RJEC_ASSERT(CloseHasEnd_A, close |-> ##Depth end_out)
  `RJEC_ASSERT(EndBx_A, close |-> ##Depth end_bx_out == $past(bx_q, Depth))

  // ONE EVENT OPEN
  `RJEC_ASSERT(Balance_A, outstanding_q == OutstandingWidth'(open_q) + in_flight)
  `RJEC_ASSERT(OneOpen_A, outstanding_q <= in_flight + OutstandingWidth'(1'b1))
  `RJEC_ASSERT(OpenStatus_A, event_open_i == ($past(open_q) || $past(header_ok)))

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
