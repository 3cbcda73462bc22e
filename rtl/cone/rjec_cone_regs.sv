// APB4 register block of the cone finder: search registers and fault counters.
`include "rjec_assert.svh"

module rjec_cone_regs
  import rjec_cand_pkg::*, rjec_cone_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic           [  AddrWidth-1:0] paddr_i,
    input  logic           [  DataWidth-1:0] pwdata_i,
    input  logic           [DataWidth/8-1:0] pstrb_i,
    input  logic           [            2:0] pprot_i,
    output logic           [  DataWidth-1:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    input  framer_faults_t                   faults_i,
    input  logic           [            1:0] overrun_i,  // overruns found at the last edge, 0 to 2
    output search_config_t                   config_o
);

  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);
  localparam int unsigned IncrementWidth = 2;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_LATENCY,
    SEL_COUNTER_CLEAR,
    SEL_JET_RADIUS2,
    SEL_JET_SEED_PT,
    SEL_JET_LIMIT,
    SEL_JET_AREA,
    SEL_TAU_SEED_PT,
    SEL_TAU_SIGNAL_RADIUS2,
    SEL_TAU_ISOLATION_RADIUS2,
    SEL_TAU_LIMIT,
    SEL_COUNTER
  } select_e;

  // DECODE
  select_e select;
  logic [AddrWidth-1:0] word_addr;
  logic [CounterIndexWidth-1:0] counter_index;
  logic counter_hit;

  assign word_addr = {paddr_i[AddrWidth-1:2], 2'b00};
  assign counter_index = paddr_i[CounterIndexWidth+1:2];
  assign counter_hit = paddr_i[AddrWidth-1:CounterIndexWidth+2]
      == AddrCounterBase[AddrWidth-1:CounterIndexWidth+2]
      && counter_index < CounterIndexWidth'(NumCounters);

  always_comb begin
    unique case (word_addr)
      AddrId:                  select = SEL_ID;
      AddrVersion:             select = SEL_VERSION;
      AddrLatency:             select = SEL_LATENCY;
      AddrCounterClear:        select = SEL_COUNTER_CLEAR;
      AddrJetRadius2:          select = SEL_JET_RADIUS2;
      AddrJetSeedPt:           select = SEL_JET_SEED_PT;
      AddrJetLimit:            select = SEL_JET_LIMIT;
      AddrJetArea:             select = SEL_JET_AREA;
      AddrTauSeedPt:           select = SEL_TAU_SEED_PT;
      AddrTauSignalRadius2:    select = SEL_TAU_SIGNAL_RADIUS2;
      AddrTauIsolationRadius2: select = SEL_TAU_ISOLATION_RADIUS2;
      AddrTauLimit:            select = SEL_TAU_LIMIT;
      default:                 select = SEL_NONE;
    endcase
    if (counter_hit) begin
      select = SEL_COUNTER;
    end
  end

  // ACCESS CHECKS
  // A limit is range-checked on the whole written word, so a value whose low
  // bits would fit is still refused when any high bit is set.
  logic misaligned;
  logic read_only;
  logic jet_limit_ok;
  logic tau_limit_ok;
  logic bad_limit;
  logic access_error;
  logic access;
  logic write_ok;

  assign misaligned = paddr_i[1:0] != 2'b00;

  assign read_only = select inside {SEL_ID, SEL_VERSION, SEL_LATENCY, SEL_COUNTER};

  assign jet_limit_ok = pwdata_i != '0 && pwdata_i <= DataWidth'(MaxJets);
  assign tau_limit_ok = pwdata_i != '0 && pwdata_i <= DataWidth'(MaxTaus);
  assign bad_limit = (select == SEL_JET_LIMIT && !jet_limit_ok)
      || (select == SEL_TAU_LIMIT && !tau_limit_ok);

  assign access_error = misaligned
      || select == SEL_NONE
      || (pwrite_i && read_only)
      || (pwrite_i && pstrb_i != '1)
      || (pwrite_i && bad_limit);


  // SEARCH REGISTERS
  search_config_t config_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= SearchConfigReset;
    end else if (write_ok) begin
      unique case (select)
        SEL_JET_RADIUS2:           config_q.jet_radius2 <= pwdata_i[RadiusWidth-1:0];
        SEL_JET_SEED_PT:           config_q.jet_seed_pt <= pwdata_i[PtWidth-1:0];
        SEL_JET_LIMIT:             config_q.jet_limit <= pwdata_i[JetLimitWidth-1:0];
        SEL_JET_AREA:              config_q.jet_area <= pwdata_i[AreaWidth-1:0];
        SEL_TAU_SEED_PT:           config_q.tau_seed_pt <= pwdata_i[PtWidth-1:0];
        SEL_TAU_SIGNAL_RADIUS2:    config_q.tau_signal_radius2 <= pwdata_i[RadiusWidth-1:0];
        SEL_TAU_ISOLATION_RADIUS2: config_q.tau_isolation_radius2 <= pwdata_i[RadiusWidth-1:0];
        SEL_TAU_LIMIT:             config_q.tau_limit <= pwdata_i[TauLimitWidth-1:0];
        default:                   ;
      endcase
    end
  end

  assign config_o = config_q;

  // FAULT COUNTERS
  // The framer registers its pulses two edges after the word and the sorter
  // its overrun count one edge after the close or drop, so both are added at
  // the edge that samples them.
  logic [NumCounters-1:0][IncrementWidth-1:0] increment;
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0][CounterWidth-1:0] count;

  assign increment[COUNT_STRAY] = IncrementWidth'(faults_i.stray);
  assign increment[COUNT_MISSING_TRAILER] = IncrementWidth'(faults_i.missing_trailer);
  assign increment[COUNT_OVER_LENGTH] = IncrementWidth'(faults_i.over_length);
  assign increment[COUNT_LENGTH] = IncrementWidth'(faults_i.length);
  assign increment[COUNT_CRC] = IncrementWidth'(faults_i.crc);
  assign increment[COUNT_OVERRUN] = overrun_i;

  assign counter_clear = (write_ok && select == SEL_COUNTER_CLEAR) ? pwdata_i[NumCounters-1:0] : '0;

  rjec_fault_counters #(
      .NumCounters   (NumCounters),
      .IncrementWidth(IncrementWidth),
      .CounterWidth  (CounterWidth)
  ) u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(increment),
      .clear_i    (counter_clear),
      .count_o    (count)
  );

  // READ DATA
  logic [CounterWidth-1:0] counter_value;
  logic [DataWidth-1:0] read_value;

  always_comb begin
    counter_value = '0;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      if (counter_index == CounterIndexWidth'(k)) begin
        counter_value = count[k];
      end
    end
  end

  always_comb begin
    unique case (select)
      SEL_ID:                    read_value = IdValue;
      SEL_VERSION:               read_value = VersionValue;
      SEL_LATENCY:               read_value = LatencyValue;
      SEL_JET_RADIUS2:           read_value = DataWidth'(config_q.jet_radius2);
      SEL_JET_SEED_PT:           read_value = DataWidth'(config_q.jet_seed_pt);
      SEL_JET_LIMIT:             read_value = DataWidth'(config_q.jet_limit);
      SEL_JET_AREA:              read_value = DataWidth'(config_q.jet_area);
      SEL_TAU_SEED_PT:           read_value = DataWidth'(config_q.tau_seed_pt);
      SEL_TAU_SIGNAL_RADIUS2:    read_value = DataWidth'(config_q.tau_signal_radius2);
      SEL_TAU_ISOLATION_RADIUS2: read_value = DataWidth'(config_q.tau_isolation_radius2);
      SEL_TAU_LIMIT:             read_value = DataWidth'(config_q.tau_limit);
      SEL_COUNTER:               read_value = counter_value;
      default:                   read_value = '0;
    endcase
  end

  // APB ACCESS
  rjec_apb_access #(
      .AddrWidth(AddrWidth),
      .DataWidth(DataWidth)
  ) u_apb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .error_i     (access_error),
      .read_value_i(read_value),
      .access_o    (access),
      .write_o     (write_ok)
  );

  // ASSERTIONS
  `RJEC_ASSERT_KNOWN(OverrunKnown_A, overrun_i)
  `RJEC_ASSERT_NEVER(OverrunAboveTwo_A, overrun_i == 2'd3)
  `RJEC_ASSERT(JetLimitInRange_A,
               config_q.jet_limit != '0 && config_q.jet_limit <= JetLimitWidth'(MaxJets))
  `RJEC_ASSERT(TauLimitInRange_A,
               config_q.tau_limit != '0 && config_q.tau_limit <= TauLimitWidth'(MaxTaus))

  `RJEC_COVER(TwoOverruns_C, overrun_i == 2'd2)
  `RJEC_COVER(LimitRefused_C, access && pwrite_i && bad_limit)

endmodule
