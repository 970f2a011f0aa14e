// Shift, round half up and saturate one raw array value, two stages.
// The amount is the rnd() shift plus 15, so -15 to 25 becomes 0 to 40.
module gsic_array_norm (
    clk,
    in_value,
    in_amount,
    in_narrow,
    out_value
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_W = (GRAM_W > Z_W) ? GRAM_W : Z_W;
  localparam EXT_W = ACC_W + 16;
  localparam KEEP_W = OUT_W + 2;

  localparam signed [KEEP_W:0] GRAM_MAX = (1 <<< (GRAM_W - 1)) - 1;
  localparam signed [KEEP_W:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;
  localparam signed [KEEP_W:0] ROUND_ONE = 1;

  input wire clk;
  input wire [ACC_W-1:0] in_value;
  input wire [5:0] in_amount;
  // Saturate to Z_W instead of GRAM_W
  input wire in_narrow;
  output reg signed [OUT_W-1:0] out_value;

  // Stage 1: w = floor(x / 2^(s-1)), kept to KEEP_W bits plus a fit flag.
  // Shifting x << 16 right by s + 15 covers the left shifts of s <= 0.
  wire signed [EXT_W-1:0] extended = $signed({in_value, 16'd0});
  wire signed [EXT_W-1:0] shifted = extended >>> in_amount;
  wire upper_same = (shifted[EXT_W-1:KEEP_W-1] == {(EXT_W - KEEP_W + 1) {1'b0}}) ||
                    (shifted[EXT_W-1:KEEP_W-1] == {(EXT_W - KEEP_W + 1) {1'b1}});

  reg signed [KEEP_W-1:0] kept_reg;
  reg fit_reg;
  reg negative_reg;
  reg narrow_reg;

  always @(posedge clk) begin
    kept_reg     <= shifted[KEEP_W-1:0];
    fit_reg      <= upper_same;
    negative_reg <= shifted[EXT_W-1];
    narrow_reg   <= in_narrow;
  end

  // Stage 2: (w + 1) >> 1, then the symmetric clamp
  // One bit wider, so that the top fitting value cannot wrap on the + 1
  wire signed [KEEP_W:0] kept_wide = {kept_reg[KEEP_W-1], kept_reg};
  wire signed [KEEP_W:0] rounded = (kept_wide + ROUND_ONE) >>> 1;
  wire signed [KEEP_W:0] limit = narrow_reg ? Z_MAX : GRAM_MAX;

  // After the clamp the top bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [KEEP_W:0] clamped;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    if (!fit_reg) begin
      clamped = negative_reg ? -limit : limit;
    end else if (rounded > limit) begin
      clamped = limit;
    end else if (rounded < -limit) begin
      clamped = -limit;
    end else begin
      clamped = rounded;
    end
  end

  always @(posedge clk) begin
    out_value <= clamped[OUT_W-1:0];
  end

endmodule
