// Shared widths, schedule figures, unit interfaces and register map of the Level-1 menu unit.
package rjec_menu_pkg;

  import rjec_cand_pkg::*;

  // SCHEDULE
  // Figures are in edges of clk_i. An event's header is sampled at edge h and
  // its closing word (trailer or next header) at edge c, or c = h + SlotCycles
  // for a timeout close. A value "sampled at edge e" is taken by a register at e.
  localparam int unsigned OutputLatency = 100;  // record sampled by the sink at h + L
  localparam int unsigned PathOffset = FramerLatency;  // front's path register loads at t + 2
  localparam int unsigned FaultOffset = FramerLatency + 1;  // fault added to its counter at t + 3
  localparam int unsigned CondOffset = 16;  // decision samples an event's conditions at c + 16
  localparam int unsigned AlgoOffset = CondOffset + 1;  // algorithm bits load at c + 17
  localparam int unsigned PrescaleOffset = CondOffset + 2;  // prescale counters act at c + 18
  localparam int unsigned FinalOffset = CondOffset + 3;  // accept loads at c + 19
  localparam int unsigned CountOffset = CondOffset + 4;  // rate counts and line write at c + 20
  localparam int unsigned DecisionDelay = CountOffset;  // D
  localparam int unsigned ConfigRiseWindow = 3;  // CONFIG_ACTIVE rises within X + 1 to X + 3

  // DECISION LINE
  localparam int unsigned LineDepth = 128;
  localparam int unsigned LineAddrWidth = $clog2(LineDepth);

  // OBJECT LIMITS
  localparam int unsigned MaxJets = 12;
  localparam int unsigned MaxTaus = 8;
  localparam int unsigned MaxSums = 1;
  localparam int unsigned MaxObjects = MaxJets + MaxTaus;
  localparam int unsigned NumCells = MaxObjects - 1;
  localparam int unsigned ObjectIndexWidth = $clog2(MaxObjects);
  localparam int unsigned JetCountWidth = $clog2(MaxJets + 1);
  localparam int unsigned TauCountWidth = $clog2(MaxTaus + 1);
  localparam int unsigned ObjectWordCountWidth = $clog2(MaxCands + 1);

  // MENU SIZE
  localparam int unsigned NumCuts = 16;
  localparam int unsigned NumSumConds = 4;
  localparam int unsigned NumPairConds = 8;
  localparam int unsigned NumConds = NumCuts + NumSumConds + NumPairConds;
  localparam int unsigned NumAlgos = 32;
  localparam int unsigned CutIndexWidth = $clog2(NumCuts);
  localparam int unsigned MultiplicityWidth = 5;
  localparam int unsigned QualityWidth = 8;
  localparam int unsigned AbsEtaWidth = EtaWidth;  // abs(eta) is 0 to 1024
  localparam int unsigned PrescaleWidth = 24;
  localparam int unsigned CounterWidth = 32;

  // Condition bits, in ALGO mask order
  localparam int unsigned CondMultLsb = 0;
  localparam int unsigned CondSumLsb = CondMultLsb + NumCuts;
  localparam int unsigned CondPairLsb = CondSumLsb + NumSumConds;

  // KINEMATICS
  localparam int unsigned DetaWidth = EtaWidth + 1;  // abs(delta eta), 0 to 2047
  localparam int unsigned DphiWidth = PhiWidth;  // wrapped abs(delta phi), 0 to 512
  localparam int unsigned SumWidth = 20;  // HT, MHTx, MHTy at 0.25 GeV
  localparam int unsigned MhtSquareWidth = 2 * SumWidth + 1;
  localparam int unsigned MassWidth = 32;  // M^2 in GeV^2, saturating
  localparam int unsigned CoshIndexWidth = 9;  // abs(delta eta) >> 2
  localparam int unsigned CoshWidth = 23;  // cosh in 1/4096
  localparam int unsigned CosWidth = 16;  // signed cosine in 1/16384
  localparam int unsigned MassTermWidth = 25;  // 4 cosh - cos, in 1/16384
  localparam int unsigned PtProductWidth = 2 * PtWidth;
  localparam int unsigned MassShift = 17;  // M^2 = (pt1 pt2 term) >> 17
  localparam logic [MassWidth-1:0] MassMax = '1;

  // INPUT WORDS
  typedef enum logic [1:0] {
    OBJECT_JET      = 2'b00,
    OBJECT_TAU      = 2'b01,
    OBJECT_SUMS     = 2'b10,
    OBJECT_RESERVED = 2'b11
  } object_type_e;

  // Jet and tau words share the calibration engine's jet layout below the type.
  typedef struct packed {
    word_kind_e                 kind;
    object_type_e               object_type;
    logic [6:0]                 reserved;
    logic [QualityWidth-1:0]    quality;
    logic [7:0]                 area;         // any value, not used
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } object_word_t;

  typedef struct packed {
    word_kind_e                 kind;
    object_type_e               object_type;
    logic signed [SumWidth-1:0] mhty;
    logic signed [SumWidth-1:0] mhtx;
    logic [SumWidth-1:0]        ht;
  } sums_word_t;

  // CONFIGURATION
  typedef enum logic {
    CUT_JET = 1'b0,
    CUT_TAU = 1'b1
  } cut_type_e;

  typedef struct packed {
    cut_type_e                    cut_type;
    logic [MultiplicityWidth-1:0] multiplicity;
    logic [QualityWidth-1:0]      quality_mask;
    logic [QualityWidth-1:0]      quality_value;
    logic [PtWidth-1:0]           pt_min;
    logic [AbsEtaWidth-1:0]       eta_max;
  } cut_t;

  typedef struct packed {
    logic mass;
    logic dr2;
    logic dphi;
    logic deta;
  } window_enables_t;

  typedef struct packed {
    logic [CutIndexWidth-1:0] cut_a;
    logic [CutIndexWidth-1:0] cut_b;
    window_enables_t          enables;
    logic [DetaWidth-1:0]     deta_min;
    logic [DetaWidth-1:0]     deta_max;
    logic [DphiWidth-1:0]     dphi_min;
    logic [DphiWidth-1:0]     dphi_max;
    logic [Dr2Width-1:0]      dr2_min;
    logic [Dr2Width-1:0]      dr2_max;   // window is dr2_min <= dR2 < dr2_max
    logic [MassWidth-1:0]     mass_min;
    logic [MassWidth-1:0]     mass_max;
  } pair_cond_t;

  typedef struct packed {
    logic                mht;        // 0 compares HT, 1 compares MHTx^2 + MHTy^2
    logic [SumWidth-1:0] threshold;
  } sum_cond_t;

  typedef logic [NumConds-1:0] cond_bits_t;

  typedef struct packed {
    cond_bits_t true_mask;
    cond_bits_t false_mask;
  } algo_t;

  typedef logic [NumAlgos-1:0] algo_bits_t;
  typedef logic [PrescaleWidth-1:0] prescale_t;

  // EVENT CLOSE
  typedef struct packed {
    logic config_mode;
    logic crc;
    logic length;
    logic over_length;
    logic missing_trailer;
  } event_flags_t;

  typedef logic [LineAddrWidth-1:0] line_addr_t;

  // Everything the decision needs of a closed event besides its pair and sum
  // conditions. line_addr is h mod 128 in the numbering of the framer's cycle count.
  typedef struct packed {
    logic                        valid;
    logic                        run_mode;
    logic                        restart;       // first run-mode event after a MODE = 1 write
    line_addr_t                  line_addr;
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    event_flags_t                flags;
    logic [NumCuts-1:0]          multiplicity;  // cut c's multiplicity condition
  } close_info_t;

  typedef struct packed {
    logic [SumWidth-1:0]        ht;
    logic signed [SumWidth-1:0] mhtx;
    logic signed [SumWidth-1:0] mhty;
  } sums_t;

  // OBJECT PATH
  // One beat per edge from the front, loaded at t + 2 for a word sampled at t.
  // A header that closes an event sets close.valid and header together.
  typedef struct packed {
    logic                        valid;
    cut_type_e                   object_type;
    logic [ObjectIndexWidth-1:0] index;        // arrival order of jets and taus, 0 to 19
    logic [PtWidth-1:0]          pt;
    logic signed [EtaWidth-1:0]  eta;
    logic [PhiWidth-1:0]         phi;
    logic [NumCuts-1:0]          cuts;         // bit c set when the object passes cut c
  } object_t;

  typedef struct packed {
    logic        header;  // opens an event, clears the cells
    object_t     object;
    close_info_t close;
    sums_t       sums;    // the closed event's sums, with close.valid
  } path_t;

  // CONDITIONS INTO THE DECISION
  typedef struct packed {
    close_info_t             close;
    logic [NumPairConds-1:0] pair;
    logic [NumSumConds-1:0]  sum;
  } cond_beat_t;

  // DECISION RECORD
  localparam int unsigned RecordWidth = 128;

  typedef struct packed {
    logic [11:0]                 reserved_high;
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic [7:0]                  reserved_low;
    logic                        restart;
    event_flags_t                flags;
    logic                        evaluated;
    logic                        accept;
    algo_bits_t                  passed;
    algo_bits_t                  fired;
  } record_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    record_t    record;
  } line_write_t;

  // RATE COUNTERS
  // Counter i: 0 to 31 algorithm i before prescale, 32 to 63 algorithm i - 32
  // after prescale, 64 accepts, 65 evaluated events.
  localparam int unsigned NumRates = 2 * NumAlgos + 2;
  localparam int unsigned RateIndexWidth = $clog2(NumRates);
  localparam int unsigned RateAccept = 2 * NumAlgos;
  localparam int unsigned RateEvaluated = 2 * NumAlgos + 1;

  typedef logic [NumRates-1:0] rate_increments_t;

  // FAULTS
  // Field order is counter order, counter 0 in the lowest bit.
  typedef struct packed {
    logic crc;
    logic length;
    logic over_length;
    logic missing_trailer;
    logic stray;
  } menu_faults_t;

  localparam int unsigned NumFaultCounters = $bits(menu_faults_t);

  // REGISTER MAP
  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;

  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [AddrWidth-1:0] AddrLatency = 12'h008;
  localparam logic [AddrWidth-1:0] AddrCounterClear = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrControl = 12'h010;
  localparam logic [AddrWidth-1:0] AddrStatus = 12'h014;
  localparam logic [AddrWidth-1:0] AddrLatch = 12'h018;
  localparam logic [AddrWidth-1:0] AddrFinalMask = 12'h020;
  localparam logic [AddrWidth-1:0] AddrVetoMask = 12'h024;
  localparam logic [AddrWidth-1:0] AddrSumCond0 = 12'h040;  // + 4 s
  localparam logic [AddrWidth-1:0] AddrCounter0 = 12'h080;  // + 4 k
  localparam logic [AddrWidth-1:0] AddrCut0 = 12'h100;  // + 16 c: CTRL, PT, ETA
  localparam logic [AddrWidth-1:0] AddrPair0 = 12'h200;  // + 32 p: CTRL .. MASS_MAX
  localparam logic [AddrWidth-1:0] AddrAlgo0 = 12'h300;  // + 8 a: TRUE, FALSE
  localparam logic [AddrWidth-1:0] AddrPrescale0 = 12'h400;  // + 4 a
  localparam logic [AddrWidth-1:0] AddrRate0 = 12'h500;  // + 4 i

  localparam int unsigned CutStride = 16;
  localparam int unsigned PairStride = 32;
  localparam int unsigned AlgoStride = 8;

  // Word offsets inside a cut and a pair condition
  localparam int unsigned CutCtrlWord = 0;
  localparam int unsigned CutPtWord = 1;
  localparam int unsigned CutEtaWord = 2;
  localparam int unsigned PairCtrlWord = 0;
  localparam int unsigned PairDetaWord = 1;
  localparam int unsigned PairDphiWord = 2;
  localparam int unsigned PairDr2MinWord = 3;
  localparam int unsigned PairDr2MaxWord = 4;
  localparam int unsigned PairMassMinWord = 5;
  localparam int unsigned PairMassMaxWord = 6;

  localparam logic [DataWidth-1:0] IdValue = 32'h4D45_4E55;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [DataWidth-1:0] LatencyValue = {
    8'd0, 8'(CondOffset), 8'(DecisionDelay), 8'(OutputLatency)
  };

endpackage
