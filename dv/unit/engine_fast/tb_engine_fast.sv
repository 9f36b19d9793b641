// Engine testbench on the fast-node build
module tb_engine_fast;

  tb_engine #(
      .FastNodes(1'b1),
      .EarlyTerm(1'b1)
  ) u_tb ();

endmodule
