// Port protocol checks of hnd_top
module tb_top_checks
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic in_reset_i,
    input logic settling_i,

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
    input logic [         1:0] m_axi_bresp_i,

    input logic irq_i
);

  // Nothing accepted or offered in reset. A reset that is low from time 0 gives the flops behind
  // the synchronizer no falling edge, so we look from the second clock edge on.
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    armed_q <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk_i) disable iff (!armed_q)
    in_reset_i |-> !(s_axis_tready_i || apb_pready_i || m_axi_awvalid_i || m_axi_wvalid_i ||
                     m_axi_bready_i || irq_i))
  else
    $error(
        "port active in reset: tready %b pready %b awvalid %b wvalid %b bready %b irq %b",
        s_axis_tready_i,
        apb_pready_i,
        m_axi_awvalid_i,
        m_axi_wvalid_i,
        m_axi_bready_i,
        irq_i
    );

  // The first cycle after reset takes no beat and completes no APB access
  a_settle_quiet :
  assert property (@(posedge clk_i) disable iff (!armed_q || in_reset_i)
    settling_i |-> !(s_axis_tready_i || apb_pready_i))
  else $error("first cycle after reset: tready %b pready %b", s_axis_tready_i, apb_pready_i);

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (in_reset_i) !$isunknown(
      {s_axis_tready_i, apb_pready_i, m_axi_awvalid_i, m_axi_wvalid_i, m_axi_bready_i, irq_i}
  ))
  else $error("unknown control output");

  // AXI4-Stream, driven by the testbench
  a_axis_hold :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    s_axis_tvalid_i && !s_axis_tready_i |=> s_axis_tvalid_i)
  else $error("TVALID dropped before TREADY");
  a_axis_stable :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    s_axis_tvalid_i && !s_axis_tready_i |=> $stable(
      {s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i}
  ))
  else $error("stream beat changed before TREADY");

  // APB4
  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  else $error("APB setup not followed by access");
  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    apb_psel_i && !(apb_penable_i && apb_pready_i) |=>
      $stable(
      {apb_paddr_i, apb_pwrite_i, apb_pwdata_i, apb_pstrb_i}
  ))
  else $error("APB request changed inside a transfer");
  a_apb_no_wait :
  assert property (@(posedge clk_i) disable iff (in_reset_i || settling_i) apb_pready_i)
  else $error("PREADY low outside reset");
  a_apb_known :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    apb_psel_i && apb_penable_i && apb_pready_i |-> !$isunknown(
      {apb_prdata_i, apb_pslverr_i}
  ))
  else $error("unknown APB response");

  // AXI4 write address
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_awvalid_i && !m_axi_awready_i |=> m_axi_awvalid_i)
  else $error("AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_awvalid_i && !m_axi_awready_i |=>
      $stable(
      {
        m_axi_awid_i,
        m_axi_awaddr_i,
        m_axi_awlen_i,
        m_axi_awsize_i,
        m_axi_awburst_i,
        m_axi_awcache_i,
        m_axi_awprot_i
      }
  ))
  else $error("AW payload changed before AWREADY");
  a_aw_fixed :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_awvalid_i |-> m_axi_awid_i == '0 && m_axi_awsize_i == 3'd4 && m_axi_awburst_i == 2'b01 &&
      m_axi_awcache_i == 4'b0011 && m_axi_awprot_i == 3'b000 &&
      (m_axi_awlen_i == 8'd0 || m_axi_awlen_i == 8'd3) && !$isunknown(
      m_axi_awaddr_i
  ))
  else $error("AW attributes out of specification");
  a_aw_aligned :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_awvalid_i |-> (m_axi_awlen_i == 8'd3 ? m_axi_awaddr_i[5:0] == '0 : m_axi_awaddr_i[3:0] == '0))
  else $error("AW address not aligned to the record size");

  // AXI4 write data
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_wvalid_i && !m_axi_wready_i |=> m_axi_wvalid_i)
  else $error("WVALID dropped before WREADY");
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_wvalid_i && !m_axi_wready_i |=> $stable(
      {m_axi_wdata_i, m_axi_wstrb_i, m_axi_wlast_i}
  ))
  else $error("W payload changed before WREADY");
  a_w_strobes :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_wvalid_i |-> m_axi_wstrb_i == '1 && !$isunknown(
      {m_axi_wdata_i, m_axi_wlast_i}
  ))
  else $error("W strobes not all ones or data unknown");

  // AXI4 write response, driven by the testbench
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (in_reset_i)
    m_axi_bvalid_i && !m_axi_bready_i |=> m_axi_bvalid_i && $stable(
      m_axi_bresp_i
  ))
  else $error("B response changed before BREADY");

  // WLAST on the last beat of each burst, in AW order (data may run ahead of its address)
  logic [7:0] beat_q;
  int         ahead;
  logic [7:0] len_queue[$];

  always_ff @(posedge clk_i) begin
    if (in_reset_i) begin
      beat_q <= '0;
      ahead = 0;
      len_queue.delete();
    end else begin
      if (m_axi_awvalid_i && m_axi_awready_i) begin
        if (ahead > 0) begin
          ahead--;
        end else begin
          len_queue.push_back(m_axi_awlen_i);
        end
      end
      if (m_axi_wvalid_i && m_axi_wready_i) begin
        if (len_queue.size() != 0) begin
          if (m_axi_wlast_i != (beat_q == len_queue[0])) begin
            $error("WLAST on beat %0d of a burst of %0d beats", beat_q, len_queue[0] + 1);
          end
        end else if (m_axi_wlast_i && beat_q != 8'd0 && beat_q != 8'd3) begin
          $error("WLAST on beat %0d of a burst whose address has not come", beat_q);
        end
        beat_q <= m_axi_wlast_i ? 8'd0 : beat_q + 8'd1;
        if (m_axi_wlast_i) begin
          if (len_queue.size() != 0) begin
            void'(len_queue.pop_front());
          end else begin
            ahead++;
          end
        end
      end
    end
  end

endmodule
