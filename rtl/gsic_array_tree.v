// Pipelined adder tree over the lanes, two adder levels per stage.
module gsic_array_tree #(
    parameter INPUTS = 64,
    parameter IN_W   = 34
) (
    clk,
    in_data,
    sum
);

  localparam LEVELS = $clog2(INPUTS);
  localparam OUT_W = IN_W + LEVELS;

  input wire clk;
  input wire [INPUTS*IN_W-1:0] in_data;
  output wire [OUT_W-1:0] sum;

  // Level lvl holds INPUTS >> lvl sums of IN_W + lvl bits. A register
  // follows every second level and the last one.
  genvar lvl;
  genvar node;
  generate
    for (lvl = 0; lvl <= LEVELS; lvl = lvl + 1) begin : g_level
      localparam COUNT = INPUTS >> lvl;
      localparam W = IN_W + lvl;
      wire [COUNT*W-1:0] out;

      if (lvl == 0) begin : g_in
        assign out = in_data;
      end else begin : g_add
        localparam PW = W - 1;
        wire [COUNT*W-1:0] add;

        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          wire signed [PW-1:0] left = g_level[lvl-1].out[(2*node)*PW+:PW];
          wire signed [PW-1:0] right = g_level[lvl-1].out[(2*node+1)*PW+:PW];
          assign add[node*W+:W] = {left[PW-1], left} + {right[PW-1], right};
        end

        if ((lvl % 2 == 0) || (lvl == LEVELS)) begin : g_reg
          reg [COUNT*W-1:0] add_reg;
          always @(posedge clk) begin
            add_reg <= add;
          end
          assign out = add_reg;
        end else begin : g_comb
          assign out = add;
        end
      end
    end
  endgenerate

  assign sum = g_level[LEVELS].out;

endmodule
