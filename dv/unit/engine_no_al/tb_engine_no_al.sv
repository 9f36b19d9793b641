// Engine testbench on the fast-node build without the adaptive list
module tb_engine_no_al;

  tb_engine #(
      .FastNodes   (1'b1),
      .EarlyTerm   (1'b1),
      .AdaptiveList(1'b0)
  ) u_tb ();

endmodule
