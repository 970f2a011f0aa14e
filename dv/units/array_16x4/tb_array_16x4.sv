// The gsic_array unit test at 16 antennas and 4 layers, the reduced build's size.
module tb_array_16x4;

  tb_array #(
      .NUM_ANT   (16),
      .MAX_LAYERS(4),
      .NAME      ("tb_array_16x4")
  ) u_tb ();

endmodule
