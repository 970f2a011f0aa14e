// Assertions on gsic_buf: single-port stores are never written and read in
// the same cycle, and Gram entries stay on or above the diagonal.
module gsic_buf_checker (
    input logic clk,
    input logic rst_n,
    input logic h_wr_valid,
    input logic h_wr_bank,
    input logic hb_rd_en,
    input logic hb_rd_bank,
    input logic gram_wr_en,
    input logic [3:0] gram_wr_row,
    input logic [3:0] gram_wr_col,
    input logic gram_rd_en,
    input logic [3:0] gram_rd_row,
    input logic [3:0] gram_rd_col,
    input logic zf_wr_en,
    input logic [3:0] zf_wr_slot,
    input logic zf_rd_en,
    input logic [3:0] zf_rd_slot,
    input logic coef_wr_en,
    input logic coef_wr_set,
    input logic coef_rd_en,
    input logic coef_rd_set,
    input logic stage_wr_en
);

  // The H banks are single-port: gsic_rd fills a bank only while
  // gsic_sched holds it free, and the array reads only landed banks
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(h_wr_valid && hb_rd_en && (h_wr_bank == hb_rd_bank)))
  else $error("gsic_buf: H bank %0d written and read in one cycle", h_wr_bank);

  // Coefficient sets are single-port too: gsic_order fills a set only
  // after gsic_sic has released it
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(coef_wr_en && coef_rd_en && (coef_wr_set == coef_rd_set)))
  else $error("gsic_buf: coefficient set %0d written and read in one cycle", coef_wr_set);

  // A z slot is written only after the sic has taken it, so never in the
  // cycle it is read
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(zf_wr_en && zf_rd_en && (zf_wr_slot == zf_rd_slot)))
  else $error("gsic_buf: z slot %0d written and read in one cycle", zf_wr_slot);

  assert property (@(posedge clk) disable iff (!rst_n) gram_wr_en |-> gram_wr_row <= gram_wr_col)
  else $error("gsic_buf: Gram write below the diagonal");
  assert property (@(posedge clk) disable iff (!rst_n) gram_rd_en |-> gram_rd_row <= gram_rd_col)
  else $error("gsic_buf: Gram read below the diagonal");

  // Enables are known once out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        h_wr_valid,
        hb_rd_en,
        gram_wr_en,
        gram_rd_en,
        zf_wr_en,
        zf_rd_en,
        coef_wr_en,
        coef_rd_en,
        stage_wr_en
      }
  ))
  else $error("gsic_buf: unknown enable");

endmodule

bind gsic_buf gsic_buf_checker u_gsic_buf_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .h_wr_valid (h_wr_valid),
    .h_wr_bank  (h_wr_bank),
    .hb_rd_en   (hb_rd_en),
    .hb_rd_bank (hb_rd_bank),
    .gram_wr_en (gram_wr_en),
    .gram_wr_row(gram_wr_row),
    .gram_wr_col(gram_wr_col),
    .gram_rd_en (gram_rd_en),
    .gram_rd_row(gram_rd_row),
    .gram_rd_col(gram_rd_col),
    .zf_wr_en   (zf_wr_en),
    .zf_wr_slot (zf_wr_slot),
    .zf_rd_en   (zf_rd_en),
    .zf_rd_slot (zf_rd_slot),
    .coef_wr_en (coef_wr_en),
    .coef_wr_set(coef_wr_set),
    .coef_rd_en (coef_rd_en),
    .coef_rd_set(coef_rd_set),
    .stage_wr_en(stage_wr_en)
);
