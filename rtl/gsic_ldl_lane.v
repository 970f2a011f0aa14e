// One complex MAC lane of the inverse engine, stages S1 to S7.
// The lane forms X * Y exactly with three multipliers (Gauss form, with the
// conjugates folded into the pre- and post-adders), rounds it by a per-lane
// shift, combines it with the destination word or the lane accumulator and
// saturates or finalizes the result in S7. Its position in the engine comes
// in as the constant port lane_index, so every lane is the same module and
// one layout serves them all.
module gsic_ldl_lane (
    clk,
    lane_index,
    s1_mem,
    s1_hv,
    s1_sv,
    s1_stage,
    s1_dg,
    s1_x_bcast,
    s1_x_sel,
    s1_y_sel,
    s1_y_zero,
    s1_yone_en,
    s1_yone,
    s1_yone_shift,
    s1_sub_dg,
    s1_y_masked,
    s2_x_conj,
    s2_y_conj,
    s4_x_conj,
    s4_snap_neg,
    s4_shift,
    s4_shift_lane,
    s4_dyn_shift,
    s4_pexp,
    s5_bitlen,
    s6_mode,
    s7_final,
    s7_insert,
    s7_insert_word,
    s7_diag_real,
    s7_word,
    s7_bitlen,
    s7_wide,
    s7_texp
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [3:0] lane_index;

  // S1 operands and selects
  input wire [2*COEF_W-1:0] s1_mem;
  input wire [2*COEF_W-1:0] s1_hv;
  input wire [2*COEF_W-1:0] s1_sv;
  input wire [2*COEF_W-1:0] s1_stage;
  input wire [COEF_W-1:0] s1_dg;
  input wire [2*COEF_W-1:0] s1_x_bcast;
  input wire [1:0] s1_x_sel;
  input wire [1:0] s1_y_sel;
  input wire s1_y_zero;
  input wire s1_yone_en;
  input wire [3:0] s1_yone;
  input wire [3:0] s1_yone_shift;
  input wire s1_sub_dg;
  output wire [2*COEF_W-1:0] s1_y_masked;

  // S2 and S4 sign controls, S4 shift
  input wire s2_x_conj;
  input wire s2_y_conj;
  input wire s4_x_conj;
  input wire s4_snap_neg;
  input wire [ENG_SHIFT_W-1:0] s4_shift;
  input wire [1:0] s4_shift_lane;
  input wire [ENG_SHIFT_W-1:0] s4_dyn_shift;
  input wire [ENG_PEXP_W-1:0] s4_pexp;

  // S5 probe of the exact product
  output wire [ENG_BITLEN_W-1:0] s5_bitlen;

  // S6 combine, S7 finalize
  input wire [ENG_MODE_W-1:0] s6_mode;
  input wire [ENG_FINAL_W-1:0] s7_final;
  input wire s7_insert;
  input wire [2*COEF_W-1:0] s7_insert_word;
  input wire s7_diag_real;
  output wire [2*COEF_W-1:0] s7_word;
  output wire [ENG_BITLEN_W-1:0] s7_bitlen;
  output wire [ENG_WIDE_W-1:0] s7_wide;
  output wire [ENG_PEXP_W-1:0] s7_texp;

  localparam PRE_W = COEF_W + 1;
  localparam PROD_W = COEF_W + PRE_W;
  // A snapshot holds a W sum, which stays below 2^58 (numerics, Inverse engine)
  localparam SNAP_W = 59;
  localparam POST_W = SNAP_W;
  localparam TERM_W = ENG_TERM_W;
  localparam RESULT_W = TERM_W + 1;
  localparam LANE_ACC_W = ENG_ACC_W;
  localparam AMOUNT_W = 6;
  localparam SH_W = ENG_SHIFT_W + 2;
  localparam signed [COEF_W-1:0] SAT_POS = (1 <<< (COEF_W - 1)) - 1;
  localparam signed [COEF_W-1:0] SAT_NEG = -((1 <<< (COEF_W - 1)) - 1);
  localparam signed [TERM_W-1:0] TERM_POS = {1'b0, {(TERM_W - 1) {1'b1}}};
  localparam signed [TERM_W-1:0] TERM_NEG = {1'b1, {(TERM_W - 2) {1'b0}}, 1'b1};
  localparam [COEF_W-1:0] UNIT = 18'd32768;

  function [COEF_W-1:0] sat_coef;
    input signed [LANE_ACC_W-1:0] value;
    begin
      if (value > $signed({{(LANE_ACC_W - COEF_W) {1'b0}}, SAT_POS})) begin
        sat_coef = SAT_POS;
      end else if (value < $signed({{(LANE_ACC_W - COEF_W) {1'b1}}, SAT_NEG})) begin
        sat_coef = SAT_NEG;
      end else begin
        sat_coef = value[COEF_W-1:0];
      end
    end
  endfunction

  function [ENG_BITLEN_W-1:0] bit_length;
    input [TERM_W-1:0] value;
    integer i;
    begin
      bit_length = {ENG_BITLEN_W{1'b0}};
      for (i = 0; i < TERM_W; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[ENG_BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Does x << amount leave the term range, |x| >= 2^(TERM_W - 1 - amount)?
  function left_overflow;
    input [POST_W-1:0] magnitude;
    input [AMOUNT_W-1:0] amount;
    integer i;
    begin
      left_overflow = 1'b0;
      for (i = 0; i < POST_W; i = i + 1) begin
        if (magnitude[i] && ({{(32 - AMOUNT_W) {1'b0}}, amount} >= TERM_W - 1 - i)) begin
          left_overflow = 1'b1;
        end
      end
    end
  endfunction

  // S1: operand selection and masking
  wire [2*COEF_W-1:0] y_raw = (s1_y_sel == ENG_Y_MEM) ? s1_mem :
                              (s1_y_sel == ENG_Y_HV) ? s1_hv : s1_stage;
  wire y_one = s1_yone_en && (lane_index == s1_yone);

  assign s1_y_masked = s1_y_zero ? {2 * COEF_W{1'b0}} :
      y_one ? {{COEF_W{1'b0}}, UNIT >> s1_yone_shift} : y_raw;

  reg [2*COEF_W-1:0] x_word;

  always @* begin
    case (s1_x_sel)
      ENG_X_SV_LANE: x_word = s1_sv;
      ENG_X_HV_LANE: x_word = s1_hv;
      default:       x_word = s1_x_bcast;
    endcase
  end

  reg signed [COEF_W-1:0] a_reg;
  reg signed [COEF_W-1:0] b_reg;
  reg signed [COEF_W-1:0] c_reg;
  reg signed [COEF_W-1:0] d_reg;
  reg signed [COEF_W-1:0] dest_re_s2_reg;
  reg signed [COEF_W-1:0] dest_im_s2_reg;

  always @(posedge clk) begin
    a_reg <= x_word[COEF_W-1:0];
    b_reg <= x_word[2*COEF_W-1:COEF_W];
    c_reg <= s1_y_masked[COEF_W-1:0];
    d_reg <= s1_y_masked[2*COEF_W-1:COEF_W];
    if (s1_sub_dg) begin
      dest_re_s2_reg <= s1_dg;
      dest_im_s2_reg <= {COEF_W{1'b0}};
    end else begin
      dest_re_s2_reg <= s1_mem[COEF_W-1:0];
      dest_im_s2_reg <= s1_mem[2*COEF_W-1:COEF_W];
    end
  end

  // S2: Gauss pre-adds, conj(X) flips b, conj(Y) flips d
  wire signed [ PRE_W-1:0] a_ext = {a_reg[COEF_W-1], a_reg};
  wire signed [ PRE_W-1:0] b_ext = {b_reg[COEF_W-1], b_reg};
  wire signed [ PRE_W-1:0] c_ext = {c_reg[COEF_W-1], c_reg};
  wire signed [ PRE_W-1:0] d_ext = {d_reg[COEF_W-1], d_reg};

  reg signed  [ PRE_W-1:0] sum_ab_reg;
  reg signed  [ PRE_W-1:0] sum_dc_reg;
  reg signed  [ PRE_W-1:0] sum_cd_reg;
  reg signed  [COEF_W-1:0] a_s3_reg;
  reg signed  [COEF_W-1:0] b_s3_reg;
  reg signed  [COEF_W-1:0] c_s3_reg;
  reg signed  [COEF_W-1:0] dest_re_s3_reg;
  reg signed  [COEF_W-1:0] dest_im_s3_reg;

  always @(posedge clk) begin
    sum_ab_reg     <= s2_x_conj ? a_ext - b_ext : a_ext + b_ext;
    sum_dc_reg     <= s2_y_conj ? -(d_ext + c_ext) : d_ext - c_ext;
    sum_cd_reg     <= s2_y_conj ? c_ext - d_ext : c_ext + d_ext;
    a_s3_reg       <= a_reg;
    b_s3_reg       <= b_reg;
    c_s3_reg       <= c_reg;
    dest_re_s3_reg <= dest_re_s2_reg;
    dest_im_s3_reg <= dest_im_s2_reg;
  end

  // S3: three products
  reg signed [PROD_W-1:0] t1_reg;
  reg signed [PROD_W-1:0] t2_reg;
  reg signed [PROD_W-1:0] t3_reg;
  reg signed [COEF_W-1:0] dest_re_s4_reg;
  reg signed [COEF_W-1:0] dest_im_s4_reg;

  always @(posedge clk) begin
    t1_reg         <= c_s3_reg * sum_ab_reg;
    t2_reg         <= a_s3_reg * sum_dc_reg;
    t3_reg         <= b_s3_reg * sum_cd_reg;
    dest_re_s4_reg <= dest_re_s3_reg;
    dest_im_s4_reg <= dest_im_s3_reg;
  end

  // S4: post-adds and the lane's shift
  wire signed [POST_W-1:0] t1_ext = {{(POST_W - PROD_W) {t1_reg[PROD_W-1]}}, t1_reg};
  wire signed [POST_W-1:0] t2_ext = {{(POST_W - PROD_W) {t2_reg[PROD_W-1]}}, t2_reg};
  wire signed [POST_W-1:0] t3_ext = {{(POST_W - PROD_W) {t3_reg[PROD_W-1]}}, t3_reg};
  wire signed [SH_W-1:0] pexp_ext = {{(SH_W - ENG_PEXP_W) {s4_pexp[ENG_PEXP_W-1]}}, s4_pexp};
  wire signed [SH_W-1:0] base_ext = {{(SH_W - ENG_SHIFT_W) {s4_shift[ENG_SHIFT_W-1]}}, s4_shift};
  wire signed [SH_W-1:0] dyn_ext = {
    {(SH_W - ENG_SHIFT_W) {s4_dyn_shift[ENG_SHIFT_W-1]}}, s4_dyn_shift
  };

  reg signed [POST_W-1:0] prod_re_reg;
  reg signed [POST_W-1:0] prod_im_reg;
  reg signed [SH_W-1:0] shift_reg;
  reg signed [COEF_W-1:0] dest_re_s5_reg;
  reg signed [COEF_W-1:0] dest_im_s5_reg;

  // The snapshot of a finished accumulator re-enters here, negated
  reg signed [SNAP_W-1:0] snap_re_reg;
  reg signed [SNAP_W-1:0] snap_im_reg;

  always @(posedge clk) begin
    if (s4_snap_neg) begin
      prod_re_reg <= -snap_re_reg;
      prod_im_reg <= -snap_im_reg;
    end else begin
      prod_re_reg <= s4_x_conj ? t1_ext + t3_ext : t1_ext - t3_ext;
      prod_im_reg <= t1_ext + t2_ext;
    end
    case (s4_shift_lane)
      ENG_SH_PLUS:  shift_reg <= base_ext + pexp_ext;
      ENG_SH_MINUS: shift_reg <= base_ext - pexp_ext;
      ENG_SH_DYN:   shift_reg <= dyn_ext;
      default:      shift_reg <= base_ext;
    endcase
    dest_re_s5_reg <= dest_re_s4_reg;
    dest_im_s5_reg <= dest_im_s4_reg;
  end

  // S5: bit length of the exact product for the lane maximum
  wire [POST_W-1:0] prod_re_magnitude = prod_re_reg[POST_W-1] ? -prod_re_reg : prod_re_reg;
  wire [POST_W-1:0] prod_im_magnitude = prod_im_reg[POST_W-1] ? -prod_im_reg : prod_im_reg;
  wire [TERM_W-1:0] prod_magnitude = {
    {(TERM_W - POST_W) {1'b0}}, prod_re_magnitude | prod_im_magnitude
  };

  assign s5_bitlen = bit_length(prod_magnitude);

  // S5: shift, right by shift-1 (rounded in S6) or left by -shift. A left
  // shift saturates the term to TERM_W bits, and amounts past the term
  // width are clamped, which changes no result.
  wire signed [TERM_W-1:0] prod_re_wide = {
    {(TERM_W - POST_W) {prod_re_reg[POST_W-1]}}, prod_re_reg
  };
  wire signed [TERM_W-1:0] prod_im_wide = {
    {(TERM_W - POST_W) {prod_im_reg[POST_W-1]}}, prod_im_reg
  };
  localparam signed [SH_W-1:0] AMOUNT_TOP = (1 <<< AMOUNT_W) - 1;
  wire shift_right = (shift_reg > 0);
  wire signed [SH_W-1:0] right_raw = shift_reg - 1'b1;
  wire signed [SH_W-1:0] left_raw = -shift_reg;
  wire [AMOUNT_W-1:0] right_amount = (right_raw > AMOUNT_TOP) ?
      AMOUNT_TOP[AMOUNT_W-1:0] : right_raw[AMOUNT_W-1:0];
  wire [AMOUNT_W-1:0] left_amount = (left_raw > AMOUNT_TOP) ?
      AMOUNT_TOP[AMOUNT_W-1:0] : left_raw[AMOUNT_W-1:0];
  wire left_over_re = left_overflow(prod_re_magnitude, left_amount);
  wire left_over_im = left_overflow(prod_im_magnitude, left_amount);

  reg signed [TERM_W-1:0] shifted_re_reg;
  reg signed [TERM_W-1:0] shifted_im_reg;
  reg round_reg;
  reg signed [COEF_W-1:0] dest_re_s6_reg;
  reg signed [COEF_W-1:0] dest_im_s6_reg;

  always @(posedge clk) begin
    if (shift_right) begin
      shifted_re_reg <= prod_re_wide >>> right_amount;
      shifted_im_reg <= prod_im_wide >>> right_amount;
    end else begin
      if (left_over_re) begin
        shifted_re_reg <= prod_re_reg[POST_W-1] ? TERM_NEG : TERM_POS;
      end else begin
        shifted_re_reg <= prod_re_wide <<< left_amount;
      end
      if (left_over_im) begin
        shifted_im_reg <= prod_im_reg[POST_W-1] ? TERM_NEG : TERM_POS;
      end else begin
        shifted_im_reg <= prod_im_wide <<< left_amount;
      end
    end
    round_reg      <= shift_right;
    dest_re_s6_reg <= dest_re_s5_reg;
    dest_im_s6_reg <= dest_im_s5_reg;
  end

  // S6: round half up, then combine. Rounding adds the bit shifted out last,
  // so no carry chain runs ahead of the combine.
  wire signed [TERM_W-1:0] half_re = shifted_re_reg >>> 1;
  wire signed [TERM_W-1:0] half_im = shifted_im_reg >>> 1;
  wire signed [TERM_W-1:0] rounded_re = round_reg ? half_re + $signed(
      {{(TERM_W - 1) {1'b0}}, shifted_re_reg[0]}
  ) : shifted_re_reg;
  wire signed [TERM_W-1:0] rounded_im = round_reg ? half_im + $signed(
      {{(TERM_W - 1) {1'b0}}, shifted_im_reg[0]}
  ) : shifted_im_reg;
  wire signed [RESULT_W-1:0] rounded_re_ext = {rounded_re[TERM_W-1], rounded_re};
  wire signed [RESULT_W-1:0] rounded_im_ext = {rounded_im[TERM_W-1], rounded_im};
  wire signed [RESULT_W-1:0] dest_re_ext = {
    {(RESULT_W - COEF_W) {dest_re_s6_reg[COEF_W-1]}}, dest_re_s6_reg
  };
  wire signed [RESULT_W-1:0] dest_im_ext = {
    {(RESULT_W - COEF_W) {dest_im_s6_reg[COEF_W-1]}}, dest_im_s6_reg
  };
  wire signed [TERM_W-1:0] negated_re = -rounded_re;
  wire signed [TERM_W-1:0] negated_im = -rounded_im;
  wire signed [LANE_ACC_W-1:0] term_re_acc = {
    {(LANE_ACC_W - TERM_W) {rounded_re[TERM_W-1]}}, rounded_re
  };
  wire signed [LANE_ACC_W-1:0] term_im_acc = {
    {(LANE_ACC_W - TERM_W) {rounded_im[TERM_W-1]}}, rounded_im
  };

  reg signed [RESULT_W-1:0] result_re_reg;
  reg signed [RESULT_W-1:0] result_im_reg;
  reg [TERM_W-1:0] magnitude_reg;
  reg signed [LANE_ACC_W-1:0] acc_re_reg;
  reg signed [LANE_ACC_W-1:0] acc_im_reg;

  always @(posedge clk) begin
    case (s6_mode)
      ENG_MODE_SUB_MEM: begin
        result_re_reg <= dest_re_ext - rounded_re_ext;
        result_im_reg <= dest_im_ext - rounded_im_ext;
      end
      ENG_MODE_SUB_DG: begin
        result_re_reg <= dest_re_ext - rounded_re_ext;
        result_im_reg <= {RESULT_W{1'b0}};
      end
      ENG_MODE_NEG: begin
        result_re_reg <= -rounded_re_ext;
        result_im_reg <= -rounded_im_ext;
      end
      default: begin
        result_re_reg <= rounded_re_ext;
        result_im_reg <= rounded_im_ext;
      end
    endcase
    // a term is at least -(2^63 - 1), so its negation fits
    magnitude_reg <= (rounded_re[TERM_W-1] ? negated_re : rounded_re) |
                     (rounded_im[TERM_W-1] ? negated_im : rounded_im);
    if (s6_mode == ENG_MODE_ACC_FIRST) begin
      acc_re_reg <= term_re_acc;
      acc_im_reg <= term_im_acc;
    end else if (s6_mode == ENG_MODE_ACC_NEXT) begin
      acc_re_reg <= acc_re_reg + term_re_acc;
      acc_im_reg <= acc_im_reg + term_im_acc;
    end
  end

  // S7: saturate or finalize the accumulator
  localparam signed [LANE_ACC_W-1:0] GUARD_HALF = 1 <<< (P_GUARD - 1);
  wire signed [LANE_ACC_W-1:0] guard_re = (acc_re_reg + GUARD_HALF) >>> P_GUARD;
  wire signed [LANE_ACC_W-1:0] guard_im = (acc_im_reg + GUARD_HALF) >>> P_GUARD;
  wire signed [LANE_ACC_W-1:0] result_re_acc = {
    {(LANE_ACC_W - RESULT_W) {result_re_reg[RESULT_W-1]}}, result_re_reg
  };
  wire signed [LANE_ACC_W-1:0] result_im_acc = {
    {(LANE_ACC_W - RESULT_W) {result_im_reg[RESULT_W-1]}}, result_im_reg
  };

  // A W sum, the only one a snapshot takes, fits SNAP_W bits
  wire [SNAP_W-1:0] snap_re_magnitude = acc_re_reg[SNAP_W-1] ? -acc_re_reg[SNAP_W-1:0] :
                                                               acc_re_reg[SNAP_W-1:0];
  wire [SNAP_W-1:0] snap_im_magnitude = acc_im_reg[SNAP_W-1] ? -acc_im_reg[SNAP_W-1:0] :
                                                               acc_im_reg[SNAP_W-1:0];
  wire [ENG_BITLEN_W-1:0] snap_bits = bit_length(
      {{(TERM_W - SNAP_W) {1'b0}}, snap_re_magnitude | snap_im_magnitude}
  );
  wire [ENG_BITLEN_W-1:0] term_bits = bit_length(magnitude_reg);

  // T is never negative. min(T_CAP, T) has the bit length min(63, bitlen(T)).
  wire t_capped = |acc_re_reg[LANE_ACC_W-1:ENG_TEXP_BITS_MAX];
  wire [ENG_BITLEN_W-1:0] t_bits = t_capped ? ENG_TEXP_BITS_MAX[ENG_BITLEN_W-1:0] : bit_length(
      {{(TERM_W - ENG_TEXP_BITS_MAX) {1'b0}}, acc_re_reg[ENG_TEXP_BITS_MAX-1:0]}
  );
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ENG_BITLEN_W:0] texp_twice = $signed({1'b0, t_bits}) - 7'sd12;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (s7_final == ENG_FINAL_SNAP) begin
      snap_re_reg <= acc_re_reg[SNAP_W-1:0];
      snap_im_reg <= acc_im_reg[SNAP_W-1:0];
    end
  end

  reg [COEF_W-1:0] word_re;
  reg [COEF_W-1:0] word_im;

  always @* begin
    if (s7_final == ENG_FINAL_GUARD) begin
      word_re = sat_coef(guard_re);
      word_im = sat_coef(guard_im);
    end else begin
      word_re = sat_coef(result_re_acc);
      word_im = sat_coef(result_im_acc);
    end
    if (s7_diag_real) begin
      word_im = {COEF_W{1'b0}};
    end
  end

  assign s7_word   = s7_insert ? s7_insert_word : {word_im, word_re};
  assign s7_bitlen = (s7_final == ENG_FINAL_SNAP) ? snap_bits : term_bits;
  // E, the only wide response, stays below 2^51 (numerics, Ordering and stages)
  assign s7_wide   = result_re_reg[ENG_WIDE_W-1:0];
  // floor((bitlen - 12) / 2) is the difference without its bit 0
  assign s7_texp   = texp_twice[ENG_PEXP_W:1];

endmodule
