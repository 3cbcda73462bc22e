// APB4 register block, error counters, mode control and table loader.
module rjec_regs
  import rjec_pkg::*;
#(
    parameter bit PileupPresent   = 1'b1,
    parameter bit ResidualPresent = 1'b1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic           [  ApbAddrWidth-1:0] paddr_i,
    input  logic           [              31:0] pwdata_i,
    input  logic           [               3:0] pstrb_i,
    // PPROT is ignored. Only a protocol assertion reads it.
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [               2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [              31:0] prdata_o,
    output logic                                pready_o,
    output logic                                pslverr_o,
    output config_t                             cfg_o,
    output table_req_t                          table_req_o,
    input  logic           [TableDataWidth-1:0] table_rdata_i,
    input  framer_events_t                      events_i,
    input  logic                                event_open_i,
    input  logic                                run_event_open_i,
    input  logic                                run_beat_i
);

  `include "rjec_assert.svh"

  localparam int unsigned DataWidth = 32;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);
  localparam logic [DataWidth-1:0] LatencyValue = DataWidth'({8'(SumLatency), 8'(JetLatency)});

  // Table windows, as entry index widths. Knots and coefficient powers sit in
  // slots of eight per bin or row.
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned EdgeIndexWidth = $clog2(NumEdges);
  localparam int unsigned BinIndexWidth = $clog2(NumBins);
  localparam int unsigned KnotIndexWidth = BinIndexWidth + SlotWidth;
  localparam int unsigned ResidualIndexWidth = $clog2(GridEta * GridLogPt);
  localparam int unsigned CoefIndexWidth = CoefRowWidth + SlotWidth;

  // The END beat reaches the framer output FramerLatency edges after its
  // closing word and the summary leaves SumLatency edges after it. One cycle
  // more puts the rise of CONFIG_ACTIVE two edges after the summary, inside
  // the window of one to four edges.
  localparam int unsigned DrainCycles = SumLatency - FramerLatency + 1;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_BUILD_OPTIONS,
    SEL_LATENCY,
    SEL_CONTROL,
    SEL_STATUS,
    SEL_COUNTER_CLEAR,
    SEL_HT_PT_MIN,
    SEL_HT_ETA_MAX,
    SEL_MHT_PT_MIN,
    SEL_MHT_ETA_MAX,
    SEL_RHO_LIMIT,
    SEL_EVENT_TIMEOUT,
    SEL_COUNTER,
    SEL_TABLE
  } select_e;

  // APB PHASES
  // An access is taken only after its setup phase was seen, so a transfer that
  // was under way when reset was asserted has no effect after release.
  logic setup_q;
  logic access_first;
  logic pready_q;
  logic pslverr_q;
  logic [DataWidth-1:0] prdata_q;
  table_id_e read_table_q;

  assign access_first = psel_i && penable_i && setup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel_i && !penable_i;
    end
  end

  // STATE
  logic mode_q;
  logic config_active_q;
  logic [DrainWidth-1:0] drain_q;
  logic [NumCounters-1:0][CounterWidth-1:0] count_q;
  logic [PtWidth-1:0] ht_pt_min_q;
  logic [EtaWidth-1:0] ht_eta_max_q;
  logic [PtWidth-1:0] mht_pt_min_q;
  logic [EtaWidth-1:0] mht_eta_max_q;
  logic [RhoWidth-1:0] rho_limit_q;
  logic [TimeoutWidth-1:0] event_timeout_q;

  // TABLE DECODE
  logic [ApbAddrWidth-3:0] entry;
  logic edge_hit;
  logic invwidth_hit;
  logic factor_hit;
  logic knot_hit;
  logic residual_hit;
  logic coef_hit;
  table_id_e table_id;
  logic [TableAddrWidth-1:0] table_addr;

  assign entry = paddr_i[ApbAddrWidth-1:2];

  assign edge_hit = paddr_i[ApbAddrWidth-1:EdgeIndexWidth+2]
      == TableEdgeBase[ApbAddrWidth-1:EdgeIndexWidth+2]
      && entry[EdgeIndexWidth-1:0] < EdgeIndexWidth'(NumEdges);
  assign invwidth_hit = paddr_i[ApbAddrWidth-1:BinIndexWidth+2]
      == TableInvWidthBase[ApbAddrWidth-1:BinIndexWidth+2];
  assign factor_hit = PileupPresent
      && paddr_i[ApbAddrWidth-1:BinIndexWidth+2]
      == TableFactorBase[ApbAddrWidth-1:BinIndexWidth+2];
  assign knot_hit = paddr_i[ApbAddrWidth-1:KnotIndexWidth+2]
      == TableKnotBase[ApbAddrWidth-1:KnotIndexWidth+2]
      && entry[SlotWidth-1:0] < SlotWidth'(NumKnots);
  assign residual_hit = ResidualPresent
      && paddr_i[ApbAddrWidth-1:ResidualIndexWidth+2]
      == TableResidualBase[ApbAddrWidth-1:ResidualIndexWidth+2];
  assign coef_hit = paddr_i[ApbAddrWidth-1:CoefIndexWidth+2]
      == TableCoefBase[ApbAddrWidth-1:CoefIndexWidth+2]
      && entry[SlotWidth-1:0] < SlotWidth'(NumCoefs);

  always_comb begin
    table_id   = TBL_NONE;
    table_addr = '0;
    if (edge_hit) begin
      table_id   = TBL_EDGE;
      table_addr = TableAddrWidth'(entry[EdgeIndexWidth-1:0]);
    end else if (invwidth_hit) begin
      table_id   = TBL_INVWIDTH;
      table_addr = TableAddrWidth'(entry[BinIndexWidth-1:0]);
    end else if (factor_hit) begin
      table_id   = TBL_FACTOR;
      table_addr = TableAddrWidth'(entry[BinIndexWidth-1:0]);
    end else if (knot_hit) begin
      table_id   = TBL_KNOT;
      table_addr = TableAddrWidth'(entry[KnotIndexWidth-1:0]);
    end else if (residual_hit) begin
      table_id   = TBL_RESIDUAL;
      table_addr = TableAddrWidth'(entry[ResidualIndexWidth-1:0]);
    end else if (coef_hit) begin
      table_id   = TBL_COEF;
      table_addr = TableAddrWidth'(entry[CoefIndexWidth-1:0]);
    end
  end

  function automatic logic [TableDataWidth-1:0] table_mask(table_id_e id);
    unique case (id)
      TBL_EDGE:     table_mask = TableDataWidth'({EdgeWidth{1'b1}});
      TBL_INVWIDTH: table_mask = TableDataWidth'({InvWidthWidth{1'b1}});
      TBL_FACTOR:   table_mask = TableDataWidth'({FactorWidth{1'b1}});
      TBL_KNOT:     table_mask = TableDataWidth'({KnotWidth{1'b1}});
      TBL_RESIDUAL: table_mask = TableDataWidth'({GridWidth{1'b1}});
      TBL_COEF:     table_mask = TableDataWidth'({CoefWidth{1'b1}});
      default:      table_mask = '0;
    endcase
  endfunction

  // REGISTER DECODE
  select_e select;
  logic [ApbAddrWidth-1:0] word_addr;
  logic [CounterIndexWidth-1:0] counter_index;

  assign word_addr = {entry, 2'b00};
  assign counter_index = entry[CounterIndexWidth-1:0];

  always_comb begin
    unique case (word_addr)
      RegId:           select = SEL_ID;
      RegVersion:      select = SEL_VERSION;
      RegBuildOptions: select = SEL_BUILD_OPTIONS;
      RegLatency:      select = SEL_LATENCY;
      RegControl:      select = SEL_CONTROL;
      RegStatus:       select = SEL_STATUS;
      RegCounterClear: select = SEL_COUNTER_CLEAR;
      RegHtPtMin:      select = SEL_HT_PT_MIN;
      RegHtEtaMax:     select = SEL_HT_ETA_MAX;
      RegMhtPtMin:     select = SEL_MHT_PT_MIN;
      RegMhtEtaMax:    select = SEL_MHT_ETA_MAX;
      RegRhoLimit:     select = SEL_RHO_LIMIT;
      RegEventTimeout: select = SEL_EVENT_TIMEOUT;
      default:         select = SEL_NONE;
    endcase
    if (paddr_i[ApbAddrWidth-1:CounterIndexWidth+2]
        == RegCounterBase[ApbAddrWidth-1:CounterIndexWidth+2]) begin
      select = SEL_COUNTER;
    end
    if (table_id != TBL_NONE) begin
      select = SEL_TABLE;
    end
  end

  // ACCESS CHECKS
  logic misaligned;
  logic read_only;
  logic config_register;
  logic locked;
  logic access_error;
  logic write_ok;
  logic read_ok;

  assign misaligned = paddr_i[1:0] != 2'b00;

  always_comb begin
    read_only = 1'b0;
    config_register = 1'b0;
    unique case (select)
      SEL_ID, SEL_VERSION, SEL_BUILD_OPTIONS, SEL_LATENCY, SEL_STATUS, SEL_COUNTER: begin
        read_only = 1'b1;
      end
      SEL_HT_PT_MIN, SEL_HT_ETA_MAX, SEL_MHT_PT_MIN, SEL_MHT_ETA_MAX, SEL_RHO_LIMIT,
          SEL_EVENT_TIMEOUT: begin
        config_register = 1'b1;
      end
      default: ;
    endcase
  end

  assign locked = !config_active_q && ((select == SEL_TABLE) || (pwrite_i && config_register));

  assign access_error = misaligned
      || (select == SEL_NONE)
      || (pwrite_i && read_only)
      || (pwrite_i && pstrb_i != 4'b1111)
      || locked;

  assign write_ok = access_first && pwrite_i && !access_error;
  assign read_ok = access_first && !pwrite_i && !access_error;

  // TABLE BUS
  logic table_access;

  assign table_access = (write_ok || read_ok) && select == SEL_TABLE;

  always_comb begin
    table_req_o = '0;
    if (table_access) begin
      table_req_o.id = table_id;
      table_req_o.we = pwrite_i;
      table_req_o.re = !pwrite_i;
      table_req_o.addr = table_addr;
      table_req_o.wdata = pwdata_i[TableDataWidth-1:0];
    end
  end

  // REGISTER WRITES
  logic mode_write;
  logic config_write;
  logic [NumCounters-1:0] counter_clear;

  assign mode_write = write_ok && select == SEL_CONTROL;
  assign config_write = write_ok && config_register;
  assign counter_clear = (write_ok && select == SEL_COUNTER_CLEAR) ? pwdata_i[NumCounters-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_pt_min_q <= HtPtMinReset;
      ht_eta_max_q <= HtEtaMaxReset;
      mht_pt_min_q <= MhtPtMinReset;
      mht_eta_max_q <= MhtEtaMaxReset;
      rho_limit_q <= RhoLimitReset;
      event_timeout_q <= EventTimeoutReset;
    end else if (config_write) begin
      unique case (select)
        SEL_HT_PT_MIN:     ht_pt_min_q <= pwdata_i[PtWidth-1:0];
        SEL_HT_ETA_MAX:    ht_eta_max_q <= pwdata_i[EtaWidth-1:0];
        SEL_MHT_PT_MIN:    mht_pt_min_q <= pwdata_i[PtWidth-1:0];
        SEL_MHT_ETA_MAX:   mht_eta_max_q <= pwdata_i[EtaWidth-1:0];
        SEL_RHO_LIMIT:     rho_limit_q <= pwdata_i[RhoWidth-1:0];
        SEL_EVENT_TIMEOUT: event_timeout_q <= pwdata_i[TimeoutWidth-1:0];
        default:           ;
      endcase
    end
  end

  // MODE AND DRAIN
  logic draining;

  assign draining = run_event_open_i || drain_q != '0;

  // The count is also loaded while a run-mode event is open. The draining bit
  // reads the count, not the beat, so it would otherwise drop in the cycle in
  // which the END beat of an event without jets sits in the framer's output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else if (run_event_open_i || run_beat_i) begin
      drain_q <= DrainWidth'(DrainCycles);
    end else if (drain_q != '0) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  // The rise tests the mode held before this edge. A MODE=0 write can meet a
  // run-mode header at its own edge, and the framer shows that event as open
  // only from the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= 1'b0;
      config_active_q <= 1'b1;
    end else begin
      if (mode_write) begin
        mode_q <= pwdata_i[0];
      end
      if (mode_write && pwdata_i[0]) begin
        config_active_q <= 1'b0;
      end else if (!mode_q && !draining) begin
        config_active_q <= 1'b1;
      end
    end
  end

  // ERROR COUNTERS
  // The framer's pulses are registered once more, so a fault of the word
  // sampled at edge t reaches its counter at edge t + 3.
  logic [NumCounters-1:0] event_pulse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_pulse <= '0;
    end else begin
      event_pulse <= events_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumCounters; k++) begin
        if (counter_clear[k]) begin
          count_q[k] <= CounterWidth'(event_pulse[k]);
        end else if (event_pulse[k] && count_q[k] != '1) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end
  end

  // READ DATA
  logic [DataWidth-1:0] read_value;

  always_comb begin
    read_value = '0;
    unique case (select)
      SEL_ID:            read_value = IdValue;
      SEL_VERSION:       read_value = VersionValue;
      SEL_BUILD_OPTIONS: read_value = DataWidth'({ResidualPresent, PileupPresent});
      SEL_LATENCY:       read_value = LatencyValue;
      SEL_CONTROL:       read_value = DataWidth'(mode_q);
      SEL_STATUS:        read_value = DataWidth'({draining, event_open_i, config_active_q});
      SEL_HT_PT_MIN:     read_value = DataWidth'(ht_pt_min_q);
      SEL_HT_ETA_MAX:    read_value = DataWidth'(ht_eta_max_q);
      SEL_MHT_PT_MIN:    read_value = DataWidth'(mht_pt_min_q);
      SEL_MHT_ETA_MAX:   read_value = DataWidth'(mht_eta_max_q);
      SEL_RHO_LIMIT:     read_value = DataWidth'(rho_limit_q);
      SEL_EVENT_TIMEOUT: read_value = DataWidth'(event_timeout_q);
      SEL_COUNTER:       read_value = count_q[counter_index];
      default:           read_value = '0;
    endcase
  end

  // APB RESPONSE
  // Register reads are captured with the write edge. Table data arrives from
  // its owner one cycle later and is merged on the way out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      read_table_q <= TBL_NONE;
    end else begin
      pready_q <= access_first;
      pslverr_q <= access_first && access_error;
      prdata_q <= (read_ok && select != SEL_TABLE) ? read_value : '0;
      read_table_q <= (read_ok && select == SEL_TABLE) ? table_id : TBL_NONE;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q | DataWidth'(table_rdata_i & table_mask(read_table_q));

  // CONFIGURATION OUTPUT
  always_comb begin
    cfg_o.run = mode_q;
    cfg_o.event_timeout = event_timeout_q;
    cfg_o.rho_limit = rho_limit_q;
    cfg_o.ht_pt_min = ht_pt_min_q;
    cfg_o.ht_eta_max = ht_eta_max_q;
    cfg_o.mht_pt_min = mht_pt_min_q;
    cfg_o.mht_eta_max = mht_eta_max_q;
  end

  // ASSERTIONS
  // The shared macros use rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  logic transfer_open;

  assign transfer_open = psel_i && !(penable_i && pready_o);

  `RJEC_ASSERT_KNOWN(ApbSelKnown_A, psel_i)
  `RJEC_ASSERT_KNOWN(ApbEnableKnown_A, penable_i)
  `RJEC_ASSERT_NEVER(ApbEnableWithoutSel_A, penable_i && !psel_i)
  `RJEC_ASSERT(ApbSetupFirst_A, $rose(psel_i) |-> !penable_i)
  `RJEC_ASSERT(ApbAccessFollows_A, transfer_open |=> psel_i && penable_i)
  `RJEC_ASSERT(ApbAddressHeld_A, transfer_open |=> $stable(paddr_i) && $stable(pwrite_i))
  `RJEC_ASSERT(ApbProtHeld_A, transfer_open |=> $stable(pprot_i))
  `RJEC_ASSERT(ApbWriteHeld_A, transfer_open && pwrite_i |=> $stable(pwdata_i) && $stable(pstrb_i))
  `RJEC_ASSERT_NEVER(ReadyOutsideAccess_A, pready_o && !(psel_i && penable_i))
  `RJEC_ASSERT_NEVER(TableWriteAndRead_A, table_req_o.we && table_req_o.re)
  `RJEC_ASSERT_NEVER(TableWhileRunning_A, (table_req_o.we || table_req_o.re) && !config_active_q)
  `RJEC_ASSERT_NEVER(TableIdWithoutAccess_A,
                     (table_req_o.id == TBL_NONE) == (table_req_o.we || table_req_o.re))

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter_checks
    `RJEC_ASSERT(CounterMonotonic_A, !counter_clear[k] |=> count_q[k] >= $past(count_q[k]))
  end

  `RJEC_COVER(ConfigActiveRise_C, $rose(config_active_q))
  `RJEC_COVER(TableWrite_C, table_req_o.we)
  `RJEC_COVER(TableRead_C, table_req_o.re)
  `RJEC_COVER(ClearMeetsIncrement_C, |(counter_clear & event_pulse))

  // verilator lint_on SYNCASYNCNET

endmodule
