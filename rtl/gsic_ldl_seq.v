// Step sequence of one inverse: the LDL^H factorization, the inversion of L,
// the scaled rows, the diagonal pass and the accumulation of P with its
// mirror. Each state offers one lane operation at a time to gsic_ldl, which
// issues it when neither the loader nor the client has the pipeline. The
// counters run over positions of the factorization order, and every index
// and lane mask in an operation is the layer at a position or the layers of
// a range of ranks, registered beside the counter, except YHI in rank mode,
// which carries a position. The reciprocal of each
// pivot is requested from a register, loaded in the cycle the update that
// writes the pivot leaves S7.
module gsic_ldl_seq #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    flush,
    inv_start,
    cfg_layers,
    gram_sigma2,
    gram_rank,
    gram_order,
    last_layer,
    idle,
    ready,
    owned,
    loaded,
    load_first,
    seq_fire,
    seq_want,
    seq_op,
    accept_client,
    client_release,
    recip_req_valid,
    recip_req_ready,
    recip_req_data,
    recip_rsp_valid,
    recip_rsp_data,
    recip_rsp_exp,
    pivot_wait,
    pivot_now,
    pivot_now_diag,
    pivot_col,
    pivot_exp,
    dg_vec,
    pexp_vec,
    xl_vec,
    wexp_vec
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 2 * COEF_W;
  localparam LANE_SEL_W = $clog2(LANES);

  // Column exponents of L
  localparam XL_W = 6;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire inv_start;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [GRAM_W-1:0] gram_sigma2;
  input wire [LANES*LAYER_IDX_W-1:0] gram_rank;
  input wire [LANES*LAYER_IDX_W-1:0] gram_order;
  output wire [LAYER_IDX_W-1:0] last_layer;
  output wire idle;
  output wire ready;
  output wire owned;

  // Loader progress and the issue slot
  input wire [LAYER_W-1:0] loaded;
  input wire load_first;
  input wire seq_fire;
  output reg seq_want;
  output reg [ENG_CMD_W-1:0] seq_op;
  input wire accept_client;
  input wire client_release;

  // Reciprocal of the pivots
  output wire recip_req_valid;
  input wire recip_req_ready;
  output wire [RECIP_IN_W-1:0] recip_req_data;
  input wire recip_rsp_valid;
  input wire [RECIP_OUT_W-1:0] recip_rsp_data;
  input wire [RECIP_EXP_W-1:0] recip_rsp_exp;

  // Lane pipeline
  input wire pivot_wait;
  input wire pivot_now;
  input wire [COEF_W-1:0] pivot_now_diag;
  output wire [LAYER_IDX_W-1:0] pivot_col;
  output wire [LANES*RECIP_EXP_W-1:0] pivot_exp;
  input wire [LANES*COEF_W-1:0] dg_vec;
  input wire [LANES*ENG_PEXP_W-1:0] pexp_vec;
  input wire [LANES*XL_W-1:0] xl_vec;
  input wire [LANES*WEXP_W-1:0] wexp_vec;

  // Sequencer states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_LDL_PROBE = 5'd2;
  localparam [4:0] ST_LDL_LM = 5'd4;
  localparam [4:0] ST_LDL_HV = 5'd5;
  localparam [4:0] ST_LDL_UPD = 5'd6;
  localparam [4:0] ST_W_SV = 5'd7;
  localparam [4:0] ST_W_MAC = 5'd8;
  localparam [4:0] ST_W_DRAIN = 5'd9;
  localparam [4:0] ST_V = 5'd10;
  localparam [4:0] ST_T_HV = 5'd11;
  localparam [4:0] ST_T_ACC = 5'd12;
  localparam [4:0] ST_Q_SV = 5'd13;
  localparam [4:0] ST_Q_ACC = 5'd14;
  localparam [4:0] ST_MIRROR = 5'd15;
  localparam [4:0] ST_READY = 5'd16;
  localparam [4:0] ST_OWNED = 5'd17;

  // Counter steps
  localparam [2:0] STEP_HOLD = 3'd0;
  localparam [2:0] STEP_ZERO = 3'd1;
  localparam [2:0] STEP_ONE = 3'd2;
  localparam [2:0] STEP_INC = 3'd3;
  localparam [2:0] STEP_AFTER_COL = 3'd4;
  localparam [2:0] STEP_ROW = 3'd5;

  // Lanes below a bound
  function [LANES-1:0] lanes_below;
    input [LAYER_W-1:0] bound;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lanes_below[lane] = (lane < bound);
      end
    end
  endfunction

  // Layers whose rank is below a position
  function [LANES-1:0] ranks_below;
    input [LANES*LAYER_IDX_W-1:0] ranks;
    input [LAYER_W-1:0] bound;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        ranks_below[lane] = ({1'b0, ranks[lane*LAYER_IDX_W+:LAYER_IDX_W]} < bound);
      end
    end
  endfunction

  // State and counters. A counter holds a position t of the order, its
  // _layer register the layer order[t].
  reg [4:0] state_reg;
  reg [4:0] state_next;
  reg [LAYER_W-1:0] layers_reg;
  reg [GRAM_W-1:0] sigma2_reg;
  reg [LAYER_IDX_W-1:0] col_reg;
  reg [LAYER_IDX_W-1:0] col_next;
  reg [LAYER_IDX_W-1:0] row_reg;
  reg [LAYER_IDX_W-1:0] row_next;
  reg [LAYER_IDX_W-1:0] term_reg;
  reg [LAYER_IDX_W-1:0] term_next;
  reg [2:0] col_step;
  reg [2:0] row_step;
  reg [2:0] term_step;
  wire [LANES-1:0] layer_mask = lanes_below(layers_reg);

  // Layers at the counters, and the rank masks through the column and below
  // the row
  reg [LAYER_IDX_W-1:0] col_layer_reg;
  reg [LAYER_IDX_W-1:0] col_layer_next;
  reg [LAYER_IDX_W-1:0] row_layer_reg;
  reg [LAYER_IDX_W-1:0] row_layer_next;
  reg [LAYER_IDX_W-1:0] term_layer_reg;
  reg [LAYER_IDX_W-1:0] term_layer_next;
  reg [LANES-1:0] col_mask_reg;
  reg [LANES-1:0] col_mask_next;
  reg [LANES-1:0] row_mask_reg;
  reg [LANES-1:0] row_mask_next;

  // Per-layer pivot reciprocals
  reg [LANES*RECIP_OUT_W-1:0] pivot_mant_reg;
  reg [LANES*RECIP_EXP_W-1:0] pivot_exp_reg;
  reg [LANES-1:0] pivot_done_reg;

  reg [LAYER_IDX_W-1:0] pivot_col_reg;

  assign last_layer = layers_reg[LAYER_IDX_W-1:0] - 1'b1;
  assign idle = (state_reg == ST_IDLE);
  assign ready = (state_reg == ST_READY);
  assign owned = (state_reg == ST_OWNED);
  assign pivot_col = pivot_col_reg;
  assign pivot_exp = pivot_exp_reg;

  // Pivot unit
  reg pivot_pending_reg;
  reg pivot_request_reg;
  reg pivot_busy_reg;
  reg pivot_set;
  reg [LAYER_IDX_W-1:0] pivot_set_col;
  reg [RECIP_IN_W-1:0] request_data_reg;
  // The pivot row's own write is taken from S7 as it happens
  wire signed [COEF_W-1:0] pivot_diag = pivot_now ?
      pivot_now_diag : dg_vec[pivot_col_reg*COEF_W+:COEF_W];
  wire pivot_clamp = (pivot_diag <= $signed({1'b0, sigma2_reg[GRAM_W-2:0]}));
  wire pivot_load = pivot_pending_reg && !pivot_wait && !pivot_request_reg;

  // The request leaves from flops because the far side of the port takes
  // most of the cycle. Loading it costs one cycle per pivot.
  assign recip_req_valid = pivot_request_reg;
  assign recip_req_data  = request_data_reg;
  wire pivot_arrive = recip_rsp_valid && pivot_busy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || (state_reg == ST_IDLE)) begin
      pivot_pending_reg <= 1'b0;
      pivot_request_reg <= 1'b0;
      pivot_busy_reg    <= 1'b0;
      pivot_done_reg    <= {LANES{1'b0}};
    end else begin
      if (pivot_set) begin
        pivot_pending_reg <= 1'b1;
        pivot_col_reg     <= pivot_set_col;
      end else if (pivot_load) begin
        pivot_pending_reg <= 1'b0;
        pivot_request_reg <= 1'b1;
      end else if (recip_req_valid && recip_req_ready) begin
        pivot_request_reg <= 1'b0;
        pivot_busy_reg    <= 1'b1;
      end
      if (recip_rsp_valid && pivot_busy_reg) begin
        pivot_busy_reg                                <= 1'b0;
        pivot_done_reg[pivot_col_reg[LANE_SEL_W-1:0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pivot_load) begin
      request_data_reg <= pivot_clamp ? sigma2_reg : pivot_diag;
    end
  end

  always @(posedge clk) begin
    if (recip_rsp_valid && pivot_busy_reg) begin
      pivot_mant_reg[pivot_col_reg*RECIP_OUT_W+:RECIP_OUT_W] <= recip_rsp_data;
      pivot_exp_reg[pivot_col_reg*RECIP_EXP_W+:RECIP_EXP_W]  <= recip_rsp_exp;
    end
  end

  // Sequencer operations
  wire [RECIP_OUT_W-1:0] col_mant = pivot_mant_reg[col_layer_reg*RECIP_OUT_W+:RECIP_OUT_W];
  wire [RECIP_EXP_W-1:0] col_exp = pivot_exp_reg[col_layer_reg*RECIP_EXP_W+:RECIP_EXP_W];
  wire [RECIP_EXP_W-1:0] term_exp = pivot_exp_reg[term_layer_reg*RECIP_EXP_W+:RECIP_EXP_W];
  wire [XL_W-1:0] col_xl = xl_vec[col_layer_reg*XL_W+:XL_W];
  wire [XL_W-1:0] term_xl = xl_vec[term_layer_reg*XL_W+:XL_W];
  wire [WEXP_W-1:0] col_wexp = wexp_vec[col_layer_reg*WEXP_W+:WEXP_W];
  wire [WEXP_W-1:0] term_wexp = wexp_vec[term_layer_reg*WEXP_W+:WEXP_W];
  wire [WEXP_W-1:0] row_wexp = wexp_vec[row_layer_reg*WEXP_W+:WEXP_W];
  wire [ENG_PEXP_W-1:0] row_pexp = pexp_vec[row_layer_reg*ENG_PEXP_W+:ENG_PEXP_W];
  wire [WORD_W-1:0] col_recip_word = {{COEF_W{1'b0}}, {(COEF_W - RECIP_OUT_W) {1'b0}}, col_mant};
  wire [ENG_SHIFT_W-1:0] col_pivot_shift = {{(ENG_SHIFT_W - RECIP_EXP_W) {1'b0}}, col_exp} -
      {{(ENG_SHIFT_W - WEXP_W - 1) {1'b0}}, col_wexp, 1'b0};
  wire [ENG_SHIFT_W-1:0] term_pivot_shift = {{(ENG_SHIFT_W - RECIP_EXP_W) {1'b0}}, term_exp} -
      {{(ENG_SHIFT_W - WEXP_W - 1) {1'b0}}, term_wexp, 1'b0};
  wire [ENG_SHIFT_W-1:0] q_shift = term_pivot_shift +
      {{(ENG_SHIFT_W - ENG_PEXP_W) {row_pexp[ENG_PEXP_W-1]}}, row_pexp} - 7'd7;
  wire [ENG_SHIFT_W-1:0] w_term_shift = {{(ENG_SHIFT_W - XL_W) {1'b0}}, term_xl} -
      {{(ENG_SHIFT_W - WEXP_W) {1'b0}}, term_wexp} - 7'd4;
  wire [LANES-1:0] lanes_to_row = row_mask_reg;
  wire [LANES-1:0] lanes_through_col = col_mask_reg;
  wire [LANES-1:0] lanes_from_row = layer_mask & ~lanes_to_row;
  wire [LANES-1:0] lanes_after_col = layer_mask & ~lanes_through_col;
  wire [LANES-1:0] col_lane = {{(LANES - 1) {1'b0}}, 1'b1} << col_layer_reg;

  // Pending write of a finished W row, issued once its maximum is known
  reg ww_pending_reg;
  reg [2:0] ww_wait_reg;
  reg [LAYER_IDX_W-1:0] ww_row_reg;
  reg [LAYER_IDX_W-1:0] ww_layer_reg;
  reg [LANES-1:0] ww_mask_reg;
  wire ww_due = ww_pending_reg && (ww_wait_reg == 3'd0);
  reg [1:0] gap_reg;

  always @* begin
    seq_op = {ENG_CMD_W{1'b0}};
    seq_want = 1'b0;
    seq_op[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
    case (state_reg)
      ST_LDL_PROBE: begin
        // bit lengths of conj(A[j][i]) RD[j] below the diagonal
        seq_want = (pivot_done_reg[col_layer_reg[LANE_SEL_W-1:0]] ||
                    (pivot_arrive && (pivot_col_reg == col_layer_reg))) && (col_reg != last_layer);
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YCONJ_BIT] = 1'b1;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_IMM;
        seq_op[ENG_IMM_LSB+:WORD_W] = pivot_done_reg[col_layer_reg[LANE_SEL_W-1:0]] ? col_recip_word :
            {{COEF_W{1'b0}}, {(COEF_W - RECIP_OUT_W) {1'b0}}, recip_rsp_data};
        seq_op[ENG_FINAL_LSB+:ENG_FINAL_W] = ENG_FINAL_PROBE;
        seq_op[ENG_WMASK_LSB+:LANES] = lanes_after_col;
      end
      ST_LDL_LM: begin
        // column j of L from row j, conj(A[j][i]) RD[j] normalized
        seq_want = (gap_reg == 2'd0);
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YCONJ_BIT] = 1'b1;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_IMM;
        seq_op[ENG_IMM_LSB+:WORD_W] = col_recip_word;
        seq_op[ENG_SHLANE_LSB+:2] = ENG_SH_DYN;
        seq_op[ENG_DEST_LSB+:2] = ENG_DEST_SV;
        seq_op[ENG_WMASK_LSB+:LANES] = {LANES{1'b1}};
      end
      ST_LDL_HV: begin
        seq_want = 1'b1;
        seq_op[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LOAD;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
      end
      ST_LDL_UPD: begin
        // A[i][c] -= Lm[i][j] A[j][c] for c >= i, and Lm[i][j] kept in lane j
        seq_want = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_HV;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_SV_AUX;
        seq_op[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_SHIFT_LSB+:ENG_SHIFT_W] = {{(ENG_SHIFT_W - XL_W) {1'b0}}, col_xl};
        seq_op[ENG_MODE_LSB+:ENG_MODE_W] = ENG_MODE_SUB_MEM;
        seq_op[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
        seq_op[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_WMASK_LSB+:LANES] = lanes_from_row | col_lane;
        seq_op[ENG_DIAG_REAL_BIT] = 1'b1;
        seq_op[ENG_INS_EN_BIT] = 1'b1;
        seq_op[ENG_INS_LANE_LSB+:LAYER_IDX_W] = col_layer_reg;
      end
      ST_W_SV, ST_Q_SV: begin
        // scalars of the row: Lm row i, or W column a with its diagonal
        seq_want = 1'b1;
        seq_op[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LOAD;
        seq_op[ENG_LOAD_SV_BIT] = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_YONE_EN_BIT] = (state_reg == ST_Q_SV);
        seq_op[ENG_YONE_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_YONE_SH_LSB+:WEXP_W] = row_wexp;
      end
      ST_W_MAC: begin
        // W row i = -sum Lm[i][m] W[m][.], W row m read as column m; the
        // previous row is not readable before its pending write has issued
        seq_want = !(ww_pending_reg && (term_reg == ww_row_reg));
        seq_op[ENG_MEM_COL_BIT] = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = term_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YHI_EN_BIT] = 1'b1;
        seq_op[ENG_YHI_RANK_BIT] = 1'b1;
        seq_op[ENG_YHI_LSB+:LAYER_IDX_W] = term_reg;
        seq_op[ENG_YONE_EN_BIT] = 1'b1;
        seq_op[ENG_YONE_LSB+:LAYER_IDX_W] = term_layer_reg;
        seq_op[ENG_YONE_SH_LSB+:WEXP_W] = term_wexp;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_SV_AUX;
        seq_op[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = term_layer_reg;
        seq_op[ENG_SHIFT_LSB+:ENG_SHIFT_W] = w_term_shift;
        seq_op[ENG_MODE_LSB+:ENG_MODE_W] = (term_reg == 0) ? ENG_MODE_ACC_FIRST : ENG_MODE_ACC_NEXT;
        if (term_reg + 1'b1 == row_reg) begin
          seq_op[ENG_FINAL_LSB+:ENG_FINAL_W] = ENG_FINAL_SNAP;
          seq_op[ENG_WMASK_LSB+:LANES] = lanes_to_row;
        end
      end
      ST_V: begin
        // V row k = W row k RD[k], into the lower triangle
        seq_want = 1'b1;
        seq_op[ENG_MEM_COL_BIT] = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YHI_EN_BIT] = 1'b1;
        seq_op[ENG_YHI_RANK_BIT] = 1'b1;
        seq_op[ENG_YHI_LSB+:LAYER_IDX_W] = col_reg;
        seq_op[ENG_YONE_EN_BIT] = 1'b1;
        seq_op[ENG_YONE_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YONE_SH_LSB+:WEXP_W] = col_wexp;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_IMM;
        seq_op[ENG_IMM_LSB+:WORD_W] = col_recip_word;
        seq_op[ENG_SHIFT_LSB+:ENG_SHIFT_W] = 7'd17;
        seq_op[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
        seq_op[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_WMASK_LSB+:LANES] = lanes_through_col;
      end
      ST_T_HV: begin
        seq_want = 1'b1;
        seq_op[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LOAD;
        seq_op[ENG_MEM_COL_BIT] = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YHI_EN_BIT] = 1'b1;
        seq_op[ENG_YHI_RANK_BIT] = 1'b1;
        seq_op[ENG_YHI_LSB+:LAYER_IDX_W] = col_reg;
        seq_op[ENG_YONE_EN_BIT] = 1'b1;
        seq_op[ENG_YONE_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YONE_SH_LSB+:WEXP_W] = col_wexp;
      end
      ST_T_ACC: begin
        // T[a] += rnd(Re(conj(W[k][a]) V[k][a]), nD[k] - 2 ew[k])
        seq_want = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = col_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YHI_EN_BIT] = 1'b1;
        seq_op[ENG_YHI_RANK_BIT] = 1'b1;
        seq_op[ENG_YHI_LSB+:LAYER_IDX_W] = col_reg;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_HV_LANE;
        seq_op[ENG_XCONJ_BIT] = 1'b1;
        seq_op[ENG_SHIFT_LSB+:ENG_SHIFT_W] = col_pivot_shift;
        seq_op[ENG_MODE_LSB+:ENG_MODE_W] = (col_reg == 0) ? ENG_MODE_ACC_FIRST : ENG_MODE_ACC_NEXT;
        if (col_reg == last_layer) begin
          seq_op[ENG_FINAL_LSB+:ENG_FINAL_W] = ENG_FINAL_TEXP;
          seq_op[ENG_WMASK_LSB+:LANES] = {LANES{1'b1}};
        end
      end
      ST_Q_ACC: begin
        // Q row a, b >= a: sum over k of conj(W[k][a]) V[k][b], per-lane shifts
        seq_want = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = term_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YHI_EN_BIT] = 1'b1;
        seq_op[ENG_YHI_RANK_BIT] = 1'b1;
        seq_op[ENG_YHI_LSB+:LAYER_IDX_W] = term_reg;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_SV_AUX;
        seq_op[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = term_layer_reg;
        seq_op[ENG_XCONJ_BIT] = 1'b1;
        seq_op[ENG_SHIFT_LSB+:ENG_SHIFT_W] = q_shift;
        seq_op[ENG_SHLANE_LSB+:2] = ENG_SH_PLUS;
        seq_op[ENG_MODE_LSB+:ENG_MODE_W] = (term_reg == row_reg) ? ENG_MODE_ACC_FIRST : ENG_MODE_ACC_NEXT;
        if (term_reg == last_layer) begin
          seq_op[ENG_FINAL_LSB+:ENG_FINAL_W] = ENG_FINAL_GUARD;
          seq_op[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
          seq_op[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
          seq_op[ENG_WMASK_LSB+:LANES] = lanes_from_row;
          seq_op[ENG_DIAG_REAL_BIT] = 1'b1;
        end
      end
      ST_MIRROR: begin
        // Q[b][a] = conj(Q[a][b]) below the diagonal, from column b
        seq_want = 1'b1;
        seq_op[ENG_MEM_COL_BIT] = 1'b1;
        seq_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        seq_op[ENG_YCONJ_BIT] = 1'b1;
        seq_op[ENG_XSEL_LSB+:2] = ENG_X_IMM;
        seq_op[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, {(COEF_W - 1) {1'b0}}, 1'b1};
        seq_op[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
        seq_op[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = row_layer_reg;
        seq_op[ENG_WMASK_LSB+:LANES] = lanes_to_row;
      end
      default: begin
        seq_want = 1'b0;
      end
    endcase
    // the factorization waits for the rows the loader has not written yet
    if (((state_reg == ST_LDL_PROBE) || (state_reg == ST_LDL_LM) || (state_reg == ST_LDL_HV)) &&
        ({1'b0, col_reg} >= loaded)) begin
      seq_want = 1'b0;
    end
    if ((state_reg == ST_LDL_UPD) && ({1'b0, row_reg} >= loaded)) begin
      seq_want = 1'b0;
    end
    if (ww_due) begin
      // W row = rnd(-acc, 4 + ew), stored as column i, ahead of the next row
      seq_want = 1'b1;
      seq_op = {ENG_CMD_W{1'b0}};
      seq_op[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
      seq_op[ENG_SHLANE_LSB+:2] = ENG_SH_DYN;
      seq_op[ENG_MODE_LSB+:ENG_MODE_W] = ENG_MODE_SNAP_NEG;
      seq_op[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
      seq_op[ENG_DEST_COL_BIT] = 1'b1;
      seq_op[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = ww_layer_reg;
      seq_op[ENG_WMASK_LSB+:LANES] = ww_mask_reg;
    end
  end

  // Each step moves a counter, its layer and its rank mask together. The
  // candidates come from registers and the held order, so only the step
  // select is late in the cycle and no state waits for a translation.
  wire [LAYER_IDX_W-1:0] first_layer = gram_order[0+:LAYER_IDX_W];
  wire [LAYER_IDX_W-1:0] second_layer = gram_order[LAYER_IDX_W+:LAYER_IDX_W];
  wire [LAYER_IDX_W-1:0] col_inc = col_reg + 1'b1;
  wire [LAYER_IDX_W-1:0] row_inc = row_reg + 1'b1;
  wire [LAYER_IDX_W-1:0] term_inc = term_reg + 1'b1;
  wire [LAYER_IDX_W-1:0] col_inc_layer = gram_order[col_inc*LAYER_IDX_W+:LAYER_IDX_W];
  wire [LAYER_IDX_W-1:0] row_inc_layer = gram_order[row_inc*LAYER_IDX_W+:LAYER_IDX_W];
  wire [LAYER_IDX_W-1:0] term_inc_layer = gram_order[term_inc*LAYER_IDX_W+:LAYER_IDX_W];
  wire [LANES-1:0] first_mask = ranks_below(gram_rank, {{(LAYER_W - 1) {1'b0}}, 1'b1});
  wire [LANES-1:0] col_inc_mask = ranks_below(gram_rank, {1'b0, col_inc} + 1'b1);
  wire [LANES-1:0] row_inc_mask = ranks_below(gram_rank, {1'b0, row_reg} + 1'b1);

  // Sequencer transitions
  always @* begin
    state_next    = state_reg;
    col_step      = STEP_HOLD;
    row_step      = STEP_HOLD;
    term_step     = STEP_HOLD;
    pivot_set     = 1'b0;
    pivot_set_col = row_layer_reg;
    case (state_reg)
      ST_IDLE: begin
        if (inv_start) begin
          state_next = ST_LDL_PROBE;
          col_step   = STEP_ZERO;
        end
      end
      ST_LDL_PROBE: begin
        if (pivot_done_reg[col_layer_reg[LANE_SEL_W-1:0]] && (col_reg == last_layer)) begin
          if (layers_reg == 1) begin
            state_next = ST_V;
            col_step   = STEP_ZERO;
          end else begin
            state_next = ST_W_SV;
            row_step   = STEP_ONE;
          end
        end else if (seq_fire) begin
          state_next = ST_LDL_LM;
        end
      end
      ST_LDL_LM: begin
        if (seq_fire) begin
          state_next = ST_LDL_HV;
        end
      end
      ST_LDL_HV: begin
        if (seq_fire) begin
          state_next = ST_LDL_UPD;
          row_step   = STEP_AFTER_COL;
        end
      end
      ST_LDL_UPD: begin
        if (seq_fire) begin
          if (row_reg == col_reg + 1'b1) begin
            pivot_set     = 1'b1;
            pivot_set_col = row_layer_reg;
          end
          if (row_reg == last_layer) begin
            state_next = ST_LDL_PROBE;
            col_step   = STEP_INC;
          end else begin
            row_step = STEP_INC;
          end
        end
      end
      ST_W_SV: begin
        if (seq_fire && !ww_due) begin
          state_next = ST_W_MAC;
          term_step  = STEP_ZERO;
        end
      end
      ST_W_MAC: begin
        if (seq_fire && !ww_due) begin
          if (term_reg + 1'b1 == row_reg) begin
            if (row_reg == last_layer) begin
              state_next = ST_W_DRAIN;
            end else begin
              state_next = ST_W_SV;
              row_step   = STEP_INC;
            end
          end else begin
            term_step = STEP_INC;
          end
        end
      end
      ST_W_DRAIN: begin
        if (!ww_pending_reg) begin
          state_next = ST_V;
          col_step   = STEP_ZERO;
        end
      end
      ST_V: begin
        if (seq_fire) begin
          if (col_reg == last_layer) begin
            state_next = ST_T_HV;
            col_step   = STEP_ZERO;
          end else begin
            col_step = STEP_INC;
          end
        end
      end
      ST_T_HV: begin
        if (seq_fire) begin
          state_next = ST_T_ACC;
        end
      end
      ST_T_ACC: begin
        if (seq_fire) begin
          if (col_reg == last_layer) begin
            state_next = ST_Q_SV;
            row_step   = STEP_ZERO;
          end else begin
            state_next = ST_T_HV;
            col_step   = STEP_INC;
          end
        end
      end
      ST_Q_SV: begin
        if (seq_fire) begin
          state_next = ST_Q_ACC;
          term_step  = STEP_ROW;
        end
      end
      ST_Q_ACC: begin
        if (seq_fire) begin
          if (term_reg == last_layer) begin
            if (row_reg == last_layer) begin
              if (layers_reg == 1) begin
                state_next = ST_READY;
              end else begin
                state_next = ST_MIRROR;
                row_step   = STEP_ONE;
              end
            end else begin
              state_next = ST_Q_SV;
              row_step   = STEP_INC;
            end
          end else begin
            term_step = STEP_INC;
          end
        end
      end
      ST_MIRROR: begin
        if (seq_fire) begin
          if (row_reg == last_layer) begin
            state_next = ST_READY;
          end else begin
            row_step = STEP_INC;
          end
        end
      end
      ST_READY: begin
        if (accept_client) begin
          state_next = ST_OWNED;
        end
      end
      ST_OWNED: begin
        if (client_release) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
    if (load_first) begin
      pivot_set     = 1'b1;
      pivot_set_col = first_layer;
    end
  end

  // Counters and their translations
  always @* begin
    case (col_step)
      STEP_ZERO: begin
        col_next       = {LAYER_IDX_W{1'b0}};
        col_layer_next = first_layer;
        col_mask_next  = first_mask;
      end
      STEP_INC: begin
        col_next       = col_reg + 1'b1;
        col_layer_next = col_inc_layer;
        col_mask_next  = col_inc_mask;
      end
      default: begin
        col_next       = col_reg;
        col_layer_next = col_layer_reg;
        col_mask_next  = col_mask_reg;
      end
    endcase
    case (row_step)
      STEP_ZERO: begin
        row_next       = {LAYER_IDX_W{1'b0}};
        row_layer_next = first_layer;
        row_mask_next  = {LANES{1'b0}};
      end
      STEP_ONE: begin
        row_next       = {{(LAYER_IDX_W - 1) {1'b0}}, 1'b1};
        row_layer_next = second_layer;
        row_mask_next  = first_mask;
      end
      // ranks below col + 1 are the ranks through col
      STEP_AFTER_COL: begin
        row_next       = col_reg + 1'b1;
        row_layer_next = col_inc_layer;
        row_mask_next  = col_mask_reg;
      end
      STEP_INC: begin
        row_next       = row_reg + 1'b1;
        row_layer_next = row_inc_layer;
        row_mask_next  = row_inc_mask;
      end
      default: begin
        row_next       = row_reg;
        row_layer_next = row_layer_reg;
        row_mask_next  = row_mask_reg;
      end
    endcase
    case (term_step)
      STEP_ZERO: begin
        term_next       = {LAYER_IDX_W{1'b0}};
        term_layer_next = first_layer;
      end
      STEP_INC: begin
        term_next       = term_reg + 1'b1;
        term_layer_next = term_inc_layer;
      end
      STEP_ROW: begin
        term_next       = row_reg;
        term_layer_next = row_layer_reg;
      end
      default: begin
        term_next       = term_reg;
        term_layer_next = term_layer_reg;
      end
    endcase
  end

  // W row writes wait five cycles after the row's last term
  always @(posedge clk) begin
    if (!rst_n || flush || (state_reg == ST_IDLE)) begin
      ww_pending_reg <= 1'b0;
      ww_wait_reg    <= 3'd0;
      gap_reg        <= 2'd0;
    end else begin
      if (seq_fire && ww_due) begin
        ww_pending_reg <= 1'b0;
      end else if (seq_fire && (state_reg == ST_W_MAC) && (term_reg + 1'b1 == row_reg)) begin
        ww_pending_reg <= 1'b1;
        ww_wait_reg    <= 3'd4;
        ww_row_reg     <= row_reg;
        ww_layer_reg   <= row_layer_reg;
        ww_mask_reg    <= row_mask_reg;
      end else if (ww_wait_reg != 3'd0) begin
        ww_wait_reg <= ww_wait_reg - 1'b1;
      end
      // the column maximum is ready three cycles after the probe
      if (seq_fire && (state_reg == ST_LDL_PROBE)) begin
        gap_reg <= 2'd2;
      end else if (gap_reg != 2'd0) begin
        gap_reg <= gap_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    col_reg        <= col_next;
    row_reg        <= row_next;
    term_reg       <= term_next;
    col_layer_reg  <= col_layer_next;
    row_layer_reg  <= row_layer_next;
    term_layer_reg <= term_layer_next;
    col_mask_reg   <= col_mask_next;
    row_mask_reg   <= row_mask_next;
    if ((state_reg == ST_IDLE) && inv_start) begin
      layers_reg <= cfg_layers;
      sigma2_reg <= gram_sigma2;
    end
  end

endmodule
