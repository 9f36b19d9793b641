// Unit testbench of hnd_csr and hnd_csr_mstop with the engine read port and the C register header
module tb_csr
  import hnd_pkg::*;
#(
    parameter bit AdaptiveList = DefaultAdaptiveList
);

  localparam int unsigned Engines = DefaultNumEngines;
  localparam bit Fast = DefaultFastNodes;
  localparam bit Early = DefaultEarlyTerm;
  localparam int unsigned ResetHold = 3;
  localparam int unsigned NumEvents = 9;
  localparam int unsigned NumCarFields = 12;

  // Register map as specified, written out for the model
  localparam logic [15:0] IdTag = 16'h484E;
  localparam logic [7:0] IdMajor = 8'd1;
  localparam logic [7:0] IdMinor = 8'd3;
  localparam logic [31:0] IdValue = {IdTag, IdMajor, IdMinor};
  localparam logic [31:0] BuildValue = 32'(Engines) | (32'(Fast) << 4) | (32'(Early) << 5) |
      (32'(AdaptiveList) << 6) | (32'd9 << 8);
  localparam logic [31:0] CtrlMask = AdaptiveList ? 32'hF : 32'hB;

  // Reset values as the interface gives them: CTRL with ET_ENABLE and SCREEN_ENABLE set,
  // and every gate entry 4095
  localparam logic [31:0] CtrlReset = 32'hA;
  localparam logic [31:0] GateReset = AdaptiveList ? 32'hFFF : 32'h0;
  localparam logic [31:0] GateMask = AdaptiveList ? 32'hFFF : 32'h0;
  localparam logic [11:0] GateOffset = 12'h020;
  localparam logic [11:0] CntEscalatedAddr = 12'h0B8;
  localparam logic [11:0] CntScreenedAddr = 12'h0BC;
  localparam logic [11:0] ScreenOffset = 12'h024;
  localparam logic [31:0] ScreenMask = 32'hFFF;
  localparam int unsigned CtrlScreenBit = 3;
  localparam int unsigned StatScreenedLsb = 70;
  localparam logic [31:0] MarginMask = 32'hFFF;
  localparam logic [31:0] MarginReset = 32'h0;
  localparam logic [31:0] MstopMask = 32'h0FFF_0FFF;
  localparam logic [11:0] BoundsAddr = 12'h0C0;
  localparam logic [31:0] BoundsMask = 32'h00FF_FFFF;
  localparam logic [11:0] TableFirst = 12'h400;
  localparam logic [11:0] TableStride = 12'h040;
  localparam int unsigned Levels = 5;
  localparam int unsigned Classes = 4;
  localparam int unsigned Tables = 20;
  localparam int unsigned TableRegs = 8;
  localparam int unsigned GateReg = TableRegs;
  localparam int unsigned ScreenReg = TableRegs + 1;
  localparam int unsigned StatusCfgIdle = 4;
  localparam string ResetFile = "dv/tests/cases/mstop_reset.txt";
  localparam logic [31:0] IrqMask = 32'h3F;
  localparam logic [31:0] BaseHiMask = 32'hFF;
  localparam logic [31:0] SizeLogMask = 32'hF;
  localparam logic [31:0] IdxMask = 32'hFFFF;
  localparam logic [31:0] EntryFieldMask = 32'h130F_37FF;
  localparam logic [31:0] RntiMask = 32'hFFFF;
  localparam logic [31:0] RntiValidMask = 32'hFF;
  localparam logic [31:0] CceBaseMask = 32'hFF;
  localparam int unsigned EntryAlShift = 8;
  localparam int unsigned EntryCarrierShift = 12;
  localparam int unsigned EntryMaskShift = 16;
  localparam int unsigned EntryPrioShift = 24;
  localparam int unsigned EntryKindShift = 28;
  localparam int unsigned PbchPayload = 32;
  localparam int unsigned PbchAlCode = 3;
  localparam int unsigned FieldRntiValid = 8;
  localparam int unsigned FieldSizes = 9;
  localparam int unsigned FieldCceBase = 10;
  localparam int unsigned FieldCceCount = 11;

  // Event vector positions
  localparam int unsigned EvFraming = 0;
  localparam int unsigned EvStrobe = 1;
  localparam int unsigned EvSlotLost = 2;
  localparam int unsigned EvOverrun = 3;
  localparam int unsigned EvDescOvf = 4;
  localparam int unsigned EvStatOvf = 5;
  localparam int unsigned EvBusErr = 6;
  localparam int unsigned EvSlotDone = 7;
  localparam int unsigned EvDescWritten = 8;

  // C header view
  import "DPI-C" function int unsigned hnd_c_reg_count();
  import "DPI-C" function int unsigned hnd_c_reg_offset(input int unsigned index);
  import "DPI-C" function int unsigned hnd_c_field_count();
  import "DPI-C" function int unsigned hnd_c_field(input int unsigned index);
  import "DPI-C" function int unsigned hnd_c_id_value();

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [ApbAddrW-1:0]   paddr = '0;
  logic [ApbDataW-1:0]   pwdata = '0;
  logic [ApbDataW/8-1:0] pstrb = '0;
  logic [ApbDataW-1:0]   prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  turn_start = 1'b0;
  ctrl_t                 ctrl;
  bank_t                 bank;
  logic                  turn_active = 1'b0;
  logic                  walking = 1'b0;
  logic                  in_flight = 1'b0;
  logic                  ingest_half = 1'b0;
  logic [SlotNumW-1:0]   slot_count = '0;
  logic                  stats_valid = 1'b0;
  slot_stats_t           stats = '0;
  logic [RingIdxW-1:0]   desc_wr_idx = '0;
  logic [RingIdxW-1:0]   stat_wr_idx = '0;
  logic [NumEvents-1:0]  evt = '0;
  logic                  irq;
  logic                  sched_idle = 1'b1;
  logic                  engines_busy = 1'b0;
  logic [Engines-1:0]    req_valid = '0;
  mstop_req_t [Engines-1:0] req = '0;
  logic [Engines-1:0]    gnt;
  logic [Engines-1:0]    rsp_valid;
  mstop_copy_t           rsp;
  reg_req_t              mstop_reg_req;
  reg_rsp_t              mstop_reg_rsp;
  screen_file_t          screen_thresh;
  mstop_bounds_t         bounds_out;

  hnd_csr #(
    .NumEngines  (Engines),
    .FastNodes   (Fast),
    .EarlyTerm   (Early),
    .AdaptiveList(AdaptiveList)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .apb_psel_i        (psel),
    .apb_penable_i     (penable),
    .apb_pwrite_i      (pwrite),
    .apb_paddr_i       (paddr),
    .apb_pwdata_i      (pwdata),
    .apb_pstrb_i       (pstrb),
    .apb_prdata_o      (prdata),
    .apb_pready_o      (pready),
    .apb_pslverr_o     (pslverr),
    .turn_start_i      (turn_start),
    .ctrl_o            (ctrl),
    .bank_o            (bank),
    .turn_active_i     (turn_active),
    .sched_idle_i      (sched_idle),
    .walking_i         (walking),
    .in_flight_i       (in_flight),
    .ingest_half_i     (ingest_half),
    .slot_count_i      (slot_count),
    .slot_stats_valid_i(stats_valid),
    .slot_stats_i      (stats),
    .desc_wr_idx_i     (desc_wr_idx),
    .stat_wr_idx_i     (stat_wr_idx),
    .evt_framing_err_i (evt[EvFraming]),
    .evt_strobe_err_i  (evt[EvStrobe]),
    .evt_slot_lost_i   (evt[EvSlotLost]),
    .evt_overrun_i     (evt[EvOverrun]),
    .evt_desc_ovf_i    (evt[EvDescOvf]),
    .evt_stat_ovf_i    (evt[EvStatOvf]),
    .evt_bus_err_i     (evt[EvBusErr]),
    .evt_slot_done_i   (evt[EvSlotDone]),
    .evt_desc_written_i(evt[EvDescWritten]),
    .mstop_reg_req_o   (mstop_reg_req),
    .mstop_reg_rsp_i   (mstop_reg_rsp),
    .engines_busy_i    (engines_busy),
    .irq_o             (irq)
  );

  hnd_csr_mstop #(
    .NumEngines  (Engines),
    .EarlyTerm   (Early),
    .AdaptiveList(AdaptiveList)
  ) u_mstop (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .reg_req_i     (mstop_reg_req),
    .reg_rsp_o     (mstop_reg_rsp),
    .req_valid_i   (req_valid),
    .req_i         (req),
    .gnt_o         (gnt),
    .rsp_valid_o   (rsp_valid),
    .rsp_o         (rsp),
    .engines_busy_i (engines_busy),
    .screen_thresh_o(screen_thresh),
    .bounds_o       (bounds_out)
  );

  // Run settings
  int unsigned seed;
  int unsigned num_random;
  longint unsigned cycle = 0;
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("transfers=%d", num_random)) num_random = 4000;
    void'($urandom(seed));
    max_cycles = 64'(num_random) * 12 + 120000;
  end

  // Tallies
  int unsigned n_reads = 0;
  int unsigned n_writes = 0;
  int unsigned n_err_unmapped = 0;
  int unsigned n_err_ro = 0;
  int unsigned n_partial_strb = 0;
  int unsigned n_copies = 0;
  int unsigned n_write_in_turn = 0;
  int unsigned n_commit_in_turn = 0;
  int unsigned n_set_clear_meet = 0;
  int unsigned n_irq_high = 0;
  int unsigned n_saturated = 0;
  int unsigned n_stats = 0;
  int unsigned n_first_cycle = 0;
  int unsigned n_resets = 0;
  int unsigned n_header_items = 0;
  int unsigned n_table_writes = 0;
  int unsigned n_bounds_writes = 0;
  int unsigned n_static_refused = 0;
  int unsigned n_static_partial = 0;
  int unsigned n_grants = 0;
  int unsigned n_both_ask = 0;
  int unsigned n_waits = 0;
  int unsigned n_class[Classes] = '{default: 0};
  int unsigned n_on_bound = 0;
  int unsigned n_gate_writes = 0;
  int unsigned n_gate_refused = 0;
  int unsigned n_gate_partial = 0;
  int unsigned n_gate_reads = 0;
  int unsigned n_escalated_reads = 0;
  int unsigned n_screen_writes = 0;
  int unsigned n_screen_refused = 0;
  int unsigned n_screen_partial = 0;
  int unsigned n_screen_reads = 0;
  int unsigned n_screened_reads = 0;
  int unsigned n_lane_writes = 0;
  int unsigned n_lane_refused = 0;
  int unsigned n_lane_ro = 0;
  int unsigned n_lane_w1 = 0;
  int unsigned n_counter_resets = 0;

  // ------------------------------------------------------------------
  // Register model
  // ------------------------------------------------------------------

  logic [31:0] m_ctrl;
  logic [31:0] m_margin;
  logic [31:0] m_mstop[Tables][TableRegs];
  logic [31:0] m_gate[Tables];
  logic [31:0] m_screen[Tables];
  logic [31:0] r_screen[Tables];
  logic [31:0] m_bounds;
  logic        m_cfg_idle;
  logic [31:0] r_mstop[Tables][TableRegs];
  logic [31:0] r_bounds;
  logic        m_commit;
  logic [31:0] m_irq_en;
  logic [31:0] m_irq_pend;
  logic        m_bus_err;
  logic [31:0] m_ring[2][4];
  logic [31:0] m_stats[10];
  logic [31:0] m_err[6];
  logic [31:0] m_sh_count;
  logic [31:0] m_act_count;
  logic [31:0] m_sh_entry[TableDepth];
  logic [31:0] m_act_entry[TableDepth];
  logic [31:0] m_sh_car[NumCarriers][NumCarFields];
  logic [31:0] m_act_car[NumCarriers][NumCarFields];
  logic        m_first;

  // Ring register slots
  localparam int unsigned RingBaseLo = 0;
  localparam int unsigned RingBaseHi = 1;
  localparam int unsigned RingSizeLog = 2;
  localparam int unsigned RingRdIdx = 3;

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merged(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~strb_mask(strb)) | (data & strb_mask(strb));
  endfunction

  // Reset values as the model writes them down. CTRL, MARGIN_THRESH and the gate entries
  // are also given by the register map, so the two must agree.
  task automatic read_reset_file();
    int fd;
    string tok;
    string line;
    int unsigned t;
    int unsigned b[3];
    int unsigned e[MstopSteps];
    int unsigned word;
    bit seen[Tables];
    bit bounds_seen = 0;
    bit others_seen[4] = '{default: 1'b0};
    seen = '{default: 1'b0};
    fd = $fopen(ResetFile, "r");
    if (fd == 0) $fatal(1, "cannot open %s", ResetFile);
    while ($fscanf(fd, "%s", tok) == 1) begin
      if (tok.substr(0, 0) == "#") begin
        void'($fgets(line, fd));
      end else if (tok == "BOUNDS") begin
        if ($fscanf(fd, "%d %d %d", b[0], b[1], b[2]) != 3) $fatal(1, "%s: bad BOUNDS", ResetFile);
        r_bounds = (32'(b[2]) << 16) | (32'(b[1]) << 8) | 32'(b[0]);
        bounds_seen = 1;
      end else if (tok == "TABLE") begin
        if ($fscanf(fd, "%d", t) != 1 || t >= Tables) $fatal(1, "%s: bad TABLE", ResetFile);
        for (int j = 0; j < MstopSteps; j++) begin
          if ($fscanf(fd, "%h", e[j]) != 1) $fatal(1, "%s: short TABLE %0d", ResetFile, t);
        end
        for (int i = 0; i < TableRegs; i++) r_mstop[t][i] = (32'(e[2*i+1]) << 16) | 32'(e[2*i]);
        seen[t] = 1;
      end else if (tok == "CTRL") begin
        if ($fscanf(fd, "%h", word) != 1 || word != CtrlReset) begin
          $fatal(1, "%s: CTRL reset %h, the register map gives %h", ResetFile, word, CtrlReset);
        end
        others_seen[0] = 1;
      end else if (tok == "MARGIN") begin
        if ($fscanf(fd, "%h", word) != 1 || word != MarginReset) begin
          $fatal(1, "%s: MARGIN_THRESH reset %h, expected %h", ResetFile, word, MarginReset);
        end
        others_seen[1] = 1;
      end else if (tok == "GATE") begin
        for (int g = 0; g < Tables; g++) begin
          if ($fscanf(fd, "%h", word) != 1 || word != 32'hFFF) begin
            $fatal(1, "%s: GATE_THRESH[%0d] reset %h, the register map gives fff", ResetFile, g, word);
          end
        end
        others_seen[2] = 1;
      end else if (tok == "SCREEN") begin
        for (int g = 0; g < Tables; g++) begin
          if ($fscanf(fd, "%h", word) != 1) $fatal(1, "%s: short SCREEN", ResetFile);
          r_screen[g] = word & ScreenMask;
        end
        others_seen[3] = 1;
      end else begin
        $fatal(1, "%s: unexpected token %s", ResetFile, tok);
      end
    end
    $fclose(fd);
    if (!bounds_seen || seen != '{default: 1'b1} || others_seen != '{default: 1'b1}) begin
      $fatal(1, "%s is incomplete", ResetFile);
    end
  endtask

  initial read_reset_file();

  // Class and table of a request, written out from the register specification
  function automatic int unsigned class_of(logic [7:0] k, logic [31:0] bounds);
    int unsigned cls = 0;
    for (int b = 0; b < 3; b++) if (k >= bounds[8*b+:8]) cls++;
    return cls;
  endfunction

  function automatic mstop_copy_t table_model(int unsigned t);
    mstop_copy_t entries;
    for (int i = 0; i < TableRegs; i++) begin
      entries.steps[2*i]   = m_mstop[t][i][MstopEntryW-1:0];
      entries.steps[2*i+1] = m_mstop[t][i][16+:MstopEntryW];
    end
    entries.gate = m_gate[t][MstopEntryW-1:0];
    return entries;
  endfunction

  // Metric-stop addresses: the boundaries give table -1, a gate threshold register GateReg
  // and a screen threshold register ScreenReg
  function automatic int mstop_of(logic [11:0] w, output int t);
    if (w == BoundsAddr) begin
      t = -1;
      return 0;
    end
    if (w >= TableFirst && w < TableFirst + 12'(Tables) * TableStride &&
        ((w - TableFirst) % TableStride < 12'(4 * TableRegs) ||
         (w - TableFirst) % TableStride == GateOffset ||
         (w - TableFirst) % TableStride == ScreenOffset)) begin
      t = int'(w - TableFirst) / int'(TableStride);
      return (int'(w - TableFirst) % int'(TableStride)) / 4;
    end
    t = -2;
    return -1;
  endfunction

  task automatic model_reset();
    m_ctrl = CtrlReset;
    m_margin = MarginReset;
    m_mstop = r_mstop;
    foreach (m_gate[t]) m_gate[t] = GateReset;
    m_screen = r_screen;
    m_bounds = r_bounds;
    m_cfg_idle = 1'b1;
    m_commit = 1'b0;
    m_irq_en = '0;
    m_irq_pend = '0;
    m_bus_err = 1'b0;
    foreach (m_ring[r, i]) m_ring[r][i] = '0;
    foreach (m_stats[i]) m_stats[i] = '0;
    foreach (m_err[i]) m_err[i] = '0;
    m_sh_count = '0;
    m_act_count = '0;
    foreach (m_sh_entry[i]) begin
      m_sh_entry[i] = '0;
      m_act_entry[i] = '0;
    end
    foreach (m_sh_car[c, f]) begin
      m_sh_car[c][f] = '0;
      m_act_car[c][f] = '0;
    end
  endtask

  // Kinds of address
  typedef enum int {
    KUnmapped,
    KRw,
    KRo,
    KW1c,
    KCommit,
    KBank,
    KStatic
  } kind_e;

  function automatic int ring_of(logic [11:0] w, output int slot);
    for (int r = 0; r < 2; r++) begin
      logic [11:0] base = (r == 0) ? RegDescBaseLo : RegStatBaseLo;
      if (w == base) begin slot = RingBaseLo; return r; end
      if (w == base + 4) begin slot = RingBaseHi; return r; end
      if (w == base + 8) begin slot = RingSizeLog; return r; end
      if (w == base + 16) begin slot = RingRdIdx; return r; end
    end
    return -1;
  endfunction

  function automatic kind_e kind_of(logic [11:0] addr);
    logic [11:0] w = addr & 12'hFFC;
    int slot;
    int level;
    if (w inside {RegId, RegBuild, RegStatus, RegSlotCount, RegDescWrIdx, RegStatWrIdx})
      return KRo;
    if (w >= RegCntSlot && w <= RegCntMissing) return KRo;
    if (w inside {CntEscalatedAddr, CntScreenedAddr}) return KRo;
    if (w >= RegErrFraming && w <= RegErrSlotLost) return KRo;
    if (w inside {RegIrqPending, RegBusErrStatus}) return KW1c;
    if (w == RegCommit) return KCommit;
    if (w inside {RegCtrl, RegMarginThresh, RegIrqEnable}) return KRw;
    if (mstop_of(w, level) >= 0) return KStatic;
    if (ring_of(w, slot) >= 0) return KRw;
    if (w == RegTableCount) return KBank;
    if (w >= 12'h100 && w < 12'h200) return KBank;
    if (w >= 12'h200 && w < 12'h300 && w[5:2] < NumCarFields) return KBank;
    return KUnmapped;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] w = addr & 12'hFFC;
    int slot;
    int r;
    int level;
    int i;
    r = ring_of(w, slot);
    if (r >= 0) return m_ring[r][slot];
    i = mstop_of(w, level);
    if (i >= 0) begin
      if (level < 0) return m_bounds;
      if (i == GateReg) return m_gate[level];
      if (i == ScreenReg) return m_screen[level];
      return m_mstop[level][i];
    end
    if (w >= RegCntSlot && w <= RegCntMissing) return m_stats[(w-RegCntSlot)/4];
    if (w == CntEscalatedAddr) return m_stats[8];
    if (w == CntScreenedAddr) return m_stats[9];
    if (w >= RegErrFraming && w <= RegErrSlotLost) return m_err[(w-RegErrFraming)/4];
    if (w >= 12'h100 && w < 12'h200) return m_sh_entry[(w-12'h100)/4];
    if (w >= 12'h200 && w < 12'h300 && w[5:2] < NumCarFields) return m_sh_car[w[7:6]][w[5:2]];
    case (w)
      RegId: return IdValue;
      RegBuild: return BuildValue;
      RegCtrl: return m_ctrl;
      RegCommit: return 32'(m_commit);
      RegTableCount: return m_sh_count;
      RegMarginThresh: return m_margin;
      RegStatus: return {27'd0, m_cfg_idle, ingest_half, in_flight, walking, turn_active};
      RegIrqEnable: return m_irq_en;
      RegIrqPending: return m_irq_pend;
      RegSlotCount: return 32'(slot_count);
      RegBusErrStatus: return 32'(m_bus_err);
      RegDescWrIdx: return 32'(desc_wr_idx);
      RegStatWrIdx: return 32'(stat_wr_idx);
      default: return '0;
    endcase
  endfunction

  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [11:0] w = addr & 12'hFFC;
    logic [31:0] value;
    int slot;
    int r;
    int level;
    int i;
    r = ring_of(w, slot);
    i = mstop_of(w, level);
    if (r >= 0) begin
      value = merged(m_ring[r][slot], data, strb);
      case (slot)
        RingBaseLo: m_ring[r][slot] = value;
        RingBaseHi: m_ring[r][slot] = value & BaseHiMask;
        RingSizeLog: m_ring[r][slot] = value & SizeLogMask;
        default: m_ring[r][slot] = value & IdxMask;
      endcase
    end else if (i >= 0) begin
      if (level == -1) begin
        m_bounds = merged(m_bounds, data, strb) & BoundsMask;
        n_bounds_writes++;
      end else if (i == GateReg) begin
        m_gate[level] = merged(m_gate[level], data, strb) & GateMask;
        n_gate_writes++;
        if (strb != 4'hF && strb != 4'h0) n_gate_partial++;
      end else if (i == ScreenReg) begin
        m_screen[level] = merged(m_screen[level], data, strb) & ScreenMask;
        n_screen_writes++;
        if (strb != 4'hF && strb != 4'h0) n_screen_partial++;
      end else begin
        m_mstop[level][i] = merged(m_mstop[level][i], data, strb) & MstopMask;
        n_table_writes++;
      end
    end else if (w >= 12'h100 && w < 12'h200) begin
      m_sh_entry[(w-12'h100)/4] = merged(m_sh_entry[(w-12'h100)/4], data, strb) & EntryFieldMask;
    end else if (w >= 12'h200 && w < 12'h300 && w[5:2] < NumCarFields) begin
      value = merged(m_sh_car[w[7:6]][w[5:2]], data, strb);
      case (int'(w[5:2]))
        FieldRntiValid: value &= RntiValidMask;
        FieldSizes: ;
        FieldCceBase: value &= CceBaseMask;
        FieldCceCount: if (value > CcesPerHalf) value = CcesPerHalf;
        default: value &= RntiMask;
      endcase
      m_sh_car[w[7:6]][w[5:2]] = value;
    end else begin
      case (w)
        RegCtrl: m_ctrl = merged(m_ctrl, data, strb) & CtrlMask;
        RegCommit: if (strb[0] && data[0]) m_commit = 1'b1;
        RegTableCount: begin
          value = merged(m_sh_count, data, strb);
          m_sh_count = (value > TableDepth) ? TableDepth : value;
        end
        RegMarginThresh: m_margin = merged(m_margin, data, strb) & MarginMask;
        RegIrqEnable: m_irq_en = merged(m_irq_en, data, strb) & IrqMask;
        RegIrqPending: m_irq_pend &= ~(data & strb_mask(strb));
        RegBusErrStatus: if (strb[0] && data[0]) m_bus_err = 1'b0;
        default: ;
      endcase
    end
  endtask

  function automatic logic [31:0] entry_word(entry_t e);
    return 32'(e.first_cce) | (32'(e.al) << EntryAlShift) | (32'(e.carrier) << EntryCarrierShift) |
        (32'(e.size_mask) << EntryMaskShift) | (32'(e.prio) << EntryPrioShift) |
        (32'(e.kind) << EntryKindShift);
  endfunction

  // Bit index of the one set bit of a record, as laid out by the package
  function automatic int unsigned one_bit(logic [127:0] bits);
    for (int i = 0; i < 128; i++) begin
      if (bits[i]) return i;
    end
    return 0;
  endfunction

  function automatic logic [31:0] car_field(carrier_t car, int f);
    if (f < NumRntis) return 32'(car.rnti[f]);
    case (f)
      FieldRntiValid: return 32'(car.rnti_valid);
      FieldSizes: return {car.size_a[3], car.size_a[2], car.size_a[1], car.size_a[0]};
      FieldCceBase: return 32'(car.cce_base);
      default: return 32'(car.cce_count);
    endcase
  endfunction

  // Outputs against the model, before the edge updates either
  task automatic check_outputs();
    logic [31:0] pend_en = m_irq_pend & m_irq_en;
    if (pready !== !m_first) $fatal(1, "cycle %0d: PREADY %b", cycle, pready);
    if (irq !== |pend_en) $fatal(1, "cycle %0d: irq %b, pending %h enable %h", cycle, irq,
                                 m_irq_pend, m_irq_en);
    if (irq) n_irq_high++;
    if (ctrl.enable !== m_ctrl[0] || ctrl.et_enable !== m_ctrl[1] || ctrl.al_enable !== m_ctrl[2] ||
        ctrl.screen_enable !== m_ctrl[CtrlScreenBit] ||
        32'(ctrl.margin_thresh) !== m_margin ||
        ctrl.desc_base !== {m_ring[0][RingBaseHi][7:0], m_ring[0][RingBaseLo]} ||
        32'(ctrl.desc_size_log) !== m_ring[0][RingSizeLog] ||
        32'(ctrl.desc_rd_idx) !== m_ring[0][RingRdIdx] ||
        ctrl.stat_base !== {m_ring[1][RingBaseHi][7:0], m_ring[1][RingBaseLo]} ||
        32'(ctrl.stat_size_log) !== m_ring[1][RingSizeLog] ||
        32'(ctrl.stat_rd_idx) !== m_ring[1][RingRdIdx]) begin
      $fatal(1, "cycle %0d: control outputs differ from the model", cycle);
    end
    for (int t = 0; t < Tables; t++) begin
      if (32'(screen_thresh[t]) !== m_screen[t]) begin
        $fatal(1, "cycle %0d: screen threshold %0d output %h, expected %h", cycle, t,
               screen_thresh[t], m_screen[t]);
      end
    end
    if (32'(bounds_out) !== m_bounds) begin
      $fatal(1, "cycle %0d: boundary output %h, expected %h", cycle, bounds_out, m_bounds);
    end
    if (32'(bank.count) !== m_act_count) begin
      $fatal(1, "cycle %0d: active count %0d, expected %0d", cycle, bank.count, m_act_count);
    end
    for (int i = 0; i < TableDepth; i++) begin
      if (entry_word(bank.entry[i]) !== m_act_entry[i]) begin
        $fatal(1, "cycle %0d: active entry %0d is %h, expected %h", cycle, i,
               entry_word(bank.entry[i]), m_act_entry[i]);
      end
    end
    for (int c = 0; c < NumCarriers; c++) begin
      for (int f = 0; f < NumCarFields; f++) begin
        if (car_field(bank.carrier[c], f) !== m_act_car[c][f]) begin
          $fatal(1, "cycle %0d: active carrier %0d field %0d is %h, expected %h", cycle, c, f,
                 car_field(bank.carrier[c], f), m_act_car[c][f]);
        end
      end
    end
  endtask

  logic [31:0] next_rdata;
  logic        next_err;
  logic        setup_first = 1'b0;

  // Read port: grants against the fixed priority, and the table one cycle after its grant
  logic [Engines-1:0] exp_rsp = '0;
  mstop_req_t         exp_req;

  task automatic check_port();
    logic [Engines-1:0] want = '0;
    for (int e = 0; e < int'(Engines); e++) begin
      if (req_valid[e] && want == '0) want[e] = 1'b1;
    end
    if (gnt !== want) $fatal(1, "cycle %0d: grants %b for requests %b", cycle, gnt, req_valid);
    if (rsp_valid !== exp_rsp) $fatal(1, "cycle %0d: responses %b, expected %b", cycle, rsp_valid, exp_rsp);
    if (exp_rsp != '0) begin
      int unsigned t = 4 * int'(exp_req.al) + class_of(exp_req.k, m_bounds);
      if (rsp !== table_model(t)) begin
        $fatal(1, "cycle %0d: table for level %0d K %0d is %h, expected table %0d %h", cycle,
               exp_req.al, exp_req.k, rsp, t, table_model(t));
      end
      n_class[class_of(exp_req.k, m_bounds)]++;
      for (int b = 0; b < 3; b++) if (exp_req.k == m_bounds[8*b+:8]) n_on_bound++;
    end
    exp_rsp = '0;
    for (int e = 0; e < int'(Engines); e++) begin
      if (want[e]) begin
        exp_rsp[e] = 1'b1;
        exp_req = req[e];
        n_grants++;
      end
    end
    if (&req_valid && Engines > 1) n_both_ask++;
    if (req_valid != '0 && (req_valid & ~want) != '0) n_waits++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      m_first = 1'b1;
      exp_rsp = '0;
    end else begin
      logic done;
      logic [31:0] irq_set;
      logic [31:0] irq_clear;

      cycle++;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
      check_outputs();
      check_port();

      // Completing transfer against the values of the cycle before
      done = psel && penable && pready;
      if (done) begin
        if (!pwrite && is_gate(paddr)) n_gate_reads++;
        if (!pwrite && (paddr & 12'hFFC) == CntEscalatedAddr) n_escalated_reads++;
        if (!pwrite && is_screen(paddr)) n_screen_reads++;
        if (!pwrite && (paddr & 12'hFFC) == CntScreenedAddr) n_screened_reads++;
        if (pslverr !== next_err) begin
          $fatal(1, "cycle %0d: PSLVERR %b for %s of %h, expected %b", cycle, pslverr,
                 pwrite ? "write" : "read", paddr, next_err);
        end
        if (!pwrite && prdata !== next_rdata) begin
          $fatal(1, "cycle %0d: read of %h gave %h, expected %h", cycle, paddr, prdata,
                 next_rdata);
        end
        if (pwrite) n_writes++;
        else n_reads++;
        if (next_err && kind_of(paddr) == KUnmapped) n_err_unmapped++;
        if (next_err && kind_of(paddr) == KRo) n_err_ro++;
        if (pwrite && pstrb != 4'hF && pstrb != 4'h0) n_partial_strb++;
        if (setup_first) n_first_cycle++;
      end else if (pslverr !== 1'b0) begin
        $fatal(1, "cycle %0d: PSLVERR outside a completing transfer", cycle);
      end
      if (psel && !penable) setup_first = m_first;
      next_rdata = model_read(paddr);
      next_err = kind_of(paddr) == KUnmapped || (pwrite && kind_of(paddr) == KRo);

      // Commit sampled at the turn start, before this cycle's write
      if (turn_start) begin
        if (m_commit) begin
          m_act_count = m_sh_count;
          m_act_entry = m_sh_entry;
          m_act_car = m_sh_car;
          n_copies++;
        end
        m_commit = 1'b0;
        if (done && pwrite && kind_of(paddr) == KBank) n_write_in_turn++;
        if (done && pwrite && kind_of(paddr) == KCommit && pwdata[0]) n_commit_in_turn++;
      end

      // Interrupt causes
      irq_set = '0;
      irq_set[IrqSlotDone] = evt[EvSlotDone];
      irq_set[IrqDescWritten] = evt[EvDescWritten];
      irq_set[IrqRingOverflow] = evt[EvDescOvf] | evt[EvStatOvf];
      irq_set[IrqBusError] = evt[EvBusErr];
      irq_set[IrqStreamError] = evt[EvFraming] | evt[EvStrobe];
      irq_set[IrqOverrun] = evt[EvOverrun] | evt[EvSlotLost];

      // Write, then the events, which win over a clear of the same bit
      irq_clear = '0;
      if (done && pwrite && kind_of(paddr) == KStatic && !m_cfg_idle) begin
        n_static_refused++;
        if (is_gate(paddr)) n_gate_refused++;
        if (is_screen(paddr)) n_screen_refused++;
      end else if (done && pwrite && !next_err_of(paddr)) begin
        if ((paddr & 12'hFFC) == RegIrqPending) irq_clear = pwdata & strb_mask(pstrb);
        if (kind_of(paddr) == KStatic && pstrb != 4'hF && pstrb != 4'h0) n_static_partial++;
        model_write(paddr, pwdata, pstrb);
      end

      // CFG_IDLE of the next cycle, which is the access cycle of a transfer in its setup phase
      m_cfg_idle = !m_ctrl[0] && sched_idle;
      if (pwrite && kind_of(paddr) == KStatic && !m_cfg_idle) next_err = 1'b1;
      if ((irq_set & irq_clear) != 0) n_set_clear_meet++;
      m_irq_pend |= irq_set;
      if (evt[EvBusErr]) m_bus_err = 1'b1;

      // Counters
      if (stats_valid) begin
        m_stats[0] = 32'(stats.slot);
        m_stats[1] = 32'(stats.jobs_decoded);
        m_stats[2] = 32'(stats.entries_merged);
        m_stats[3] = 32'(stats.detected);
        m_stats[4] = 32'(stats.early_term);
        m_stats[5] = 32'(stats.dropped);
        m_stats[6] = 32'(stats.invalid);
        m_stats[7] = 32'(stats.missing_cce);
        m_stats[8] = 32'(stats.escalated);
        m_stats[9] = 32'(stats.screened);
        n_stats++;
      end
      count_error(0, evt[EvFraming]);
      count_error(1, evt[EvStrobe]);
      count_error(2, evt[EvDescOvf]);
      count_error(3, evt[EvStatOvf]);
      count_error(4, evt[EvBusErr]);
      count_error(5, evt[EvSlotLost]);

      m_first = 1'b0;
    end
  end

  function automatic bit is_gate(logic [11:0] addr);
    int t;
    return mstop_of(addr & 12'hFFC, t) == GateReg;
  endfunction

  function automatic bit is_screen(logic [11:0] addr);
    int t;
    return mstop_of(addr & 12'hFFC, t) == ScreenReg;
  endfunction

  function automatic logic next_err_of(logic [11:0] addr);
    return kind_of(addr) == KUnmapped || kind_of(addr) == KRo;
  endfunction

  task automatic count_error(int i, logic pulse);
    if (pulse) begin
      if (m_err[i] == '1) n_saturated++;
      else m_err[i]++;
    end
  endtask

  // Outputs in reset
  always @(negedge clk) begin
    if (!rst_n && (pready !== 1'b0 || irq !== 1'b0 || pslverr !== 1'b0)) begin
      $fatal(1, "outputs active in reset");
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  // Background events, status, stats and turn starts
  bit bg_on = 1'b0;
  logic idle_before = 1'b1;

  // The scheduler leaves its idle state only while ENABLE is set, and the engines hold jobs
  // only after it has been busy for a cycle. A granted request is dropped, a waiting one held,
  // and engine 0 never asks in two cycles running, as an engine asks once per decode.
  task automatic bg_work();
    logic [Engines-1:0] asked;
    logic [Engines-1:0] granted;
    asked   = req_valid;
    granted = gnt;
    req_valid &= ~granted;
    if (sched_idle && m_ctrl[0] && $urandom_range(15) == 0) sched_idle = 1'b0;
    else if (!sched_idle && $urandom_range(25) == 0) sched_idle = 1'b1;
    engines_busy = !sched_idle && !idle_before;
    idle_before = sched_idle;
    for (int e = 0; e < int'(Engines); e++) begin
      if (!req_valid[e] && engines_busy && !(e == 0 && asked[0]) && $urandom_range(3) == 0) begin
        req_valid[e] = 1'b1;
        req[e] = random_req();
      end
    end
  endtask

  function automatic slot_stats_t random_stats();
    return slot_stats_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // Levels 0 to 4, and K at, just below or just above a class boundary or anywhere
  function automatic mstop_req_t random_req();
    mstop_req_t r;
    int unsigned b = $urandom_range(2);
    r.al = 3'($urandom_range(Levels - 1));
    case ($urandom_range(3))
      0: r.k = m_bounds[8*b+:8];
      1: r.k = m_bounds[8*b+:8] - 8'd1;
      2: r.k = m_bounds[8*b+:8] + 8'd1;
      default: r.k = 8'($urandom);
    endcase
    return r;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      evt = '0;
      turn_start = 1'b0;
      stats_valid = 1'b0;
      sched_idle = 1'b1;
      idle_before = 1'b1;
      engines_busy = 1'b0;
      req_valid = '0;
    end else if (bg_on) begin
      bg_work();
      for (int i = 0; i < NumEvents; i++) evt[i] = ($urandom_range(24) == 0);
      turn_start = ($urandom_range(30) == 0);
      stats_valid = ($urandom_range(40) == 0);
      stats = random_stats();
      if ($urandom_range(7) == 0) begin
        {turn_active, walking, in_flight, ingest_half} = 4'($urandom());
        slot_count = SlotNumW'($urandom());
        desc_wr_idx = RingIdxW'($urandom());
        stat_wr_idx = RingIdxW'($urandom());
      end
    end
  end

  // One APB transfer. Optional stimulus lands in its completing cycle.
  task automatic apb(input logic wr, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input logic turn_at_end = 1'b0,
                     input logic [NumEvents-1:0] evt_at_end = '0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = addr;
    pwdata = wr ? data : $urandom();
    pstrb = wr ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) @(negedge clk);
    if (turn_at_end) turn_start = 1'b1;
    if (evt_at_end != 0) evt = evt_at_end;
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (turn_at_end) turn_start = 1'b0;
    if (evt_at_end != 0) evt = '0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
  endtask

  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_turn();
    @(negedge clk);
    turn_start = 1'b1;
    @(negedge clk);
    turn_start = 1'b0;
  endtask

  task automatic expect_value(string what, logic [31:0] got, logic [31:0] want);
    if (got !== want) $fatal(1, "%s: %h, expected %h", what, got, want);
  endtask

  // Every mapped address
  logic [11:0] mapped_addrs[$];

  initial begin
    for (int a = 0; a < 'h1000; a += 4) begin
      if (kind_of(12'(a)) != KUnmapped) mapped_addrs.push_back(12'(a));
    end
  end

  // ------------------------------------------------------------------
  // C header against the package
  // ------------------------------------------------------------------

  task automatic check_header();
    desc_beat0_t desc_kind;
    stat_rec_t stat_kind;
    stat_rec_t stat_form;
    logic [31:0] fields[$];
    logic [11:0] pkg_offsets[$] = '{
        RegId, RegBuild, RegCtrl, RegCommit,
        RegTableCount, RegMarginThresh, RegStatus,
        RegIrqEnable, RegIrqPending, RegSlotCount, RegBusErrStatus,
        RegDescBaseLo, RegDescBaseHi, RegDescSizeLog, RegDescWrIdx,
        RegDescRdIdx, RegStatBaseLo, RegStatBaseHi, RegStatSizeLog,
        RegStatWrIdx, RegStatRdIdx,
        RegCntSlot, RegCntJobs, RegCntMerged, RegCntDetected,
        RegCntEarly, RegCntDropped, RegCntInvalid, RegCntMissing,
        RegErrFraming, RegErrStrobe, RegErrDescOvf, RegErrStatOvf,
        RegErrBus, RegErrSlotLost,
        RegMstopBounds, RegMstopTableBase, 12'(MstopTableStride),
        RegMstopTableBase, RegMstopTableBase + 12'(MstopTableStride * 19 + 4 * 7),
        RegMstopTableBase + 12'(MstopTableStride * (4 * 4 + 3)),
        RegMstopTableBase + 12'(MstopTableStride * (4 * 2 + 1) + 4 * 5),
        RegEntryBase, RegCarrierBase, 12'(CarrierStride),
        CarRnti0, CarRntiValid, CarSizes, CarCceBase, CarCceCount,
        RegEntryBase, RegEntryBase + 12'(4 * (TableDepth - 1)),
        RegCarrierBase + CarRnti0,
        RegCarrierBase + 12'(3 * CarrierStride) + CarRnti0 + 12'(4 * (NumRntis - 1)),
        RegCarrierBase + 12'(1 * CarrierStride) + CarRntiValid,
        RegCarrierBase + 12'(2 * CarrierStride) + CarSizes,
        RegCarrierBase + 12'(3 * CarrierStride) + CarCceBase,
        RegCarrierBase + 12'(3 * CarrierStride) + CarCceCount,
        CntEscalatedAddr, GateOffset, gate_addr(0), gate_addr(19), gate_addr(4 * 2 + 3),
        CntScreenedAddr, ScreenOffset, screen_addr(0), screen_addr(19), screen_addr(4 * 3 + 2)
    };
    desc_beat3_t beat3;
    stat_rec_t stat_screened;

    desc_kind = '0;
    desc_kind.kind = KindPbch;
    stat_kind = '0;
    stat_kind.kind = KindPbch;
    stat_form = '0;
    stat_form.reason.pbch_form = 1'b1;

    // Field shifts and in-place masks as the model above uses them
    fields = '{
        0, 32'h3, 4, 32'h10, 5, 32'h20, 8, 32'hF00,
        0, 32'h1, 1, 32'h2,
        0, 32'h1,
        0, 32'h7F,
        0, MarginMask,
        0, 32'hFFF, 16, 32'h0FFF_0000, MstopSteps, Levels,
        Classes, Tables, TableRegs,
        0, 32'hFF, 8, 32'hFF00, 16, 32'hFF_0000,
        0, 32'h1, 1, 32'h2, 2, 32'h4, 3, 32'h8,
        StatusCfgIdle, 32'h1 << StatusCfgIdle, 32'h1 << StatusCfgIdle,
        0, 32'h1,
        0, 32'hFF, EntryAlShift, 32'h7 << EntryAlShift,
        EntryCarrierShift, 32'h3 << EntryCarrierShift,
        EntryMaskShift, 32'hF << EntryMaskShift,
        EntryPrioShift, 32'h3 << EntryPrioShift,
        EntryKindShift, 32'h1 << EntryKindShift,
        32'(KindPdcch), 32'(KindPbch), PbchAlCode, PbchPayload,
        32'(PbchAl), PbchA,
        one_bit(desc_kind) - 32, 32'h1 << (one_bit(desc_kind) - 32),
        32'(KindPdcch), 32'(KindPbch),
        one_bit(stat_kind) - 32, 32'h1 << (one_bit(stat_kind) - 32),
        32'h1 << (one_bit(stat_form) - 64),
        0, 32'hFF, 24, 32'hFF00_0000,
        0, RntiMask, 0, RntiValidMask, 0, CceBaseMask, 0, 32'h1FF,
        0, BaseHiMask, 0, SizeLogMask, 0, IdxMask, 0, 32'hFFFF, 0, IrqMask,
        IrqSlotDone, IrqDescWritten, IrqRingOverflow, IrqBusError, IrqStreamError, IrqOverrun,
        TableDepth, NumCarriers, NumRntis, BlockId,
        16, 32'hFFFF_0000, 8, 32'h0000_FF00, 0, 32'h0000_00FF,
        32'(IdTag), 32'(IdMajor), 32'(IdMinor),
        6, 32'h40, 32'h40,
        2, 32'h4, 32'h4,
        0, 32'hFFF, 32'hFFF,
        0, 32'h0000_FFFF, 16, 32'h0007_0000, 19, 32'h0008_0000, 20, 32'h0010_0000,
        21, 32'h03E0_0000, 26, 32'h0400_0000, 27, 32'h0800_0000,
        2, 8,
        CtrlScreenBit, 32'h8, 32'h8,
        0, ScreenMask, 0,
        StatScreenedLsb - 64, 32'hF << (StatScreenedLsb - 64)
    };

    // The package and the descriptor layout agree with the interface on the new offsets
    if (RegCntEscalated != CntEscalatedAddr || GateThreshOffset != int'(GateOffset)) begin
      $fatal(1, "package offsets of CNT_ESCALATED or GATE_THRESH differ from the interface");
    end
    beat3 = '0;
    beat3.list = '1;
    if (beat3 != 128'h03E0_0000) $fatal(1, "descriptor list field at %h", beat3);
    beat3 = '0;
    beat3.al_enabled = 1'b1;
    if (one_bit(beat3) != 26) $fatal(1, "descriptor al_enabled at bit %0d", one_bit(beat3));
    beat3 = '0;
    beat3.escalated = 1'b1;
    if (one_bit(beat3) != 27) $fatal(1, "descriptor escalated at bit %0d", one_bit(beat3));
    n_header_items += 3;

    // Release 1.3: the screen offsets, the enable at reset and the per-size screened bits of
    // the status record at bits 73:70
    if (RegCntScreened != CntScreenedAddr || ScreenThreshOffset != int'(ScreenOffset)) begin
      $fatal(1, "package offsets of CNT_SCREENED or SCREEN_THRESH differ from the interface");
    end
    if (ScreenEnableReset != CtrlReset[CtrlScreenBit]) begin
      $fatal(1, "package SCREEN_ENABLE reset %b differs from the interface", ScreenEnableReset);
    end
    stat_screened = '0;
    stat_screened.size_screened = 4'b0001;
    if (one_bit(stat_screened) != StatScreenedLsb) begin
      $fatal(1, "status record size_screened at bit %0d", one_bit(stat_screened));
    end
    stat_screened = '0;
    stat_screened.size_screened = '1;
    if (stat_screened != 128'hF << StatScreenedLsb) begin
      $fatal(1, "status record size_screened covers %h", stat_screened);
    end
    n_header_items += 4;

    if (hnd_c_reg_count() != pkg_offsets.size()) begin
      $fatal(1, "C header lists %0d offsets, the package %0d", hnd_c_reg_count(),
             pkg_offsets.size());
    end
    foreach (pkg_offsets[i]) begin
      if (hnd_c_reg_offset(i) != 32'(pkg_offsets[i])) begin
        $fatal(1, "C header offset %0d is %h, the package has %h", i, hnd_c_reg_offset(i),
               pkg_offsets[i]);
      end
      n_header_items++;
    end
    if (hnd_c_field_count() != fields.size()) begin
      $fatal(1, "C header lists %0d field values, expected %0d", hnd_c_field_count(),
             fields.size());
    end
    foreach (fields[i]) begin
      if (hnd_c_field(i) != fields[i]) begin
        $fatal(1, "C header field value %0d is %h, expected %h", i, hnd_c_field(i), fields[i]);
      end
      n_header_items++;
    end
  endtask

  // ------------------------------------------------------------------
  // Directed sequences
  // ------------------------------------------------------------------

  task automatic read_all();
    logic [31:0] value;
    foreach (mapped_addrs[i]) rd(mapped_addrs[i], value);
  endtask

  task automatic reset_values();
    logic [31:0] value;
    read_all();
    rd(RegId, value);
    expect_value("ID", value, IdValue);
    expect_value("ID against the C header", value, hnd_c_id_value());
    rd(RegCtrl, value);
    expect_value("CTRL after reset", value, CtrlReset);
    for (int t = 0; t < Tables; t++) begin
      rd(gate_addr(t), value);
      expect_value($sformatf("GATE_THRESH[%0d] after reset", t), value, GateReset);
    end
    rd(CntEscalatedAddr, value);
    expect_value("CNT_ESCALATED after reset", value, 0);
    rd(CntScreenedAddr, value);
    expect_value("CNT_SCREENED after reset", value, 0);
    if (ctrl.screen_enable !== 1'b1) begin
      $fatal(1, "screen_enable output %b after reset", ctrl.screen_enable);
    end
    for (int t = 0; t < Tables; t++) begin
      rd(screen_addr(t), value);
      expect_value($sformatf("SCREEN_THRESH[%0d] after reset", t), value, r_screen[t]);
      expect_value($sformatf("screen threshold %0d output after reset", t), 32'(screen_thresh[t]),
                   r_screen[t]);
    end
    expect_value("boundary output after reset", 32'(bounds_out), r_bounds);
    rd(RegStatus, value);
    expect_value("STATUS.CFG_IDLE after reset", value & (32'h1 << StatusCfgIdle),
                 32'h1 << StatusCfgIdle);
    rd(BoundsAddr, value);
    expect_value("MSTOP_BOUNDS after reset", value, r_bounds);
    for (int t = 0; t < Tables; t++) begin
      for (int i = 0; i < TableRegs; i++) begin
        rd(TableFirst + 12'(t) * TableStride + 12'(4 * i), value);
        expect_value($sformatf("MSTOP_TABLE[%0d][%0d] after reset", t, i), value, r_mstop[t][i]);
      end
    end
    rd(RegBuild, value);
    expect_value("BUILD", value, BuildValue);
  endtask

  task automatic access_types();
    logic [31:0] value;
    logic err;
    foreach (mapped_addrs[i]) begin
      logic [11:0] a = mapped_addrs[i];
      wr(a, $urandom());
      wr(a, $urandom(), 4'($urandom()));
      apb(1'b1, a, $urandom(), 4'hF, value, err);
      if (err !== (kind_of(a) == KRo || (kind_of(a) == KStatic && !m_cfg_idle))) begin
        $fatal(1, "PSLVERR %b on a write to %h", err, a);
      end
      rd(a, value);
    end
    for (int i = 0; i < 200; i++) begin
      logic [11:0] a;
      do a = 12'($urandom()); while (kind_of(a) != KUnmapped);
      apb(i % 2 == 0, a, $urandom(), 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR at unmapped %h", a);
      if (i % 2 == 1 && value !== '0) $fatal(1, "unmapped read returned %h", value);
    end

    // Every hole inside each carrier's register block
    for (int c = 0; c < NumCarriers; c++) begin
      for (int f = NumCarFields; f < 16; f++) begin
        logic [11:0] a = 12'h200 + 12'(c * 64 + f * 4);
        apb(1'b1, a, $urandom(), 4'hF, value, err);
        if (err !== 1'b1) $fatal(1, "no PSLVERR on a write to the carrier hole %h", a);
        apb(1'b0, a, '0, 4'h0, value, err);
        if (err !== 1'b1 || value !== '0) $fatal(1, "carrier hole %h read %h, PSLVERR %b", a, value, err);
      end
    end
  endtask

  // Writes the shadow table and carriers from local copies, so that the active bank can be
  // checked against what software meant
  logic [31:0] sw_entry[TableDepth];
  logic [31:0] sw_car[NumCarriers][NumCarFields];

  task automatic write_table(int unsigned count);
    wr(RegTableCount, count);
    for (int i = 0; i < TableDepth; i++) begin
      sw_entry[i] = $urandom() & EntryFieldMask;
      wr(RegEntryBase + 12'(4 * i), sw_entry[i]);
    end
  endtask

  task automatic write_carriers();
    for (int c = 0; c < NumCarriers; c++) begin
      for (int f = 0; f < NumCarFields; f++) begin
        logic [31:0] value = $urandom();
        case (f)
          FieldRntiValid: value &= RntiValidMask;
          FieldSizes: ;
          FieldCceBase: value &= CceBaseMask;
          FieldCceCount: value = $urandom_range(CcesPerHalf);
          default: value &= RntiMask;
        endcase
        sw_car[c][f] = value;
        wr(RegCarrierBase + 12'(c * CarrierStride + 4 * f), value);
      end
    end
  endtask

  task automatic expect_active(string what, int unsigned count);
    idle(1);
    if (32'(bank.count) !== count) $fatal(1, "%s: active count %0d", what, bank.count);
    for (int i = 0; i < TableDepth; i++) begin
      expect_value({what, ": active entry"}, entry_word(bank.entry[i]), sw_entry[i]);
    end
    for (int c = 0; c < NumCarriers; c++) begin
      for (int f = 0; f < NumCarFields; f++) begin
        expect_value({what, ": active carrier field"}, car_field(bank.carrier[c], f),
                     sw_car[c][f]);
      end
    end
  endtask

  task automatic bank_sequences();
    logic [31:0] value;
    logic err;
    logic [31:0] old_entry;

    // Commit copies the shadow at the next turn only
    write_carriers();
    write_table(20);
    wr(RegCommit, 1);
    rd(RegCommit, value);
    expect_value("COMMIT pending", value, 1);
    idle(3);
    if (bank.count !== 0) $fatal(1, "bank copied without a turn");
    pulse_turn();
    expect_active("first commit", 20);
    rd(RegCommit, value);
    expect_value("COMMIT after the turn", value, 0);

    // A turn without a commit leaves the active bank alone
    wr(RegEntryBase, 32'h0300_1234);
    pulse_turn();
    expect_active("turn without commit", 20);

    // Table-only rewrite keeps the carrier records
    write_table(33);
    wr(RegCommit, 1);
    pulse_turn();
    expect_active("table-only rewrite", 33);

    // A shadow write in the turn cycle belongs to the next commit
    old_entry = sw_entry[5];
    wr(RegCommit, 1);
    apb(1'b1, RegEntryBase + 12'(4 * 5), 32'h0201_0307, 4'hF, value, err, 1'b1);
    sw_entry[5] = old_entry;
    expect_active("write in the turn cycle", 33);
    rd(RegEntryBase + 12'(4 * 5), value);
    expect_value("shadow after the turn-cycle write", value, 32'h0201_0307 & EntryFieldMask);
    rd(RegCommit, value);
    expect_value("COMMIT after the turn-cycle write", value, 0);
    wr(RegCommit, 1);
    pulse_turn();
    sw_entry[5] = 32'h0201_0307 & EntryFieldMask;
    expect_active("write taken at the next commit", 33);

    // A COMMIT write in the turn cycle without a pending commit waits for the next turn
    wr(RegTableCount, 7);
    apb(1'b1, RegCommit, 1, 4'hF, value, err, 1'b1);
    expect_active("commit written in the turn cycle", 33);
    rd(RegCommit, value);
    expect_value("COMMIT kept for the next turn", value, 1);
    pulse_turn();
    expect_active("commit taken at the next turn", 7);

    // A COMMIT write in the turn cycle with one pending: copy now and stay pending
    wr(RegCommit, 1);
    wr(RegTableCount, 64 + 5);
    apb(1'b1, RegCommit, 1, 4'h1, value, err, 1'b1);
    expect_active("pending commit with a COMMIT write in the turn", 64);
    rd(RegCommit, value);
    expect_value("COMMIT still pending", value, 1);
    wr(RegTableCount, 12);
    pulse_turn();
    expect_active("copy of the commit written in the turn", 12);

    // PSTRB on an entry and CCE_COUNT saturation
    wr(RegEntryBase + 12'(4 * 9), 32'hFFFF_FFFF, 4'b0100);
    rd(RegEntryBase + 12'(4 * 9), value);
    expect_value("entry under PSTRB", value, (sw_entry[9] & 32'hFF00_FFFF) | 32'h000F_0000);

    // Kind bit, with the reserved bits above it
    old_entry = value;
    wr(RegEntryBase + 12'(4 * 9), 32'hF000_0000, 4'b1000);
    rd(RegEntryBase + 12'(4 * 9), value);
    expect_value("entry kind bit", value, (old_entry & 32'h00FF_FFFF) | 32'h1000_0000);
    wr(RegEntryBase + 12'(4 * 9), 32'hE000_0000, 4'b1000);
    rd(RegEntryBase + 12'(4 * 9), value);
    expect_value("entry kind bit cleared", value, old_entry & 32'h00FF_FFFF);
    wr(RegCarrierBase + CarCceCount, 32'h0000_0101);
    rd(RegCarrierBase + CarCceCount, value);
    expect_value("CCE_COUNT above 256", value, 256);
    wr(RegCarrierBase + CarCceCount, 32'h0000_0300, 4'b0010);
    rd(RegCarrierBase + CarCceCount, value);
    expect_value("CCE_COUNT byte 1 above 256", value, 256);
  endtask

  function automatic logic [11:0] table_addr(int unsigned t, int unsigned i);
    return TableFirst + 12'(t) * TableStride + 12'(4 * i);
  endfunction

  function automatic logic [11:0] gate_addr(int unsigned t);
    return TableFirst + 12'(t) * TableStride + GateOffset;
  endfunction

  function automatic logic [11:0] screen_addr(int unsigned t);
    return TableFirst + 12'(t) * TableStride + ScreenOffset;
  endfunction

  // CTRL.AL_ENABLE on its own and beside the other bits, under byte lanes. Without the adaptive
  // list the bit reads 0 whatever is written.
  task automatic ctrl_sequences();
    logic [31:0] value;
    wr(RegCtrl, 32'h4);
    rd(RegCtrl, value);
    expect_value("CTRL with AL_ENABLE alone", value, 32'h4 & CtrlMask);
    if (ctrl.al_enable !== AdaptiveList) $fatal(1, "al_enable output %b", ctrl.al_enable);
    wr(RegCtrl, 32'h0);
    rd(RegCtrl, value);
    expect_value("CTRL cleared", value, 0);
    if (ctrl.al_enable !== 1'b0) $fatal(1, "al_enable output %b after a clear", ctrl.al_enable);
    wr(RegCtrl, 32'hFFFF_FFFF, 4'b1110);
    rd(RegCtrl, value);
    expect_value("CTRL after a write without byte 0", value, 0);
    wr(RegCtrl, 32'hFFFF_FFFE);
    rd(RegCtrl, value);
    expect_value("CTRL with every bit but ENABLE written", value, 32'hE & CtrlMask);
    if (ctrl.screen_enable !== 1'b1) $fatal(1, "screen_enable output %b", ctrl.screen_enable);
    wr(RegCtrl, 32'h2);
    rd(RegCtrl, value);
    expect_value("CTRL with AL_ENABLE and SCREEN_ENABLE cleared", value, 32'h2);
    if (ctrl.screen_enable !== 1'b0) begin
      $fatal(1, "screen_enable output %b after a clear", ctrl.screen_enable);
    end

    // SCREEN_ENABLE alone, beside ENABLE, and under byte lanes
    wr(RegCtrl, 32'h8);
    rd(RegCtrl, value);
    expect_value("CTRL with SCREEN_ENABLE alone", value, 32'h8);
    if (ctrl.screen_enable !== 1'b1 || ctrl.enable !== 1'b0) begin
      $fatal(1, "enable outputs %b %b with SCREEN_ENABLE alone", ctrl.enable, ctrl.screen_enable);
    end
    wr(RegCtrl, 32'h0000_0009);
    rd(RegCtrl, value);
    expect_value("CTRL with ENABLE and SCREEN_ENABLE", value, 32'h9);
    wr(RegCtrl, 32'h0000_0001);
    rd(RegCtrl, value);
    expect_value("CTRL with SCREEN_ENABLE cleared while enabled", value, 32'h1);
    wr(RegCtrl, 32'hFFFF_FF08, 4'b1110);
    rd(RegCtrl, value);
    expect_value("CTRL after SCREEN_ENABLE written without byte 0", value, 32'h1);
    wr(RegCtrl, 32'h0000_000A, 4'b0001);
    rd(RegCtrl, value);
    expect_value("CTRL back at its reset value", value, CtrlReset);
    if (ctrl.screen_enable !== 1'b1) $fatal(1, "screen_enable output %b", ctrl.screen_enable);
    wr(RegCtrl, 32'h2);
  endtask

  // Static configuration rule, byte lanes and the removed release 1.1 offsets, with
  // expectations from local copies
  task automatic mstop_sequences();
    logic [31:0] value;
    logic [31:0] sw_mstop[Tables][TableRegs];
    logic [31:0] sw_gate[Tables];
    logic [31:0] sw_screen[Tables];
    logic [31:0] sw_bounds;
    logic [31:0] odd_bounds[2] = '{32'h0064_A03C, 32'h0050_5028};
    logic err;

    // Distinct contents in every table while the block is idle
    wr(RegCtrl, 32'h2);
    for (int t = 0; t < Tables; t++) begin
      for (int i = 0; i < TableRegs; i++) begin
        sw_mstop[t][i] = (32'(t * 8 + i + 1) << 20) | 32'(t * 8 + i + 3);
        apb(1'b1, table_addr(t, i), sw_mstop[t][i] | 32'hF000_F000, 4'hF, value, err);
        if (err !== 1'b0) $fatal(1, "PSLVERR on an idle write to MSTOP_TABLE[%0d][%0d]", t, i);
      end
    end
    for (int t = 0; t < Tables; t++) begin
      sw_gate[t] = 32'(t * 97 + 5) & GateMask;
      apb(1'b1, gate_addr(t), 32'(t * 97 + 5) | 32'hFFFF_F000, 4'hF, value, err);
      if (err !== 1'b0) $fatal(1, "PSLVERR on an idle write to GATE_THRESH[%0d]", t);
    end
    for (int t = 0; t < Tables; t++) begin
      sw_screen[t] = 32'(t * 151 + 11) & ScreenMask;
      apb(1'b1, screen_addr(t), sw_screen[t] | 32'hABCD_E000, 4'hF, value, err);
      if (err !== 1'b0) $fatal(1, "PSLVERR on an idle write to SCREEN_THRESH[%0d]", t);
    end
    sw_bounds = 32'h008C_643C;
    wr(BoundsAddr, sw_bounds | 32'hFF00_0000);
    for (int t = 0; t < Tables; t++) begin
      for (int i = 0; i < TableRegs; i++) begin
        rd(table_addr(t, i), value);
        expect_value($sformatf("MSTOP_TABLE[%0d][%0d]", t, i), value, sw_mstop[t][i]);
      end
    end
    rd(BoundsAddr, value);
    expect_value("MSTOP_BOUNDS", value, sw_bounds);
    for (int t = 0; t < Tables; t++) begin
      rd(gate_addr(t), value);
      expect_value($sformatf("GATE_THRESH[%0d]", t), value, sw_gate[t]);
    end
    expect_screen("idle writes", sw_screen, sw_bounds);

    // Byte lanes of a gate threshold: byte 1 holds bits 11:8 of the entry
    wr(gate_addr(13), 32'hFFFF_FFA5, 4'b0001);
    sw_gate[13] = ((sw_gate[13] & 32'hF00) | 32'h0A5) & GateMask;
    rd(gate_addr(13), value);
    expect_value("GATE_THRESH after a byte-0 write", value, sw_gate[13]);
    wr(gate_addr(13), 32'hFFFF_F3FF, 4'b0010);
    sw_gate[13] = ((sw_gate[13] & 32'h0FF) | 32'h300) & GateMask;
    rd(gate_addr(13), value);
    expect_value("GATE_THRESH after a byte-1 write", value, sw_gate[13]);
    wr(gate_addr(13), 32'hFFFF_FFFF, 4'b1100);
    rd(gate_addr(13), value);
    expect_value("GATE_THRESH after a write to bytes 2 and 3", value, sw_gate[13]);

    // Byte lanes of a screen threshold, as for the gate
    wr(screen_addr(4), 32'hFFFF_FF5A, 4'b0001);
    sw_screen[4] = (sw_screen[4] & 32'hF00) | 32'h05A;
    expect_screen("SCREEN_THRESH after a byte-0 write", sw_screen, sw_bounds);
    wr(screen_addr(4), 32'hFFFF_FCFF, 4'b0010);
    sw_screen[4] = (sw_screen[4] & 32'h0FF) | 32'hC00;
    expect_screen("SCREEN_THRESH after a byte-1 write", sw_screen, sw_bounds);
    wr(screen_addr(4), 32'hFFFF_FFFF, 4'b1100);
    expect_screen("SCREEN_THRESH after a write to bytes 2 and 3", sw_screen, sw_bounds);
    wr(screen_addr(4), 32'hFFFF_FFFF, 4'b0000);
    expect_screen("SCREEN_THRESH after a write with no strobe", sw_screen, sw_bounds);

    // Byte lanes of a table register and of the boundaries
    wr(table_addr(7, 5), 32'hFFFF_FFFF, 4'b0100);
    sw_mstop[7][5] = (sw_mstop[7][5] & 32'hFF00_FFFF) | 32'h00FF_0000;
    rd(table_addr(7, 5), value);
    expect_value("table register after a byte-2 write", value, sw_mstop[7][5]);
    wr(table_addr(7, 5), 32'hFFFF_FFFF, 4'b1001);
    sw_mstop[7][5] = (sw_mstop[7][5] & 32'h00FF_FF00) | 32'h0F00_00FF;
    rd(table_addr(7, 5), value);
    expect_value("table register after a byte-0 and byte-3 write", value, sw_mstop[7][5]);
    wr(BoundsAddr, 32'h0050_2810, 4'b0010);
    sw_bounds = (sw_bounds & 32'hFFFF_00FF) | 32'h0000_2800;
    rd(BoundsAddr, value);
    expect_value("MSTOP_BOUNDS after a byte-1 write", value, sw_bounds);
    wr(BoundsAddr, 32'h0050_2810, 4'b0000);
    rd(BoundsAddr, value);
    expect_value("MSTOP_BOUNDS after a write with no strobe", value, sw_bounds);

    // Enabled: every write is refused and changes nothing, and reads still work
    wr(RegCtrl, 32'h3);
    rd(RegStatus, value);
    expect_value("CFG_IDLE while enabled", value & (32'h1 << StatusCfgIdle), 0);
    apb(1'b1, table_addr(3, 2), 32'h0123_0456, 4'hF, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a table write while enabled");
    apb(1'b1, BoundsAddr, 32'h0001_0101, 4'hF, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a boundary write while enabled");
    rd(table_addr(3, 2), value);
    expect_value("table after a refused write", value, sw_mstop[3][2]);
    rd(BoundsAddr, value);
    expect_value("MSTOP_BOUNDS after a refused write", value, sw_bounds);
    apb(1'b1, gate_addr(6), 32'h0000_0123, 4'hF, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a gate write while enabled");
    rd(gate_addr(6), value);
    expect_value("GATE_THRESH after a refused write", value, sw_gate[6]);
    for (int t = 0; t < Tables; t++) begin
      apb(1'b1, screen_addr(t), ~sw_screen[t], 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR on a SCREEN_THRESH[%0d] write while enabled", t);
    end
    apb(1'b1, screen_addr(0), 32'h0000_00FF, 4'b0001, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a byte write of SCREEN_THRESH while enabled");
    expect_screen("SCREEN_THRESH after refused writes", sw_screen, sw_bounds);

    // Disabled with work left: still refused until the block holds no work
    @(negedge clk);
    sched_idle = 1'b0;
    @(negedge clk);
    engines_busy = 1'b1;
    wr(RegCtrl, 32'h2);
    rd(RegStatus, value);
    expect_value("CFG_IDLE with work left", value & (32'h1 << StatusCfgIdle), 0);
    apb(1'b1, table_addr(19, 7), 32'h0FFF_0FFF, 4'hF, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a table write while busy");
    rd(table_addr(19, 7), value);
    expect_value("table after a write while busy", value, sw_mstop[19][7]);
    apb(1'b1, gate_addr(19), 32'h0000_0ABC, 4'hF, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a gate write while busy");
    rd(gate_addr(19), value);
    expect_value("GATE_THRESH after a write while busy", value, sw_gate[19]);
    for (int t = 0; t < Tables; t++) begin
      apb(1'b1, screen_addr(t), 32'h0000_0DEF, 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR on a SCREEN_THRESH[%0d] write while busy", t);
    end
    expect_screen("SCREEN_THRESH after writes while busy", sw_screen, sw_bounds);

    // The read port serves the tables while writes are refused
    port_sequences(sw_bounds);

    // Idle again: writes go through
    @(negedge clk);
    engines_busy = 1'b0;
    @(negedge clk);
    sched_idle = 1'b1;
    idle(1);
    rd(RegStatus, value);
    expect_value("CFG_IDLE when idle", value & (32'h1 << StatusCfgIdle), 32'h1 << StatusCfgIdle);
    apb(1'b1, table_addr(19, 7), 32'h0FFF_0FFF, 4'hF, value, err);
    if (err !== 1'b0) $fatal(1, "PSLVERR on a table write while idle");
    sw_mstop[19][7] = 32'h0FFF_0FFF;
    rd(table_addr(19, 7), value);
    expect_value("table after an idle write", value, sw_mstop[19][7]);
    apb(1'b1, gate_addr(19), 32'h0000_0ABC, 4'hF, value, err);
    if (err !== 1'b0) $fatal(1, "PSLVERR on a gate write while idle");
    sw_gate[19] = 32'hABC & GateMask;
    rd(gate_addr(19), value);
    expect_value("GATE_THRESH after an idle write", value, sw_gate[19]);
    for (int t = 0; t < Tables; t++) begin
      sw_screen[t] = 32'(4095 - t * 67);
      apb(1'b1, screen_addr(t), sw_screen[t], 4'hF, value, err);
      if (err !== 1'b0) $fatal(1, "PSLVERR on a SCREEN_THRESH[%0d] write while idle", t);
    end
    expect_screen("SCREEN_THRESH after idle writes", sw_screen, sw_bounds);

    // The same port checks with boundaries out of order and with two of them equal
    foreach (odd_bounds[b]) begin
      wr(BoundsAddr, odd_bounds[b]);
      rd(BoundsAddr, sw_bounds);
      expect_value("boundary output", 32'(bounds_out), odd_bounds[b] & BoundsMask);
      wr(RegCtrl, 32'h3);
      @(negedge clk);
      sched_idle = 1'b0;
      @(negedge clk);
      engines_busy = 1'b1;
      port_sequences(sw_bounds);
      wr(RegCtrl, 32'h2);
      @(negedge clk);
      engines_busy = 1'b0;
      sched_idle = 1'b1;
    end
    idle(2);

    // The release 1.1 offsets, the gate thresholds and the holes of the table windows
    foreach (removed_addrs[n]) begin
      apb(1'b1, removed_addrs[n], 32'h0123_0456, 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR on a write to %h", removed_addrs[n]);
      apb(1'b0, removed_addrs[n], '0, 4'h0, value, err);
      if (err !== 1'b1 || value !== '0) begin
        $fatal(1, "read of %h gave %h, PSLVERR %b", removed_addrs[n], value, err);
      end
    end
  endtask

  // Offsets that must be unmapped: MSTOP_TABLE and MSTOP_TABLE_L of release 1.1, the reserved
  // words of each table window after its screen threshold, and the first words above the last
  // table
  logic [11:0] removed_addrs[$];

  initial begin
    for (int a = 'h0C4; a < 'h100; a += 4) removed_addrs.push_back(12'(a));
    for (int a = 'h300; a < 'h400; a += 4) removed_addrs.push_back(12'(a));
    for (int t = 0; t < Tables; t++) begin
      for (int a = 'h28; a < 'h40; a += 4) removed_addrs.push_back(table_addr(t, 0) + 12'(a));
    end
    for (int a = 'h900; a < 'h940; a += 4) removed_addrs.push_back(12'(a));
    removed_addrs.push_back(12'hFFC);
  end

  // Screen thresholds by register and on the scheduler's outputs, with the boundaries
  task automatic expect_screen(string what, logic [31:0] sw_screen[Tables], logic [31:0] bounds);
    logic [31:0] value;
    for (int t = 0; t < Tables; t++) begin
      rd(screen_addr(t), value);
      expect_value($sformatf("%s: SCREEN_THRESH[%0d]", what, t), value, sw_screen[t]);
      expect_value($sformatf("%s: screen threshold %0d output", what, t), 32'(screen_thresh[t]),
                   sw_screen[t]);
    end
    expect_value({what, ": boundary output"}, 32'(bounds_out), bounds);
  endtask

  // Both engines in one cycle and each alone, at every level and at K around each boundary
  task automatic port_sequences(logic [31:0] bounds);
    logic [7:0] ks[$];
    ks = '{8'd0, 8'd36, 8'd56, 8'd164, 8'd255};
    for (int b = 0; b < 3; b++) begin
      ks.push_back(bounds[8*b+:8] - 8'd1);
      ks.push_back(bounds[8*b+:8]);
      ks.push_back(bounds[8*b+:8] + 8'd1);
    end
    for (int c = 0; c < int'(Levels); c++) begin
      foreach (ks[n]) begin
        @(negedge clk);
        for (int e = 0; e < int'(Engines); e++) begin
          req_valid[e] = 1'b1;
          req[e].al = 3'(c);
          req[e].k = ks[n] + 8'(e * 37);
        end
        @(negedge clk);
        req_valid &= ~gnt;
        @(negedge clk);
        req_valid = '0;
        @(negedge clk);
        req_valid[Engines-1] = 1'b1;
        req[Engines-1].al = 3'(Levels - 1 - c);
        req[Engines-1].k = ks[n];
        @(negedge clk);
        req_valid = '0;
        idle(1);
      end
    end
  endtask

  task automatic irq_sequences();
    logic [31:0] value;
    logic err;

    wr(RegIrqEnable, 32'h3F);
    for (int e = 0; e < NumEvents; e++) begin
      logic [NumEvents-1:0] one = NumEvents'(1) << e;
      @(negedge clk);
      evt = one;
      @(negedge clk);
      evt = '0;
      rd(RegIrqPending, value);
      if (value == 0 || irq !== 1'b1) $fatal(1, "event %0d raised nothing", e);
      wr(RegIrqPending, value);
      rd(RegIrqPending, value);
      expect_value("pending after W1C", value, 0);
    end

    // Set and clear of one bit in one cycle: the set wins
    @(negedge clk);
    evt = NumEvents'(1) << EvSlotDone;
    @(negedge clk);
    evt = '0;
    apb(1'b1, RegIrqPending, 32'h3F, 4'hF, value, err, 1'b0, NumEvents'(1) << EvSlotDone);
    rd(RegIrqPending, value);
    expect_value("set wins over W1C", value, 32'(1) << IrqSlotDone);
    apb(1'b1, RegBusErrStatus, 1, 4'hF, value, err, 1'b0, NumEvents'(1) << EvBusErr);
    rd(RegBusErrStatus, value);
    expect_value("bus error set wins", value, 1);
    wr(RegBusErrStatus, 1, 4'h2);
    rd(RegBusErrStatus, value);
    expect_value("bus error kept without its byte strobe", value, 1);
    wr(RegBusErrStatus, 1);
    rd(RegBusErrStatus, value);
    expect_value("bus error cleared", value, 0);
    wr(RegIrqPending, 32'h3F);

    // Enable masks the level
    wr(RegIrqEnable, 32'(1) << IrqOverrun);
    @(negedge clk);
    evt = NumEvents'(1) << EvFraming;
    @(negedge clk);
    evt = '0;
    idle(1);
    if (irq !== 1'b0) $fatal(1, "masked cause raised irq");
    wr(RegIrqEnable, 32'(1) << IrqStreamError);
    idle(1);
    if (irq !== 1'b1) $fatal(1, "enabled cause did not raise irq");
    wr(RegIrqPending, 32'h3F);
  endtask

  task automatic counter_sequences();
    logic [31:0] value;
    logic err;
    slot_stats_t expected;

    // Latched per-slot counters
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      stats = random_stats();
      stats_valid = 1'b1;
      @(negedge clk);
      stats_valid = 1'b0;
      expected = stats;
      stats = random_stats();
      for (int r = 0; r < 8; r++) rd(RegCntSlot + 12'(4 * r), value);
      rd(CntEscalatedAddr, value);
      expect_value("CNT_ESCALATED", value, 32'(expected.escalated));
      apb(1'b1, CntEscalatedAddr, 32'hFFFF, 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR on a write to CNT_ESCALATED");
      rd(CntEscalatedAddr, value);
      expect_value("CNT_ESCALATED after a write", value, 32'(expected.escalated));
      rd(CntScreenedAddr, value);
      expect_value("CNT_SCREENED", value, 32'(expected.screened));
      apb(1'b1, CntScreenedAddr, 32'hFFFF, 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR on a write to CNT_SCREENED");
      rd(CntScreenedAddr, value);
      expect_value("CNT_SCREENED after a write", value, 32'(expected.screened));
      rd(RegCntJobs, value);
      expect_value("CNT_JOBS latched with CNT_SCREENED", value, 32'(expected.jobs_decoded));
    end

    // CNT_SCREENED holds between latches and takes the next slot's value in the latch cycle
    @(negedge clk);
    stats = random_stats();
    stats.screened = 16'hFFFF;
    expected = stats;
    stats_valid = 1'b1;
    @(negedge clk);
    stats_valid = 1'b0;
    stats.screened = 16'h0000;
    idle(3);
    rd(CntScreenedAddr, value);
    expect_value("CNT_SCREENED at 0xFFFF", value, 32'hFFFF);
    @(negedge clk);
    stats = expected;
    stats.screened = 16'd17;
    stats_valid = 1'b1;
    @(negedge clk);
    stats_valid = 1'b0;
    rd(CntScreenedAddr, value);
    expect_value("CNT_SCREENED of the next slot", value, 17);

    // Saturation: the counters are loaded near the top, in the model as well
    @(negedge clk);
    force u_dut.err_cnt_q = {6{32'hFFFF_FFFD}};
    foreach (m_err[i]) m_err[i] = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.err_cnt_q;
    for (int n = 0; n < 5; n++) begin
      @(negedge clk);
      evt = '1;
      @(negedge clk);
      evt = '0;
    end
    for (int r = 0; r < 6; r++) begin
      rd(RegErrFraming + 12'(4 * r), value);
      expect_value("saturated error counter", value, 32'hFFFF_FFFF);
    end
    wr(RegIrqPending, 32'h3F);
  endtask

  // Every byte-lane pattern on the registers of releases 1.2 and 1.3, expected from the field
  // masks of the register map and the value read before the write
  task automatic lane_write(logic [11:0] addr, logic [31:0] mask, logic [3:0] strb);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [31:0] value;
    logic err;
    data = $urandom();
    // ENABLE stays clear, so that CFG_IDLE holds for the static writes
    if (addr == RegCtrl) data &= ~32'h1;
    rd(addr, old_value);
    apb(1'b1, addr, data, strb, value, err);
    if (err !== 1'b0) $fatal(1, "PSLVERR on a write of %h to %h, PSTRB %b", data, addr, strb);
    rd(addr, new_value);
    expect_value($sformatf("%h new_value a write of %h under PSTRB %b", addr, data, strb), new_value,
                 merged(old_value, data, strb) & mask);
    n_lane_writes++;
  endtask

  // A write that must end with PSLVERR and change nothing, under one byte-lane pattern
  task automatic refused_write(logic [11:0] addr, logic [3:0] strb);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] value;
    logic err;
    rd(addr, old_value);
    apb(1'b1, addr, ~old_value, strb, value, err);
    if (err !== 1'b1) $fatal(1, "no PSLVERR on a refused write to %h, PSTRB %b", addr, strb);
    rd(addr, new_value);
    expect_value($sformatf("%h new_value a refused write under PSTRB %b", addr, strb), new_value, old_value);
  endtask

  task automatic lane_sequences();
    logic [11:0] addrs[$];
    logic [31:0] masks[$];
    logic [11:0] statics[$];
    logic [31:0] value;

    addrs = '{RegCtrl, RegMarginThresh, BoundsAddr};
    masks = '{CtrlMask, MarginMask, BoundsMask};
    for (int t = 0; t < Tables; t++) begin
      for (int i = 0; i < TableRegs; i++) begin
        addrs.push_back(table_addr(t, i));
        masks.push_back(MstopMask);
      end
      addrs.push_back(gate_addr(t));
      masks.push_back(GateMask);
      addrs.push_back(screen_addr(t));
      masks.push_back(ScreenMask);
    end
    foreach (addrs[n]) begin
      for (int strb = 0; strb < 16; strb++) lane_write(addrs[n], masks[n], 4'(strb));
    end

    // Static configuration with CFG_IDLE clear, first by ENABLE and then by work left over
    foreach (addrs[n]) if (kind_of(addrs[n]) == KStatic) statics.push_back(addrs[n]);
    wr(RegCtrl, 32'h3);
    foreach (statics[n]) begin
      for (int strb = 0; strb < 16; strb++) begin
        refused_write(statics[n], 4'(strb));
        n_lane_refused++;
      end
    end
    @(negedge clk);
    sched_idle = 1'b0;
    wr(RegCtrl, 32'h2);
    rd(RegStatus, value);
    expect_value("CFG_IDLE with work left", value & (32'h1 << StatusCfgIdle), 0);
    foreach (statics[n]) begin
      if (n % 9 == 0 || statics[n] == BoundsAddr) begin
        for (int strb = 0; strb < 16; strb++) refused_write(statics[n], 4'(strb));
      end
    end
    @(negedge clk);
    sched_idle = 1'b1;
    idle(1);

    // Read-only registers under every pattern, the counters of releases 1.2 and 1.3 among them
    foreach (mapped_addrs[n]) begin
      if (kind_of(mapped_addrs[n]) == KRo) begin
        for (int strb = 0; strb < 16; strb++) begin
          refused_write(mapped_addrs[n], 4'(strb));
          n_lane_ro++;
        end
      end
    end

    // W1C and W1S bits act only through lane 0
    for (int strb = 0; strb < 16; strb++) begin
      @(negedge clk);
      evt = '1;
      @(negedge clk);
      evt = '0;
      rd(RegIrqPending, value);
      expect_value("IRQ_PENDING with every cause", value, IrqMask);
      wr(RegIrqPending, 32'hFFFF_FFFF, 4'(strb));
      rd(RegIrqPending, value);
      expect_value($sformatf("IRQ_PENDING after W1C under PSTRB %b", strb), value,
                   strb[0] ? 32'h0 : IrqMask);
      rd(RegBusErrStatus, value);
      expect_value("BUS_ERR_STATUS set", value, 1);
      wr(RegBusErrStatus, 32'hFFFF_FFFF, 4'(strb));
      rd(RegBusErrStatus, value);
      expect_value($sformatf("BUS_ERR_STATUS after W1C under PSTRB %b", strb), value,
                   32'(!strb[0]));
      wr(RegCommit, 32'hFFFF_FFFF, 4'(strb));
      rd(RegCommit, value);
      expect_value($sformatf("COMMIT after W1S under PSTRB %b", strb), value, 32'(strb[0]));
      pulse_turn();
      n_lane_w1++;
    end
    wr(RegIrqPending, 32'h3F);
    wr(RegBusErrStatus, 1);
  endtask

  // The error counters stay saturated through writes and W1C, and only a reset clears them and
  // the latched per-slot counters. The reset comes while events, turns, slot counters and
  // engine requests are in flight, and the first access after it reads the counters.
  task automatic counter_reset(logic [11:0] first_addr);
    logic [31:0] value;
    logic err;

    @(negedge clk);
    stats = random_stats();
    stats.escalated = 16'd41;
    stats.screened = 16'd23;
    stats_valid = 1'b1;
    @(negedge clk);
    stats_valid = 1'b0;
    // The counters only ever rise, so they are loaded near the top only when below it
    if (m_err.or() != '1 || m_err.and() != '1) begin
      @(negedge clk);
      force u_dut.err_cnt_q = {6{32'hFFFF_FFFE}};
      foreach (m_err[i]) m_err[i] = 32'hFFFF_FFFE;
      @(negedge clk);
      release u_dut.err_cnt_q;
    end
    repeat (3) begin
      @(negedge clk);
      evt = '1;
      @(negedge clk);
      evt = '0;
    end
    for (int r = 0; r < 6; r++) begin
      apb(1'b1, RegErrFraming + 12'(4 * r), 32'h0, 4'hF, value, err);
      if (err !== 1'b1) $fatal(1, "no PSLVERR on a write of 0 to an error counter");
    end
    wr(RegIrqPending, 32'h3F);
    wr(RegBusErrStatus, 1);
    for (int r = 0; r < 6; r++) begin
      rd(RegErrFraming + 12'(4 * r), value);
      expect_value("error counter after writes and W1C", value, 32'hFFFF_FFFF);
    end
    rd(CntEscalatedAddr, value);
    expect_value("CNT_ESCALATED before the reset", value, 41);
    rd(CntScreenedAddr, value);
    expect_value("CNT_SCREENED before the reset", value, 23);

    // Reset in mid-traffic
    bg_on = 1'b1;
    wr(RegCtrl, 32'hF);
    idle($urandom_range(20, 60));
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    n_resets++;
    n_counter_resets++;
    bg_on = 1'b0;
    repeat (ResetHold) @(posedge clk);
    #3;
    rst_n = 1'b1;

    // First access after the reset, then the counters and the configuration of 1.2 and 1.3
    if (first_addr == CntScreenedAddr) begin
      rd(first_addr, value);
      expect_value("CNT_SCREENED in the first access after reset", value, 0);
    end else begin
      apb(1'b1, first_addr, 32'h0000_0ABC, 4'hF, value, err);
      if (err !== 1'b0) $fatal(1, "PSLVERR on a write to %h in the first access after reset", first_addr);
      rd(first_addr, value);
      expect_value("write in the first access after reset", value, 32'h0000_0ABC & ScreenMask);
    end
    for (int r = 0; r < 6; r++) begin
      rd(RegErrFraming + 12'(4 * r), value);
      expect_value("error counter after reset", value, 0);
    end
    for (int r = 0; r < 8; r++) begin
      rd(RegCntSlot + 12'(4 * r), value);
      expect_value("per-slot counter after reset", value, 0);
    end
    rd(CntEscalatedAddr, value);
    expect_value("CNT_ESCALATED after reset", value, 0);
    rd(CntScreenedAddr, value);
    expect_value("CNT_SCREENED after reset", value, 0);
    rd(RegCtrl, value);
    expect_value("CTRL after reset", value, CtrlReset);
    rd(RegMarginThresh, value);
    expect_value("MARGIN_THRESH after reset", value, MarginReset);
    rd(RegIrqPending, value);
    expect_value("IRQ_PENDING after reset", value, 0);
    for (int t = 0; t < Tables; t++) begin
      rd(gate_addr(t), value);
      expect_value($sformatf("GATE_THRESH[%0d] after reset", t), value, GateReset);
      rd(screen_addr(t), value);
      if (screen_addr(t) != first_addr) begin
        expect_value($sformatf("SCREEN_THRESH[%0d] after reset", t), value, r_screen[t]);
      end
    end
    rd(BoundsAddr, value);
    expect_value("MSTOP_BOUNDS after reset", value, r_bounds);
  endtask

  // Reset while a transfer is under way, then a transfer in the first cycle after it
  task automatic reset_mid_transfer(bit in_setup);
    logic [31:0] value;
    logic [11:0] a = mapped_addrs[$urandom_range(mapped_addrs.size() - 1)];
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = a;
    pwdata = $urandom();
    pstrb = 4'hF;
    if (!in_setup) begin
      @(negedge clk);
      penable = 1'b1;
    end
    #2;
    rst_n = 1'b0;
    n_resets++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (ResetHold) @(posedge clk);
    #3;
    rst_n = 1'b1;
    rd(mapped_addrs[$urandom_range(mapped_addrs.size() - 1)], value);
  endtask

  task automatic random_traffic(int unsigned n);
    logic [31:0] value;
    logic err;
    for (int i = 0; i < n; i++) begin
      logic [11:0] a;
      int unsigned pick = $urandom_range(99);
      if (pick < 60) a = mapped_addrs[$urandom_range(mapped_addrs.size() - 1)];
      else if (pick < 75) a = 12'($urandom());
      else if (pick < 85) a = RegIrqPending;
      else if (pick < 92) a = RegCommit;
      else a = 12'($urandom_range(3)) | mapped_addrs[$urandom_range(mapped_addrs.size() - 1)];
      apb($urandom_range(1), a, ($urandom_range(3) == 0) ? 32'hFFFF_FFFF : $urandom(),
          ($urandom_range(2) == 0) ? 4'($urandom()) : 4'hF, value, err);
      if ($urandom_range(3) == 0) idle($urandom_range(3));
      if (i == n / 3 || i == 2 * n / 3) reset_mid_transfer(i == n / 3);
    end
  endtask

  // ------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------

  initial begin
    logic [31:0] value;
    repeat (ResetHold) @(posedge clk);
    #3 rst_n = 1'b1;

    // Transfer whose setup phase is the first cycle after reset
    rd(RegId, value);
    expect_value("ID in the first transfer", value, hnd_c_id_value());

    check_header();
    reset_values();
    access_types();
    ctrl_sequences();
    bank_sequences();
    mstop_sequences();
    irq_sequences();
    counter_sequences();
    lane_sequences();
    counter_reset(CntScreenedAddr);
    counter_reset(screen_addr(11));

    bg_on = 1'b1;
    random_traffic(num_random);
    bg_on = 1'b0;

    // A request that the background left waiting is held until its grant
    @(negedge clk);
    req_valid &= ~gnt;
    @(negedge clk);
    req_valid = '0;
    idle(2);
    evt = '0;
    turn_start = 1'b0;
    stats_valid = 1'b0;
    idle(2);
    read_all();

    $display("BUILD %h, adaptive list %0d", BuildValue, AdaptiveList);
    $display("reads %0d, writes %0d, PSLVERR unmapped %0d, read-only %0d, partial PSTRB %0d",
             n_reads, n_writes, n_err_unmapped, n_err_ro, n_partial_strb);
    $display("copies %0d, shadow writes in a turn %0d, COMMIT writes in a turn %0d", n_copies,
             n_write_in_turn, n_commit_in_turn);
    $display("set and clear in one cycle %0d, irq cycles %0d, saturated %0d, stats %0d",
             n_set_clear_meet, n_irq_high, n_saturated, n_stats);
    $display("resets %0d, first-cycle transfers %0d, header items %0d", n_resets, n_first_cycle,
             n_header_items);
    $display("MSTOP_TABLE writes %0d, MSTOP_BOUNDS writes %0d, refused %0d, partial PSTRB %0d",
             n_table_writes, n_bounds_writes, n_static_refused, n_static_partial);
    $display("read port: %0d grants, %0d cycles with both asking, %0d waits, classes %p, %0d at a boundary",
             n_grants, n_both_ask, n_waits, n_class, n_on_bound);
    $display("GATE_THRESH writes %0d, refused %0d, partial PSTRB %0d, reads %0d, CNT_ESCALATED reads %0d",
             n_gate_writes, n_gate_refused, n_gate_partial, n_gate_reads, n_escalated_reads);
    $display("SCREEN_THRESH writes %0d, refused %0d, partial PSTRB %0d, reads %0d",
             n_screen_writes, n_screen_refused, n_screen_partial, n_screen_reads);
    $display("CNT_SCREENED reads %0d", n_screened_reads);
    $display("byte-lane writes %0d, refused static %0d, refused read-only %0d, W1C and W1S %0d",
             n_lane_writes, n_lane_refused, n_lane_ro, n_lane_w1);
    $display("counter resets %0d", n_counter_resets);
    if (n_reads < 500 || n_writes < 500 || n_err_unmapped == 0 || n_err_ro == 0 ||
        n_partial_strb == 0 || n_copies < 5 || n_write_in_turn == 0 || n_commit_in_turn < 2 ||
        n_set_clear_meet < 2 || n_irq_high == 0 || n_saturated == 0 || n_stats < 3 ||
        n_resets != 4 || n_first_cycle < 3 || n_header_items == 0 || n_table_writes < 200 ||
        n_bounds_writes < 5 || n_static_refused < 20 || n_static_partial == 0 ||
        n_grants < 200 || (Engines > 1 && n_both_ask < 50) || (Engines > 1 && n_waits < 50) ||
        n_class[0] == 0 || n_class[1] == 0 || n_class[2] == 0 || n_class[3] == 0 ||
        n_on_bound < 30 || n_gate_writes < 40 || n_gate_refused < 3 || n_gate_partial < 3 ||
        n_gate_reads < 60 || n_escalated_reads < 6 || n_screen_writes < 80 ||
        n_screen_refused < 40 || n_screen_partial < 3 || n_screen_reads < 60 ||
        n_screened_reads < 8 || n_lane_writes < 16 * (3 + Tables * (TableRegs + 2)) ||
        n_lane_refused < 16 * (1 + Tables * (TableRegs + 2)) || n_lane_ro < 16 * 22 ||
        n_lane_w1 != 16 || n_counter_resets != 2) begin
      $fatal(1, "a case was never reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
