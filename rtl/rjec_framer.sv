// Input framer and sanitizer: checks the framing of each event and turns it into JET and END beats.
`include "rjec_assert.svh"

module rjec_framer
  import rjec_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic           [WordWidth-1:0] data_i,
    input  logic                           last_i,
    // Only the mode, the timeout and the rho limit are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  config_t                        cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed    [EdgeWidth-1:0] edge_low_i,
    input  logic signed    [EdgeWidth-1:0] edge_high_i,
    output beat_t                          beat_o,
    output framer_events_t                 events_o,
    output logic                           event_open_o,
    output logic                           run_event_open_o,
    output logic                           run_beat_o
);

  typedef enum logic {
    FRAMER_IDLE,
    FRAMER_EVENT
  } framer_state_e;

  localparam logic [JetCountWidth-1:0] JetCountMax = '1;
  localparam logic [TimeoutWidth-1:0] AgeMax = '1;

  // INPUT REGISTER
  // The mode, timeout and rho limit are registers that change at the edge of
  // their write, so they are sampled together with the word.
  logic                    word_valid_q;
  logic [   WordWidth-1:0] word_q;
  logic                    word_last_q;
  logic                    word_run_q;
  logic [TimeoutWidth-1:0] word_timeout_q;
  logic [    RhoWidth-1:0] word_rho_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q     <= 1'b0;
      word_last_q      <= 1'b0;
      word_run_q       <= 1'b0;
      word_timeout_q   <= '0;
      word_rho_limit_q <= '0;
    end else begin
      word_valid_q     <= valid_i;
      word_last_q      <= last_i;
      word_run_q       <= cfg_i.run;
      word_timeout_q   <= cfg_i.event_timeout;
      word_rho_limit_q <= cfg_i.rho_limit;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= data_i;
  end


  // WORD DECODE
  header_word_t  header;
  jet_word_t     jet;
  trailer_word_t trailer;
  logic          header_ok;
  logic          jet_ok;
  logic          trailer_ok;

  assign header = header_word_t'(word_q);
  assign jet = jet_word_t'(word_q);
  assign trailer = trailer_word_t'(word_q);

  assign header_ok = word_valid_q && !word_last_q && header.kind == KIND_HEADER
      && header.reserved == '0;
  assign jet_ok = word_valid_q && !word_last_q && jet.kind == KIND_JET && jet.reserved == '0;
  assign trailer_ok = word_valid_q && word_last_q && trailer.kind == KIND_TRAILER
      && trailer.reserved == '0;

  // EVENT STATE
  framer_state_e                        state_q;
  framer_state_e                        state_d;
  logic                                 run_event_q;
  logic                                 run_event_d;
  logic          [    TimeoutWidth-1:0] age_q;
  logic          [    TimeoutWidth-1:0] age_d;
  logic          [   JetCountWidth-1:0] received_q;
  logic          [   JetCountWidth-1:0] received_d;
  logic          [   JetCountWidth-1:0] forwarded_q;
  logic          [   JetCountWidth-1:0] forwarded_d;
  logic                                 over_length_q;
  logic                                 over_length_d;
  logic                                 bad_rho_q;
  logic                                 bad_rho_d;
  logic                                 eta_range_q;
  logic                                 eta_range_d;
  logic          [         BxWidth-1:0] bx_q;
  logic          [EventNumberWidth-1:0] event_number_q;
  logic          [        RhoWidth-1:0] rho_q;
  logic          [     VertexWidth-1:0] vertices_q;
  logic          [        CrcWidth-1:0] crc;

  // CLOSE AND FORWARD DECISIONS
  // A word sampled at the timeout edge that is neither a good trailer nor a
  // good header is handled as outside the event.
  logic                                 event_open;
  logic                                 timeout_hit;
  logic                                 close_timeout;
  logic                                 in_event;
  logic                                 close_trailer;
  logic                                 close_header;
  logic                                 jet_received;
  logic                                 jet_forward;
  logic                                 over_length_hit;
  logic                                 stray;
  logic                                 end_beat;
  logic                                 crc_enable;

  assign event_open = state_q == FRAMER_EVENT;
  assign timeout_hit = event_open && word_timeout_q != '0 && age_q >= word_timeout_q;
  assign close_timeout = timeout_hit && !trailer_ok && !header_ok;
  assign in_event = event_open && !close_timeout;

  assign close_trailer = in_event && trailer_ok;
  assign close_header = in_event && header_ok;
  assign jet_received = in_event && jet_ok;
  assign jet_forward = jet_received && run_event_q && received_q < JetCountWidth'(MaxJets);
  assign over_length_hit = jet_received && received_q >= JetCountWidth'(MaxJets) && !over_length_q;

  assign stray = word_valid_q && !header_ok && !(in_event && (jet_ok || trailer_ok));
  assign end_beat = close_trailer || close_header || close_timeout;

  assign crc_enable = header_ok || (in_event && word_valid_q && !trailer_ok);

  // RHO CLAMP
  logic                bad_rho;
  logic [RhoWidth-1:0] rho_clamped;

  assign bad_rho     = header.rho > word_rho_limit_q;
  assign rho_clamped = bad_rho ? word_rho_limit_q : header.rho;

  // ETA CLAMP
  logic signed [EdgeWidth-1:0] eta_wide;
  logic        [ EtaWidth-1:0] edge_top;
  logic                        eta_below;
  logic                        eta_above;
  logic                        eta_clamped;
  logic signed [ EtaWidth-1:0] eta_out;

  assign eta_wide  = EdgeWidth'(jet.jet.eta);
  assign edge_top  = edge_high_i[EtaWidth-1:0] - EtaWidth'(1'b1);
  assign eta_below = eta_wide < edge_low_i;
  assign eta_above = eta_wide >= edge_high_i;

  always_comb begin
    eta_out = jet.jet.eta;
    if (eta_below) begin
      eta_out = $signed(edge_low_i[EtaWidth-1:0]);
    end else if (eta_above) begin
      eta_out = $signed(edge_top);
    end
  end

  assign eta_clamped = eta_below || eta_above;

  // TRAILER CHECKS
  logic length_error;
  logic crc_error;

  assign length_error = close_trailer && trailer.jet_count != received_q;
  assign crc_error    = close_trailer && trailer.crc != ~crc;

  // NEXT EVENT STATE
  always_comb begin
    state_d       = state_q;
    run_event_d   = run_event_q;
    age_d         = age_q;
    received_d    = received_q;
    forwarded_d   = forwarded_q;
    over_length_d = over_length_q;
    bad_rho_d     = bad_rho_q;
    eta_range_d   = eta_range_q;

    if (event_open && age_q != AgeMax) begin
      age_d = age_q + TimeoutWidth'(1'b1);
    end
    if (jet_received && received_q != JetCountMax) begin
      received_d = received_q + JetCountWidth'(1'b1);
    end
    if (jet_forward) begin
      forwarded_d = forwarded_q + JetCountWidth'(1'b1);
    end
    if (over_length_hit) begin
      over_length_d = 1'b1;
    end
    if (jet_forward && eta_clamped) begin
      eta_range_d = 1'b1;
    end
    if (close_trailer || close_timeout) begin
      state_d = FRAMER_IDLE;
    end

    // The age is that of the next word in the input register, which is
    // sampled one edge after the header.
    if (header_ok) begin
      state_d       = FRAMER_EVENT;
      run_event_d   = word_run_q;
      age_d         = TimeoutWidth'(1'b1);
      received_d    = '0;
      forwarded_d   = '0;
      over_length_d = 1'b0;
      bad_rho_d     = bad_rho;
      eta_range_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FRAMER_IDLE;
      run_event_q   <= 1'b0;
      age_q         <= '0;
      received_q    <= '0;
      forwarded_q   <= '0;
      over_length_q <= 1'b0;
      bad_rho_q     <= 1'b0;
      eta_range_q   <= 1'b0;
    end else begin
      state_q       <= state_d;
      run_event_q   <= run_event_d;
      age_q         <= age_d;
      received_q    <= received_d;
      forwarded_q   <= forwarded_d;
      over_length_q <= over_length_d;
      bad_rho_q     <= bad_rho_d;
      eta_range_q   <= eta_range_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_ok) begin
      bx_q           <= header.bx;
      event_number_q <= header.event_number;
      rho_q          <= rho_clamped;
      vertices_q     <= header.vertices;
    end
  end

  // CRC
  rjec_crc64 u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (crc_enable),
      .restart_i(header_ok),
      .data_i   (word_q),
      .crc_o    (crc)
  );

  // BEAT PAYLOAD
  jet_payload_t jet_payload;
  end_payload_t end_payload;
  payload_u     payload_d;

  always_comb begin
    jet_payload             = '0;
    jet_payload.bx          = bx_q;
    jet_payload.rho         = rho_q;
    jet_payload.index       = forwarded_q[IndexWidth-1:0];
    jet_payload.eta_clamped = eta_clamped;
    jet_payload.saturated   = jet.jet.pt == PtSaturated;
    jet_payload.jet         = jet.jet;
    jet_payload.jet.eta     = eta_out;
  end

  always_comb begin
    end_payload                       = '0;
    end_payload.bx                    = bx_q;
    end_payload.event_number          = event_number_q;
    end_payload.rho                   = rho_q;
    end_payload.vertices              = vertices_q;
    end_payload.jets_received         = received_q;
    end_payload.jets_forwarded        = forwarded_q;
    end_payload.flags.config_event    = !run_event_q;
    end_payload.flags.eta_range       = eta_range_q;
    end_payload.flags.bad_rho         = bad_rho_q;
    end_payload.flags.crc             = crc_error;
    end_payload.flags.length          = length_error;
    end_payload.flags.over_length     = over_length_q;
    end_payload.flags.missing_trailer = close_header || close_timeout;
  end

  always_comb begin
    payload_d.jet = jet_payload;
    if (end_beat) begin
      payload_d.close = end_payload;
    end
  end

  // FAULT PULSES
  framer_events_t events_d;

  always_comb begin
    events_d                 = '0;
    events_d.stray           = stray;
    events_d.missing_trailer = close_header || close_timeout;
    events_d.over_length     = over_length_hit;
    events_d.length          = length_error;
    events_d.crc             = crc_error;
    events_d.bad_rho         = header_ok && bad_rho;
    events_d.eta_range       = jet_forward && eta_clamped;
    events_d.event_closed    = end_beat;
  end

  // OUTPUT REGISTER
  logic           beat_valid_q;
  logic           beat_end_q;
  payload_u       beat_payload_q;
  framer_events_t events_q;
  logic           run_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_end_q   <= 1'b0;
      events_q     <= '0;
      run_beat_q   <= 1'b0;
    end else begin
      beat_valid_q <= jet_forward || end_beat;
      beat_end_q   <= end_beat;
      events_q     <= events_d;
      run_beat_q   <= jet_forward || (end_beat && run_event_q);
    end
  end

  always_ff @(posedge clk_i) begin
    beat_payload_q <= payload_d;
  end

  always_comb begin
    beat_o         = '0;
    beat_o.valid   = beat_valid_q;
    beat_o.is_end  = beat_end_q;
    beat_o.payload = beat_payload_q;
  end

  assign events_o         = events_q;
  assign run_beat_o       = run_beat_q;

  // OPEN STATUS
  // The word in the input register was sampled at the last edge, so a header
  // there already counts as open and a closing trailer or timeout as closed.
  // The run-mode flag stays set through the closing word, which the drain
  // count in the register block takes over one edge later.
  assign event_open_o     = (in_event && !close_trailer) || header_ok;
  assign run_event_open_o = (event_open && run_event_q) || (header_ok && word_run_q);

  // ASSERTIONS
  `RJEC_ASSERT(OneClose_A, $onehot0({close_trailer, close_header, close_timeout}))
  `RJEC_ASSERT(ForwardedLimit_A, forwarded_q <= JetCountWidth'(MaxJets))
  `RJEC_ASSERT(JetInsideEvent_A, beat_o.valid && !beat_o.is_end |-> $past(event_open))
  `RJEC_ASSERT_KNOWN(BeatValidKnown_A, beat_o.valid)
  `RJEC_ASSERT(RunBeatValid_A, run_beat_o |-> beat_o.valid)

`ifndef SYNTHESIS
  // Last index seen on beat_o in the current event, for the order check only.
  logic                  index_seen_q;
  logic [IndexWidth-1:0] index_last_q;
  logic                  jet_out;

  assign jet_out = beat_o.valid && !beat_o.is_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_seen_q <= 1'b0;
      index_last_q <= '0;
    end else if (beat_o.valid) begin
      index_seen_q <= jet_out;
      index_last_q <= beat_o.payload.jet.index;
    end
  end

  `RJEC_ASSERT(IndexIncreasing_A,
               jet_out && index_seen_q |-> beat_o.payload.jet.index > index_last_q)
  `RJEC_ASSERT(FirstIndexZero_A, jet_out && !index_seen_q |-> beat_o.payload.jet.index == '0)
`endif

endmodule
