// Constant multiplier for sqrt(N) (SQRT = 1) or 1/sqrt(N) (SQRT = 0) of the
// modulation qam, built from canonic-signed-digit strings. The digits are
// split into two halves summed in the first stage, and the second stage adds
// the halves.
module gsic_order_csd #(
    parameter IN_W = 18,
    parameter SQRT = 0
) (
    clk,
    in_value,
    qam,
    product
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OUT_W = IN_W + 18;

  input wire clk;
  input wire [IN_W-1:0] in_value;
  input wire [1:0] qam;
  output wire [OUT_W-1:0] product;


  wire signed [OUT_W-1:0] x = $signed({{(OUT_W - IN_W) {in_value[IN_W-1]}}, in_value});

  reg signed  [OUT_W-1:0] upper;
  reg signed  [OUT_W-1:0] lower;
  reg signed  [OUT_W-1:0] upper_reg;
  reg signed  [OUT_W-1:0] lower_reg;

  always @* begin
    if (SQRT != 0) begin
      case (qam)
        QAM_QPSK: begin
          upper = (x <<< 13) - (x <<< 11) - (x <<< 9);
          lower = (x <<< 7) + (x <<< 5) + x;
        end
        QAM_16: begin
          upper = (x <<< 14) - (x <<< 12) + (x <<< 9) + (x <<< 7);
          lower = (x <<< 5) - (x <<< 3) + x;
        end
        QAM_64: begin
          upper = (x <<< 15) - (x <<< 13) + (x <<< 11);
          lower = -(x <<< 6) - (x <<< 4) + x;
        end
        default: begin
          upper = (x <<< 16) - (x <<< 14) + (x <<< 12) + (x <<< 7);
          lower = (x <<< 5) - (x <<< 2) + x;
        end
      endcase
    end else begin
      case (qam)
        QAM_QPSK: begin
          upper = (x <<< 16) - (x <<< 14) - (x <<< 12) + (x <<< 10);
          lower = (x <<< 8) + (x <<< 2) + x;
        end
        QAM_16: begin
          upper = (x <<< 14) + (x <<< 12) + (x <<< 8);
          lower = (x <<< 2) - (x <<< 4);
        end
        QAM_64: begin
          upper = (x <<< 13) + (x <<< 11);
          lower = -(x <<< 7);
        end
        default: begin
          upper = (x <<< 12) + (x <<< 10) - (x <<< 7);
          lower = (x <<< 5) + (x <<< 1);
        end
      endcase
    end
  end

  reg signed [OUT_W-1:0] product_reg;

  always @(posedge clk) begin
    upper_reg   <= upper;
    lower_reg   <= lower;
    product_reg <= upper_reg + lower_reg;
  end

  assign product = product_reg;

endmodule
