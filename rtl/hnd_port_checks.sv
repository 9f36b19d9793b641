// Protocol checks of the ports of hnd_top
//
// The checks watch the top-level ports against the interface specification and contain
// no design logic, so hnd_top instantiates them only outside synthesis. Checks named
// a_env_ are on the environment: they state what the stream source, the APB master and
// the AXI4 slave must do, and fail the simulation when a testbench breaks the protocol.
// Reset here means the synchronized reset that the units run from.
module hnd_port_checks
  import hnd_pkg::*;
#(
    parameter bit AdaptiveList = DefaultAdaptiveList
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               s_axis_tvalid_i,
    input logic               s_axis_tready_i,
    input logic [StreamW-1:0] s_axis_tdata_i,
    input logic [   CceW-1:0] s_axis_tuser_i,
    input logic               s_axis_tlast_i,

    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [  ApbAddrW-1:0] apb_paddr_i,
    input logic [  ApbDataW-1:0] apb_pwdata_i,
    input logic [ApbDataW/8-1:0] apb_pstrb_i,
    input logic [           2:0] apb_pprot_i,
    input logic [  ApbDataW-1:0] apb_prdata_i,
    input logic                  apb_pready_i,
    input logic                  apb_pslverr_i,

    input logic                m_axi_awvalid_i,
    input logic                m_axi_awready_i,
    input logic [  AxiIdW-1:0] m_axi_awid_i,
    input logic [AxiAddrW-1:0] m_axi_awaddr_i,
    input logic [         7:0] m_axi_awlen_i,
    input logic [         2:0] m_axi_awsize_i,
    input logic [         1:0] m_axi_awburst_i,
    input logic [         3:0] m_axi_awcache_i,
    input logic [         2:0] m_axi_awprot_i,
    input logic                m_axi_wvalid_i,
    input logic                m_axi_wready_i,
    input logic [AxiDataW-1:0] m_axi_wdata_i,
    input logic [AxiStrbW-1:0] m_axi_wstrb_i,
    input logic                m_axi_wlast_i,
    input logic                m_axi_bvalid_i,
    input logic                m_axi_bready_i,
    input logic [  AxiIdW-1:0] m_axi_bid_i,
    input logic [         1:0] m_axi_bresp_i,

    input logic irq_i
);

  `include "hnd_assert.svh"

`ifndef SYNTHESIS

  // Longest burst (a descriptor) and the window of bursts tracked by index
  localparam int unsigned MaxBeats = DescBeats;
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned TrackW = $clog2(TrackDepth);

  // ------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------

  // A sample with the reset low comes after an edge that reset every unit flop, so no
  // port offers or accepts anything from the next sample on. Starting one sample late
  // keeps the check off the random state that precedes the first edge.
  logic quiet;

  assign quiet = !(s_axis_tready_i || apb_pready_i || m_axi_awvalid_i || m_axi_wvalid_i ||
                   m_axi_bready_i || irq_i);

  a_quiet_in_reset :
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |-> quiet)
  else $error("assertion %m failed: a port is active in reset");

  a_ready_after_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> !s_axis_tready_i && !apb_pready_i)
  else $error("assertion %m failed: TREADY or PREADY high in the first cycle after reset");

  `HND_ASSERT_KNOWN(a_outputs_known, {s_axis_tready_i, apb_pready_i, apb_pslverr_i,
                                      m_axi_awvalid_i, m_axi_wvalid_i, m_axi_bready_i, irq_i})

  // ------------------------------------------------------------------
  // Soft-bit stream
  // ------------------------------------------------------------------

  `HND_ASSERT_HANDSHAKE(a_env_axis, s_axis_tvalid_i, s_axis_tready_i, {
                        s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i})

  // ------------------------------------------------------------------
  // APB4
  // ------------------------------------------------------------------

  logic apb_setup;
  logic apb_done;

  assign apb_setup = apb_psel_i && !apb_penable_i;
  assign apb_done  = apb_psel_i && apb_penable_i && apb_pready_i;

  `HND_ASSERT(a_env_apb_enable_in_select, apb_penable_i |-> apb_psel_i)
  `HND_ASSERT(a_env_apb_access_follows, apb_setup |=> apb_psel_i && apb_penable_i)
  `HND_ASSERT(a_env_apb_access_ends, apb_done |=> !apb_penable_i)
  `HND_ASSERT(a_env_apb_stable, apb_psel_i && !apb_done |=> $stable({apb_paddr_i, apb_pwrite_i,
                                                                     apb_pwdata_i, apb_pstrb_i,
                                                                     apb_pprot_i}))

  // No wait states, except in the first cycle after reset
  `HND_ASSERT(a_apb_no_wait, 1'b1 ##1 rst_ni |-> apb_pready_i)
  `HND_ASSERT(a_pslverr_in_access, apb_pslverr_i |-> apb_done)

  // The register map as the interface specification gives it, offsets in bytes
  function automatic logic mapped(logic [ApbAddrW-1:0] offset);
    logic result;
    if (offset <= 12'h040) begin
      result = offset[11:2] != 10'h006;
    end else if (offset >= 12'h050 && offset <= 12'h060) begin
      result = 1'b1;
    end else if (offset >= 12'h080 && offset <= 12'h0BC) begin
      result = 1'b1;
    end else if (offset == 12'h0C0) begin
      result = 1'b1;
    end else if (offset >= 12'h100 && offset <= 12'h1FC) begin
      result = 1'b1;
    end else if (offset >= 12'h200 && offset <= 12'h2FF) begin
      result = offset[5:0] <= 6'h2C;
    end else if (offset >= 12'h400 && offset <= 12'h8FC) begin
      result = offset[5:0] <= 6'h24;
    end else begin
      result = 1'b0;
    end
    return result;
  endfunction

  function automatic logic read_only(logic [ApbAddrW-1:0] offset);
    logic result;
    if (offset inside {12'h000, 12'h004, 12'h01C, 12'h028, 12'h03C, 12'h05C}) begin
      result = 1'b1;
    end else begin
      result = offset >= 12'h080 && offset <= 12'h0BC;
    end
    return result;
  endfunction

  // Metric-stop boundaries, tables, gate and screen thresholds, written only while the block
  // is disabled and idle
  function automatic logic static_config(logic [ApbAddrW-1:0] offset);
    return offset == 12'h0C0 || offset >= 12'h400;
  endfunction

  logic [ApbAddrW-1:0] apb_offset;

  assign apb_offset = {apb_paddr_i[ApbAddrW-1:2], 2'b00};

  // CTRL as the accepted writes set it. AL_ENABLE reads 0 in a build without the adaptive
  // list, whatever is written.
  localparam logic [3:0] CtrlReset = {ScreenEnableReset, AdaptiveList && AlEnableReset, 2'b10};
  localparam logic [3:0] CtrlMask = {1'b1, AdaptiveList, 2'b11};

  logic [3:0] ctrl_q;
  logic       enabled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= CtrlReset;
    end else if (apb_done && apb_pwrite_i && !apb_pslverr_i && apb_offset == 12'h008 &&
                 apb_pstrb_i[0]) begin
      ctrl_q <= apb_pwdata_i[3:0] & CtrlMask;
    end
  end

  assign enabled = ctrl_q[0];

  `HND_ASSERT(a_ctrl_read,
              apb_done && !apb_pwrite_i && apb_offset == 12'h008 |-> apb_prdata_i == 32'(ctrl_q))

  // Whether the block holds work is not seen here, so an idle-time write to the static
  // configuration may end either way, and the top-level testbench checks it against the
  // model. While enabled it must fail.
  logic offset_mapped;
  logic offset_read_only;
  logic offset_static;
  logic pslverr_expected;
  logic pslverr_free;

  assign offset_mapped = mapped(apb_offset);
  assign offset_read_only = read_only(apb_offset);
  assign offset_static = static_config(apb_offset);
  assign pslverr_expected = !offset_mapped || (apb_pwrite_i && offset_read_only) ||
      (apb_pwrite_i && offset_static && enabled);
  assign pslverr_free = apb_pwrite_i && offset_mapped && offset_static && !enabled;

  `HND_ASSERT(a_pslverr_map, apb_done && !pslverr_free |-> apb_pslverr_i == pslverr_expected)

  // ------------------------------------------------------------------
  // AXI4 write channels
  // ------------------------------------------------------------------

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;

  assign aw_handshake = m_axi_awvalid_i && m_axi_awready_i;
  assign w_handshake  = m_axi_wvalid_i && m_axi_wready_i;
  assign b_handshake  = m_axi_bvalid_i && m_axi_bready_i;

  `HND_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_i, m_axi_awready_i, {
                        m_axi_awid_i, m_axi_awaddr_i, m_axi_awlen_i, m_axi_awsize_i,
                        m_axi_awburst_i, m_axi_awcache_i, m_axi_awprot_i})
  `HND_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_i, m_axi_wready_i, {m_axi_wdata_i, m_axi_wstrb_i,
                                                              m_axi_wlast_i})
  `HND_ASSERT_HANDSHAKE(a_env_b, m_axi_bvalid_i, m_axi_bready_i, {m_axi_bid_i, m_axi_bresp_i})

  // A descriptor is one aligned 64-byte burst and a status record one 16-byte beat
  logic aw_fixed_ok;
  logic aw_record_ok;

  assign aw_fixed_ok = (m_axi_awid_i == '0) && (m_axi_awsize_i == 3'd4) &&
      (m_axi_awburst_i == 2'b01) && (m_axi_awcache_i == 4'b0011) && (m_axi_awprot_i == '0);
  assign aw_record_ok = (m_axi_awlen_i == 8'd3) ? (m_axi_awaddr_i[5:0] == '0) :
      (m_axi_awlen_i == 8'd0) && (m_axi_awaddr_i[3:0] == '0);

  `HND_ASSERT(a_aw_attributes, m_axi_awvalid_i |-> aw_fixed_ok)
  `HND_ASSERT(a_aw_record, m_axi_awvalid_i |-> aw_record_ok)
  `HND_ASSERT(a_w_strobes, m_axi_wvalid_i |-> m_axi_wstrb_i == '1)

  // Bursts counted by index at each channel. The W beats of a burst may run ahead of its
  // AW, so a burst's length is checked at whichever of its AW and its last W comes later.
  logic [      TrackW:0]      aw_count_q;
  logic [      TrackW:0]      w_count_q;
  logic [      TrackW:0]      b_count_q;
  logic [TrackDepth-1:0][7:0] aw_len_q;
  logic [TrackDepth-1:0][7:0] w_len_q;
  logic [      TrackW:0]      aw_lead;
  logic [      TrackW:0]      aw_open;
  logic [      TrackW:0]      w_open;
  logic [           7:0]      w_beat_q;
  logic                       w_last;
  logic [    TrackW-1:0]      aw_slot;
  logic [    TrackW-1:0]      w_slot;

  assign w_last  = w_handshake && m_axi_wlast_i;
  assign aw_lead = aw_count_q - w_count_q;
  assign aw_open = aw_count_q - b_count_q;
  assign w_open  = w_count_q - b_count_q;
  assign aw_slot = aw_count_q[TrackW-1:0];
  assign w_slot  = w_count_q[TrackW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      aw_len_q   <= '0;
      w_len_q    <= '0;
      w_beat_q   <= '0;
    end else begin
      if (aw_handshake) begin
        aw_count_q <= aw_count_q + 1'b1;
        aw_len_q[aw_slot] <= m_axi_awlen_i;
      end
      if (w_handshake) begin
        w_beat_q <= m_axi_wlast_i ? '0 : w_beat_q + 1'b1;
      end
      if (w_last) begin
        w_count_q <= w_count_q + 1'b1;
        w_len_q[w_slot] <= w_beat_q;
      end
      if (b_handshake) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  // Which side of the next burst came first
  logic aw_ahead;
  logic w_ahead;
  logic response_due;

  assign aw_ahead = (aw_lead != '0) && !aw_lead[TrackW];
  assign w_ahead = aw_lead[TrackW];
  assign response_due = (aw_open != '0) && (w_open != '0) && !w_open[TrackW];

  // The counts never drift a whole window apart, in either order
  `HND_ASSERT(a_w_window, aw_lead != (TrackW + 1)'(TrackDepth))
  `HND_ASSERT(a_w_beats, w_handshake |-> m_axi_wlast_i || (w_beat_q < 8'(MaxBeats - 1)))
  `HND_ASSERT(a_wlast_after_aw, w_last && aw_ahead |-> w_beat_q == aw_len_q[w_slot])
  `HND_ASSERT(a_aw_after_wlast, aw_handshake && w_ahead |-> m_axi_awlen_i == w_len_q[aw_slot])
  `HND_ASSERT(a_wlast_with_aw,
              aw_handshake && w_last && aw_lead == '0 |-> m_axi_awlen_i == w_beat_q)

  // At most four bursts between AW and B, and a response only for a burst that is in
  `HND_ASSERT(a_outstanding, aw_open <= (TrackW + 1)'(AxiMaxOutstanding))
  `HND_ASSERT(a_env_b_expected, b_handshake |-> response_due)

  // BREADY is high whenever a burst has its address and data in and waits for its response
  `HND_ASSERT(a_bready_waiting, response_due |-> m_axi_bready_i)

`endif

endmodule
