// APB4 registers, slot configuration and counters
//
// Every transfer completes without wait states. The read data and the error flag are
// registered in the cycle before the transfer completes (the setup phase), so a read
// returns the register contents of that cycle, and a write takes effect at the end of
// its access phase. The slot configuration lives in hnd_csr_bank, which copies the
// shadow into the active bank at a turn start with a commit pending. The decode goes by
// address group: a short case for the fixed registers, one layout for both rings, and
// indexed views of the per-slot and error counters. The metric-stop boundaries, tables, gate
// and screen thresholds sit beside this block in hnd_csr_mstop, which sees every transfer on
// mstop_reg_req_o and answers in the access phase from its own flops. Its read data and
// error are ORed into ours at the APB outputs.
module hnd_csr
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines,
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm,
    parameter bit AdaptiveList = DefaultAdaptiveList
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
    input logic                       sched_idle_i,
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

    // Metric-stop register file
    output reg_req_t mstop_reg_req_o,
    input  reg_rsp_t mstop_reg_rsp_i,
    input  logic     engines_busy_i,

    output logic irq_o
);

  `include "hnd_assert.svh"

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned ErrCountW = 32;
  localparam int unsigned SlotCountW = 16;
  localparam int unsigned BaseHiW = AxiAddrW - ApbDataW;

  // Reset values from the decoder specification
  localparam logic [PmW-1:0] MarginThreshReset = 12'd0;

  // Field positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlEtEnableBit = 1;
  localparam int unsigned CtrlAlEnableBit = 2;
  localparam int unsigned CtrlScreenEnableBit = 3;
  localparam int unsigned CommitBit = 0;
  localparam int unsigned BusErrBit = 0;
  localparam int unsigned StatusTurnBit = 0;
  localparam int unsigned StatusWalkBit = 1;
  localparam int unsigned StatusFlightBit = 2;
  localparam int unsigned StatusHalfBit = 3;
  localparam int unsigned StatusCfgIdleBit = 4;
  localparam int unsigned BuildEnginesLsb = 0;
  localparam int unsigned BuildFastBit = 4;
  localparam int unsigned BuildEarlyBit = 5;
  localparam int unsigned BuildAdaptiveBit = 6;
  localparam int unsigned BuildNLogLsb = 8;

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
  // Address groups below the configuration bank
  // ------------------------------------------------------------------

  // Word index of a byte offset
  function automatic int unsigned widx(logic [ApbAddrW-1:0] addr);
    return int'(word_of(addr));
  endfunction

  // Fixed registers from ID up to the first ring register
  localparam int unsigned FixedWords = widx(RegDescBaseLo);
  localparam int unsigned FixedIdxW = $clog2(FixedWords);

  function automatic logic [FixedWords-1:0] fixed_read_only();
    logic [FixedWords-1:0] read_only;
    read_only = '0;
    read_only[widx(RegId)] = 1'b1;
    read_only[widx(RegBuild)] = 1'b1;
    read_only[widx(RegStatus)] = 1'b1;
    read_only[widx(RegSlotCount)] = 1'b1;
    return read_only;
  endfunction

  localparam logic [FixedWords-1:0] FixedReadOnly = fixed_read_only();

  // Two rings of one layout, each in a power-of-two window of words
  localparam int unsigned NumRings = 2;
  localparam int unsigned RingDesc = 0;
  localparam int unsigned RingStat = 1;
  localparam int unsigned RingFirst = widx(RegDescBaseLo);
  localparam int unsigned RingWords = widx(RegStatBaseLo) - RingFirst;
  localparam int unsigned RingFieldW = $clog2(RingWords);
  localparam int unsigned RingEnd = RingFirst + NumRings * RingWords;
  localparam logic [RingFieldW-1:0] RingBaseLo = RingFieldW'(widx(RegDescBaseLo) - RingFirst);
  localparam logic [RingFieldW-1:0] RingBaseHi = RingFieldW'(widx(RegDescBaseHi) - RingFirst);
  localparam logic [RingFieldW-1:0] RingSizeLog = RingFieldW'(widx(RegDescSizeLog) - RingFirst);
  localparam logic [RingFieldW-1:0] RingWrIdx = RingFieldW'(widx(RegDescWrIdx) - RingFirst);
  localparam logic [RingFieldW-1:0] RingRdIdx = RingFieldW'(widx(RegDescRdIdx) - RingFirst);

  // Per-slot counters from CNT_SLOT up
  localparam int unsigned NumSlotCounters = widx(RegCntMissing) - widx(RegCntSlot) + 1;
  localparam int unsigned SlotCntIdxW = $clog2(NumSlotCounters);
  localparam int unsigned SlotCntFirst = widx(RegCntSlot);
  localparam int unsigned SlotCntEnd = SlotCntFirst + NumSlotCounters;

  function automatic int unsigned slot_cnt_idx(logic [ApbAddrW-1:0] addr);
    return widx(addr) - SlotCntFirst;
  endfunction

  // CNT_ESCALATED and CNT_SCREENED, each on its own past the error counters
  localparam int unsigned NumLateCounters = 2;

  // Error counters from ERR_FRAMING
  localparam int unsigned ErrFirst = widx(RegErrFraming);
  localparam int unsigned NumErrCounters = widx(RegErrSlotLost) - ErrFirst + 1;
  localparam int unsigned ErrIdxW = $clog2(NumErrCounters);
  localparam int unsigned ErrEnd = ErrFirst + NumErrCounters;
  localparam int unsigned ErrFraming = widx(RegErrFraming) - ErrFirst;
  localparam int unsigned ErrStrobe = widx(RegErrStrobe) - ErrFirst;
  localparam int unsigned ErrDescOvf = widx(RegErrDescOvf) - ErrFirst;
  localparam int unsigned ErrStatOvf = widx(RegErrStatOvf) - ErrFirst;
  localparam int unsigned ErrBus = widx(RegErrBus) - ErrFirst;
  localparam int unsigned ErrSlotLost = widx(RegErrSlotLost) - ErrFirst;

  localparam int unsigned CarrierEnd = widx(RegCarrierBase) + NumCarriers * CarrierStride / 4;

  // The groups follow the package offsets, so a map change that breaks them stops here
  function automatic bit map_fits();
    bit fits;
    fits = (RingWords == (1 << RingFieldW));
    fits &= (widx(RegStatBaseHi) - widx(RegStatBaseLo) == int'(RingBaseHi));
    fits &= (widx(RegStatSizeLog) - widx(RegStatBaseLo) == int'(RingSizeLog));
    fits &= (widx(RegStatWrIdx) - widx(RegStatBaseLo) == int'(RingWrIdx));
    fits &= (widx(RegStatRdIdx) - widx(RegStatBaseLo) == int'(RingRdIdx));
    fits &= (RingEnd <= SlotCntFirst) && (SlotCntEnd <= ErrFirst);
    fits &= (ErrEnd <= widx(RegMstopBounds)) && (widx(RegMstopBounds) < widx(RegEntryBase));
    fits &= (CarrierEnd <= widx(RegMstopTableBase));
    fits &= ($bits(slot_stats_t) == (NumSlotCounters + NumLateCounters) * SlotCountW);
    fits &= (ErrEnd == widx(RegCntEscalated)) && (widx(RegCntScreened) > ErrEnd);
    fits &= (widx(RegCntScreened) < widx(RegMstopBounds));
    return fits;
  endfunction

  if (!map_fits()) begin : gen_bad_map
    $error("hnd_csr: register offsets do not fit the address groups");
  end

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

  // Group decode
  logic                   ring_hit;
  logic [ RingFieldW-1:0] ring_field;
  logic                   ring_sel;
  logic                   slot_cnt_hit;
  logic [SlotCntIdxW-1:0] slot_cnt_sel;
  logic                   err_hit;
  logic [    ErrIdxW-1:0] err_sel;
  logic [   RingFieldW:0] ring_offset;

  assign ring_offset = (RingFieldW + 1)'(word_addr - WordW'(RingFirst));

  assign ring_hit = (word_addr >= WordW'(RingFirst)) && (word_addr < WordW'(RingEnd));
  assign ring_field = ring_offset[RingFieldW-1:0];
  assign ring_sel = ring_offset[RingFieldW];
  assign slot_cnt_hit = (word_addr >= WordW'(SlotCntFirst)) && (word_addr < WordW'(SlotCntEnd));
  assign slot_cnt_sel = SlotCntIdxW'(word_addr - WordW'(SlotCntFirst));
  assign err_hit = (word_addr >= WordW'(ErrFirst)) && (word_addr < WordW'(ErrEnd));
  assign err_sel = ErrIdxW'(word_addr - WordW'(ErrFirst));

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  typedef struct packed {
    logic [ApbDataW-1:0]     base_lo;
    logic [BaseHiW-1:0]      base_hi;
    logic [RingSizeLogW-1:0] size_log;
    logic [RingIdxW-1:0]     rd_idx;
  } ring_regs_t;

  logic                                            enable_q;
  logic                                            et_enable_q;
  logic                                            al_enable_q;
  logic                                            screen_enable_q;
  logic        [           PmW-1:0]                margin_q;
  logic                                            commit_q;
  logic        [          IrqW-1:0]                irq_en_q;
  logic        [          IrqW-1:0]                irq_pend_q;
  logic                                            bus_err_q;
  ring_regs_t  [      NumRings-1:0]                ring_q;
  ring_regs_t  [      NumRings-1:0]                ring_d;
  slot_stats_t                                     stats_q;
  logic        [NumErrCounters-1:0][ErrCountW-1:0] err_cnt_q;

  // Access-phase write to one fixed register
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

  always_comb begin
    ctrl_word = '0;
    ctrl_word[CtrlEnableBit] = enable_q;
    ctrl_word[CtrlEtEnableBit] = et_enable_q;
    ctrl_word[CtrlAlEnableBit] = al_enable_q;
    ctrl_word[CtrlScreenEnableBit] = screen_enable_q;
    ctrl_merged = merge(ctrl_word, apb_pwdata_i, apb_pstrb_i);
  end

  // Configuration idle. The flop holds CFG_IDLE of the current cycle, and cfg_idle_d its
  // value in the next, which is the access cycle of a transfer in its setup phase.
  logic enable_d;
  logic cfg_idle_d;
  logic cfg_idle_q;

  assign enable_d   = reg_write(wr_en, word_addr, RegCtrl) ? ctrl_merged[CtrlEnableBit] : enable_q;
  assign cfg_idle_d = !enable_d && sched_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_idle_q <= 1'b1;
    end else begin
      cfg_idle_q <= cfg_idle_d;
    end
  end

  // Ring registers
  always_comb begin
    ring_d = ring_q;
    if (wr_en && ring_hit) begin
      unique case (ring_field)
        RingBaseLo:
        ring_d[ring_sel].base_lo = merge(ring_q[ring_sel].base_lo, apb_pwdata_i, apb_pstrb_i);
        RingBaseHi:
        ring_d[ring_sel].base_hi =
            BaseHiW'(merge(word_t'(ring_q[ring_sel].base_hi), apb_pwdata_i, apb_pstrb_i));
        RingSizeLog:
        ring_d[ring_sel].size_log =
            RingSizeLogW'(merge(word_t'(ring_q[ring_sel].size_log), apb_pwdata_i, apb_pstrb_i));
        RingRdIdx:
        ring_d[ring_sel].rd_idx =
            RingIdxW'(merge(word_t'(ring_q[ring_sel].rd_idx), apb_pwdata_i, apb_pstrb_i));
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      enable_q <= 1'b0;
      et_enable_q <= 1'b1;
      al_enable_q <= AdaptiveList && AlEnableReset;
      screen_enable_q <= ScreenEnableReset;
      margin_q <= MarginThreshReset;
      commit_q <= 1'b0;
      irq_en_q <= '0;
      irq_pend_q <= '0;
      bus_err_q <= 1'b0;
      ring_q <= '0;
      stats_q <= '0;
      err_cnt_q <= '0;
    end else begin
      pready_q <= 1'b1;
      ring_q   <= ring_d;

      // Fixed read-write registers
      if (reg_write(wr_en, word_addr, RegCtrl)) begin
        enable_q <= enable_d;
        et_enable_q <= ctrl_merged[CtrlEtEnableBit];
        al_enable_q <= AdaptiveList && ctrl_merged[CtrlAlEnableBit];
        screen_enable_q <= ctrl_merged[CtrlScreenEnableBit];
      end
      if (reg_write(wr_en, word_addr, RegMarginThresh)) begin
        margin_q <= PmW'(merge(word_t'(margin_q), apb_pwdata_i, apb_pstrb_i));
      end
      if (reg_write(wr_en, word_addr, RegIrqEnable)) begin
        irq_en_q <= IrqW'(merge(word_t'(irq_en_q), apb_pwdata_i, apb_pstrb_i));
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
  // Configuration banks and the metric-stop file
  // ------------------------------------------------------------------

  reg_req_t reg_req;
  reg_rsp_t bank_rsp;

  assign reg_req.capture = capture;
  assign reg_req.write = apb_pwrite_i;
  assign reg_req.cfg_idle = cfg_idle_d;
  assign reg_req.wr_en = wr_en;
  assign reg_req.word = word_addr;
  assign reg_req.wdata = apb_pwdata_i;
  assign reg_req.wstrb = apb_pstrb_i;

  hnd_csr_bank u_bank (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req),
      .rsp_o (bank_rsp),
      .copy_i(copy),
      .bank_o(bank_o)
  );

  assign mstop_reg_req_o = reg_req;

  // ------------------------------------------------------------------
  // Read decode
  // ------------------------------------------------------------------

  word_t                                       build_word;
  word_t                                       status_word;
  logic  [       NumRings-1:0][  RingIdxW-1:0] ring_wr_idx;
  logic  [NumSlotCounters-1:0][SlotCountW-1:0] slot_cnt;

  always_comb begin
    build_word = '0;
    build_word[BuildEnginesLsb+:2] = 2'(NumEngines);
    build_word[BuildFastBit] = FastNodes;
    build_word[BuildEarlyBit] = EarlyTerm;
    build_word[BuildAdaptiveBit] = AdaptiveList;
    build_word[BuildNLogLsb+:4] = 4'(NMaxLog);
  end

  always_comb begin
    status_word = '0;
    status_word[StatusTurnBit] = turn_active_i;
    status_word[StatusWalkBit] = walking_i;
    status_word[StatusFlightBit] = in_flight_i;
    status_word[StatusHalfBit] = ingest_half_i;
    status_word[StatusCfgIdleBit] = cfg_idle_q;
  end

  assign ring_wr_idx[RingDesc] = desc_wr_idx_i;
  assign ring_wr_idx[RingStat] = stat_wr_idx_i;

  always_comb begin
    slot_cnt = '0;
    slot_cnt[slot_cnt_idx(RegCntSlot)] = stats_q.slot;
    slot_cnt[slot_cnt_idx(RegCntJobs)] = stats_q.jobs_decoded;
    slot_cnt[slot_cnt_idx(RegCntMerged)] = stats_q.entries_merged;
    slot_cnt[slot_cnt_idx(RegCntDetected)] = stats_q.detected;
    slot_cnt[slot_cnt_idx(RegCntEarly)] = stats_q.early_term;
    slot_cnt[slot_cnt_idx(RegCntDropped)] = stats_q.dropped;
    slot_cnt[slot_cnt_idx(RegCntInvalid)] = stats_q.invalid;
    slot_cnt[slot_cnt_idx(RegCntMissing)] = stats_q.missing_cce;
  end

  word_t reg_rdata;
  logic  reg_hit;
  logic  reg_ro;

  always_comb begin
    reg_rdata = '0;
    reg_hit = 1'b1;
    reg_ro = 1'b0;
    if (ring_hit) begin
      reg_ro = (ring_field == RingWrIdx);
      unique case (ring_field)
        RingBaseLo: reg_rdata = ring_q[ring_sel].base_lo;
        RingBaseHi: reg_rdata[BaseHiW-1:0] = ring_q[ring_sel].base_hi;
        RingSizeLog: reg_rdata[RingSizeLogW-1:0] = ring_q[ring_sel].size_log;
        RingWrIdx: reg_rdata[RingIdxW-1:0] = ring_wr_idx[ring_sel];
        RingRdIdx: reg_rdata[RingIdxW-1:0] = ring_q[ring_sel].rd_idx;
        default: reg_hit = 1'b0;
      endcase
    end else if (slot_cnt_hit) begin
      reg_rdata[SlotCountW-1:0] = slot_cnt[slot_cnt_sel];
      reg_ro = 1'b1;
    end else if (err_hit) begin
      reg_rdata = err_cnt_q[err_sel];
      reg_ro = 1'b1;
    end else if (word_addr == word_of(RegCntEscalated)) begin
      reg_rdata[SlotCountW-1:0] = stats_q.escalated;
      reg_ro = 1'b1;
    end else if (word_addr == word_of(RegCntScreened)) begin
      reg_rdata[SlotCountW-1:0] = stats_q.screened;
      reg_ro = 1'b1;
    end else begin
      reg_ro = (word_addr < WordW'(FixedWords)) && FixedReadOnly[FixedIdxW'(word_addr)];
      unique case (word_addr)
        word_of(RegId): reg_rdata = BlockId;
        word_of(RegBuild): reg_rdata = build_word;
        word_of(RegCtrl): reg_rdata = ctrl_word;
        word_of(RegCommit): reg_rdata[CommitBit] = commit_q;
        word_of(RegMarginThresh): reg_rdata[PmW-1:0] = margin_q;
        word_of(RegStatus): reg_rdata = status_word;
        word_of(RegIrqEnable): reg_rdata[IrqW-1:0] = irq_en_q;
        word_of(RegIrqPending): reg_rdata[IrqW-1:0] = irq_pend_q;
        word_of(RegSlotCount): reg_rdata[SlotNumW-1:0] = slot_count_i;
        word_of(RegBusErrStatus): reg_rdata[BusErrBit] = bus_err_q;
        default: reg_hit = 1'b0;
      endcase
    end
  end

  // Read data and error, registered ahead of the completing cycle
  word_t prdata_q;
  logic  pslverr_q;
  logic  miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      miss_q    <= 1'b0;
    end else if (capture) begin
      prdata_q  <= apb_pwrite_i ? '0 : (reg_rdata | bank_rsp.rdata);
      pslverr_q <= (apb_pwrite_i && reg_ro) || bank_rsp.err;
      miss_q    <= !(reg_hit || bank_rsp.hit);
    end else begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      miss_q    <= 1'b0;
    end
  end

  // The metric-stop file answers from its flops in the same cycle as ours
  assign apb_prdata_o  = prdata_q | mstop_reg_rsp_i.rdata;
  assign apb_pslverr_o = pslverr_q || mstop_reg_rsp_i.err || (miss_q && !mstop_reg_rsp_i.hit);

  // Control outputs
  always_comb begin
    ctrl_o = '0;
    ctrl_o.enable = enable_q;
    ctrl_o.et_enable = et_enable_q;
    ctrl_o.al_enable = al_enable_q;
    ctrl_o.screen_enable = screen_enable_q;
    ctrl_o.margin_thresh = margin_q;
    ctrl_o.desc_base = {ring_q[RingDesc].base_hi, ring_q[RingDesc].base_lo};
    ctrl_o.desc_size_log = ring_q[RingDesc].size_log;
    ctrl_o.desc_rd_idx = ring_q[RingDesc].rd_idx;
    ctrl_o.stat_base = {ring_q[RingStat].base_hi, ring_q[RingStat].base_lo};
    ctrl_o.stat_size_log = ring_q[RingStat].size_log;
    ctrl_o.stat_rd_idx = ring_q[RingStat].rd_idx;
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
  `HND_ASSERT(a_cfg_idle_quiet, cfg_idle_q |-> !enable_q && sched_idle_i && !engines_busy_i)
  `HND_ASSERT(a_cfg_write_idle, (wr_en && mstop_reg_rsp_i.hit) |-> (cfg_idle_q != apb_pslverr_o))
  `HND_ASSERT(a_commit_taken, $past(rst_ni && copy && !commit_set) |-> !commit_q)
  `HND_COVER(IrqSlotDone_C, irq_set[IrqSlotDone])
  `HND_COVER(IrqDescWritten_C, irq_set[IrqDescWritten])
  `HND_COVER(IrqRingOverflow_C, irq_set[IrqRingOverflow])
  `HND_COVER(IrqBusError_C, irq_set[IrqBusError])
  `HND_COVER(IrqStreamError_C, irq_set[IrqStreamError])
  `HND_COVER(IrqOverrun_C, irq_set[IrqOverrun])
  for (genvar i = 0; i < NumErrCounters; i++) begin : gen_err_assert
    `HND_ASSERT(a_err_saturates, $past(err_cnt_q[i] == '1) |-> err_cnt_q[i] == '1)
  end

endmodule
