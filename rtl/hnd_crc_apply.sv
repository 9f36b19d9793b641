// Apply stage of the CRC unit, the path state of all eight slots
//
// Each batch from hnd_crc_fetch is applied in one cycle. Every slot takes the syndrome
// and hypothesis mask of its parent, adds the batch's bits and checks the CRC bits that
// the batch finalizes. A start event clears slot 0 and registers the nine expected
// values, and hnd_crc_final reads the state as it stands after the end event. The
// payload rows are updated alongside by hnd_crc_payload.
module hnd_crc_apply
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = 1'b1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  et_enable_i,
    input  logic                                  batch_valid_i,
    input  crc_batch_t                            batch_i,
    output logic       [ListSize-1:0][CrcLen-1:0] syndrome_o,
    output logic       [ListSize-1:0]             failed_o,
    output logic                                  all_failed_o,
    output logic       [ NumHyps-1:0][CrcLen-1:0] expect_o,
    output logic       [ NumHyps-1:0]             first_o
);

  `include "hnd_assert.svh"

  localparam int unsigned BitLanes = ListSize;

  typedef logic [ListSize-1:0] slot_mask_t;

  logic et_on;
  assign et_on = EarlyTerm && et_enable_i;

  // Path state
  logic       [ListSize-1:0][ CrcLen-1:0] syndrome_q;
  logic       [ListSize-1:0][NumHyps-1:0] mask_q;
  slot_mask_t                             failed_q;
  slot_mask_t                             active_q;
  logic                                   all_failed_q;
  logic       [ NumHyps-1:0][ CrcLen-1:0] expect_q;
  logic       [ NumHyps-1:0]              first_q;

  logic       [ListSize-1:0][ CrcLen-1:0] syndrome_d;
  logic       [ListSize-1:0][NumHyps-1:0] mask_d;
  slot_mask_t                             failed_d;
  logic                                   apply_bits;
  logic                                   apply_start;

  assign apply_bits  = batch_valid_i && ((batch_i.kind == EvtFork) || (batch_i.kind == EvtBits));
  assign apply_start = batch_valid_i && (batch_i.kind == EvtStart);

  // The payload writes go to hnd_crc_payload
  logic unused_writes;
  assign unused_writes = ^{batch_i.write, batch_i.pos};

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      logic [SlotW-1:0] parent;
      logic [CrcLen-1:0] syndrome;
      logic [NumHyps-1:0] mask;
      logic mask_fail;

      parent   = batch_i.parent[s];
      syndrome = syndrome_q[parent];
      for (int i = 0; i < BitLanes; i++) begin
        if (batch_i.bits[s][i]) begin
          syndrome = syndrome ^ batch_i.col[i];
        end
      end
      syndrome_d[s] = syndrome;

      // Checks of the CRC bits in this event, whose syndrome bits are final by now
      mask = mask_q[parent];
      for (int h = 0; h < NumHyps; h++) begin
        if (((syndrome ^ expect_q[h]) & batch_i.checks) != '0) begin
          mask[h] = 1'b0;
        end
      end
      mask_fail   = (batch_i.checks != '0) && (mask == '0);
      mask_d[s]   = et_on ? mask : mask_q[parent];
      failed_d[s] = batch_i.active[s] && (failed_q[parent] || (et_on && mask_fail));
    end
  end

  always_ff @(posedge clk_i) begin
    if (apply_start) begin
      syndrome_q[0] <= '0;
      mask_q[0] <= batch_i.hyp_valid;
      for (int r = 0; r < NumRntis; r++) begin
        expect_q[r] <= batch_i.ones_term ^ CrcLen'(batch_i.rnti[r]);
      end
      expect_q[PbchHyp] <= '0;
      first_q <= batch_i.hyp_first;
    end else if (apply_bits) begin
      syndrome_q <= syndrome_d;
      mask_q <= mask_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      failed_q     <= '0;
      all_failed_q <= 1'b0;
    end else if (flush_i) begin
      active_q     <= '0;
      failed_q     <= '0;
      all_failed_q <= 1'b0;
    end else if (apply_start) begin
      active_q     <= ListSize'(1);
      failed_q     <= '0;
      all_failed_q <= 1'b0;
    end else if (apply_bits) begin
      active_q     <= batch_i.active;
      failed_q     <= failed_d;
      all_failed_q <= (batch_i.active != '0) && ((batch_i.active & ~failed_d) == '0);
    end
  end

  assign syndrome_o   = syndrome_q;
  assign failed_o     = failed_q;
  assign all_failed_o = all_failed_q;
  assign expect_o     = expect_q;
  assign first_o      = first_q;

  // Assertions
  `HND_ASSERT(fork_parents_active, (batch_valid_i && (batch_i.kind == EvtFork)) |-> parents_active(
                                   batch_i.active, batch_i.parent, active_q))
  `HND_ASSERT(bits_same_list,
              (batch_valid_i && (batch_i.kind == EvtBits)) |-> (batch_i.active == active_q))
  `HND_ASSERT(end_same_list,
              (batch_valid_i && (batch_i.kind == EvtEnd)) |-> (batch_i.active == active_q))
  `HND_ASSERT(all_failed_exact,
              all_failed_q == ((active_q != '0) && ((active_q & ~failed_q) == '0)))
  `HND_ASSERT(marks_on_active, (failed_q & ~active_q) == '0)
  if (!EarlyTerm) begin : gen_no_marks
    `HND_ASSERT(marks_need_et, failed_q == '0)
  end
  `HND_ASSERT_KNOWN(all_failed_known, all_failed_q)

  function automatic logic parents_active(
      slot_mask_t active, logic [ListSize-1:0][SlotW-1:0] parent, slot_mask_t old_active);
    parents_active = 1'b1;
    for (int s = 0; s < ListSize; s++) begin
      if (active[s] && !old_active[parent[s]]) begin
        parents_active = 1'b0;
      end
    end
  endfunction

endmodule
