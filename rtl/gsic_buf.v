// Working storage of two PRBs: H banks, Gram store, z fill group and the
// coefficient sets with their per-stage scalars. Every store has exactly one
// writer and one reader, and gsic_sched's handoff flags keep a single-port
// store from being written and read in the same cycle. RAM reads take one
// cycle, and the stage scalars are read straight from flops, the LSINR of a
// whole set also through a third port for gsic_soft.
module gsic_buf #(
    parameter NUM_ANT    = 64,
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    h_wr_valid,
    h_wr_bank,
    h_wr_col,
    h_wr_seg,
    h_wr_data,
    hb_rd_en,
    hb_rd_bank,
    hb_rd_col,
    hb_rd_data,
    gram_wr_en,
    gram_wr_row,
    gram_wr_col,
    gram_wr_data,
    gram_rd_en,
    gram_rd_row,
    gram_rd_col,
    gram_rd_data,
    zf_wr_en,
    zf_wr_slot,
    zf_wr_pos,
    zf_wr_data,
    zf_rd_en,
    zf_rd_slot,
    zf_rd_data,
    coef_wr_en,
    coef_wr_set,
    coef_wr_row,
    coef_wr_data,
    stage_wr_en,
    stage_wr_set,
    stage_wr_stage,
    stage_wr_layer,
    stage_wr_qam,
    stage_wr_sinr,
    stage_wr_shift,
    stage_wr_zero,
    stage_wr_isnr,
    coef_rd_en,
    coef_rd_set,
    coef_rd_row,
    coef_rd_data,
    stage_rd_set,
    stage_rd_layer,
    stage_rd_qam,
    stage_rd_sinr,
    stage_rd_shift,
    stage_rd_zero,
    stage_rd_isnr,
    perm_rd_set,
    perm_rd_layer,
    soft_rd_set,
    soft_rd_sinr
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam H_SEG_W = AXI_DATA_W;
  localparam COEF_ROW_W = MAX_LAYERS * 2 * COEF_W;
  localparam Z_VEC_W = MAX_LAYERS * ZF_W;

  // One H segment is one bus beat of 32 antennas, or the whole column below
  localparam SEG_LANES = (NUM_ANT < 32) ? NUM_ANT : 32;
  localparam SEG_W = SEG_LANES * CPX_SAMPLE_W;
  localparam NUM_SEG = NUM_ANT / SEG_LANES;
  localparam NUM_BANKS = 2;

  localparam GRAM_DEPTH = MAX_LAYERS * (MAX_LAYERS + 1) / 2;
  localparam GRAM_ADDR_W = $clog2(GRAM_DEPTH);
  localparam GRAM_FULL_ADDR_W = 8;

  // Row and stage addresses inside one PRB
  localparam LAYER_SEL_W = $clog2(MAX_LAYERS);

  input wire clk;
  input wire rst_n;

  input wire h_wr_valid;
  input wire h_wr_bank;
  input wire [LAYER_IDX_W-1:0] h_wr_col;
  input wire h_wr_seg;
  input wire [H_SEG_W-1:0] h_wr_data;

  input wire hb_rd_en;
  input wire hb_rd_bank;
  input wire [LAYER_IDX_W-1:0] hb_rd_col;
  output wire [LANE_DATA_W-1:0] hb_rd_data;

  input wire gram_wr_en;
  input wire [LAYER_IDX_W-1:0] gram_wr_row;
  input wire [LAYER_IDX_W-1:0] gram_wr_col;
  input wire [2*GRAM_W-1:0] gram_wr_data;
  input wire gram_rd_en;
  input wire [LAYER_IDX_W-1:0] gram_rd_row;
  input wire [LAYER_IDX_W-1:0] gram_rd_col;
  output wire [2*GRAM_W-1:0] gram_rd_data;

  input wire zf_wr_en;
  input wire [SLOT_W-1:0] zf_wr_slot;
  input wire [LAYER_IDX_W-1:0] zf_wr_pos;
  input wire [ZF_W-1:0] zf_wr_data;
  input wire zf_rd_en;
  input wire [SLOT_W-1:0] zf_rd_slot;
  output wire [Z_VEC_W-1:0] zf_rd_data;

  input wire coef_wr_en;
  input wire coef_wr_set;
  input wire [LAYER_IDX_W-1:0] coef_wr_row;
  input wire [COEF_ROW_W-1:0] coef_wr_data;

  input wire stage_wr_en;
  input wire stage_wr_set;
  input wire [LAYER_IDX_W-1:0] stage_wr_stage;
  input wire [LAYER_IDX_W-1:0] stage_wr_layer;
  input wire [QAM_W-1:0] stage_wr_qam;
  input wire [SINR_W-1:0] stage_wr_sinr;
  input wire [EST_SHIFT_W-1:0] stage_wr_shift;
  input wire stage_wr_zero;
  input wire [ISNR_W-1:0] stage_wr_isnr;

  input wire coef_rd_en;
  input wire coef_rd_set;
  input wire [LAYER_IDX_W-1:0] coef_rd_row;
  output wire [COEF_ROW_W-1:0] coef_rd_data;

  input wire stage_rd_set;
  output wire [MAX_LAYERS*LAYER_IDX_W-1:0] stage_rd_layer;
  output wire [MAX_LAYERS*QAM_W-1:0] stage_rd_qam;
  output wire [MAX_LAYERS*SINR_W-1:0] stage_rd_sinr;
  output wire [MAX_LAYERS*EST_SHIFT_W-1:0] stage_rd_shift;
  output wire [MAX_LAYERS-1:0] stage_rd_zero;
  output wire [MAX_LAYERS*ISNR_W-1:0] stage_rd_isnr;

  input wire perm_rd_set;
  output wire [MAX_LAYERS*LAYER_IDX_W-1:0] perm_rd_layer;

  input wire soft_rd_set;
  output wire [MAX_LAYERS*SINR_W-1:0] soft_rd_sinr;

  // rst_n is unused: the buffer holds data only, and the flags that say
  // what is valid live in gsic_sched.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rst_n = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // Index bits above the layer count and bus bits above a 16-antenna column
  // stay unused in reduced builds
  generate
    if (LAYER_SEL_W < LAYER_IDX_W) begin : g_unused_index
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_index = |{
        h_wr_col[LAYER_IDX_W-1:LAYER_SEL_W],
        hb_rd_col[LAYER_IDX_W-1:LAYER_SEL_W],
        coef_wr_row[LAYER_IDX_W-1:LAYER_SEL_W],
        coef_rd_row[LAYER_IDX_W-1:LAYER_SEL_W],
        stage_wr_stage[LAYER_IDX_W-1:LAYER_SEL_W]
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
    if (SEG_W < H_SEG_W) begin : g_unused_seg
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_seg = |h_wr_data[H_SEG_W-1:SEG_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Entry (row, col) of the upper triangle, packed column by column. The
  // sum is formed at the full-size width, whose top bits stay zero below 16
  // layers.
  function [GRAM_ADDR_W-1:0] gram_addr;
    input [LAYER_IDX_W-1:0] row;
    input [LAYER_IDX_W-1:0] col;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [GRAM_FULL_ADDR_W-1:0] entry;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (col)
        4'd0: entry = 8'd0;
        4'd1: entry = 8'd1;
        4'd2: entry = 8'd3;
        4'd3: entry = 8'd6;
        4'd4: entry = 8'd10;
        4'd5: entry = 8'd15;
        4'd6: entry = 8'd21;
        4'd7: entry = 8'd28;
        4'd8: entry = 8'd36;
        4'd9: entry = 8'd45;
        4'd10: entry = 8'd55;
        4'd11: entry = 8'd66;
        4'd12: entry = 8'd78;
        4'd13: entry = 8'd91;
        4'd14: entry = 8'd105;
        default: entry = 8'd120;
      endcase
      entry = entry + {{(GRAM_FULL_ADDR_W - LAYER_IDX_W) {1'b0}}, row};
      gram_addr = entry[GRAM_ADDR_W-1:0];
    end
  endfunction

  // H banks
  wire [LANE_DATA_W-1:0] bank_rd_data   [0:NUM_BANKS-1];
  reg                    hb_rd_bank_reg;

  genvar bank;
  genvar seg;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin : g_seg
        wire seg_wr = h_wr_valid && (h_wr_bank == bank) && (h_wr_seg == seg);
        wire seg_rd = hb_rd_en && (hb_rd_bank == bank);

        gsic_ram_sp #(
            .WIDTH (SEG_W),
            .DEPTH (MAX_LAYERS),
            .ADDR_W(LAYER_SEL_W)
        ) u_ram (
            .clk    (clk),
            .en     (seg_wr || seg_rd),
            .wr     (seg_wr),
            .addr   (seg_wr ? h_wr_col[LAYER_SEL_W-1:0] : hb_rd_col[LAYER_SEL_W-1:0]),
            .wr_data(h_wr_data[SEG_W-1:0]),
            .rd_data(bank_rd_data[bank][seg*SEG_W+:SEG_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (hb_rd_en) begin
      hb_rd_bank_reg <= hb_rd_bank;
    end
  end

  assign hb_rd_data = bank_rd_data[hb_rd_bank_reg];

  // Gram store
  gsic_ram_1r1w #(
      .WIDTH (2 * GRAM_W),
      .DEPTH (GRAM_DEPTH),
      .ADDR_W(GRAM_ADDR_W)
  ) u_gram (
      .clk    (clk),
      .wr_en  (gram_wr_en),
      .wr_addr(gram_addr(gram_wr_row, gram_wr_col)),
      .wr_data(gram_wr_data),
      .rd_en  (gram_rd_en),
      .rd_addr(gram_addr(gram_rd_row, gram_rd_col)),
      .rd_data(gram_rd_data)
  );

  // z fill group, one bank per position so that a slot reads in one cycle
  genvar pos;
  generate
    for (pos = 0; pos < MAX_LAYERS; pos = pos + 1) begin : g_zpos
      gsic_ram_1r1w #(
          .WIDTH (ZF_W),
          .DEPTH (GROUP_RES),
          .ADDR_W(SLOT_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (zf_wr_en && (zf_wr_pos == pos)),
          .wr_addr(zf_wr_slot),
          .wr_data(zf_wr_data),
          .rd_en  (zf_rd_en),
          .rd_addr(zf_rd_slot),
          .rd_data(zf_rd_data[pos*ZF_W+:ZF_W])
      );
    end
  endgenerate

  // Coefficient sets
  wire [COEF_ROW_W-1:0] set_rd_data     [0:1];
  reg                   coef_rd_set_reg;

  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire set_wr = coef_wr_en && (coef_wr_set == set);
      wire set_rd = coef_rd_en && (coef_rd_set == set);

      gsic_ram_sp #(
          .WIDTH (COEF_ROW_W),
          .DEPTH (MAX_LAYERS),
          .ADDR_W(LAYER_SEL_W)
      ) u_ram (
          .clk    (clk),
          .en     (set_wr || set_rd),
          .wr     (set_wr),
          .addr   (set_wr ? coef_wr_row[LAYER_SEL_W-1:0] : coef_rd_row[LAYER_SEL_W-1:0]),
          .wr_data(coef_wr_data),
          .rd_data(set_rd_data[set])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (coef_rd_en) begin
      coef_rd_set_reg <= coef_rd_set;
    end
  end

  assign coef_rd_data = set_rd_data[coef_rd_set_reg];

  // Per-stage scalars in flops, set in the top address bit
  reg [LAYER_IDX_W-1:0] stage_layer_reg[0:2*MAX_LAYERS-1];
  reg [QAM_W-1:0] stage_qam_reg[0:2*MAX_LAYERS-1];
  reg [SINR_W-1:0] stage_sinr_reg[0:2*MAX_LAYERS-1];
  reg [EST_SHIFT_W-1:0] stage_shift_reg[0:2*MAX_LAYERS-1];
  reg stage_zero_reg[0:2*MAX_LAYERS-1];
  reg [ISNR_W-1:0] stage_isnr_reg[0:2*MAX_LAYERS-1];

  wire [LAYER_SEL_W:0] stage_wr_addr = {stage_wr_set, stage_wr_stage[LAYER_SEL_W-1:0]};

  always @(posedge clk) begin
    if (stage_wr_en) begin
      stage_layer_reg[stage_wr_addr] <= stage_wr_layer;
      stage_qam_reg[stage_wr_addr]   <= stage_wr_qam;
      stage_sinr_reg[stage_wr_addr]  <= stage_wr_sinr;
      stage_shift_reg[stage_wr_addr] <= stage_wr_shift;
      stage_zero_reg[stage_wr_addr]  <= stage_wr_zero;
      stage_isnr_reg[stage_wr_addr]  <= stage_wr_isnr;
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < MAX_LAYERS; stage = stage + 1) begin : g_stage
      localparam [LAYER_SEL_W-1:0] INDEX = stage;

      wire [LAYER_SEL_W:0] stage_addr = {stage_rd_set, INDEX};
      wire [LAYER_SEL_W:0] perm_addr = {perm_rd_set, INDEX};
      wire [LAYER_SEL_W:0] soft_addr = {soft_rd_set, INDEX};

      assign stage_rd_layer[stage*LAYER_IDX_W+:LAYER_IDX_W] = stage_layer_reg[stage_addr];
      assign stage_rd_qam[stage*QAM_W+:QAM_W] = stage_qam_reg[stage_addr];
      assign stage_rd_sinr[stage*SINR_W+:SINR_W] = stage_sinr_reg[stage_addr];
      assign stage_rd_shift[stage*EST_SHIFT_W+:EST_SHIFT_W] = stage_shift_reg[stage_addr];
      assign stage_rd_zero[stage] = stage_zero_reg[stage_addr];
      assign stage_rd_isnr[stage*ISNR_W+:ISNR_W] = stage_isnr_reg[stage_addr];
      assign soft_rd_sinr[stage*SINR_W+:SINR_W] = stage_sinr_reg[soft_addr];
      assign perm_rd_layer[stage*LAYER_IDX_W+:LAYER_IDX_W] = stage_layer_reg[perm_addr];
    end
  endgenerate

endmodule
