// Reference events, jets, broken-jet flags and busy window of the tagger's front, built from the input words.
module rjec_tag_front_ref
  import rjec_cand_pkg::*;
  import rjec_tag_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                valid_i,
    input  logic        [   WordWidth-1:0]                      data_i,
    input  logic                                                last_i,
    input  logic                                                mode_i,
    input  line_addr_t                                          line_addr_i,
    input  jet_t                                                jet_i,
    input  logic                                                broken_pulse_i,
    input  fate_write_t                                         fate_i,
    input  logic                                                busy_i,
    input  logic                                                framer_open_i,
    input  logic        [             6:0]                      framer_age_i,
    input  logic                                                front_open_i,
    input  logic                                                front_run_mode_i,
    input  logic        [             6:0]                      front_used_i,
    input  logic        [             1:0]                      front_expected_i,
    input  logic        [OrdinalWidth-1:0]                      front_ordinal_i,
    input  logic                                                front_skipping_i,
    input  logic                                                front_broken_i,
    input  line_addr_t                                          front_header_addr_i,
    input  feature_t    [ WordsPerJet-2:0][FeaturesPerWord-1:0] front_parts_i,
    output logic                                                line_step_ok_o,
    output logic                                                jet_ok_o,
    output logic                                                jet_features_ok_o,
    output logic                                                broken_count_ok_o,
    output logic                                                fate_ok_o,
    output logic                                                busy_ok_o,
    output logic                                                framer_link_o,
    output logic                                                front_link_o,
    output logic                                                parts_link_o,
    output logic                                                jet_out_o,            // for covers
    output logic                                                break_to_zero_o,
    output logic                                                trailer_break_o,
    output logic                                                timeout_o,
    output logic                                                run_open_o
);

  localparam int unsigned Delay = JetIssueLatency;
  localparam logic [6:0] AgeTimeout = 7'(SlotCycles);

  typedef struct packed {
    logic                       jet;
    logic [OrdinalWidth-1:0]    ordinal;
    feature_t [NumFeatures-1:0] features;
    logic                       broken_pulse;
    logic                       close;
    line_addr_t                 addr;
    fate_t                      fate;          // complete, config_mode and broken_jet only
  } expected_t;

  typedef struct packed {
    logic                    open;
    logic                    run_mode;
    logic [6:0]              age;
    logic [6:0]              used;
    logic [1:0]              expected;
    logic                    skipping;
    logic                    broken;
    logic [OrdinalWidth-1:0] ordinal;
    line_addr_t              addr;
  } event_t;

  // WORD DECODE
  logic                           header_ok;
  logic                           feature_ok;
  logic                           trailer_ok;
  logic     [                1:0] index;
  feature_t [FeaturesPerWord-1:0] features;

  assign header_ok = valid_i && !last_i && data_i[63:62] == 2'b10 && data_i[61:56] == '0;
  assign feature_ok = valid_i && !last_i && data_i[63:62] == 2'b01;
  assign trailer_ok = valid_i && last_i && data_i[63:62] == 2'b11 && data_i[61:39] == '0;
  assign index = data_i[61:60];
  assign features = data_i[59:0];

  // FRAMING AND JETS
  event_t                                           event_q;
  event_t                                           event_d;
  event_t    [            1:0]                      past_q;  // one and two edges back
  feature_t  [WordsPerJet-2:0][FeaturesPerWord-1:0] parts_q;
  feature_t  [WordsPerJet-2:0][FeaturesPerWord-1:0] parts_d;
  feature_t  [WordsPerJet-2:0][FeaturesPerWord-1:0] parts_past_q                      [2];
  logic                                             timeout;
  logic                                             in_event;
  logic                                             used;
  logic                                             joins;
  logic                                             breaks;
  logic                                             completes;
  logic                                             trailer_close;
  logic                                             trailer_break;
  logic                                             flag_set;
  expected_t                                        now;

  assign timeout = event_q.open && event_q.age == AgeTimeout && !trailer_ok && !header_ok;
  assign in_event = event_q.open && !timeout;
  assign used = in_event && feature_ok && event_q.used < 7'(MaxCands);
  assign joins = used && (index == '0 || !event_q.skipping && index == event_q.expected);
  assign breaks = used && !event_q.skipping && index != event_q.expected;
  assign completes = joins && index == 2'd3;
  assign trailer_close = in_event && trailer_ok;
  assign trailer_break = trailer_close && (event_q.expected != '0 || event_q.skipping);
  assign flag_set = breaks || trailer_break;

  always_comb begin
    event_d = event_q;
    parts_d = parts_q;

    if (event_q.open && event_q.age != AgeTimeout) begin
      event_d.age = event_q.age + 1'b1;
    end
    if (used) begin
      event_d.used = event_q.used + 1'b1;
    end
    if (joins) begin
      event_d.expected = index + 1'b1;
      event_d.skipping = 1'b0;
      if (index != 2'd3) begin
        parts_d[index] = features;
      end
    end else if (breaks) begin
      event_d.expected = '0;
      event_d.skipping = 1'b1;
    end
    if (completes) begin
      event_d.ordinal = event_q.ordinal + 1'b1;
    end
    if (flag_set) begin
      event_d.broken = 1'b1;
    end
    if (trailer_close || timeout) begin
      event_d.open = 1'b0;
    end

    if (header_ok) begin
      event_d          = '0;
      event_d.open     = 1'b1;
      event_d.run_mode = mode_i;
      event_d.age      = 7'd1;
      event_d.addr     = line_addr_i + line_addr_t'(EntryOffset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      past_q  <= '0;
    end else begin
      event_q <= event_d;
      past_q  <= {past_q[0], event_q};
    end
  end

  always_ff @(posedge clk_i) begin
    parts_q         <= parts_d;
    parts_past_q[0] <= parts_q;
    parts_past_q[1] <= parts_past_q[0];
  end

  // EXPECTED OUTPUTS
  // Jets, broken-jet pulses and fates of a word sampled at edge t are all
  // seen at the front's ports just before edge t + 3.
  expected_t [Delay-1:0] expected_q;
  expected_t             out;

  always_comb begin
    now                  = '0;
    now.jet              = completes && event_q.run_mode;
    now.ordinal          = event_q.ordinal;
    now.features         = {features, parts_q[2], parts_q[1], parts_q[0]};
    now.broken_pulse     = flag_set && !event_q.broken;
    now.close            = trailer_close || timeout || event_q.open && header_ok;
    now.addr             = event_q.addr;
    now.fate.complete    = trailer_close;
    now.fate.config_mode = !event_q.run_mode;
    now.fate.broken_jet  = event_q.broken || flag_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else begin
      expected_q <= {expected_q[Delay-2:0], now};
    end
  end

  assign out = expected_q[Delay-1];

  // The line address steps once per edge out of reset, as the release line
  // drives it.
  line_addr_t line_addr_q;
  logic       line_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_known_q <= 1'b0;
    end else begin
      line_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    line_addr_q <= line_addr_i;
  end

  assign line_step_ok_o = !line_known_q || line_addr_i == line_addr_q + 1'b1;

  // CHECKS
  assign jet_ok_o = jet_i.valid == out.jet && (!out.jet || jet_i.ordinal == out.ordinal);
  assign jet_features_ok_o = !out.jet || jet_i.features == out.features;
  assign broken_count_ok_o = broken_pulse_i == out.broken_pulse;
  assign fate_ok_o = fate_i.valid == out.close && (!out.close || fate_i.addr == out.addr
      && fate_i.fate.complete == out.fate.complete
      && fate_i.fate.config_mode == out.fate.config_mode
      && fate_i.fate.broken_jet == out.fate.broken_jet);

  // A run-mode event keeps busy high from the edge after its header to its
  // close, both included.
  assign busy_ok_o = !(event_q.open && event_q.run_mode) || busy_i;

  // LINKS
  // The framer registers the word first, and the front takes the framer's
  // beats one edge later.
  assign framer_link_o = framer_open_i == past_q[0].open
      && (!past_q[0].open || framer_age_i == past_q[0].age);

  assign front_link_o = front_open_i == past_q[1].open && (!past_q[1].open
      || front_run_mode_i == past_q[1].run_mode && front_used_i == past_q[1].used
      && front_expected_i == past_q[1].expected && front_skipping_i == past_q[1].skipping
      && front_broken_i == past_q[1].broken && front_ordinal_i == past_q[1].ordinal
      && front_header_addr_i == past_q[1].addr);

  always_comb begin
    parts_link_o = 1'b1;
    for (int unsigned k = 0; k < WordsPerJet - 1; k++) begin
      if (past_q[1].open && !past_q[1].skipping && 32'(past_q[1].expected) > k
          && front_parts_i[k] != parts_past_q[1][k]) begin
        parts_link_o = 1'b0;
      end
    end
  end

  // COVER HELPERS
  assign jet_out_o = out.jet;
  assign break_to_zero_o = breaks && index == '0;
  assign trailer_break_o = trailer_break;
  assign timeout_o = timeout;
  assign run_open_o = event_q.open && event_q.run_mode;

endmodule
