// Distributed and final CRC24C check of one engine's list
//
// The engine's events wait in an eight-entry queue and are applied strictly in order,
// one event a cycle, so the path state is exact however far we lag. The fetch stage
// pairs each event with its bits' interleaver positions and CRC columns from hnd_crc_pos,
// and the apply stage updates all eight slots from the old state at once. Every syndrome
// starts from zero, and each of the nine hypotheses (eight RNTIs, then PBCH) compares it
// with its own expected value. After EvtEnd the apply stage holds until hnd_crc_final has
// delivered its result.
module hnd_crc
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = 1'b1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      et_enable_i,
    input  logic                      evt_valid_i,
    output logic                      evt_ready_o,
    input  crc_evt_t                  evt_i,
    output logic                      all_failed_o,
    output logic       [ListSize-1:0] failed_o,
    output logic                      final_valid_o,
    input  logic                      final_ready_i,
    output crc_final_t                final_o,
    output logic                      idle_o
);

  `include "hnd_assert.svh"

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned BitLanes = ListSize;
  localparam int unsigned PopW = $clog2(BitLanes + 1);
  localparam int unsigned PosCountW = $clog2(2 * BitLanes + 1);

  typedef logic [ListSize-1:0] slot_mask_t;

  // Queued event with the fields of its kind only
  typedef struct packed {
    logic [KW-1:0]                  k;
    logic [NumRntis-1:0][RntiW-1:0] rnti;
    logic [NumRntis-1:0]            rnti_valid;
    logic                           dci;
    logic                           pbch;
  } start_body_t;

  localparam int unsigned BodyW = $bits(start_body_t);
  localparam int unsigned ForkW = ListSize * SlotW + ListSize;
  localparam int unsigned BitsW = ListSize * BitLanes;
  localparam int unsigned EndW = ListSize * PmW;

  typedef struct packed {
    crc_evt_e         kind;
    slot_mask_t       active;
    logic [3:0]       count;
    logic [BodyW-1:0] body;
  } queue_entry_t;

  // Event with its bit positions, as the apply stage sees it
  typedef struct packed {
    crc_evt_e                          kind;
    slot_mask_t                        active;
    logic [ListSize-1:0][SlotW-1:0]    parent;
    logic [ListSize-1:0][BitLanes-1:0] bits;
    logic [BitLanes-1:0][CrcLen-1:0]   col;
    logic [BitLanes-1:0]               write;
    logic [BitLanes-1:0][KW-1:0]       pos;
    logic [CrcLen-1:0]                 checks;
    logic [CrcLen-1:0]                 ones_term;
    logic [NumRntis-1:0][RntiW-1:0]    rnti;
    logic [NumHyps-1:0]                hyp_valid;
    logic [NumHyps-1:0]                hyp_first;
    logic [ListSize-1:0][PmW-1:0]      metric;
  } batch_t;

  // Syndrome of the 24 leading ones of a DCI for every K, folded at elaboration
  function automatic logic [CrcLen-1:0] ones_value(int unsigned k);
    logic [CrcLen-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < CrcLen; i++) begin
      value = value ^ hnd_tables_pkg::crc_col(KW'(k + i));
    end
    return value;
  endfunction

  logic [KMax:0][CrcLen-1:0] ones_table;

  for (genvar k = 0; k <= KMax; k++) begin : gen_ones_table
    assign ones_table[k] = ones_value(k);
  end

  logic et_on;
  assign et_on = EarlyTerm && et_enable_i;

  // Event queue
  logic         queue_empty;
  logic         queue_full;
  logic         queue_push;
  logic         queue_pop;
  queue_entry_t queue_in;
  queue_entry_t head;

  assign evt_ready_o = !queue_full && !flush_i;
  assign queue_push  = evt_valid_i && evt_ready_o;

  always_comb begin
    slot_mask_t  fork_bits;
    start_body_t start_body;
    for (int s = 0; s < ListSize; s++) begin
      fork_bits[s] = evt_i.bits[s][0];
    end
    start_body.k = evt_i.k;
    start_body.rnti = evt_i.rnti;
    start_body.rnti_valid = evt_i.rnti_valid;
    start_body.dci = evt_i.dci;
    start_body.pbch = evt_i.pbch;

    queue_in.kind = evt_i.kind;
    queue_in.active = evt_i.active;
    queue_in.count = evt_i.count;
    unique case (evt_i.kind)
      EvtStart: queue_in.body = start_body;
      EvtFork:  queue_in.body = BodyW'({evt_i.parent, fork_bits});
      EvtBits:  queue_in.body = BodyW'(evt_i.bits);
      default:  queue_in.body = BodyW'(evt_i.metric);
    endcase
  end

  hnd_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (queue_push),
      .data_i (queue_in),
      .pop_i  (queue_pop),
      .head_o (head),
      .empty_o(queue_empty),
      .full_o (queue_full)
  );

  // Fetch stage
  logic                               hold_q;
  logic   [     PopW-1:0]             need;
  logic   [PosCountW-1:0]             pos_avail;
  logic   [ BitLanes-1:0][CrcLen-1:0] pos_col;
  logic   [ BitLanes-1:0][    KW-1:0] pos_pos;
  logic   [ BitLanes-1:0]             pos_crc;
  logic                               pos_start;
  logic   [     PopW-1:0]             pos_pop;
  logic                               batch_valid_q;
  batch_t                             batch_q;
  batch_t                             batch_d;
  logic                               final_done;

  always_comb begin
    need = '0;
    if ((head.kind == EvtFork) || (head.kind == EvtBits)) begin
      need = PopW'(head.count);
    end
  end

  assign queue_pop = !queue_empty && !hold_q && !flush_i && (PosCountW'(need) <= pos_avail);
  assign pos_start = queue_pop && (head.kind == EvtStart);
  assign pos_pop   = queue_pop ? need : '0;

  hnd_crc_pos u_pos (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .start_i(pos_start),
      .k_i    (head.body[BodyW-1-:KW]),
      .pop_i  (pos_pop),
      .avail_o(pos_avail),
      .col_o  (pos_col),
      .pos_o  (pos_pos),
      .crc_o  (pos_crc)
  );

  always_comb begin
    start_body_t start_body;
    slot_mask_t fork_bits;
    logic [ListSize-1:0][SlotW-1:0] fork_parent;
    logic [BitLanes-1:0] lane_on;
    logic [CrcLen-1:0] checks;
    logic [KW-1:0] ones_k;

    start_body = head.body;
    {fork_parent, fork_bits} = head.body[ForkW-1:0];

    batch_d = '0;
    batch_d.kind = head.kind;
    batch_d.active = head.active;

    // Slots stay in place unless a fork moves them
    for (int s = 0; s < ListSize; s++) begin
      batch_d.parent[s] = SlotW'(s);
    end
    if (head.kind == EvtFork) begin
      batch_d.parent = fork_parent;
      for (int s = 0; s < ListSize; s++) begin
        batch_d.bits[s][0] = fork_bits[s];
      end
    end
    if (head.kind == EvtBits) begin
      batch_d.bits = head.body[BitsW-1:0];
    end

    // Bit lanes; a CRC bit's column is one-hot on the syndrome bit it finalizes
    checks = '0;
    for (int i = 0; i < BitLanes; i++) begin
      lane_on[i] = (i < int'(need));
      batch_d.col[i] = lane_on[i] ? pos_col[i] : '0;
      batch_d.write[i] = lane_on[i] && !pos_crc[i];
      batch_d.pos[i] = pos_pos[i];
      if (lane_on[i] && pos_crc[i]) begin
        checks = checks | pos_col[i];
      end
    end
    batch_d.checks = checks;

    // Job set-up
    // The head of an empty queue is an unwritten entry whose K can lie past the ones
    // table, so the table is read at the K of a start event only.
    ones_k = '0;
    if (!queue_empty && (head.kind == EvtStart)) begin
      ones_k = start_body.k;
    end
    batch_d.ones_term = ones_table[ones_k];

    // An RNTI value is tested at its lowest valid index only
    batch_d.rnti = start_body.rnti;
    for (int r = 0; r < NumRntis; r++) begin
      batch_d.hyp_valid[r] = start_body.dci && start_body.rnti_valid[r];
      batch_d.hyp_first[r] = batch_d.hyp_valid[r];
      for (int q = 0; q < r; q++) begin
        if (start_body.rnti_valid[q] && (start_body.rnti[q] == start_body.rnti[r])) begin
          batch_d.hyp_first[r] = 1'b0;
        end
      end
    end
    batch_d.hyp_valid[PbchHyp] = start_body.pbch;
    batch_d.hyp_first[PbchHyp] = start_body.pbch;

    batch_d.metric = head.body[EndW-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      batch_q <= batch_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_valid_q <= 1'b0;
      hold_q        <= 1'b0;
    end else if (flush_i) begin
      batch_valid_q <= 1'b0;
      hold_q        <= 1'b0;
    end else begin
      batch_valid_q <= queue_pop;
      if (queue_pop && (head.kind == EvtEnd)) begin
        hold_q <= 1'b1;
      end else if (final_done) begin
        hold_q <= 1'b0;
      end
    end
  end

  // Apply stage
  logic       [ListSize-1:0][ CrcLen-1:0] syndrome_q;
  logic       [ListSize-1:0][NumHyps-1:0] mask_q;
  logic       [ListSize-1:0][   AMax-1:0] payload_q;
  slot_mask_t                             failed_q;
  slot_mask_t                             active_q;
  logic                                   all_failed_q;
  logic       [ NumHyps-1:0][ CrcLen-1:0] expect_q;
  logic       [ NumHyps-1:0]              first_q;

  logic       [ListSize-1:0][ CrcLen-1:0] syndrome_d;
  logic       [ListSize-1:0][NumHyps-1:0] mask_d;
  logic       [ListSize-1:0][   AMax-1:0] payload_d;
  slot_mask_t                             failed_d;
  logic       [BitLanes-1:0][   AMax-1:0] hit;
  logic       [    AMax-1:0]              hit_any;
  logic                                   apply_bits;
  logic                                   apply_start;

  assign apply_bits  = batch_valid_q && ((batch_q.kind == EvtFork) || (batch_q.kind == EvtBits));
  assign apply_start = batch_valid_q && (batch_q.kind == EvtStart);

  // Payload write decode, shared by all slots
  always_comb begin
    hit_any = '0;
    for (int i = 0; i < BitLanes; i++) begin
      for (int q = 0; q < AMax; q++) begin
        hit[i][q] = batch_q.write[i] && (batch_q.pos[i] == KW'(q));
      end
      hit_any = hit_any | hit[i];
    end
  end

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      logic [SlotW-1:0] parent;
      logic [CrcLen-1:0] syndrome;
      logic [NumHyps-1:0] mask;
      logic [AMax-1:0] written;
      logic mask_fail;

      parent   = batch_q.parent[s];
      syndrome = syndrome_q[parent];
      written  = '0;
      for (int i = 0; i < BitLanes; i++) begin
        if (batch_q.bits[s][i]) begin
          syndrome = syndrome ^ batch_q.col[i];
          written  = written | hit[i];
        end
      end
      syndrome_d[s] = syndrome;
      payload_d[s] = (payload_q[parent] & ~hit_any) | written;

      // Checks of the CRC bits in this event, whose syndrome bits are final by now
      mask = mask_q[parent];
      for (int h = 0; h < NumHyps; h++) begin
        if (((syndrome ^ expect_q[h]) & batch_q.checks) != '0) begin
          mask[h] = 1'b0;
        end
      end
      mask_fail   = (batch_q.checks != '0) && (mask == '0);
      mask_d[s]   = et_on ? mask : mask_q[parent];
      failed_d[s] = batch_q.active[s] && (failed_q[parent] || (et_on && mask_fail));
    end
  end

  always_ff @(posedge clk_i) begin
    if (apply_start) begin
      syndrome_q[0] <= '0;
      mask_q[0] <= batch_q.hyp_valid;
      payload_q[0] <= '0;
      for (int r = 0; r < NumRntis; r++) begin
        expect_q[r] <= batch_q.ones_term ^ CrcLen'(batch_q.rnti[r]);
      end
      expect_q[PbchHyp] <= '0;
      first_q <= batch_q.hyp_first;
    end else if (apply_bits) begin
      syndrome_q <= syndrome_d;
      mask_q <= mask_d;
      payload_q <= payload_d;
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
      active_q     <= batch_q.active;
      failed_q     <= failed_d;
      all_failed_q <= (batch_q.active != '0) && ((batch_q.active & ~failed_d) == '0);
    end
  end

  assign failed_o     = failed_q;
  assign all_failed_o = all_failed_q;

  // Final check
  logic final_start;
  logic final_busy;

  assign final_start = batch_valid_q && (batch_q.kind == EvtEnd) && !flush_i;
  assign final_done  = final_valid_o && final_ready_i;

  hnd_crc_final u_final (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (final_start),
      .active_i     (batch_q.active),
      .metric_i     (batch_q.metric),
      .failed_i     (failed_q),
      .syndrome_i   (syndrome_q),
      .payload_i    (payload_q),
      .expect_i     (expect_q),
      .first_i      (first_q),
      .busy_o       (final_busy),
      .final_valid_o(final_valid_o),
      .final_ready_i(final_ready_i),
      .final_o      (final_o)
  );

  assign idle_o = queue_empty && !batch_valid_q && !final_busy;

  // Assertions
  `HND_ASSERT(evt_hold, (evt_valid_i && !evt_ready_o && !flush_i) |=> evt_valid_i)
  `HND_ASSERT(evt_stable, (evt_valid_i && !evt_ready_o && !flush_i) |=> $stable(evt_i))
  `HND_ASSERT(
      evt_start_sizes,
      (evt_valid_i && (evt_i.kind == EvtStart)) |-> ((evt_i.k == evt_i.a + KW'(CrcLen)) && (evt_i.k > KW'(CrcLen)) && (evt_i.k <= KW'(KMax))))
  `HND_ASSERT(evt_fork_count, (evt_valid_i && (evt_i.kind == EvtFork)) |-> (evt_i.count <= 4'd1))
  `HND_ASSERT(
      evt_bits_count,
      (evt_valid_i && (evt_i.kind == EvtBits)) |-> ((evt_i.count >= 4'd1) && (evt_i.count <= 4'(BitLanes))))
  `HND_ASSERT(fork_parents_active, (batch_valid_q && (batch_q.kind == EvtFork)) |-> parents_active(
                                   batch_q.active, batch_q.parent, active_q))
  `HND_ASSERT(bits_same_list,
              (batch_valid_q && (batch_q.kind == EvtBits)) |-> (batch_q.active == active_q))
  `HND_ASSERT(end_same_list,
              (batch_valid_q && (batch_q.kind == EvtEnd)) |-> (batch_q.active == active_q))
  `HND_ASSERT(no_apply_while_final, batch_valid_q |-> !(final_busy || final_valid_o))
  `HND_ASSERT(marks_on_active, (failed_q & ~active_q) == '0)
  if (!EarlyTerm) begin : gen_no_marks
    `HND_ASSERT(marks_need_et, failed_q == '0)
  end
  `HND_ASSERT_KNOWN(evt_ready_known, evt_ready_o)
  `HND_ASSERT_KNOWN(idle_known, idle_o)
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
