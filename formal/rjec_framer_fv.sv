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

  // REFERENCE EVENT
  logic                        end_out;
  logic                        jet_out;
  logic                        header_ok;
  logic                        trailer_ok;
  logic                        open_q;
  logic                        run_q;
  logic [    TimeoutWidth-1:0] age_q;
  logic [   JetCountWidth-1:0] received_q;
  logic [         BxWidth-1:0] bx_q;
  logic                        close;
  logic                        jet_in_event;
  logic                        jet_forward;
  logic [      IndexWidth-1:0] jet_index;
  logic [           Depth-1:0] close_pipe_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] in_flight;

  assign end_out = beat.valid && beat.is_end;
  assign jet_out = beat.valid && !beat.is_end;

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
      .header_ok_o   (header_ok),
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

  // EXPECTED BEATS
  // Stage k holds what was sampled k + 1 edges ago, so the last stage lines up
  // with beat_o. The close pipe is kept by the reference.
  logic [Depth-1:0]                 jet_in_event_pipe_q;
  logic [Depth-1:0]                 forward_pipe_q;
  logic [Depth-1:0][   BxWidth-1:0] bx_pipe_q;
  logic [Depth-1:0][IndexWidth-1:0] index_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_in_event_pipe_q <= '0;
      forward_pipe_q      <= '0;
      bx_pipe_q           <= '0;
      index_pipe_q        <= '0;
    end else begin
      jet_in_event_pipe_q[0] <= jet_in_event;
      forward_pipe_q[0]      <= jet_forward;
      bx_pipe_q[0]           <= bx_q;
      index_pipe_q[0]        <= jet_index;
      for (int unsigned k = 1; k < Depth; k++) begin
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

  // REFERENCE ONE EDGE LATE
  logic                     open_prev_q;
  logic                     run_prev_q;
  logic [ TimeoutWidth-1:0] age_prev_q;
  logic [JetCountWidth-1:0] received_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_prev_q     <= 1'b0;
      run_prev_q      <= 1'b0;
      age_prev_q      <= '0;
      received_prev_q <= '0;
    end else begin
      open_prev_q     <= open_q;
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
      OpenStatus_A : assert (event_open == open_q);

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
