// PBCH, static-register, adaptive-list, pre-screen and interplay cover points of the top-level
// testbench, seen at the ports of hnd_top
`include "hnd_assert.svh"

module tb_top_cover
  import hnd_pkg::*;
  import tb_top_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic in_reset_i,

    input logic slot_strobe_i,

    input logic                apb_psel_i,
    input logic                apb_penable_i,
    input logic                apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [ApbDataW-1:0] apb_pwdata_i,
    input logic [ApbDataW-1:0] apb_prdata_i,
    input logic                apb_pready_i,
    input logic                apb_pslverr_i,

    input logic                m_axi_wvalid_i,
    input logic                m_axi_wready_i,
    input logic [AxiDataW-1:0] m_axi_wdata_i,
    input logic                m_axi_wlast_i
);

  import "DPI-C" function int unsigned tb_top_reg_offset(
    input string name,
    input int    i,
    input int    j
  );

  localparam int EntryCount = int'(TableDepth);
  localparam int StopTables = 20;
  localparam int StopTableRegs = 8;
  localparam int PbchCces = 8;
  // The monitor cannot see the swap cycle S (at most T + 16), so it ignores every strobe
  // within 16 cycles of a turn. A turn that starts between S + 1 and T + 16 is missed, and
  // the slot numbers after it are then off by one until the next reset.
  localparam longint SwapWindow = 16;

  // Descriptor fields (beat 3)
  localparam int DescEarlyBuildBit = 19;
  localparam int DescEtEnabledBit = 20;
  localparam int DescListLsb = 21;
  localparam int DescListW = 5;
  localparam int DescAlEnabledBit = 26;
  localparam int DescEscalatedBit = 27;
  localparam int BuildAdaptiveBit = 6;
  localparam int CtrlAlEnableBit = 2;
  localparam int CtrlScreenEnableBit = 3;

  // Status record fields
  localparam int RecInvalidBit = 26;
  localparam int RecMissingBit = 27;
  localparam int RecLostDescBit = 28;
  localparam int RecNotWalkedBit = 29;
  localparam int RecCceRangeBit = 68;
  localparam int RecPbchFormBit = 69;
  localparam int RecMaskLsb = 32;
  localparam int RecDroppedLsb = 44;
  localparam int RecScreenedLsb = 70;

  typedef enum int {
    CovRecDetected,
    CovRecNotDetected,
    CovRecEarlyTerm,
    CovRecDropped,
    CovRecFormInvalid,
    CovRecRangeInvalid,
    CovRecMissingCce,
    CovRecLostDesc,
    CovDescEtOn,
    CovDescEtOff,
    CovDescNoEtBuild,
    CovDescOneEngine,
    CovSharedJob,
    CovSharedLostOneKind,
    CovDescOnPdcchEntry,
    CovRntiDescOnPbchEntry,
    CovSlotWithDci,
    CovRegionEnd,
    CovStoreEnd,
    CovStrobePending,
    CovResetPending,
    CovResetInDescriptor,
    CovStaticRejected,
    CovStaticAccepted,
    CovAlDescFirstPass,
    CovAlDescEscalated,
    CovAlDescListOff,
    CovAlEscalatedEtOn,
    CovAlEscalatedEtOff,
    CovAlPbchEscalated,
    CovAlSharedEscalated,
    CovAlEnableMidSlot,
    CovAlMarginMidSlot,
    CovAlCntEscalated,
    CovScreenedEntry,
    CovScreenedSize0,
    CovScreenedSize1,
    CovScreenedSize2,
    CovScreenedSize3,
    CovScreenedPbch,
    CovScreenedBesideDecoded,
    CovScreenedInCutSlot,
    CovScreenEnableTurn,
    CovScreenEnableMidSlot,
    CovScreenThreshRejected,
    CovScreenThreshAccepted,
    CovCntScreened,
    CovMixScreenedEscalated,
    CovMixPbchScreenedEscalated,
    CovMixEscalatedCut,
    CovMixLostDescEscalated,
    CovMixLiveAlScreen,
    CovMixResetEscalating,
    CovCount
  } cover_e;

  logic [CovCount-1:0] hit_q;
  logic                armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    armed_q <= 1'b1;
  end

  // ------------------------------------------------------------------
  // Register offsets
  // ------------------------------------------------------------------

  logic [ApbAddrW-1:0] ctrl_offset;
  logic [ApbAddrW-1:0] margin_offset;
  logic [ApbAddrW-1:0] escalated_offset;
  logic [ApbAddrW-1:0] screened_offset;
  logic [ApbAddrW-1:0] build_offset;
  logic [ApbAddrW-1:0] commit_offset;
  logic [ApbAddrW-1:0] count_offset;
  logic [ApbAddrW-1:0] entry_first;
  logic [ApbAddrW-1:0] entry_last;
  logic [ApbAddrW-1:0] sizes_offset    [NumCarriers];
  logic [ApbAddrW-1:0] cce_base_offset [NumCarriers];
  logic [ApbAddrW-1:0] cce_count_offset[NumCarriers];
  logic [ApbAddrW-1:0] bounds_offset;
  logic [ApbAddrW-1:0] stop_offset     [StopTables*StopTableRegs];
  logic [ApbAddrW-1:0] screen_offset   [StopTables];

  initial begin
    ctrl_offset   = ApbAddrW'(tb_top_reg_offset("CTRL", 0, 0));
    margin_offset = ApbAddrW'(tb_top_reg_offset("MARGIN_THRESH", 0, 0));
    escalated_offset = ApbAddrW'(tb_top_reg_offset("CNT_ESCALATED", 0, 0));
    screened_offset = ApbAddrW'(tb_top_reg_offset("CNT_SCREENED", 0, 0));
    build_offset  = ApbAddrW'(tb_top_reg_offset("BUILD", 0, 0));
    commit_offset = ApbAddrW'(tb_top_reg_offset("COMMIT", 0, 0));
    count_offset  = ApbAddrW'(tb_top_reg_offset("TABLE_COUNT", 0, 0));
    entry_first   = ApbAddrW'(tb_top_reg_offset("ENTRY", 0, 0));
    entry_last    = ApbAddrW'(tb_top_reg_offset("ENTRY", EntryCount - 1, 0));
    for (int c = 0; c < NumCarriers; c++) begin
      sizes_offset[c]     = ApbAddrW'(tb_top_reg_offset("CAR_SIZES", c, 0));
      cce_base_offset[c]  = ApbAddrW'(tb_top_reg_offset("CAR_CCE_BASE", c, 0));
      cce_count_offset[c] = ApbAddrW'(tb_top_reg_offset("CAR_CCE_COUNT", c, 0));
    end
    bounds_offset = ApbAddrW'(tb_top_reg_offset("MSTOP_BOUNDS", 0, 0));
    for (int t = 0; t < StopTables; t++) begin
      for (int i = 0; i < StopTableRegs; i++) begin
        stop_offset[t*StopTableRegs+i] = ApbAddrW'(tb_top_reg_offset("MSTOP_TABLE", t, i));
      end
      screen_offset[t] = ApbAddrW'(tb_top_reg_offset("SCREEN_THRESH", t, 0));
    end
  end

  function automatic bit is_screen_thresh(logic [ApbAddrW-1:0] word);
    foreach (screen_offset[t]) begin
      if (word == screen_offset[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_static(logic [ApbAddrW-1:0] word);
    if (word == bounds_offset) return 1'b1;
    foreach (stop_offset[k]) begin
      if (word == stop_offset[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // Configuration banks as software wrote them
  // ------------------------------------------------------------------

  typedef struct {
    int          count;
    logic [31:0] entry[EntryCount];
    logic [31:0] sizes[NumCarriers];
    int          cce_base[NumCarriers];
    int          cce_count[NumCarriers];
  } bank_t;

  bank_t shadow;
  bank_t active;
  bit    commit_pending;
  bit    enable;
  bit    al_enable;
  bit    al_built;
  int    engines;
  // SCREEN_ENABLE as written, and as the last turn took it (-1 before the first turn)
  bit    screen_enable;
  int    turn_screen;

  function automatic bank_t empty_bank();
    bank_t bank;
    bank.count = 0;
    foreach (bank.entry[i]) bank.entry[i] = '0;
    for (int c = 0; c < NumCarriers; c++) begin
      bank.sizes[c]     = '0;
      bank.cce_base[c]  = 0;
      bank.cce_count[c] = 0;
    end
    return bank;
  endfunction

  function automatic bit is_pbch(logic [31:0] word);
    return word[28];
  endfunction

  function automatic int entry_cce(logic [31:0] word);
    return int'(word[7:0]);
  endfunction

  function automatic int entry_al(logic [31:0] word);
    return int'(word[10:8]);
  endfunction

  function automatic int entry_carrier(logic [31:0] word);
    return int'(word[13:12]);
  endfunction

  function automatic logic [3:0] entry_mask(logic [31:0] word);
    return word[19:16];
  endfunction

  function automatic bit pbch_form_ok(logic [31:0] word);
    return is_pbch(word) && entry_al(word) == int'(PbchAl) && entry_mask(word) == '0;
  endfunction

  function automatic bit names_size(logic [31:0] word, logic [31:0] sizes, int a);
    for (int p = 0; p < 4; p++) begin
      if (entry_mask(word) [p] && int'(sizes[8*p+:8]) == a) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void bank_write(logic [ApbAddrW-1:0] word, logic [31:0] value);
    if (word == count_offset) begin
      shadow.count = value[6:0] > 7'(EntryCount) ? EntryCount : int'(value[6:0]);
    end else if (word >= entry_first && word <= entry_last) begin
      shadow.entry[(int'(word)-int'(entry_first))>>2] = value;
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (word == sizes_offset[c]) shadow.sizes[c] = value;
        if (word == cce_base_offset[c]) shadow.cce_base[c] = int'(value[7:0]);
        if (word == cce_count_offset[c]) begin
          shadow.cce_count[c] = value[8:0] > 9'(CcesPerHalf) ? CcesPerHalf : int'(value[8:0]);
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // What each slot holds, keyed by slot number and entry
  // ------------------------------------------------------------------

  longint cycle = 0;
  longint last_turn = -1;
  int     slot_number;

  // PBCH entries of the right form that have no record yet
  bit     pbch_waiting   [int];
  // The PDCCH entry that shares a PBCH entry's job, both ways
  int     shared_partner [int];
  // Entries whose record says walked, valid and with all CCEs, and their lost_desc bits
  bit     record_ok      [int];
  bit     record_lost    [int];
  // Descriptor kinds seen per entry field, and per slot
  bit     desc_kind_seen [int];
  bit     slot_kind_seen [int];
  int     slot_cce_count [int];
  int     slot_cce_base  [int];
  // Records still to come of each slot since its turn
  int     records_left   [int];
  // Slots with a screened size, and slots with a dropped record, seen so far
  bit     slot_screened  [int];
  bit     slot_dropped   [int];
  // Slots with an escalated descriptor, and with a screened or escalated PBCH
  bit     slot_escalated [int];
  bit     slot_pbch_screened[int];
  bit     slot_pbch_escalated[int];

  function automatic int entry_key(int slot, int entry);
    return slot * EntryCount + entry;
  endfunction

  function automatic int kind_key(int key, bit kind);
    return key * 2 + int'(kind);
  endfunction

  function automatic bit older_pbch_waiting(int slot);
    foreach (pbch_waiting[key]) begin
      if (key / EntryCount < slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void forget_slots();
    pbch_waiting.delete();
    shared_partner.delete();
    record_ok.delete();
    record_lost.delete();
    desc_kind_seen.delete();
    slot_kind_seen.delete();
    slot_cce_count.delete();
    slot_cce_base.delete();
    records_left.delete();
    slot_screened.delete();
    slot_dropped.delete();
    slot_escalated.delete();
    slot_pbch_screened.delete();
    slot_pbch_escalated.delete();
  endfunction

  bit hit_turn_screen;

  // A turn takes the committed bank and opens slot k
  function automatic void start_turn();
    if (commit_pending) begin
      active = shadow;
      commit_pending = 1'b0;
    end
    slot_number++;
    if (active.count != 0) records_left[slot_number] = active.count;
    if (turn_screen >= 0 && int'(screen_enable) != turn_screen) hit_turn_screen = 1'b1;
    turn_screen = int'(screen_enable);
    for (int c = 0; c < NumCarriers; c++) begin
      slot_cce_count[slot_number*NumCarriers+c] = active.cce_count[c];
      slot_cce_base[slot_number*NumCarriers+c]  = active.cce_base[c];
    end
    for (int i = 0; i < active.count; i++) begin
      logic [31:0] word = active.entry[i];
      if (!pbch_form_ok(word)) continue;
      pbch_waiting[entry_key(slot_number, i)] = 1'b1;
      for (int j = 0; j < active.count; j++) begin
        logic [31:0] other = active.entry[j];
        if (!is_pbch(
                other
            ) && entry_al(
                other
            ) == int'(PbchAl) && entry_carrier(
                other
            ) == entry_carrier(
                word
            ) && entry_cce(
                other
            ) == entry_cce(
                word
            ) && names_size(
                other, active.sizes[entry_carrier(word)], int'(PbchA)
            )) begin
          shared_partner[entry_key(slot_number, i)] = j;
          shared_partner[entry_key(slot_number, j)] = i;
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Descriptors and status records
  // ------------------------------------------------------------------

  logic [AxiDataW-1:0] beats[$];

  // Features that meet in one slot: screened beside escalated jobs, also as PBCH, and escalated
  // jobs in a slot that a strobe cut
  function automatic logic [CovCount-1:0] slot_mix(int slot);
    logic [CovCount-1:0] hit = '0;
    hit[CovMixScreenedEscalated] = slot_screened.exists(slot) && slot_escalated.exists(slot);
    hit[CovMixPbchScreenedEscalated] = slot_pbch_screened.exists(slot) &&
        slot_pbch_escalated.exists(slot);
    hit[CovMixEscalatedCut] = slot_escalated.exists(slot) && slot_dropped.exists(slot);
    return hit;
  endfunction

  function automatic logic [CovCount-1:0] take_descriptor(logic [AxiDataW-1:0] beat0,
                                                          logic [AxiDataW-1:0] beat3);
    logic [CovCount-1:0] hit = '0;
    int                  slot = int'(beat0[15:0]);
    int                  key = entry_key(slot, int'(beat0[21:16]));
    bit                  kind = beat0[DescKindBit];
    desc_kind_seen[kind_key(key, kind)]  = 1'b1;
    slot_kind_seen[kind_key(slot, kind)] = 1'b1;
    if (slot_kind_seen.exists(kind_key(slot, !kind))) hit[CovSlotWithDci] = 1'b1;
    hit[CovAlDescFirstPass] = beat3[DescAlEnabledBit] && !beat3[DescEscalatedBit] &&
        int'(beat3[DescListLsb+:DescListW]) == int'(ShortListSize);
    hit[CovAlDescEscalated] = beat3[DescEscalatedBit] &&
        int'(beat3[DescListLsb+:DescListW]) == int'(ListSize);
    hit[CovAlDescListOff] = al_built && !beat3[DescAlEnabledBit];
    if (beat3[DescEscalatedBit]) begin
      hit[CovAlEscalatedEtOn]   = beat3[DescEtEnabledBit];
      hit[CovAlEscalatedEtOff]  = !beat3[DescEtEnabledBit];
      hit[CovAlPbchEscalated]   = kind;
      hit[CovAlSharedEscalated] = shared_partner.exists(key);
      slot_escalated[slot] = 1'b1;
      if (kind) slot_pbch_escalated[slot] = 1'b1;
    end
    hit |= slot_mix(slot);
    if (kind) begin
      hit[CovDescEtOn]      = beat3[DescEarlyBuildBit] && beat3[DescEtEnabledBit];
      hit[CovDescEtOff]     = !beat3[DescEtEnabledBit];
      hit[CovDescNoEtBuild] = !beat3[DescEarlyBuildBit];
      hit[CovDescOneEngine] = engines == 1;
    end
    return hit;
  endfunction

  function automatic logic [CovCount-1:0] take_record(logic [AxiDataW-1:0] word);
    logic [CovCount-1:0] hit = '0;
    int                  slot = int'(word[15:0]);
    int                  entry = int'(word[21:16]);
    int                  key = entry_key(slot, entry);
    logic [         1:0] outcome = word[25:24];
    bit                  kind = word[RecKindBit];
    bit                  walked = !word[RecNotWalkedBit];
    bit                  whole = walked && !word[RecInvalidBit] && !word[RecMissingBit];
    int                  carrier = int'(word[61:60]);
    int                  first = int'(word[55:48]);
    int                  done                                                           [$];

    // A lost slot never gets its records, so the first record of a later slot ends it too
    if (records_left.exists(slot)) begin
      records_left[slot]--;
      if (records_left[slot] <= 0) records_left.delete(slot);
    end
    foreach (records_left[k]) begin
      if (k < slot) done.push_back(k);
    end
    foreach (done[d]) records_left.delete(done[d]);
    done.delete();

    // records leave in slot order, so every older slot is done or was lost
    pbch_waiting.delete(key);
    foreach (pbch_waiting[k]) begin
      if (k / EntryCount < slot) done.push_back(k);
    end
    foreach (done[d]) pbch_waiting.delete(done[d]);
    record_ok[key]   = whole;
    record_lost[key] = word[RecLostDescBit];

    // shared jobs, seen by the second record of the pair
    if (whole && shared_partner.exists(key)) begin
      int other = entry_key(slot, shared_partner[key]);
      if (record_ok.exists(other) && record_ok[other]) begin
        hit[CovSharedJob] = 1'b1;
        hit[CovSharedLostOneKind] = record_lost[other] != word[RecLostDescBit];
      end
    end
    // screened sizes, beside a decoded size of the entry and in a slot that a strobe cut
    if (walked && word[RecScreenedLsb+:NumSizes] != '0) begin
      logic [NumSizes-1:0] screened = word[RecScreenedLsb+:NumSizes];
      logic [NumSizes-1:0] decoded = word[RecMaskLsb+:NumSizes] & ~screened &
          ~word[RecDroppedLsb+:NumSizes];
      hit[CovScreenedEntry] = 1'b1;
      hit[CovScreenedSize0] = screened[0];
      hit[CovScreenedSize1] = screened[1];
      hit[CovScreenedSize2] = screened[2];
      hit[CovScreenedSize3] = screened[3];
      hit[CovScreenedPbch] = kind;
      hit[CovScreenedBesideDecoded] = !kind && decoded != '0;
      slot_screened[slot] = 1'b1;
    end
    if (walked && outcome == OutDropped) slot_dropped[slot] = 1'b1;
    if (walked && kind && word[RecScreenedLsb+:NumSizes] != '0) slot_pbch_screened[slot] = 1'b1;
    hit[CovScreenedInCutSlot] = slot_screened.exists(slot) && slot_dropped.exists(slot);
    hit[CovMixLostDescEscalated] = word[RecLostDescBit] && slot_escalated.exists(slot);
    hit |= slot_mix(slot);
    if (walked && desc_kind_seen.exists(kind_key(key, !kind))) begin
      if (kind) hit[CovRntiDescOnPbchEntry] = 1'b1;
      else hit[CovDescOnPdcchEntry] = 1'b1;
    end

    if (!kind || !walked) return hit;
    hit[CovRecDetected]     = outcome == OutDetected;
    hit[CovRecNotDetected]  = whole && outcome == OutNotDetected;
    hit[CovRecEarlyTerm]    = outcome == OutEarlyTerm;
    hit[CovRecDropped]      = whole && outcome == OutDropped;
    hit[CovRecFormInvalid]  = word[RecInvalidBit] && word[RecPbchFormBit];
    hit[CovRecRangeInvalid] = word[RecInvalidBit] && word[RecCceRangeBit] && !word[RecPbchFormBit];
    hit[CovRecMissingCce]   = word[RecMissingBit];
    hit[CovRecLostDesc]     = word[RecLostDescBit];
    if (whole && slot_cce_count.exists(slot * NumCarriers + carrier)) begin
      hit[CovRegionEnd] = first + PbchCces == slot_cce_count[slot*NumCarriers+carrier];
      hit[CovStoreEnd]  = slot_cce_base[slot*NumCarriers+carrier] + first + PbchCces == CcesPerHalf;
    end
    return hit;
  endfunction

  // ------------------------------------------------------------------
  // Port monitor
  // ------------------------------------------------------------------

  bit was_reset = 1'b0;

  always @(posedge clk_i) begin
    logic [CovCount-1:0] hit;
    logic [ApbAddrW-1:0] word;
    hit = '0;
    cycle++;

    if (!rst_ni) begin
      // the point at which the reset came, then everything that it clears
      if (!was_reset) begin
        hit[CovResetPending] = pbch_waiting.num() != 0;
        hit[CovResetInDescriptor] = beats.size() != 0 && beats.size() < DescBeats &&
            beats[0][DescKindBit];
        hit[CovMixResetEscalating] = records_left.num() != 0 && al_enable && turn_screen == 1;
      end
      was_reset = 1'b1;
      beats.delete();
      forget_slots();
      shadow = empty_bank();
      active = empty_bank();
      commit_pending = 1'b0;
      enable = 1'b0;
      al_enable = 1'b0;
      screen_enable = ScreenEnableReset;
      turn_screen = -1;
      slot_number = 0;
      last_turn = -1;
    end else begin
      was_reset = 1'b0;
    end

    if (rst_ni && !in_reset_i) begin
      // turn first, so that a write in the strobe cycle lands after the copy
      if (slot_strobe_i && enable && (last_turn < 0 || cycle - last_turn > SwapWindow)) begin
        hit[CovStrobePending] = older_pbch_waiting(slot_number + 1);
        hit_turn_screen = 1'b0;
        start_turn();
        hit[CovScreenEnableTurn] = hit_turn_screen;
        last_turn = cycle;
      end

      if (apb_psel_i && apb_penable_i && apb_pready_i) begin
        word = {apb_paddr_i[ApbAddrW-1:2], 2'b00};
        if (!apb_pwrite_i && word == build_offset) begin
          engines  = int'(apb_prdata_i[1:0]);
          al_built = apb_prdata_i[BuildAdaptiveBit];
        end
        hit[CovAlCntEscalated] = !apb_pwrite_i && word == escalated_offset &&
            apb_prdata_i[15:0] != '0;
        hit[CovCntScreened] = !apb_pwrite_i && word == screened_offset && apb_prdata_i[15:0] != '0;
        // Live writes that a decoding slot meets, seen as a change while it has records to come
        if (apb_pwrite_i && !apb_pslverr_i && records_left.num() != 0) begin
          hit[CovAlEnableMidSlot] = word == ctrl_offset && al_built &&
              apb_pwdata_i[CtrlAlEnableBit] != al_enable;
          hit[CovAlMarginMidSlot] = word == margin_offset && al_enable;
          hit[CovScreenEnableMidSlot] = word == ctrl_offset &&
              apb_pwdata_i[CtrlScreenEnableBit] != screen_enable;
          hit[CovMixLiveAlScreen] = hit[CovAlEnableMidSlot] && hit[CovScreenEnableMidSlot];
        end
        if (apb_pwrite_i && is_screen_thresh(word)) begin
          hit[CovScreenThreshRejected] = apb_pslverr_i;
          hit[CovScreenThreshAccepted] = !apb_pslverr_i;
        end
        if (apb_pwrite_i && is_static(word)) begin
          hit[CovStaticRejected] = apb_pslverr_i;
          hit[CovStaticAccepted] = !apb_pslverr_i;
        end
        if (apb_pwrite_i && !apb_pslverr_i) begin
          if (word == ctrl_offset) begin
            enable        = apb_pwdata_i[0];
            al_enable     = apb_pwdata_i[CtrlAlEnableBit] && al_built;
            screen_enable = apb_pwdata_i[CtrlScreenEnableBit];
          end
          if (word == commit_offset && apb_pwdata_i[0]) commit_pending = 1'b1;
          bank_write(word, apb_pwdata_i);
        end
      end

      if (m_axi_wvalid_i && m_axi_wready_i) begin
        beats.push_back(m_axi_wdata_i);
        if (m_axi_wlast_i) begin
          if (beats.size() == DescBeats) hit |= take_descriptor(beats[0], beats[3]);
          else if (beats.size() == 1) hit |= take_record(beats[0]);
          beats.delete();
        end
      end
    end

    hit_q <= hit;
  end

  initial begin
    shadow = empty_bank();
    active = empty_bank();
    commit_pending = 1'b0;
    enable = 1'b0;
    al_enable = 1'b0;
    al_built = 1'b0;
    screen_enable = ScreenEnableReset;
    turn_screen = -1;
    engines = 0;
    slot_number = 0;
  end

  // ------------------------------------------------------------------
  // Cover points
  // ------------------------------------------------------------------

  // PBCH entry outcomes
  `HND_COVER(PbchRecDetected_C, hit_q[CovRecDetected], clk_i, armed_q)
  `HND_COVER(PbchRecNotDetected_C, hit_q[CovRecNotDetected], clk_i, armed_q)
  `HND_COVER(PbchRecEarlyTerm_C, hit_q[CovRecEarlyTerm], clk_i, armed_q)
  `HND_COVER(PbchRecDropped_C, hit_q[CovRecDropped], clk_i, armed_q)
  `HND_COVER(PbchRecFormInvalid_C, hit_q[CovRecFormInvalid], clk_i, armed_q)
  `HND_COVER(PbchRecRangeInvalid_C, hit_q[CovRecRangeInvalid], clk_i, armed_q)
  `HND_COVER(PbchRecMissingCce_C, hit_q[CovRecMissingCce], clk_i, armed_q)
  `HND_COVER(PbchRecLostDesc_C, hit_q[CovRecLostDesc], clk_i, armed_q)

  // PBCH descriptors by early termination and build
  `HND_COVER(PbchDescEtOn_C, hit_q[CovDescEtOn], clk_i, armed_q)
  `HND_COVER(PbchDescEtOff_C, hit_q[CovDescEtOff], clk_i, armed_q)
  `HND_COVER(PbchDescNoEtBuild_C, hit_q[CovDescNoEtBuild], clk_i, armed_q)
  `HND_COVER(PbchDescOneEngine_C, hit_q[CovDescOneEngine], clk_i, armed_q)

  // PBCH and PDCCH entries of one job, and both kinds of result in one slot
  `HND_COVER(PbchSharedJob_C, hit_q[CovSharedJob], clk_i, armed_q)
  `HND_COVER(PbchSharedLostOneKind_C, hit_q[CovSharedLostOneKind], clk_i, armed_q)
  `HND_COVER(PbchDescOnPdcchEntry_C, hit_q[CovDescOnPdcchEntry], clk_i, armed_q)
  `HND_COVER(RntiDescOnPbchEntry_C, hit_q[CovRntiDescOnPbchEntry], clk_i, armed_q)
  `HND_COVER(PbchSlotWithDci_C, hit_q[CovSlotWithDci], clk_i, armed_q)

  // PBCH regions at the end of a carrier's range and of the store
  `HND_COVER(PbchRegionEnd_C, hit_q[CovRegionEnd], clk_i, armed_q)
  `HND_COVER(PbchStoreEnd_C, hit_q[CovStoreEnd], clk_i, armed_q)

  // Strobes and resets that meet PBCH work
  `HND_COVER(PbchStrobePending_C, hit_q[CovStrobePending], clk_i, armed_q)
  `HND_COVER(PbchResetPending_C, hit_q[CovResetPending], clk_i, armed_q)
  `HND_COVER(PbchResetInDescriptor_C, hit_q[CovResetInDescriptor], clk_i, armed_q)

  // Metric-stop tables and boundaries written while the block is busy and while it is idle
  `HND_COVER(StaticWriteRejected_C, hit_q[CovStaticRejected], clk_i, armed_q)
  `HND_COVER(StaticWriteAccepted_C, hit_q[CovStaticAccepted], clk_i, armed_q)

  // Hits of the adaptive-list and pre-screen points, printed at the end so that a run without
  // coverage shows them
  int al_hits[CovCount] = '{default: 0};

  always @(posedge clk_i) begin
    if (armed_q) begin
      for (int c = int'(CovAlDescFirstPass); c < int'(CovCount); c++) al_hits[c] += int'(hit_q[c]);
    end
  end

  function automatic string hit_line(string title, cover_e first, cover_e last);
    string line = title;
    for (int c = int'(first); c <= int'(last); c++) begin
      cover_e point = cover_e'(c);
      line = {line, $sformatf(" %s=%0d", point.name(), al_hits[c])};
    end
    return line;
  endfunction

  final begin
    $display("%s", hit_line("cover: adaptive-list points", CovAlDescFirstPass, CovAlCntEscalated));
    $display("%s", hit_line("cover: pre-screen points", CovScreenedEntry, CovCntScreened));
    $display("%s", hit_line("cover: interplay points", CovMixScreenedEscalated,
                            CovMixResetEscalating));
  end

  // Adaptive-list descriptors by pass, early termination and kind
  `HND_COVER(AlDescFirstPass_C, hit_q[CovAlDescFirstPass], clk_i, armed_q)
  `HND_COVER(AlDescEscalated_C, hit_q[CovAlDescEscalated], clk_i, armed_q)
  `HND_COVER(AlDescListOff_C, hit_q[CovAlDescListOff], clk_i, armed_q)
  `HND_COVER(AlEscalatedEtOn_C, hit_q[CovAlEscalatedEtOn], clk_i, armed_q)
  `HND_COVER(AlEscalatedEtOff_C, hit_q[CovAlEscalatedEtOff], clk_i, armed_q)
  `HND_COVER(AlPbchEscalated_C, hit_q[CovAlPbchEscalated], clk_i, armed_q)
  `HND_COVER(AlSharedEscalated_C, hit_q[CovAlSharedEscalated], clk_i, armed_q)

  // Live settings of the adaptive list written while a slot decodes, and escalated jobs counted
  `HND_COVER(AlEnableMidSlot_C, hit_q[CovAlEnableMidSlot], clk_i, armed_q)
  `HND_COVER(AlMarginMidSlot_C, hit_q[CovAlMarginMidSlot], clk_i, armed_q)
  `HND_COVER(AlCntEscalated_C, hit_q[CovAlCntEscalated], clk_i, armed_q)

  // Screened jobs by size position and kind, beside decoded sizes and in a cut slot
  `HND_COVER(ScreenedEntry_C, hit_q[CovScreenedEntry], clk_i, armed_q)
  `HND_COVER(ScreenedSize0_C, hit_q[CovScreenedSize0], clk_i, armed_q)
  `HND_COVER(ScreenedSize1_C, hit_q[CovScreenedSize1], clk_i, armed_q)
  `HND_COVER(ScreenedSize2_C, hit_q[CovScreenedSize2], clk_i, armed_q)
  `HND_COVER(ScreenedSize3_C, hit_q[CovScreenedSize3], clk_i, armed_q)
  `HND_COVER(ScreenedPbch_C, hit_q[CovScreenedPbch], clk_i, armed_q)
  `HND_COVER(ScreenedBesideDecoded_C, hit_q[CovScreenedBesideDecoded], clk_i, armed_q)
  `HND_COVER(ScreenedInCutSlot_C, hit_q[CovScreenedInCutSlot], clk_i, armed_q)

  // The enable taken at a turn and written while a slot decodes, thresholds and the counter
  `HND_COVER(ScreenEnableTurn_C, hit_q[CovScreenEnableTurn], clk_i, armed_q)
  `HND_COVER(ScreenEnableMidSlot_C, hit_q[CovScreenEnableMidSlot], clk_i, armed_q)
  `HND_COVER(ScreenThreshRejected_C, hit_q[CovScreenThreshRejected], clk_i, armed_q)
  `HND_COVER(ScreenThreshAccepted_C, hit_q[CovScreenThreshAccepted], clk_i, armed_q)
  `HND_COVER(CntScreened_C, hit_q[CovCntScreened], clk_i, armed_q)

  // Features that meet: in one slot, in one write and at a reset
  `HND_COVER(MixScreenedEscalated_C, hit_q[CovMixScreenedEscalated], clk_i, armed_q)
  `HND_COVER(MixPbchScreenedEscalated_C, hit_q[CovMixPbchScreenedEscalated], clk_i, armed_q)
  `HND_COVER(MixEscalatedCut_C, hit_q[CovMixEscalatedCut], clk_i, armed_q)
  `HND_COVER(MixLostDescEscalated_C, hit_q[CovMixLostDescEscalated], clk_i, armed_q)
  `HND_COVER(MixLiveAlScreen_C, hit_q[CovMixLiveAlScreen], clk_i, armed_q)
  `HND_COVER(MixResetEscalating_C, hit_q[CovMixResetEscalating], clk_i, armed_q)

endmodule
