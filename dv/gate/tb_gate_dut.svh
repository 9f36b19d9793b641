// Netlist instance, clock and reset shared by the gate-level benches
// verilog_syntax: parse-as-module-body

import tb_gate_pkg::*;

localparam int ResetStart = 3;
localparam int ClockStart = 10;
localparam int HalfPeriod = 5;
localparam int ReleaseDelay = 2;

// Control outputs in the order tready, pready, awvalid, wvalid, bready, irq
localparam logic [5:0] ControlReset = 6'b000000;
localparam logic [5:0] ControlIdle = 6'b110000;

logic                clk;
logic                rst_n;
logic                apb_psel;
logic                apb_penable;
logic                apb_pwrite;
logic [ApbAddrW-1:0] apb_paddr;
logic [ApbDataW-1:0] apb_pwdata;
logic [ApbDataW-1:0] apb_prdata;
logic                apb_pready;
logic                apb_pslverr;
logic                s_axis_tready;
logic                m_axi_awvalid;
logic [  AxiIdW-1:0] m_axi_awid;
logic [AxiAddrW-1:0] m_axi_awaddr;
logic [         7:0] m_axi_awlen;
logic [         2:0] m_axi_awsize;
logic [         1:0] m_axi_awburst;
logic [         3:0] m_axi_awcache;
logic [         2:0] m_axi_awprot;
logic                m_axi_wvalid;
logic [AxiDataW-1:0] m_axi_wdata;
logic [AxiStrbW-1:0] m_axi_wstrb;
logic                m_axi_wlast;
logic                m_axi_bready;
logic                irq;
logic [         5:0] control;
int                  errors = 0;

// No stream input, memory always ready
hnd_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axis_tvalid_i(1'b0),
    .s_axis_tready_o(s_axis_tready),
    .s_axis_tdata_i ('0),
    .s_axis_tuser_i ('0),
    .s_axis_tlast_i (1'b0),
    .slot_strobe_i  (1'b0),
    .apb_psel_i     (apb_psel),
    .apb_penable_i  (apb_penable),
    .apb_pwrite_i   (apb_pwrite),
    .apb_paddr_i    (apb_paddr),
    .apb_pwdata_i   (apb_pwdata),
    .apb_pstrb_i    (4'hF),
    .apb_pprot_i    (3'b000),
    .apb_prdata_o   (apb_prdata),
    .apb_pready_o   (apb_pready),
    .apb_pslverr_o  (apb_pslverr),
    .m_axi_awvalid_o(m_axi_awvalid),
    .m_axi_awready_i(1'b1),
    .m_axi_awid_o   (m_axi_awid),
    .m_axi_awaddr_o (m_axi_awaddr),
    .m_axi_awlen_o  (m_axi_awlen),
    .m_axi_awsize_o (m_axi_awsize),
    .m_axi_awburst_o(m_axi_awburst),
    .m_axi_awcache_o(m_axi_awcache),
    .m_axi_awprot_o (m_axi_awprot),
    .m_axi_wvalid_o (m_axi_wvalid),
    .m_axi_wready_i (1'b1),
    .m_axi_wdata_o  (m_axi_wdata),
    .m_axi_wstrb_o  (m_axi_wstrb),
    .m_axi_wlast_o  (m_axi_wlast),
    .m_axi_bvalid_i (1'b0),
    .m_axi_bready_o (m_axi_bready),
    .m_axi_bid_i    ('0),
    .m_axi_bresp_i  ('0),
    .irq_o          (irq)
);

assign control = {s_axis_tready, apb_pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq};

// Clock unknown until ClockStart, so reset is asserted before the first edge
initial begin
  clk = 1'bx;
  #ClockStart clk = 1'b0;
  forever #HalfPeriod clk = ~clk;
end

initial begin
  rst_n = 1'bx;
  #ResetStart rst_n = 1'b0;
end

// APB idle
initial begin
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
  apb_paddr = '0;
  apb_pwdata = '0;
end

// Reset released between edges, after a falling edge
task automatic release_reset();
  @(negedge clk);
  #ReleaseDelay rst_n = 1'b1;
endtask

task automatic finish_test();
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d checks", errors);
  end
  $finish;
endtask
