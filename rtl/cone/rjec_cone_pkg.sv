// Widths, output formats, schedule figures and register map of the cone finder.
package rjec_cone_pkg;

  import rjec_cand_pkg::*;

  // EVENT LIMITS
  localparam int unsigned MaxJets = 16;
  localparam int unsigned MaxTaus = 8;
  localparam int unsigned QueueDepth = 4;

  // FIELD WIDTHS
  localparam int unsigned AreaWidth = 8;
  localparam int unsigned QualityWidth = 8;
  localparam int unsigned CandIndexWidth = 6;
  localparam int unsigned RadiusWidth = 16;
  localparam int unsigned MemberCountWidth = 7;
  localparam int unsigned TauCountWidth = 4;
  localparam int unsigned JetIndexWidth = 4;
  localparam int unsigned TauIndexWidth = 3;
  localparam int unsigned NumJetsWidth = 5;
  localparam int unsigned NumTausWidth = 4;
  localparam int unsigned JetLimitWidth = 5;
  localparam int unsigned TauLimitWidth = 4;
  localparam int unsigned EntryWidth = 2;

  localparam logic [TauCountWidth-1:0] TauCountMax = '1;
  localparam logic [CountWidth-1:0] CountMax = '1;

  // SCHEDULE
  // All figures are in edges of clk_i. A hand-off at edge h keeps the search
  // busy until edge h + SearchCycles, the first edge of the next hand-off.
  localparam int unsigned IterationCycles = 4;
  localparam int unsigned SumsLatency = 4;
  localparam int unsigned SearchCycles = 66;
  localparam int unsigned StartLimit = 74;
  localparam int unsigned RecordLatency = 150;
  localparam int unsigned JetRecordLatency = RecordLatency;
  localparam int unsigned TauRecordLatency = RecordLatency;

  // OUTPUT WORDS
  // Jet words use the calibration engine's jet format.
  typedef struct packed {
    logic                        saturated;
    logic [MemberCountWidth-1:0] members;
  } jet_quality_t;

  typedef struct packed {
    word_kind_e                 kind;
    logic [8:0]                 reserved;
    jet_quality_t               quality;
    logic [AreaWidth-1:0]       area;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } jet_word_t;

  typedef struct packed {
    word_kind_e                 kind;
    logic                       saturated;
    logic [TauCountWidth-1:0]   neutral;
    logic [TauCountWidth-1:0]   charged;
    logic [PtWidth-1:0]         isolation;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } tau_word_t;

  typedef struct packed {
    logic         overrun;
    frame_flags_t frame;
  } event_flags_t;

  typedef struct packed {
    word_kind_e                  kind;
    event_flags_t                flags;
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic [CountWidth-1:0]       cand_count;
    logic [NumJetsWidth-1:0]     num_jets;
    logic [NumTausWidth-1:0]     num_taus;
    logic [5:0]                  reserved;
  } tau_end_word_t;

  // SORTER CELLS
  // Sort key {valid, pt} with the candidate behind it
  typedef struct packed {
    logic  valid;
    cand_t cand;
  } cell_t;

  // SEARCH MASKS
  // One bit per cell of the process buffer, in key order
  typedef logic [MaxCands-1:0] cand_mask_t;

  // Lowest set bit by a Kogge-Stone prefix OR, so the depth is six OR levels.
  function automatic cand_mask_t first_set(cand_mask_t bits);
    cand_mask_t covered;
    covered = bits;
    for (int unsigned span = 1; span < MaxCands; span = span * 2) begin
      covered = covered | (covered << span);
    end
    return bits & ~(covered << 1);
  endfunction

  // SEARCH REGISTERS
  typedef struct packed {
    logic [RadiusWidth-1:0]   jet_radius2;
    logic [PtWidth-1:0]       jet_seed_pt;
    logic [JetLimitWidth-1:0] jet_limit;
    logic [AreaWidth-1:0]     jet_area;
    logic [PtWidth-1:0]       tau_seed_pt;
    logic [RadiusWidth-1:0]   tau_signal_radius2;
    logic [RadiusWidth-1:0]   tau_isolation_radius2;
    logic [TauLimitWidth-1:0] tau_limit;
  } search_config_t;

  // SORTER TO SEARCH AND RESULTS QUEUE
  // A hand-off either starts a search (search = 1) or, for an event held past
  // StartLimit, only marks its entry as an overrun.
  typedef struct packed {
    logic                  valid;
    logic                  search;
    logic [EntryWidth-1:0] entry;
  } handoff_t;

  // A new entry for every complete event, in close order
  typedef struct packed {
    logic           valid;
    logic           overrun;
    event_context_t event_info;
  } allocate_t;

  // SEARCH RESULTS
  typedef struct packed {
    logic                        found;
    logic                        saturated;
    logic [MemberCountWidth-1:0] members;
    logic [PhiWidth-1:0]         phi;
    logic signed [EtaWidth-1:0]  eta;
    logic [PtWidth-1:0]          pt;
  } jet_result_t;

  typedef struct packed {
    logic                       found;
    logic                       saturated;
    logic [TauCountWidth-1:0]   neutral;
    logic [TauCountWidth-1:0]   charged;
    logic [PtWidth-1:0]         isolation;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } tau_result_t;

  typedef struct packed {
    logic                     valid;
    logic [EntryWidth-1:0]    entry;
    logic [JetIndexWidth-1:0] index;
    jet_result_t              result;
  } jet_write_t;

  typedef struct packed {
    logic                     valid;
    logic [EntryWidth-1:0]    entry;
    logic [TauIndexWidth-1:0] index;
    tau_result_t              result;
  } tau_write_t;

  // REGISTER MAP
  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned NumCounters = 6;

  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [AddrWidth-1:0] AddrLatency = 12'h008;
  localparam logic [AddrWidth-1:0] AddrCounterClear = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrJetRadius2 = 12'h010;
  localparam logic [AddrWidth-1:0] AddrJetSeedPt = 12'h014;
  localparam logic [AddrWidth-1:0] AddrJetLimit = 12'h018;
  localparam logic [AddrWidth-1:0] AddrJetArea = 12'h01C;
  localparam logic [AddrWidth-1:0] AddrTauSeedPt = 12'h020;
  localparam logic [AddrWidth-1:0] AddrTauSignalRadius2 = 12'h024;
  localparam logic [AddrWidth-1:0] AddrTauIsolationRadius2 = 12'h028;
  localparam logic [AddrWidth-1:0] AddrTauLimit = 12'h02C;
  localparam logic [AddrWidth-1:0] AddrCounterBase = 12'h040;

  localparam logic [DataWidth-1:0] IdValue = 32'h434F_4E45;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [DataWidth-1:0] LatencyValue = {
    8'd0, 8'(SearchCycles), 8'(TauRecordLatency), 8'(JetRecordLatency)
  };

  // Reset values: radii 0.4, 0.1 and 0.4, seeds 2 GeV, area of a 0.4 cone
  localparam search_config_t SearchConfigReset = '{
      jet_radius2: 16'd10486,
      jet_seed_pt: 16'd8,
      jet_limit: 5'd16,
      jet_area: 8'd32,
      tau_seed_pt: 16'd8,
      tau_signal_radius2: 16'd656,
      tau_isolation_radius2: 16'd10486,
      tau_limit: 4'd8
  };

  typedef enum logic [2:0] {
    COUNT_STRAY           = 3'd0,
    COUNT_MISSING_TRAILER = 3'd1,
    COUNT_OVER_LENGTH     = 3'd2,
    COUNT_LENGTH          = 3'd3,
    COUNT_CRC             = 3'd4,
    COUNT_OVERRUN         = 3'd5
  } counter_e;

endpackage
