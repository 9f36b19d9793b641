// APB4 registers, slot configuration and counters
//
// Every transfer completes without wait states. The read data and the error flag are
// registered in the cycle before the transfer completes (the setup phase), so a read
// returns the register contents of that cycle, and a write takes effect at the end of
// its access phase. The slot configuration lives in hnd_csr_bank, which copies the
// shadow into the active bank at a turn start with a commit pending.
module hnd_csr
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines,
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // Configuration
    input  logic  turn_start_i,
    output ctrl_t ctrl_o,
    output bank_t bank_o,

    // Status
    input logic                       turn_active_i,
    input logic                       walking_i,
    input logic                       in_flight_i,
    input logic                       ingest_half_i,
    input logic        [SlotNumW-1:0] slot_count_i,
    input logic                       slot_stats_valid_i,
    input slot_stats_t                slot_stats_i,
    input logic        [RingIdxW-1:0] desc_wr_idx_i,
    input logic        [RingIdxW-1:0] stat_wr_idx_i,

    // Events
    input logic evt_framing_err_i,
    input logic evt_strobe_err_i,
    input logic evt_slot_lost_i,
    input logic evt_overrun_i,
    input logic evt_desc_ovf_i,
    input logic evt_stat_ovf_i,
    input logic evt_bus_err_i,
    input logic evt_slot_done_i,
    input logic evt_desc_written_i,

    output logic irq_o
);

  `include "hnd_assert.svh"

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned ErrCountW = 32;
  localparam int unsigned BaseHiW = AxiAddrW - ApbDataW;

  // Decoder-dependent reset values, to be fixed by the decoder specification
  localparam logic [PmW-1:0] MarginThreshReset = 12'd0;
  localparam mstop_table_t MstopTableReset = '{default: 12'hFFF};

  // Field positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlEtEnableBit = 1;
  localparam int unsigned CommitBit = 0;
  localparam int unsigned BusErrBit = 0;
  localparam int unsigned StatusTurnBit = 0;
  localparam int unsigned StatusWalkBit = 1;
  localparam int unsigned StatusFlightBit = 2;
  localparam int unsigned StatusHalfBit = 3;
  localparam int unsigned BuildEnginesLsb = 0;
  localparam int unsigned BuildFastBit = 4;
  localparam int unsigned BuildEarlyBit = 5;
  localparam int unsigned BuildNLogLsb = 8;

  // Error counters
  typedef enum logic [2:0] {
    ErrFraming  = 3'd0,
    ErrStrobe   = 3'd1,
    ErrDescOvf  = 3'd2,
    ErrStatOvf  = 3'd3,
    ErrBus      = 3'd4,
    ErrSlotLost = 3'd5
  } err_e;
  localparam int unsigned NumErrCounters = 6;

  typedef logic [ApbDataW-1:0] word_t;

  function automatic word_t merge(word_t old, word_t wdata, logic [StrbW-1:0] strb);
    word_t merged;
    for (int b = 0; b < StrbW; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [WordW-1:0] word_of(logic [ApbAddrW-1:0] addr);
    return WordW'(addr >> 2);
  endfunction

  // ------------------------------------------------------------------
  // APB transfer
  // ------------------------------------------------------------------

  logic              pready_q;
  logic              capture;
  logic              wr_en;
  logic  [WordW-1:0] word_addr;
  word_t             wr_mask;
  word_t             wr_set;

  assign apb_pready_o = pready_q;
  assign capture = apb_psel_i && !(apb_penable_i && pready_q);
  assign wr_en = apb_psel_i && apb_penable_i && pready_q && apb_pwrite_i;
  assign word_addr = word_of(apb_paddr_i);

  // Bits that a W1C write clears
  for (genvar b = 0; b < StrbW; b++) begin : gen_strb
    assign wr_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
  end
  assign wr_set = apb_pwdata_i & wr_mask;

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  logic                                             enable_q;
  logic                                             et_enable_q;
  logic         [           PmW-1:0]                margin_q;
  mstop_table_t                                     mstop_q;
  logic                                             commit_q;
  logic         [          IrqW-1:0]                irq_en_q;
  logic         [          IrqW-1:0]                irq_pend_q;
  logic                                             bus_err_q;
  logic         [      ApbDataW-1:0]                desc_base_lo_q;
  logic         [       BaseHiW-1:0]                desc_base_hi_q;
  logic         [  RingSizeLogW-1:0]                desc_size_log_q;
  logic         [      RingIdxW-1:0]                desc_rd_idx_q;
  logic         [      ApbDataW-1:0]                stat_base_lo_q;
  logic         [       BaseHiW-1:0]                stat_base_hi_q;
  logic         [  RingSizeLogW-1:0]                stat_size_log_q;
  logic         [      RingIdxW-1:0]                stat_rd_idx_q;
  slot_stats_t                                      stats_q;
  logic         [NumErrCounters-1:0][ErrCountW-1:0] err_cnt_q;

  // Access-phase write to one register
  function automatic logic reg_write(logic en, logic [WordW-1:0] addr,
                                     logic [ApbAddrW-1:0] reg_addr);
    return en && (addr == word_of(reg_addr));
  endfunction

  logic [          IrqW-1:0] irq_set;
  logic [          IrqW-1:0] irq_clear;
  logic                      bus_err_clear;
  logic                      commit_set;
  logic                      copy;
  logic [NumErrCounters-1:0] err_evt;

  // Interrupt causes
  always_comb begin
    irq_set = '0;
    irq_set[IrqSlotDone] = evt_slot_done_i;
    irq_set[IrqDescWritten] = evt_desc_written_i;
    irq_set[IrqRingOverflow] = evt_desc_ovf_i || evt_stat_ovf_i;
    irq_set[IrqBusError] = evt_bus_err_i;
    irq_set[IrqStreamError] = evt_framing_err_i || evt_strobe_err_i;
    irq_set[IrqOverrun] = evt_overrun_i || evt_slot_lost_i;
  end

  always_comb begin
    err_evt = '0;
    err_evt[ErrFraming] = evt_framing_err_i;
    err_evt[ErrStrobe] = evt_strobe_err_i;
    err_evt[ErrDescOvf] = evt_desc_ovf_i;
    err_evt[ErrStatOvf] = evt_stat_ovf_i;
    err_evt[ErrBus] = evt_bus_err_i;
    err_evt[ErrSlotLost] = evt_slot_lost_i;
  end

  assign irq_clear = reg_write(wr_en, word_addr, RegIrqPending) ? wr_set[IrqW-1:0] : '0;
  assign bus_err_clear = reg_write(wr_en, word_addr, RegBusErrStatus) && wr_set[BusErrBit];
  assign commit_set = reg_write(wr_en, word_addr, RegCommit) && wr_set[CommitBit];
  assign copy = turn_start_i && commit_q;

  word_t ctrl_word;
  word_t ctrl_merged;

  // Metric-stop table, two entries a word
  localparam int unsigned MstopOddLsb = 16;

  function automatic word_t mstop_word(mstop_table_t entries, int unsigned i);
    word_t word;
    word = '0;
    word[MstopEntryW-1:0] = entries[2*i];
    word[MstopOddLsb+:MstopEntryW] = entries[2*i+1];
    return word;
  endfunction

  logic  mstop_hit;
  word_t mstop_rdata;
  word_t mstop_merged;
  logic  unused_mstop;

  always_comb begin
    mstop_hit   = 1'b0;
    mstop_rdata = '0;
    for (int i = 0; i < MstopRegs; i++) begin
      if (word_addr == word_of(RegMstopTable) + WordW'(i)) begin
        mstop_hit   = 1'b1;
        mstop_rdata = mstop_word(mstop_q, i);
      end
    end
    mstop_merged = merge(mstop_rdata, apb_pwdata_i, apb_pstrb_i);
  end

  assign unused_mstop = ^{mstop_merged[ApbDataW-1:MstopOddLsb+MstopEntryW],
                          mstop_merged[MstopOddLsb-1:MstopEntryW]};

  always_comb begin
    ctrl_word = '0;
    ctrl_word[CtrlEnableBit] = enable_q;
    ctrl_word[CtrlEtEnableBit] = et_enable_q;
    ctrl_merged = merge(ctrl_word, apb_pwdata_i, apb_pstrb_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      enable_q <= 1'b0;
      et_enable_q <= 1'b1;
      margin_q <= MarginThreshReset;
      mstop_q <= MstopTableReset;
      commit_q <= 1'b0;
      irq_en_q <= '0;
      irq_pend_q <= '0;
      bus_err_q <= 1'b0;
      desc_base_lo_q <= '0;
      desc_base_hi_q <= '0;
      desc_size_log_q <= '0;
      desc_rd_idx_q <= '0;
      stat_base_lo_q <= '0;
      stat_base_hi_q <= '0;
      stat_size_log_q <= '0;
      stat_rd_idx_q <= '0;
      stats_q <= '0;
      err_cnt_q <= '0;
    end else begin
      pready_q <= 1'b1;

      // Read-write registers
      if (reg_write(wr_en, word_addr, RegCtrl)) begin
        enable_q <= ctrl_merged[CtrlEnableBit];
        et_enable_q <= ctrl_merged[CtrlEtEnableBit];
      end
      if (reg_write(wr_en, word_addr, RegMarginThresh)) begin
        margin_q <= PmW'(merge(word_t'(margin_q), apb_pwdata_i, apb_pstrb_i));
      end
      for (int i = 0; i < MstopRegs; i++) begin
        if (wr_en && word_addr == word_of(RegMstopTable) + WordW'(i)) begin
          mstop_q[2*i]   <= mstop_merged[MstopEntryW-1:0];
          mstop_q[2*i+1] <= mstop_merged[MstopOddLsb+:MstopEntryW];
        end
      end
      if (reg_write(wr_en, word_addr, RegIrqEnable)) begin
        irq_en_q <= IrqW'(merge(word_t'(irq_en_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegDescBaseLo)) begin
        desc_base_lo_q <= merge(desc_base_lo_q, apb_pwdata_i, apb_pstrb_i);
      end
      if (reg_write(wr_en, word_addr, RegDescBaseHi)) begin
        desc_base_hi_q <= BaseHiW'(merge(word_t'(desc_base_hi_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegDescSizeLog)) begin
        desc_size_log_q <=
            RingSizeLogW'(merge(word_t'(desc_size_log_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegDescRdIdx)) begin
        desc_rd_idx_q <= RingIdxW'(merge(word_t'(desc_rd_idx_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegStatBaseLo)) begin
        stat_base_lo_q <= merge(stat_base_lo_q, apb_pwdata_i, apb_pstrb_i);
      end
      if (reg_write(wr_en, word_addr, RegStatBaseHi)) begin
        stat_base_hi_q <= BaseHiW'(merge(word_t'(stat_base_hi_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegStatSizeLog)) begin
        stat_size_log_q <=
            RingSizeLogW'(merge(word_t'(stat_size_log_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegStatRdIdx)) begin
        stat_rd_idx_q <= RingIdxW'(merge(word_t'(stat_rd_idx_q), apb_pwdata_i, apb_pstrb_i));
      end

      // A commit written in the turn-start cycle is kept for the next turn
      if (commit_set) begin
        commit_q <= 1'b1;
      end else if (turn_start_i) begin
        commit_q <= 1'b0;
      end

      // An event wins over a W1C clear of the same bit in the same cycle, so that the
      // new event is never lost.
      irq_pend_q <= irq_set | (irq_pend_q & ~irq_clear);
      bus_err_q  <= evt_bus_err_i || (bus_err_q && !bus_err_clear);

      // Counters
      if (slot_stats_valid_i) begin
        stats_q <= slot_stats_i;
      end
      for (int i = 0; i < NumErrCounters; i++) begin
        if (err_evt[i] && err_cnt_q[i] != '1) begin
          err_cnt_q[i] <= err_cnt_q[i] + 1'b1;
        end
      end
    end
  end

  assign irq_o = |(irq_pend_q & irq_en_q);

  // ------------------------------------------------------------------
  // Configuration banks
  // ------------------------------------------------------------------

  logic  bank_hit;
  word_t bank_rdata;

  hnd_csr_bank u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .word_i (word_addr),
      .wr_en_i(wr_en),
      .wdata_i(apb_pwdata_i),
      .wstrb_i(apb_pstrb_i),
      .hit_o  (bank_hit),
      .rdata_o(bank_rdata),
      .copy_i (copy),
      .bank_o (bank_o)
  );

  // ------------------------------------------------------------------
  // Read decode
  // ------------------------------------------------------------------

  word_t reg_rdata;
  logic  reg_hit;
  logic  reg_ro;

  always_comb begin
    reg_rdata = '0;
    reg_hit = 1'b1;
    reg_ro = 1'b0;
    unique case (word_addr)
      word_of(
          RegId
      ): begin
        reg_rdata = BlockId;
        reg_ro = 1'b1;
      end
      word_of(
          RegBuild
      ): begin
        reg_rdata[BuildEnginesLsb+:2] = 2'(NumEngines);
        reg_rdata[BuildFastBit] = FastNodes;
        reg_rdata[BuildEarlyBit] = EarlyTerm;
        reg_rdata[BuildNLogLsb+:4] = 4'(NMaxLog);
        reg_ro = 1'b1;
      end
      word_of(
          RegCtrl
      ): begin
        reg_rdata = ctrl_word;
      end
      word_of(RegCommit): reg_rdata[CommitBit] = commit_q;
      word_of(RegMarginThresh): reg_rdata[PmW-1:0] = margin_q;
      word_of(
          RegStatus
      ): begin
        reg_rdata[StatusTurnBit] = turn_active_i;
        reg_rdata[StatusWalkBit] = walking_i;
        reg_rdata[StatusFlightBit] = in_flight_i;
        reg_rdata[StatusHalfBit] = ingest_half_i;
        reg_ro = 1'b1;
      end
      word_of(RegIrqEnable): reg_rdata[IrqW-1:0] = irq_en_q;
      word_of(RegIrqPending): reg_rdata[IrqW-1:0] = irq_pend_q;
      word_of(
          RegSlotCount
      ): begin
        reg_rdata[SlotNumW-1:0] = slot_count_i;
        reg_ro = 1'b1;
      end
      word_of(RegBusErrStatus): reg_rdata[BusErrBit] = bus_err_q;
      word_of(RegDescBaseLo): reg_rdata = desc_base_lo_q;
      word_of(RegDescBaseHi): reg_rdata[BaseHiW-1:0] = desc_base_hi_q;
      word_of(RegDescSizeLog): reg_rdata[RingSizeLogW-1:0] = desc_size_log_q;
      word_of(
          RegDescWrIdx
      ): begin
        reg_rdata[RingIdxW-1:0] = desc_wr_idx_i;
        reg_ro = 1'b1;
      end
      word_of(RegDescRdIdx): reg_rdata[RingIdxW-1:0] = desc_rd_idx_q;
      word_of(RegStatBaseLo): reg_rdata = stat_base_lo_q;
      word_of(RegStatBaseHi): reg_rdata[BaseHiW-1:0] = stat_base_hi_q;
      word_of(RegStatSizeLog): reg_rdata[RingSizeLogW-1:0] = stat_size_log_q;
      word_of(
          RegStatWrIdx
      ): begin
        reg_rdata[RingIdxW-1:0] = stat_wr_idx_i;
        reg_ro = 1'b1;
      end
      word_of(RegStatRdIdx): reg_rdata[RingIdxW-1:0] = stat_rd_idx_q;
      word_of(
          RegCntSlot
      ): begin
        reg_rdata[SlotNumW-1:0] = stats_q.slot;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntJobs
      ): begin
        reg_rdata[15:0] = stats_q.jobs_decoded;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntMerged
      ): begin
        reg_rdata[15:0] = stats_q.entries_merged;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntDetected
      ): begin
        reg_rdata[15:0] = stats_q.detected;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntEarly
      ): begin
        reg_rdata[15:0] = stats_q.early_term;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntDropped
      ): begin
        reg_rdata[15:0] = stats_q.dropped;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntInvalid
      ): begin
        reg_rdata[15:0] = stats_q.invalid;
        reg_ro = 1'b1;
      end
      word_of(
          RegCntMissing
      ): begin
        reg_rdata[15:0] = stats_q.missing_cce;
        reg_ro = 1'b1;
      end
      word_of(
          RegErrFraming
      ): begin
        reg_rdata = err_cnt_q[ErrFraming];
        reg_ro = 1'b1;
      end
      word_of(
          RegErrStrobe
      ): begin
        reg_rdata = err_cnt_q[ErrStrobe];
        reg_ro = 1'b1;
      end
      word_of(
          RegErrDescOvf
      ): begin
        reg_rdata = err_cnt_q[ErrDescOvf];
        reg_ro = 1'b1;
      end
      word_of(
          RegErrStatOvf
      ): begin
        reg_rdata = err_cnt_q[ErrStatOvf];
        reg_ro = 1'b1;
      end
      word_of(
          RegErrBus
      ): begin
        reg_rdata = err_cnt_q[ErrBus];
        reg_ro = 1'b1;
      end
      word_of(
          RegErrSlotLost
      ): begin
        reg_rdata = err_cnt_q[ErrSlotLost];
        reg_ro = 1'b1;
      end
      default: reg_hit = 1'b0;
    endcase
  end

  // Read data and error, registered ahead of the completing cycle
  word_t prdata_q;
  logic  pslverr_q;
  logic  access_err;

  assign access_err = !(reg_hit || bank_hit || mstop_hit) || (apb_pwrite_i && reg_ro);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (capture) begin
      prdata_q  <= apb_pwrite_i ? '0 : (reg_rdata | bank_rdata | mstop_rdata);
      pslverr_q <= access_err;
    end else begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pslverr_o = pslverr_q;

  // Control outputs
  always_comb begin
    ctrl_o = '0;
    ctrl_o.enable = enable_q;
    ctrl_o.et_enable = et_enable_q;
    ctrl_o.margin_thresh = margin_q;
    ctrl_o.mstop_table = mstop_q;
    ctrl_o.desc_base = {desc_base_hi_q, desc_base_lo_q};
    ctrl_o.desc_size_log = desc_size_log_q;
    ctrl_o.desc_rd_idx = desc_rd_idx_q;
    ctrl_o.stat_base = {stat_base_hi_q, stat_base_lo_q};
    ctrl_o.stat_size_log = stat_size_log_q;
    ctrl_o.stat_rd_idx = stat_rd_idx_q;
  end

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  // APB master rules that the early read capture relies on
  `HND_ASSERT(a_apb_access_follows, (apb_psel_i && !apb_penable_i) |=> apb_psel_i && apb_penable_i)
  `HND_ASSERT(a_apb_addr_stable, (apb_psel_i && !(apb_penable_i && apb_pready_o)) |=> $stable
                                 (apb_paddr_i) && $stable(apb_pwrite_i))

  `HND_ASSERT(a_pready_out_of_reset, apb_pready_o || !$past(rst_ni))
  `HND_ASSERT(a_pslverr_in_access, apb_pslverr_o |-> apb_psel_i && apb_penable_i)
  `HND_ASSERT(a_prdata_in_read, (apb_prdata_o != '0) |-> apb_psel_i && !apb_pwrite_i)
  `HND_ASSERT(a_apb_known, !$isunknown({apb_pready_o, apb_pslverr_o, apb_prdata_o, irq_o}))
  `HND_ASSERT(a_irq_set_wins, $past(rst_ni) |-> ($past(irq_set) & ~irq_pend_q) == '0)
  `HND_ASSERT(a_bus_err_sticky, $past(rst_ni && evt_bus_err_i) |-> bus_err_q)
  `HND_ASSERT(a_commit_taken, $past(rst_ni && copy && !commit_set) |-> !commit_q)
  for (genvar i = 0; i < NumErrCounters; i++) begin : gen_err_assert
    `HND_ASSERT(a_err_saturates, $past(err_cnt_q[i] == '1) |-> err_cnt_q[i] == '1)
  end

endmodule
