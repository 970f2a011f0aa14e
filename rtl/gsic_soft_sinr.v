// Reciprocal port, shared multiplier and LLR scales of gsic_soft. One
// request register serves the D values of the group scales and the vc of
// the loads, D first. A D request is made only with room for its answer in
// the holding FIFO, because gsic_recip's answers cannot be held back, and a
// load answer always moves on. The one 16 x 17 multiplier forms LSINR RD,
// sm (IB - 1024) and dev TN. Answers take it first, and dev waits for a
// cycle without an answer.
module gsic_soft_sinr #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_soft,
    cfg_layers,
    grp_valid,
    grp_ready,
    grp_prb_last,
    d_valid,
    d_ready,
    d_value,
    d_release,
    d_set,
    d_row,
    load_req_valid,
    load_req_ready,
    load_req_data,
    load_req_set,
    load_req_layer,
    dev_valid,
    dev_ready,
    dev_magnitude,
    dev_negative,
    dev_scale,
    dev_layer,
    sigma2_mant,
    recip_req_valid,
    recip_req_ready,
    recip_req_data,
    recip_rsp_valid,
    recip_rsp_data,
    recip_rsp_exp,
    soft_rd_set,
    soft_rd_sinr,
    ib_valid,
    ib_set,
    ib_layer,
    ib_value,
    load_product_valid,
    product_set,
    product_layer,
    product,
    d_write_valid,
    d_write_negative,
    d_write_magnitude,
    sc_valid,
    sc_ready,
    sc_layer,
    sc_sinr,
    soft_set_release,
    sinr_idle
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REQ_TAG_W = LAYER_IDX_W + 3;
  localparam REQ_TAG_SET = LAYER_IDX_W;
  localparam REQ_TAG_RELEASE = LAYER_IDX_W + 1;
  localparam REQ_TAG_LOAD = LAYER_IDX_W + 2;
  localparam HOLD_DEPTH = 16;
  localparam HOLD_COUNT_W = 5;
  localparam HOLD_W = SINR_W + 1;
  localparam OUTSTANDING_W = 5;
  localparam A_W = SINR_W;
  localparam B_W = RECIP_OUT_W;
  localparam PRODUCT_W = A_W + B_W;
  localparam SHIFT_W = 5;
  localparam TRIPLE_W = RECIP_OUT_W + 3;
  localparam [1:0] KIND_SINR = 2'd0;
  localparam [1:0] KIND_LOAD = 2'd1;
  localparam [1:0] KIND_DEV = 2'd2;
  localparam D_ROUND = 16;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire cfg_soft;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire grp_valid;
  input wire grp_ready;
  input wire grp_prb_last;
  input wire d_valid;
  output wire d_ready;
  input wire [D_W-1:0] d_value;
  input wire d_release;
  input wire d_set;
  input wire [LAYER_IDX_W-1:0] d_row;
  input wire load_req_valid;
  output wire load_req_ready;
  input wire [RECIP_IN_W-1:0] load_req_data;
  input wire load_req_set;
  input wire [LAYER_IDX_W-1:0] load_req_layer;
  input wire dev_valid;
  output wire dev_ready;
  input wire [DEV_W-1:0] dev_magnitude;
  input wire dev_negative;
  input wire [TN_W-1:0] dev_scale;
  input wire [LAYER_IDX_W-1:0] dev_layer;
  input wire [SIGMA2_MANT_W-1:0] sigma2_mant;
  output wire recip_req_valid;
  input wire recip_req_ready;
  output wire [RECIP_IN_W-1:0] recip_req_data;
  input wire recip_rsp_valid;
  input wire [RECIP_OUT_W-1:0] recip_rsp_data;
  input wire [RECIP_EXP_W-1:0] recip_rsp_exp;
  output wire soft_rd_set;
  input wire [MAX_LAYERS*SINR_W-1:0] soft_rd_sinr;
  output wire ib_valid;
  output wire ib_set;
  output wire [LAYER_IDX_W-1:0] ib_layer;
  output wire [IB_W-1:0] ib_value;
  output wire load_product_valid;
  output wire product_set;
  output wire [LAYER_IDX_W-1:0] product_layer;
  output wire [PRODUCT_W-1:0] product;
  output wire d_write_valid;
  output wire d_write_negative;
  output wire [V_W-1:0] d_write_magnitude;
  output wire sc_valid;
  input wire sc_ready;
  output wire [LAYER_IDX_W-1:0] sc_layer;
  output wire [SINR_W-1:0] sc_sinr;
  output wire soft_set_release;
  output wire sinr_idle;

  wire clear = !rst_n || flush || job_start;
  wire fifo_flush = flush || job_start;
  wire handoff = grp_valid && grp_ready;
  wire [LAYER_W-1:0] layer_last = cfg_layers - 1'b1;

  // FIFO status that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_valid;
  wire tag_in_ready;
  wire [HOLD_COUNT_W-1:0] tag_count;
  wire hold_in_ready;
  wire [HOLD_COUNT_W-1:0] hold_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request register, D first and only with room for its answer
  reg [HOLD_COUNT_W-1:0] hold_reserve_reg;
  reg req_valid_reg;
  reg [RECIP_IN_W-1:0] req_data_reg;
  reg [REQ_TAG_W-1:0] req_tag_reg;
  wire hold_room = (hold_reserve_reg != HOLD_DEPTH[HOLD_COUNT_W-1:0]);
  wire req_free = !req_valid_reg || recip_req_ready;
  wire req_accept = req_valid_reg && recip_req_ready;
  wire d_pop = d_valid && d_ready;
  wire load_pop = load_req_valid && load_req_ready;
  wire send;

  assign d_ready = req_free && hold_room;
  assign load_req_ready = req_free && !(d_valid && hold_room);
  assign recip_req_valid = req_valid_reg;
  assign recip_req_data = req_data_reg;

  always @(posedge clk) begin
    if (clear) begin
      req_valid_reg <= 1'b0;
    end else if (d_pop || load_pop) begin
      req_valid_reg <= 1'b1;
    end else if (recip_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (d_pop) begin
      req_data_reg <= {{(RECIP_IN_W - D_W) {1'b0}}, d_value};
      req_tag_reg  <= {1'b0, d_release, d_set, d_row};
    end else if (load_pop) begin
      req_data_reg <= load_req_data;
      req_tag_reg  <= {1'b1, 1'b0, load_req_set, load_req_layer};
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      hold_reserve_reg <= {HOLD_COUNT_W{1'b0}};
    end else if (d_pop && !send) begin
      hold_reserve_reg <= hold_reserve_reg + 1'b1;
    end else if (send && !d_pop) begin
      hold_reserve_reg <= hold_reserve_reg - 1'b1;
    end
  end

  // Answers of requests made before a job_start are dropped
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg [OUTSTANDING_W-1:0] stale_reg;
  wire [OUTSTANDING_W-1:0] outstanding_next = outstanding_reg +
      {{(OUTSTANDING_W - 1) {1'b0}}, req_accept} - {{(OUTSTANDING_W - 1) {1'b0}}, recip_rsp_valid};
  wire rsp_take = recip_rsp_valid && (stale_reg == {OUTSTANDING_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      stale_reg       <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;
      if (job_start) begin
        stale_reg <= outstanding_next;
      end else if (recip_rsp_valid && !rsp_take) begin
        stale_reg <= stale_reg - 1'b1;
      end
    end
  end

  // Tags of the requests in gsic_recip
  wire [REQ_TAG_W-1:0] tag;
  wire [LAYER_IDX_W-1:0] tag_row = tag[LAYER_IDX_W-1:0];
  wire tag_load = tag[REQ_TAG_LOAD];

  gsic_fifo #(
      .WIDTH  (REQ_TAG_W),
      .DEPTH  (HOLD_DEPTH),
      .COUNT_W(HOLD_COUNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (req_accept),
      .in_ready (tag_in_ready),
      .in_data  (req_tag_reg),
      .out_valid(tag_valid),
      .out_ready(rsp_take),
      .out_data (tag),
      .count    (tag_count)
  );

  assign soft_rd_set = tag[REQ_TAG_SET];

  // IB = rnd(3 R, n - 3) of a load's answer, written into its vbar set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRIPLE_W-1:0] triple = {2'b00, recip_rsp_data, 1'b0} + {3'b000, recip_rsp_data};
  wire [RECIP_EXP_W-1:0] ib_shift = recip_rsp_exp - 5'd3;
  wire [TRIPLE_W-1:0] ib_round = triple + ({{(TRIPLE_W - 1) {1'b0}}, 1'b1} << (ib_shift - 1'b1));
  wire [TRIPLE_W-1:0] ib_wide = ib_round >> ib_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ib_valid = rsp_take && tag_load;
  assign ib_set   = tag[REQ_TAG_SET];
  assign ib_layer = tag_row;
  assign ib_value = ib_wide[IB_W-1:0];

  // Multiplier operands: an answer, or else the next dev of the group scales
  wire [IB_W-1:0] ib_excess = ib_value - 17'd1024;
  wire dev_take = dev_valid && dev_ready;
  reg r1_valid_reg;
  reg [1:0] r1_kind_reg;
  reg [REQ_TAG_W-1:0] r1_tag_reg;
  reg r1_negative_reg;
  reg [SHIFT_W-1:0] r1_shift_reg;
  reg [A_W-1:0] r1_a_reg;
  reg [B_W-1:0] r1_b_reg;

  assign dev_ready = !rsp_take;

  always @(posedge clk) begin
    if (clear) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= rsp_take || dev_take;
    end
  end

  always @(posedge clk) begin
    if (rsp_take && tag_load) begin
      r1_kind_reg <= KIND_LOAD;
      r1_tag_reg  <= tag;
      r1_a_reg    <= sigma2_mant;
      r1_b_reg    <= ib_excess;
    end else if (rsp_take) begin
      r1_kind_reg  <= KIND_SINR;
      r1_tag_reg   <= tag;
      r1_shift_reg <= recip_rsp_exp + 5'd4;
      r1_a_reg     <= soft_rd_sinr[tag_row*SINR_W+:SINR_W];
      r1_b_reg     <= recip_rsp_data;
    end else if (dev_take) begin
      r1_kind_reg     <= KIND_DEV;
      r1_tag_reg      <= {3'b000, dev_layer};
      r1_negative_reg <= dev_negative;
      r1_a_reg        <= dev_magnitude;
      r1_b_reg        <= {{(B_W - TN_W) {1'b0}}, dev_scale};
    end
  end

  // The product
  reg r2_valid_reg;
  reg [1:0] r2_kind_reg;
  reg [REQ_TAG_W-1:0] r2_tag_reg;
  reg r2_negative_reg;
  reg [SHIFT_W-1:0] r2_shift_reg;
  reg [PRODUCT_W-1:0] r2_product_reg;

  always @(posedge clk) begin
    if (clear) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r2_kind_reg     <= r1_kind_reg;
    r2_tag_reg      <= r1_tag_reg;
    r2_negative_reg <= r1_negative_reg;
    r2_shift_reg    <= r1_shift_reg;
    r2_product_reg  <= r1_a_reg * r1_b_reg;
  end

  assign load_product_valid = r2_valid_reg && (r2_kind_reg == KIND_LOAD);
  assign product_set = r2_tag_reg[REQ_TAG_SET];
  assign product_layer = r2_tag_reg[LAYER_IDX_W-1:0];
  assign product = r2_product_reg;

  // d = rndm(dev TN, 16), at most 128 in magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] d_round = r2_product_reg + ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (D_ROUND - 1));
  /* verilator lint_on UNUSEDSIGNAL */

  assign d_write_valid = r2_valid_reg && (r2_kind_reg == KIND_DEV);
  assign d_write_negative = r2_negative_reg;
  assign d_write_magnitude = d_round[D_ROUND+:V_W];

  // SSINR_k = min(2^16 - 1, rnd(LSINR_k RD, nD + 4))
  wire [PRODUCT_W:0] ssinr_round = {1'b0, r2_product_reg} +
      ({{PRODUCT_W{1'b0}}, 1'b1} << (r2_shift_reg - 1'b1));
  wire [PRODUCT_W:0] ssinr_wide = ssinr_round >> r2_shift_reg;
  wire [SINR_W-1:0] ssinr = (ssinr_wide > {{(PRODUCT_W + 1 - SINR_W) {1'b0}}, {SINR_W{1'b1}}}) ?
      {SINR_W{1'b1}} : ssinr_wide[SINR_W-1:0];
  wire hold_push = r2_valid_reg && (r2_kind_reg == KIND_SINR);

  // Holding FIFO toward gsic_sic
  wire [HOLD_W-1:0] hold_entry;
  reg [LAYER_IDX_W-1:0] send_layer_reg;
  reg release_reg;

  gsic_fifo #(
      .WIDTH  (HOLD_W),
      .DEPTH  (HOLD_DEPTH),
      .COUNT_W(HOLD_COUNT_W)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (hold_push),
      .in_ready (hold_in_ready),
      .in_data  ({r2_tag_reg[REQ_TAG_RELEASE], ssinr}),
      .out_valid(sc_valid),
      .out_ready(sc_ready),
      .out_data (hold_entry),
      .count    (hold_count)
  );

  assign send     = sc_valid && sc_ready;
  assign sc_sinr  = hold_entry[SINR_W-1:0];
  assign sc_layer = send_layer_reg;

  always @(posedge clk) begin
    if (clear) begin
      send_layer_reg <= {LAYER_IDX_W{1'b0}};
    end else if (send) begin
      if ({1'b0, send_layer_reg} == layer_last) begin
        send_layer_reg <= {LAYER_IDX_W{1'b0}};
      end else begin
        send_layer_reg <= send_layer_reg + 1'b1;
      end
    end
  end

  // Set release: after the last scale of a PRB's last group in SOFT, one
  // cycle after the handoff of that group otherwise
  always @(posedge clk) begin
    if (clear) begin
      release_reg <= 1'b0;
    end else if (cfg_soft) begin
      release_reg <= send && hold_entry[HOLD_W-1];
    end else begin
      release_reg <= handoff && grp_prb_last;
    end
  end

  assign soft_set_release = release_reg;

  assign sinr_idle = (hold_reserve_reg == {HOLD_COUNT_W{1'b0}}) &&
      (stale_reg == {OUTSTANDING_W{1'b0}}) && !release_reg;

endmodule
