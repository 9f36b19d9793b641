// Result writer testbench: the default build and the one-engine build without early termination
module tb_result;

  localparam longint CycleLimit = 400000;

  logic   clk;
  logic   done_two;
  logic   done_one;
  longint cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_result_env #(
      .NumEngines(2),
      .EarlyTerm (1'b1),
      .EnvId     (0)
  ) u_env_two (
      .clk_i (clk),
      .done_o(done_two)
  );

  tb_result_env #(
      .NumEngines(1),
      .EarlyTerm (1'b0),
      .EnvId     (1)
  ) u_env_one (
      .clk_i (clk),
      .done_o(done_one)
  );

  // Watchdog and end of run
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > CycleLimit) begin
        $fatal(1, "watchdog: no end after %0d cycles", CycleLimit);
      end
      if (done_two === 1'b1 && done_one === 1'b1) begin
        $display("%0d cycles", cycles);
        $display("TEST PASSED");
        $finish;
      end
    end
  end

endmodule
