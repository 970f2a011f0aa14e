// vbar sets and loads of gsic_soft. Each of the two sets holds vc, IB and
// the load lam per layer for one PRB. When the estimator has summed a PRB,
// we ask for the reciprocals of its vc one layer at a time, and the answers
// come back as IB and then, through the shared multiplier, as lam. The set
// is full once all L loads are written. gsic_sched frees a set with
// vbar_release, and we then copy its vc into the coefficient set's copy.
module gsic_soft_load #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_layers,
    cfg_sigma2,
    rd_cut_valid,
    rd_cut_re,
    est_done_valid,
    est_done_set,
    est_done_first_re,
    est_done_vc,
    req_valid,
    req_ready,
    req_data,
    req_set,
    req_layer,
    ib_valid,
    ib_set,
    ib_layer,
    ib_value,
    product_valid,
    product_set,
    product_layer,
    product,
    sigma2_mant,
    vbar_full,
    vbar_full_set,
    vbar_release,
    vbar_release_set,
    lam_rd_set,
    lam_rd_data,
    lam_rd_ib,
    ib_rd_set,
    ib_rd_data,
    copy_rd_set,
    copy_rd_data,
    load_idle
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = VBAR_SETS;
  localparam PRODUCT_W = SINR_W + RECIP_OUT_W;
  localparam SIGMA2_EXP_W = 5;
  localparam BITLEN_W = 6;
  localparam LAM_WIDE_W = PRODUCT_W + 7;
  localparam ROUND_SHIFT = 10;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [SIGMA2_W-1:0] cfg_sigma2;
  input wire rd_cut_valid;
  input wire [RE_W-1:0] rd_cut_re;
  input wire est_done_valid;
  input wire est_done_set;
  input wire [RE_W-1:0] est_done_first_re;
  input wire [MAX_LAYERS*VBAR_SUM_W-1:0] est_done_vc;
  output wire req_valid;
  input wire req_ready;
  output wire [RECIP_IN_W-1:0] req_data;
  output wire req_set;
  output wire [LAYER_IDX_W-1:0] req_layer;
  input wire ib_valid;
  input wire ib_set;
  input wire [LAYER_IDX_W-1:0] ib_layer;
  input wire [IB_W-1:0] ib_value;
  input wire product_valid;
  input wire product_set;
  input wire [LAYER_IDX_W-1:0] product_layer;
  input wire [PRODUCT_W-1:0] product;
  output wire [SIGMA2_MANT_W-1:0] sigma2_mant;
  output wire vbar_full;
  output wire vbar_full_set;
  input wire vbar_release;
  input wire vbar_release_set;
  input wire lam_rd_set;
  output wire [MAX_LAYERS*LAM_W-1:0] lam_rd_data;
  output wire [MAX_LAYERS*IB_W-1:0] lam_rd_ib;
  input wire ib_rd_set;
  output wire [MAX_LAYERS*IB_W-1:0] ib_rd_data;
  input wire copy_rd_set;
  output wire [MAX_LAYERS*VBAR_SUM_W-1:0] copy_rd_data;
  output wire load_idle;

  wire clear = !rst_n || flush || job_start;

  // sigma2 = sm 2^se with a 16-bit mantissa, truncated
  function automatic [BITLEN_W-1:0] bit_length;
    input [SIGMA2_W-1:0] value;
    integer i;
    begin
      bit_length = {BITLEN_W{1'b0}};
      for (i = 0; i < SIGMA2_W; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  wire [BITLEN_W-1:0] sigma2_bits = bit_length(cfg_sigma2);
  reg [SIGMA2_EXP_W-1:0] sigma2_exp_reg;
  reg [SIGMA2_MANT_W-1:0] sigma2_mant_reg;
  // sm keeps the top 16 bits of sigma2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIGMA2_W-1:0] sigma2_shifted = cfg_sigma2 >> sigma2_exp_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // cfg_sigma2 is stable from job_start, and the first load comes many
  // cycles later, so the exponent may follow it one cycle behind
  always @(posedge clk) begin
    if (sigma2_bits > SIGMA2_MANT_W[BITLEN_W-1:0]) begin
      sigma2_exp_reg <= sigma2_bits[SIGMA2_EXP_W-1:0] - SIGMA2_MANT_W[SIGMA2_EXP_W-1:0];
    end else begin
      sigma2_exp_reg <= {SIGMA2_EXP_W{1'b0}};
    end
    sigma2_mant_reg <= sigma2_shifted[SIGMA2_MANT_W-1:0];
  end

  assign sigma2_mant = sigma2_mant_reg;

  // Entry of layer j in set s
  function automatic integer entry_index;
    input set;
    input [LAYER_IDX_W-1:0] layer_index;
    begin
      entry_index = (set ? MAX_LAYERS : 0) + {{(32 - LAYER_IDX_W) {1'b0}}, layer_index};
    end
  endfunction

  // The two vbar sets and the copies per coefficient set
  reg [VBAR_SUM_W-1:0] vc_reg[0:SETS*MAX_LAYERS-1];
  reg [IB_W-1:0] ib_reg[0:SETS*MAX_LAYERS-1];
  reg [LAM_W-1:0] lam_reg[0:SETS*MAX_LAYERS-1];
  reg [VBAR_SUM_W-1:0] copy_reg[0:SETS*MAX_LAYERS-1];
  reg [RE_W-1:0] first_re_reg[0:SETS-1];
  integer layer;

  always @(posedge clk) begin
    if (est_done_valid) begin
      for (layer = 0; layer < MAX_LAYERS; layer = layer + 1) begin
        vc_reg[est_done_set*MAX_LAYERS+layer] <= est_done_vc[layer*VBAR_SUM_W+:VBAR_SUM_W];
      end
      first_re_reg[est_done_set] <= est_done_first_re;
    end
  end

  always @(posedge clk) begin
    if (vbar_release) begin
      for (layer = 0; layer < MAX_LAYERS; layer = layer + 1) begin
        copy_reg[vbar_release_set*MAX_LAYERS+layer] <= vc_reg[vbar_release_set*MAX_LAYERS+layer];
      end
    end
  end

  // Load sequence, one set at a time in the order the PRBs were summed
  reg [SETS-1:0] pending_reg;
  reg next_set_reg;
  reg busy_reg;
  reg set_reg;
  reg [LAYER_W-1:0] issued_reg;
  reg [LAYER_W-1:0] written_reg;
  reg full_reg;
  reg full_set_reg;

  wire start = !busy_reg && pending_reg[next_set_reg];
  wire dropped = rd_cut_valid && (first_re_reg[set_reg] >= rd_cut_re);
  wire req_take = req_valid && req_ready;
  reg lam_write_reg;
  wire lam_write = lam_write_reg;
  wire [LAYER_W-1:0] written_next = written_reg + {{(LAYER_W - 1) {1'b0}}, lam_write};
  wire finish = busy_reg && (written_next == issued_reg) && !req_take &&
      (dropped || (issued_reg == cfg_layers));

  assign req_valid = busy_reg && !dropped && (issued_reg != cfg_layers);
  assign req_set   = set_reg;
  assign req_layer = issued_reg[LAYER_IDX_W-1:0];
  assign req_data  = {{(RECIP_IN_W - VBAR_SUM_W) {1'b0}}, vc_reg[entry_index(set_reg, req_layer)]};

  always @(posedge clk) begin
    if (clear) begin
      pending_reg   <= {SETS{1'b0}};
      next_set_reg  <= 1'b0;
      busy_reg      <= 1'b0;
      set_reg       <= 1'b0;
      issued_reg    <= {LAYER_W{1'b0}};
      written_reg   <= {LAYER_W{1'b0}};
      full_reg      <= 1'b0;
      full_set_reg  <= 1'b0;
      lam_write_reg <= 1'b0;
    end else begin
      lam_write_reg <= product_valid;
      if (est_done_valid) begin
        pending_reg[est_done_set] <= 1'b1;
      end
      if (start) begin
        pending_reg[next_set_reg] <= 1'b0;
        next_set_reg              <= !next_set_reg;
        busy_reg                  <= 1'b1;
        set_reg                   <= next_set_reg;
        issued_reg                <= {LAYER_W{1'b0}};
        written_reg               <= {LAYER_W{1'b0}};
      end else begin
        if (req_take) begin
          issued_reg <= issued_reg + 1'b1;
        end
        written_reg <= written_next;
        if (finish) begin
          busy_reg <= 1'b0;
        end
      end
      full_reg     <= finish && !dropped;
      full_set_reg <= set_reg;
    end
  end

  assign vbar_full = full_reg;
  assign vbar_full_set = full_set_reg;

  // lam = sigma2 + rnd(t, 10 - se), or sigma2 + t 2^(se - 10) for se above
  // 10, where t = sm (IB - 1024) is the product. The shifted t is kept for a
  // cycle, so that each cycle holds one add of 40 bits.
  wire lam_round = (sigma2_exp_reg < ROUND_SHIFT[SIGMA2_EXP_W-1:0]);
  wire [SIGMA2_EXP_W-1:0] right_shift = ROUND_SHIFT[SIGMA2_EXP_W-1:0] - sigma2_exp_reg;
  wire [SIGMA2_EXP_W-1:0] left_shift = sigma2_exp_reg - ROUND_SHIFT[SIGMA2_EXP_W-1:0];
  wire [LAM_WIDE_W-1:0] product_wide = {{(LAM_WIDE_W - PRODUCT_W) {1'b0}}, product};
  wire [LAM_WIDE_W-1:0] round_half = {{(LAM_WIDE_W - 1) {1'b0}}, 1'b1} << (right_shift - 1'b1);
  wire [LAM_WIDE_W-1:0] lam_add = lam_round ? ((product_wide + round_half) >> right_shift) :
      (product_wide << left_shift);
  reg [LAM_WIDE_W-1:0] lam_add_reg;
  reg lam_set_reg;
  reg [LAYER_IDX_W-1:0] lam_layer_reg;
  // lam is at most 64 sigma2, below 2^38
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LAM_WIDE_W-1:0] lam_value = {{(LAM_WIDE_W - SIGMA2_W) {1'b0}}, cfg_sigma2} + lam_add_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (product_valid) begin
      lam_add_reg   <= lam_add;
      lam_set_reg   <= product_set;
      lam_layer_reg <= product_layer;
    end
    if (ib_valid) begin
      ib_reg[entry_index(ib_set, ib_layer)] <= ib_value;
    end
    if (lam_write) begin
      lam_reg[entry_index(lam_set_reg, lam_layer_reg)] <= lam_value[LAM_W-1:0];
    end
  end

  // Read ports by set
  genvar layer_gen;
  generate
    for (layer_gen = 0; layer_gen < MAX_LAYERS; layer_gen = layer_gen + 1) begin : g_read
      assign lam_rd_data[layer_gen*LAM_W+:LAM_W] = lam_reg[lam_rd_set*MAX_LAYERS+layer_gen];
      assign lam_rd_ib[layer_gen*IB_W+:IB_W] = ib_reg[lam_rd_set*MAX_LAYERS+layer_gen];
      assign ib_rd_data[layer_gen*IB_W+:IB_W] = ib_reg[ib_rd_set*MAX_LAYERS+layer_gen];
      assign copy_rd_data[layer_gen*VBAR_SUM_W+:VBAR_SUM_W] = copy_reg[copy_rd_set*MAX_LAYERS+layer_gen];
    end
  endgenerate

  assign load_idle = !busy_reg && (pending_reg == {SETS{1'b0}});

endmodule
