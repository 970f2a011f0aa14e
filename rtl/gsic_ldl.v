// Inverse engine: LDL^H factorization of A = G' + diag(lambda'), inversion of L
// and P = W^H D^-1 W on 16 complex MAC lanes, then a command port for the
// ordering unit. Every step is a row operation issued into one 8-stage lane
// pipeline, which holds an operation while its operands are still being
// written. The factorization runs in the order that gsic_array hands over,
// while rows and lanes stay layers. gsic_ldl_seq steps through the inverse,
// and this module loads the Gram store, owns the command port and picks the
// operation issued each cycle.
module gsic_ldl #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    inv_start,
    cfg_layers,
    gram_sigma2,
    gram_load,
    gram_rank,
    gram_order,
    gram_rd_en,
    gram_rd_row,
    gram_rd_col,
    gram_rd_data,
    cmd_valid,
    cmd_ready,
    cmd,
    rsp_valid,
    rsp,
    recip_req_valid,
    recip_req_ready,
    recip_req_data,
    recip_rsp_valid,
    recip_rsp_data,
    recip_rsp_exp,
    recip_rsp_sat
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire inv_start;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [GRAM_W-1:0] gram_sigma2;
  // lambda'_i of layer i, held with the Gram store like gram_sigma2
  input wire [MAX_LAYERS*GRAM_W-1:0] gram_load;
  // Factorization order: the position of each layer and the layer at each
  // position, held like gram_load
  input wire [MAX_LAYERS*LAYER_IDX_W-1:0] gram_rank;
  input wire [MAX_LAYERS*LAYER_IDX_W-1:0] gram_order;

  // Gram store, 1-cycle read latency
  output wire gram_rd_en;
  output wire [LAYER_IDX_W-1:0] gram_rd_row;
  output wire [LAYER_IDX_W-1:0] gram_rd_col;
  input wire [2*GRAM_W-1:0] gram_rd_data;

  // Command port
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [ENG_CMD_W-1:0] cmd;
  output wire rsp_valid;
  output wire [ENG_RSP_W-1:0] rsp;

  // Reciprocal of the pivots
  output wire recip_req_valid;
  input wire recip_req_ready;
  output wire [RECIP_IN_W-1:0] recip_req_data;
  input wire recip_rsp_valid;
  input wire [RECIP_OUT_W-1:0] recip_rsp_data;
  input wire [RECIP_EXP_W-1:0] recip_rsp_exp;
  // Pivots are at least sigma2' >= 1, so the flag never rises here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire recip_rsp_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam LANES = MAX_LAYERS;
  localparam WORD_W = 2 * COEF_W;
  localparam VEC_W = LANES * WORD_W;

  // Column exponents of L
  localparam XL_W = 6;

  // Sequencer
  wire seq_idle;
  wire seq_ready;
  wire seq_owned;
  wire [LAYER_IDX_W-1:0] last_layer;

  // Loader staging row
  reg [VEC_W-1:0] stage_reg;

  // Lane pipeline outputs
  wire hazard;
  wire pivot_wait;
  wire pivot_now;
  wire [COEF_W-1:0] pivot_now_diag;
  wire [LANES*COEF_W-1:0] dg_vec;
  wire [LANES*ENG_PEXP_W-1:0] pexp_vec;
  wire [LANES*XL_W-1:0] xl_vec;
  wire [LANES*WEXP_W-1:0] wexp_vec;
  wire [LAYER_IDX_W-1:0] pivot_col;
  wire [LANES*RECIP_EXP_W-1:0] pivot_exp;

  // Issue
  wire [ENG_CMD_W-1:0] seq_op;
  wire seq_want;
  wire [ENG_CMD_W-1:0] load_op;
  wire load_want;
  reg [ENG_CMD_W-1:0] issue_op;
  reg issue_want;
  wire client_turn = seq_owned || (seq_ready && (cmd[ENG_OP_LSB+:ENG_OP_W] == ENG_OP_ACQUIRE));

  always @* begin
    if (load_want) begin
      issue_op   = load_op;
      issue_want = 1'b1;
    end else if (client_turn) begin
      issue_op   = cmd;
      issue_want = cmd_valid;
    end else begin
      issue_op   = seq_op;
      issue_want = seq_want;
    end
  end

  // Fields of the operation at issue, for the Gram port
  wire [ENG_OP_W-1:0] issue_kind = issue_op[ENG_OP_LSB+:ENG_OP_W];
  wire [LAYER_IDX_W-1:0] issue_mem_idx = issue_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W];
  wire [LAYER_IDX_W-1:0] issue_aux_idx = issue_op[ENG_AUX_IDX_LSB+:LAYER_IDX_W];
  wire issue_fire = issue_want && !hazard && !flush;

  assign cmd_ready = client_turn && !hazard && !flush && rst_n && !load_want;

  wire accept_client = cmd_valid && cmd_ready;
  wire client_release = accept_client && (cmd[ENG_OP_LSB+:ENG_OP_W] == ENG_OP_RELEASE);
  wire seq_fire = issue_fire && !client_turn && !load_want;

  // Loader. Position t of the order is row r = order[t], and its entries are
  // the columns c = order[u] for u = t .. L-1. The Gram store holds the upper
  // triangle, so the address stage reads (min(r, c), max(r, c)) and the word
  // is conjugated when r > c. A row is written once its last entry has
  // landed, beside the factorization, which touches a row only after its
  // write has issued.
  reg loading_reg;
  reg [LAYER_W-1:0] loaded_reg;
  reg [LAYER_IDX_W-1:0] load_row_reg;
  reg [LAYER_IDX_W-1:0] load_col_reg;
  reg load_reads_done_reg;
  wire load_read = loading_reg && !load_reads_done_reg && !flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      loading_reg         <= 1'b0;
      loaded_reg          <= {LAYER_W{1'b0}};
      load_reads_done_reg <= 1'b0;
      load_row_reg        <= {LAYER_IDX_W{1'b0}};
      load_col_reg        <= {LAYER_IDX_W{1'b0}};
    end else begin
      if (seq_idle && inv_start) begin
        loading_reg <= 1'b1;
        loaded_reg  <= {LAYER_W{1'b0}};
      end else if (load_want && issue_fire) begin
        loaded_reg <= loaded_reg + 1'b1;
        if (loaded_reg == {1'b0, last_layer}) begin
          loading_reg <= 1'b0;
        end
      end
      if (seq_idle) begin
        load_reads_done_reg <= 1'b0;
        load_row_reg        <= {LAYER_IDX_W{1'b0}};
        load_col_reg        <= {LAYER_IDX_W{1'b0}};
      end else if (load_read) begin
        if (load_col_reg == last_layer) begin
          if (load_row_reg == last_layer) begin
            load_reads_done_reg <= 1'b1;
          end
          load_row_reg <= load_row_reg + 1'b1;
          load_col_reg <= load_row_reg + 1'b1;
        end else begin
          load_col_reg <= load_col_reg + 1'b1;
        end
      end
    end
  end

  // Address stage: the layers of the two positions and the swap into the
  // upper triangle
  wire [LAYER_IDX_W-1:0] load_row_layer = gram_order[load_row_reg*LAYER_IDX_W+:LAYER_IDX_W];
  wire [LAYER_IDX_W-1:0] load_col_layer = gram_order[load_col_reg*LAYER_IDX_W+:LAYER_IDX_W];
  wire load_swap = load_row_layer > load_col_layer;
  reg addr_valid_reg;
  reg [LAYER_IDX_W-1:0] addr_row_reg;
  reg [LAYER_IDX_W-1:0] addr_col_reg;
  reg [LAYER_IDX_W-1:0] addr_layer_reg;
  reg [LAYER_IDX_W-1:0] addr_lane_reg;
  reg addr_swap_reg;
  reg addr_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      addr_valid_reg <= 1'b0;
    end else begin
      addr_valid_reg <= load_read;
    end
  end

  always @(posedge clk) begin
    addr_row_reg   <= load_swap ? load_col_layer : load_row_layer;
    addr_col_reg   <= load_swap ? load_row_layer : load_col_layer;
    addr_layer_reg <= load_row_layer;
    addr_lane_reg  <= load_col_layer;
    addr_swap_reg  <= load_swap;
    addr_last_reg  <= (load_col_reg == last_layer);
  end

  // Word landing from the Gram store, with the load of its row
  wire load_gram_read = addr_valid_reg && !flush;
  reg load_data_valid_reg;
  reg [LAYER_IDX_W-1:0] load_data_layer_reg;
  reg [LAYER_IDX_W-1:0] load_data_lane_reg;
  reg load_data_swap_reg;
  reg load_data_last_reg;
  reg [GRAM_W-1:0] load_lambda_reg;
  wire load_row_end = load_data_valid_reg && load_data_last_reg;

  assign load_want = load_row_end;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_data_valid_reg <= 1'b0;
    end else begin
      load_data_valid_reg <= load_gram_read;
    end
  end

  always @(posedge clk) begin
    load_data_layer_reg <= addr_layer_reg;
    load_data_lane_reg  <= addr_lane_reg;
    load_data_swap_reg  <= addr_swap_reg;
    load_data_last_reg  <= addr_last_reg;
    load_lambda_reg     <= gram_load[addr_layer_reg*GRAM_W+:GRAM_W];
  end

  // Diagonal entries are real and get the layer's load lambda'
  // G'[i][i] + lambda'_i is at most 2^16 + SIGMA2_MIN in SIC and MMSE and
  // 66,560 in a SOFT PRB at the sigma2' floor, so 18 bits hold it
  wire [COEF_W-1:0] diag_sum = gram_rd_data[GRAM_W-1:0] + load_lambda_reg;
  wire [COEF_W-1:0] load_im = load_data_swap_reg ? -gram_rd_data[2*GRAM_W-1:GRAM_W] :
      gram_rd_data[2*GRAM_W-1:GRAM_W];

  always @(posedge clk) begin
    if (seq_idle) begin
      stage_reg <= {VEC_W{1'b0}};
    end else if (load_data_valid_reg) begin
      if (load_data_lane_reg == load_data_layer_reg) begin
        stage_reg[load_data_lane_reg*WORD_W+:WORD_W] <= {{COEF_W{1'b0}}, diag_sum};
      end else begin
        stage_reg[load_data_lane_reg*WORD_W+:WORD_W] <= {load_im, gram_rd_data[GRAM_W-1:0]};
      end
    end
  end

  reg [ENG_CMD_W-1:0] load_op_word;

  always @* begin
    load_op_word = {ENG_CMD_W{1'b0}};
    load_op_word[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
    load_op_word[ENG_YSEL_LSB+:2] = ENG_Y_STAGE;
    load_op_word[ENG_XSEL_LSB+:2] = ENG_X_IMM;
    load_op_word[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, {{(COEF_W - 1) {1'b0}}, 1'b1}};
    load_op_word[ENG_MODE_LSB+:ENG_MODE_W] = ENG_MODE_PLAIN;
    load_op_word[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
    load_op_word[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = load_data_layer_reg;
    load_op_word[ENG_WMASK_LSB+:LANES] = {LANES{1'b1}};
    load_op_word[ENG_DIAG_REAL_BIT] = 1'b1;
  end

  assign load_op = load_op_word;

  // Gram store port: the loader, or a client's Gram read at issue
  wire gram_op = issue_fire && (issue_kind == ENG_OP_GRAM);
  wire gram_swap = issue_mem_idx > issue_aux_idx;

  assign gram_rd_en  = load_gram_read || gram_op;
  assign gram_rd_row = addr_valid_reg ? addr_row_reg : (gram_swap ? issue_aux_idx : issue_mem_idx);
  assign gram_rd_col = addr_valid_reg ? addr_col_reg : (gram_swap ? issue_mem_idx : issue_aux_idx);

  // The row at position 0 starts the first pivot
  wire load_first = load_want && issue_fire && (loaded_reg == {LAYER_W{1'b0}});

  gsic_ldl_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .inv_start      (inv_start),
      .cfg_layers     (cfg_layers),
      .gram_sigma2    (gram_sigma2),
      .gram_rank      (gram_rank),
      .gram_order     (gram_order),
      .last_layer     (last_layer),
      .idle           (seq_idle),
      .ready          (seq_ready),
      .owned          (seq_owned),
      .loaded         (loaded_reg),
      .load_first     (load_first),
      .seq_fire       (seq_fire),
      .seq_want       (seq_want),
      .seq_op         (seq_op),
      .accept_client  (accept_client),
      .client_release (client_release),
      .recip_req_valid(recip_req_valid),
      .recip_req_ready(recip_req_ready),
      .recip_req_data (recip_req_data),
      .recip_rsp_valid(recip_rsp_valid),
      .recip_rsp_data (recip_rsp_data),
      .recip_rsp_exp  (recip_rsp_exp),
      .pivot_wait     (pivot_wait),
      .pivot_now      (pivot_now),
      .pivot_now_diag (pivot_now_diag),
      .pivot_col      (pivot_col),
      .pivot_exp      (pivot_exp),
      .dg_vec         (dg_vec),
      .pexp_vec       (pexp_vec),
      .xl_vec         (xl_vec),
      .wexp_vec       (wexp_vec)
  );

  gsic_ldl_pipe #(
      .LANES(LANES)
  ) u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .issue_fire    (issue_fire),
      .issue_op      (issue_op),
      .hazard        (hazard),
      .rank          (gram_rank),
      .stage_vec     (stage_reg),
      .gram_rd_data  (gram_rd_data),
      .pivot_col     (pivot_col),
      .pivot_exp     (pivot_exp),
      .pivot_wait    (pivot_wait),
      .pivot_now     (pivot_now),
      .pivot_now_diag(pivot_now_diag),
      .clear_exp     (seq_idle && inv_start),
      .dg            (dg_vec),
      .pexp          (pexp_vec),
      .xl            (xl_vec),
      .wexp          (wexp_vec),
      .rsp_valid     (rsp_valid),
      .rsp           (rsp)
  );

endmodule
