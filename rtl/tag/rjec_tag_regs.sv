// APB4 register block of the jet tagger.
`include "rjec_assert.svh"

module rjec_tag_regs
  import rjec_tag_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic           [       AddrWidth-1:0] paddr_i,
    input  logic           [       DataWidth-1:0] pwdata_i,
    input  logic           [     DataWidth/8-1:0] pstrb_i,
    input  logic           [                 2:0] pprot_i,
    output logic           [       DataWidth-1:0] prdata_o,
    output logic                                  pready_o,
    output logic                                  pslverr_o,
    input  tag_faults_t                           faults_i,
    input  logic                                  run_busy_i,         // run-mode work in flight
    output logic                                  mode_o,
    output logic                                  config_active_o,
    output logic signed    [       BiasWidth-1:0] bias_o,
    output working_point_t [NumWorkingPoints-1:0] working_points_o,
    output table_write_t                          table_write_o,
    output table_addr_t                           table_read_addr_o,
    input  logic           [  TableDataWidth-1:0] table_read_data_i
);

  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);
  localparam int unsigned WorkingPointIndexWidth = $clog2(NumWorkingPoints);
  localparam int unsigned WordBytes = DataWidth / 8;
  localparam int unsigned ByteLsbWidth = $clog2(WordBytes);
  localparam int unsigned ModeBit = 0;  // CONTROL.MODE

  // Table windows: bits 13:12 pick the window, 11:6 the tree and 5:2 the entry.
  localparam int unsigned EntryLsb = 2;
  localparam int unsigned TreeLsb = EntryLsb + EntryWidth;
  localparam int unsigned WindowLsb = TreeLsb + TreeWidth;
  localparam int unsigned LeafBit = WindowLsb + 1;
  localparam logic [EntryWidth-1:0] UnmappedNode = EntryWidth'(NodesPerTree);

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_LATENCY,
    SEL_COUNTER_CLEAR,
    SEL_CONTROL,
    SEL_STATUS,
    SEL_BIAS,
    SEL_WORKING_POINT,
    SEL_COUNTER,
    SEL_NODE,
    SEL_LEAF
  } select_e;

  // ADDRESS DECODE
  select_e select_d;
  logic [AddrWidth-1:0] word_addr;
  logic [CounterIndexWidth-1:0] counter_index_d;
  logic counter_hit;
  logic [WorkingPointIndexWidth-1:0] working_point_index_d;
  logic working_point_hit;
  logic [AddrWidth-WindowLsb-1:0] window;
  table_addr_t table_addr;
  logic node_hit;
  logic leaf_hit;

  assign word_addr = {paddr_i[AddrWidth-1:ByteLsbWidth], ByteLsbWidth'(0)};
  assign counter_index_d = paddr_i[CounterIndexWidth+ByteLsbWidth-1:ByteLsbWidth];
  assign counter_hit = paddr_i[AddrWidth-1:CounterIndexWidth+ByteLsbWidth]
      == AddrCounter0[AddrWidth-1:CounterIndexWidth+ByteLsbWidth]
      && counter_index_d < CounterIndexWidth'(NumCounters);

  always_comb begin
    working_point_index_d = '0;
    working_point_hit     = 1'b0;
    for (int unsigned k = 0; k < NumWorkingPoints; k++) begin
      if (word_addr == AddrWorkingPoint0 + AddrWidth'(WordBytes * k)) begin
        working_point_index_d = WorkingPointIndexWidth'(k);
        working_point_hit     = 1'b1;
      end
    end
  end

  assign window = paddr_i[AddrWidth-1:WindowLsb];
  assign table_addr.leaf = paddr_i[LeafBit];
  assign table_addr.tree = paddr_i[TreeLsb+:TreeWidth];
  assign table_addr.entry = paddr_i[EntryLsb+:EntryWidth];
  assign node_hit = window == AddrNodeBase[AddrWidth-1:WindowLsb]
      && table_addr.entry != UnmappedNode;
  assign leaf_hit = window == AddrLeafBase[AddrWidth-1:WindowLsb];

  always_comb begin
    unique case (word_addr)
      AddrId:           select_d = SEL_ID;
      AddrVersion:      select_d = SEL_VERSION;
      AddrLatency:      select_d = SEL_LATENCY;
      AddrCounterClear: select_d = SEL_COUNTER_CLEAR;
      AddrControl:      select_d = SEL_CONTROL;
      AddrStatus:       select_d = SEL_STATUS;
      AddrBias:         select_d = SEL_BIAS;
      default:          select_d = SEL_NONE;
    endcase
    if (working_point_hit) begin
      select_d = SEL_WORKING_POINT;
    end
    if (counter_hit) begin
      select_d = SEL_COUNTER;
    end
    if (node_hit) begin
      select_d = SEL_NODE;
    end
    if (leaf_hit) begin
      select_d = SEL_LEAF;
    end
  end

  // ACCESS CHECKS
  // The checks on PADDR, PWRITE and PSTRB are registered at every edge with
  // the select, to keep the address decode off the read-data path. APB holds
  // these inputs from the setup phase to the end of the access, so the access
  // edge finds them decoded. The configuration rule reads the CONFIG_ACTIVE
  // register at the access edge, so an access at the edge where it rises is
  // still refused.
  logic misaligned;
  logic read_only;
  logic decode_error;
  logic config_only_d;
  logic config_active_q;
  logic access_error;
  logic access;
  logic write_ok;

  assign misaligned = paddr_i[ByteLsbWidth-1:0] != '0;
  assign read_only = select_d inside {SEL_ID, SEL_VERSION, SEL_LATENCY, SEL_STATUS, SEL_COUNTER};
  assign config_only_d = select_d inside {SEL_BIAS, SEL_WORKING_POINT, SEL_NODE, SEL_LEAF};

  assign decode_error = misaligned
      || select_d == SEL_NONE
      || (pwrite_i && read_only)
      || (pwrite_i && pstrb_i != '1);

  // DECODE REGISTERS
  select_e select_q;
  logic [CounterIndexWidth-1:0] counter_index_q;
  logic [WorkingPointIndexWidth-1:0] working_point_index_q;
  logic decode_error_q;
  logic config_only_q;
  logic table_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q              <= SEL_NONE;
      counter_index_q       <= '0;
      working_point_index_q <= '0;
      decode_error_q        <= 1'b1;
      config_only_q         <= 1'b0;
    end else begin
      select_q              <= select_d;
      counter_index_q       <= counter_index_d;
      working_point_index_q <= working_point_index_d;
      decode_error_q        <= decode_error;
      config_only_q         <= config_only_d;
    end
  end

  assign table_hit = select_q inside {SEL_NODE, SEL_LEAF};
  assign access_error = decode_error_q || (config_only_q && !config_active_q);

  // MODE
  logic mode_q;
  logic mode_write;
  logic run_write;
  logic config_active_d;

  assign mode_write = write_ok && select_q == SEL_CONTROL;
  assign run_write  = mode_write && pwdata_i[ModeBit];

  always_comb begin
    config_active_d = config_active_q;
    if (run_write) begin
      config_active_d = 1'b0;
    end else if (!mode_q && !run_busy_i) begin
      config_active_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q          <= 1'b0;
      config_active_q <= 1'b1;
    end else begin
      if (mode_write) begin
        mode_q <= pwdata_i[ModeBit];
      end
      config_active_q <= config_active_d;
    end
  end

  assign mode_o = mode_q;
  assign config_active_o = config_active_q;

  // SCORING REGISTERS
  logic signed [BiasWidth-1:0] bias_q;
  working_point_t [NumWorkingPoints-1:0] working_points_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_q           <= '0;
      working_points_q <= '0;
    end else if (write_ok && select_q == SEL_BIAS) begin
      bias_q <= signed'(pwdata_i[BiasWidth-1:0]);
    end else if (write_ok && select_q == SEL_WORKING_POINT) begin
      for (int unsigned k = 0; k < NumWorkingPoints; k++) begin
        if (working_point_index_q == WorkingPointIndexWidth'(k)) begin
          working_points_q[k] <= signed'(pwdata_i[ScoreWidth-1:0]);
        end
      end
    end
  end

  assign bias_o = bias_q;
  assign working_points_o = working_points_q;

  // TABLE BUS
  // The read address follows paddr_i at every edge, so it holds the transfer's
  // table address through the access cycle and the forest's read data arrives
  // in time for the response register.
  table_addr_t table_read_addr_q;
  table_write_t table_write_d;
  table_write_t table_write_q;
  node_t node_write;

  assign node_write.feature   = pwdata_i[NodeFeatureLsb+:FeatureIndexWidth];
  assign node_write.threshold = signed'(pwdata_i[ThresholdWidth-1:0]);

  always_comb begin
    table_write_d       = '0;
    table_write_d.valid = write_ok && table_hit;
    table_write_d.addr  = table_addr;
    if (select_q == SEL_LEAF) begin
      table_write_d.data = TableDataWidth'(pwdata_i[LeafWidth-1:0]);
    end else begin
      table_write_d.data = node_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_addr_q <= '0;
      table_write_q     <= '0;
    end else begin
      table_read_addr_q <= table_addr;
      table_write_q     <= table_write_d;
    end
  end

  assign table_read_addr_o = table_read_addr_q;
  assign table_write_o = table_write_q;

  // FAULT COUNTERS
  // The front delays its pulses so that a fault is added at the edge that
  // samples it. The fields of tag_faults_t are in counter order.
  logic [NumCounters-1:0] increment;
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0][CounterWidth-1:0] count;

  assign increment = faults_i;
  assign counter_clear = write_ok && select_q == SEL_COUNTER_CLEAR ? pwdata_i[NumCounters-1:0] : '0;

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
  // The table data comes straight from the forest's read mux and meets only
  // the final select here, because that path is the longest of the block.
  node_t node_read;
  logic [DataWidth-1:0] node_value;
  logic [DataWidth-1:0] leaf_value;
  logic [CounterWidth-1:0] counter_value;
  working_point_t working_point_value;
  logic [DataWidth-1:0] register_value;
  logic [DataWidth-1:0] read_value;

  assign node_read = table_read_data_i;

  always_comb begin
    node_value = '0;
    node_value[NodeFeatureLsb+:FeatureIndexWidth] = node_read.feature;
    node_value[ThresholdWidth-1:0] = unsigned'(node_read.threshold);
  end

  assign leaf_value = DataWidth'(table_read_data_i[LeafWidth-1:0]);

  always_comb begin
    counter_value = '0;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      if (counter_index_q == CounterIndexWidth'(k)) begin
        counter_value = count[k];
      end
    end
  end

  always_comb begin
    working_point_value = '0;
    for (int unsigned k = 0; k < NumWorkingPoints; k++) begin
      if (working_point_index_q == WorkingPointIndexWidth'(k)) begin
        working_point_value = working_points_q[k];
      end
    end
  end

  always_comb begin
    unique case (select_q)
      SEL_ID:            register_value = IdValue;
      SEL_VERSION:       register_value = VersionValue;
      SEL_LATENCY:       register_value = LatencyValue;
      SEL_CONTROL:       register_value = DataWidth'(mode_q);
      SEL_STATUS:        register_value = DataWidth'(config_active_q);
      SEL_BIAS:          register_value = DataWidth'(unsigned'(bias_q));
      SEL_WORKING_POINT: register_value = DataWidth'(unsigned'(working_point_value));
      SEL_COUNTER:       register_value = counter_value;
      default:           register_value = '0;
    endcase
  end

  always_comb begin
    unique case (select_q)
      SEL_NODE: read_value = node_value;
      SEL_LEAF: read_value = leaf_value;
      default:  read_value = register_value;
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
  `RJEC_ASSERT_KNOWN(RunBusyKnown_A, run_busy_i)
  `RJEC_ASSERT_NEVER(ConfigActiveInRunMode_A, config_active_q && mode_q)
  `RJEC_ASSERT(ConfigActiveRises_A, !mode_q && !run_busy_i && !run_write |=> config_active_q)
  `RJEC_ASSERT_NEVER(TableWriteOutsideConfig_A, table_write_q.valid && !config_active_q)
  `RJEC_ASSERT(TableAddressHeld_A, access && table_hit |-> table_read_addr_q == table_addr)
  // verilog_format: off (Verible wraps inside $stable here)
  `RJEC_ASSERT(ScoringHeldOutsideConfig_A,
               !config_active_q |=> $stable(bias_q) && $stable(working_points_q))
  // verilog_format: on

  `RJEC_COVER(ConfigWaitsOnBusy_C, !mode_q && !config_active_q && run_busy_i)
  `RJEC_COVER(ConfigActiveRises_C, !config_active_q && config_active_d)
  `RJEC_COVER(RunWriteWhileBusy_C, run_write && run_busy_i)
  `RJEC_COVER(ConfigAccessRefused_C, access && config_only_q && !config_active_q)
  `RJEC_COVER(TableReadBack_C, access && !pwrite_i && table_hit && !access_error)
  `RJEC_COVER(TableWrite_C, table_write_q.valid)
  `RJEC_COVER(CounterReadAtIncrement_C, access && select_q == SEL_COUNTER && |increment)
  `RJEC_COVER(ClearMeetsFault_C, |(counter_clear & increment))

endmodule
