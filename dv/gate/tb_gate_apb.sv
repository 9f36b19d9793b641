// Gate-level register check: hnd_top netlist of the reduced build over APB
module tb_gate_apb;
  `include "tb_gate_dut.svh"

  // Release ID from the register header, passed in by the make target
  localparam logic [31:0] IdValue = `HND_GATE_ID;
  // One engine, fast nodes, early termination, adaptive list, log2(N_MAX) = 7
  localparam logic [31:0] BuildValue = 32'h0000_0771;
  // ET_ENABLE and SCREEN_ENABLE
  localparam logic [31:0] CtrlReset = 32'h0000_000A;
  // CFG_IDLE
  localparam logic [31:0] StatusReset = 32'h0000_0010;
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
  localparam logic [ApbAddrW-1:0] RegStatBaseLo = 'h050;
  localparam logic [ApbAddrW-1:0] RegStatSizeLog = 'h058;
  localparam logic [ApbAddrW-1:0] RegEntry1 = 'h104;
  localparam logic [ApbAddrW-1:0] RegCar0Rnti5 = 'h214;
  localparam logic [ApbAddrW-1:0] RegCar0Sizes = 'h224;

  int accesses = 0;

  // Idle control outputs while no slot runs
  always @(negedge clk) begin
    if (accesses > 0 && control !== ControlIdle) begin
      $display("FAIL at %0t: tready pready awvalid wvalid bready irq = %b", $time, control);
      errors++;
    end
  end

  // One APB4 transfer, driven after the rising edge. The block has no wait states
  // after reset, so PREADY must be 1 in the first access cycle.
  task automatic apb_transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                              input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata);
    int waits;
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(posedge clk);
    #1 apb_penable = 1'b1;
    waits = 0;
    @(negedge clk);
    while (apb_pready !== 1'b1 && waits < AccessLimit) begin
      if (apb_pready !== 1'b0) begin
        $display("FAIL at %0t: PREADY %b at %h", $time, apb_pready, addr);
        errors++;
      end
      waits++;
      @(negedge clk);
    end
    if (waits != 0) begin
      $display("FAIL at %0t: %0d wait states at %h", $time, waits, addr);
      errors++;
    end
    if (apb_pslverr !== 1'b0) begin
      $display("FAIL at %0t: PSLVERR %b at %h", $time, apb_pslverr, addr);
      errors++;
    end
    rdata = apb_prdata;
    @(posedge clk);
    #1 apb_psel = 1'b0;
    apb_penable = 1'b0;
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
    repeat (4) @(posedge clk);
    release_reset();
    repeat (3) @(posedge clk);

    // Reset values
    read_check(RegId, IdValue);
    read_check(RegBuild, BuildValue);
    read_check(RegCtrl, CtrlReset);
    read_check(RegTableCount, '0);
    read_check(RegStatus, StatusReset);
    read_check(RegIrqEnable, '0);
    read_check(RegSlotCount, '0);
    read_check(RegDescBaseLo, '0);
    read_check(RegStatBaseLo, '0);

    // Every read data bit at 1 and at 0, next to a bit of the other value
    write_back(RegStatBaseLo, '1);
    write_back(RegStatBaseLo, 32'hA5A5_5A5A);
    write_back(RegStatBaseLo, 32'h5A5A_A5A5);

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

    finish_test();
  end

endmodule
