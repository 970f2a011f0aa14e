// Ranks the layers of a Gram by their stored diagonal G'[i][i] while the
// array flushes it, for the factorization order of gsic_ldl. Each diagonal
// is compared with those already seen (larger first, the lower layer first
// on a tie), its rank is the count of layers ahead of it and every layer
// behind it moves back one place. After the last layer the ranks are
// inverted into the order. gram_done is held back until the order is final.
module gsic_array_rank #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    start,
    diag_valid,
    diag_layer,
    diag_last,
    diag_value,
    done_in,
    done_out,
    rank,
    order
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // G'[i][i] is never negative and at most 2^16
  localparam DIAG_W = GRAM_W - 1;
  localparam VEC_W = MAX_LAYERS * LAYER_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // First output of a Gram's flush (sigma2'), a cycle before its diagonal
  input wire start;

  input wire diag_valid;
  input wire [LAYER_IDX_W-1:0] diag_layer;
  input wire diag_last;
  input wire [DIAG_W-1:0] diag_value;

  // Last Gram word written, and gram_done once the order is final too
  input wire done_in;
  output wire done_out;

  output wire [VEC_W-1:0] rank;
  output wire [VEC_W-1:0] order;

  wire clear = !rst_n || flush;

  wire [VEC_W-1:0] identity;

  genvar index;
  generate
    for (index = 0; index < MAX_LAYERS; index = index + 1) begin : g_identity
      localparam [LAYER_IDX_W-1:0] LAYER = index;
      assign identity[index*LAYER_IDX_W+:LAYER_IDX_W] = LAYER;
    end
  endgenerate

  reg [DIAG_W-1:0] value_reg[0:MAX_LAYERS-1];
  reg [MAX_LAYERS-1:0] seen_reg;
  reg [VEC_W-1:0] rank_reg;
  reg [VEC_W-1:0] order_reg;

  // Stage 1: compare with every layer seen so far
  reg s1_valid_reg;
  reg s1_last_reg;
  reg [LAYER_IDX_W-1:0] s1_layer_reg;
  reg [MAX_LAYERS-1:0] s1_ahead_reg;
  reg [MAX_LAYERS-1:0] s1_behind_reg;

  reg [MAX_LAYERS-1:0] ahead;

  integer stored;
  always @(*) begin
    for (stored = 0; stored < MAX_LAYERS; stored = stored + 1) begin
      ahead[stored] = seen_reg[stored] &&
                      ((value_reg[stored] > diag_value) ||
                       ((value_reg[stored] == diag_value) &&
                        (stored[LAYER_IDX_W-1:0] < diag_layer)));
    end
  end

  // The value of the new layer is stored as it is compared
  wire [MAX_LAYERS-1:0] store;

  genvar store_lane;
  generate
    for (store_lane = 0; store_lane < MAX_LAYERS; store_lane = store_lane + 1) begin : g_store
      localparam [LAYER_IDX_W-1:0] LAYER = store_lane;
      assign store[store_lane] = diag_valid && (diag_layer == LAYER);

      always @(posedge clk) begin
        if (store[store_lane]) begin
          value_reg[store_lane] <= diag_value;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (clear || start) begin
      s1_valid_reg <= 1'b0;
      seen_reg     <= {MAX_LAYERS{1'b0}};
    end else begin
      s1_valid_reg <= diag_valid;
      seen_reg     <= seen_reg | store;
    end
  end

  always @(posedge clk) begin
    if (diag_valid) begin
      s1_last_reg   <= diag_last;
      s1_layer_reg  <= diag_layer;
      s1_ahead_reg  <= ahead;
      s1_behind_reg <= seen_reg & ~ahead;
    end
  end

  // Stage 2: the rank of the new layer, and the layers behind it move back.
  // The count adds groups of four, so its adders form a short tree and not
  // a chain of MAX_LAYERS (a multiple of four in every legal build).
  function [LAYER_IDX_W-1:0] count_ahead;
    input [MAX_LAYERS-1:0] flags;
    integer group;
    reg [2:0] group_count;
    begin
      count_ahead = {LAYER_IDX_W{1'b0}};
      for (group = 0; group < MAX_LAYERS / 4; group = group + 1) begin
        group_count = ({2'b00, flags[4*group]} + {2'b00, flags[4*group+1]}) +
                      ({2'b00, flags[4*group+2]} + {2'b00, flags[4*group+3]});
        count_ahead = count_ahead + {{(LAYER_IDX_W - 3) {1'b0}}, group_count};
      end
    end
  endfunction

  reg s2_last_reg;

  integer lane;
  always @(posedge clk) begin
    if (clear || start) begin
      s2_last_reg <= 1'b0;
      rank_reg    <= identity;
    end else begin
      s2_last_reg <= s1_valid_reg && s1_last_reg;
      for (lane = 0; lane < MAX_LAYERS; lane = lane + 1) begin
        if (s1_valid_reg && (s1_layer_reg == lane[LAYER_IDX_W-1:0])) begin
          rank_reg[lane*LAYER_IDX_W+:LAYER_IDX_W] <= count_ahead(s1_ahead_reg);
        end else if (s1_valid_reg && s1_behind_reg[lane]) begin
          rank_reg[lane*LAYER_IDX_W+:LAYER_IDX_W] <= rank_reg[lane*LAYER_IDX_W+:LAYER_IDX_W] + 1'b1;
        end
      end
    end
  end

  // Stage 3: order[rank[i]] = i. Lanes at or above the job's layers kept
  // their own rank, so they invert to their own index.
  reg [VEC_W-1:0] inverse;

  integer position;
  integer layer;
  always @(*) begin
    inverse = {VEC_W{1'b0}};
    for (position = 0; position < MAX_LAYERS; position = position + 1) begin
      for (layer = 0; layer < MAX_LAYERS; layer = layer + 1) begin
        if (rank_reg[layer*LAYER_IDX_W+:LAYER_IDX_W] == position[LAYER_IDX_W-1:0]) begin
          inverse[position*LAYER_IDX_W+:LAYER_IDX_W] =
              inverse[position*LAYER_IDX_W+:LAYER_IDX_W] | layer[LAYER_IDX_W-1:0];
        end
      end
    end
  end

  reg ranked_reg;

  always @(posedge clk) begin
    if (clear || start) begin
      order_reg  <= identity;
      ranked_reg <= 1'b0;
    end else if (s2_last_reg) begin
      order_reg  <= inverse;
      ranked_reg <= 1'b1;
    end
  end

  // gram_done: the last word written and the order final. Only a Gram of
  // one or two layers writes its last word before stage 3 ends.
  reg done_wait_reg;

  assign done_out = (done_in || done_wait_reg) && ranked_reg;

  always @(posedge clk) begin
    if (clear || start) begin
      done_wait_reg <= 1'b0;
    end else if (done_in && !ranked_reg) begin
      done_wait_reg <= 1'b1;
    end else if (done_out) begin
      done_wait_reg <= 1'b0;
    end
  end

  assign rank  = rank_reg;
  assign order = order_reg;

endmodule
