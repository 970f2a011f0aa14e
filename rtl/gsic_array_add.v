// Loads and the ztilde add behind the array's normalizer. Each rounded load
// of a PRB leaves the normalizer with its diagonal, and here it becomes
// lambda' = max(sigma2', rnd(lam, k)) in the load lane of its layer, or in a
// SOFT PRB whose sigma2' floor binds max(sigma2', rnd(IB, 6)), and, a cycle
// later, K = rnd(lambda' ISQRT_N, 12) per layer and PRB parity through the
// CSD multiplier. Each z result takes its x6 at the head pop, and three
// stages after the normalizer add rnd(x6 K, f6 + 6) to z' with the 18-bit
// saturation. In SIC and MMSE x6 and K are held at zero, so the stages only
// delay the write.
module gsic_array_add #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    op_soft,
    sigma2_load,
    sigma2_next,
    sigma2_bind,
    sigma2,
    load_valid,
    load_par,
    load_layer,
    load_qam,
    load_last,
    load_value,
    load_ib,
    load,
    k_clear,
    k_clear_par,
    k_ready,
    pop,
    pop_par,
    pop_layer,
    pop_qam,
    pop_x6,
    z_valid,
    z_slot,
    z_pos,
    z_last,
    z_value,
    wr_en,
    wr_slot,
    wr_pos,
    wr_last,
    wr_data
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CSD_W = GRAM_W + 18;
  localparam K_ROUND = 12;
  localparam PARITIES = 2;
  localparam LANE_SEL_W = (MAX_LAYERS > 1) ? $clog2(MAX_LAYERS) : 1;
  localparam K_ADDR_W = 1 + LANE_SEL_W;
  localparam K_ENTRIES = PARITIES << LANE_SEL_W;
  localparam PROD_W = XBAR_W + K_W + 1;
  localparam ADD_W = PROD_W - 7;
  localparam SUM_W = ADD_W + 1;
  localparam IB_SHIFT = IB_FRAC - $clog2(SIGMA2_MIN);
  localparam IB_LOAD_W = IB_W - IB_SHIFT;
  localparam [IB_W-1:0] IB_HALF = 1 << (IB_SHIFT - 1);
  localparam [GRAM_W-1:0] SIGMA2_FLOOR = SIGMA2_MIN;

  localparam signed [SUM_W-1:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire op_soft;

  // sigma2' of a PRB: sigma2_next in the cycle of sigma2_load, sigma2 from
  // the cycle after. sigma2_bind flags rnd(sigma2, k) below the floor.
  input wire sigma2_load;
  input wire [GRAM_W-1:0] sigma2_next;
  input wire sigma2_bind;
  input wire [GRAM_W-1:0] sigma2;

  // rnd(lam, k) of one layer, after sigma2_load, and IB of the same layer
  // two cycles earlier, as the load enters the normalizer
  input wire load_valid;
  input wire load_par;
  input wire [LAYER_IDX_W-1:0] load_layer;
  input wire [QAM_W-1:0] load_qam;
  input wire load_last;
  input wire [GRAM_W-1:0] load_value;
  input wire [IB_W-1:0] load_ib;
  output wire [MAX_LAYERS*GRAM_W-1:0] load;

  input wire k_clear;
  input wire k_clear_par;
  output reg [PARITIES-1:0] k_ready;

  // Head pop of a z result
  input wire pop;
  input wire pop_par;
  input wire [LAYER_IDX_W-1:0] pop_layer;
  input wire [QAM_W-1:0] pop_qam;
  input wire [CPX_XBAR_W-1:0] pop_x6;

  // The same result at the normalizer's output, two cycles after its pop
  input wire z_valid;
  input wire [SLOT_W-1:0] z_slot;
  input wire [LAYER_IDX_W-1:0] z_pos;
  input wire z_last;
  input wire [2*Z_W-1:0] z_value;

  output wire wr_en;
  output wire [SLOT_W-1:0] wr_slot;
  output wire [LAYER_IDX_W-1:0] wr_pos;
  output wire wr_last;
  output wire [ZF_W-1:0] wr_data;

  wire clear = !rst_n || flush;

  // A reduced build addresses its K and lanes with the low bits of a layer
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_layer_bits = |{load_layer, pop_layer};
  /* verilator lint_on UNUSEDSIGNAL */

  // Floor of a SOFT PRB: where it binds, sigma2' is SIGMA2_MIN and the loads
  // become max(SIGMA2_MIN, rnd(SIGMA2_MIN IB, 10)). SIGMA2_MIN is a power of
  // two, so that is a round and shift of IB, two stages that meet the load
  // at the normalizer's output.
  reg bind_reg;
  reg [IB_LOAD_W-1:0] ib_round_reg;
  reg [GRAM_W-1:0] ib_load_reg;

  // IB is at most 2^16 + 1, so the rounding add never carries out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IB_W-1:0] ib_sum = load_ib + IB_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GRAM_W-1:0] ib_wide = {{(GRAM_W - IB_LOAD_W) {1'b0}}, ib_round_reg};

  always @(posedge clk) begin
    if (clear) begin
      bind_reg <= 1'b0;
    end else if (sigma2_load) begin
      bind_reg <= op_soft && sigma2_bind;
    end
  end

  always @(posedge clk) begin
    ib_round_reg <= ib_sum[IB_W-1:IB_SHIFT];
    ib_load_reg  <= (ib_wide > SIGMA2_FLOOR) ? ib_wide : SIGMA2_FLOOR;
  end

  // lambda' per layer. sigma2_load sets every lane to sigma2', so lanes at
  // or above the job's layers hold it too, and each load then raises its
  // own lane. rnd(lam, k) is never negative.
  reg [GRAM_W-1:0] load_reg[0:MAX_LAYERS-1];
  wire [GRAM_W-1:0] lam_load = (load_value > sigma2) ? load_value : sigma2;
  wire [GRAM_W-1:0] load_max = bind_reg ? ib_load_reg : lam_load;

  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < MAX_LAYERS; lane = lane + 1) begin
      if (load_valid && (load_layer == lane[LAYER_IDX_W-1:0])) begin
        load_reg[lane] <= load_max;
      end else if (sigma2_load) begin
        load_reg[lane] <= sigma2_next;
      end
    end
  end

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < MAX_LAYERS; out_lane = out_lane + 1) begin : g_load
      assign load[out_lane*GRAM_W+:GRAM_W] = load_reg[out_lane];
    end
  endgenerate

  // K sequence: lambda' of each layer, one a cycle, through the CSD multiplier
  reg seq_valid_reg;
  reg seq_par_reg;
  reg [LANE_SEL_W-1:0] seq_lane_reg;
  reg [QAM_W-1:0] seq_qam_reg;
  reg seq_last_reg;
  reg [GRAM_W-1:0] seq_value_reg;

  always @(posedge clk) begin
    if (clear) begin
      seq_valid_reg <= 1'b0;
    end else begin
      seq_valid_reg <= load_valid;
    end
  end

  always @(posedge clk) begin
    if (load_valid) begin
      seq_par_reg   <= load_par;
      seq_lane_reg  <= load_layer[LANE_SEL_W-1:0];
      seq_qam_reg   <= load_qam;
      seq_last_reg  <= load_last;
      seq_value_reg <= load_max;
    end
  end

  wire [CSD_W-1:0] csd_product;

  gsic_order_csd #(
      .IN_W(GRAM_W),
      .SQRT(0)
  ) u_csd (
      .clk     (clk),
      .in_value(seq_value_reg),
      .qam     (seq_qam_reg),
      .product (csd_product)
  );

  reg [1:0] csd_valid_reg;
  reg [K_ADDR_W-1:0] csd_addr_reg[0:1];
  reg [1:0] csd_last_reg;

  always @(posedge clk) begin
    if (clear) begin
      csd_valid_reg <= 2'b00;
    end else begin
      csd_valid_reg <= {csd_valid_reg[0], seq_valid_reg};
    end
  end

  always @(posedge clk) begin
    csd_addr_reg[0] <= {seq_par_reg, seq_lane_reg};
    csd_last_reg[0] <= seq_last_reg;
    csd_addr_reg[1] <= csd_addr_reg[0];
    csd_last_reg[1] <= csd_last_reg[0];
  end

  // lambda' is positive and at most 2^16, so K fits 20 bits unsigned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CSD_W-1:0] k_rounded = csd_product + (1 << (K_ROUND - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire k_write = csd_valid_reg[1];
  wire [K_ADDR_W-1:0] k_write_addr = csd_addr_reg[1];

  reg [K_W-1:0] k_reg[0:K_ENTRIES-1];

  always @(posedge clk) begin
    if (k_write) begin
      k_reg[k_write_addr] <= k_rounded[K_ROUND+:K_W];
    end
  end

  // A new PRB of a parity clears its K before the sequence refills it
  always @(posedge clk) begin
    if (clear) begin
      k_ready <= {PARITIES{1'b0}};
    end else begin
      if (k_write && csd_last_reg[1]) begin
        k_ready[csd_addr_reg[1][K_ADDR_W-1]] <= 1'b1;
      end
      if (k_clear) begin
        k_ready[k_clear_par] <= 1'b0;
      end
    end
  end

  // Side pipe from the head pop: x6 and the K operand of the position
  reg [CPX_XBAR_W-1:0] a_x6_reg;
  reg [K_ADDR_W-1:0] a_k_addr_reg;
  reg [QAM_W-1:0] a_qam_reg;

  always @(posedge clk) begin
    a_x6_reg     <= (op_soft && pop) ? pop_x6 : {CPX_XBAR_W{1'b0}};
    a_k_addr_reg <= {pop_par, pop_layer[LANE_SEL_W-1:0]};
    a_qam_reg    <= pop_qam;
  end

  reg signed [XBAR_W-1:0] b_x6_re_reg;
  reg signed [XBAR_W-1:0] b_x6_im_reg;
  reg signed [K_W:0] b_k_reg;
  reg [QAM_W-1:0] b_qam_reg;

  always @(posedge clk) begin
    b_x6_re_reg <= a_x6_reg[XBAR_W-1:0];
    b_x6_im_reg <= a_x6_reg[CPX_XBAR_W-1:XBAR_W];
    b_k_reg     <= op_soft ? {1'b0, k_reg[a_k_addr_reg]} : {(K_W + 1) {1'b0}};
    b_qam_reg   <= a_qam_reg;
  end

  // Stage 1: the two products
  reg c_valid_reg;
  reg [SLOT_W-1:0] c_slot_reg;
  reg [LAYER_IDX_W-1:0] c_pos_reg;
  reg c_last_reg;
  reg [2*Z_W-1:0] c_z_reg;
  reg [CPX_XBAR_W-1:0] c_x6_reg;
  reg [QAM_W-1:0] c_qam_reg;
  reg signed [PROD_W-1:0] c_prod_re_reg;
  reg signed [PROD_W-1:0] c_prod_im_reg;

  always @(posedge clk) begin
    c_slot_reg    <= z_slot;
    c_pos_reg     <= z_pos;
    c_last_reg    <= z_last;
    c_z_reg       <= z_value;
    c_x6_reg      <= {b_x6_im_reg, b_x6_re_reg};
    c_qam_reg     <= b_qam_reg;
    c_prod_re_reg <= b_x6_re_reg * b_k_reg;
    c_prod_im_reg <= b_x6_im_reg * b_k_reg;
  end

  // Stage 2: rnd(x6 K, f6 + 6) with f6 = 4 - code
  function signed [ADD_W-1:0] round_add;
    input signed [PROD_W-1:0] product;
    input [QAM_W-1:0] qam;
    reg signed [PROD_W:0] wide;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {product[PROD_W-1], product};
      case (qam)
        QAM_QPSK: shifted = (wide + (1 <<< 9)) >>> 10;
        QAM_16:   shifted = (wide + (1 <<< 8)) >>> 9;
        QAM_64:   shifted = (wide + (1 <<< 7)) >>> 8;
        default:  shifted = (wide + (1 <<< 6)) >>> 7;
      endcase
      round_add = shifted[ADD_W-1:0];
    end
  endfunction

  reg d_valid_reg;
  reg [SLOT_W-1:0] d_slot_reg;
  reg [LAYER_IDX_W-1:0] d_pos_reg;
  reg d_last_reg;
  reg [2*Z_W-1:0] d_z_reg;
  reg [CPX_XBAR_W-1:0] d_x6_reg;
  reg signed [ADD_W-1:0] d_add_re_reg;
  reg signed [ADD_W-1:0] d_add_im_reg;

  always @(posedge clk) begin
    d_slot_reg   <= c_slot_reg;
    d_pos_reg    <= c_pos_reg;
    d_last_reg   <= c_last_reg;
    d_z_reg      <= c_z_reg;
    d_x6_reg     <= c_x6_reg;
    d_add_re_reg <= round_add(c_prod_re_reg, c_qam_reg);
    d_add_im_reg <= round_add(c_prod_im_reg, c_qam_reg);
  end

  // Stage 3: the add and the symmetric clamp to 18 bits
  function [Z_W-1:0] add_sat;
    input signed [Z_W-1:0] z;
    input signed [ADD_W-1:0] add;
    reg signed [SUM_W-1:0] sum;
    begin
      sum = $signed({{(SUM_W - Z_W) {z[Z_W-1]}}, z}) + $signed({add[ADD_W-1], add});
      if (sum > Z_MAX) begin
        add_sat = Z_MAX[Z_W-1:0];
      end else if (sum < -Z_MAX) begin
        add_sat = -Z_MAX[Z_W-1:0];
      end else begin
        add_sat = sum[Z_W-1:0];
      end
    end
  endfunction

  reg e_valid_reg;
  reg [SLOT_W-1:0] e_slot_reg;
  reg [LAYER_IDX_W-1:0] e_pos_reg;
  reg e_last_reg;
  reg [ZF_W-1:0] e_data_reg;

  wire [Z_W-1:0] tilde_re = add_sat(d_z_reg[Z_W-1:0], d_add_re_reg);
  wire [Z_W-1:0] tilde_im = add_sat(d_z_reg[2*Z_W-1:Z_W], d_add_im_reg);

  always @(posedge clk) begin
    e_slot_reg <= d_slot_reg;
    e_pos_reg  <= d_pos_reg;
    e_last_reg <= d_last_reg;
    e_data_reg <= {d_x6_reg, tilde_im, tilde_re};
  end

  always @(posedge clk) begin
    if (clear) begin
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= z_valid;
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
    end
  end

  assign wr_en   = e_valid_reg;
  assign wr_slot = e_slot_reg;
  assign wr_pos  = e_pos_reg;
  assign wr_last = e_last_reg;
  assign wr_data = e_data_reg;

endmodule
