// The gsic_sic unit test at MAX_LAYERS = 4, the reduced build's size.
module tb_sic_l4;

  tb_sic #(
      .MAX_LAYERS(4),
      .NAME      ("tb_sic_l4")
  ) u_tb ();

endmodule
