// Gate-level register check: hnd_top netlist of the reduced build over APB
module tb_gate_apb;
  import hnd_pkg::*;

  localparam logic [31:0] IdValue = 32'h484E_0100;
  // One engine, fast nodes, early termination, log2(N_MAX) = 7
  localparam logic [31:0] BuildValue = 32'h0000_0731;
  localparam logic [31:0] CtrlReset = 32'h0000_0002;
  localparam int AccessLimit = 4;

  localparam logic [ApbAddrW-1:0] RegId = 'h000;
  localparam logic [ApbAddrW-1:0] RegBuild = 'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 'h008;
  localparam logic [ApbAddrW-1:0] RegTableCount = 'h010;
  localparam logic [ApbAddrW-1:0] RegStatus = 'h01C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 'h020;
  localparam logic [ApbAddrW-1:0] RegSlotCount = 'h028;
  localparam logic [ApbAddrW-1:0] RegDescBaseLo = 'h030;
  localparam logic [ApbAddrW-1:0] RegDescBaseHi = 'h034;
  localparam logic [ApbAddrW-1:0] RegStatSizeLog = 'h058;
  localparam logic [ApbAddrW-1:0] RegEntry1 = 'h104;
  localparam logic [ApbAddrW-1:0] RegCar0Rnti5 = 'h214;
  localparam logic [ApbAddrW-1:0] RegCar0Sizes = 'h224;

  logic                clk;
  logic                rst_n;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic                s_axis_tready;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;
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
  int                  accesses;

  hnd_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tuser_i ('0),
      .s_axis_tlast_i (1'b0),
      .slot_strobe_i  (1'b0),
      .apb_psel_i     (psel),
      .apb_penable_i  (penable),
      .apb_pwrite_i   (pwrite),
      .apb_paddr_i    (paddr),
      .apb_pwdata_i   (pwdata),
      .apb_pstrb_i    (4'hF),
      .apb_pprot_i    (3'b000),
      .apb_prdata_o   (prdata),
      .apb_pready_o   (pready),
      .apb_pslverr_o  (pslverr),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Idle control outputs while no slot runs
  always @(negedge clk) begin
    if (rst_n === 1'b1 && accesses > 0 &&
        {m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq} !== 4'b0000) begin
      $display("FAIL at %0t: awvalid wvalid bready irq = %b", $time, {m_axi_awvalid, m_axi_wvalid,
                                                                      m_axi_bready, irq});
      errors++;
    end
  end

  // One APB4 transfer, driven after the rising edge. The block has no wait states
  // after reset, so PREADY must be 1 in the first access cycle.
  task automatic apb_transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                              input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata);
    int waits;
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(posedge clk);
    #1 penable = 1'b1;
    waits = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waits < AccessLimit) begin
      if (pready !== 1'b0) begin
        $display("FAIL at %0t: PREADY %b at %h", $time, pready, addr);
        errors++;
      end
      waits++;
      @(negedge clk);
    end
    if (waits != 0) begin
      $display("FAIL at %0t: %0d wait states at %h", $time, waits, addr);
      errors++;
    end
    if (pslverr !== 1'b0) begin
      $display("FAIL at %0t: PSLVERR %b at %h", $time, pslverr, addr);
      errors++;
    end
    rdata = prdata;
    @(posedge clk);
    #1 psel = 1'b0;
    penable = 1'b0;
    accesses++;
  endtask

  task automatic read_check(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected);
    logic [ApbDataW-1:0] rdata;
    apb_transfer(1'b0, addr, '0, rdata);
    if (rdata !== expected) begin
      $display("FAIL read %h = %h, expected %h", addr, rdata, expected);
      errors++;
    end
  endtask

  task automatic write_back(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] value);
    logic [ApbDataW-1:0] rdata;
    apb_transfer(1'b1, addr, value, rdata);
    read_check(addr, value);
  endtask

  initial begin
    errors = 0;
    accesses = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;

    // Reset, then past the first cycle after it
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Reset values
    read_check(RegId, IdValue);
    read_check(RegBuild, BuildValue);
    read_check(RegCtrl, CtrlReset);
    read_check(RegTableCount, '0);
    read_check(RegStatus, '0);
    read_check(RegIrqEnable, '0);
    read_check(RegSlotCount, '0);
    read_check(RegDescBaseLo, '0);

    // Configuration written and read back
    write_back(RegDescBaseLo, 32'h0004_0000);
    write_back(RegDescBaseHi, 32'h0000_0001);
    write_back(RegStatSizeLog, 32'h0000_0009);
    write_back(RegCar0Rnti5, 32'h0000_4047);
    write_back(RegCar0Sizes, 32'h6418_3C28);
    write_back(RegEntry1, 32'h0104_0001);
    write_back(RegTableCount, 32'h0000_0002);
    write_back(RegIrqEnable, 32'h0000_003F);
    write_back(RegCtrl, 32'h0000_0003);
    read_check(RegId, IdValue);
    repeat (8) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks", errors);
    end
    $finish;
  end

endmodule
