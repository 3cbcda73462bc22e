// APB4 register block of the pile-up weighting unit: weighting registers and fault counters.
`include "rjec_assert.svh"

module rjec_puw_regs
  import rjec_cand_pkg::*;
  import rjec_puw_pkg::*;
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
    output weight_config_t                   config_o
);

  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_LATENCY,
    SEL_COUNTER_CLEAR,
    SEL_VERTEX_WINDOW,
    SEL_RMIN2,
    SEL_R02,
    SEL_REGION_EDGE,
    SEL_CENTRAL_A0,
    SEL_CENTRAL_A,
    SEL_CENTRAL_P0,
    SEL_CENTRAL_B,
    SEL_CENTRAL_CUT,
    SEL_FORWARD_A0,
    SEL_FORWARD_A,
    SEL_FORWARD_P0,
    SEL_FORWARD_B,
    SEL_FORWARD_CUT,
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
      AddrId:                      select = SEL_ID;
      AddrVersion:                 select = SEL_VERSION;
      AddrLatency:                 select = SEL_LATENCY;
      AddrCounterClear:            select = SEL_COUNTER_CLEAR;
      AddrVertexWindow:            select = SEL_VERTEX_WINDOW;
      AddrRmin2:                   select = SEL_RMIN2;
      AddrR02:                     select = SEL_R02;
      AddrRegionEdge:              select = SEL_REGION_EDGE;
      AddrCentralBase + OffsetA0:  select = SEL_CENTRAL_A0;
      AddrCentralBase + OffsetA:   select = SEL_CENTRAL_A;
      AddrCentralBase + OffsetP0:  select = SEL_CENTRAL_P0;
      AddrCentralBase + OffsetB:   select = SEL_CENTRAL_B;
      AddrCentralBase + OffsetCut: select = SEL_CENTRAL_CUT;
      AddrForwardBase + OffsetA0:  select = SEL_FORWARD_A0;
      AddrForwardBase + OffsetA:   select = SEL_FORWARD_A;
      AddrForwardBase + OffsetP0:  select = SEL_FORWARD_P0;
      AddrForwardBase + OffsetB:   select = SEL_FORWARD_B;
      AddrForwardBase + OffsetCut: select = SEL_FORWARD_CUT;
      default:                     select = SEL_NONE;
    endcase
    if (counter_hit) begin
      select = SEL_COUNTER;
    end
  end

  // ACCESS CHECKS
  // Every value of a writable field is legal, so only the address, the
  // direction and the strobes can refuse a transfer.
  logic misaligned;
  logic read_only;
  logic access_error;
  logic access;
  logic write_ok;

  assign misaligned = paddr_i[1:0] != 2'b00;

  assign read_only = select inside {SEL_ID, SEL_VERSION, SEL_LATENCY, SEL_COUNTER};

  assign access_error = misaligned
      || select == SEL_NONE
      || (pwrite_i && read_only)
      || (pwrite_i && pstrb_i != '1);

  // WEIGHTING REGISTERS
  weight_config_t config_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= WeightConfigReset;
    end else if (write_ok) begin
      unique case (select)
        SEL_VERTEX_WINDOW: config_q.vertex_window <= pwdata_i[WindowWidth-1:0];
        SEL_RMIN2:         config_q.rmin2 <= pwdata_i[RadiusWidth-1:0];
        SEL_R02:           config_q.r02 <= pwdata_i[RadiusWidth-1:0];
        SEL_REGION_EDGE:   config_q.region_edge <= pwdata_i[RegionEdgeWidth-1:0];
        SEL_CENTRAL_A0:    config_q.central.a0 <= pwdata_i[AlphaWidth-1:0];
        SEL_CENTRAL_A:     config_q.central.a <= signed'(pwdata_i[SlopeWidth-1:0]);
        SEL_CENTRAL_P0:    config_q.central.p0 <= pwdata_i[PtWidth-1:0];
        SEL_CENTRAL_B:     config_q.central.b <= signed'(pwdata_i[SlopeWidth-1:0]);
        SEL_CENTRAL_CUT:   config_q.central.cut <= pwdata_i[PtWidth-1:0];
        SEL_FORWARD_A0:    config_q.forward.a0 <= pwdata_i[AlphaWidth-1:0];
        SEL_FORWARD_A:     config_q.forward.a <= signed'(pwdata_i[SlopeWidth-1:0]);
        SEL_FORWARD_P0:    config_q.forward.p0 <= pwdata_i[PtWidth-1:0];
        SEL_FORWARD_B:     config_q.forward.b <= signed'(pwdata_i[SlopeWidth-1:0]);
        SEL_FORWARD_CUT:   config_q.forward.cut <= pwdata_i[PtWidth-1:0];
        default:           ;
      endcase
    end
  end

  assign config_o = config_q;

  // FAULT COUNTERS
  // The framer registers its pulses two edges after the word, so a fault is
  // added at the edge that samples it.
  logic [NumCounters-1:0] increment;
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0][CounterWidth-1:0] count;

  assign increment[COUNT_STRAY] = faults_i.stray;
  assign increment[COUNT_MISSING_TRAILER] = faults_i.missing_trailer;
  assign increment[COUNT_OVER_LENGTH] = faults_i.over_length;
  assign increment[COUNT_LENGTH] = faults_i.length;
  assign increment[COUNT_CRC] = faults_i.crc;

  assign counter_clear = (write_ok && select == SEL_COUNTER_CLEAR) ? pwdata_i[NumCounters-1:0] : '0;

  rjec_fault_counters #(
      .NumCounters   (NumCounters),
      .IncrementWidth(1),
      .CounterWidth  (CounterWidth)
  ) u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(increment),
      .clear_i    (counter_clear),
      .count_o    (count)
  );

  // READ DATA
  // The slopes are signed but read back as written, with the upper half zero.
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
      SEL_ID:            read_value = IdValue;
      SEL_VERSION:       read_value = VersionValue;
      SEL_LATENCY:       read_value = LatencyValue;
      SEL_VERTEX_WINDOW: read_value = DataWidth'(config_q.vertex_window);
      SEL_RMIN2:         read_value = DataWidth'(config_q.rmin2);
      SEL_R02:           read_value = DataWidth'(config_q.r02);
      SEL_REGION_EDGE:   read_value = DataWidth'(config_q.region_edge);
      SEL_CENTRAL_A0:    read_value = DataWidth'(config_q.central.a0);
      SEL_CENTRAL_A:     read_value = DataWidth'(unsigned'(config_q.central.a));
      SEL_CENTRAL_P0:    read_value = DataWidth'(config_q.central.p0);
      SEL_CENTRAL_B:     read_value = DataWidth'(unsigned'(config_q.central.b));
      SEL_CENTRAL_CUT:   read_value = DataWidth'(config_q.central.cut);
      SEL_FORWARD_A0:    read_value = DataWidth'(config_q.forward.a0);
      SEL_FORWARD_A:     read_value = DataWidth'(unsigned'(config_q.forward.a));
      SEL_FORWARD_P0:    read_value = DataWidth'(config_q.forward.p0);
      SEL_FORWARD_B:     read_value = DataWidth'(unsigned'(config_q.forward.b));
      SEL_FORWARD_CUT:   read_value = DataWidth'(config_q.forward.cut);
      SEL_COUNTER:       read_value = counter_value;
      default:           read_value = '0;
    endcase
  end

  // APB PORT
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
  `RJEC_ASSERT_KNOWN(FaultsKnown_A, faults_i)
  `RJEC_ASSERT(ConfigHeldWithoutWrite_A, !write_ok |=> $stable(config_q))
  `RJEC_COVER(CounterReadAtIncrement_C, access && select == SEL_COUNTER && |increment)
  `RJEC_COVER(ClearMeetsFault_C, |(counter_clear & increment))

endmodule
