// Shared widths, word formats, beat types and register map of the calibration engine.
package rjec_pkg;

  // EVENT LIMITS
  localparam int unsigned MaxJets = 64;
  localparam int unsigned NumBins = 64;
  localparam int unsigned NumEdges = NumBins + 1;
  localparam int unsigned NumKnots = 5;
  localparam int unsigned NumSegments = 4;
  localparam int unsigned NumCoefs = 5;
  localparam int unsigned GridEta = 64;
  localparam int unsigned GridLogPt = 32;
  localparam int unsigned TopJets = 12;

  // FIELD WIDTHS
  localparam int unsigned WordWidth = 64;
  localparam int unsigned PtWidth = 16;
  localparam int unsigned EtaWidth = 11;
  localparam int unsigned PhiWidth = 10;
  localparam int unsigned AreaWidth = 8;
  localparam int unsigned QualityWidth = 8;
  localparam int unsigned BxWidth = 12;
  localparam int unsigned EventNumberWidth = 24;
  localparam int unsigned RhoWidth = 12;
  localparam int unsigned VertexWidth = 8;
  localparam int unsigned JetCountWidth = 7;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned BinWidth = 6;
  localparam int unsigned EdgeWidth = 12;
  localparam int unsigned InvWidthWidth = 16;
  localparam int unsigned FactorWidth = 16;
  localparam int unsigned LogPtWidth = 16;
  localparam int unsigned KnotWidth = 16;
  localparam int unsigned HornerXWidth = 17;
  localparam int unsigned CoefWidth = 20;
  localparam int unsigned CoefRowWidth = 8;
  localparam int unsigned WeightWidth = 13;
  localparam int unsigned WeightFrac = 12;
  localparam int unsigned GridWidth = 16;
  localparam int unsigned ResponseWidth = 20;
  localparam int unsigned ResponseFrac = 16;
  localparam int unsigned ResidualFrac = 14;
  localparam int unsigned HornerGuard = 6;
  localparam int unsigned HornerAccWidth = 28;
  localparam int unsigned HtWidth = 20;
  localparam int unsigned MhtWidth = 20;
  localparam int unsigned TrigWidth = 15;
  localparam int unsigned TrigFrac = 14;
  localparam int unsigned SummaryWidth = 768;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned TimeoutWidth = 8;

  localparam logic [PtWidth-1:0] PtSaturated = '1;
  localparam logic [WeightWidth-1:0] WeightOne = 13'd4096;
  localparam logic [GridWidth-1:0] ResidualOne = 16'd16384;
  localparam logic [ResponseWidth-1:0] ResponseOne = 20'd65536;

  // PIPELINE DEPTHS
  // Each figure is the number of cycles from a beat on a unit's input to the
  // same beat on its output. The residual unit is padded to the Horner depth.
  localparam int unsigned FramerLatency = 2;
  localparam int unsigned BinLatency = 5;
  localparam int unsigned PileupLatency = 4;
  localparam int unsigned LogPtLatency = 6;
  localparam int unsigned HornerLatency = 14;
  localparam int unsigned ResidualLatency = HornerLatency;
  localparam int unsigned ApplyLatency = 6;
  localparam int unsigned SummaryLatency = 6;
  localparam int unsigned JetLatency = FramerLatency + BinLatency + PileupLatency
      + LogPtLatency + HornerLatency + ApplyLatency;
  localparam int unsigned SumLatency = JetLatency + SummaryLatency;

  // INPUT WORDS
  typedef enum logic [1:0] {
    KIND_INVALID = 2'b00,
    KIND_JET     = 2'b01,
    KIND_HEADER  = 2'b10,
    KIND_TRAILER = 2'b11
  } word_kind_e;

  typedef struct packed {
    word_kind_e                  kind;
    logic [5:0]                  reserved;
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic [RhoWidth-1:0]         rho;
    logic [VertexWidth-1:0]      vertices;
  } header_word_t;

  typedef struct packed {
    logic [QualityWidth-1:0]    quality;
    logic [AreaWidth-1:0]       area;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } jet_fields_t;

  typedef struct packed {
    word_kind_e  kind;
    logic [8:0]  reserved;
    jet_fields_t jet;
  } jet_word_t;

  typedef struct packed {
    word_kind_e               kind;
    logic [22:0]              reserved;
    logic [JetCountWidth-1:0] jet_count;
    logic [CrcWidth-1:0]      crc;
  } trailer_word_t;

  // EVENT STATUS
  typedef struct packed {
    logic config_event;
    logic eta_range;
    logic bad_rho;
    logic crc;
    logic length;
    logic over_length;
    logic missing_trailer;
  } event_flags_t;

  // One pulse per error class and cycle, plus one per closed event.
  typedef struct packed {
    logic event_closed;
    logic eta_range;
    logic bad_rho;
    logic crc;
    logic length;
    logic over_length;
    logic missing_trailer;
    logic stray;
  } framer_events_t;

  localparam int unsigned NumCounters = $bits(framer_events_t);

  // PIPELINE BEATS
  typedef struct packed {
    logic [BxWidth-1:0]    bx;
    logic [RhoWidth-1:0]   rho;
    logic [IndexWidth-1:0] index;
    logic                  eta_clamped;
    logic                  saturated;
    jet_fields_t           jet;
  } jet_payload_t;

  typedef struct packed {
    logic [7:0]                  pad;
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic [RhoWidth-1:0]         rho;
    logic [VertexWidth-1:0]      vertices;
    logic [JetCountWidth-1:0]    jets_received;
    logic [JetCountWidth-1:0]    jets_forwarded;
    event_flags_t                flags;
  } end_payload_t;

  typedef union packed {
    jet_payload_t jet;
    end_payload_t close;
  } payload_u;

  // Fields are filled stage by stage. A stage passes every field it does not own.
  typedef struct packed {
    logic                           valid;
    logic                           is_end;
    payload_u                       payload;
    logic [BinWidth-1:0]            bin;
    logic [WeightWidth-1:0]         eta_weight;
    logic [PtWidth-1:0]             pt_sub;
    logic                           sub_zero;
    logic [LogPtWidth-1:0]          log_pt;
    logic [CoefRowWidth-1:0]        coef_row;
    logic signed [HornerXWidth-1:0] horner_x;
    logic [4:0]                     u_cell;
    logic [WeightWidth-1:0]         u_weight;
    logic [ResponseWidth-1:0]       response;
    logic                           response_clamped;
    logic [GridWidth-1:0]           residual;
  } beat_t;

  // OUTPUT WORDS
  typedef enum logic [1:0] {
    OUT_JET = 2'b01,
    OUT_END = 2'b11
  } out_kind_e;

  typedef struct packed {
    logic response_clamped;
    logic sub_zero;
    logic overflow;
    logic saturated;
    logic eta_clamped;
  } jet_flags_t;

  typedef struct packed {
    out_kind_e                  kind;
    logic [BinWidth-1:0]        bin;
    jet_flags_t                 flags;
    logic [QualityWidth-1:0]    quality;
    logic [IndexWidth-1:0]      index;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } out_jet_word_t;

  typedef struct packed {
    out_kind_e                   kind;
    logic [4:0]                  reserved;
    event_flags_t                flags;
    logic [JetCountWidth-1:0]    jets_forwarded;
    logic [JetCountWidth-1:0]    jets_received;
    logic [EventNumberWidth-1:0] event_number;
    logic [BxWidth-1:0]          bx;
  } out_end_word_t;

  // APPLY RESULT
  // JET beats carry the corrected pt in payload.jet.jet.pt.
  typedef struct packed {
    logic                valid;
    logic                is_end;
    payload_u            payload;
    jet_flags_t          flags;
    logic [BinWidth-1:0] bin;
  } result_t;

  // SUMMARY RECORD
  typedef struct packed {
    logic                       valid;
    logic [IndexWidth-1:0]      index;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } top_entry_t;

  typedef struct packed {
    logic mhty_saturated;
    logic mhtx_saturated;
    logic ht_saturated;
  } sum_flags_t;

  typedef struct packed {
    logic [SummaryWidth-672-1:0] reserved;
    top_entry_t [TopJets-1:0]    top;
    logic [3:0]                  top_count;
    logic signed [MhtWidth-1:0]  mhty;
    logic signed [MhtWidth-1:0]  mhtx;
    logic [HtWidth-1:0]          ht;
    sum_flags_t                  sum_flags;
    event_flags_t                flags;
    logic [JetCountWidth-1:0]    jets_forwarded;
    logic [JetCountWidth-1:0]    jets_received;
    logic [VertexWidth-1:0]      vertices;
    logic [RhoWidth-1:0]         rho;
    logic [EventNumberWidth-1:0] event_number;
    logic [BxWidth-1:0]          bx;
  } summary_t;

  // TABLE BUS
  typedef enum logic [2:0] {
    TBL_NONE     = 3'd0,
    TBL_EDGE     = 3'd1,
    TBL_INVWIDTH = 3'd2,
    TBL_FACTOR   = 3'd3,
    TBL_KNOT     = 3'd4,
    TBL_RESIDUAL = 3'd5,
    TBL_COEF     = 3'd6
  } table_id_e;

  localparam int unsigned TableAddrWidth = 11;
  localparam int unsigned TableDataWidth = 20;

  // A read returns its data on the owner's rdata in the next cycle and zero
  // in every other cycle, so the register block can OR the owners together.
  typedef struct packed {
    table_id_e                 id;
    logic                      we;
    logic                      re;
    logic [TableAddrWidth-1:0] addr;
    logic [TableDataWidth-1:0] wdata;
  } table_req_t;

  // CONFIGURATION
  typedef struct packed {
    logic                    run;
    logic [TimeoutWidth-1:0] event_timeout;
    logic [RhoWidth-1:0]     rho_limit;
    logic [PtWidth-1:0]      ht_pt_min;
    logic [EtaWidth-1:0]     ht_eta_max;
    logic [PtWidth-1:0]      mht_pt_min;
    logic [EtaWidth-1:0]     mht_eta_max;
  } config_t;

  // REGISTER MAP (byte addresses)
  localparam int unsigned ApbAddrWidth = 16;
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegBuildOptions = 16'h0008;
  localparam logic [15:0] RegLatency = 16'h000C;
  localparam logic [15:0] RegControl = 16'h0010;
  localparam logic [15:0] RegStatus = 16'h0014;
  localparam logic [15:0] RegCounterClear = 16'h0018;
  localparam logic [15:0] RegHtPtMin = 16'h0020;
  localparam logic [15:0] RegHtEtaMax = 16'h0024;
  localparam logic [15:0] RegMhtPtMin = 16'h0028;
  localparam logic [15:0] RegMhtEtaMax = 16'h002C;
  localparam logic [15:0] RegRhoLimit = 16'h0030;
  localparam logic [15:0] RegEventTimeout = 16'h0034;
  localparam logic [15:0] RegCounterBase = 16'h0040;
  localparam logic [15:0] TableEdgeBase = 16'h0400;
  localparam logic [15:0] TableInvWidthBase = 16'h0600;
  localparam logic [15:0] TableFactorBase = 16'h0800;
  localparam logic [15:0] TableKnotBase = 16'h1000;
  localparam logic [15:0] TableResidualBase = 16'h2000;
  localparam logic [15:0] TableCoefBase = 16'h4000;

  localparam logic [31:0] IdValue = 32'h524A_4543;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // RESET VALUES
  localparam logic [PtWidth-1:0] HtPtMinReset = '0;
  localparam logic [EtaWidth-1:0] HtEtaMaxReset = 11'd1024;
  localparam logic [PtWidth-1:0] MhtPtMinReset = '0;
  localparam logic [EtaWidth-1:0] MhtEtaMaxReset = 11'd1024;
  localparam logic [RhoWidth-1:0] RhoLimitReset = 12'd1024;
  localparam logic [TimeoutWidth-1:0] EventTimeoutReset = 8'd80;

endpackage
