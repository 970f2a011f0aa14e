// One complex lane of the array: conj(s) * v with three real multipliers.
module gsic_array_lane (
    clk,
    s_word,
    v_word,
    dot_re,
    dot_im
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PRE_W = SAMPLE_W + 1;
  localparam PROD_W = SAMPLE_W + PRE_W;
  localparam DOT_W = PROD_W + 1;

  input wire clk;
  input wire [CPX_SAMPLE_W-1:0] s_word;
  input wire [CPX_SAMPLE_W-1:0] v_word;
  output reg signed [DOT_W-1:0] dot_re;
  output reg signed [DOT_W-1:0] dot_im;

  wire signed [SAMPLE_W-1:0] s_re = s_word[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] s_im = s_word[CPX_SAMPLE_W-1:SAMPLE_W];
  wire signed [SAMPLE_W-1:0] v_re = v_word[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] v_im = v_word[CPX_SAMPLE_W-1:SAMPLE_W];

  // Gauss form of conj(s) * v:
  //   re = v_re (s_re - s_im) + s_im (v_re + v_im)
  //   im = v_re (s_re - s_im) + s_re (v_im - v_re)
  reg signed [SAMPLE_W-1:0] a1_reg;
  reg signed [SAMPLE_W-1:0] a2_reg;
  reg signed [SAMPLE_W-1:0] a3_reg;
  reg signed [   PRE_W-1:0] b1_reg;
  reg signed [   PRE_W-1:0] b2_reg;
  reg signed [   PRE_W-1:0] b3_reg;

  always @(posedge clk) begin
    a1_reg <= v_re;
    a2_reg <= s_re;
    a3_reg <= s_im;
    b1_reg <= {s_re[SAMPLE_W-1], s_re} - {s_im[SAMPLE_W-1], s_im};
    b2_reg <= {v_im[SAMPLE_W-1], v_im} - {v_re[SAMPLE_W-1], v_re};
    b3_reg <= {v_re[SAMPLE_W-1], v_re} + {v_im[SAMPLE_W-1], v_im};
  end

  // Products
  reg signed [PROD_W-1:0] p1_reg;
  reg signed [PROD_W-1:0] p2_reg;
  reg signed [PROD_W-1:0] p3_reg;

  always @(posedge clk) begin
    p1_reg <= a1_reg * b1_reg;
    p2_reg <= a2_reg * b2_reg;
    p3_reg <= a3_reg * b3_reg;
  end

  // Combine
  always @(posedge clk) begin
    dot_re <= {p1_reg[PROD_W-1], p1_reg} + {p3_reg[PROD_W-1], p3_reg};
    dot_im <= {p1_reg[PROD_W-1], p1_reg} + {p2_reg[PROD_W-1], p2_reg};
  end

endmodule
