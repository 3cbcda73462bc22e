// APB4 register block of the Level-1 menu unit.
`include "rjec_assert.svh"

module rjec_menu_regs
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic         [     AddrWidth-1:0] paddr_i,
    input  logic         [     DataWidth-1:0] pwdata_i,
    input  logic         [   DataWidth/8-1:0] pstrb_i,
    input  logic         [               2:0] pprot_i,
    output logic         [     DataWidth-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    input  menu_faults_t                      faults_i,         // added at the sampling edge
    input  logic                              run_busy_i,       // run-mode work in flight
    output logic                              mode_o,
    output logic                              config_active_o,
    output logic                              run_write_o,      // MODE = 1 at the coming edge
    output logic                              latch_o,          // LATCH at the coming edge
    output cut_t         [       NumCuts-1:0] cuts_o,
    output pair_cond_t   [  NumPairConds-1:0] pair_conds_o,
    output sum_cond_t    [   NumSumConds-1:0] sum_conds_o,
    output algo_t        [      NumAlgos-1:0] algos_o,
    output prescale_t    [      NumAlgos-1:0] prescales_o,
    output algo_bits_t                        final_mask_o,
    output algo_bits_t                        veto_mask_o,
    output logic         [RateIndexWidth-1:0] rate_index_o,     // held through the access
    input  logic         [  CounterWidth-1:0] rate_data_i       // copy of counter rate_index_o
);

  localparam int unsigned WordBytes = DataWidth / 8;
  localparam int unsigned ByteLsbWidth = $clog2(WordBytes);
  localparam int unsigned FaultIndexWidth = $clog2(NumFaultCounters);
  localparam int unsigned SumIndexWidth = $clog2(NumSumConds);
  localparam int unsigned PairIndexWidth = $clog2(NumPairConds);
  localparam int unsigned AlgoIndexWidth = $clog2(NumAlgos);

  // Word offsets inside an algorithm
  localparam int unsigned AlgoTrueWord = 0;
  localparam int unsigned AlgoFalseWord = 1;

  // An array's entry index lies above the stride's bits and the word below them
  localparam int unsigned CutWords = CutEtaWord + 1;
  localparam int unsigned PairWords = PairMassMaxWord + 1;
  localparam int unsigned CutIndexLsb = $clog2(CutStride);
  localparam int unsigned PairIndexLsb = $clog2(PairStride);
  localparam int unsigned AlgoIndexLsb = $clog2(AlgoStride);
  localparam int unsigned CutWordWidth = CutIndexLsb - ByteLsbWidth;
  localparam int unsigned PairWordWidth = PairIndexLsb - ByteLsbWidth;
  localparam int unsigned AlgoWordWidth = AlgoIndexLsb - ByteLsbWidth;

  // FIELDS
  localparam int unsigned ModeBit = 0;  // CONTROL.MODE
  localparam int unsigned ConfigActiveBit = 0;  // STATUS.CONFIG_ACTIVE
  localparam int unsigned LatchBit = 0;
  localparam int unsigned SumQuantityBit = 31;
  localparam int unsigned CutTypeBit = 0;
  localparam int unsigned CutMultiplicityLsb = 8;
  localparam int unsigned CutQualityMaskLsb = 16;
  localparam int unsigned CutQualityValueLsb = 24;
  localparam int unsigned PairCutALsb = 0;
  localparam int unsigned PairCutBLsb = 4;
  localparam int unsigned PairEnablesLsb = 8;
  localparam int unsigned WindowMaxLsb = 16;  // DETA_MAX and DPHI_MAX

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_LATENCY,
    SEL_COUNTER_CLEAR,
    SEL_CONTROL,
    SEL_STATUS,
    SEL_LATCH,
    SEL_FINAL_MASK,
    SEL_VETO_MASK,
    SEL_SUM,
    SEL_COUNTER,
    SEL_CUT,
    SEL_PAIR,
    SEL_ALGO,
    SEL_PRESCALE,
    SEL_RATE
  } select_e;

  // Read mux groups, one per array and one for the rest
  typedef enum logic [2:0] {
    GROUP_MISC,
    GROUP_CUT,
    GROUP_PAIR,
    GROUP_ALGO,
    GROUP_PRESCALE,
    GROUP_RATE
  } group_e;

  typedef struct packed {
    select_e                    select;
    group_e                     group;
    logic                       error;           // refused whatever CONFIG_ACTIVE is
    logic                       config_reg;      // writable only while CONFIG_ACTIVE
    logic [SumIndexWidth-1:0]   sum_index;
    logic [FaultIndexWidth-1:0] counter_index;
    logic [CutIndexWidth-1:0]   cut_index;
    logic [CutWordWidth-1:0]    cut_word;
    logic [PairIndexWidth-1:0]  pair_index;
    logic [PairWordWidth-1:0]   pair_word;
    logic [AlgoIndexWidth-1:0]  algo_index;
    logic [AlgoWordWidth-1:0]   algo_word;
    logic [AlgoIndexWidth-1:0]  prescale_index;
    logic [RateIndexWidth-1:0]  rate_index;
  } decode_t;

  // ADDRESS DECODE
  // Each array is found by its offset from its base. An address below the base
  // wraps to a large offset, and one compare then bounds both ends.
  logic [AddrWidth-1:0] word_addr;
  logic [AddrWidth-1:0] sum_offset;
  logic [AddrWidth-1:0] counter_offset;
  logic [AddrWidth-1:0] cut_offset;
  logic [AddrWidth-1:0] pair_offset;
  logic [AddrWidth-1:0] algo_offset;
  logic [AddrWidth-1:0] prescale_offset;
  logic [AddrWidth-1:0] rate_offset;
  logic sum_hit;
  logic counter_hit;
  logic cut_hit;
  logic pair_hit;
  logic algo_hit;
  logic prescale_hit;
  logic rate_hit;
  select_e select;
  decode_t decode_d;

  assign word_addr = {paddr_i[AddrWidth-1:ByteLsbWidth], ByteLsbWidth'(0)};
  assign sum_offset = word_addr - AddrSumCond0;
  assign counter_offset = word_addr - AddrCounter0;
  assign cut_offset = word_addr - AddrCut0;
  assign pair_offset = word_addr - AddrPair0;
  assign algo_offset = word_addr - AddrAlgo0;
  assign prescale_offset = word_addr - AddrPrescale0;
  assign rate_offset = word_addr - AddrRate0;

  assign sum_hit = sum_offset < AddrWidth'(NumSumConds * WordBytes);
  assign counter_hit = counter_offset < AddrWidth'(NumFaultCounters * WordBytes);
  assign cut_hit = cut_offset < AddrWidth'(NumCuts * CutStride)
      && cut_offset[ByteLsbWidth+:CutWordWidth] < CutWordWidth'(CutWords);
  assign pair_hit = pair_offset < AddrWidth'(NumPairConds * PairStride)
      && pair_offset[ByteLsbWidth+:PairWordWidth] < PairWordWidth'(PairWords);
  assign algo_hit = algo_offset < AddrWidth'(NumAlgos * AlgoStride);
  assign prescale_hit = prescale_offset < AddrWidth'(NumAlgos * WordBytes);
  assign rate_hit = rate_offset < AddrWidth'(NumRates * WordBytes);

  always_comb begin
    unique case (word_addr)
      AddrId:           select = SEL_ID;
      AddrVersion:      select = SEL_VERSION;
      AddrLatency:      select = SEL_LATENCY;
      AddrCounterClear: select = SEL_COUNTER_CLEAR;
      AddrControl:      select = SEL_CONTROL;
      AddrStatus:       select = SEL_STATUS;
      AddrLatch:        select = SEL_LATCH;
      AddrFinalMask:    select = SEL_FINAL_MASK;
      AddrVetoMask:     select = SEL_VETO_MASK;
      default:          select = SEL_NONE;
    endcase
    if (sum_hit) begin
      select = SEL_SUM;
    end
    if (counter_hit) begin
      select = SEL_COUNTER;
    end
    if (cut_hit) begin
      select = SEL_CUT;
    end
    if (pair_hit) begin
      select = SEL_PAIR;
    end
    if (algo_hit) begin
      select = SEL_ALGO;
    end
    if (prescale_hit) begin
      select = SEL_PRESCALE;
    end
    if (rate_hit) begin
      select = SEL_RATE;
    end
  end

  // ACCESS CHECKS
  // Everything but the CONFIG_ACTIVE rule is decided here from PADDR, PWRITE
  // and PSTRB, which APB holds from the setup phase to the end of the access.
  // The rule itself reads the CONFIG_ACTIVE register in the access cycle.
  logic misaligned;
  logic read_only;

  assign misaligned = paddr_i[ByteLsbWidth-1:0] != '0;
  assign read_only = select inside {SEL_ID, SEL_VERSION, SEL_LATENCY, SEL_STATUS, SEL_COUNTER,
                                    SEL_RATE};

  always_comb begin
    decode_d = '0;
    decode_d.select = select;
    unique case (select)
      SEL_CUT:      decode_d.group = GROUP_CUT;
      SEL_PAIR:     decode_d.group = GROUP_PAIR;
      SEL_ALGO:     decode_d.group = GROUP_ALGO;
      SEL_PRESCALE: decode_d.group = GROUP_PRESCALE;
      SEL_RATE:     decode_d.group = GROUP_RATE;
      default:      decode_d.group = GROUP_MISC;
    endcase
    decode_d.error = misaligned || select == SEL_NONE || (pwrite_i && read_only)
        || (pwrite_i && pstrb_i != '1);
    decode_d.config_reg = select inside {SEL_FINAL_MASK, SEL_VETO_MASK, SEL_SUM, SEL_CUT,
                                         SEL_PAIR, SEL_ALGO, SEL_PRESCALE};

    // Indexes stay zero outside their array, so rate_index_o is always in range
    if (sum_hit) begin
      decode_d.sum_index = sum_offset[ByteLsbWidth+:SumIndexWidth];
    end
    if (counter_hit) begin
      decode_d.counter_index = counter_offset[ByteLsbWidth+:FaultIndexWidth];
    end
    if (cut_hit) begin
      decode_d.cut_index = cut_offset[CutIndexLsb+:CutIndexWidth];
      decode_d.cut_word  = cut_offset[ByteLsbWidth+:CutWordWidth];
    end
    if (pair_hit) begin
      decode_d.pair_index = pair_offset[PairIndexLsb+:PairIndexWidth];
      decode_d.pair_word  = pair_offset[ByteLsbWidth+:PairWordWidth];
    end
    if (algo_hit) begin
      decode_d.algo_index = algo_offset[AlgoIndexLsb+:AlgoIndexWidth];
      decode_d.algo_word  = algo_offset[ByteLsbWidth+:AlgoWordWidth];
    end
    if (prescale_hit) begin
      decode_d.prescale_index = prescale_offset[ByteLsbWidth+:AlgoIndexWidth];
    end
    if (rate_hit) begin
      decode_d.rate_index = rate_offset[ByteLsbWidth+:RateIndexWidth];
    end
  end

  // DECODE REGISTER
  // It loads in the setup phase only. The rate index then rests between
  // transfers and holds the transfer's own index through the access.
  decode_t decode_q;
  logic config_active_q;
  logic access_error;
  logic access;
  logic write_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
    end else if (psel_i && !penable_i) begin
      decode_q <= decode_d;
    end
  end

  assign access_error = decode_q.error || (pwrite_i && decode_q.config_reg && !config_active_q);
  assign rate_index_o = decode_q.rate_index;

  // WRITE STROBES
  logic mode_write;
  logic run_write;
  logic latch_write;
  logic clear_write;
  logic final_mask_write;
  logic veto_mask_write;
  logic sum_write;
  logic cut_write;
  logic pair_write;
  logic algo_write;
  logic prescale_write;

  assign mode_write = write_ok && decode_q.select == SEL_CONTROL;
  assign run_write = mode_write && pwdata_i[ModeBit];
  assign latch_write = write_ok && decode_q.select == SEL_LATCH && pwdata_i[LatchBit];
  assign clear_write = write_ok && decode_q.select == SEL_COUNTER_CLEAR;
  assign final_mask_write = write_ok && decode_q.select == SEL_FINAL_MASK;
  assign veto_mask_write = write_ok && decode_q.select == SEL_VETO_MASK;
  assign sum_write = write_ok && decode_q.select == SEL_SUM;
  assign cut_write = write_ok && decode_q.select == SEL_CUT;
  assign pair_write = write_ok && decode_q.select == SEL_PAIR;
  assign algo_write = write_ok && decode_q.select == SEL_ALGO;
  assign prescale_write = write_ok && decode_q.select == SEL_PRESCALE;

  assign run_write_o = run_write;
  assign latch_o = latch_write;

  // MODE
  logic mode_q;
  logic config_active_d;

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

  // MASKS AND SUM CONDITIONS
  algo_bits_t final_mask_q;
  algo_bits_t veto_mask_q;
  sum_cond_t [NumSumConds-1:0] sum_conds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_mask_q <= '0;
      veto_mask_q  <= '0;
      sum_conds_q  <= '0;
    end else begin
      if (final_mask_write) begin
        final_mask_q <= pwdata_i[NumAlgos-1:0];
      end
      if (veto_mask_write) begin
        veto_mask_q <= pwdata_i[NumAlgos-1:0];
      end
      if (sum_write) begin
        sum_conds_q[decode_q.sum_index].mht       <= pwdata_i[SumQuantityBit];
        sum_conds_q[decode_q.sum_index].threshold <= pwdata_i[SumWidth-1:0];
      end
    end
  end

  // OBJECT CUTS
  // A write replaces the fields of its word and keeps the rest of the entry,
  // which comes from the read mux of the same decode.
  cut_t [NumCuts-1:0] cuts_q;
  cut_t cut_read;
  cut_t cut_next;

  assign cut_read = cuts_q[decode_q.cut_index];

  always_comb begin
    cut_next = cut_read;
    unique case (decode_q.cut_word)
      CutWordWidth'(CutCtrlWord): begin
        cut_next.cut_type      = cut_type_e'(pwdata_i[CutTypeBit]);
        cut_next.multiplicity  = pwdata_i[CutMultiplicityLsb+:MultiplicityWidth];
        cut_next.quality_mask  = pwdata_i[CutQualityMaskLsb+:QualityWidth];
        cut_next.quality_value = pwdata_i[CutQualityValueLsb+:QualityWidth];
      end
      CutWordWidth'(CutPtWord): cut_next.pt_min = pwdata_i[PtWidth-1:0];
      CutWordWidth'(CutEtaWord): cut_next.eta_max = pwdata_i[AbsEtaWidth-1:0];
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cuts_q <= '0;
    end else if (cut_write) begin
      cuts_q[decode_q.cut_index] <= cut_next;
    end
  end

  // PAIR CONDITIONS
  pair_cond_t [NumPairConds-1:0] pair_conds_q;
  pair_cond_t pair_read;
  pair_cond_t pair_next;

  assign pair_read = pair_conds_q[decode_q.pair_index];

  always_comb begin
    pair_next = pair_read;
    unique case (decode_q.pair_word)
      PairWordWidth'(PairCtrlWord): begin
        pair_next.cut_a   = pwdata_i[PairCutALsb+:CutIndexWidth];
        pair_next.cut_b   = pwdata_i[PairCutBLsb+:CutIndexWidth];
        pair_next.enables = pwdata_i[PairEnablesLsb+:$bits(window_enables_t)];
      end
      PairWordWidth'(PairDetaWord): begin
        pair_next.deta_min = pwdata_i[DetaWidth-1:0];
        pair_next.deta_max = pwdata_i[WindowMaxLsb+:DetaWidth];
      end
      PairWordWidth'(PairDphiWord): begin
        pair_next.dphi_min = pwdata_i[DphiWidth-1:0];
        pair_next.dphi_max = pwdata_i[WindowMaxLsb+:DphiWidth];
      end
      PairWordWidth'(PairDr2MinWord): pair_next.dr2_min = pwdata_i[Dr2Width-1:0];
      PairWordWidth'(PairDr2MaxWord): pair_next.dr2_max = pwdata_i[Dr2Width-1:0];
      PairWordWidth'(PairMassMinWord): pair_next.mass_min = pwdata_i[MassWidth-1:0];
      PairWordWidth'(PairMassMaxWord): pair_next.mass_max = pwdata_i[MassWidth-1:0];
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_conds_q <= '0;
    end else if (pair_write) begin
      pair_conds_q[decode_q.pair_index] <= pair_next;
    end
  end

  // ALGORITHMS AND PRESCALES
  algo_t [NumAlgos-1:0] algos_q;
  algo_t algo_read;
  algo_t algo_next;
  prescale_t [NumAlgos-1:0] prescales_q;

  assign algo_read = algos_q[decode_q.algo_index];

  always_comb begin
    algo_next = algo_read;
    unique case (decode_q.algo_word)
      AlgoWordWidth'(AlgoTrueWord): algo_next.true_mask = pwdata_i[NumConds-1:0];
      AlgoWordWidth'(AlgoFalseWord): algo_next.false_mask = pwdata_i[NumConds-1:0];
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      algos_q <= '0;
    end else if (algo_write) begin
      algos_q[decode_q.algo_index] <= algo_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescales_q <= '0;
    end else if (prescale_write) begin
      prescales_q[decode_q.prescale_index] <= pwdata_i[PrescaleWidth-1:0];
    end
  end

  assign cuts_o = cuts_q;
  assign pair_conds_o = pair_conds_q;
  assign sum_conds_o = sum_conds_q;
  assign algos_o = algos_q;
  assign prescales_o = prescales_q;
  assign final_mask_o = final_mask_q;
  assign veto_mask_o = veto_mask_q;

  // FAULT COUNTERS
  logic [NumFaultCounters-1:0] increment;
  logic [NumFaultCounters-1:0] counter_clear;
  logic [NumFaultCounters-1:0][CounterWidth-1:0] count;

  assign increment = faults_i;
  assign counter_clear = clear_write ? pwdata_i[NumFaultCounters-1:0] : '0;

  rjec_fault_counters #(
      .NumCounters   (NumFaultCounters),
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
  // Every group selects among registers with the registered decode. The rate
  // copy comes from the rate counters' own mux, addressed by rate_index_o, and
  // meets only the final group select, because that path is the longest.
  sum_cond_t sum_read;
  logic [CounterWidth-1:0] counter_value;
  logic [DataWidth-1:0] misc_value;
  logic [DataWidth-1:0] cut_value;
  logic [DataWidth-1:0] pair_value;
  logic [DataWidth-1:0] algo_value;
  logic [DataWidth-1:0] prescale_value;
  logic [DataWidth-1:0] read_value;

  assign sum_read = sum_conds_q[decode_q.sum_index];
  assign prescale_value = DataWidth'(prescales_q[decode_q.prescale_index]);

  always_comb begin
    counter_value = '0;
    for (int unsigned k = 0; k < NumFaultCounters; k++) begin
      if (decode_q.counter_index == FaultIndexWidth'(k)) begin
        counter_value = count[k];
      end
    end
  end

  // Registers outside the arrays
  always_comb begin
    misc_value = '0;
    unique case (decode_q.select)
      SEL_ID:         misc_value = IdValue;
      SEL_VERSION:    misc_value = VersionValue;
      SEL_LATENCY:    misc_value = LatencyValue;
      SEL_CONTROL:    misc_value[ModeBit] = mode_q;
      SEL_STATUS:     misc_value[ConfigActiveBit] = config_active_q;
      SEL_FINAL_MASK: misc_value[NumAlgos-1:0] = final_mask_q;
      SEL_VETO_MASK:  misc_value[NumAlgos-1:0] = veto_mask_q;
      SEL_SUM: begin
        misc_value[SumQuantityBit] = sum_read.mht;
        misc_value[SumWidth-1:0]   = sum_read.threshold;
      end
      SEL_COUNTER:    misc_value = counter_value;
      default:        misc_value = '0;
    endcase
  end

  // Cuts
  always_comb begin
    cut_value = '0;
    unique case (decode_q.cut_word)
      CutWordWidth'(CutCtrlWord): begin
        cut_value[CutTypeBit] = cut_read.cut_type;
        cut_value[CutMultiplicityLsb+:MultiplicityWidth] = cut_read.multiplicity;
        cut_value[CutQualityMaskLsb+:QualityWidth] = cut_read.quality_mask;
        cut_value[CutQualityValueLsb+:QualityWidth] = cut_read.quality_value;
      end
      CutWordWidth'(CutPtWord): cut_value[PtWidth-1:0] = cut_read.pt_min;
      CutWordWidth'(CutEtaWord): cut_value[AbsEtaWidth-1:0] = cut_read.eta_max;
      default: ;
    endcase
  end

  // Pair conditions
  always_comb begin
    pair_value = '0;
    unique case (decode_q.pair_word)
      PairWordWidth'(PairCtrlWord): begin
        pair_value[PairCutALsb+:CutIndexWidth] = pair_read.cut_a;
        pair_value[PairCutBLsb+:CutIndexWidth] = pair_read.cut_b;
        pair_value[PairEnablesLsb+:$bits(window_enables_t)] = pair_read.enables;
      end
      PairWordWidth'(PairDetaWord): begin
        pair_value[DetaWidth-1:0] = pair_read.deta_min;
        pair_value[WindowMaxLsb+:DetaWidth] = pair_read.deta_max;
      end
      PairWordWidth'(PairDphiWord): begin
        pair_value[DphiWidth-1:0] = pair_read.dphi_min;
        pair_value[WindowMaxLsb+:DphiWidth] = pair_read.dphi_max;
      end
      PairWordWidth'(PairDr2MinWord): pair_value[Dr2Width-1:0] = pair_read.dr2_min;
      PairWordWidth'(PairDr2MaxWord): pair_value[Dr2Width-1:0] = pair_read.dr2_max;
      PairWordWidth'(PairMassMinWord): pair_value[MassWidth-1:0] = pair_read.mass_min;
      PairWordWidth'(PairMassMaxWord): pair_value[MassWidth-1:0] = pair_read.mass_max;
      default: ;
    endcase
  end

  // Algorithms
  always_comb begin
    algo_value = '0;
    unique case (decode_q.algo_word)
      AlgoWordWidth'(AlgoTrueWord): algo_value[NumConds-1:0] = algo_read.true_mask;
      AlgoWordWidth'(AlgoFalseWord): algo_value[NumConds-1:0] = algo_read.false_mask;
      default: ;
    endcase
  end

  always_comb begin
    unique case (decode_q.group)
      GROUP_CUT:      read_value = cut_value;
      GROUP_PAIR:     read_value = pair_value;
      GROUP_ALGO:     read_value = algo_value;
      GROUP_PRESCALE: read_value = prescale_value;
      GROUP_RATE:     read_value = rate_data_i;
      default:        read_value = misc_value;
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
  typedef struct packed {
    algo_bits_t                    final_mask;
    algo_bits_t                    veto_mask;
    sum_cond_t [NumSumConds-1:0]   sum_conds;
    cut_t [NumCuts-1:0]            cuts;
    pair_cond_t [NumPairConds-1:0] pair_conds;
    algo_t [NumAlgos-1:0]          algos;
    prescale_t [NumAlgos-1:0]      prescales;
  } config_image_t;

  config_image_t config_image;

  assign config_image = {
    final_mask_q, veto_mask_q, sum_conds_q, cuts_q, pair_conds_q, algos_q, prescales_q
  };

  `RJEC_ASSERT_KNOWN(FaultsKnown_A, faults_i)
  `RJEC_ASSERT_KNOWN(RunBusyKnown_A, run_busy_i)
  `RJEC_ASSERT_NEVER(ConfigActiveInRunMode_A, config_active_q && mode_q)
  `RJEC_ASSERT(ConfigActiveRises_A, !mode_q && !run_busy_i && !run_write |=> config_active_q)
  `RJEC_ASSERT(RunWriteClearsConfig_A, run_write |=> mode_q && !config_active_q)
  `RJEC_ASSERT(DecodeHeld_A, access |-> decode_q == decode_d)
  `RJEC_ASSERT(ConfigHeldOutsideConfig_A, !config_active_q |=> $stable(config_image))

  `RJEC_COVER(ConfigWaitsOnBusy_C, !mode_q && !config_active_q && run_busy_i)
  `RJEC_COVER(ConfigActiveRises_C, !config_active_q && config_active_d)
  `RJEC_COVER(ConfigWriteRefused_C, access && pwrite_i && decode_q.config_reg && !config_active_q)
  `RJEC_COVER(ConfigReadInRun_C, access && !pwrite_i && decode_q.config_reg && !config_active_q)
  `RJEC_COVER(RunWriteWhileBusy_C, run_write && run_busy_i)
  `RJEC_COVER(LatchWrite_C, latch_write)
  `RJEC_COVER(RateRead_C, access && !pwrite_i && decode_q.group == GROUP_RATE && !access_error)
  `RJEC_COVER(CounterReadAtIncrement_C, access && decode_q.select == SEL_COUNTER && |increment)
  `RJEC_COVER(ClearMeetsFault_C, |(counter_clear & increment))

endmodule
