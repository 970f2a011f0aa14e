// Working matrix of the inverse engine, readable and writable by row or by
// column in one cycle. Entry (r, c) sits in bank (r + c) mod LANES at
// address r, so a row and a column both touch every bank exactly once. Reads
// return the words in logical order one cycle after rd_en, and writes take
// them in logical order with one enable per word.
module gsic_ldl_mem #(
    parameter LANES  = 16,
    parameter WORD_W = 36
) (
    clk,
    rd_en,
    rd_col,
    rd_idx,
    rd_data,
    wr_en,
    wr_col,
    wr_idx,
    wr_mask,
    wr_data
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rd_en;
  input wire rd_col;
  input wire [LAYER_IDX_W-1:0] rd_idx;
  output reg [LANES*WORD_W-1:0] rd_data;
  input wire wr_en;
  input wire wr_col;
  input wire [LAYER_IDX_W-1:0] wr_idx;
  input wire [LANES-1:0] wr_mask;
  input wire [LANES*WORD_W-1:0] wr_data;

  localparam ADDR_W = (LANES > 1) ? $clog2(LANES) : 1;

  // (value) mod LANES for value in [-(LANES-1), 2 LANES - 2]
  function [ADDR_W-1:0] wrap;
    input integer value;
    integer wrapped;
    begin
      wrapped = value;
      if (wrapped < 0) begin
        wrapped = wrapped + LANES;
      end else if (wrapped >= LANES) begin
        wrapped = wrapped - LANES;
      end
      wrap = wrapped[ADDR_W-1:0];
    end
  endfunction

  reg  [ LAYER_IDX_W-1:0] rd_idx_reg;
  wire [LANES*WORD_W-1:0] bank_data;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_idx_reg <= rd_idx;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      wire [ADDR_W-1:0] rd_addr = rd_col ? wrap(bank - {28'd0, rd_idx}) : rd_idx[ADDR_W-1:0];
      wire [ADDR_W-1:0] wr_pos = wrap(bank - {28'd0, wr_idx});
      wire [ADDR_W-1:0] wr_addr = wr_col ? wr_pos : wr_idx[ADDR_W-1:0];

      gsic_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (LANES),
          .ADDR_W(ADDR_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en && wr_mask[wr_pos]),
          .wr_addr(wr_addr),
          .wr_data(wr_data[wr_pos*WORD_W+:WORD_W]),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(bank_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Logical word p of the access comes from bank (p + idx) mod LANES
  integer position;

  always @* begin
    for (position = 0; position < LANES; position = position + 1) begin
      rd_data[position*WORD_W+:WORD_W] =
          bank_data[wrap(position+{28'd0, rd_idx_reg})*WORD_W+:WORD_W];
    end
  end

endmodule
