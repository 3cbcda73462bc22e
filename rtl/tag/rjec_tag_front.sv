// Front of the jet tagger, from the input stream to jets, fates and line entries.
`include "rjec_assert.svh"

module rjec_tag_front
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic        [WordWidth-1:0] data_i,
    input  logic                        last_i,
    input  logic                        mode_i,
    input  line_addr_t                  line_addr_i,  // line address written at the coming edge
    output tag_faults_t                 faults_o,
    output jet_t                        jet_o,
    output line_entry_t                 entry_o,
    output fate_write_t                 fate_o,
    output logic                        busy_o
);

  localparam int unsigned EntryDelay = EntryOffset - FramerLatency;
  localparam int unsigned UsedWidth = $clog2(MaxCands + 1);
  localparam logic [WordIndexWidth-1:0] LastIndex = WordIndexWidth'(WordsPerJet - 1);

  // FRAMER
  logic                           open;
  close_beat_t                    close;
  framer_faults_t                 framer_faults;
  // The delay lines keep the schedule, so the cycle count is not read.
  // verilator lint_off UNUSEDSIGNAL
  (* unused *)
  logic           [TimeWidth-1:0] cycle;
  // verilator lint_on UNUSEDSIGNAL
  // Only the valid bit of a candidate beat is read. The features come from
  // the aligned word.
  // verilator lint_off UNUSEDSIGNAL
  cand_beat_t                     cand;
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
      .cycle_o (cycle)
  );

  // INPUT AND MODE ALIGNMENT
  // The word and MODE pass the same two registers as the framer's beats. The
  // first stage copies the framer's input register, so the shared framer
  // needs no extra ports for the tagger.
  // MODE in the first stage is the value just before the edge that
  // transferred the word in the first stage.
  logic                 early_valid_q;
  logic                 early_last_q;
  logic                 early_mode_q;
  logic [WordWidth-1:0] early_word_q;
  logic                 word_valid_q;
  logic                 header_mode_q;
  logic [WordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
      early_last_q  <= 1'b0;
      early_mode_q  <= 1'b0;
      word_valid_q  <= 1'b0;
      header_mode_q <= 1'b0;
    end else begin
      early_valid_q <= valid_i;
      early_last_q  <= last_i;
      early_mode_q  <= mode_i;
      word_valid_q  <= early_valid_q;
      header_mode_q <= early_mode_q;
    end
  end

  always_ff @(posedge clk_i) begin
    early_word_q <= data_i;
    word_q       <= early_word_q;
  end

  // A run-mode header in the framer's input register is decoded here with
  // the framer's own header rule, because it is not yet a beat.
  // verilator lint_off UNUSEDSIGNAL
  header_word_t early_header;
  // verilator lint_on UNUSEDSIGNAL
  logic early_run_header;

  assign early_header = header_word_t'(early_word_q);
  assign early_run_header = early_valid_q && !early_last_q && early_header.kind == KIND_HEADER
      && early_header.reserved == '0 && early_mode_q;

  // WORD DECODE
  feature_word_t                      feature_word;
  logic                               used;
  logic                               accept;
  logic                               breaks;
  logic                               completes;
  logic                               trailer_inside_jet;
  logic                               flag_set;

  // EVENT STATE
  logic                               event_open_q;
  logic                               event_open_d;
  logic                               run_mode_q;
  logic                               run_mode_d;
  line_addr_t                         header_addr_q;
  line_addr_t                         header_addr_d;
  logic          [     UsedWidth-1:0] used_q;
  logic          [     UsedWidth-1:0] used_d;
  logic          [WordIndexWidth-1:0] expected_q;
  logic          [WordIndexWidth-1:0] expected_d;
  logic                               skipping_q;
  logic                               skipping_d;
  logic                               broken_q;
  logic                               broken_d;
  logic          [  OrdinalWidth-1:0] ordinal_q;
  logic          [  OrdinalWidth-1:0] ordinal_d;

  assign feature_word = feature_word_t'(word_q);

  // Words past the 64th still come as beats and are dropped here.
  assign used = cand.valid && used_q < UsedWidth'(MaxCands);
  assign accept = used && (feature_word.index == '0
      || (!skipping_q && feature_word.index == expected_q));
  assign breaks = used && !skipping_q && feature_word.index != expected_q;
  assign completes = accept && feature_word.index == LastIndex;
  assign trailer_inside_jet = close.complete && (expected_q != '0 || skipping_q);
  assign flag_set = breaks || trailer_inside_jet;

  always_comb begin
    event_open_d  = event_open_q;
    run_mode_d    = run_mode_q;
    header_addr_d = header_addr_q;
    used_d        = used_q;
    expected_d    = expected_q;
    skipping_d    = skipping_q;
    broken_d      = broken_q || flag_set;
    ordinal_d     = ordinal_q;

    if (used) begin
      used_d = used_q + UsedWidth'(1'b1);
    end
    if (accept) begin
      expected_d = feature_word.index + WordIndexWidth'(1'b1);
      skipping_d = 1'b0;
    end else if (breaks) begin
      expected_d = '0;
      skipping_d = 1'b1;
    end
    if (completes) begin
      ordinal_d = ordinal_q + OrdinalWidth'(1'b1);
    end
    if (close.complete || close.incomplete) begin
      event_open_d = 1'b0;
    end

    // A header that closes an event opens its own at the same beat.
    if (open) begin
      event_open_d  = 1'b1;
      run_mode_d    = header_mode_q;
      header_addr_d = line_addr_i + LineAddrWidth'(EntryDelay);
      used_d        = '0;
      expected_d    = '0;
      skipping_d    = 1'b0;
      broken_d      = 1'b0;
      ordinal_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_open_q <= 1'b0;
      run_mode_q   <= 1'b0;
      used_q       <= '0;
      expected_q   <= '0;
      skipping_q   <= 1'b0;
      broken_q     <= 1'b0;
      ordinal_q    <= '0;
    end else begin
      event_open_q <= event_open_d;
      run_mode_q   <= run_mode_d;
      used_q       <= used_d;
      expected_q   <= expected_d;
      skipping_q   <= skipping_d;
      broken_q     <= broken_d;
      ordinal_q    <= ordinal_d;
    end
  end

  always_ff @(posedge clk_i) begin
    header_addr_q <= header_addr_d;
  end

  // JET BUFFERS
  // Words 0 to 2 wait in the part buffer. The word with index 3 goes with
  // them straight into the jet register, so the next jet can start filling
  // the part buffer at the following beat.
  feature_t [FeaturesPerWord-1:0] parts_q        [WordsPerJet-1];
  logic                           jet_valid_q;
  logic     [   OrdinalWidth-1:0] jet_ordinal_q;
  feature_t [    NumFeatures-1:0] jet_features_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < WordsPerJet - 1; k++) begin
      if (accept && feature_word.index == WordIndexWidth'(k)) begin
        parts_q[k] <= feature_word.features;
      end
    end
    if (completes) begin
      jet_ordinal_q <= ordinal_q;
      for (int unsigned k = 0; k < WordsPerJet - 1; k++) begin
        jet_features_q[k*FeaturesPerWord+:FeaturesPerWord] <= parts_q[k];
      end
      jet_features_q[LastIndex*FeaturesPerWord+:FeaturesPerWord] <= feature_word.features;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_valid_q <= 1'b0;
    end else begin
      jet_valid_q <= completes && run_mode_q;
    end
  end

  always_comb begin
    jet_o          = '0;
    jet_o.valid    = jet_valid_q;
    jet_o.ordinal  = jet_ordinal_q;
    jet_o.features = jet_features_q;
  end

  // FATE
  logic       fate_valid_q;
  line_addr_t fate_addr_q;
  fate_t      fate_q;
  fate_t      fate_d;

  always_comb begin
    fate_d             = '0;
    fate_d.complete    = close.complete;
    fate_d.config_mode = !run_mode_q;
    fate_d.broken_jet  = broken_q || flag_set;
    fate_d.crc         = close.event_info.flags.crc;
    fate_d.length      = close.event_info.flags.length;
    fate_d.over_length = close.event_info.flags.over_length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fate_valid_q <= 1'b0;
    end else begin
      fate_valid_q <= close.complete || close.incomplete;
    end
  end

  always_ff @(posedge clk_i) begin
    fate_addr_q <= header_addr_q;
    fate_q      <= fate_d;
  end

  always_comb begin
    fate_o       = '0;
    fate_o.valid = fate_valid_q;
    fate_o.addr  = fate_addr_q;
    fate_o.fate  = fate_q;
  end

  // LINE ENTRIES
  // Headers and complete trailers are delayed to the line's write edge.
  // Results join the line from the forest.
  entry_kind_e beat_kind;
  logic [$bits(entry_kind_e)-1:0] entry_kind;
  logic [WordWidth-1:0] entry_word;

  always_comb begin
    beat_kind = ENTRY_NONE;
    if (open) begin
      beat_kind = ENTRY_HEADER;
    end else if (close.complete) begin
      beat_kind = ENTRY_TRAILER;
    end
  end

  rjec_delay #(
      .Width($bits(entry_kind_e)),
      .Depth(EntryDelay),
      .Reset(1'b1)
  ) u_kind_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(beat_kind),
      .data_o(entry_kind)
  );

  rjec_delay #(
      .Width(WordWidth),
      .Depth(EntryDelay),
      .Reset(1'b0)
  ) u_word_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(word_q),
      .data_o(entry_word)
  );

  always_comb begin
    entry_o      = '0;
    entry_o.kind = entry_kind_e'(entry_kind);
    entry_o.word = entry_word;
  end

  // FAULTS
  // The broken-jet pulse is registered once, so it meets the framer's
  // pulses, which pass a second register inside the framer.
  logic broken_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broken_pulse_q <= 1'b0;
    end else begin
      broken_pulse_q <= flag_set && !broken_q;
    end
  end

  always_comb begin
    faults_o                 = '0;
    faults_o.stray           = framer_faults.stray;
    faults_o.missing_trailer = framer_faults.missing_trailer;
    faults_o.over_length     = framer_faults.over_length;
    faults_o.length          = framer_faults.length;
    faults_o.crc             = framer_faults.crc;
    faults_o.broken_jet      = broken_pulse_q;
  end

  // BUSY
  // A run-mode header is covered from the edge that transferred it, while it
  // is still inside the framer, so a MODE = 0 write at the next edge cannot
  // let the tables open under it.
  assign busy_o = early_run_header || (open && header_mode_q) || (event_open_q && run_mode_q)
      || jet_valid_q;

  // ASSERTIONS
  `RJEC_ASSERT(RunHeaderCovered_A, open && header_mode_q |-> busy_o && $past(busy_o))
  `RJEC_ASSERT(EarlyHeaderMatchesFramer_A, early_run_header |=> open && header_mode_q)
  `RJEC_ASSERT(BeatHasWord_A, open || cand.valid || close.complete |-> word_valid_q)
  `RJEC_ASSERT(CandIsFeatureWord_A, cand.valid |-> feature_word.kind == KIND_CAND)
  `RJEC_ASSERT(BeatInsideEvent_A, cand.valid || close.complete || close.incomplete |-> event_open_q)
  `RJEC_ASSERT(SkipStartsAtZero_A, skipping_q |-> expected_q == '0)
  `RJEC_ASSERT(UsedInRange_A, used_q <= UsedWidth'(MaxCands))
  `RJEC_ASSERT(OrdinalInRange_A,
               completes |-> 32'(used_q) >= WordsPerJet * 32'(ordinal_q) + WordsPerJet - 1)
  `RJEC_ASSERT(JetSpacing_A, jet_valid_q |-> !$past(jet_valid_q, 1) && !$past(jet_valid_q, 2)
                             && !$past(jet_valid_q, 3))
  `RJEC_ASSERT(JetOfRunEvent_A, jet_valid_q |-> $past(event_open_q && run_mode_q))
  `RJEC_ASSERT(BrokenOncePerEvent_A, broken_pulse_q |-> !$past(broken_q))
  `RJEC_ASSERT_KNOWN(BeatsKnown_A, {open, cand.valid, close.complete, close.incomplete})
  `RJEC_ASSERT_KNOWN(ModeKnown_A, mode_i)
  `RJEC_ASSERT_KNOWN(BusyKnown_A, busy_o)
  `RJEC_ASSERT_KNOWN(FaultsKnown_A, faults_o)
  `RJEC_ASSERT_KNOWN(JetValidKnown_A, jet_o.valid)
  `RJEC_ASSERT_KNOWN(JetKnown_A, jet_o.valid ? jet_o : '0)
  `RJEC_ASSERT_KNOWN(FateValidKnown_A, fate_o.valid)
  `RJEC_ASSERT_KNOWN(FateKnown_A, fate_o.valid ? fate_o : '0)
  `RJEC_ASSERT_KNOWN(EntryKindKnown_A, entry_o.kind)
  `RJEC_ASSERT_KNOWN(HeaderEntryKnown_A, entry_o.kind == ENTRY_HEADER ? entry_o.word : '0)

  `RJEC_COVER(BreakToZero_C, breaks && feature_word.index == '0)
  `RJEC_COVER(BreakToSkip_C, breaks && feature_word.index != '0)
  `RJEC_COVER(SkipEndsAtZero_C, skipping_q && accept)
  `RJEC_COVER(TrailerInsideJet_C, trailer_inside_jet && expected_q != '0)
  `RJEC_COVER(TrailerWhileSkipping_C, trailer_inside_jet && skipping_q)
  `RJEC_COVER(HeaderInsideJet_C, open && close.incomplete && expected_q != '0)
  `RJEC_COVER(WordPastUsed_C, cand.valid && !used)
  `RJEC_COVER(SixteenJets_C, completes && ordinal_q == '1)
  `RJEC_COVER(ConfigJet_C, completes && !run_mode_q)
  `RJEC_COVER(ModeFallsUnderHeader_C, early_run_header && !mode_i)

endmodule
