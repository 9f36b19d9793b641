// CRC event queue of the decode controller, with the background bit sequencer
//
// The queue holds two events: the head drives the port and the hold entry waits behind
// it. The controller's own events go first. The information bits of the last Rate-1 or
// SPC node follow in the background, eight to an event, whenever the controller pushes
// nothing and the queue has room.
module hnd_scl_evtq
  import hnd_pkg::*;
#(
    parameter  bit          FastNodes  = 1'b0,
    localparam int unsigned InfoCountW = $clog2(FastNodeMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Controller events
    input  logic           push_i,
    input  crc_evt_t       push_evt_i,
    input  logic           clear_i,
    input  logic           drop_i,
    input  logic           flush_i,
    output logic     [1:0] count_o,
    output logic           idle_o,

    // Node bits sent in the background
    input  logic                                       bits_load_i,
    input  logic     [  ListSize-1:0][FastNodeMax-1:0] bits_i,
    input  logic     [InfoCountW-1:0]                  bits_count_i,
    input  logic     [  ListSize-1:0]                  bits_active_i,
    input  logic                                       bits_en_i,
    input  crc_evt_t                                   bits_evt_i,
    output logic                                       bits_pend_o,

    // CRC unit
    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output crc_evt_t evt_o
);

  `include "hnd_assert.svh"

  logic                                       evt_valid_q;
  logic                                       evt_valid_d;
  crc_evt_t                                   evt_q;
  crc_evt_t                                   evt_d;
  logic                                       hold_valid_q;
  logic                                       hold_valid_d;
  crc_evt_t                                   hold_q;
  crc_evt_t                                   hold_d;
  logic                                       evt_push;
  crc_evt_t                                   evt_new;
  logic                                       evt_pop;

  logic                                       bits_pend_q;
  logic                                       bits_pend_d;
  logic     [  ListSize-1:0][FastNodeMax-1:0] bits_q;
  logic     [  ListSize-1:0][FastNodeMax-1:0] bits_d;
  logic     [InfoCountW-1:0]                  bits_count_q;
  logic     [InfoCountW-1:0]                  bits_count_d;
  logic     [  ListSize-1:0]                  bits_active_q;
  logic     [  ListSize-1:0]                  bits_active_d;
  logic     [           1:0]                  chunk_q;
  logic     [           1:0]                  chunk_d;

  assign evt_pop = evt_valid_q && evt_ready_i;
  assign count_o = 2'(evt_valid_q && !evt_ready_i) + 2'(hold_valid_q);
  assign idle_o  = !evt_valid_q && !hold_valid_q;

  // Bit sequencer
  always_comb begin
    bits_pend_d   = bits_pend_q;
    bits_d        = bits_q;
    bits_count_d  = bits_count_q;
    bits_active_d = bits_active_q;
    chunk_d       = chunk_q;
    evt_push      = push_i;
    evt_new       = push_evt_i;

    if (bits_load_i) begin
      bits_pend_d   = 1'b1;
      bits_d        = bits_i;
      bits_count_d  = bits_count_i;
      bits_active_d = bits_active_i;
      chunk_d       = '0;
    end

    if (bits_pend_q && !push_i && count_o <= 2'd1 && bits_en_i) begin
      evt_push       = 1'b1;
      evt_new        = bits_evt_i;
      evt_new.kind   = EvtBits;
      evt_new.active = bits_active_q;
      if (bits_count_q - InfoCountW'({chunk_q, 3'b000}) > InfoCountW'(8)) begin
        evt_new.count = 4'd8;
        chunk_d       = chunk_q + 2'd1;
      end else begin
        evt_new.count = 4'(bits_count_q - InfoCountW'({chunk_q, 3'b000}));
        bits_pend_d   = 1'b0;
      end
      for (int s = 0; s < ListSize; s++) begin
        evt_new.bits[s] = bits_q[s][8*chunk_q+:8];
      end
    end

    if (clear_i) begin
      evt_push    = 1'b0;
      bits_pend_d = 1'b0;
    end
  end

  // Event queue
  always_comb begin
    logic head_valid;
    head_valid   = evt_valid_q && !evt_pop;
    evt_d        = evt_q;
    hold_d       = hold_q;
    hold_valid_d = hold_valid_q;
    if (!head_valid && hold_valid_q) begin
      evt_d        = hold_q;
      head_valid   = 1'b1;
      hold_valid_d = 1'b0;
    end
    if (evt_push) begin
      if (!head_valid) begin
        evt_d      = evt_new;
        head_valid = 1'b1;
      end else begin
        hold_d       = evt_new;
        hold_valid_d = 1'b1;
      end
    end
    evt_valid_d = head_valid;
    if (clear_i || drop_i) begin
      evt_valid_d  = 1'b0;
      hold_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q   <= 1'b0;
      evt_q         <= '0;
      hold_valid_q  <= 1'b0;
      hold_q        <= '0;
      bits_pend_q   <= 1'b0;
      bits_count_q  <= '0;
      bits_active_q <= '0;
      chunk_q       <= '0;
    end else begin
      evt_valid_q   <= evt_valid_d && !flush_i;
      evt_q         <= evt_d;
      hold_valid_q  <= hold_valid_d && !flush_i;
      hold_q        <= hold_d;
      bits_pend_q   <= FastNodes && bits_pend_d && !drop_i;
      bits_count_q  <= bits_count_d;
      bits_active_q <= bits_active_d;
      chunk_q       <= chunk_d;
    end
  end

  always_ff @(posedge clk_i) begin
    bits_q <= bits_d;
  end

  assign bits_pend_o = bits_pend_q;
  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;

  `HND_ASSERT(a_push_room, evt_push |-> (count_o != 2'd2 || drop_i))
  `HND_ASSERT(a_hold_behind, hold_valid_q |-> evt_valid_q)
  `HND_ASSERT(a_load_alone, bits_load_i |-> (push_i && !bits_pend_q))
  `HND_COVER(c_evt_stall, evt_valid_o && !evt_ready_i && !flush_i)
  `HND_COVER(c_evt_hold, hold_valid_q)
  `HND_COVER(c_bits_chunks, bits_pend_q && chunk_q != '0)

endmodule
