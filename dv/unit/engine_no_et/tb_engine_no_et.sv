// Engine testbench on the fast-node build without early termination
module tb_engine_no_et;

  tb_engine #(
      .FastNodes(1'b1),
      .EarlyTerm(1'b0)
  ) u_tb ();

endmodule
