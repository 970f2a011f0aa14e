// The inverse engine testbench on PRBs with a pivot cascade, without the
// budget pass and the coverage counts of the full case list.
module tb_engine_cascade;

  tb_engine #(
      .MAX_LAYERS(16),
      .NAME      ("tb_engine_cascade"),
      .FULL      (0)
  ) u_tb ();

endmodule
