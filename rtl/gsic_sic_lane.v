// One lane of the stage loop: position lane_index of z for every RE in the
// loop. The lane forms its filter product with three multipliers, carries its
// part of the z vectors through the 16 ring registers and, in SIC, cancels the
// decision from its position when that position is later than the stage. The
// soft symbol x6 of the position rides the ring beside z unchanged. The index
// is a port, not a parameter, so one netlist serves every lane.
module gsic_sic_lane (
    clk,
    lane_index,
    cfg_sic,
    cfg_layers,
    z_pass0,
    zf_rd_word,
    frow_pop,
    frow_word,
    gcol_pop,
    gcol_word,
    x6_word,
    cancel_stage,
    dec_zero,
    dec_re_neg,
    dec_im_neg,
    dec_re_level,
    dec_im_level,
    lane_re,
    lane_im
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CPX_Z_W = 2 * Z_W;
  localparam RING_WORD_W = CPX_Z_W + CPX_XBAR_W;
  localparam CPX_COEF_W = 2 * COEF_W;

  // Filter widths: Gauss pre-adds, products and the lane sum
  localparam ZSUM_W = Z_W + 1;
  localparam PRE_W = COEF_W + 1;
  localparam PROD_W = COEF_W + ZSUM_W;
  localparam LANE_W = PROD_W + 1;

  // Decision level: the decision is sign * (2m + 1) with m below 8
  localparam LEVEL_W = 3;

  // Cancellation widths: Gram entry times a decision of at most 15
  localparam NEG_W = COEF_W + 1;
  localparam CANCEL_W = COEF_W + 6;
  localparam UPDATE_W = CANCEL_W + 1;
  localparam [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam signed [CANCEL_W-1:0] ZERO_CANCEL = 0;
  localparam signed [NEG_W-1:0] ZERO_NEG = 0;

  // z registers 2..17 of the loop
  localparam RING_FIRST = 2;
  localparam RING_LAST = RING_FIRST + GROUP_RES - 1;
  localparam RING_W = GROUP_RES * RING_WORD_W;
  localparam STAGE_CANCEL = 11;

  input wire clk;
  input wire [LAYER_IDX_W-1:0] lane_index;
  input wire cfg_sic;
  input wire [LAYER_W-1:0] cfg_layers;

  input wire z_pass0;
  input wire [ZF_W-1:0] zf_rd_word;

  input wire frow_pop;
  input wire [CPX_COEF_W-1:0] frow_word;
  input wire gcol_pop;
  input wire [CPX_COEF_W-1:0] gcol_word;

  input wire [LAYER_IDX_W-1:0] cancel_stage;
  input wire dec_zero;
  input wire dec_re_neg;
  input wire dec_im_neg;
  input wire [LEVEL_W-1:0] dec_re_level;
  input wire [LEVEL_W-1:0] dec_im_level;

  output wire [CPX_XBAR_W-1:0] x6_word;

  output wire [LANE_W-1:0] lane_re;
  output wire [LANE_W-1:0] lane_im;

  reg signed [ZSUM_W-1:0] zsum_reg;
  reg signed [COEF_W-1:0] frow_re_reg;
  reg signed [PRE_W-1:0] frow_dmc_reg;
  reg signed [PRE_W-1:0] frow_cpd_reg;
  reg signed [PROD_W-1:0] k1_reg;
  reg signed [PROD_W-1:0] k2_reg;
  reg signed [PROD_W-1:0] k3_reg;
  reg signed [LANE_W-1:0] lane_re_reg;
  reg signed [LANE_W-1:0] lane_im_reg;
  reg signed [NEG_W-1:0] gcol_re_reg;
  reg signed [NEG_W-1:0] gcol_im_reg;
  reg signed [NEG_W-1:0] gcol_nre_reg;
  reg signed [NEG_W-1:0] gcol_nim_reg;
  reg signed [CANCEL_W-1:0] part_reg[0:7];
  reg signed [CANCEL_W-1:0] cancel_re_reg;
  reg signed [CANCEL_W-1:0] cancel_im_reg;

  assign lane_re = lane_re_reg;
  assign lane_im = lane_im_reg;

  // z ring
  // One flat vector, ring register k at [(k - RING_FIRST) * RING_WORD_W] with z
  // in its low bits and x6 above, so that the ring stays plain pipeline flops
  // and is never collected into a memory
  reg [RING_W-1:0] z_ring_reg;
  wire [RING_WORD_W-1:0] z_in;
  wire [RING_WORD_W-1:0] z_new;
  wire [RING_WORD_W-1:0] z_mult = z_ring_reg[(2-RING_FIRST)*RING_WORD_W+:RING_WORD_W];
  wire [RING_WORD_W-1:0] z_cancel = z_ring_reg[(STAGE_CANCEL-RING_FIRST)*RING_WORD_W+:RING_WORD_W];
  wire [RING_WORD_W-1:0] z_return = z_ring_reg[(RING_LAST-RING_FIRST)*RING_WORD_W+:RING_WORD_W];

  integer ring;
  always @(posedge clk) begin
    z_ring_reg[0+:RING_WORD_W] <= z_in;
    for (ring = RING_FIRST + 1; ring <= RING_LAST; ring = ring + 1) begin
      if (ring == STAGE_CANCEL + 1) begin
        z_ring_reg[(ring-RING_FIRST)*RING_WORD_W+:RING_WORD_W] <= z_new;
      end else begin
        z_ring_reg[(ring-RING_FIRST)*RING_WORD_W+:RING_WORD_W] <=
            z_ring_reg[(ring-RING_FIRST-1)*RING_WORD_W+:RING_WORD_W];
      end
    end
  end

  // Stage 1: z and x6 in, lanes beyond L held at zero
  wire lane_used = ({1'b0, lane_index} < cfg_layers);
  wire [RING_WORD_W-1:0] z_pick = z_pass0 ? zf_rd_word : z_return;
  wire [RING_WORD_W-1:0] z_lane = lane_used ? z_pick : {RING_WORD_W{1'b0}};
  wire signed [Z_W-1:0] z_re = z_lane[0+:Z_W];
  wire signed [Z_W-1:0] z_im = z_lane[Z_W+:Z_W];

  assign z_in = z_lane;

  // x6 of the RE in stage 2
  assign x6_word = z_mult[CPX_Z_W+:CPX_XBAR_W];

  always @(posedge clk) begin
    zsum_reg <= z_re + z_im;
  end

  // Filter row with the Gauss pre-adds, taken at the first RE of a pass
  wire signed [COEF_W-1:0] f_re = frow_word[0+:COEF_W];
  wire signed [COEF_W-1:0] f_im = frow_word[COEF_W+:COEF_W];

  always @(posedge clk) begin
    if (frow_pop) begin
      frow_re_reg  <= f_re;
      frow_dmc_reg <= f_im - f_re;
      frow_cpd_reg <= f_re + f_im;
    end
  end

  // Stage 2: three real products
  wire signed [Z_W-1:0] z2_re = z_mult[0+:Z_W];
  wire signed [Z_W-1:0] z2_im = z_mult[Z_W+:Z_W];

  always @(posedge clk) begin
    k1_reg <= frow_re_reg * zsum_reg;
    k2_reg <= z2_re * frow_dmc_reg;
    k3_reg <= z2_im * frow_cpd_reg;
  end

  // Stage 3: lane product
  always @(posedge clk) begin
    lane_re_reg <= k1_reg - k3_reg;
    lane_im_reg <= k1_reg + k2_reg;
  end

  // Gram column, taken at the first RE of a pass
  wire signed [COEF_W-1:0] g_re = gcol_word[0+:COEF_W];
  wire signed [COEF_W-1:0] g_im = gcol_word[COEF_W+:COEF_W];

  always @(posedge clk) begin
    if (gcol_pop) begin
      gcol_re_reg  <= {g_re[COEF_W-1], g_re};
      gcol_im_reg  <= {g_im[COEF_W-1], g_im};
      gcol_nre_reg <= -g_re;
      gcol_nim_reg <= -g_im;
    end
  end

  // Partial products of a Gram entry and an odd decision 2m + 1, split into a
  // low and a high half of the shift-add sum so that each stage has one adder
  function signed [CANCEL_W-1:0] part_low;
    input signed [NEG_W-1:0] value;
    input level_bit0;
    reg signed [CANCEL_W-1:0] wide;
    begin
      wide = {{(CANCEL_W - NEG_W) {value[NEG_W-1]}}, value};
      part_low = wide + (level_bit0 ? (wide <<< 1) : ZERO_CANCEL);
    end
  endfunction

  function signed [CANCEL_W-1:0] part_high;
    input signed [NEG_W-1:0] value;
    input [1:0] level_high;
    reg signed [CANCEL_W-1:0] wide;
    begin
      wide = {{(CANCEL_W - NEG_W) {value[NEG_W-1]}}, value};
      part_high = (level_high[0] ? (wide <<< 2) : ZERO_CANCEL) + (level_high[1] ? (wide <<< 3) : ZERO_CANCEL);
    end
  endfunction

  // Stage 9: signed Gram parts times the decision levels
  //   re = g_re * d_re - g_im * d_im,  im = g_re * d_im + g_im * d_re
  wire signed [NEG_W-1:0] v_a = dec_zero ? ZERO_NEG : (dec_re_neg ? gcol_nre_reg : gcol_re_reg);
  wire signed [NEG_W-1:0] v_b = dec_zero ? ZERO_NEG : (dec_im_neg ? gcol_im_reg : gcol_nim_reg);
  wire signed [NEG_W-1:0] v_c = dec_zero ? ZERO_NEG : (dec_im_neg ? gcol_nre_reg : gcol_re_reg);
  wire signed [NEG_W-1:0] v_d = dec_zero ? ZERO_NEG : (dec_re_neg ? gcol_nim_reg : gcol_im_reg);

  always @(posedge clk) begin
    part_reg[0] <= part_low(v_a, dec_re_level[0]);
    part_reg[1] <= part_high(v_a, dec_re_level[2:1]);
    part_reg[2] <= part_low(v_b, dec_im_level[0]);
    part_reg[3] <= part_high(v_b, dec_im_level[2:1]);
    part_reg[4] <= part_low(v_c, dec_im_level[0]);
    part_reg[5] <= part_high(v_c, dec_im_level[2:1]);
    part_reg[6] <= part_low(v_d, dec_re_level[0]);
    part_reg[7] <= part_high(v_d, dec_re_level[2:1]);
  end

  // Stage 10: cancellation term
  always @(posedge clk) begin
    cancel_re_reg <= (part_reg[0] + part_reg[1]) + (part_reg[2] + part_reg[3]);
    cancel_im_reg <= (part_reg[4] + part_reg[5]) + (part_reg[6] + part_reg[7]);
  end

  // Stage 11: z - rnd(term, 3), written as floor((8z + 3 - term) / 8). Lane 0
  // is never later than a stage, so its compare is always false.
  wire lane_cancel = cfg_sic && lane_used && (lane_index > cancel_stage);

  wire signed [Z_W-1:0] z11_re = z_cancel[0+:Z_W];
  wire signed [Z_W-1:0] z11_im = z_cancel[Z_W+:Z_W];
  wire signed [UPDATE_W-1:0] z8_re = {{(UPDATE_W - Z_W - 3) {z11_re[Z_W-1]}}, z11_re, 3'b011};
  wire signed [UPDATE_W-1:0] z8_im = {{(UPDATE_W - Z_W - 3) {z11_im[Z_W-1]}}, z11_im, 3'b011};
  wire signed [UPDATE_W-1:0] term_re = {cancel_re_reg[CANCEL_W-1], cancel_re_reg};
  wire signed [UPDATE_W-1:0] term_im = {cancel_im_reg[CANCEL_W-1], cancel_im_reg};
  // The three bits below the rounding point are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [UPDATE_W-1:0] upd_re = z8_re - term_re;
  wire signed [UPDATE_W-1:0] upd_im = z8_im - term_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [UPDATE_W-4:0] new_re = upd_re[UPDATE_W-1:3];
  wire signed [UPDATE_W-4:0] new_im = upd_im[UPDATE_W-1:3];

  function [Z_W-1:0] sat_z;
    input signed [UPDATE_W-4:0] value;
    begin
      if (value > $signed({{(UPDATE_W - 3 - Z_W) {1'b0}}, Z_MAX})) begin
        sat_z = Z_MAX;
      end else if (value < -$signed({{(UPDATE_W - 3 - Z_W) {1'b0}}, Z_MAX})) begin
        sat_z = -Z_MAX;
      end else begin
        sat_z = value[Z_W-1:0];
      end
    end
  endfunction

  assign z_new[0+:Z_W] = !lane_cancel ? z11_re : sat_z(new_re);
  assign z_new[Z_W+:Z_W] = !lane_cancel ? z11_im : sat_z(new_im);
  assign z_new[CPX_Z_W+:CPX_XBAR_W] = z_cancel[CPX_Z_W+:CPX_XBAR_W];

endmodule
