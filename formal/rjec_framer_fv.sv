// Formal harness that holds the framer to one END beat per event, in order, at fixed latency.
module rjec_framer_fv
  import rjec_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        valid_i,
    input logic        [WordWidth-1:0] data_i,
    input logic                        last_i,
    input config_t                     cfg_i,
    input logic signed [EdgeWidth-1:0] edge_low_i,
    input logic signed [EdgeWidth-1:0] edge_high_i
);

  localparam int unsigned Depth = FramerLatency;
  localparam int unsigned OutstandingWidth = 4;
  localparam logic [TimeoutWidth-1:0] AgeMax = '1;
  localparam logic [JetCountWidth-1:0] ReceivedMax = JetCountWidth'(MaxJets);

  // UNIT UNDER PROOF
  // Only the beat and the open status are checked.
  // verilator lint_off UNUSEDSIGNAL
  beat_t          beat;
  framer_events_t events;
  logic           event_open;
  logic           run_event_open;
  logic           run_beat;
  // verilator lint_on UNUSEDSIGNAL

  rjec_framer u_framer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (valid_i),
      .data_i          (data_i),
      .last_i          (last_i),
      .cfg_i           (cfg_i),
      .edge_low_i      (edge_low_i),
      .edge_high_i     (edge_high_i),
      .beat_o          (beat),
      .events_o        (events),
      .event_open_o    (event_open),
      .run_event_open_o(run_event_open),
      .run_beat_o      (run_beat)
  );

`ifdef FORMAL
  // ENVIRONMENT
  // The first cycle must be in reset because the solver starts every register
  // from an arbitrary value. Reset is free after that.
  // verilator lint_off PROCASSINIT
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // WORD CLASSES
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

  // EXPECTED BEATS
  // Stage k holds what was sampled k + 1 edges ago, so the last stage lines up
  // with beat_o.
  logic [Depth-1:0]                 close_pipe_q;
  logic [Depth-1:0]                 jet_in_event_pipe_q;
  logic [Depth-1:0]                 forward_pipe_q;
  logic [Depth-1:0][   BxWidth-1:0] bx_pipe_q;
  logic [Depth-1:0][IndexWidth-1:0] index_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pipe_q        <= '0;
      jet_in_event_pipe_q <= '0;
      forward_pipe_q      <= '0;
      bx_pipe_q           <= '0;
      index_pipe_q        <= '0;
    end else begin
      close_pipe_q[0]        <= close;
      jet_in_event_pipe_q[0] <= jet_in_event;
      forward_pipe_q[0]      <= jet_forward;
      bx_pipe_q[0]           <= bx_q;
      index_pipe_q[0]        <= received_q[IndexWidth-1:0];
      for (int unsigned k = 1; k < Depth; k++) begin
        close_pipe_q[k]        <= close_pipe_q[k-1];
        jet_in_event_pipe_q[k] <= jet_in_event_pipe_q[k-1];
        forward_pipe_q[k]      <= forward_pipe_q[k-1];
        bx_pipe_q[k]           <= bx_pipe_q[k-1];
        index_pipe_q[k]        <= index_pipe_q[k-1];
      end
    end
  end

  // beat due at this edge
  logic                  expected_end;
  logic                  expected_in_event;
  logic                  expected_jet;
  logic [   BxWidth-1:0] expected_bx;
  logic [IndexWidth-1:0] expected_index;

  assign expected_end = close_pipe_q[Depth-1];
  assign expected_in_event = jet_in_event_pipe_q[Depth-1];
  assign expected_jet = forward_pipe_q[Depth-1];
  assign expected_bx = bx_pipe_q[Depth-1];
  assign expected_index = index_pipe_q[Depth-1];

  // EVENT BALANCE
  // Headers that opened an event minus END beats seen on beat_o.
  logic                        end_out;
  logic                        jet_out;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] outstanding_d;
  logic [OutstandingWidth-1:0] in_flight;

  assign end_out = beat.valid && beat.is_end;
  assign jet_out = beat.valid && !beat.is_end;

  assign outstanding_d = outstanding_q + OutstandingWidth'(header_ok) - OutstandingWidth'(end_out);

  always_comb begin
    in_flight = '0;
    for (int unsigned k = 0; k < Depth; k++) begin
      in_flight += OutstandingWidth'(close_pipe_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  // REFERENCE ONE EDGE LATE
  logic                     open_prev_q;
  logic                     header_prev_q;
  logic                     run_prev_q;
  logic [ TimeoutWidth-1:0] age_prev_q;
  logic [JetCountWidth-1:0] received_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_prev_q     <= 1'b0;
      header_prev_q   <= 1'b0;
      run_prev_q      <= 1'b0;
      age_prev_q      <= '0;
      received_prev_q <= '0;
    end else begin
      open_prev_q     <= open_q;
      header_prev_q   <= header_ok;
      run_prev_q      <= run_q;
      age_prev_q      <= age_q;
      received_prev_q <= received_q;
    end
  end

  // INDUCTION LEMMAS
  // The framer's own event registers run one edge behind the reference because
  // of its input register. Tying them to the delayed reference state lets the
  // induction step close without unrolling a whole timeout.
  logic [JetCountWidth-1:0] framer_received;
  logic [JetCountWidth-1:0] expected_forwarded;

  assign framer_received = u_framer.received_q > ReceivedMax ? ReceivedMax : u_framer.received_q;
  assign expected_forwarded = run_prev_q ? received_prev_q : '0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      OpenLink_L : assert (u_framer.event_open == open_prev_q);
      AgeLink_L : assert (!open_prev_q || u_framer.age_q == age_prev_q);
      RunLink_L : assert (!open_prev_q || u_framer.run_event_q == run_prev_q);
      BxLink_L : assert (!open_prev_q || u_framer.bx_q == bx_pipe_q[0]);
      ReceivedLink_L : assert (!open_prev_q || framer_received == received_prev_q);
      ForwardedLink_L : assert (!open_prev_q || u_framer.forwarded_q == expected_forwarded);
    end
  end

  // PROPERTIES
  // Every check samples at the edge, so beat_o here is the beat that the next
  // unit takes at this edge.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // end beats at fixed latency
      EndHasClose_A : assert (!end_out || expected_end);
      CloseHasEnd_A : assert (!expected_end || end_out);

      // event balance
      Balance_A : assert (outstanding_q == OutstandingWidth'(open_q) + in_flight);
      OneOpen_A : assert (outstanding_q <= in_flight + OutstandingWidth'(1'b1));
      OpenStatus_A : assert (event_open == (open_prev_q || header_prev_q));

      // end order
      EndBx_A : assert (!expected_end || beat.payload.close.bx == expected_bx);

      // jet beats
      JetInEvent_A : assert (!jet_out || expected_in_event);
      JetForwarded_A : assert (!expected_jet || jet_out);
      JetHasForward_A : assert (!jet_out || expected_jet);
      JetBx_A : assert (!expected_jet || beat.payload.jet.bx == expected_bx);
      JetIndex_A : assert (!expected_jet || beat.payload.jet.index == expected_index);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      TrailerClose_C : cover (close && trailer_ok);
      HeaderClose_C : cover (close && header_ok);
      TimeoutClose_C : cover (close && !trailer_ok && !header_ok);
      LastJet_C : cover (jet_out && beat.payload.jet.index == IndexWidth'(MaxJets - 1));
      OverLength_C : cover (jet_in_event && received_q == ReceivedMax);
    end
  end
`endif

endmodule
