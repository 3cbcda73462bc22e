// Shared widths, schedule figures, unit interfaces and register map of the pile-up weighting unit.
package rjec_puw_pkg;

  import rjec_cand_pkg::*;

  // SCHEDULE
  // All figures are in edges of clk_i, counted from the edge t at which a word
  // is transferred on the input. A register "at edge e" is the one updated at e.
  localparam int unsigned OutputLatency = 112;  // output word sampled by the sink at t + L
  localparam int unsigned DecisionLatency = 84;  // lanes and register copy loaded at t_h + D
  localparam int unsigned BeatLatency = 2;  // front beats and line stage 0 of the word at t + 2
  localparam int unsigned VertexSearchLatency = 8;  // search at the close beat, vertex at + 8
  localparam int unsigned PassLatency = 24;  // pass beat at t + D, pass output at + 24
  localparam int unsigned WriterLatency = OutputLatency - 1 - DecisionLatency - PassLatency;

  // DELAY LINE
  // The entry of the word transferred at edge t enters stage 0 at t + BeatLatency
  // and moves one stage per edge, so the pass beat of the word is registered
  // from EndStage at t + D. A trailer sits at VertexStage when its vertex
  // arrives. The decision takes the vertex one edge before d, with the header
  // one stage short of EndStage, so no stage past VertexLastStage holds it.
  localparam int unsigned LineDepth = DecisionLatency - BeatLatency;
  localparam int unsigned EndStage = LineDepth - 1;
  localparam int unsigned VertexStage = VertexSearchLatency;
  localparam int unsigned VertexLastStage = EndStage - 2;

  // EVENT POSITIONS
  // A complete event holds positions 0 (header) to at most 72 (trailer), and
  // its used candidates positions 1 to 71, one lane each.
  localparam int unsigned MaxPosition = SlotCycles;
  localparam int unsigned NumLanes = SlotCycles - 1;
  localparam int unsigned PositionWidth = $clog2(MaxPosition + 1);
  localparam int unsigned EventIdWidth = 7;  // ids of the events inside one window of 73 edges differ
  localparam int unsigned UsedIndexWidth = 7;

  // VERTEX
  localparam int unsigned NumBins = 64;
  localparam int unsigned BinWidth = $clog2(NumBins);
  localparam int unsigned BinShift = 4;  // 16 z0 units per bin
  localparam int unsigned HistWidth = 16;
  localparam logic [PtWidth-1:0] PtCap = 16'd1023;
  localparam logic signed [Z0Width-1:0] BinCentreOffset = -10'sd504;
  localparam int unsigned WindowWidth = 10;

  // WEIGHTING WIDTHS
  localparam int unsigned RadiusWidth = 16;
  localparam int unsigned RegionEdgeWidth = 11;
  localparam int unsigned GWidth = 8;
  localparam int unsigned GEntries = 137;
  localparam int unsigned GIndexWidth = $clog2(GEntries);
  localparam int unsigned TermWidth = PtWidth + GWidth;
  localparam int unsigned SumWidth = 31;
  localparam int unsigned AlphaWidth = 11;  // UQ5.6
  localparam int unsigned MantissaBits = 6;
  localparam int unsigned SlopeWidth = 16;  // A is Q7.8, B is Q3.12
  localparam int unsigned XWidth = 9;  // 1/32 units, -256 to 255
  localparam int unsigned SigmoidEntries = 512;
  localparam int unsigned WeightValueWidth = 8;  // 0 to 128
  localparam logic [WeightValueWidth-1:0] WeightOne = 8'd128;

  // OUTPUT WORDS
  localparam int unsigned VertexRecordWidth = 96;

  typedef struct packed {
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic signed [Z0Width-1:0]   z;
    logic [BinWidth-1:0]         bin;
    logic [HistWidth-1:0]        window_sum;
    logic [CountWidth-1:0]       associated;
    logic [CountWidth-1:0]       dropped;
    logic [CountWidth-1:0]       neutrals;
    logic [2:0]                  reserved;
    logic                        no_vertex;
    logic                        over_length;
    logic                        length;
    logic                        crc;
  } vertex_record_t;

  // VERTEX SEARCH
  // One used charged candidate of the open event, with its beat timing
  typedef struct packed {
    logic                      valid;
    logic signed [Z0Width-1:0] z0;
    logic [PtWidth-1:0]        pt;
  } hist_beat_t;

  typedef struct packed {
    logic                      found;
    logic [BinWidth-1:0]       bin;
    logic signed [Z0Width-1:0] z;
    logic [HistWidth-1:0]      window_sum;
  } vertex_t;

  typedef struct packed {
    logic    valid;
    vertex_t vertex;
  } vertex_result_t;

  // DELAY LINE TAGS
  // Each edge enters the delay line, with or without a word.
  typedef struct packed {
    logic                    valid;        // a word was transferred at this edge
    logic                    opens;        // well-formed header that opened an event
    logic                    used;         // used candidate of the open event
    logic                    closes;       // well-formed trailer that closed the event as complete
    logic                    over_length;  // flags of the closed event, on a closing trailer
    logic                    length;
    logic                    crc;
    logic [EventIdWidth-1:0] event_id;     // event open when the word arrived
  } word_tag_t;

  // One stage of the delay line
  typedef struct packed {
    word_tag_t            tag;
    logic [WordWidth-1:0] word;
  } line_entry_t;

  // EVENT FATE
  // Decided at an event's decision edge and carried with its trailer
  typedef struct packed {
    vertex_t vertex;
    logic    over_length;
    logic    length;
    logic    crc;
  } event_fate_t;

  // LANES
  // Lane j - 1 holds position j of the event, for j = 1 to NumLanes.
  typedef struct packed {
    logic                       used;        // used candidate of the event in this position
    logic                       associated;  // associated charged candidate
    logic signed [EtaWidth-1:0] eta;
    logic [PhiWidth-1:0]        phi;
    logic [PtWidth-1:0]         pt;
  } lane_t;

  // PASS BEATS
  typedef enum logic [1:0] {
    BEAT_NONE    = 2'd0,
    BEAT_HEADER  = 2'd1,
    BEAT_CAND    = 2'd2,
    BEAT_TRAILER = 2'd3
  } beat_kind_e;

  // One edge of a complete event, or none. position is the lane of a
  // candidate, associated marks an associated charged candidate, and fate is
  // valid on a trailer.
  typedef struct packed {
    beat_kind_e               kind;
    logic [PositionWidth-1:0] position;
    logic                     associated;
    event_fate_t              fate;
    logic [WordWidth-1:0]     word;
  } pass_beat_t;

  // Pass output: a candidate beat is kept or dropped, and a kept one carries
  // its rewritten word.
  typedef struct packed {
    beat_kind_e           kind;
    logic                 keep;
    logic                 charged;
    event_fate_t          fate;
    logic [WordWidth-1:0] word;
  } out_beat_t;

  // REGISTER COPY
  typedef struct packed {
    logic [AlphaWidth-1:0]        a0;
    logic signed [SlopeWidth-1:0] a;
    logic [PtWidth-1:0]           p0;
    logic signed [SlopeWidth-1:0] b;
    logic [PtWidth-1:0]           cut;
  } region_config_t;

  typedef struct packed {
    logic [WindowWidth-1:0]     vertex_window;
    logic [RadiusWidth-1:0]     rmin2;
    logic [RadiusWidth-1:0]     r02;
    logic [RegionEdgeWidth-1:0] region_edge;
    region_config_t             central;
    region_config_t             forward;
  } weight_config_t;

  // REGISTER MAP
  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned NumCounters = 5;

  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [AddrWidth-1:0] AddrLatency = 12'h008;
  localparam logic [AddrWidth-1:0] AddrCounterClear = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrVertexWindow = 12'h010;
  localparam logic [AddrWidth-1:0] AddrRmin2 = 12'h014;
  localparam logic [AddrWidth-1:0] AddrR02 = 12'h018;
  localparam logic [AddrWidth-1:0] AddrRegionEdge = 12'h01C;
  localparam logic [AddrWidth-1:0] AddrCentralBase = 12'h020;
  localparam logic [AddrWidth-1:0] AddrForwardBase = 12'h040;
  localparam logic [AddrWidth-1:0] AddrCounterBase = 12'h080;

  // Offsets of A0, A, P0, B and CUT from a region's base
  localparam logic [AddrWidth-1:0] OffsetA0 = 12'h000;
  localparam logic [AddrWidth-1:0] OffsetA = 12'h004;
  localparam logic [AddrWidth-1:0] OffsetP0 = 12'h008;
  localparam logic [AddrWidth-1:0] OffsetB = 12'h00C;
  localparam logic [AddrWidth-1:0] OffsetCut = 12'h010;

  localparam logic [DataWidth-1:0] IdValue = 32'h5055_5720;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [DataWidth-1:0] LatencyValue = {
    16'h0000, 8'(DecisionLatency), 8'(OutputLatency)
  };

  localparam weight_config_t WeightConfigReset = '{
      vertex_window: 10'd20,
      rmin2: 16'd7,
      r02: 16'd5898,
      region_edge: 11'd614,
      central: '{a0: 11'd640, a: 16'sd512, p0: 16'd8, b: 16'sd256, cut: 16'd4},
      forward: '{a0: 11'd768, a: 16'sd384, p0: 16'd8, b: 16'sd256, cut: 16'd8}
  };

  typedef enum logic [2:0] {
    COUNT_STRAY           = 3'd0,
    COUNT_MISSING_TRAILER = 3'd1,
    COUNT_OVER_LENGTH     = 3'd2,
    COUNT_LENGTH          = 3'd3,
    COUNT_CRC             = 3'd4
  } counter_e;

endpackage
