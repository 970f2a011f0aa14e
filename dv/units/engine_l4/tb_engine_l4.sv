// The inverse engine testbench at MAX_LAYERS = 4, the reduced build's size.
module tb_engine_l4;

  tb_engine #(
      .MAX_LAYERS(4),
      .NAME      ("tb_engine_l4")
  ) u_tb ();

endmodule
