// Front of the menu unit, from the input stream to objects, cut bits and event closes.
`include "rjec_assert.svh"

module rjec_menu_front
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  logic         [WordWidth-1:0] data_i,
    input  logic                         last_i,
    input  logic                         mode_i,       // CONTROL.MODE
    input  logic                         run_write_i,  // MODE = 1 write at the coming edge
    input  cut_t         [  NumCuts-1:0] cuts_i,
    output path_t                        path_o,       // loaded at t + 2
    output menu_faults_t                 faults_o,     // sampled by the counters at t + 3
    output logic                         busy_o,       // run-mode work in flight
    output logic         [TimeWidth-1:0] cycle_o       // the framer's cycle count
);

  localparam int unsigned DrainCycles = FinalOffset - PathOffset;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);
  localparam logic [ObjectWordCountWidth-1:0] LastWord = ObjectWordCountWidth'(MaxCands);

  typedef logic [MultiplicityWidth-1:0] cut_count_t;

  // FRAMER
  logic           open;
  close_beat_t    close;
  // The framer's over-length rule only knows the 65th word, so the menu
  // keeps its own.
  // verilator lint_off UNUSEDSIGNAL
  framer_faults_t framer_faults;
  // verilator lint_on UNUSEDSIGNAL
  // Only the valid bit of a candidate beat is read. The object fields come
  // from the aligned word, because the framer drops the quality and type.
  // verilator lint_off UNUSEDSIGNAL
  cand_beat_t     cand;
  // verilator lint_on UNUSEDSIGNAL

  rjec_cand_framer #(
      .CheckCandidate(1'b0)
  ) u_framer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .data_i  (data_i),
      .last_i  (last_i),
      .open_o  (open),
      .cand_o  (cand),
      .close_o (close),
      .faults_o(framer_faults),
      .cycle_o (cycle_o)
  );

  // INPUT, MODE AND WRITE ALIGNMENT
  // The first stage copies the framer's input register. At the framer's beat
  // the second stage holds the word, MODE just before the word's transfer
  // edge and whether a MODE = 1 write took effect at that edge.
  logic                   early_valid_q;
  logic                   early_last_q;
  logic                   early_mode_q;
  logic                   early_run_write_q;
  logic [  WordWidth-1:0] early_word_q;
  logic                   word_valid_q;
  logic                   header_mode_q;
  logic                   run_write_q;
  logic [  WordWidth-1:0] word_q;
  logic [AbsEtaWidth-1:0] abs_eta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q     <= 1'b0;
      early_last_q      <= 1'b0;
      early_mode_q      <= 1'b0;
      early_run_write_q <= 1'b0;
      word_valid_q      <= 1'b0;
      header_mode_q     <= 1'b0;
      run_write_q       <= 1'b0;
    end else begin
      early_valid_q     <= valid_i;
      early_last_q      <= last_i;
      early_mode_q      <= mode_i;
      early_run_write_q <= run_write_i;
      word_valid_q      <= early_valid_q;
      header_mode_q     <= early_mode_q;
      run_write_q       <= early_run_write_q;
    end
  end

  // abs(eta) is formed one stage early to keep the cut compare short. The
  // negation of -1024 wraps to the same pattern, which reads 1024 as unsigned.
  // verilator lint_off UNUSEDSIGNAL
  object_word_t early_object;
  // verilator lint_on UNUSEDSIGNAL

  assign early_object = object_word_t'(early_word_q);

  always_ff @(posedge clk_i) begin
    early_word_q <= data_i;
    word_q       <= early_word_q;
    abs_eta_q    <= $unsigned(early_object.eta[EtaWidth-1] ? -early_object.eta : early_object.eta);
  end

  // A run-mode header in the framer's input register is decoded here with
  // the framer's own header rule, because it is not yet a beat.
  // verilator lint_off UNUSEDSIGNAL
  header_word_t early_header;
  // verilator lint_on UNUSEDSIGNAL
  logic         early_run_header;

  assign early_header = header_word_t'(early_word_q);
  assign early_run_header = early_valid_q && !early_last_q && early_header.kind == KIND_HEADER
      && early_header.reserved == '0 && early_mode_q;

  // OBJECT DECODE
  // The area is not used, and the sums fields are read below the type.
  // verilator lint_off UNUSEDSIGNAL
  object_word_t object_word;
  sums_word_t   sums_word;
  // verilator lint_on UNUSEDSIGNAL
  logic         is_jet;
  logic         is_tau;
  logic         is_sums;
  logic         malformed;

  assign object_word = object_word_t'(word_q);
  assign sums_word = sums_word_t'(word_q);

  assign is_jet = object_word.object_type == OBJECT_JET;
  assign is_tau = object_word.object_type == OBJECT_TAU;
  assign is_sums = object_word.object_type == OBJECT_SUMS;
  assign malformed = object_word.object_type == OBJECT_RESERVED
      || (!is_sums && object_word.reserved != '0);

  // EVENT STATE
  logic                                  event_open_q;
  logic                                  event_open_d;
  logic                                  run_mode_q;
  logic                                  run_mode_d;
  logic                                  restart_q;
  logic                                  restart_d;
  logic                                  armed_q;
  logic                                  armed_d;
  logic       [ObjectWordCountWidth-1:0] words_q;
  logic       [ObjectWordCountWidth-1:0] words_d;
  logic       [       JetCountWidth-1:0] jets_q;
  logic       [       JetCountWidth-1:0] jets_d;
  logic       [       TauCountWidth-1:0] taus_q;
  logic       [       TauCountWidth-1:0] taus_d;
  logic       [    ObjectIndexWidth-1:0] objects_q;
  logic       [    ObjectIndexWidth-1:0] objects_d;
  logic                                  sums_seen_q;
  logic                                  sums_seen_d;
  logic                                  over_length_q;
  logic                                  over_length_d;
  cut_count_t [             NumCuts-1:0] cut_counts_q;
  cut_count_t [             NumCuts-1:0] cut_counts_d;
  sums_t                                 sums_q;
  sums_t                                 sums_d;

  // WORD HANDLING
  // A word past the 64th is only counted for over-length. A malformed word
  // within the first 64 never reaches the type limits.
  logic                                  run_header;
  logic                                  restart_taken;
  logic                                  close_any;
  logic                                  past_last;
  logic                                  object_ok;
  logic                                  keep_jet;
  logic                                  keep_tau;
  logic                                  keep_sums;
  logic                                  keep_object;
  logic                                  malformed_drop;
  logic                                  over_limit;
  logic                                  over_length_set;

  assign run_header = open && header_mode_q;
  assign restart_taken = run_header && armed_q;
  assign close_any = close.complete || close.incomplete;

  assign past_last = words_q == LastWord;
  assign object_ok = cand.valid && !past_last && !malformed;
  assign keep_jet = object_ok && is_jet && jets_q < JetCountWidth'(MaxJets);
  assign keep_tau = object_ok && is_tau && taus_q < TauCountWidth'(MaxTaus);
  assign keep_sums = object_ok && is_sums && !sums_seen_q;
  assign keep_object = keep_jet || keep_tau;
  assign malformed_drop = cand.valid && !past_last && malformed;
  assign over_limit = (cand.valid && past_last) || (object_ok && !keep_jet && !keep_tau
      && !keep_sums);
  assign over_length_set = over_limit && !over_length_q;

  // CUTS
  cut_type_e               object_cut_type;
  logic      [NumCuts-1:0] cut_pass;

  assign object_cut_type = cut_type_e'(object_word.object_type[0]);

  always_comb begin
    for (int unsigned k = 0; k < NumCuts; k++) begin
      cut_pass[k] = cuts_i[k].cut_type == object_cut_type
          && object_word.pt >= cuts_i[k].pt_min
          && abs_eta_q <= cuts_i[k].eta_max
          && (object_word.quality & cuts_i[k].quality_mask) == cuts_i[k].quality_value;
    end
  end

  // NEXT EVENT STATE
  always_comb begin
    event_open_d  = event_open_q;
    run_mode_d    = run_mode_q;
    restart_d     = restart_q;
    armed_d       = armed_q;
    words_d       = words_q;
    jets_d        = jets_q;
    taus_d        = taus_q;
    objects_d     = objects_q;
    sums_seen_d   = sums_seen_q;
    over_length_d = over_length_q || over_limit;
    cut_counts_d  = cut_counts_q;
    sums_d        = sums_q;

    if (cand.valid && !past_last) begin
      words_d = words_q + ObjectWordCountWidth'(1'b1);
    end
    if (keep_jet) begin
      jets_d = jets_q + JetCountWidth'(1'b1);
    end
    if (keep_tau) begin
      taus_d = taus_q + TauCountWidth'(1'b1);
    end
    if (keep_object) begin
      objects_d = objects_q + ObjectIndexWidth'(1'b1);
      for (int unsigned k = 0; k < NumCuts; k++) begin
        cut_counts_d[k] = cut_counts_q[k] + MultiplicityWidth'(cut_pass[k]);
      end
    end
    if (keep_sums) begin
      sums_seen_d = 1'b1;
      sums_d.ht   = sums_word.ht;
      sums_d.mhtx = sums_word.mhtx;
      sums_d.mhty = sums_word.mhty;
    end
    if (close_any) begin
      event_open_d = 1'b0;
    end

    // The header that takes the mark is the first run-mode header transferred
    // after the write. A write at the header's own edge arrives here with the
    // header, so it is applied after the mark is taken and serves the next one.
    if (run_header) begin
      armed_d = 1'b0;
    end
    if (run_write_q) begin
      armed_d = 1'b1;
    end

    // A header that closes an event opens its own at the same beat.
    if (open) begin
      event_open_d  = 1'b1;
      run_mode_d    = header_mode_q;
      restart_d     = restart_taken;
      words_d       = '0;
      jets_d        = '0;
      taus_d        = '0;
      objects_d     = '0;
      sums_seen_d   = 1'b0;
      over_length_d = 1'b0;
      cut_counts_d  = '0;
      sums_d        = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_open_q  <= 1'b0;
      run_mode_q    <= 1'b0;
      restart_q     <= 1'b0;
      armed_q       <= 1'b0;
      words_q       <= '0;
      jets_q        <= '0;
      taus_q        <= '0;
      objects_q     <= '0;
      sums_seen_q   <= 1'b0;
      over_length_q <= 1'b0;
      cut_counts_q  <= '0;
    end else begin
      event_open_q  <= event_open_d;
      run_mode_q    <= run_mode_d;
      restart_q     <= restart_d;
      armed_q       <= armed_d;
      words_q       <= words_d;
      jets_q        <= jets_d;
      taus_q        <= taus_d;
      objects_q     <= objects_d;
      sums_seen_q   <= sums_seen_d;
      over_length_q <= over_length_d;
      cut_counts_q  <= cut_counts_d;
    end
  end

  always_ff @(posedge clk_i) begin
    sums_q <= sums_d;
  end

  // CLOSE
  close_info_t close_d;

  always_comb begin
    close_d                       = '0;
    close_d.run_mode              = run_mode_q;
    close_d.restart               = restart_q;
    close_d.line_addr             = close.event_info.header_time[LineAddrWidth-1:0];
    close_d.bx                    = close.event_info.bx;
    close_d.event_number          = close.event_info.event_number;
    close_d.flags.config_mode     = !run_mode_q;
    close_d.flags.crc             = close.event_info.flags.crc;
    close_d.flags.length          = close.event_info.flags.length;
    close_d.flags.over_length     = over_length_q;
    close_d.flags.missing_trailer = close.incomplete;
    for (int unsigned k = 0; k < NumCuts; k++) begin
      close_d.multiplicity[k] = cut_counts_q[k] >= cuts_i[k].multiplicity;
    end
  end

  // OBJECT
  object_t object_d;

  always_comb begin
    object_d             = '0;
    object_d.object_type = object_cut_type;
    object_d.index       = objects_q;
    object_d.pt          = object_word.pt;
    object_d.eta         = object_word.eta;
    object_d.phi         = object_word.phi;
    object_d.cuts        = cut_pass;
  end

  // PATH REGISTER
  logic        header_q;
  logic        object_valid_q;
  logic        close_valid_q;
  object_t     object_q;
  close_info_t close_q;
  sums_t       close_sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q       <= 1'b0;
      object_valid_q <= 1'b0;
      close_valid_q  <= 1'b0;
    end else begin
      header_q       <= open;
      object_valid_q <= keep_object;
      close_valid_q  <= close_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_object) begin
      object_q <= object_d;
    end
    if (close_any) begin
      close_q      <= close_d;
      close_sums_q <= sums_q;
    end
  end

  always_comb begin
    path_o              = '0;
    path_o.header       = header_q;
    path_o.object       = object_q;
    path_o.object.valid = object_valid_q;
    path_o.close        = close_q;
    path_o.close.valid  = close_valid_q;
    path_o.sums         = close_sums_q;
  end

  // FAULTS
  // The menu's own pulses are registered once, so they meet the framer's,
  // which pass a second register inside the framer.
  logic malformed_pulse_q;
  logic over_length_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      malformed_pulse_q   <= 1'b0;
      over_length_pulse_q <= 1'b0;
    end else begin
      malformed_pulse_q   <= malformed_drop;
      over_length_pulse_q <= over_length_set;
    end
  end

  always_comb begin
    faults_o                 = '0;
    faults_o.stray           = framer_faults.stray || malformed_pulse_q;
    faults_o.missing_trailer = framer_faults.missing_trailer;
    faults_o.over_length     = over_length_pulse_q;
    faults_o.length          = framer_faults.length;
    faults_o.crc             = framer_faults.crc;
  end

  // BUSY
  // A run-mode header is covered from the edge that transferred it, while it
  // is still inside the framer, so a MODE = 0 write at that edge cannot let
  // CONFIG_ACTIVE rise at the next. After the close the drain counter holds
  // busy until the event's final stage has sampled its registers.
  logic [DrainWidth-1:0] drain_q;
  logic [DrainWidth-1:0] drain_d;

  always_comb begin
    drain_d = drain_q;
    if (close_any && run_mode_q) begin
      drain_d = DrainWidth'(DrainCycles);
    end else if (drain_q != '0) begin
      drain_d = drain_q - DrainWidth'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain_d;
    end
  end

  assign busy_o = early_run_header || run_header || (event_open_q && run_mode_q) || drain_q != '0;

  // ASSERTIONS
  logic run_close;

  assign run_close = path_o.close.valid && path_o.close.run_mode;

  `RJEC_ASSERT(EarlyHeaderMatchesFramer_A, early_run_header |=> open && header_mode_q)
  `RJEC_ASSERT(RunHeaderCovered_A, run_header |-> busy_o && $past(busy_o))
  `RJEC_ASSERT(RunEventCovered_A, event_open_q && run_mode_q |-> busy_o)
  `RJEC_ASSERT(RunCloseCovered_A, run_close |-> busy_o [* DrainCycles])

  `RJEC_ASSERT(BeatHasWord_A, open || cand.valid || close.complete |-> word_valid_q)
  `RJEC_ASSERT(CandIsObjectWord_A, cand.valid |-> object_word.kind == KIND_CAND)
  `RJEC_ASSERT(BeatInsideEvent_A, cand.valid || close_any |-> event_open_q)
  `RJEC_ASSERT_NEVER(ObjectAndHeader_A, path_o.object.valid && path_o.header)
  `RJEC_ASSERT_NEVER(ObjectAndClose_A, path_o.object.valid && path_o.close.valid)
  `RJEC_ASSERT(HeaderCloseIsIncomplete_A,
               path_o.header && path_o.close.valid |-> path_o.close.flags.missing_trailer)
  `RJEC_ASSERT(ObjectIndexInRange_A,
               path_o.object.valid |-> path_o.object.index < ObjectIndexWidth'(MaxObjects))
  `RJEC_ASSERT(JetsInRange_A, jets_q <= JetCountWidth'(MaxJets))
  `RJEC_ASSERT(TausInRange_A, taus_q <= TauCountWidth'(MaxTaus))
  `RJEC_ASSERT(ObjectsAreJetsAndTaus_A, 32'(objects_q) == 32'(jets_q) + 32'(taus_q))
  `RJEC_ASSERT(WordsInRange_A, words_q <= LastWord)
  `RJEC_ASSERT(RestartOnlyInRun_A, restart_q |-> run_mode_q)
  `RJEC_ASSERT(RestartOnlyOnRunClose_A, path_o.close.valid && path_o.close.restart |-> run_close)
  `RJEC_ASSERT(ConfigFlagIsMode_A,
               path_o.close.valid |-> path_o.close.flags.config_mode == !path_o.close.run_mode)
  `RJEC_ASSERT(OverLengthOncePerEvent_A, over_length_pulse_q |-> !$past(over_length_q))
  `RJEC_ASSERT_NEVER(StrayTwice_A, framer_faults.stray && malformed_pulse_q)
  `RJEC_ASSERT(RunWriteSetsMode_A, early_run_write_q |-> mode_i)
  // A MODE = 1 write at the header's own edge leaves that header unmarked
  // and arms the next run-mode header.
  `RJEC_ASSERT(WriteAtHeaderEdge_A, run_header && run_write_q && !armed_q |=> armed_q && !restart_q)
  `RJEC_ASSERT(MarkedHeaderRearmed_A, run_header && run_write_q && armed_q |=> armed_q && restart_q)
  `RJEC_ASSERT(MarkDisarms_A, run_header && !run_write_q |=> !armed_q)
  `RJEC_ASSERT_KNOWN(BeatsKnown_A, {open, cand.valid, close.complete, close.incomplete})
  `RJEC_ASSERT_KNOWN(ModeKnown_A, {mode_i, run_write_i})
  `RJEC_ASSERT_KNOWN(BusyKnown_A, busy_o)
  `RJEC_ASSERT_KNOWN(FaultsKnown_A, faults_o)
  `RJEC_ASSERT_KNOWN(PathValidKnown_A, {path_o.header, path_o.object.valid, path_o.close.valid})
  `RJEC_ASSERT_KNOWN(ObjectKnown_A, path_o.object.valid ? path_o.object : '0)
  `RJEC_ASSERT_KNOWN(CloseKnown_A, path_o.close.valid ? {path_o.close, path_o.sums} : '0)

  `RJEC_COVER(ThirteenthJet_C, object_ok && is_jet && !keep_jet)
  `RJEC_COVER(NinthTau_C, object_ok && is_tau && !keep_tau)
  `RJEC_COVER(SecondSums_C, object_ok && is_sums && !keep_sums)
  `RJEC_COVER(MalformedObject_C, malformed_drop)
  `RJEC_COVER(WordPastLast_C, cand.valid && past_last && !over_length_q)
  `RJEC_COVER(TwentyObjects_C, keep_object && objects_q == ObjectIndexWidth'(MaxObjects - 1))
  `RJEC_COVER(HeaderClosesEvent_C, open && close.incomplete)
  `RJEC_COVER(RunWriteAtHeaderEdge_C, run_header && run_write_q && !armed_q)
  `RJEC_COVER(RunWriteAtMarkedHeader_C, run_header && run_write_q && armed_q)
  `RJEC_COVER(RunWriteBeforeRecognition_C, run_header && early_run_write_q)
  `RJEC_COVER(RestartMark_C, restart_taken)
  `RJEC_COVER(ModeFallsUnderHeader_C, early_run_header && !mode_i)
  `RJEC_COVER(RunCloseWhileDraining_C, close_any && run_mode_q && drain_q != '0)

endmodule
