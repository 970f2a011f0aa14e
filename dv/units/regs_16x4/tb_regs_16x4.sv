// tb_regs at the reduced build of 16 antennas and 4 layers.
module tb_regs_16x4;

  tb_regs #(
      .NUM_ANT   (16),
      .MAX_LAYERS(4),
      .NAME      ("tb_regs_16x4")
  ) u_tb ();

endmodule
