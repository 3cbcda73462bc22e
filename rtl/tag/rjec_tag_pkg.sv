// Shared widths, schedule figures, unit interfaces and register map of the jet tagger.
package rjec_tag_pkg;

  import rjec_cand_pkg::*;

  // SCHEDULE
  // All figures are in edges of clk_i, counted from the edge t at which a word
  // is transferred on the input. A value "read at edge e" is sampled by the
  // next stage at e.
  localparam int unsigned OutputLatency = 104;  // output word sampled by the sink at t + L
  localparam int unsigned EntryOffset = 24;  // release-line entry written at t + E
  localparam int unsigned ReleaseDelay = 76;  // entry read back P edges after its write
  localparam int unsigned WriterLatency = OutputLatency - EntryOffset - ReleaseDelay;
  localparam int unsigned JetIssueLatency = FramerLatency + 1;  // forest samples the jet at t4 + 3
  // A jet sampled by the forest at edge s is read from its result port at s + ForestLatency.
  localparam int unsigned ForestLatency = EntryOffset - JetIssueLatency;

  // RELEASE LINE
  localparam int unsigned LineDepth = 128;
  localparam int unsigned LineAddrWidth = $clog2(LineDepth);

  // JETS AND FEATURES
  localparam int unsigned WordsPerJet = 4;
  localparam int unsigned FeaturesPerWord = 4;
  localparam int unsigned NumFeatures = WordsPerJet * FeaturesPerWord;
  localparam int unsigned FeatureWidth = 15;
  localparam int unsigned FeatureIndexWidth = $clog2(NumFeatures);
  localparam int unsigned WordIndexWidth = $clog2(WordsPerJet);
  localparam int unsigned MaxJets = MaxCands / WordsPerJet;
  localparam int unsigned OrdinalWidth = $clog2(MaxJets);

  // FOREST
  localparam int unsigned NumTrees = 64;
  localparam int unsigned NumLanes = 16;
  localparam int unsigned NumSlots = NumTrees / NumLanes;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned TreeDepth = 4;
  localparam int unsigned NodesPerTree = (1 << TreeDepth) - 1;
  localparam int unsigned LeavesPerTree = 1 << TreeDepth;
  localparam int unsigned TreeWidth = $clog2(NumTrees);
  localparam int unsigned EntryWidth = $clog2(LeavesPerTree);
  localparam int unsigned ThresholdWidth = FeatureWidth;
  localparam int unsigned LeafWidth = 12;
  localparam int unsigned BiasWidth = 18;
  localparam int unsigned ScoreWidth = 20;
  localparam int unsigned NumWorkingPoints = 3;

  localparam int LeafSumMin = -(int'(NumTrees) * (1 << (LeafWidth - 1)));
  localparam int LeafSumMax = int'(NumTrees) * ((1 << (LeafWidth - 1)) - 1);

  typedef logic signed [FeatureWidth-1:0] feature_t;

  typedef struct packed {
    logic [FeatureIndexWidth-1:0] feature;
    logic signed [ThresholdWidth-1:0] threshold;
  } node_t;

  // Node and leaf tables share one data field. A leaf uses the low LeafWidth bits.
  localparam int unsigned TableDataWidth = $bits(node_t);

  // JET INTO THE FOREST
  typedef struct packed {
    logic                       valid;
    logic [OrdinalWidth-1:0]    ordinal;
    feature_t [NumFeatures-1:0] features;  // feature 4i + k of word i
  } jet_t;

  // RESULT OUT OF THE FOREST
  typedef logic [NumWorkingPoints-1:0] wp_bits_t;

  typedef struct packed {
    logic                         valid;
    logic [OrdinalWidth-1:0]      ordinal;
    wp_bits_t                     passes;
    logic signed [ScoreWidth-1:0] score;
    feature_t                     feature1;
    feature_t                     feature0;
  } result_t;

  // TABLE BUS
  // Tree t sits in lane t mod 16 at slot t div 16. Entry is the node number in
  // heap order (0 to 14) or the leaf index (0 to 15).
  typedef struct packed {
    logic                  leaf;
    logic [TreeWidth-1:0]  tree;
    logic [EntryWidth-1:0] entry;
  } table_addr_t;

  typedef struct packed {
    logic                      valid;
    table_addr_t               addr;
    logic [TableDataWidth-1:0] data;
  } table_write_t;

  typedef logic signed [ScoreWidth-1:0] working_point_t;

  // FAULTS
  typedef struct packed {
    logic broken_jet;
    logic crc;
    logic length;
    logic over_length;
    logic missing_trailer;
    logic stray;
  } tag_faults_t;

  localparam int unsigned NumCounters = $bits(tag_faults_t);

  // EVENT FATE
  typedef struct packed {
    logic complete;
    logic config_mode;
    logic broken_jet;
    logic crc;
    logic length;
    logic over_length;
  } fate_t;

  // OUTPUT WORDS
  typedef struct packed {
    word_kind_e                   kind;
    logic [4:0]                   reserved;
    logic [OrdinalWidth-1:0]      ordinal;
    wp_bits_t                     passes;
    logic signed [ScoreWidth-1:0] score;
    feature_t                     feature1;
    feature_t                     feature0;
  } result_word_t;

  typedef struct packed {
    word_kind_e            kind;
    logic [17:0]           reserved;
    logic                  config_mode;
    logic                  broken_jet;
    logic                  crc;
    logic                  length;
    logic                  over_length;
    logic [CountWidth-1:0] count;
    logic [CrcWidth-1:0]   crc_value;
  } out_trailer_word_t;

  // REGISTER MAP
  localparam int unsigned AddrWidth = 14;
  localparam int unsigned DataWidth = 32;

  localparam logic [AddrWidth-1:0] AddrId = 14'h000;
  localparam logic [AddrWidth-1:0] AddrVersion = 14'h004;
  localparam logic [AddrWidth-1:0] AddrLatency = 14'h008;
  localparam logic [AddrWidth-1:0] AddrCounterClear = 14'h00C;
  localparam logic [AddrWidth-1:0] AddrControl = 14'h010;
  localparam logic [AddrWidth-1:0] AddrStatus = 14'h014;
  localparam logic [AddrWidth-1:0] AddrBias = 14'h018;
  localparam logic [AddrWidth-1:0] AddrWorkingPoint0 = 14'h01C;  // + 4 k
  localparam logic [AddrWidth-1:0] AddrCounter0 = 14'h080;  // + 4 k
  localparam logic [AddrWidth-1:0] AddrNodeBase = 14'h1000;  // + 64 tree + 4 node
  localparam logic [AddrWidth-1:0] AddrLeafBase = 14'h2000;  // + 64 tree + 4 leaf

  localparam logic [DataWidth-1:0] IdValue = 32'h5441_4720;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [DataWidth-1:0] LatencyValue = {
    8'd0, 8'(ReleaseDelay), 8'(EntryOffset), 8'(OutputLatency)
  };

  // Node words carry the threshold in bits 14:0 and the feature index in 19:16.
  localparam int unsigned NodeFeatureLsb = 16;

  // RESULT WORD
  // The valid bit of the result is not part of the word.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WordWidth-1:0] result_word(result_t result);
    result_word_t word;
    word          = '0;
    word.kind     = KIND_CAND;
    word.ordinal  = result.ordinal;
    word.passes   = result.passes;
    word.score    = result.score;
    word.feature1 = result.feature1;
    word.feature0 = result.feature0;
    return WordWidth'(word);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // FRONT, RELEASE LINE AND WRITER
  localparam int unsigned KindWidth = $bits(word_kind_e);

  typedef struct packed {
    word_kind_e                     kind;
    logic [WordIndexWidth-1:0]      index;
    feature_t [FeaturesPerWord-1:0] features;
  } feature_word_t;

  typedef enum logic [1:0] {
    ENTRY_NONE    = 2'b00,
    ENTRY_HEADER  = 2'b01,
    ENTRY_RESULT  = 2'b10,
    ENTRY_TRAILER = 2'b11
  } entry_kind_e;

  typedef logic [LineAddrWidth-1:0] line_addr_t;

  typedef struct packed {
    entry_kind_e          kind;
    logic [WordWidth-1:0] word;
  } line_entry_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;   // line address of the event's header
    fate_t      fate;
  } fate_write_t;

  // The fate is read with every entry and is meaningful only with a header.
  typedef struct packed {
    entry_kind_e          kind;
    logic [WordWidth-1:0] word;
    fate_t                fate;
  } line_read_t;

endpackage
