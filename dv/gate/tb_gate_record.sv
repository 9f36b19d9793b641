// Writes the ports of hnd_top at every falling clock edge, bound into the RTL top
module tb_gate_record
  import hnd_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  s_axis_tvalid_i,
    input logic [   StreamW-1:0] s_axis_tdata_i,
    input logic [      CceW-1:0] s_axis_tuser_i,
    input logic                  s_axis_tlast_i,
    input logic                  slot_strobe_i,
    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [  ApbAddrW-1:0] apb_paddr_i,
    input logic [  ApbDataW-1:0] apb_pwdata_i,
    input logic [ApbDataW/8-1:0] apb_pstrb_i,
    input logic [           2:0] apb_pprot_i,
    input logic                  m_axi_awready_i,
    input logic                  m_axi_wready_i,
    input logic                  m_axi_bvalid_i,
    input logic [    AxiIdW-1:0] m_axi_bid_i,
    input logic [           1:0] m_axi_bresp_i,
    input logic                  s_axis_tready_o,
    input logic [  ApbDataW-1:0] apb_prdata_o,
    input logic                  apb_pready_o,
    input logic                  apb_pslverr_o,
    input logic                  m_axi_awvalid_o,
    input logic [    AxiIdW-1:0] m_axi_awid_o,
    input logic [  AxiAddrW-1:0] m_axi_awaddr_o,
    input logic [           7:0] m_axi_awlen_o,
    input logic [           2:0] m_axi_awsize_o,
    input logic [           1:0] m_axi_awburst_o,
    input logic [           3:0] m_axi_awcache_o,
    input logic [           2:0] m_axi_awprot_o,
    input logic                  m_axi_wvalid_o,
    input logic [  AxiDataW-1:0] m_axi_wdata_o,
    input logic [  AxiStrbW-1:0] m_axi_wstrb_o,
    input logic                  m_axi_wlast_o,
    input logic                  m_axi_bready_o,
    input logic                  irq_o
);

  `include "tb_gate_ports.svh"

  int in_fd = 0;
  int out_fd = 0;

  // The netlist replay compares its outputs with the output trace of the RTL run
  initial begin
    string path;
    if ($value$plusargs("trace_in=%s", path)) begin
      in_fd = $fopen(path, "w");
      if (in_fd == 0) $fatal(1, "cannot write %s", path);
    end
    if ($value$plusargs("trace_out=%s", path)) begin
      out_fd = $fopen(path, "w");
      if (out_fd == 0) $fatal(1, "cannot write %s", path);
    end
  end

  // The bench drives every input at a rising edge or at most two time units after it, so the
  // falling edge sees the value that the next rising edge samples
  always @(negedge clk_i) begin
    if (in_fd != 0) $fwrite(in_fd, "%h\n", `TB_GATE_INPUTS);
    if (out_fd != 0) $fwrite(out_fd, "%h\n", `TB_GATE_OUTPUTS);
  end

  final begin
    if (in_fd != 0) $fclose(in_fd);
    if (out_fd != 0) $fclose(out_fd);
  end

endmodule

bind hnd_top tb_gate_record u_gate_record (.*);
