// Pipelined arg-min over the remaining layers' diagonals.
// The key of layer a is max(Q[a][a], 0) * 2^(2 s[a] + 2), compared exactly.
// Each tree level compares pairs in one stage and keeps the lower index on
// a tie, so the winner is the smallest key with the lowest layer index.
module gsic_order_tree #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    flush,
    start,
    remaining,
    diag,
    pexp,
    done,
    winner
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [LANES-1:0] remaining;
  input wire [LANES*COEF_W-1:0] diag;
  input wire [LANES*ENG_PEXP_W-1:0] pexp;
  output wire done;
  output wire [LAYER_IDX_W-1:0] winner;

  localparam LEVELS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam SIZE = 1 << LEVELS;
  // A key is the bit length of max(Q[a][a], 0) * 2^(2 s[a] + 2) above the
  // diagonal normalized to its top bit. Equal bit lengths put both top bits
  // at one place, so comparing the pair compares the integers exactly.
  localparam MANT_W = COEF_W - 1;
  localparam KEY_EXP_W = 7;
  localparam KEY_W = KEY_EXP_W + MANT_W;

  // Keys, masked layers get the all-ones key
  reg     [      KEY_W-1:0] key_reg   [0:SIZE-1];
  reg     [LAYER_IDX_W-1:0] index_reg [0:SIZE-1];
  reg     [       LEVELS:0] valid_reg;
  integer                   lane;

  always @(posedge clk) begin
    for (lane = 0; lane < SIZE; lane = lane + 1) begin
      index_reg[lane] <= lane[LAYER_IDX_W-1:0];
      if ((lane < LANES) && remaining[lane]) begin
        key_reg[lane] <= layer_key(diag[lane*COEF_W+:COEF_W], pexp[lane*ENG_PEXP_W+:ENG_PEXP_W]);
      end else begin
        key_reg[lane] <= {KEY_W{1'b1}};
      end
    end
  end

  function [KEY_W-1:0] layer_key;
    input [COEF_W-1:0] value;
    input [ENG_PEXP_W-1:0] exponent;
    reg [KEY_EXP_W-1:0] length;
    reg [MANT_W-1:0] mantissa;
    integer i;
    begin
      length   = {KEY_EXP_W{1'b0}};
      mantissa = {MANT_W{1'b0}};
      for (i = 0; i < MANT_W; i = i + 1) begin
        if (value[i]) begin
          length   = i[KEY_EXP_W-1:0] + 1'b1;
          mantissa = value[MANT_W-1:0] << (MANT_W - 1 - i);
        end
      end
      if (value[COEF_W-1] || (length == {KEY_EXP_W{1'b0}})) begin
        layer_key = {KEY_W{1'b0}};
      end else begin
        layer_key = {
          length + {exponent[ENG_PEXP_W-1], exponent} + {exponent[ENG_PEXP_W-1], exponent} + 7'd2,
          mantissa
        };
      end
    end
  endfunction

  // Levels of pairwise compares
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = SIZE >> level;
      // The last level's key is not needed, only its index
      /* verilator lint_off UNUSEDSIGNAL */
      reg [      KEY_W-1:0] level_key  [0:NODES-1];
      /* verilator lint_on UNUSEDSIGNAL */
      reg [LAYER_IDX_W-1:0] level_index[0:NODES-1];
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [      KEY_W-1:0] left_key;
        wire [      KEY_W-1:0] right_key;
        wire [LAYER_IDX_W-1:0] left_index;
        wire [LAYER_IDX_W-1:0] right_index;
        if (level == 1) begin : g_first
          assign left_key    = key_reg[2*node];
          assign right_key   = key_reg[2*node+1];
          assign left_index  = index_reg[2*node];
          assign right_index = index_reg[2*node+1];
        end else begin : g_inner
          assign left_key    = g_level[level-1].level_key[2*node];
          assign right_key   = g_level[level-1].level_key[2*node+1];
          assign left_index  = g_level[level-1].level_index[2*node];
          assign right_index = g_level[level-1].level_index[2*node+1];
        end
        always @(posedge clk) begin
          if (right_key < left_key) begin
            level_key[node]   <= right_key;
            level_index[node] <= right_index;
          end else begin
            level_key[node]   <= left_key;
            level_index[node] <= left_index;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {(LEVELS + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[LEVELS-1:0], start};
    end
  end

  assign done   = valid_reg[LEVELS];
  assign winner = g_level[LEVELS].level_index[0];

endmodule
