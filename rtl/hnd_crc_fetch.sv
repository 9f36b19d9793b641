// Event queue and fetch stage of the CRC unit
//
// The engine's events wait in an eight-entry queue. The head leaves once hnd_crc_pos
// has all of its bit positions, and we register it with those positions, their CRC
// columns and, for a start event, the job's hypotheses as one batch for the apply stage.
// After an end event the queue holds until the final result has been taken.
module hnd_crc_fetch
  import hnd_pkg::*;
#(
    localparam int unsigned BitLanes = ListSize,
    localparam int unsigned PopW = $clog2(BitLanes + 1),
    localparam int unsigned PosCountW = $clog2(2 * BitLanes + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic                                   evt_valid_i,
    output logic                                   evt_ready_o,
    input  crc_evt_t                               evt_i,
    output logic                                   pos_start_o,
    output logic       [       KW-1:0]             pos_k_o,
    output logic       [     PopW-1:0]             pos_pop_o,
    input  logic       [PosCountW-1:0]             pos_avail_i,
    input  logic       [ BitLanes-1:0][CrcLen-1:0] pos_col_i,
    input  logic       [ BitLanes-1:0][    KW-1:0] pos_pos_i,
    input  logic       [ BitLanes-1:0]             pos_crc_i,
    output logic                                   batch_valid_o,
    output crc_batch_t                             batch_o,
    output logic       [ ListSize-1:0][   PmW-1:0] metric_o,
    input  logic                                   final_done_i,
    output logic                                   idle_o
);

  `include "hnd_assert.svh"

  localparam int unsigned QueueDepth = 8;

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

  // Pop once the bit positions are in
  logic                               hold_q;
  logic       [    PopW-1:0]          need;
  logic                               batch_valid_q;
  crc_batch_t                         batch_q;
  crc_batch_t                         batch_d;
  logic       [ListSize-1:0][PmW-1:0] metric_q;

  always_comb begin
    need = '0;
    if ((head.kind == EvtFork) || (head.kind == EvtBits)) begin
      need = PopW'(head.count);
    end
  end

  assign queue_pop   = !queue_empty && !hold_q && !flush_i && (PosCountW'(need) <= pos_avail_i);
  assign pos_start_o = queue_pop && (head.kind == EvtStart);
  assign pos_pop_o   = queue_pop ? need : '0;
  assign pos_k_o     = head.body[BodyW-1-:KW];

  // Batch of the head event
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
      batch_d.col[i] = lane_on[i] ? pos_col_i[i] : '0;
      batch_d.write[i] = lane_on[i] && !pos_crc_i[i];
      batch_d.pos[i] = pos_pos_i[i];
      if (lane_on[i] && pos_crc_i[i]) begin
        checks = checks | pos_col_i[i];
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
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      batch_q  <= batch_d;
      metric_q <= head.body[EndW-1:0];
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
      end else if (final_done_i) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign batch_valid_o = batch_valid_q;
  assign batch_o       = batch_q;
  assign metric_o      = metric_q;
  assign idle_o        = queue_empty && !batch_valid_q;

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
  `HND_ASSERT(fetch_end_holds, (batch_valid_q && (batch_q.kind == EvtEnd)) |-> hold_q)
  `HND_ASSERT(fetch_done_while_held, final_done_i |-> hold_q)
  `HND_ASSERT_KNOWN(evt_ready_known, evt_ready_o)
  `HND_ASSERT_KNOWN(batch_valid_known, batch_valid_q)

endmodule
