// Result writer W channel
//
// Turns the record at the head of the write queue into its W beats. A descriptor goes out
// as four beats laid out as the descriptor ring defines them, and a status record as one
// beat. The record is popped with its last beat.
module hnd_result_beats
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = DefaultEarlyTerm
) (
    input logic clk_i,
    input logic rst_ni,

    // Record at the head of the write queue
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    input  logic       rec_is_desc_i,
    input  desc_info_t rec_i,

    // AXI4 W channel
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic                m_axi_wlast_o
);

  `include "hnd_assert.svh"

  // Payload split over descriptor beats 1 and 2
  localparam int unsigned PayloadHighW = AMax - AxiDataW;

  logic        [         1:0] beat_q;
  logic                       w_handshake;
  desc_beat0_t                w_beat0;
  desc_beat3_t                w_beat3;
  logic        [AxiDataW-1:0] w_beat1;
  logic        [AxiDataW-1:0] w_beat2;

  always_comb begin
    w_beat0           = '0;
    w_beat0.job       = rec_i.job;
    w_beat0.margin    = rec_i.margin;
    w_beat0.metric    = rec_i.metric;
    w_beat0.rnti      = rec_i.rnti;
    w_beat0.kind      = rec_i.kind;
    w_beat0.rnti_idx  = rec_i.rnti_idx;
    w_beat0.a         = rec_i.a;
    w_beat0.al        = rec_i.al;
    w_beat0.first_cce = rec_i.first_cce;
    w_beat0.carrier   = rec_i.carrier;
    w_beat0.entry     = rec_i.entry;
    w_beat0.slot      = rec_i.slot;
  end

  always_comb begin
    w_beat3             = '0;
    w_beat3.escalated   = rec_i.escalated;
    w_beat3.al_enabled  = rec_i.al_enabled;
    w_beat3.list        = (rec_i.list == ListShort) ? 5'(ShortListSize) : 5'(ListSize);
    w_beat3.et_enabled  = rec_i.et_enabled;
    w_beat3.early_build = EarlyTerm;
    w_beat3.path        = rec_i.path;
    w_beat3.cycles      = rec_i.cycles;
  end

  // Payload bit i lands at bit 127 - i of beat 1, then bit 255 - i of beat 2
  always_comb begin
    w_beat1 = '0;
    w_beat2 = '0;
    for (int i = 0; i < AxiDataW; i++) begin
      w_beat1[AxiDataW-1-i] = rec_i.payload[i];
    end
    for (int i = 0; i < PayloadHighW; i++) begin
      w_beat2[AxiDataW-1-i] = rec_i.payload[AxiDataW+i];
    end
  end

  // A status record rides in the low bits of rec_i and goes out unchanged
  always_comb begin
    m_axi_wdata_o = rec_i[AxiDataW-1:0];
    if (rec_is_desc_i) begin
      unique case (beat_q)
        2'd0: m_axi_wdata_o = w_beat0;
        2'd1: m_axi_wdata_o = w_beat1;
        2'd2: m_axi_wdata_o = w_beat2;
        default: m_axi_wdata_o = w_beat3;
      endcase
    end
  end

  assign m_axi_wvalid_o = rec_valid_i;
  assign m_axi_wlast_o  = !rec_is_desc_i || (beat_q == 2'(DescBeats - 1));
  assign w_handshake    = m_axi_wvalid_o && m_axi_wready_i;
  assign rec_ready_o    = w_handshake && m_axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rec_ready_o) begin
      beat_q <= '0;
    end else if (w_handshake) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Assertions
  `HND_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `HND_ASSERT(a_rec_held, (rec_valid_i && !rec_ready_o) |=> (rec_valid_i && $stable(rec_is_desc_i)
                          && $stable(rec_i)))
  `HND_ASSERT(a_desc_in_beats, (beat_q != '0) |-> (rec_valid_i && rec_is_desc_i))
  `HND_ASSERT(a_beat_count, rec_ready_o |-> (beat_q == (rec_is_desc_i ? 2'(DescBeats - 1) : 2'd0)))

endmodule
