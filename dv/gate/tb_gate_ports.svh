// Port vectors of hnd_top, one line of a gate-level trace file each

`define TB_GATE_INPUTS \
  {rst_ni, s_axis_tvalid_i, s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i, slot_strobe_i, \
   apb_psel_i, apb_penable_i, apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i, apb_pprot_i, \
   m_axi_awready_i, m_axi_wready_i, m_axi_bvalid_i, m_axi_bid_i, m_axi_bresp_i}

`define TB_GATE_OUTPUTS \
  {s_axis_tready_o, apb_prdata_o, apb_pready_o, apb_pslverr_o, m_axi_awvalid_o, m_axi_awid_o, \
   m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o, m_axi_awcache_o, \
   m_axi_awprot_o, m_axi_wvalid_o, m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o, m_axi_bready_o, \
   irq_o}
