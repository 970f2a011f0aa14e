// xbar queue and slot sums of gsic_soft. The queue holds x6, v and the
// first-of-group flag of eight (RE, layer) entries for the array. When the
// array takes an entry, its v goes into the slot sum of its layer in its
// group's set. A group's first entry takes a free set, and its take waits
// (xb_valid low) while both sets are still held by groups without D sums.
module gsic_soft_queue #(
    parameter MAX_LAYERS = 16
) (
    clk,
    clear,
    cfg_layers,
    in_valid,
    in_x6,
    in_v,
    in_first,
    full,
    xb_valid,
    xb_ready,
    xb_data,
    set_free,
    sums
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = XBAR_QUEUE_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam SETS = 2;
  localparam FREE_W = 2;

  input wire clk;
  input wire clear;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire in_valid;
  input wire [CPX_XBAR_W-1:0] in_x6;
  input wire [V_W-1:0] in_v;
  input wire in_first;
  output wire full;
  output wire xb_valid;
  input wire xb_ready;
  output wire [CPX_XBAR_W-1:0] xb_data;
  input wire set_free;
  output wire [SETS*MAX_LAYERS*VSUM_W-1:0] sums;

  // Queue
  reg [CPX_XBAR_W-1:0] x6_mem[0:DEPTH-1];
  reg [V_W-1:0] v_mem[0:DEPTH-1];
  reg [DEPTH-1:0] first_mem;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg xb_valid_reg;
  reg [FREE_W-1:0] free_reg;

  wire take = xb_valid_reg && xb_ready;
  wire push = in_valid && !full;
  wire head_first = first_mem[rd_ptr_reg];
  wire take_first = take && head_first;

  wire [COUNT_W-1:0] count_left = count_reg - {{(COUNT_W - 1) {1'b0}}, take};
  wire [COUNT_W-1:0] count_next = count_left + {{(COUNT_W - 1) {1'b0}}, push};
  wire [PTR_W-1:0] rd_ptr_next = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, take};
  wire head_first_next = (count_left == {COUNT_W{1'b0}}) ? in_first : first_mem[rd_ptr_next];
  wire [FREE_W-1:0] free_next = free_reg - {{(FREE_W - 1) {1'b0}}, take_first} +
      {{(FREE_W - 1) {1'b0}}, set_free};
  wire xb_valid_next = (count_next != {COUNT_W{1'b0}}) &&
      (!head_first_next || (free_next != {FREE_W{1'b0}}));

  assign full     = (count_reg == DEPTH[COUNT_W-1:0]);
  assign xb_valid = xb_valid_reg;
  assign xb_data  = x6_mem[rd_ptr_reg];

  always @(posedge clk) begin
    if (clear) begin
      wr_ptr_reg   <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      count_reg    <= {COUNT_W{1'b0}};
      xb_valid_reg <= 1'b0;
      free_reg     <= SETS[FREE_W-1:0];
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      rd_ptr_reg   <= rd_ptr_next;
      count_reg    <= count_next;
      xb_valid_reg <= xb_valid_next;
      free_reg     <= free_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      x6_mem[wr_ptr_reg]    <= in_x6;
      v_mem[wr_ptr_reg]     <= in_v;
      first_mem[wr_ptr_reg] <= in_first;
    end
  end

  // Set and layer of each take
  reg next_set_reg;
  reg group_set_reg;
  reg [LAYER_IDX_W-1:0] layer_reg;
  wire layer_last = ({1'b0, layer_reg} == cfg_layers - 1'b1);

  always @(posedge clk) begin
    if (clear) begin
      next_set_reg  <= 1'b0;
      group_set_reg <= 1'b0;
      layer_reg     <= {LAYER_IDX_W{1'b0}};
    end else if (take) begin
      if (head_first) begin
        next_set_reg  <= !next_set_reg;
        group_set_reg <= next_set_reg;
      end
      if (layer_last) begin
        layer_reg <= {LAYER_IDX_W{1'b0}};
      end else begin
        layer_reg <= layer_reg + 1'b1;
      end
    end
  end

  // Slot sums, one cycle after the take
  reg                   add_valid_reg;
  reg                   add_first_reg;
  reg                   add_set_reg;
  reg [LAYER_IDX_W-1:0] add_layer_reg;
  reg [        V_W-1:0] add_v_reg;

  always @(posedge clk) begin
    if (clear) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      add_first_reg <= head_first;
      add_set_reg   <= head_first ? next_set_reg : group_set_reg;
      add_layer_reg <= layer_reg;
      add_v_reg     <= v_mem[rd_ptr_reg];
    end
  end

  reg [VSUM_W-1:0] sum_reg[0:SETS*MAX_LAYERS-1];
  integer slot;

  // The first entry of a group starts its set afresh
  always @(posedge clk) begin
    if (clear) begin
      for (slot = 0; slot < SETS * MAX_LAYERS; slot = slot + 1) begin
        sum_reg[slot] <= {VSUM_W{1'b0}};
      end
    end else if (add_valid_reg) begin
      for (slot = 0; slot < MAX_LAYERS; slot = slot + 1) begin
        if (add_first_reg) begin
          sum_reg[add_set_reg*MAX_LAYERS+slot] <= (slot == 0) ?
              {{(VSUM_W - V_W) {1'b0}}, add_v_reg} : {VSUM_W{1'b0}};
        end else if (add_layer_reg == slot[LAYER_IDX_W-1:0]) begin
          sum_reg[add_set_reg*MAX_LAYERS+slot] <= sum_reg[add_set_reg*MAX_LAYERS+slot] +
              {{(VSUM_W - V_W) {1'b0}}, add_v_reg};
        end
      end
    end
  end

  genvar sum_gen;
  generate
    for (sum_gen = 0; sum_gen < SETS * MAX_LAYERS; sum_gen = sum_gen + 1) begin : g_sums
      assign sums[sum_gen*VSUM_W+:VSUM_W] = sum_reg[sum_gen];
    end
  endgenerate

endmodule
