// Gate-level reset check: hnd_top netlist from unknown state through reset
module tb_gate_reset;
  import hnd_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

  logic                clk;
  logic                rst_n;
  logic                s_axis_tready;
  logic [ApbDataW-1:0] apb_prdata;
  logic                apb_pready;
  logic                apb_pslverr;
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
  int                  errors;

  // Idle inputs; state and clock start unknown
  hnd_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tuser_i ('0),
      .s_axis_tlast_i (1'b0),
      .slot_strobe_i  (1'b0),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pprot_i    ('0),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (1'b0),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .irq_o          (irq)
  );

  // Expected control outputs, in the order tready, pready, awvalid, wvalid, bready, irq
  task automatic check(input string phase, input logic [5:0] expected);
    logic [5:0] seen;
    seen = {s_axis_tready, apb_pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq};
    if (seen !== expected) begin
      $display("FAIL %s at %0t: tready pready awvalid wvalid bready irq = %b, expected %b", phase,
               $time, seen, expected);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    clk = 1'bx;
    rst_n = 1'bx;
    #3;

    // Reset asserted with the clock still unknown, then a running clock
    rst_n = 1'b0;
    #2;
    check("reset before clock", 6'b000000);
    clk = 1'b0;
    repeat (ResetCycles) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      check("in reset", 6'b000000);
    end

    // Release between edges; the block leaves reset on the second rising edge
    #2 rst_n = 1'b1;
    #3 clk = 1'b1;
    #5 clk = 1'b0;
    check("first edge after release", 6'b000000);
    #5 clk = 1'b1;
    #5 clk = 1'b0;
    check("first cycle after reset", 6'b000000);
    repeat (CheckCycles) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      check("idle after reset", 6'b110000);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks", errors);
    end
    $finish;
  end

endmodule
