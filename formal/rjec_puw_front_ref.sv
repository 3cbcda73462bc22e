// Reference events and pass-beat schedule of the weighting unit's front and decision, built from the input words.
module rjec_puw_front_ref
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
#(
    localparam int unsigned RefDepth = DecisionLatency + 1,
    localparam int unsigned AlignDepth = BeatLatency,
    localparam int unsigned MatchRanges = 15
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    valid_i,
    input  logic           [          WordWidth-1:0]                data_i,
    input  logic                                                    last_i,
    input  pass_beat_t                                              pass_i,
    // front and framer state
    input  logic                                                    framer_valid_i,
    input  logic                                                    framer_last_i,
    input  logic           [          WordWidth-1:0]                framer_word_i,
    input  logic                                                    framer_open_i,
    input  logic           [      PositionWidth-1:0]                framer_age_i,
    input  logic           [         CountWidth-1:0]                framer_received_i,
    input  logic                                                    open_beat_i,
    input  logic                                                    cand_beat_i,
    input  logic                                                    close_beat_i,
    input  logic           [     UsedIndexWidth-1:0]                used_index_i,
    input  logic           [       EventIdWidth-1:0]                event_id_i,
    input  logic                                                    search_i,
    input  logic           [VertexSearchLatency-1:0]                search_delay_i,
    input  logic           [         AlignDepth-1:0][WordWidth-1:0] align_i,
    input  line_entry_t    [          LineDepth-1:0]                line_i,
    input  vertex_result_t [          LineDepth-1:0]                line_vertex_i,
    // decision state
    input  logic                                                    decision_i,
    input  logic           [          MaxPosition:1]                match_i,
    input  logic                                                    complete_i,
    input  logic                                                    vertex_valid_i,
    input  logic           [       EventIdWidth-1:0]                decide_id_i,
    input  logic                                                    event_complete_i,
    input  logic           [      PositionWidth-1:0]                position_i,
    // properties
    output logic                                                    beat_ok_o,
    output logic                                                    position_ok_o,
    output logic                                                    word_ok_o,
    output logic                                                    vertex_ok_o,
    output logic                                                    reload_ok_o,
    output logic                                                    load_ok_o,
    // lemmas
    output logic                                                    framer_ok_o,
    output logic                                                    front_ok_o,
    output logic                                                    tag_ok_o,
    output logic                                                    id_ok_o,
    output logic                                                    latest_ok_o,
    output logic                                                    prev_ok_o,
    output logic                                                    entry_ok_o,
    output logic                                                    scan_ok_o,
    output logic           [        MatchRanges-1:0]                match_ok_o,
    output logic                                                    vertex_line_ok_o,
    output logic                                                    decide_ok_o,
    output logic                                                    word_line_ok_o
);

  localparam int unsigned SinceWidth = 8;
  localparam logic [SinceWidth-1:0] SinceMax = '1;
  localparam logic [SinceWidth-1:0] Timeout = SinceWidth'(SlotCycles);
  localparam int unsigned EndEntry = RefDepth - 2;  // entry of the word at EndStage
  localparam int unsigned OutEntry = RefDepth - 1;  // entry of the pass beat

  // One input edge. kind is the beat the word must give if its event is
  // complete, member marks the edges from a header up to the word that
  // closes its event, and pending an event still open.
  typedef struct packed {
    beat_kind_e               kind;
    logic                     received;
    logic                     member;
    logic                     pending;
    logic                     complete;
    logic [PositionWidth-1:0] position;
  } entry_t;

  function automatic logic [SinceWidth-1:0] step(logic [SinceWidth-1:0] since);
    return since == SinceMax ? since : since + SinceWidth'(1'b1);
  endfunction

  // EDGE ENTRY
  // The entry of one input edge from the event state before it
  function automatic entry_t entry_of(logic open, logic [SinceWidth-1:0] since,
                                      logic [CountWidth-1:0] count, logic valid,
                                      logic [WordWidth-1:0] data, logic last);
    header_word_t  header;
    cand_word_t    cand;
    trailer_word_t trailer;
    logic          header_ok;
    logic          cand_ok;
    logic          trailer_ok;
    logic          in_event;
    logic          close_trailer;
    logic          received;
    entry_t        entry;

    header = header_word_t'(data);
    cand = cand_word_t'(data);
    trailer = trailer_word_t'(data);
    header_ok = valid && !last && header.kind == KIND_HEADER && header.reserved == '0;
    cand_ok = valid && !last && cand.kind == KIND_CAND && cand.reserved == '0
        && cand.pid <= PidLastValid;
    trailer_ok = valid && last && trailer.kind == KIND_TRAILER && trailer.reserved == '0;

    // At the timeout edge only a good trailer or header belongs to the event.
    in_event = open && !(since == Timeout && !trailer_ok && !header_ok);
    close_trailer = in_event && trailer_ok;
    received = in_event && cand_ok;

    entry = '0;
    entry.received = received;
    entry.member = header_ok || in_event;
    entry.pending = header_ok || (in_event && !close_trailer);
    entry.complete = close_trailer;
    entry.position = !header_ok && in_event ? PositionWidth'(since) : '0;
    if (header_ok) begin
      entry.kind = BEAT_HEADER;
    end else if (received && count < CountWidth'(MaxCands)) begin
      entry.kind = BEAT_CAND;
    end else if (close_trailer) begin
      entry.kind = BEAT_TRAILER;
    end else begin
      entry.kind = BEAT_NONE;
    end
    return entry;
  endfunction

  // EVENTS
  // The previous copies hold the state one and two edges back, where the
  // framer and the front stand.
  logic                    open_q;
  logic                    open_prev_q;
  logic   [SinceWidth-1:0] since_q;
  logic   [SinceWidth-1:0] since_prev_q;
  logic   [SinceWidth-1:0] since_prev2_q;
  logic   [CountWidth-1:0] count_q;
  logic   [CountWidth-1:0] count_prev_q;
  logic   [CountWidth-1:0] count_prev2_q;
  logic   [SinceWidth-1:0] since_load_q;
  entry_t                  entry_q       [RefDepth];
  logic   [ WordWidth-1:0] word_q        [RefDepth];

  logic                    valid_prev_q;
  logic                    last_prev_q;
  entry_t                  entry_d;
  logic                    header_ok;
  logic                    close_trailer;
  logic                    close_other;
  logic                    received;

  // A header closes the open event at the same edge as it opens its own.
  assign entry_d       = entry_of(open_q, since_q, count_q, valid_i, data_i, last_i);
  assign header_ok     = entry_d.kind == BEAT_HEADER;
  assign close_trailer = entry_d.kind == BEAT_TRAILER;
  assign close_other   = open_q && !close_trailer && !(entry_d.member && !header_ok);
  assign received      = entry_d.received;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_prev_q   <= 1'b0;
      since_q       <= SinceMax;
      since_prev_q  <= SinceMax;
      since_prev2_q <= SinceMax;
      count_q       <= '0;
      count_prev_q  <= '0;
      count_prev2_q <= '0;
      since_load_q  <= SinceMax;
      valid_prev_q  <= 1'b0;
      last_prev_q   <= 1'b0;
      for (int unsigned k = 0; k < RefDepth; k++) begin
        entry_q[k] <= '0;
      end
    end else begin
      if (header_ok) begin
        open_q <= 1'b1;
      end else if (!entry_d.member || close_trailer) begin
        open_q <= 1'b0;
      end
      open_prev_q   <= open_q;
      since_q       <= header_ok ? SinceWidth'(1'b1) : step(since_q);
      since_prev_q  <= since_q;
      since_prev2_q <= since_prev_q;
      if (header_ok) begin
        count_q <= '0;
      end else if (received) begin
        count_q <= count_q + CountWidth'(1'b1);
      end
      count_prev_q <= count_q;
      count_prev2_q <= count_prev_q;
      since_load_q <= decision_i ? '0 : step(since_load_q);
      valid_prev_q <= valid_i;
      last_prev_q <= last_i;

      // A close decides every edge of the open event at once.
      entry_q[0] <= entry_d;
      for (int unsigned k = 1; k < RefDepth; k++) begin
        entry_q[k] <= entry_q[k-1];
        if (entry_q[k-1].pending && close_trailer) begin
          entry_q[k].pending  <= 1'b0;
          entry_q[k].complete <= 1'b1;
        end else if (entry_q[k-1].pending && close_other) begin
          entry_q[k].pending <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    word_q[0] <= data_i;
    for (int unsigned k = 1; k < RefDepth; k++) begin
      word_q[k] <= word_q[k-1];
    end
  end

  // PROPERTIES
  // Entry k holds the word transferred k + 1 edges back, and line stage s the
  // one of entry s + 2.
  entry_t out_entry;
  entry_t end_entry;

  assign out_entry = entry_q[OutEntry];
  assign end_entry = entry_q[EndEntry];

  assign beat_ok_o = pass_i.kind == (out_entry.complete ? out_entry.kind : BEAT_NONE);
  assign position_ok_o = pass_i.kind != BEAT_CAND || pass_i.position == out_entry.position;
  assign word_ok_o = pass_i.kind == BEAT_NONE || pass_i.word == word_q[OutEntry];
  assign vertex_ok_o = !(end_entry.kind == BEAT_HEADER && end_entry.complete) || vertex_valid_i;
  assign reload_ok_o = !(pass_i.kind == BEAT_CAND && decision_i);
  assign load_ok_o = pass_i.kind != BEAT_CAND || since_load_q == SinceWidth'(pass_i.position);

  // FRAMER AND FRONT
  always_comb begin
    framer_ok_o = framer_open_i == open_prev_q;
    if (open_prev_q) begin
      framer_ok_o &= SinceWidth'(framer_age_i) == since_prev_q;
      framer_ok_o &= framer_received_i == count_prev_q;
    end
    framer_ok_o &= framer_valid_i == valid_prev_q;
    framer_ok_o &= !valid_prev_q || (framer_last_i == last_prev_q && framer_word_i == word_q[0]);
    framer_ok_o &= open_beat_i == (entry_q[1].kind == BEAT_HEADER);
    framer_ok_o &= cand_beat_i == entry_q[1].received;
    framer_ok_o &= close_beat_i == (entry_q[1].kind == BEAT_TRAILER);
  end

  always_comb begin
    logic [CountWidth-1:0] used_count;
    used_count = count_prev2_q < CountWidth'(MaxCands) ? count_prev2_q : CountWidth'(MaxCands);
    front_ok_o = CountWidth'(used_index_i) == used_count;
    front_ok_o &= event_id_i == line_i[0].tag.event_id;
    front_ok_o &= search_i == line_i[0].tag.closes;
  end

  always_comb begin
    tag_ok_o = 1'b1;
    for (int unsigned s = 0; s < LineDepth; s++) begin
      tag_ok_o &= line_i[s].tag.opens == (entry_q[s+2].kind == BEAT_HEADER);
      tag_ok_o &= line_i[s].tag.used == (entry_q[s+2].kind == BEAT_CAND);
      tag_ok_o &= line_i[s].tag.closes == (entry_q[s+2].kind == BEAT_TRAILER);
    end
  end

  // EVENT IDS
  // The distance from the front's id to the id of stage s counts the headers
  // in stages 0 to s - 1, so it never exceeds s, and ids of different events
  // in the line differ.
  always_comb begin
    id_ok_o = event_id_i == line_i[0].tag.event_id;
    latest_ok_o = 1'b1;
    for (int unsigned s = 0; s < LineDepth; s++) begin
      logic [EventIdWidth-1:0] distance;
      distance = event_id_i - line_i[s].tag.event_id;
      if (s + 1 < LineDepth) begin
        id_ok_o &= line_i[s].tag.event_id
            == line_i[s+1].tag.event_id + EventIdWidth'(line_i[s].tag.opens);
      end
      id_ok_o &= distance <= EventIdWidth'(s);
      if (line_i[s].tag.opens) begin
        latest_ok_o &= (distance == '0) == (since_prev2_q == SinceWidth'(s + 1));
      end
    end
  end

  // REFERENCE CONSISTENCY
  // The state before the last two edges and the entries they made
  always_comb begin
    prev_ok_o = 1'b1;
    if (open_q) begin
      prev_ok_o &= since_q != '0 && since_q <= Timeout;
      prev_ok_o &= entry_q[0].member && SinceWidth'(entry_q[0].position) + SinceWidth'(1'b1) == since_q;
    end
    prev_ok_o &= open_q == (entry_q[0].kind == BEAT_HEADER
        || (open_prev_q && entry_q[0].kind != BEAT_TRAILER && since_prev_q != Timeout));
    // verilog_format: off (Verible wraps inside step here)
    prev_ok_o &= since_q == (entry_q[0].kind == BEAT_HEADER ? SinceWidth'(1'b1) : step(since_prev_q));
    prev_ok_o &= since_prev_q
        == (entry_q[1].kind == BEAT_HEADER ? SinceWidth'(1'b1) : step(since_prev2_q));
    // verilog_format: on
    prev_ok_o &= count_q == (entry_q[0].kind == BEAT_HEADER ? '0
        : count_prev_q + CountWidth'(entry_q[0].received));
    prev_ok_o &= count_prev_q == (entry_q[1].kind == BEAT_HEADER ? '0
        : count_prev2_q + CountWidth'(entry_q[1].received));
    prev_ok_o &= (entry_q[0].kind == BEAT_CAND)
        == (entry_q[0].received && count_prev_q < CountWidth'(MaxCands));
    prev_ok_o &= (entry_q[1].kind == BEAT_CAND)
        == (entry_q[1].received && count_prev2_q < CountWidth'(MaxCands));
    prev_ok_o &= count_q < CountWidth'(SlotCycles) && SinceWidth'(count_q) < since_q;
    prev_ok_o &= count_prev_q < CountWidth'(SlotCycles) && SinceWidth'(count_prev_q) < since_prev_q;
    prev_ok_o &= count_prev2_q < CountWidth'(SlotCycles)
        && SinceWidth'(count_prev2_q) < since_prev2_q;
    // verilog_format: off (Verible wraps inside entry_of here)
    prev_ok_o &= entry_q[0]
        == entry_of(open_prev_q, since_prev_q, count_prev_q, valid_prev_q, word_q[0], last_prev_q);
    // verilog_format: on
    prev_ok_o &= !entry_q[0].complete || entry_q[0].kind == BEAT_TRAILER;
    if (entry_q[0].kind == BEAT_TRAILER) begin
      prev_ok_o &= since_prev_q == SinceWidth'(entry_q[0].position);
    end
    if (entry_q[1].kind == BEAT_TRAILER) begin
      prev_ok_o &= since_prev2_q == SinceWidth'(entry_q[1].position);
    end
  end

  // Every entry, and its neighbours in the same event
  always_comb begin
    entry_ok_o = 1'b1;
    for (int unsigned k = 0; k < RefDepth; k++) begin
      entry_t e;
      e = entry_q[k];
      entry_ok_o &= e.pending == (open_q && e.member
          && SinceWidth'(e.position) + SinceWidth'(k + 1) == since_q);
      entry_ok_o &= !(e.pending && e.complete);
      entry_ok_o &= e.position <= PositionWidth'(SlotCycles);
      if (!e.member) begin
        entry_ok_o &= e.kind == BEAT_NONE && !e.received && !e.pending && !e.complete
            && e.position == '0;
      end
      if (e.kind == BEAT_HEADER) begin
        entry_ok_o &= e.position == '0 && !e.received;
      end else if (e.member) begin
        entry_ok_o &= e.position != '0;
      end
      if (e.kind == BEAT_CAND) begin
        entry_ok_o &= e.received;
      end
      if (e.kind == BEAT_TRAILER) begin
        entry_ok_o &= e.complete && !e.received;
      end
      if (e.received) begin
        entry_ok_o &= e.kind inside {BEAT_CAND, BEAT_NONE};
      end
      // A complete event runs on to its trailer and ends there.
      if (k > 0 && e.member && e.complete && e.kind != BEAT_TRAILER) begin
        entry_ok_o &= entry_q[k-1].member && entry_q[k-1].position == e.position + PositionWidth'(1'b1);
      end
      if (k > 0 && e.kind == BEAT_TRAILER) begin
        entry_ok_o &= !entry_q[k-1].member || entry_q[k-1].position == '0;
      end
      if (k + 1 < RefDepth && e.member && e.position != '0) begin
        entry_ok_o &= entry_q[k+1].member && entry_q[k+1].position + PositionWidth'(1'b1) == e.position
            && entry_q[k+1].pending == e.pending && entry_q[k+1].complete == e.complete;
      end
    end
  end

  // TRAILER SCAN
  // A complete header's trailer is the entry at the distance of its
  // position, in the line or still in the framer, and there is only one.
  always_comb begin
    scan_ok_o = 1'b1;
    for (int unsigned k = 0; k <= EndEntry - 2; k++) begin
      logic in_line;
      logic in_framer;
      in_line = 1'b0;
      for (int unsigned j = 1; j <= MaxPosition && j + 2 <= k; j++) begin
        in_line |= entry_q[k-j].kind == BEAT_TRAILER && entry_q[k-j].position == PositionWidth'(j);
      end
      in_framer = entry_q[0].kind == BEAT_TRAILER && entry_q[0].position == PositionWidth'(k);
      if (k >= 1) begin
        in_framer |= entry_q[1].kind == BEAT_TRAILER && entry_q[1].position == PositionWidth'(k - 1);
      end
      if (entry_q[k].kind == BEAT_HEADER) begin
        scan_ok_o &= entry_q[k].complete == (in_line || in_framer) && !(in_line && in_framer);
      end
    end
  end

  // The line's ids give the same pairs of header and trailer. The pairs are
  // checked in ranges of header stages with about 200 pairs each, since the
  // solver's time grows much faster than the number of pairs.
  localparam int unsigned MatchBounds[MatchRanges+1] = '{
      0,
      20,
      28,
      34,
      40,
      45,
      50,
      54,
      58,
      62,
      65,
      68,
      71,
      74,
      77,
      80
  };

  always_comb begin
    for (int unsigned r = 0; r < MatchRanges; r++) begin
      match_ok_o[r] = 1'b1;
      for (int unsigned s = MatchBounds[r]; s < MatchBounds[r+1]; s++) begin
        for (int unsigned j = 1; j <= MaxPosition && j <= s; j++) begin
          if (line_i[s].tag.opens) begin
            match_ok_o[r] &= (line_i[s-j].tag.closes
                && line_i[s-j].tag.event_id == line_i[s].tag.event_id)
                == (entry_q[s+2-j].kind == BEAT_TRAILER
                && entry_q[s+2-j].position == PositionWidth'(j));
          end
        end
      end
    end
  end

  // VERTEX VALID
  always_comb begin
    vertex_line_ok_o = 1'b1;
    for (int unsigned k = 0; k < VertexSearchLatency; k++) begin
      vertex_line_ok_o &= search_delay_i[k] == line_i[k+1].tag.closes;
    end
    for (int unsigned k = VertexStage; k <= VertexLastStage; k++) begin
      vertex_line_ok_o &= line_vertex_i[k].valid == line_i[k].tag.closes;
    end
  end

  // DECISION
  always_comb begin
    decide_ok_o = vertex_valid_i == complete_i;
    for (int unsigned j = 1; j <= MaxPosition; j++) begin
      decide_ok_o &= !match_i[j] || line_i[EndStage-1-j].tag.closes;
    end
    if (line_i[EndStage-1].tag.opens) begin
      decide_ok_o &= (|match_i) == entry_q[EndEntry-1].complete;
    end
    if (line_i[EndStage].tag.opens) begin
      decide_ok_o &= complete_i == end_entry.complete;
    end
    decide_ok_o &= decide_id_i + EventIdWidth'(line_i[EndStage].tag.opens)
        == line_i[EndStage].tag.event_id;
    if (end_entry.member && end_entry.position != '0) begin
      decide_ok_o &= event_complete_i == end_entry.complete;
      decide_ok_o &= position_i == end_entry.position;
      decide_ok_o &= since_load_q + SinceWidth'(1'b1) == SinceWidth'(end_entry.position);
    end
  end

  // WORDS
  // Neither line is reset, so only the words of beats are compared.
  always_comb begin
    word_line_ok_o = 1'b1;
    for (int unsigned k = 0; k < AlignDepth; k++) begin
      word_line_ok_o &= entry_q[k].kind == BEAT_NONE || align_i[k] == word_q[k];
    end
    for (int unsigned s = 0; s < LineDepth; s++) begin
      word_line_ok_o &= entry_q[s+2].kind == BEAT_NONE || line_i[s].word == word_q[s+2];
    end
  end

endmodule
