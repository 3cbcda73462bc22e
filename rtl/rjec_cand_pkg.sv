// Word formats, widths and framer beats of the particle-flow candidate stream.
package rjec_cand_pkg;

  // EVENT LIMITS
  localparam int unsigned SlotCycles = 72;
  localparam int unsigned MaxCands = 64;

  // FIELD WIDTHS
  localparam int unsigned WordWidth = 64;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned PtWidth = 16;
  localparam int unsigned EtaWidth = 11;
  localparam int unsigned PhiWidth = 10;
  localparam int unsigned PidWidth = 3;
  localparam int unsigned Z0Width = 10;
  localparam int unsigned WeightWidth = 8;
  localparam int unsigned BxWidth = 12;
  localparam int unsigned EventNumberWidth = 24;
  localparam int unsigned RhoWidth = 12;
  localparam int unsigned VertexWidth = 8;
  localparam int unsigned CountWidth = 7;
  localparam int unsigned TimeWidth = 8;
  localparam int unsigned MagnitudeWidth = 9;
  localparam int unsigned Dr2Width = 17;

  localparam logic [PtWidth-1:0] PtSaturated = '1;
  localparam logic [MagnitudeWidth-1:0] MagnitudeMax = 9'd256;
  localparam logic [Dr2Width-1:0] Dr2Max = '1;

  // A word sampled at edge t leaves the framer as a beat read at edge t + FramerLatency.
  localparam int unsigned FramerLatency = 2;

  // INPUT WORDS
  typedef enum logic [1:0] {
    KIND_INVALID = 2'b00,
    KIND_CAND    = 2'b01,
    KIND_HEADER  = 2'b10,
    KIND_TRAILER = 2'b11
  } word_kind_e;

  typedef enum logic [PidWidth-1:0] {
    PID_CHARGED_HADRON = 3'd0,
    PID_ELECTRON       = 3'd1,
    PID_MUON           = 3'd2,
    PID_PHOTON         = 3'd3,
    PID_NEUTRAL_HADRON = 3'd4
  } particle_id_e;

  localparam logic [PidWidth-1:0] PidLastValid = PID_NEUTRAL_HADRON;

  typedef struct packed {
    word_kind_e                  kind;
    logic [5:0]                  reserved;
    logic [BxWidth-1:0]          bx;
    logic [EventNumberWidth-1:0] event_number;
    logic [RhoWidth-1:0]         rho;
    logic [VertexWidth-1:0]      vertices;
  } header_word_t;

  typedef struct packed {
    word_kind_e                 kind;
    logic [3:0]                 reserved;
    logic [WeightWidth-1:0]     weight;
    logic signed [Z0Width-1:0]  z0;
    logic [PidWidth-1:0]        pid;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } cand_word_t;

  typedef struct packed {
    word_kind_e            kind;
    logic [22:0]           reserved;
    logic [CountWidth-1:0] count;
    logic [CrcWidth-1:0]   crc;
  } trailer_word_t;

  // CANDIDATES
  typedef struct packed {
    logic [PidWidth-1:0]        pid;
    logic [PhiWidth-1:0]        phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0]         pt;
  } cand_t;

  // FRAMER BEATS
  typedef struct packed {
    logic  valid;
    cand_t cand;
  } cand_beat_t;

  typedef struct packed {
    logic crc;
    logic length;
    logic over_length;
  } frame_flags_t;

  typedef struct packed {
    logic [BxWidth-1:0] bx;
    logic [EventNumberWidth-1:0] event_number;
    logic [RhoWidth-1:0] rho;
    logic [VertexWidth-1:0] vertices;
    logic [TimeWidth-1:0] header_time;  // cycle count while the header is in the input register
    logic [CountWidth-1:0] cand_count;
    frame_flags_t flags;
  } event_context_t;

  // complete: closed by a well-formed trailer; incomplete: by a header or the timeout
  typedef struct packed {
    logic           complete;
    logic           incomplete;
    event_context_t event_info;
  } close_beat_t;

  typedef struct packed {
    logic stray;
    logic missing_trailer;
    logic over_length;
    logic length;
    logic crc;
  } framer_faults_t;

endpackage
