// Reference event of the framer, built from its input ports for the proof and the bound checks.
module rjec_framer_ref
  import rjec_pkg::*;
#(
    parameter int unsigned OutstandingWidth = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic    [       WordWidth-1:0] data_i,
    input  logic                           last_i,
    // Only the mode and the timeout are read.
    // verilator lint_off UNUSEDSIGNAL
    input  config_t                        cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           end_beat_i,      // END beat on beat_o
    output logic                           header_ok_o,
    output logic                           trailer_ok_o,
    output logic                           open_o,
    output logic                           run_o,
    output logic    [    TimeoutWidth-1:0] age_o,
    output logic    [   JetCountWidth-1:0] received_o,
    output logic    [         BxWidth-1:0] bx_o,
    output logic                           close_o,
    output logic                           jet_in_event_o,
    output logic                           jet_forward_o,
    output logic    [      IndexWidth-1:0] jet_index_o,
    output logic    [   FramerLatency-1:0] close_pipe_o,
    output logic    [OutstandingWidth-1:0] outstanding_o,
    output logic    [OutstandingWidth-1:0] in_flight_o
);

  localparam int unsigned Depth = FramerLatency;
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
  // Built from the framer rules on the input ports alone, one step per edge.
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

  assign timeout_hit = open_q && cfg_i.event_timeout != '0 && age_q >= cfg_i.event_timeout;
  assign close = open_q && (trailer_ok || header_ok || timeout_hit);
  assign jet_in_event = open_q && !timeout_hit && jet_ok;
  assign jet_forward = jet_in_event && run_q && received_q < ReceivedMax;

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
  // Headers that opened an event minus END beats seen on beat_o. Stage k of
  // the close pipe holds the close sampled k + 1 edges ago.
  logic [           Depth-1:0] close_pipe_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] outstanding_d;
  logic [OutstandingWidth-1:0] in_flight;

  assign outstanding_d = outstanding_q + OutstandingWidth'(header_ok)
      - OutstandingWidth'(end_beat_i);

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

  // OUTPUTS
  assign header_ok_o    = header_ok;
  assign trailer_ok_o   = trailer_ok;
  assign open_o         = open_q;
  assign run_o          = run_q;
  assign age_o          = age_q;
  assign received_o     = received_q;
  assign bx_o           = bx_q;
  assign close_o        = close;
  assign jet_in_event_o = jet_in_event;
  assign jet_forward_o  = jet_forward;
  assign jet_index_o    = received_q[IndexWidth-1:0];
  assign close_pipe_o   = close_pipe_q;
  assign outstanding_o  = outstanding_q;
  assign in_flight_o    = in_flight;

endmodule
