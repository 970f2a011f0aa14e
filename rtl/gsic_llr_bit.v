// One LLR byte of the demapper. Each bit's max-log metric is a slope times
// the estimate plus an offset on one piece of the axis, so the LLR is
// a * (c x) - 64 * h * c with small integers a and h taken from the piece the
// estimate falls in. BIT_SLOT is the bit's place on its axis (0 for b0/b1,
// 1 for b2/b3 and so on).
module gsic_llr_bit #(
    parameter BIT_SLOT = 0
) (
    clk,
    x_s1,
    qam_s1,
    scale_s4,
    prod_s5,
    llr_s7
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PROD_W = LLR_SCALE_W + EST_W;
  localparam SLOPE_W = 4;
  localparam OFFSET_W = 5;
  localparam PIECE_W = 3;
  localparam BIN_W = EST_W - EST_FRAC - 1;
  localparam TERM_W = PROD_W + SLOPE_W;
  localparam HC_W = LLR_SCALE_W + OFFSET_W;
  localparam Y_W = HC_W + 1;
  localparam OFFSET_SHIFT = 6;
  localparam PRE_W = TERM_W + 1;
  localparam ROUND_SHIFT = 11;
  localparam ROUND_W = PRE_W - ROUND_SHIFT + 1;
  localparam signed [ROUND_W-1:0] ONE_ROUND = 1;
  localparam signed [ROUND_W-1:0] LLR_LIMIT = (1 << (LLR_W - 1)) - 1;

  input wire clk;
  input wire [EST_W-1:0] x_s1;
  input wire [QAM_W-1:0] qam_s1;
  input wire [LLR_SCALE_W-1:0] scale_s4;
  input wire [PROD_W-1:0] prod_s5;
  output wire [LLR_W-1:0] llr_s7;

  // Piece of the folded axis: |x| in [2k, 2k + 2) on the grid, clipped at the
  // outermost level of the modulation
  wire x_neg = x_s1[EST_W-1];
  wire [BIN_W-1:0] bin = x_s1[EST_W-1:EST_FRAC+1];
  wire [BIN_W-1:0] fold = x_neg ? ~bin : bin;
  reg [PIECE_W-1:0] piece_top;
  wire [PIECE_W-1:0] piece = (fold > {{(BIN_W - PIECE_W) {1'b0}}, piece_top}) ? piece_top : fold[PIECE_W-1:0];

  always @* begin
    case (qam_s1)
      QAM_QPSK: piece_top = 3'd0;
      QAM_16:   piece_top = 3'd1;
      QAM_64:   piece_top = 3'd3;
      default:  piece_top = 3'd7;
    endcase
  end

  // Slope a and half offset h of the metric a x - 64 h on the positive half
  // axis: {a sign, |a|, h sign, |h|}
  reg [SLOPE_W+OFFSET_W+1:0] coef;

  always @* begin
    coef = {1'b0, 4'd0, 1'b0, 5'd0};
    case (BIT_SLOT)
      0: begin
        case (piece)
          3'd0: coef = {1'b0, 4'd1, 1'b0, 5'd0};
          3'd1: coef = {1'b0, 4'd2, 1'b0, 5'd1};
          3'd2: coef = {1'b0, 4'd3, 1'b0, 5'd3};
          3'd3: coef = {1'b0, 4'd4, 1'b0, 5'd6};
          3'd4: coef = {1'b0, 4'd5, 1'b0, 5'd10};
          3'd5: coef = {1'b0, 4'd6, 1'b0, 5'd15};
          3'd6: coef = {1'b0, 4'd7, 1'b0, 5'd21};
          default: coef = {1'b0, 4'd8, 1'b0, 5'd28};
        endcase
      end
      1: begin
        case ({
          qam_s1, piece
        })
          {QAM_16, 3'd0}, {QAM_16, 3'd1} : coef = {1'b1, 4'd1, 1'b1, 5'd1};
          {QAM_64, 3'd0} : coef = {1'b1, 4'd2, 1'b1, 5'd3};
          {QAM_64, 3'd1}, {QAM_64, 3'd2} : coef = {1'b1, 4'd1, 1'b1, 5'd2};
          {QAM_64, 3'd3} : coef = {1'b1, 4'd2, 1'b1, 5'd5};
          {QAM_256, 3'd0} : coef = {1'b1, 4'd4, 1'b1, 5'd10};
          {QAM_256, 3'd1} : coef = {1'b1, 4'd3, 1'b1, 5'd9};
          {QAM_256, 3'd2} : coef = {1'b1, 4'd2, 1'b1, 5'd7};
          {QAM_256, 3'd3}, {QAM_256, 3'd4} : coef = {1'b1, 4'd1, 1'b1, 5'd4};
          {QAM_256, 3'd5} : coef = {1'b1, 4'd2, 1'b1, 5'd9};
          {QAM_256, 3'd6} : coef = {1'b1, 4'd3, 1'b1, 5'd15};
          {QAM_256, 3'd7} : coef = {1'b1, 4'd4, 1'b1, 5'd22};
          default: coef = {1'b0, 4'd0, 1'b0, 5'd0};
        endcase
      end
      2: begin
        case ({
          qam_s1, piece
        })
          {QAM_64, 3'd0}, {QAM_64, 3'd1} : coef = {1'b0, 4'd1, 1'b0, 5'd1};
          {QAM_64, 3'd2}, {QAM_64, 3'd3} : coef = {1'b1, 4'd1, 1'b1, 5'd3};
          {QAM_256, 3'd0} : coef = {1'b0, 4'd2, 1'b0, 5'd3};
          {QAM_256, 3'd1}, {QAM_256, 3'd2} : coef = {1'b0, 4'd1, 1'b0, 5'd2};
          {QAM_256, 3'd3} : coef = {1'b0, 4'd2, 1'b0, 5'd5};
          {QAM_256, 3'd4} : coef = {1'b1, 4'd2, 1'b1, 5'd11};
          {QAM_256, 3'd5}, {QAM_256, 3'd6} : coef = {1'b1, 4'd1, 1'b1, 5'd6};
          {QAM_256, 3'd7} : coef = {1'b1, 4'd2, 1'b1, 5'd13};
          default: coef = {1'b0, 4'd0, 1'b0, 5'd0};
        endcase
      end
      default: begin
        case ({
          qam_s1, piece
        })
          {QAM_256, 3'd0}, {QAM_256, 3'd1} : coef = {1'b0, 4'd1, 1'b0, 5'd1};
          {QAM_256, 3'd2}, {QAM_256, 3'd3} : coef = {1'b1, 4'd1, 1'b1, 5'd3};
          {QAM_256, 3'd4}, {QAM_256, 3'd5} : coef = {1'b0, 4'd1, 1'b0, 5'd5};
          {QAM_256, 3'd6}, {QAM_256, 3'd7} : coef = {1'b1, 4'd1, 1'b1, 5'd7};
          default: coef = {1'b0, 4'd0, 1'b0, 5'd0};
        endcase
      end
    endcase
  end

  // A negative estimate mirrors the piece. The metric of b0 and b1 is odd in x,
  // so the offset changes sign, and every other bit is even in x, so the
  // slope changes sign instead.
  wire slope_neg_fold = coef[SLOPE_W+OFFSET_W+1];
  wire offset_neg_fold = coef[OFFSET_W];
  wire slope_neg = (BIT_SLOT == 0) ? slope_neg_fold : (slope_neg_fold ^ x_neg);
  wire offset_neg = (BIT_SLOT == 0) ? (offset_neg_fold ^ x_neg) : offset_neg_fold;

  // Carry the slope and offset to the product stages
  reg slope_neg_s2_reg;
  reg slope_neg_s3_reg;
  reg slope_neg_s4_reg;
  reg slope_neg_s5_reg;
  reg slope_neg_s6_reg;
  reg [SLOPE_W-1:0] slope_s2_reg;
  reg [SLOPE_W-1:0] slope_s3_reg;
  reg [SLOPE_W-1:0] slope_s4_reg;
  reg [SLOPE_W-1:0] slope_s5_reg;
  reg offset_neg_s2_reg;
  reg offset_neg_s3_reg;
  reg offset_neg_s4_reg;
  reg offset_neg_s5_reg;
  reg [OFFSET_W-1:0] offset_s2_reg;
  reg [OFFSET_W-1:0] offset_s3_reg;
  reg [OFFSET_W-1:0] offset_s4_reg;

  always @(posedge clk) begin
    slope_neg_s2_reg  <= slope_neg;
    slope_s2_reg      <= coef[OFFSET_W+1+:SLOPE_W];
    offset_neg_s2_reg <= offset_neg;
    offset_s2_reg     <= coef[OFFSET_W-1:0];
    slope_neg_s3_reg  <= slope_neg_s2_reg;
    slope_s3_reg      <= slope_s2_reg;
    offset_neg_s3_reg <= offset_neg_s2_reg;
    offset_s3_reg     <= offset_s2_reg;
    slope_neg_s4_reg  <= slope_neg_s3_reg;
    slope_s4_reg      <= slope_s3_reg;
    offset_neg_s4_reg <= offset_neg_s3_reg;
    offset_s4_reg     <= offset_s3_reg;
    slope_neg_s5_reg  <= slope_neg_s4_reg;
    slope_s5_reg      <= slope_s4_reg;
    offset_neg_s5_reg <= offset_neg_s4_reg;
    slope_neg_s6_reg  <= slope_neg_s5_reg;
  end

  // Stage 4: |h| c as shifted copies of c
  wire [HC_W-1:0] scale_wide = {{OFFSET_W{1'b0}}, scale_s4};
  reg  [HC_W-1:0] hc_low_s5_reg;
  reg  [HC_W-1:0] hc_high_s5_reg;

  always @(posedge clk) begin
    hc_low_s5_reg <= ((offset_s4_reg[0] ? scale_wide : {HC_W{1'b0}}) +
                      (offset_s4_reg[1] ? (scale_wide << 1) : {HC_W{1'b0}})) +
                     ((offset_s4_reg[2] ? (scale_wide << 2) : {HC_W{1'b0}}) +
                      (offset_s4_reg[3] ? (scale_wide << 3) : {HC_W{1'b0}}));
    hc_high_s5_reg <= offset_s4_reg[4] ? (scale_wide << 4) : {HC_W{1'b0}};
  end

  // Stage 5: |a| c x as shifted copies of the product, and the signed offset
  wire signed [TERM_W-1:0] prod_wide = {{SLOPE_W{prod_s5[PROD_W-1]}}, prod_s5};
  wire signed [TERM_W-1:0] zero_term = {TERM_W{1'b0}};
  wire [Y_W-1:0] hc_sum = {1'b0, hc_low_s5_reg} + {1'b0, hc_high_s5_reg};
  reg signed [TERM_W-1:0] slope_term_s6_reg;
  reg signed [Y_W-1:0] offset_term_s6_reg;

  always @(posedge clk) begin
    slope_term_s6_reg <= ((slope_s5_reg[0] ? prod_wide : zero_term) +
                          (slope_s5_reg[1] ? (prod_wide <<< 1) : zero_term)) +
                         ((slope_s5_reg[2] ? (prod_wide <<< 2) : zero_term) +
                          (slope_s5_reg[3] ? (prod_wide <<< 3) : zero_term));
    offset_term_s6_reg <= offset_neg_s5_reg ? hc_sum : -hc_sum;
  end

  // Stage 6: a c x - 64 h c
  wire signed [PRE_W-1:0] slope_pre = {slope_term_s6_reg[TERM_W-1], slope_term_s6_reg};
  wire signed [PRE_W-1:0] offset_pre = {
    {(PRE_W - Y_W - OFFSET_SHIFT) {offset_term_s6_reg[Y_W-1]}},
    offset_term_s6_reg,
    {OFFSET_SHIFT{1'b0}}
  };
  reg signed [PRE_W-1:0] pre_s7_reg;

  always @(posedge clk) begin
    pre_s7_reg <= (slope_neg_s6_reg ? -slope_pre : slope_pre) + offset_pre;
  end

  // Stage 7: round by 11 bits and saturate to +-127
  // The ten bits below the rounding point only feed the round-half-up
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  PRE_W-1:0] pre = pre_s7_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] half_up = pre[PRE_W-1:ROUND_SHIFT-1] + ONE_ROUND;
  wire signed [ROUND_W-1:0] rounded = half_up >>> 1;

  assign llr_s7 = (rounded > LLR_LIMIT) ? LLR_LIMIT[LLR_W-1:0] :
                  (rounded < -LLR_LIMIT) ? -LLR_LIMIT[LLR_W-1:0] : rounded[LLR_W-1:0];

endmodule
