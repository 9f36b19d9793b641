// Gate-level reset check: hnd_top netlist from unknown state through reset
module tb_gate_reset;
  `include "tb_gate_dut.svh"

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

  task automatic check(input string phase, input logic [5:0] expected);
    if (control !== expected) begin
      $display("FAIL %s at %0t: tready pready awvalid wvalid bready irq = %b, expected %b", phase,
               $time, control, expected);
      errors++;
    end
  endtask

  initial begin
    // Reset asserted with the clock still unknown, then a running clock
    #(ResetStart + 2);
    check("reset before clock", ControlReset);
    repeat (ResetCycles) begin
      @(negedge clk);
      check("in reset", ControlReset);
    end

    // The block leaves reset on the second rising edge after release
    release_reset();
    @(negedge clk);
    check("first edge after release", ControlReset);
    @(negedge clk);
    check("first cycle after reset", ControlReset);
    repeat (CheckCycles) begin
      @(negedge clk);
      check("idle after reset", ControlIdle);
    end

    finish_test();
  end

endmodule
