// Bound assertions for gsic_llr.
module gsic_llr_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        est_valid,
    input logic        est_ready,
    input logic [11:0] est_re,
    input logic [11:0] est_im,
    input logic [ 1:0] est_qam,
    input logic [15:0] est_sinr,
    input logic        est_zero,
    input logic        est_last,
    input logic        llr_valid,
    input logic        llr_ready,
    input logic [63:0] llr_data,
    input logic [ 3:0] llr_bytes,
    input logic        llr_re_done,
    input logic [ 7:1] valid_reg,
    input logic [ 3:0] occ_reg,
    input logic [ 3:0] out_count,
    input logic        out_in_ready,
    input logic        out_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Reset and flush quiet every handshake
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !est_ready && !llr_valid && !llr_re_done);
  a_flush_quiet :
  assert property (disable iff (1'b0) rst_n && flush |-> !est_ready && !llr_valid && !llr_re_done);

  // Both handshakes hold until taken
  a_est_hold :
  assert property (est_valid && !est_ready |=> est_valid && $stable(
      est_re
  ) && $stable(
      est_im
  ) && $stable(
      est_qam
  ) && $stable(
      est_sinr
  ) && $stable(
      est_zero
  ) && $stable(
      est_last
  ));
  a_llr_hold :
  assert property (llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_data
  ) && $stable(
      llr_bytes
  ));

  // Qm bytes per transfer, nothing past them
  a_llr_bytes :
  assert property (llr_valid |-> (llr_bytes == 4'd2 || llr_bytes == 4'd4 || llr_bytes == 4'd6 ||
                                  llr_bytes == 4'd8) && (llr_data >> (8 * llr_bytes)) == 64'd0);

  // No byte is -128
  logic [7:0] no_min;
  always_comb begin
    for (int b = 0; b < 8; b++) no_min[b] = (llr_data[8*b+:8] != 8'h80);
  end
  a_llr_symmetric :
  assert property (llr_valid |-> &no_min);

  // The output queue holds everything the credits let in
  a_credit :
  assert property (occ_reg == $countones(valid_reg) + out_count);
  a_queue_room :
  assert property (valid_reg[7] |-> out_in_ready);

  // One RE done per last transfer, a cycle later
  a_re_done :
  assert property (llr_re_done |-> $past(llr_valid && llr_ready && out_last));
  a_re_done_due :
  assert property (llr_valid && llr_ready && out_last |=> llr_re_done);

endmodule

bind gsic_llr gsic_llr_checker u_llr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .est_valid   (est_valid),
    .est_ready   (est_ready),
    .est_re      (est_re),
    .est_im      (est_im),
    .est_qam     (est_qam),
    .est_sinr    (est_sinr),
    .est_zero    (est_zero),
    .est_last    (est_last),
    .llr_valid   (llr_valid),
    .llr_ready   (llr_ready),
    .llr_data    (llr_data),
    .llr_bytes   (llr_bytes),
    .llr_re_done (llr_re_done),
    .valid_reg   (valid_reg),
    .occ_reg     (occ_reg),
    .out_count   (out_count),
    .out_in_ready(out_in_ready),
    .out_last    (out_data[OUT_W-1])
);
