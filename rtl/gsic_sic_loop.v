// Stage loop datapath of gsic_sic. Each cycle one RE of the group does one
// stage: the 16-lane complex filter with the stage's row, rounding to the
// estimate grid, the slicer and, in SIC, the cancellation of the decision from
// the later positions of z. The z vectors travel with their RE through 16
// pipeline registers and come back to the input exactly when the RE's next
// pass starts, so the loop needs no other storage and never stalls.
module gsic_sic_loop #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_sic,
    cfg_layers,
    iss_valid,
    iss_first,
    iss_slot,
    iss_stage,
    iss_pass0,
    iss_last,
    iss_layer,
    iss_qam,
    iss_zero,
    iss_shift,
    iss_half,
    zf_rd_data,
    zf_take_valid,
    zf_take_slot,
    head_frow,
    frow_pop,
    gcol_data,
    gcol_pop,
    est_wr_en,
    est_wr_half,
    est_wr_slot,
    est_wr_layer,
    est_wr_last,
    est_wr_data
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CPX_Z_W = 2 * Z_W;
  localparam Z_VEC_W = MAX_LAYERS * CPX_Z_W;
  localparam CPX_COEF_W = 2 * COEF_W;
  localparam COEF_ROW_W = MAX_LAYERS * CPX_COEF_W;
  localparam CPX_EST_W = 2 * EST_W;

  // Filter widths: Gauss pre-adds, products, lane sums and the 16-lane sum
  localparam ZSUM_W = Z_W + 1;
  localparam PRE_W = COEF_W + 1;
  localparam PROD_W = COEF_W + ZSUM_W;
  localparam LANE_W = PROD_W + 1;
  localparam QUADS = MAX_LAYERS / 4;
  localparam QUAD_W = LANE_W + 2;
  localparam FILT_W = LANE_W + $clog2(MAX_LAYERS);
  localparam SHIFT_W = FILT_W + 1;
  localparam [EST_W-1:0] EST_MAX = {1'b0, {(EST_W - 1) {1'b1}}};

  // Slicer: the decision is sign * (2m + 1) with m below 8
  localparam LEVEL_W = 3;
  localparam BIN_W = EST_W - EST_FRAC - 1;

  // Cancellation widths: Gram entry times a decision of at most 15
  localparam NEG_W = COEF_W + 1;
  localparam CANCEL_W = COEF_W + 6;
  localparam UPDATE_W = CANCEL_W + 1;
  localparam [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam signed [CANCEL_W-1:0] ZERO_CANCEL = 0;
  localparam signed [NEG_W-1:0] ZERO_NEG = 0;
  localparam signed [SHIFT_W-1:0] ONE_SHIFT = 1;

  // Loop registers: control stages 1..11, z registers 2..17
  localparam PIPE = 11;
  localparam RING_FIRST = 2;
  localparam RING_LAST = RING_FIRST + GROUP_RES - 1;
  localparam RING_W = GROUP_RES * Z_VEC_W;
  localparam STAGE_X = 8;
  localparam STAGE_GCOL = 8;
  localparam STAGE_CANCEL = 11;

  // Control word carried with each RE
  localparam CTL_SLOT_LSB = 0;
  localparam CTL_STAGE_LSB = CTL_SLOT_LSB + SLOT_W;
  localparam CTL_LAYER_LSB = CTL_STAGE_LSB + LAYER_IDX_W;
  localparam CTL_QAM_LSB = CTL_LAYER_LSB + LAYER_IDX_W;
  localparam CTL_ZERO_BIT = CTL_QAM_LSB + QAM_W;
  localparam CTL_SHIFT_LSB = CTL_ZERO_BIT + 1;
  localparam CTL_HALF_BIT = CTL_SHIFT_LSB + EST_SHIFT_W;
  localparam CTL_PASS0_BIT = CTL_HALF_BIT + 1;
  localparam CTL_LAST_BIT = CTL_PASS0_BIT + 1;
  localparam CTL_W = CTL_LAST_BIT + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire cfg_sic;
  input wire [LAYER_W-1:0] cfg_layers;

  input wire iss_valid;
  input wire iss_first;
  input wire [SLOT_W-1:0] iss_slot;
  input wire [LAYER_IDX_W-1:0] iss_stage;
  input wire iss_pass0;
  input wire iss_last;
  input wire [LAYER_IDX_W-1:0] iss_layer;
  input wire [QAM_W-1:0] iss_qam;
  input wire iss_zero;
  input wire [EST_SHIFT_W-1:0] iss_shift;
  input wire iss_half;

  input wire [Z_VEC_W-1:0] zf_rd_data;
  output wire zf_take_valid;
  output wire [SLOT_W-1:0] zf_take_slot;

  input wire [COEF_ROW_W-1:0] head_frow;
  output wire frow_pop;
  input wire [COEF_ROW_W-1:0] gcol_data;
  output wire gcol_pop;

  output wire est_wr_en;
  output wire est_wr_half;
  output wire [SLOT_W-1:0] est_wr_slot;
  output wire [LAYER_IDX_W-1:0] est_wr_layer;
  output wire est_wr_last;
  output wire [CPX_EST_W-1:0] est_wr_data;

  // Control pipeline
  reg [PIPE:1] ctl_valid_reg;
  reg [PIPE:1] ctl_first_reg;
  reg [CTL_W-1:0] ctl_reg[1:PIPE];

  wire [CTL_W-1:0] iss_ctl;
  assign iss_ctl[CTL_SLOT_LSB+:SLOT_W] = iss_slot;
  assign iss_ctl[CTL_STAGE_LSB+:LAYER_IDX_W] = iss_stage;
  assign iss_ctl[CTL_LAYER_LSB+:LAYER_IDX_W] = iss_layer;
  assign iss_ctl[CTL_QAM_LSB+:QAM_W] = iss_qam;
  assign iss_ctl[CTL_ZERO_BIT] = iss_zero;
  assign iss_ctl[CTL_SHIFT_LSB+:EST_SHIFT_W] = iss_shift;
  assign iss_ctl[CTL_HALF_BIT] = iss_half;
  assign iss_ctl[CTL_PASS0_BIT] = iss_pass0;
  assign iss_ctl[CTL_LAST_BIT] = iss_last;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ctl_valid_reg <= {PIPE{1'b0}};
      ctl_first_reg <= {PIPE{1'b0}};
    end else begin
      ctl_valid_reg <= {ctl_valid_reg[PIPE-1:1], iss_valid};
      ctl_first_reg <= {ctl_first_reg[PIPE-1:1], iss_first};
    end
  end

  integer stage;
  always @(posedge clk) begin
    ctl_reg[1] <= iss_ctl;
    for (stage = 2; stage <= PIPE; stage = stage + 1) begin
      ctl_reg[stage] <= ctl_reg[stage-1];
    end
  end

  wire ctl1_pass0 = ctl_reg[1][CTL_PASS0_BIT];
  wire [EST_SHIFT_W-1:0] ctl6_shift = ctl_reg[6][CTL_SHIFT_LSB+:EST_SHIFT_W];
  wire [QAM_W-1:0] ctl8_qam = ctl_reg[STAGE_X][CTL_QAM_LSB+:QAM_W];
  wire ctl8_zero = ctl_reg[STAGE_X][CTL_ZERO_BIT];
  wire [LAYER_IDX_W-1:0] ctl11_stage = ctl_reg[STAGE_CANCEL][CTL_STAGE_LSB+:LAYER_IDX_W];

  // Slot handoff to the array, once the slot's z is in the loop
  assign zf_take_valid = ctl_valid_reg[1] && ctl1_pass0 && rst_n && !flush;
  assign zf_take_slot = ctl_reg[1][CTL_SLOT_LSB+:SLOT_W];

  assign frow_pop = ctl_first_reg[1];
  assign gcol_pop = ctl_first_reg[STAGE_GCOL];

  // z ring
  // One flat vector, z register k at [(k - RING_FIRST) * Z_VEC_W], so that the
  // ring stays plain pipeline flops and is never collected into a memory
  reg [RING_W-1:0] z_ring_reg;
  wire [Z_VEC_W-1:0] z_in;
  wire [Z_VEC_W-1:0] z_new;
  wire [Z_VEC_W-1:0] z_mult = z_ring_reg[(2-RING_FIRST)*Z_VEC_W+:Z_VEC_W];
  wire [Z_VEC_W-1:0] z_cancel = z_ring_reg[(STAGE_CANCEL-RING_FIRST)*Z_VEC_W+:Z_VEC_W];
  wire [Z_VEC_W-1:0] z_return = z_ring_reg[(RING_LAST-RING_FIRST)*Z_VEC_W+:Z_VEC_W];

  integer ring;
  always @(posedge clk) begin
    z_ring_reg[0+:Z_VEC_W] <= z_in;
    for (ring = RING_FIRST + 1; ring <= RING_LAST; ring = ring + 1) begin
      if (ring == STAGE_CANCEL + 1) begin
        z_ring_reg[(ring-RING_FIRST)*Z_VEC_W+:Z_VEC_W] <= z_new;
      end else begin
        z_ring_reg[(ring-RING_FIRST)*Z_VEC_W+:Z_VEC_W] <= z_ring_reg[(ring-RING_FIRST-1)*Z_VEC_W+:Z_VEC_W];
      end
    end
  end

  // Per-lane registers
  reg signed [ZSUM_W-1:0] zsum_reg[0:MAX_LAYERS-1];
  reg signed [COEF_W-1:0] frow_re_reg[0:MAX_LAYERS-1];
  reg signed [PRE_W-1:0] frow_dmc_reg[0:MAX_LAYERS-1];
  reg signed [PRE_W-1:0] frow_cpd_reg[0:MAX_LAYERS-1];
  reg signed [PROD_W-1:0] k1_reg[0:MAX_LAYERS-1];
  reg signed [PROD_W-1:0] k2_reg[0:MAX_LAYERS-1];
  reg signed [PROD_W-1:0] k3_reg[0:MAX_LAYERS-1];
  reg signed [LANE_W-1:0] lane_re_reg[0:MAX_LAYERS-1];
  reg signed [LANE_W-1:0] lane_im_reg[0:MAX_LAYERS-1];
  reg signed [NEG_W-1:0] gcol_re_reg[0:MAX_LAYERS-1];
  reg signed [NEG_W-1:0] gcol_im_reg[0:MAX_LAYERS-1];
  reg signed [NEG_W-1:0] gcol_nre_reg[0:MAX_LAYERS-1];
  reg signed [NEG_W-1:0] gcol_nim_reg[0:MAX_LAYERS-1];
  reg signed [CANCEL_W-1:0] part_reg[0:MAX_LAYERS-1][0:7];
  reg signed [CANCEL_W-1:0] cancel_re_reg[0:MAX_LAYERS-1];
  reg signed [CANCEL_W-1:0] cancel_im_reg[0:MAX_LAYERS-1];

  // Decision of the RE in the cancel stages
  reg dec_zero_reg;
  reg dec_re_neg_reg;
  reg dec_im_neg_reg;
  reg [LEVEL_W-1:0] dec_re_level_reg;
  reg [LEVEL_W-1:0] dec_im_level_reg;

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

  genvar lane;
  generate
    for (lane = 0; lane < MAX_LAYERS; lane = lane + 1) begin : g_lane
      localparam ZLO = lane * CPX_Z_W;
      localparam CLO = lane * CPX_COEF_W;

      // Stage 1: z in, lanes beyond L held at zero
      wire lane_used = (lane < cfg_layers);
      wire [CPX_Z_W-1:0] z_pick = ctl1_pass0 ? zf_rd_data[ZLO+:CPX_Z_W] : z_return[ZLO+:CPX_Z_W];
      wire [CPX_Z_W-1:0] z_lane = lane_used ? z_pick : {CPX_Z_W{1'b0}};
      wire signed [Z_W-1:0] z_re = z_lane[0+:Z_W];
      wire signed [Z_W-1:0] z_im = z_lane[Z_W+:Z_W];

      assign z_in[ZLO+:CPX_Z_W] = z_lane;

      always @(posedge clk) begin
        zsum_reg[lane] <= z_re + z_im;
      end

      // Filter row with the Gauss pre-adds, taken at the first RE of a pass
      wire signed [COEF_W-1:0] f_re = head_frow[CLO+:COEF_W];
      wire signed [COEF_W-1:0] f_im = head_frow[CLO+COEF_W+:COEF_W];

      always @(posedge clk) begin
        if (frow_pop) begin
          frow_re_reg[lane]  <= f_re;
          frow_dmc_reg[lane] <= f_im - f_re;
          frow_cpd_reg[lane] <= f_re + f_im;
        end
      end

      // Stage 2: three real products
      wire signed [Z_W-1:0] z2_re = z_mult[ZLO+:Z_W];
      wire signed [Z_W-1:0] z2_im = z_mult[ZLO+Z_W+:Z_W];

      always @(posedge clk) begin
        k1_reg[lane] <= frow_re_reg[lane] * zsum_reg[lane];
        k2_reg[lane] <= z2_re * frow_dmc_reg[lane];
        k3_reg[lane] <= z2_im * frow_cpd_reg[lane];
      end

      // Stage 3: lane product
      always @(posedge clk) begin
        lane_re_reg[lane] <= k1_reg[lane] - k3_reg[lane];
        lane_im_reg[lane] <= k1_reg[lane] + k2_reg[lane];
      end

      // Gram column, taken at the first RE of a pass
      wire signed [COEF_W-1:0] g_re = gcol_data[CLO+:COEF_W];
      wire signed [COEF_W-1:0] g_im = gcol_data[CLO+COEF_W+:COEF_W];

      always @(posedge clk) begin
        if (gcol_pop) begin
          gcol_re_reg[lane]  <= {g_re[COEF_W-1], g_re};
          gcol_im_reg[lane]  <= {g_im[COEF_W-1], g_im};
          gcol_nre_reg[lane] <= -g_re;
          gcol_nim_reg[lane] <= -g_im;
        end
      end

      // Stage 9: signed Gram parts times the decision levels
      //   re = g_re * d_re - g_im * d_im,  im = g_re * d_im + g_im * d_re
      wire signed [NEG_W-1:0] v_a = dec_zero_reg ? ZERO_NEG :
          (dec_re_neg_reg ? gcol_nre_reg[lane] : gcol_re_reg[lane]);
      wire signed [NEG_W-1:0] v_b = dec_zero_reg ? ZERO_NEG :
          (dec_im_neg_reg ? gcol_im_reg[lane] : gcol_nim_reg[lane]);
      wire signed [NEG_W-1:0] v_c = dec_zero_reg ? ZERO_NEG :
          (dec_im_neg_reg ? gcol_nre_reg[lane] : gcol_re_reg[lane]);
      wire signed [NEG_W-1:0] v_d = dec_zero_reg ? ZERO_NEG :
          (dec_re_neg_reg ? gcol_nim_reg[lane] : gcol_im_reg[lane]);

      always @(posedge clk) begin
        part_reg[lane][0] <= part_low(v_a, dec_re_level_reg[0]);
        part_reg[lane][1] <= part_high(v_a, dec_re_level_reg[2:1]);
        part_reg[lane][2] <= part_low(v_b, dec_im_level_reg[0]);
        part_reg[lane][3] <= part_high(v_b, dec_im_level_reg[2:1]);
        part_reg[lane][4] <= part_low(v_c, dec_im_level_reg[0]);
        part_reg[lane][5] <= part_high(v_c, dec_im_level_reg[2:1]);
        part_reg[lane][6] <= part_low(v_d, dec_re_level_reg[0]);
        part_reg[lane][7] <= part_high(v_d, dec_re_level_reg[2:1]);
      end

      // Stage 10: cancellation term
      always @(posedge clk) begin
        cancel_re_reg[lane] <= (part_reg[lane][0] + part_reg[lane][1]) +
                               (part_reg[lane][2] + part_reg[lane][3]);
        cancel_im_reg[lane] <= (part_reg[lane][4] + part_reg[lane][5]) +
                               (part_reg[lane][6] + part_reg[lane][7]);
      end

      // Stage 11: z - rnd(term, 3), written as floor((8z + 3 - term) / 8)
      wire lane_cancel;
      if (lane == 0) begin : g_first
        assign lane_cancel = 1'b0;
      end else begin : g_later
        localparam [LAYER_IDX_W-1:0] INDEX = lane;
        assign lane_cancel = cfg_sic && lane_used && (INDEX > ctl11_stage);
      end

      wire signed [Z_W-1:0] z11_re = z_cancel[ZLO+:Z_W];
      wire signed [Z_W-1:0] z11_im = z_cancel[ZLO+Z_W+:Z_W];
      wire signed [UPDATE_W-1:0] z8_re = {{(UPDATE_W - Z_W - 3) {z11_re[Z_W-1]}}, z11_re, 3'b011};
      wire signed [UPDATE_W-1:0] z8_im = {{(UPDATE_W - Z_W - 3) {z11_im[Z_W-1]}}, z11_im, 3'b011};
      wire signed [UPDATE_W-1:0] term_re = {cancel_re_reg[lane][CANCEL_W-1], cancel_re_reg[lane]};
      wire signed [UPDATE_W-1:0] term_im = {cancel_im_reg[lane][CANCEL_W-1], cancel_im_reg[lane]};
      // The three bits below the rounding point are dropped by the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [UPDATE_W-1:0] upd_re = z8_re - term_re;
      wire signed [UPDATE_W-1:0] upd_im = z8_im - term_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [UPDATE_W-4:0] new_re = upd_re[UPDATE_W-1:3];
      wire signed [UPDATE_W-4:0] new_im = upd_im[UPDATE_W-1:3];

      assign z_new[ZLO+:Z_W] = !lane_cancel ? z11_re : sat_z(new_re);
      assign z_new[ZLO+Z_W+:Z_W] = !lane_cancel ? z11_im : sat_z(new_im);
    end
  endgenerate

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

  // Stage 4: sums of four lanes
  reg signed [QUAD_W-1:0] quad_re_reg[0:QUADS-1];
  reg signed [QUAD_W-1:0] quad_im_reg[0:QUADS-1];

  genvar quad;
  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      wire signed [QUAD_W-1:0] re0 = {{2{lane_re_reg[4*quad][LANE_W-1]}}, lane_re_reg[4*quad]};
      wire signed [QUAD_W-1:0] re1 = {{2{lane_re_reg[4*quad+1][LANE_W-1]}}, lane_re_reg[4*quad+1]};
      wire signed [QUAD_W-1:0] re2 = {{2{lane_re_reg[4*quad+2][LANE_W-1]}}, lane_re_reg[4*quad+2]};
      wire signed [QUAD_W-1:0] re3 = {{2{lane_re_reg[4*quad+3][LANE_W-1]}}, lane_re_reg[4*quad+3]};
      wire signed [QUAD_W-1:0] im0 = {{2{lane_im_reg[4*quad][LANE_W-1]}}, lane_im_reg[4*quad]};
      wire signed [QUAD_W-1:0] im1 = {{2{lane_im_reg[4*quad+1][LANE_W-1]}}, lane_im_reg[4*quad+1]};
      wire signed [QUAD_W-1:0] im2 = {{2{lane_im_reg[4*quad+2][LANE_W-1]}}, lane_im_reg[4*quad+2]};
      wire signed [QUAD_W-1:0] im3 = {{2{lane_im_reg[4*quad+3][LANE_W-1]}}, lane_im_reg[4*quad+3]};

      always @(posedge clk) begin
        quad_re_reg[quad] <= (re0 + re1) + (re2 + re3);
        quad_im_reg[quad] <= (im0 + im1) + (im2 + im3);
      end
    end
  endgenerate

  // Stage 5: filter sum, two adder levels over the four quads
  reg signed [FILT_W-1:0] quad_re_wide[0:3];
  reg signed [FILT_W-1:0] quad_im_wide[0:3];
  reg signed [FILT_W-1:0] acc_re_sum;
  reg signed [FILT_W-1:0] acc_im_sum;
  reg signed [FILT_W-1:0] acc_re_reg;
  reg signed [FILT_W-1:0] acc_im_reg;

  integer part;
  always @* begin
    for (part = 0; part < 4; part = part + 1) begin
      if (part < QUADS) begin
        quad_re_wide[part] = {{(FILT_W - QUAD_W) {quad_re_reg[part][QUAD_W-1]}}, quad_re_reg[part]};
        quad_im_wide[part] = {{(FILT_W - QUAD_W) {quad_im_reg[part][QUAD_W-1]}}, quad_im_reg[part]};
      end else begin
        quad_re_wide[part] = {FILT_W{1'b0}};
        quad_im_wide[part] = {FILT_W{1'b0}};
      end
    end
    acc_re_sum = (quad_re_wide[0] + quad_re_wide[1]) + (quad_re_wide[2] + quad_re_wide[3]);
    acc_im_sum = (quad_im_wide[0] + quad_im_wide[1]) + (quad_im_wide[2] + quad_im_wide[3]);
  end

  always @(posedge clk) begin
    acc_re_reg <= acc_re_sum;
    acc_im_reg <= acc_im_sum;
  end

  // Stage 6: shift by est_shift. rnd(a, s) is ((2a >>> s) + 1) >>> 1 for every
  // s >= 0, so the round-half-up needs no variable constant.
  reg signed [SHIFT_W-1:0] shift_re_reg;
  reg signed [SHIFT_W-1:0] shift_im_reg;

  always @(posedge clk) begin
    shift_re_reg <= $signed({acc_re_reg, 1'b0}) >>> ctl6_shift;
    shift_im_reg <= $signed({acc_im_reg, 1'b0}) >>> ctl6_shift;
  end

  // Stage 7: round and saturate to the estimate
  wire signed [SHIFT_W-1:0] round_re = (shift_re_reg + ONE_SHIFT) >>> 1;
  wire signed [SHIFT_W-1:0] round_im = (shift_im_reg + ONE_SHIFT) >>> 1;
  reg [EST_W-1:0] x_re_reg;
  reg [EST_W-1:0] x_im_reg;

  function [EST_W-1:0] sat_est;
    input signed [SHIFT_W-1:0] value;
    begin
      if (value > $signed({{(SHIFT_W - EST_W) {1'b0}}, EST_MAX})) begin
        sat_est = EST_MAX;
      end else if (value < -$signed({{(SHIFT_W - EST_W) {1'b0}}, EST_MAX})) begin
        sat_est = -EST_MAX;
      end else begin
        sat_est = value[EST_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    x_re_reg <= sat_est(round_re);
    x_im_reg <= sat_est(round_im);
  end

  // Stage 8: estimate out and the slicer
  assign est_wr_en = ctl_valid_reg[STAGE_X];
  assign est_wr_half = ctl_reg[STAGE_X][CTL_HALF_BIT];
  assign est_wr_slot = ctl_reg[STAGE_X][CTL_SLOT_LSB+:SLOT_W];
  assign est_wr_layer = ctl_reg[STAGE_X][CTL_LAYER_LSB+:LAYER_IDX_W];
  assign est_wr_last = ctl_reg[STAGE_X][CTL_LAST_BIT];
  assign est_wr_data = {x_im_reg, x_re_reg};

  function [LEVEL_W-1:0] slice_level;
    input [EST_W-1:0] value;
    input [QAM_W-1:0] qam;
    reg [  BIN_W-1:0] bin;
    reg [  BIN_W-1:0] mag;
    reg [LEVEL_W-1:0] top;
    begin
      bin = value[EST_W-1:EST_FRAC+1];
      mag = value[EST_W-1] ? ~bin : bin;
      case (qam)
        QAM_QPSK: top = 3'd0;
        QAM_16:   top = 3'd1;
        QAM_64:   top = 3'd3;
        default:  top = 3'd7;
      endcase
      slice_level = (mag > {{(BIN_W - LEVEL_W) {1'b0}}, top}) ? top : mag[LEVEL_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    dec_zero_reg     <= ctl8_zero;
    dec_re_neg_reg   <= x_re_reg[EST_W-1];
    dec_im_neg_reg   <= x_im_reg[EST_W-1];
    dec_re_level_reg <= slice_level(x_re_reg, ctl8_qam);
    dec_im_level_reg <= slice_level(x_im_reg, ctl8_qam);
  end

endmodule
