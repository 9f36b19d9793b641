// Shadow and active slot-configuration banks
//
// Software writes the table count, the table entries and the carrier records into the
// shadow bank, and every read of these addresses returns the shadow. A copy pulse loads
// the active bank from the shadow in one cycle and leaves the shadow as it was, so a
// write in the copy cycle lands in the shadow only and waits for the next copy.
module hnd_csr_bank
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access, answered in the same cycle
    input  reg_req_t req_i,
    output reg_rsp_t rsp_o,

    input  logic  copy_i,
    output bank_t bank_o
);

  `include "hnd_assert.svh"

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned CarrierFieldW = $clog2(CarrierStride);
  localparam int unsigned CarrierOffsetW = CarrierW + CarrierFieldW - 2;

  // Entry fields
  localparam int unsigned EntryCceLsb = 0;
  localparam int unsigned EntryAlLsb = 8;
  localparam int unsigned EntryCarrierLsb = 12;
  localparam int unsigned EntryMaskLsb = 16;
  localparam int unsigned EntryPrioLsb = 24;
  localparam int unsigned EntryKindLsb = 28;

  // Carrier fields
  localparam logic [CarrierFieldW-1:0] FieldRntiValid = CarrierFieldW'(CarRntiValid);
  localparam logic [CarrierFieldW-1:0] FieldSizes = CarrierFieldW'(CarSizes);
  localparam logic [CarrierFieldW-1:0] FieldCceBase = CarrierFieldW'(CarCceBase);
  localparam logic [CarrierFieldW-1:0] FieldCceCount = CarrierFieldW'(CarCceCount);
  localparam logic [CarrierFieldW-1:0] FieldRntiEnd = CarrierFieldW'(CarRnti0 + 4 * NumRntis);

  // Region bounds in words
  localparam logic [WordW-1:0] CountWord = RegTableCount[ApbAddrW-1:2];
  localparam int unsigned EntryFirst = int'(RegEntryBase[ApbAddrW-1:2]);
  localparam int unsigned EntryEnd = EntryFirst + TableDepth;
  localparam int unsigned CarrierFirst = int'(RegCarrierBase[ApbAddrW-1:2]);
  localparam int unsigned CarrierEnd = CarrierFirst + NumCarriers * CarrierStride / 4;

  typedef logic [ApbDataW-1:0] word_t;

  // Byte-lane merge of a write into a register's current value
  function automatic word_t merge(word_t old, word_t wdata, logic [ApbDataW/8-1:0] strb);
    word_t merged;
    for (int b = 0; b < ApbDataW / 8; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic word_t entry_word(entry_t entry);
    word_t word;
    word = '0;
    word[EntryCceLsb+:CceW] = entry.first_cce;
    word[EntryAlLsb+:3] = entry.al;
    word[EntryCarrierLsb+:CarrierW] = entry.carrier;
    word[EntryMaskLsb+:NumSizes] = entry.size_mask;
    word[EntryPrioLsb+:2] = entry.prio;
    word[EntryKindLsb] = entry.kind;
    return word;
  endfunction

  // Reserved bits of a written entry are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t word_entry(word_t word);
    entry_t entry;
    entry.first_cce = word[EntryCceLsb+:CceW];
    entry.al = word[EntryAlLsb+:3];
    entry.carrier = word[EntryCarrierLsb+:CarrierW];
    entry.size_mask = word[EntryMaskLsb+:NumSizes];
    entry.prio = word[EntryPrioLsb+:2];
    entry.kind = kind_e'(word[EntryKindLsb]);
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Counts above the table depth or the half size are stored as the maximum
  function automatic logic [TableCountW-1:0] clamp_count(word_t word);
    return (word > word_t'(TableDepth)) ? TableCountW'(TableDepth) : word[TableCountW-1:0];
  endfunction

  function automatic logic [CceCountW-1:0] clamp_cces(word_t word);
    return (word > word_t'(CcesPerHalf)) ? CceCountW'(CcesPerHalf) : word[CceCountW-1:0];
  endfunction

  // Request fields
  logic  [     WordW-1:0] word_addr;
  logic                   wr_en;
  word_t                  wdata;
  logic  [ApbDataW/8-1:0] wstrb;
  logic                   hit;
  word_t                  rdata;

  assign word_addr = req_i.word;
  assign wr_en = req_i.wr_en;
  assign wdata = req_i.wdata;
  assign wstrb = req_i.wstrb;

  assign rsp_o.hit = hit;
  assign rsp_o.err = 1'b0;
  assign rsp_o.rdata = rdata;

  // The bank refuses nothing and reads in any phase, so the phase fields go unused
  logic unused_req;
  assign unused_req = ^{req_i.capture, req_i.write, req_i.cfg_idle};

  // Address decode
  logic                      count_hit;
  logic                      entry_hit;
  logic                      carrier_hit;
  logic [        EntryW-1:0] entry_idx;
  logic [      CarrierW-1:0] carrier_idx;
  logic [ CarrierFieldW-1:0] field;
  logic [      RntiIdxW-1:0] rnti_idx;
  logic                      field_rnti;
  logic                      field_hit;
  logic [CarrierOffsetW-1:0] carrier_offset;

  assign count_hit = (word_addr == CountWord);
  assign entry_hit = (word_addr >= WordW'(EntryFirst)) && (word_addr < WordW'(EntryEnd));
  assign carrier_hit = (word_addr >= WordW'(CarrierFirst)) && (word_addr < WordW'(CarrierEnd));

  assign carrier_offset = CarrierOffsetW'(word_addr - WordW'(CarrierFirst));
  assign entry_idx = EntryW'(word_addr - WordW'(EntryFirst));
  assign carrier_idx = carrier_offset[CarrierFieldW-2+:CarrierW];
  assign field = {carrier_offset[CarrierFieldW-3:0], 2'b00};
  assign rnti_idx = field[2+:RntiIdxW];
  assign field_rnti = (field < FieldRntiEnd);
  assign field_hit = field_rnti || (field == FieldRntiValid) || (field == FieldSizes) ||
      (field == FieldCceBase) || (field == FieldCceCount);

  assign hit = count_hit || entry_hit || (carrier_hit && field_hit);

  // Carrier register views
  function automatic word_t carrier_word(carrier_t car, logic [CarrierFieldW-1:0] sel,
                                         logic [RntiIdxW-1:0] rnti_sel);
    word_t word;
    word = '0;
    if (sel < FieldRntiEnd) begin
      word[RntiW-1:0] = car.rnti[rnti_sel];
    end else begin
      unique case (sel)
        FieldRntiValid: word[NumRntis-1:0] = car.rnti_valid;
        FieldSizes: word[NumSizes*SizeW-1:0] = car.size_a;
        FieldCceBase: word[CceW-1:0] = car.cce_base;
        FieldCceCount: word[CceCountW-1:0] = car.cce_count;
        default: ;
      endcase
    end
    return word;
  endfunction

  // Shadow read
  bank_t shadow_q;
  bank_t shadow_d;
  bank_t active_q;

  always_comb begin
    rdata = '0;
    if (count_hit) begin
      rdata[TableCountW-1:0] = shadow_q.count;
    end else if (entry_hit) begin
      rdata = entry_word(shadow_q.entry[entry_idx]);
    end else if (carrier_hit) begin
      // Holes between the carrier fields read zero through the view's default
      rdata = carrier_word(shadow_q.carrier[carrier_idx], field, rnti_idx);
    end
  end

  // Shadow writes
  always_comb begin
    shadow_d = shadow_q;

    if (wr_en && count_hit) begin
      shadow_d.count = clamp_count(merge(word_t'(shadow_q.count), wdata, wstrb));
    end

    for (int i = 0; i < TableDepth; i++) begin
      if (wr_en && entry_hit && entry_idx == EntryW'(i)) begin
        shadow_d.entry[i] = word_entry(merge(entry_word(shadow_q.entry[i]), wdata, wstrb));
      end
    end

    for (int c = 0; c < NumCarriers; c++) begin
      if (wr_en && carrier_hit && carrier_idx == CarrierW'(c)) begin
        for (int j = 0; j < NumRntis; j++) begin
          if (field_rnti && rnti_idx == RntiIdxW'(j)) begin
            shadow_d.carrier[c].rnti[j] =
                RntiW'(merge(word_t'(shadow_q.carrier[c].rnti[j]), wdata, wstrb));
          end
        end
        if (field == FieldRntiValid) begin
          shadow_d.carrier[c].rnti_valid =
              NumRntis'(merge(word_t'(shadow_q.carrier[c].rnti_valid), wdata, wstrb));
        end
        if (field == FieldSizes) begin
          shadow_d.carrier[c].size_a = merge(shadow_q.carrier[c].size_a, wdata, wstrb);
        end
        if (field == FieldCceBase) begin
          shadow_d.carrier[c].cce_base =
              CceW'(merge(word_t'(shadow_q.carrier[c].cce_base), wdata, wstrb));
        end
        if (field == FieldCceCount) begin
          shadow_d.carrier[c].cce_count =
              clamp_cces(merge(word_t'(shadow_q.carrier[c].cce_count), wdata, wstrb));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      active_q <= '0;
    end else begin
      shadow_q <= shadow_d;
      if (copy_i) begin
        active_q <= shadow_q;
      end
    end
  end

  assign bank_o = active_q;

  // Assertions
  `HND_ASSERT(a_active_only_on_copy, !$past(copy_i) |-> $stable(active_q))
  `HND_ASSERT(a_count_range, shadow_q.count <= TableCountW'(TableDepth))
  `HND_ASSERT(a_regions_apart, $onehot0({count_hit, entry_hit, carrier_hit}))
  `HND_ASSERT(a_inputs_known, !$isunknown({wr_en, copy_i}))

endmodule
