// Candidate stream framer: checks each event's framing and passes its candidates and close on.
`include "rjec_assert.svh"

module rjec_cand_framer
  import rjec_cand_pkg::*;
#(
    // Without the check every bit of a kind-01 word is payload, as in the
    // tagger's feature words.
    parameter bit CheckCandidate = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic           [WordWidth-1:0] data_i,
    input  logic                           last_i,
    output logic                           open_o,
    output cand_beat_t                     cand_o,
    output close_beat_t                    close_o,
    output framer_faults_t                 faults_o,
    output logic           [TimeWidth-1:0] cycle_o
);

  typedef enum logic {
    FRAMER_IDLE,
    FRAMER_EVENT
  } framer_state_e;

  localparam int unsigned AgeWidth = $clog2(SlotCycles + 1);
  localparam logic [AgeWidth-1:0] AgeTimeout = AgeWidth'(SlotCycles);

  // CYCLE COUNTER
  logic [TimeWidth-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + TimeWidth'(1'b1);
    end
  end

  assign cycle_o = cycle_q;

  // INPUT REGISTER
  logic                 word_valid_q;
  logic                 word_last_q;
  logic [WordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else begin
      word_valid_q <= valid_i;
      word_last_q  <= last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= data_i;
  end

  // WORD DECODE
  header_word_t  header;
  // The weight and z0 of a candidate are not passed on.
  // verilator lint_off UNUSEDSIGNAL
  cand_word_t    cand;
  // verilator lint_on UNUSEDSIGNAL
  trailer_word_t trailer;
  logic          header_ok;
  logic          cand_ok;
  logic          trailer_ok;

  assign header = header_word_t'(word_q);
  assign cand = cand_word_t'(word_q);
  assign trailer = trailer_word_t'(word_q);

  assign header_ok = word_valid_q && !word_last_q && header.kind == KIND_HEADER
      && header.reserved == '0;
  assign cand_ok = word_valid_q && !word_last_q && cand.kind == KIND_CAND
      && (!CheckCandidate || (cand.reserved == '0 && cand.pid <= PidLastValid));
  assign trailer_ok = word_valid_q && word_last_q && trailer.kind == KIND_TRAILER
      && trailer.reserved == '0;

  // EVENT STATE
  framer_state_e                        state_q;
  framer_state_e                        state_d;
  logic          [        AgeWidth-1:0] age_q;
  logic          [        AgeWidth-1:0] age_d;
  logic          [      CountWidth-1:0] received_q;
  logic          [      CountWidth-1:0] received_d;
  logic                                 over_length_q;
  logic                                 over_length_d;
  logic          [         BxWidth-1:0] bx_q;
  logic          [EventNumberWidth-1:0] event_number_q;
  logic          [        RhoWidth-1:0] rho_q;
  logic          [     VertexWidth-1:0] vertices_q;
  logic          [       TimeWidth-1:0] header_time_q;
  logic          [        CrcWidth-1:0] crc;

  // CLOSE DECISIONS
  // At the timeout edge only a good trailer or header still belongs to the
  // event. Any other word there is handled as outside it.
  logic                                 event_open;
  logic                                 close_timeout;
  logic                                 in_event;
  logic                                 close_trailer;
  logic                                 close_header;
  logic                                 cand_received;
  logic                                 over_length_hit;
  logic                                 stray;
  logic                                 close_any;
  logic                                 crc_enable;

  assign event_open = state_q == FRAMER_EVENT;
  assign close_timeout = event_open && age_q == AgeTimeout && !trailer_ok && !header_ok;
  assign in_event = event_open && !close_timeout;

  assign close_trailer = in_event && trailer_ok;
  assign close_header = in_event && header_ok;
  assign cand_received = in_event && cand_ok;
  assign over_length_hit = cand_received && received_q == CountWidth'(MaxCands) && !over_length_q;

  assign stray = word_valid_q && !header_ok && !(in_event && (cand_ok || trailer_ok));
  assign close_any = close_trailer || close_header || close_timeout;

  assign crc_enable = header_ok || (in_event && word_valid_q && !trailer_ok);

  // TRAILER CHECKS
  logic length_error;
  logic crc_error;

  assign length_error = close_trailer && trailer.count != received_q;
  assign crc_error    = close_trailer && trailer.crc != ~crc;

  // NEXT EVENT STATE
  always_comb begin
    state_d       = state_q;
    age_d         = age_q;
    received_d    = received_q;
    over_length_d = over_length_q;

    if (event_open && age_q != AgeTimeout) begin
      age_d = age_q + AgeWidth'(1'b1);
    end
    // The timeout closes an event after at most 71 words, so the count never
    // reaches its saturation value.
    if (cand_received) begin
      received_d = received_q + CountWidth'(1'b1);
    end
    if (over_length_hit) begin
      over_length_d = 1'b1;
    end
    if (close_trailer || close_timeout) begin
      state_d = FRAMER_IDLE;
    end

    // The age counts for the word after the header, which is one edge older.
    if (header_ok) begin
      state_d       = FRAMER_EVENT;
      age_d         = AgeWidth'(1'b1);
      received_d    = '0;
      over_length_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FRAMER_IDLE;
      age_q         <= '0;
      received_q    <= '0;
      over_length_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      age_q         <= age_d;
      received_q    <= received_d;
      over_length_q <= over_length_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_ok) begin
      bx_q           <= header.bx;
      event_number_q <= header.event_number;
      rho_q          <= header.rho;
      vertices_q     <= header.vertices;
      header_time_q  <= cycle_q;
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

  // BEAT PAYLOADS
  cand_t          cand_d;
  event_context_t context_d;

  always_comb begin
    cand_d     = '0;
    cand_d.pid = cand.pid;
    cand_d.phi = cand.phi;
    cand_d.eta = cand.eta;
    cand_d.pt  = cand.pt;
  end

  always_comb begin
    context_d                   = '0;
    context_d.bx                = bx_q;
    context_d.event_number      = event_number_q;
    context_d.rho               = rho_q;
    context_d.vertices          = vertices_q;
    context_d.header_time       = header_time_q;
    context_d.cand_count        = received_q;
    context_d.flags.over_length = over_length_q;
    context_d.flags.length      = length_error;
    context_d.flags.crc         = crc_error;
  end

  // FAULTS
  framer_faults_t faults_d;

  always_comb begin
    faults_d                 = '0;
    faults_d.stray           = stray;
    faults_d.missing_trailer = close_header || close_timeout;
    faults_d.over_length     = over_length_hit;
    faults_d.length          = length_error;
    faults_d.crc             = crc_error;
  end

  // OUTPUT REGISTERS
  logic           open_q;
  logic           cand_valid_q;
  cand_t          cand_q;
  logic           close_complete_q;
  logic           close_incomplete_q;
  event_context_t context_q;
  framer_faults_t faults_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q             <= 1'b0;
      cand_valid_q       <= 1'b0;
      close_complete_q   <= 1'b0;
      close_incomplete_q <= 1'b0;
      faults_q           <= '0;
    end else begin
      open_q             <= header_ok;
      cand_valid_q       <= cand_received;
      close_complete_q   <= close_trailer;
      close_incomplete_q <= close_header || close_timeout;
      faults_q           <= faults_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_received) begin
      cand_q <= cand_d;
    end
    if (close_any) begin
      context_q <= context_d;
    end
  end

  // The register block takes the pulses one edge after the beats, so they
  // pass a second register.
  rjec_delay #(
      .Width($bits(framer_faults_t)),
      .Depth(1),
      .Reset(1'b1)
  ) u_fault_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(faults_q),
      .data_o(faults_o)
  );

  assign open_o = open_q;

  always_comb begin
    cand_o       = '0;
    cand_o.valid = cand_valid_q;
    cand_o.cand  = cand_q;
  end

  always_comb begin
    close_o            = '0;
    close_o.complete   = close_complete_q;
    close_o.incomplete = close_incomplete_q;
    close_o.event_info = context_q;
  end

  // ASSERTIONS
  `RJEC_ASSERT(OneClose_A, $onehot0({close_trailer, close_header, close_timeout}))
  `RJEC_ASSERT_NEVER(CandAndClose_A, cand_o.valid && (close_o.complete || close_o.incomplete))
  `RJEC_ASSERT_NEVER(CloseBothKinds_A, close_o.complete && close_o.incomplete)
  `RJEC_ASSERT_NEVER(OpenAndCand_A, open_o && cand_o.valid)
  `RJEC_ASSERT(OpenStartsEvent_A, open_o |-> event_open && age_q == AgeWidth'(1'b1))
  `RJEC_ASSERT(AgeInSlot_A, age_q <= AgeTimeout)
  `RJEC_ASSERT(CandInsideEvent_A, cand_o.valid |-> $past(event_open))
  `RJEC_ASSERT(CloseInsideEvent_A, close_o.complete || close_o.incomplete |-> $past(event_open))
  `RJEC_ASSERT(OverLengthCount_A, over_length_q |-> received_q > CountWidth'(MaxCands))
  `RJEC_ASSERT(CountInSlot_A, received_q < CountWidth'(SlotCycles))
  `RJEC_ASSERT_KNOWN(OpenKnown_A, open_o)
  `RJEC_ASSERT_KNOWN(CandValidKnown_A, cand_o.valid)
  `RJEC_ASSERT_KNOWN(CloseKnown_A, {close_o.complete, close_o.incomplete})
  `RJEC_ASSERT_KNOWN(FaultsKnown_A, faults_o)
  `RJEC_ASSERT_KNOWN(CandKnown_A, cand_o.valid ? cand_o.cand : '0)
  `RJEC_ASSERT_KNOWN(ContextKnown_A,
                     close_o.complete || close_o.incomplete ? close_o.event_info : '0)

  `RJEC_COVER(TimeoutClose_C, close_timeout)
  `RJEC_COVER(TimeoutWithHeader_C, event_open && age_q == AgeTimeout && header_ok)
  `RJEC_COVER(TimeoutWithTrailer_C, event_open && age_q == AgeTimeout && trailer_ok)
  `RJEC_COVER(TimeoutWithStray_C, close_timeout && stray)
  `RJEC_COVER(HeaderClose_C, close_header)
  `RJEC_COVER(OverLength_C, over_length_hit)

endmodule
