// Stage loop datapath of gsic_sic. Each cycle one RE of the group does one
// stage: the 16-lane complex filter with the stage's row, rounding to the
// estimate grid, the slicer and, in SIC, the cancellation of the decision from
// the later positions of z. In SOFT the correction x6 ISNR of the stage's own
// layer is taken off the wide estimate, which reaches the reorder buffer at
// stage 9 in every op. Each gsic_sic_lane carries its position of every z
// vector round a ring of 16 registers, so the loop needs no other storage and
// never stalls.
module gsic_sic_loop #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_sic,
    cfg_soft,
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
    iss_isnr,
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

  localparam ZF_VEC_W = MAX_LAYERS * ZF_W;
  localparam CPX_COEF_W = 2 * COEF_W;
  localparam COEF_ROW_W = MAX_LAYERS * CPX_COEF_W;
  localparam CPX_EST_W = 2 * EST_W;

  // Filter widths: lane sums, sums of four lanes and the 16-lane sum
  localparam LANE_W = COEF_W + Z_W + 2;
  localparam QUADS = MAX_LAYERS / 4;
  localparam QUAD_W = LANE_W + 2;
  localparam FILT_W = LANE_W + $clog2(MAX_LAYERS);
  localparam SHIFT_W = FILT_W + 1;
  localparam [EST_W-1:0] EST_MAX = {1'b0, {(EST_W - 1) {1'b1}}};
  localparam signed [SHIFT_W-1:0] ONE_SHIFT = 1;
  localparam [EST_WIDE_W-1:0] WIDE_MAX = {1'b0, {(EST_WIDE_W - 1) {1'b1}}};

  // Correction widths: x6 times ISNR, and the product rounded by f6 + 6 of at
  // least 7 bits
  localparam PROD_W = XBAR_W + ISNR_W;
  localparam CORR_W = PROD_W - 7;
  localparam DIFF_W = ((CORR_W > EST_WIDE_W) ? CORR_W : EST_WIDE_W) + 1;
  localparam signed [PROD_W:0] ROUND_QPSK = 512;
  localparam signed [PROD_W:0] ROUND_16 = 256;
  localparam signed [PROD_W:0] ROUND_64 = 128;
  localparam signed [PROD_W:0] ROUND_256 = 64;

  // Slicer: the decision is sign * (2m + 1) with m below 8
  localparam LEVEL_W = 3;
  localparam BIN_W = EST_W - EST_FRAC - 1;

  // Control stages 1..11
  localparam PIPE = 11;
  localparam STAGE_X6 = 2;
  localparam STAGE_CORR = 4;
  localparam STAGE_X = 8;
  localparam STAGE_EST = 9;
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
  input wire cfg_soft;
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
  input wire [ISNR_W-1:0] iss_isnr;
  input wire iss_half;

  input wire [ZF_VEC_W-1:0] zf_rd_data;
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
  wire [LAYER_IDX_W-1:0] ctl2_stage = ctl_reg[STAGE_X6][CTL_STAGE_LSB+:LAYER_IDX_W];
  wire [QAM_W-1:0] ctl4_qam = ctl_reg[STAGE_CORR][CTL_QAM_LSB+:QAM_W];
  wire [QAM_W-1:0] ctl8_qam = ctl_reg[STAGE_X][CTL_QAM_LSB+:QAM_W];
  wire ctl8_zero = ctl_reg[STAGE_X][CTL_ZERO_BIT];
  wire [LAYER_IDX_W-1:0] ctl11_stage = ctl_reg[STAGE_CANCEL][CTL_STAGE_LSB+:LAYER_IDX_W];

  // Slot handoff to the array, once the slot's z is in the loop
  assign zf_take_valid = ctl_valid_reg[1] && ctl1_pass0 && rst_n && !flush;
  assign zf_take_slot = ctl_reg[1][CTL_SLOT_LSB+:SLOT_W];

  assign frow_pop = ctl_first_reg[1];
  assign gcol_pop = ctl_first_reg[STAGE_GCOL];

  // Lanes
  wire [MAX_LAYERS*LANE_W-1:0] lane_re;
  wire [MAX_LAYERS*LANE_W-1:0] lane_im;
  wire [MAX_LAYERS*CPX_XBAR_W-1:0] lane_x6;

  // Decision of the RE in the cancel stages
  reg dec_zero_reg;
  reg dec_re_neg_reg;
  reg dec_im_neg_reg;
  reg [LEVEL_W-1:0] dec_re_level_reg;
  reg [LEVEL_W-1:0] dec_im_level_reg;

  genvar lane;
  generate
    for (lane = 0; lane < MAX_LAYERS; lane = lane + 1) begin : g_lane
      localparam [LAYER_IDX_W-1:0] INDEX = lane;

      gsic_sic_lane u_lane (
          .clk         (clk),
          .lane_index  (INDEX),
          .cfg_sic     (cfg_sic),
          .cfg_layers  (cfg_layers),
          .z_pass0     (ctl1_pass0),
          .zf_rd_word  (zf_rd_data[lane*ZF_W+:ZF_W]),
          .frow_pop    (frow_pop),
          .frow_word   (head_frow[lane*CPX_COEF_W+:CPX_COEF_W]),
          .gcol_pop    (gcol_pop),
          .gcol_word   (gcol_data[lane*CPX_COEF_W+:CPX_COEF_W]),
          .x6_word     (lane_x6[lane*CPX_XBAR_W+:CPX_XBAR_W]),
          .cancel_stage(ctl11_stage),
          .dec_zero    (dec_zero_reg),
          .dec_re_neg  (dec_re_neg_reg),
          .dec_im_neg  (dec_im_neg_reg),
          .dec_re_level(dec_re_level_reg),
          .dec_im_level(dec_im_level_reg),
          .lane_re     (lane_re[lane*LANE_W+:LANE_W]),
          .lane_im     (lane_im[lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // ISNR of the RE in stages 1 and 2
  reg [ISNR_W-1:0] isnr1_reg;
  reg [ISNR_W-1:0] isnr2_reg;

  always @(posedge clk) begin
    isnr1_reg <= iss_isnr;
    isnr2_reg <= isnr1_reg;
  end

  // Stage 2: x6 of the stage's own lane. The stage is fixed for a pass, so
  // the select moves only between passes. It is held at zero outside SOFT.
  reg [CPX_XBAR_W-1:0] x6_pick;
  integer pick;
  always @* begin
    x6_pick = {CPX_XBAR_W{1'b0}};
    for (pick = 0; pick < MAX_LAYERS; pick = pick + 1) begin
      if (ctl2_stage == pick[LAYER_IDX_W-1:0]) begin
        x6_pick = lane_x6[pick*CPX_XBAR_W+:CPX_XBAR_W];
      end
    end
  end

  reg signed [XBAR_W-1:0] x6_re_reg;
  reg signed [XBAR_W-1:0] x6_im_reg;
  reg signed [  ISNR_W:0] isnr_reg;

  always @(posedge clk) begin
    x6_re_reg <= cfg_soft ? x6_pick[0+:XBAR_W] : {XBAR_W{1'b0}};
    x6_im_reg <= cfg_soft ? x6_pick[XBAR_W+:XBAR_W] : {XBAR_W{1'b0}};
    isnr_reg  <= {1'b0, isnr2_reg};
  end

  // Stage 3: correction products
  reg signed [PROD_W-1:0] corr_prod_re_reg;
  reg signed [PROD_W-1:0] corr_prod_im_reg;

  always @(posedge clk) begin
    corr_prod_re_reg <= x6_re_reg * isnr_reg;
    corr_prod_im_reg <= x6_im_reg * isnr_reg;
  end

  // Stage 4: rnd(x6 ISNR, f6 + 6) with f6 = 4 - code, so 10 bits at QPSK and
  // 7 at 256-QAM
  function signed [CORR_W-1:0] corr_round;
    input signed [PROD_W-1:0] value;
    input [QAM_W-1:0] qam;
    reg signed [PROD_W:0] wide;
    // The bits above the result are copies of its sign
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {value[PROD_W-1], value};
      case (qam)
        QAM_QPSK: rounded = (wide + ROUND_QPSK) >>> 10;
        QAM_16:   rounded = (wide + ROUND_16) >>> 9;
        QAM_64:   rounded = (wide + ROUND_64) >>> 8;
        default:  rounded = (wide + ROUND_256) >>> 7;
      endcase
      corr_round = rounded[CORR_W-1:0];
    end
  endfunction

  // Carried to stage 8 beside the filter sum
  reg signed [CORR_W-1:0] corr_re_reg[STAGE_CORR:STAGE_X-1];
  reg signed [CORR_W-1:0] corr_im_reg[STAGE_CORR:STAGE_X-1];

  integer corr_stage;
  always @(posedge clk) begin
    corr_re_reg[STAGE_CORR] <= corr_round(corr_prod_re_reg, ctl4_qam);
    corr_im_reg[STAGE_CORR] <= corr_round(corr_prod_im_reg, ctl4_qam);
    for (corr_stage = STAGE_CORR + 1; corr_stage < STAGE_X; corr_stage = corr_stage + 1) begin
      corr_re_reg[corr_stage] <= corr_re_reg[corr_stage-1];
      corr_im_reg[corr_stage] <= corr_im_reg[corr_stage-1];
    end
  end

  // Stage 4: sums of four lanes
  reg signed [QUAD_W-1:0] quad_re_reg[0:QUADS-1];
  reg signed [QUAD_W-1:0] quad_im_reg[0:QUADS-1];

  function signed [QUAD_W-1:0] lane_term;
    input [LANE_W-1:0] value;
    begin
      lane_term = {{(QUAD_W - LANE_W) {value[LANE_W-1]}}, value};
    end
  endfunction

  genvar quad;
  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      localparam QLO = 4 * quad * LANE_W;

      wire signed [QUAD_W-1:0] re0 = lane_term(lane_re[QLO+:LANE_W]);
      wire signed [QUAD_W-1:0] re1 = lane_term(lane_re[QLO+LANE_W+:LANE_W]);
      wire signed [QUAD_W-1:0] re2 = lane_term(lane_re[QLO+2*LANE_W+:LANE_W]);
      wire signed [QUAD_W-1:0] re3 = lane_term(lane_re[QLO+3*LANE_W+:LANE_W]);
      wire signed [QUAD_W-1:0] im0 = lane_term(lane_im[QLO+:LANE_W]);
      wire signed [QUAD_W-1:0] im1 = lane_term(lane_im[QLO+LANE_W+:LANE_W]);
      wire signed [QUAD_W-1:0] im2 = lane_term(lane_im[QLO+2*LANE_W+:LANE_W]);
      wire signed [QUAD_W-1:0] im3 = lane_term(lane_im[QLO+3*LANE_W+:LANE_W]);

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

  // Stage 7: round and saturate to the estimate for the slicer, and to X0
  wire signed [SHIFT_W-1:0] round_re = (shift_re_reg + ONE_SHIFT) >>> 1;
  wire signed [SHIFT_W-1:0] round_im = (shift_im_reg + ONE_SHIFT) >>> 1;
  reg [EST_W-1:0] x_re_reg;
  reg [EST_W-1:0] x_im_reg;
  reg signed [EST_WIDE_W-1:0] wide_re_reg;
  reg signed [EST_WIDE_W-1:0] wide_im_reg;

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

  function signed [EST_WIDE_W-1:0] sat_wide;
    input signed [SHIFT_W-1:0] value;
    begin
      if (value > $signed({{(SHIFT_W - EST_WIDE_W) {1'b0}}, WIDE_MAX})) begin
        sat_wide = WIDE_MAX;
      end else if (value < -$signed({{(SHIFT_W - EST_WIDE_W) {1'b0}}, WIDE_MAX})) begin
        sat_wide = -WIDE_MAX;
      end else begin
        sat_wide = value[EST_WIDE_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    x_re_reg    <= sat_est(round_re);
    x_im_reg    <= sat_est(round_im);
    wide_re_reg <= sat_wide(round_re);
    wide_im_reg <= sat_wide(round_im);
  end

  // Stage 8: X = sat(X0 - corr, 12), which needs 24 bits before the saturation
  wire signed [DIFF_W-1:0] corr8_re = {
    {(DIFF_W - CORR_W) {corr_re_reg[STAGE_X-1][CORR_W-1]}}, corr_re_reg[STAGE_X-1]
  };
  wire signed [DIFF_W-1:0] corr8_im = {
    {(DIFF_W - CORR_W) {corr_im_reg[STAGE_X-1][CORR_W-1]}}, corr_im_reg[STAGE_X-1]
  };
  wire signed [DIFF_W-1:0] diff_re = {
    {(DIFF_W - EST_WIDE_W) {wide_re_reg[EST_WIDE_W-1]}}, wide_re_reg
  } - corr8_re;
  wire signed [DIFF_W-1:0] diff_im = {
    {(DIFF_W - EST_WIDE_W) {wide_im_reg[EST_WIDE_W-1]}}, wide_im_reg
  } - corr8_im;
  reg [EST_W-1:0] est_re_reg;
  reg [EST_W-1:0] est_im_reg;

  always @(posedge clk) begin
    est_re_reg <= sat_est({{(SHIFT_W - DIFF_W) {diff_re[DIFF_W-1]}}, diff_re});
    est_im_reg <= sat_est({{(SHIFT_W - DIFF_W) {diff_im[DIFF_W-1]}}, diff_im});
  end

  // Stage 9: estimate out
  assign est_wr_en = ctl_valid_reg[STAGE_EST];
  assign est_wr_half = ctl_reg[STAGE_EST][CTL_HALF_BIT];
  assign est_wr_slot = ctl_reg[STAGE_EST][CTL_SLOT_LSB+:SLOT_W];
  assign est_wr_layer = ctl_reg[STAGE_EST][CTL_LAYER_LSB+:LAYER_IDX_W];
  assign est_wr_last = ctl_reg[STAGE_EST][CTL_LAST_BIT];
  assign est_wr_data = {est_im_reg, est_re_reg};

  // Stage 8: the slicer, on the estimate before the correction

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
