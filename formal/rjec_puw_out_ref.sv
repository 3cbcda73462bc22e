// Reference words, trailer counts and vertex records of the weighting unit's output writer.
module rjec_puw_out_ref
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  out_beat_t                         out_i,
    input  logic                              cand_tvalid_i,
    input  logic      [        WordWidth-1:0] cand_tdata_i,
    input  logic      [          BxWidth-1:0] cand_tuser_i,
    input  logic                              cand_tlast_i,
    input  logic                              vtx_tvalid_i,
    input  logic      [VertexRecordWidth-1:0] vtx_tdata_i,
    input  logic      [          BxWidth-1:0] vtx_tuser_i,
    input  logic                              vtx_tlast_i,
    input  logic      [       CountWidth-1:0] associated_i,
    input  logic      [       CountWidth-1:0] dropped_i,
    input  logic      [       CountWidth-1:0] neutrals_i,
    input  logic      [          BxWidth-1:0] bx_i,
    input  logic      [ EventNumberWidth-1:0] event_number_i,
    output logic                              cand_full_o,         // 64 candidates since the header
    output logic                              word_valid_ok_o,
    output logic                              word_ok_o,
    output logic                              last_ok_o,
    output logic                              count_ok_o,
    output logic                              user_ok_o,
    output logic                              record_valid_ok_o,
    output logic                              record_counts_ok_o,
    output logic                              record_ok_o,
    output logic                              counts_link_o,
    output logic                              header_link_o,
    output logic                              tally_ok_o,
    output logic                              trailer_out_o,
    output logic      [       CountWidth-1:0] out_associated_o,
    output logic      [       CountWidth-1:0] out_dropped_o,
    output logic      [       CountWidth-1:0] out_neutrals_o
);

  localparam int unsigned Depth = WriterLatency;

  typedef struct packed {
    logic [CountWidth-1:0] kept;
    logic [CountWidth-1:0] associated;
    logic [CountWidth-1:0] dropped;
    logic [CountWidth-1:0] neutrals;
  } counts_t;

  typedef struct packed {
    logic                        valid;
    logic                        last;
    logic [WordWidth-1:0]        word;
    logic                        known;         // a header came since reset
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    counts_t                     counts;
    event_fate_t                 fate;
  } expected_t;

  // BEAT
  logic is_header;
  logic is_cand;
  logic is_trailer;
  logic kept;

  assign is_header  = out_i.kind == BEAT_HEADER;
  assign is_cand    = out_i.kind == BEAT_CAND;
  assign is_trailer = out_i.kind == BEAT_TRAILER;
  assign kept       = is_cand && out_i.keep;

  // EVENT SINCE THE HEADER
  // The previous copies hold the state one edge back, where the writer's own
  // registers stand.
  counts_t                        counts_q;
  counts_t                        counts_prev_q;
  logic    [      CountWidth-1:0] cands_q;
  logic                           known_q;
  logic                           known_prev_q;
  logic    [         BxWidth-1:0] bx_q;
  logic    [         BxWidth-1:0] bx_prev_q;
  logic    [EventNumberWidth-1:0] event_number_q;
  logic    [EventNumberWidth-1:0] event_number_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q      <= '0;
      counts_prev_q <= '0;
      cands_q       <= '0;
      known_q       <= 1'b0;
      known_prev_q  <= 1'b0;
    end else begin
      counts_prev_q <= counts_q;
      known_prev_q  <= known_q;
      if (is_header) begin
        counts_q <= '0;
        cands_q  <= '0;
        known_q  <= 1'b1;
      end else if (is_cand) begin
        cands_q <= cands_q + 1'b1;
        if (out_i.keep) begin
          counts_q.kept <= counts_q.kept + 1'b1;
        end
        if (out_i.keep && out_i.charged) begin
          counts_q.associated <= counts_q.associated + 1'b1;
        end
        if (!out_i.keep && out_i.charged) begin
          counts_q.dropped <= counts_q.dropped + 1'b1;
        end
        if (out_i.keep && !out_i.charged) begin
          counts_q.neutrals <= counts_q.neutrals + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bx_prev_q           <= bx_q;
    event_number_prev_q <= event_number_q;
    if (is_header) begin
      bx_q           <= out_i.word[55:44];
      event_number_q <= out_i.word[43:20];
    end
  end

  assign cand_full_o = cands_q == CountWidth'(MaxCands);

  // EXPECTED OUTPUT
  expected_t beat;
  expected_t [Depth-1:0] expected_q;

  always_comb begin
    beat              = '0;
    beat.valid        = is_header || kept || is_trailer;
    beat.last         = is_trailer;
    beat.word         = out_i.word;
    beat.known        = is_header || known_q;
    beat.bx           = is_header ? out_i.word[55:44] : bx_q;
    beat.event_number = event_number_q;
    beat.counts       = counts_q;
    beat.fate         = out_i.fate;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else begin
      expected_q <= {expected_q[Depth-2:0], beat};
    end
  end

  // CHECKS
  // The trailer's count and CRC are taken from the port here, the count to be
  // checked on its own and the CRC left to simulation.
  expected_t                         out;
  logic      [        WordWidth-1:0] trailer_word;
  logic      [VertexRecordWidth-1:0] record;

  assign out = expected_q[Depth-1];

  always_comb begin
    trailer_word        = '0;
    trailer_word[63:62] = 2'b11;
    trailer_word[38:32] = cand_tdata_i[38:32];
    trailer_word[31:0]  = cand_tdata_i[31:0];

    record              = '0;
    record[95:84]       = out.bx;
    record[83:60]       = out.event_number;
    record[59:50]       = out.fate.vertex.z;
    record[49:44]       = out.fate.vertex.bin;
    record[43:28]       = out.fate.vertex.window_sum;
    record[27:21]       = out.counts.associated;
    record[20:14]       = out.counts.dropped;
    record[13:7]        = out.counts.neutrals;
    record[3]           = !out.fate.vertex.found;
    record[2]           = out.fate.over_length;
    record[1]           = out.fate.length;
    record[0]           = out.fate.crc;
    if (!out.known) begin
      record[95:60] = vtx_tdata_i[95:60];
    end
  end

  assign word_valid_ok_o = cand_tvalid_i == out.valid;
  assign last_ok_o = cand_tlast_i == (out.valid && out.last);
  assign word_ok_o = !cand_tvalid_i || cand_tdata_i == (out.last ? trailer_word : out.word);
  assign count_ok_o = !(cand_tvalid_i && out.last) || cand_tdata_i[38:32] == out.counts.kept;
  assign user_ok_o = !(cand_tvalid_i && out.known) || cand_tuser_i == out.bx;

  assign record_valid_ok_o = vtx_tvalid_i == (out.valid && out.last) && vtx_tlast_i == vtx_tvalid_i;
  assign record_counts_ok_o = !vtx_tvalid_i
      || vtx_tdata_i[27:7] == {out.counts.associated, out.counts.dropped, out.counts.neutrals};
  assign record_ok_o        = !vtx_tvalid_i
      || vtx_tdata_i == record && (!out.known || vtx_tuser_i == out.bx);

  // LINKS
  assign counts_link_o = associated_i == counts_prev_q.associated
      && dropped_i == counts_prev_q.dropped && neutrals_i == counts_prev_q.neutrals;
  assign header_link_o = !known_prev_q
      || bx_i == bx_prev_q && event_number_i == event_number_prev_q;

  // The counts split the candidate beats since the header, at most 64.
  assign tally_ok_o = counts_q.kept == counts_q.associated + counts_q.neutrals
      && 9'(counts_q.associated) + 9'(counts_q.dropped) + 9'(counts_q.neutrals) <= 9'(cands_q)
      && cands_q <= CountWidth'(MaxCands);

  assign trailer_out_o = vtx_tvalid_i;
  assign out_associated_o = out.counts.associated;
  assign out_dropped_o = out.counts.dropped;
  assign out_neutrals_o = out.counts.neutrals;

endmodule
