// Soft-symbol pipeline of gsic_soft. Each (RE, layer) goes through the TANH
// lookups, the bit-mean products p and q (on magnitudes with a sign, so each
// product is 8 x 8 bits), the axis mean and second moment, the roundings x6
// and x8, the squares of x8 and the INV_N product to the residual variance v.
// Every stage advances only on enable, so the whole pipeline stalls as one.
module gsic_soft_symbol (
    clk,
    clear,
    enable,
    cfg_prior_exp,
    in_valid,
    in_codes,
    in_qam,
    in_first,
    out_valid,
    out_x6,
    out_v,
    out_first
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BITS = 8;
  localparam AXES = 2;
  localparam CODES_W = BITS * PRIOR_W;
  localparam SHIFTED_W = 13;
  localparam PRODUCT_W = 2 * TANH_W;
  localparam ES_W = TANH_W + 1;
  localparam AM_W = 12;
  localparam A2_W = 16;
  localparam A2_SUM_W = A2_W + 1;
  localparam X8_MAG_W = 7;
  localparam SQUARE_W = 2 * X8_MAG_W + 1;
  localparam VS_W = 19;
  localparam VS_PRODUCT_W = VS_W + 16;

  input wire clk;
  input wire clear;
  input wire enable;
  input wire [PRIOR_EXP_W-1:0] cfg_prior_exp;
  input wire in_valid;
  input wire [CODES_W-1:0] in_codes;
  input wire [QAM_W-1:0] in_qam;
  input wire in_first;
  output wire out_valid;
  output wire [CPX_XBAR_W-1:0] out_x6;
  output wire [V_W-1:0] out_v;
  output wire out_first;

  // pm on magnitudes, rnd(a b, 7), which is at most 128
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [TANH_W-1:0] pm_mag;
    input [TANH_W-1:0] a;
    input [TANH_W-1:0] b;
    reg [PRODUCT_W-1:0] product;
    begin
      product = a * b + 16'd64;
      pm_mag  = product[TANH_W+6:7];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic signed [ES_W-1:0] signed_value;
    input sign;
    input [TANH_W-1:0] magnitude;
    begin
      if (sign) signed_value = -$signed({1'b0, magnitude});
      else signed_value = $signed({1'b0, magnitude});
    end
  endfunction

  // Table index, min(127, rnd(abs(c), -(e + 2)))
  function automatic [TANH_IDX_W-1:0] table_index;
    input [PRIOR_W-1:0] magnitude;
    input [PRIOR_EXP_W-1:0] exponent;
    reg [SHIFTED_W-1:0] shifted;
    begin
      case (exponent)
        3'd4: shifted = ({5'd0, magnitude} + 13'd2) >> 2;
        3'd5: shifted = ({5'd0, magnitude} + 13'd1) >> 1;
        3'd6: shifted = {5'd0, magnitude};
        3'd7: shifted = {4'd0, magnitude, 1'b0};
        3'd0: shifted = {3'd0, magnitude, 2'b00};
        3'd1: shifted = {2'd0, magnitude, 3'b000};
        3'd2: shifted = {1'd0, magnitude, 4'b0000};
        default: shifted = {magnitude, 5'b00000};
      endcase
      if (shifted > 13'd127) table_index = {TANH_IDX_W{1'b1}};
      else table_index = shifted[TANH_IDX_W-1:0];
    end
  endfunction

  integer bit_index;
  integer axis;

  // Stage 1: TANH lookups
  reg [BITS-1:0] code_sign;
  reg [BITS*PRIOR_W-1:0] code_mag;
  reg [BITS*TANH_IDX_W-1:0] index;
  wire [BITS*TANH_W-1:0] tanh_value;

  always @* begin
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
      code_sign[bit_index] = in_codes[bit_index*PRIOR_W+PRIOR_W-1];
      if (code_sign[bit_index]) begin
        code_mag[bit_index*PRIOR_W+:PRIOR_W] = ~in_codes[bit_index*PRIOR_W+:PRIOR_W] + 1'b1;
      end else begin
        code_mag[bit_index*PRIOR_W+:PRIOR_W] = in_codes[bit_index*PRIOR_W+:PRIOR_W];
      end
      index[bit_index*TANH_IDX_W+:TANH_IDX_W] =
          table_index(code_mag[bit_index*PRIOR_W+:PRIOR_W], cfg_prior_exp);
    end
  end

  genvar table_gen;
  generate
    for (table_gen = 0; table_gen < BITS; table_gen = table_gen + 1) begin : g_tanh
      gsic_soft_tanh u_tanh (
          .index(index[table_gen*TANH_IDX_W+:TANH_IDX_W]),
          .value(tanh_value[table_gen*TANH_W+:TANH_W])
      );
    end
  endgenerate

  reg                   s1_valid_reg;
  reg [       BITS-1:0] s1_sign_reg;
  reg [BITS*TANH_W-1:0] s1_mag_reg;
  reg [      QAM_W-1:0] s1_qam_reg;
  reg                   s1_first_reg;

  always @(posedge clk) begin
    if (clear) begin
      s1_valid_reg <= 1'b0;
    end else if (enable) begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s1_sign_reg  <= code_sign;
      s1_mag_reg   <= tanh_value;
      s1_qam_reg   <= in_qam;
      s1_first_reg <= in_first;
    end
  end

  // Bit b of axis a is byte 2 b + a of the layer

  // Stage 2: p1 = pm(e0, e2), q1 = pm(e2, e4), q2 = pm(e4, e6)
  reg s2_valid_reg;
  reg [BITS-1:0] s2_sign_reg;
  reg [BITS*TANH_W-1:0] s2_mag_reg;
  reg [QAM_W-1:0] s2_qam_reg;
  reg s2_first_reg;
  reg [AXES-1:0] s2_p1_sign_reg;
  reg [AXES-1:0] s2_q1_sign_reg;
  reg [AXES-1:0] s2_q2_sign_reg;
  reg [AXES*TANH_W-1:0] s2_p1_reg;
  reg [AXES*TANH_W-1:0] s2_q1_reg;
  reg [AXES*TANH_W-1:0] s2_q2_reg;

  always @(posedge clk) begin
    if (clear) begin
      s2_valid_reg <= 1'b0;
    end else if (enable) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s2_sign_reg  <= s1_sign_reg;
      s2_mag_reg   <= s1_mag_reg;
      s2_qam_reg   <= s1_qam_reg;
      s2_first_reg <= s1_first_reg;
      for (axis = 0; axis < AXES; axis = axis + 1) begin
        s2_p1_sign_reg[axis] <= s1_sign_reg[0+axis] ^ s1_sign_reg[2+axis];
        s2_q1_sign_reg[axis] <= s1_sign_reg[2+axis] ^ s1_sign_reg[4+axis];
        s2_q2_sign_reg[axis] <= s1_sign_reg[4+axis] ^ s1_sign_reg[6+axis];
        s2_p1_reg[axis*TANH_W+:TANH_W] <= pm_mag(
            s1_mag_reg[(0+axis)*TANH_W+:TANH_W], s1_mag_reg[(2+axis)*TANH_W+:TANH_W]
        );
        s2_q1_reg[axis*TANH_W+:TANH_W] <= pm_mag(
            s1_mag_reg[(2+axis)*TANH_W+:TANH_W], s1_mag_reg[(4+axis)*TANH_W+:TANH_W]
        );
        s2_q2_reg[axis*TANH_W+:TANH_W] <= pm_mag(
            s1_mag_reg[(4+axis)*TANH_W+:TANH_W], s1_mag_reg[(6+axis)*TANH_W+:TANH_W]
        );
      end
    end
  end

  // Stage 3: p2 = pm(p1, e4), q3 = pm(q1, e6)
  reg s3_valid_reg;
  reg [BITS-1:0] s3_sign_reg;
  reg [BITS*TANH_W-1:0] s3_mag_reg;
  reg [QAM_W-1:0] s3_qam_reg;
  reg s3_first_reg;
  reg [AXES-1:0] s3_p1_sign_reg;
  reg [AXES-1:0] s3_q1_sign_reg;
  reg [AXES-1:0] s3_q2_sign_reg;
  reg [AXES-1:0] s3_p2_sign_reg;
  reg [AXES-1:0] s3_q3_sign_reg;
  reg [AXES*TANH_W-1:0] s3_p1_reg;
  reg [AXES*TANH_W-1:0] s3_q1_reg;
  reg [AXES*TANH_W-1:0] s3_q2_reg;
  reg [AXES*TANH_W-1:0] s3_p2_reg;
  reg [AXES*TANH_W-1:0] s3_q3_reg;

  always @(posedge clk) begin
    if (clear) begin
      s3_valid_reg <= 1'b0;
    end else if (enable) begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s3_sign_reg    <= s2_sign_reg;
      s3_mag_reg     <= s2_mag_reg;
      s3_qam_reg     <= s2_qam_reg;
      s3_first_reg   <= s2_first_reg;
      s3_p1_sign_reg <= s2_p1_sign_reg;
      s3_q1_sign_reg <= s2_q1_sign_reg;
      s3_q2_sign_reg <= s2_q2_sign_reg;
      s3_p1_reg      <= s2_p1_reg;
      s3_q1_reg      <= s2_q1_reg;
      s3_q2_reg      <= s2_q2_reg;
      for (axis = 0; axis < AXES; axis = axis + 1) begin
        s3_p2_sign_reg[axis] <= s2_p1_sign_reg[axis] ^ s2_sign_reg[4+axis];
        s3_q3_sign_reg[axis] <= s2_q1_sign_reg[axis] ^ s2_sign_reg[6+axis];
        s3_p2_reg[axis*TANH_W+:TANH_W] <= pm_mag(
            s2_p1_reg[axis*TANH_W+:TANH_W], s2_mag_reg[(4+axis)*TANH_W+:TANH_W]
        );
        s3_q3_reg[axis*TANH_W+:TANH_W] <= pm_mag(
            s2_q1_reg[axis*TANH_W+:TANH_W], s2_mag_reg[(6+axis)*TANH_W+:TANH_W]
        );
      end
    end
  end

  // Stage 4: p3 = pm(p2, e6)
  reg s4_valid_reg;
  reg [BITS-1:0] s4_sign_reg;
  reg [BITS*TANH_W-1:0] s4_mag_reg;
  reg [QAM_W-1:0] s4_qam_reg;
  reg s4_first_reg;
  reg [AXES-1:0] s4_p1_sign_reg;
  reg [AXES-1:0] s4_q1_sign_reg;
  reg [AXES-1:0] s4_q2_sign_reg;
  reg [AXES-1:0] s4_p2_sign_reg;
  reg [AXES-1:0] s4_q3_sign_reg;
  reg [AXES-1:0] s4_p3_sign_reg;
  reg [AXES*TANH_W-1:0] s4_p1_reg;
  reg [AXES*TANH_W-1:0] s4_q1_reg;
  reg [AXES*TANH_W-1:0] s4_q2_reg;
  reg [AXES*TANH_W-1:0] s4_p2_reg;
  reg [AXES*TANH_W-1:0] s4_q3_reg;
  reg [AXES*TANH_W-1:0] s4_p3_reg;

  always @(posedge clk) begin
    if (clear) begin
      s4_valid_reg <= 1'b0;
    end else if (enable) begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s4_sign_reg    <= s3_sign_reg;
      s4_mag_reg     <= s3_mag_reg;
      s4_qam_reg     <= s3_qam_reg;
      s4_first_reg   <= s3_first_reg;
      s4_p1_sign_reg <= s3_p1_sign_reg;
      s4_q1_sign_reg <= s3_q1_sign_reg;
      s4_q2_sign_reg <= s3_q2_sign_reg;
      s4_p2_sign_reg <= s3_p2_sign_reg;
      s4_q3_sign_reg <= s3_q3_sign_reg;
      s4_p1_reg      <= s3_p1_reg;
      s4_q1_reg      <= s3_q1_reg;
      s4_q2_reg      <= s3_q2_reg;
      s4_p2_reg      <= s3_p2_reg;
      s4_q3_reg      <= s3_q3_reg;
      for (axis = 0; axis < AXES; axis = axis + 1) begin
        s4_p3_sign_reg[axis] <= s3_p2_sign_reg[axis] ^ s3_sign_reg[6+axis];
        s4_p3_reg[axis*TANH_W+:TANH_W] <= pm_mag(
            s3_p2_reg[axis*TANH_W+:TANH_W], s3_mag_reg[(6+axis)*TANH_W+:TANH_W]
        );
      end
    end
  end

  // Stage 5: axis mean am and second moment a2 on the grid
  reg signed [ES_W-1:0] e0;
  reg signed [ES_W-1:0] e2;
  reg signed [ES_W-1:0] e4;
  reg signed [ES_W-1:0] e6;
  reg signed [ES_W-1:0] p1;
  reg signed [ES_W-1:0] p2;
  reg signed [ES_W-1:0] p3;
  reg signed [ES_W-1:0] q1;
  reg signed [ES_W-1:0] q2;
  reg signed [ES_W-1:0] q3;
  reg signed [AM_W-1:0] e0_am;
  reg signed [AM_W-1:0] p1_am;
  reg signed [AM_W-1:0] p2_am;
  reg signed [AM_W-1:0] p3_am;
  reg signed [A2_W-1:0] e2_a2;
  reg signed [A2_W-1:0] e4_a2;
  reg signed [A2_W-1:0] e6_a2;
  reg signed [A2_W-1:0] q1_a2;
  reg signed [A2_W-1:0] q2_a2;
  reg signed [A2_W-1:0] q3_a2;
  reg signed [AM_W-1:0] am[0:AXES-1];
  reg signed [A2_W-1:0] a2[0:AXES-1];

  always @* begin
    for (axis = 0; axis < AXES; axis = axis + 1) begin
      e0 = signed_value(s4_sign_reg[0+axis], s4_mag_reg[(0+axis)*TANH_W+:TANH_W]);
      e2 = signed_value(s4_sign_reg[2+axis], s4_mag_reg[(2+axis)*TANH_W+:TANH_W]);
      e4 = signed_value(s4_sign_reg[4+axis], s4_mag_reg[(4+axis)*TANH_W+:TANH_W]);
      e6 = signed_value(s4_sign_reg[6+axis], s4_mag_reg[(6+axis)*TANH_W+:TANH_W]);
      p1 = signed_value(s4_p1_sign_reg[axis], s4_p1_reg[axis*TANH_W+:TANH_W]);
      p2 = signed_value(s4_p2_sign_reg[axis], s4_p2_reg[axis*TANH_W+:TANH_W]);
      p3 = signed_value(s4_p3_sign_reg[axis], s4_p3_reg[axis*TANH_W+:TANH_W]);
      q1 = signed_value(s4_q1_sign_reg[axis], s4_q1_reg[axis*TANH_W+:TANH_W]);
      q2 = signed_value(s4_q2_sign_reg[axis], s4_q2_reg[axis*TANH_W+:TANH_W]);
      q3 = signed_value(s4_q3_sign_reg[axis], s4_q3_reg[axis*TANH_W+:TANH_W]);
      e0_am = {{(AM_W - ES_W) {e0[ES_W-1]}}, e0};
      p1_am = {{(AM_W - ES_W) {p1[ES_W-1]}}, p1};
      p2_am = {{(AM_W - ES_W) {p2[ES_W-1]}}, p2};
      p3_am = {{(AM_W - ES_W) {p3[ES_W-1]}}, p3};
      e2_a2 = {{(A2_W - ES_W) {e2[ES_W-1]}}, e2};
      e4_a2 = {{(A2_W - ES_W) {e4[ES_W-1]}}, e4};
      e6_a2 = {{(A2_W - ES_W) {e6[ES_W-1]}}, e6};
      q1_a2 = {{(A2_W - ES_W) {q1[ES_W-1]}}, q1};
      q2_a2 = {{(A2_W - ES_W) {q2[ES_W-1]}}, q2};
      q3_a2 = {{(A2_W - ES_W) {q3[ES_W-1]}}, q3};
      case (s4_qam_reg)
        QAM_QPSK: begin
          am[axis] = e0_am;
          a2[axis] = 16'sd128;
        end
        QAM_16: begin
          am[axis] = (e0_am <<< 1) - p1_am;
          a2[axis] = 16'sd640 - (e2_a2 <<< 2);
        end
        QAM_64: begin
          am[axis] = (e0_am <<< 2) - (p1_am <<< 1) + p2_am;
          a2[axis] = 16'sd2688 - (e2_a2 <<< 4) - (e4_a2 <<< 2) + (q1_a2 <<< 3);
        end
        default: begin
          am[axis] = (e0_am <<< 3) - (p1_am <<< 2) + (p2_am <<< 1) - p3_am;
          a2[axis] = 16'sd10880 - (e2_a2 <<< 6) - (e4_a2 <<< 4) - (e6_a2 <<< 2) +
              (q1_a2 <<< 5) + (q2_a2 <<< 3) - (q3_a2 <<< 4);
        end
      endcase
    end
  end

  reg s5_valid_reg;
  reg [QAM_W-1:0] s5_qam_reg;
  reg s5_first_reg;
  reg signed [AM_W-1:0] s5_am_reg[0:AXES-1];
  reg signed [A2_W-1:0] s5_a2_reg[0:AXES-1];

  always @(posedge clk) begin
    if (clear) begin
      s5_valid_reg <= 1'b0;
    end else if (enable) begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s5_qam_reg   <= s4_qam_reg;
      s5_first_reg <= s4_first_reg;
      for (axis = 0; axis < AXES; axis = axis + 1) begin
        s5_am_reg[axis] <= am[axis];
        s5_a2_reg[axis] <= a2[axis];
      end
    end
  end

  // Stage 6: x6 = rndm(am, 7 - f6) and x8 = rndm(am, 7 - f8)
  reg [AM_W-1:0] am_mag;
  // abs(x6) is at most 30 and abs(x8) at most 120
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AM_W-1:0] x6_mag;
  reg [AM_W-1:0] x8_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CPX_XBAR_W-1:0] x6;
  reg [AXES*X8_MAG_W-1:0] x8;

  always @* begin
    for (axis = 0; axis < AXES; axis = axis + 1) begin
      if (s5_am_reg[axis][AM_W-1]) am_mag = -s5_am_reg[axis];
      else am_mag = s5_am_reg[axis];
      case (s5_qam_reg)
        QAM_QPSK: begin
          x6_mag = (am_mag + 12'd4) >> 3;
          x8_mag = (am_mag + 12'd1) >> 1;
        end
        QAM_16: begin
          x6_mag = (am_mag + 12'd8) >> 4;
          x8_mag = (am_mag + 12'd2) >> 2;
        end
        QAM_64: begin
          x6_mag = (am_mag + 12'd16) >> 5;
          x8_mag = (am_mag + 12'd4) >> 3;
        end
        default: begin
          x6_mag = (am_mag + 12'd32) >> 6;
          x8_mag = (am_mag + 12'd8) >> 4;
        end
      endcase
      if (s5_am_reg[axis][AM_W-1]) begin
        x6[axis*XBAR_W+:XBAR_W] = ~x6_mag[XBAR_W-1:0] + 1'b1;
      end else begin
        x6[axis*XBAR_W+:XBAR_W] = x6_mag[XBAR_W-1:0];
      end
      x8[axis*X8_MAG_W+:X8_MAG_W] = x8_mag[X8_MAG_W-1:0];
    end
  end

  reg s6_valid_reg;
  reg [QAM_W-1:0] s6_qam_reg;
  reg s6_first_reg;
  reg [CPX_XBAR_W-1:0] s6_x6_reg;
  reg [AXES*X8_MAG_W-1:0] s6_x8_reg;
  reg signed [A2_SUM_W-1:0] s6_a2_reg;

  always @(posedge clk) begin
    if (clear) begin
      s6_valid_reg <= 1'b0;
    end else if (enable) begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s6_qam_reg   <= s5_qam_reg;
      s6_first_reg <= s5_first_reg;
      s6_x6_reg    <= x6;
      s6_x8_reg    <= x8;
      s6_a2_reg    <= {s5_a2_reg[0][A2_W-1], s5_a2_reg[0]} + {s5_a2_reg[1][A2_W-1], s5_a2_reg[1]};
    end
  end

  // Stage 7: vs with F2 = max(7, 2 f8)
  wire [SQUARE_W-1:0] square_sum = s6_x8_reg[0+:X8_MAG_W] * s6_x8_reg[0+:X8_MAG_W] +
      s6_x8_reg[X8_MAG_W+:X8_MAG_W] * s6_x8_reg[X8_MAG_W+:X8_MAG_W];
  wire signed [VS_W-1:0] a2_wide = {{(VS_W - A2_SUM_W) {s6_a2_reg[A2_SUM_W-1]}}, s6_a2_reg};
  wire signed [VS_W-1:0] square_wide = $signed({{(VS_W - SQUARE_W) {1'b0}}, square_sum});
  reg signed [VS_W-1:0] vs;

  always @* begin
    case (s6_qam_reg)
      QAM_QPSK: vs = (a2_wide <<< 5) - square_wide;
      QAM_16:   vs = (a2_wide <<< 3) - square_wide;
      QAM_64:   vs = (a2_wide <<< 1) - square_wide;
      default:  vs = a2_wide - (square_wide <<< 1);
    endcase
  end

  reg s7_valid_reg;
  reg [QAM_W-1:0] s7_qam_reg;
  reg s7_first_reg;
  reg [CPX_XBAR_W-1:0] s7_x6_reg;
  reg signed [VS_W-1:0] s7_vs_reg;

  always @(posedge clk) begin
    if (clear) begin
      s7_valid_reg <= 1'b0;
    end else if (enable) begin
      s7_valid_reg <= s6_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s7_qam_reg   <= s6_qam_reg;
      s7_first_reg <= s6_first_reg;
      s7_x6_reg    <= s6_x6_reg;
      s7_vs_reg    <= vs;
    end
  end

  // Stage 8: vs INV_N in CSD digits
  wire signed [VS_PRODUCT_W-1:0] vs_wide = {{(VS_PRODUCT_W - VS_W) {s7_vs_reg[VS_W-1]}}, s7_vs_reg};
  reg signed [VS_PRODUCT_W-1:0] vs_product;

  always @* begin
    case (s7_qam_reg)
      QAM_QPSK: vs_product = vs_wide <<< 15;
      QAM_16:
      vs_product = (vs_wide <<< 13) - (vs_wide <<< 11) + (vs_wide <<< 9) - (vs_wide <<< 7) +
          (vs_wide <<< 5) - (vs_wide <<< 3) + (vs_wide <<< 1);
      QAM_64: vs_product = (vs_wide <<< 11) - (vs_wide <<< 9) + (vs_wide <<< 5) - (vs_wide <<< 3);
      default: vs_product = (vs_wide <<< 9) - (vs_wide <<< 7) + (vs_wide <<< 1);
    endcase
  end

  reg s8_valid_reg;
  reg [QAM_W-1:0] s8_qam_reg;
  reg s8_first_reg;
  reg [CPX_XBAR_W-1:0] s8_x6_reg;
  reg signed [VS_PRODUCT_W-1:0] s8_product_reg;

  always @(posedge clk) begin
    if (clear) begin
      s8_valid_reg <= 1'b0;
    end else if (enable) begin
      s8_valid_reg <= s7_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s8_qam_reg     <= s7_qam_reg;
      s8_first_reg   <= s7_first_reg;
      s8_x6_reg      <= s7_x6_reg;
      s8_product_reg <= vs_product;
    end
  end

  // Stage 9: v = satu(rnd(vs INV_N, F2 + 9), 0, 128)
  reg signed [VS_PRODUCT_W-1:0] v_wide;
  reg [V_W-1:0] v;

  always @* begin
    case (s8_qam_reg)
      QAM_QPSK: v_wide = (s8_product_reg + (35'sd1 <<< 20)) >>> 21;
      QAM_16:   v_wide = (s8_product_reg + (35'sd1 <<< 18)) >>> 19;
      QAM_64:   v_wide = (s8_product_reg + (35'sd1 <<< 16)) >>> 17;
      default:  v_wide = (s8_product_reg + (35'sd1 <<< 15)) >>> 16;
    endcase
    if (v_wide[VS_PRODUCT_W-1]) v = {V_W{1'b0}};
    else if (v_wide > 35'sd128) v = 8'd128;
    else v = v_wide[V_W-1:0];
  end

  reg s9_valid_reg;
  reg s9_first_reg;
  reg [CPX_XBAR_W-1:0] s9_x6_reg;
  reg [V_W-1:0] s9_v_reg;

  always @(posedge clk) begin
    if (clear) begin
      s9_valid_reg <= 1'b0;
    end else if (enable) begin
      s9_valid_reg <= s8_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      s9_first_reg <= s8_first_reg;
      s9_x6_reg    <= s8_x6_reg;
      s9_v_reg     <= v;
    end
  end

  assign out_valid = s9_valid_reg;
  assign out_x6    = s9_x6_reg;
  assign out_v     = s9_v_reg;
  assign out_first = s9_first_reg;

endmodule
