// Payload rows of the CRC unit's apply stage, one per path slot in natural bit order
//
// Each batch from hnd_crc_fetch is applied in the same cycle as in hnd_crc_apply. Every
// slot copies its parent's row and sets the positions that its bits of the batch write,
// and a start event clears slot 0. The rows are kept apart from the rest of the apply
// stage so that each part can be laid out alone.
module hnd_crc_payload
  import hnd_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  batch_valid_i,
    input  crc_evt_e                              kind_i,
    input  logic     [ListSize-1:0][   SlotW-1:0] parent_i,
    input  logic     [ListSize-1:0][ListSize-1:0] bits_i,
    input  logic     [ListSize-1:0]               write_i,
    input  logic     [ListSize-1:0][      KW-1:0] pos_i,
    output logic     [ListSize-1:0][    AMax-1:0] payload_o
);

  `include "hnd_assert.svh"

  localparam int unsigned BitLanes = ListSize;

  logic [ListSize-1:0][AMax-1:0] payload_q;
  logic [ListSize-1:0][AMax-1:0] payload_d;
  logic [BitLanes-1:0][AMax-1:0] hit;
  logic [    AMax-1:0]           hit_any;
  logic                          apply_bits;
  logic                          apply_start;

  assign apply_bits  = batch_valid_i && ((kind_i == EvtFork) || (kind_i == EvtBits));
  assign apply_start = batch_valid_i && (kind_i == EvtStart);

  // Write decode, shared by all slots
  always_comb begin
    hit_any = '0;
    for (int i = 0; i < BitLanes; i++) begin
      for (int q = 0; q < AMax; q++) begin
        hit[i][q] = write_i[i] && (pos_i[i] == KW'(q));
      end
      hit_any = hit_any | hit[i];
    end
  end

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      logic [SlotW-1:0] parent;
      logic [ AMax-1:0] written;

      parent  = parent_i[s];
      written = '0;
      for (int i = 0; i < BitLanes; i++) begin
        if (bits_i[s][i]) begin
          written = written | hit[i];
        end
      end
      payload_d[s] = (payload_q[parent] & ~hit_any) | written;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apply_start) begin
      payload_q[0] <= '0;
    end else if (apply_bits) begin
      payload_q <= payload_d;
    end
  end

  assign payload_o = payload_q;

  // Assertions
  `HND_ASSERT(writes_distinct, apply_bits |-> ($countones(hit_any) == $countones(write_i)))

endmodule
