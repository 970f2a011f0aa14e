// Lane pipeline of the inverse engine: the issue interlock, the working
// matrix, the 16 lanes, the shared vectors HV, SV, DG and the layer
// exponents, the lane maximum and the responses. An operation enters at S0
// when the parent fires it and writes at the end of S7.
module gsic_ldl_pipe #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    flush,
    issue_fire,
    issue_op,
    hazard,
    rank,
    stage_vec,
    gram_rd_data,
    pivot_col,
    pivot_exp,
    pivot_wait,
    pivot_now,
    pivot_now_diag,
    clear_exp,
    dg,
    pexp,
    xl,
    wexp,
    rsp_valid,
    rsp
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 2 * COEF_W;
  localparam VEC_W = LANES * WORD_W;
  localparam LANE_SEL_W = $clog2(LANES);
  localparam LAST = 7;
  localparam XL_W = 6;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Issue
  input wire issue_fire;
  input wire [ENG_CMD_W-1:0] issue_op;
  output wire hazard;
  // Position of each layer in the factorization order, for YHI in rank mode
  input wire [LANES*LAYER_IDX_W-1:0] rank;
  input wire [VEC_W-1:0] stage_vec;
  input wire [2*GRAM_W-1:0] gram_rd_data;

  // Pivot row watch and the exponents the sequencer needs
  input wire [LAYER_IDX_W-1:0] pivot_col;
  input wire [LANES*RECIP_EXP_W-1:0] pivot_exp;
  output wire pivot_wait;
  output wire pivot_now;
  output wire [COEF_W-1:0] pivot_now_diag;
  input wire clear_exp;
  output wire [LANES*COEF_W-1:0] dg;
  output wire [LANES*ENG_PEXP_W-1:0] pexp;
  output wire [LANES*XL_W-1:0] xl;
  output wire [LANES*WEXP_W-1:0] wexp;

  // Responses
  output wire rsp_valid;
  output wire [ENG_RSP_W-1:0] rsp;

  // Does a pending write (col, idx, mask) touch a read (col, idx)?
  function overlaps;
    input read_col;
    input [LAYER_IDX_W-1:0] read_idx;
    input write_col;
    input [LAYER_IDX_W-1:0] write_idx;
    input [LANES-1:0] write_mask;
    begin
      if (read_col == write_col) begin
        overlaps = (read_idx == write_idx);
      end else begin
        overlaps = write_mask[read_idx[LANE_SEL_W-1:0]];
      end
    end
  endfunction

  // Shared vectors
  reg [VEC_W-1:0] hv_reg;
  reg [VEC_W-1:0] sv_reg;
  reg [LANES*COEF_W-1:0] dg_reg;
  reg [LANES*ENG_PEXP_W-1:0] pexp_reg;

  // Pipeline S1..S7
  reg [ENG_CMD_W-1:0] op_reg[1:LAST];
  reg [LAST:1] valid_reg;
  reg [WORD_W-1:0] x_reg[2:LAST];
  reg [WORD_W-1:0] gram_word_reg[2:LAST];

  // S7 results
  wire [ENG_CMD_W-1:0] op7 = op_reg[LAST];
  wire [ENG_OP_W-1:0] op7_kind = op7[ENG_OP_LSB+:ENG_OP_W];
  wire op7_lane = valid_reg[LAST] && (op7_kind == ENG_OP_LANE);
  wire [1:0] op7_dest = op7[ENG_DEST_LSB+:2];
  wire [LANES-1:0] op7_mask = op7[ENG_WMASK_LSB+:LANES];
  wire [LAYER_IDX_W-1:0] op7_dest_idx = op7[ENG_DEST_IDX_LSB+:LAYER_IDX_W];
  wire [VEC_W-1:0] lane_word;
  wire [LANES*ENG_BITLEN_W-1:0] lane_bitlen;
  wire [LANES*ENG_BITLEN_W-1:0] lane_probe;
  wire [LANES*ENG_WIDE_W-1:0] lane_wide;
  wire [LANES*ENG_PEXP_W-1:0] lane_texp;

  // Fields of the operation at issue
  wire [ENG_OP_W-1:0] issue_kind = issue_op[ENG_OP_LSB+:ENG_OP_W];
  wire issue_lane_op = (issue_kind == ENG_OP_LANE);
  wire [1:0] issue_x_sel = issue_op[ENG_XSEL_LSB+:2];
  wire [1:0] issue_y_sel = issue_op[ENG_YSEL_LSB+:2];
  wire [ENG_MODE_W-1:0] issue_mode = issue_op[ENG_MODE_LSB+:ENG_MODE_W];
  wire issue_mem_col = issue_op[ENG_MEM_COL_BIT];
  wire [LAYER_IDX_W-1:0] issue_mem_idx = issue_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W];
  wire issue_reads_mem = (issue_kind == ENG_OP_LOAD) ||
      (issue_lane_op && ((issue_y_sel == ENG_Y_MEM) || (issue_mode == ENG_MODE_SUB_MEM)));
  wire issue_reads_sv = ((issue_kind == ENG_OP_LOAD) && issue_op[ENG_LOAD_SV_BIT]) ||
      (issue_lane_op && ((issue_x_sel == ENG_X_SV_AUX) || (issue_x_sel == ENG_X_SV_LANE)));
  wire issue_reads_dg = issue_lane_op && (issue_mode == ENG_MODE_SUB_DG);
  wire issue_reads_pexp = issue_lane_op && (issue_op[ENG_SHLANE_LSB+:2] != ENG_SH_NONE);

  // Y mask, formed at issue and registered into S1: lanes above YHI, or in
  // rank mode the lanes whose rank is above YHI
  wire [LAYER_IDX_W-1:0] issue_yhi = issue_op[ENG_YHI_LSB+:LAYER_IDX_W];
  reg [LANES-1:0] issue_y_zero;
  reg [LANES-1:0] y_zero_reg;
  integer y_lane;

  always @* begin
    for (y_lane = 0; y_lane < LANES; y_lane = y_lane + 1) begin
      if (issue_op[ENG_YHI_RANK_BIT]) begin
        issue_y_zero[y_lane] = issue_op[ENG_YHI_EN_BIT] &&
            (rank[y_lane*LAYER_IDX_W+:LAYER_IDX_W] > issue_yhi);
      end else begin
        issue_y_zero[y_lane] = issue_op[ENG_YHI_EN_BIT] && (y_lane > issue_yhi);
      end
    end
  end

  always @(posedge clk) begin
    y_zero_reg <= issue_y_zero;
  end

  // Pending writes of S1..S7
  reg [LAST:1] pend_mem;
  reg [LAST-1:1] pend_sv;
  reg [LAST-1:1] pend_dg;
  reg [LAST:1] pend_pexp;
  reg [LAST:1] hit_mem;
  reg [LAST:1] hit_pivot;
  integer stage;


  always @* begin
    for (stage = 1; stage <= LAST; stage = stage + 1) begin
      pend_mem[stage] = valid_reg[stage] &&
          (op_reg[stage][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
          (op_reg[stage][ENG_DEST_LSB+:2] == ENG_DEST_MEM);
      if (stage < LAST) begin
        pend_sv[stage] = valid_reg[stage] &&
            (op_reg[stage][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
            (op_reg[stage][ENG_DEST_LSB+:2] == ENG_DEST_SV);
        pend_dg[stage] = valid_reg[stage] &&
            (op_reg[stage][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
            ((op_reg[stage][ENG_DEST_LSB+:2] == ENG_DEST_DG) ||
             (op_reg[stage][ENG_DEST_LSB+:2] == ENG_DEST_MEM));
      end
      pend_pexp[stage] = valid_reg[stage] &&
          (op_reg[stage][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
          (op_reg[stage][ENG_FINAL_LSB+:ENG_FINAL_W] == ENG_FINAL_TEXP);
      hit_mem[stage] = pend_mem[stage] && overlaps(
        issue_mem_col,
        issue_mem_idx,
        op_reg[stage][ENG_DEST_COL_BIT],
        op_reg[stage][ENG_DEST_IDX_LSB+:LAYER_IDX_W],
        op_reg[stage][ENG_WMASK_LSB+:LANES]
      );
      hit_pivot[stage] = pend_mem[stage] && overlaps(
        1'b0,
        pivot_col,
        op_reg[stage][ENG_DEST_COL_BIT],
        op_reg[stage][ENG_DEST_IDX_LSB+:LAYER_IDX_W],
        op_reg[stage][ENG_WMASK_LSB+:LANES]
      );
    end
  end

  // Matrix reads in S0 see a write only after its S7. SV and DG are read in S1.
  assign hazard = (issue_reads_mem && (|hit_mem)) ||
      (issue_reads_sv && (|pend_sv)) ||
      (issue_reads_dg && (|pend_dg)) ||
      (issue_reads_pexp && (|pend_pexp));

  // Pivot row still in flight, or in S7 now
  assign pivot_wait = |hit_pivot[LAST-1:1];
  assign pivot_now = hit_pivot[LAST];
  assign pivot_now_diag = lane_word[pivot_col*WORD_W+:COEF_W];

  // Lane maximum over the operation's mask. A probe is captured in S5 and a
  // snapshot in S7, and an operation that takes its shift from the maximum
  // must reach S4 two cycles later.
  reg     [LANES*ENG_BITLEN_W-1:0] max_in_reg;
  reg     [      ENG_BITLEN_W-1:0] max_group_reg[0:3];
  reg     [      ENG_BITLEN_W-1:0] max_group    [0:3];
  reg     [      ENG_BITLEN_W-1:0] max_all;
  integer                          group;
  integer                          member;

  always @* begin
    for (group = 0; group < 4; group = group + 1) begin
      max_group[group] = {ENG_BITLEN_W{1'b0}};
      for (member = 0; member < 4; member = member + 1) begin
        if ((group * 4 + member < LANES) &&
            (max_in_reg[((group*4+member)%LANES)*ENG_BITLEN_W+:ENG_BITLEN_W] > max_group[group])) begin
          max_group[group] = max_in_reg[((group*4+member)%LANES)*ENG_BITLEN_W+:ENG_BITLEN_W];
        end
      end
    end
    max_all = {ENG_BITLEN_W{1'b0}};
    for (group = 0; group < 4; group = group + 1) begin
      if (max_group_reg[group] > max_all) begin
        max_all = max_group_reg[group];
      end
    end
  end

  reg  [  LANES*XL_W-1:0] xl_reg;
  reg  [LANES*WEXP_W-1:0] wexp_reg;

  // L column exponent sl = max(0, bitlen - 17), W row exponent
  // ew = min(15, max(0, bitlen - 21))
  wire [ENG_BITLEN_W-1:0] l_shift = (max_all > 6'd17) ? max_all - 6'd17 : {ENG_BITLEN_W{1'b0}};
  localparam [ENG_BITLEN_W-1:0] W_BITS_TOP = 21 + ENG_WEXP_MAX;
  localparam [ENG_BITLEN_W-1:0] W_SHIFT_TOP = ENG_WEXP_MAX;
  wire [ENG_BITLEN_W-1:0] w_shift = (max_all > W_BITS_TOP) ? W_SHIFT_TOP :
      (max_all > 6'd21) ? max_all - 6'd21 : {ENG_BITLEN_W{1'b0}};

  // Exponents recorded when their operation takes the dynamic shift in S4
  wire op4_dyn = valid_reg[4] && (op_reg[4][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
                 (op_reg[4][ENG_SHLANE_LSB+:2] == ENG_SH_DYN);
  wire op4_wwrite = op_reg[4][ENG_MODE_LSB+:ENG_MODE_W] == ENG_MODE_SNAP_NEG;
  wire [LAYER_IDX_W-1:0] op4_row = op4_wwrite ? op_reg[4][ENG_DEST_IDX_LSB+:LAYER_IDX_W] :
                                                op_reg[4][ENG_MEM_IDX_LSB+:LAYER_IDX_W];
  wire [RECIP_EXP_W-1:0] op4_exp = pivot_exp[op4_row*RECIP_EXP_W+:RECIP_EXP_W];
  wire [ENG_SHIFT_W-1:0] dyn_shift = op4_wwrite ?
      {{(ENG_SHIFT_W - ENG_BITLEN_W) {1'b0}}, w_shift} + 7'd4 :
      {{(ENG_SHIFT_W - ENG_BITLEN_W) {1'b0}}, l_shift};

  always @(posedge clk) begin
    if (op4_dyn && !op4_wwrite) begin
      xl_reg[op4_row*XL_W+:XL_W] <= 6'd16 + {{(XL_W - RECIP_EXP_W) {1'b0}}, op4_exp} - l_shift;
    end
    if (op4_dyn && op4_wwrite) begin
      wexp_reg[op4_row*WEXP_W+:WEXP_W] <= w_shift[WEXP_W-1:0];
    end
    if (clear_exp) begin
      wexp_reg <= {(LANES * WEXP_W) {1'b0}};
    end
  end

  // Lane maximum capture: probes in S5, snapshots in S7
  wire op5_probe = valid_reg[5] && (op_reg[5][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
                   (op_reg[5][ENG_FINAL_LSB+:ENG_FINAL_W] == ENG_FINAL_PROBE);
  wire op7_snap = op7_lane && (op7[ENG_FINAL_LSB+:ENG_FINAL_W] == ENG_FINAL_SNAP);
  wire [LANES-1:0] op5_mask = op_reg[5][ENG_WMASK_LSB+:LANES];
  integer max_lane;

  always @(posedge clk) begin
    for (max_lane = 0; max_lane < LANES; max_lane = max_lane + 1) begin
      if (op5_probe) begin
        max_in_reg[max_lane*ENG_BITLEN_W+:ENG_BITLEN_W] <= op5_mask[max_lane] ?
            lane_probe[max_lane*ENG_BITLEN_W+:ENG_BITLEN_W] : {ENG_BITLEN_W{1'b0}};
      end else if (op7_snap) begin
        max_in_reg[max_lane*ENG_BITLEN_W+:ENG_BITLEN_W] <= op7_mask[max_lane] ?
            lane_bitlen[max_lane*ENG_BITLEN_W+:ENG_BITLEN_W] : {ENG_BITLEN_W{1'b0}};
      end
    end
    for (max_lane = 0; max_lane < 4; max_lane = max_lane + 1) begin
      max_group_reg[max_lane] <= max_group[max_lane];
    end
  end

  // Pipeline advance
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LAST{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LAST-1:1], issue_fire};
    end
  end

  always @(posedge clk) begin
    op_reg[1] <= issue_op;
    for (stage = 2; stage <= LAST; stage = stage + 1) begin
      op_reg[stage] <= op_reg[stage-1];
    end
  end

  // Working matrix
  wire [      VEC_W-1:0] mem_rd_data;
  wire                   mem_wr_en;
  wire                   mem_wr_col;
  wire [LAYER_IDX_W-1:0] mem_wr_idx;
  wire [      LANES-1:0] mem_wr_mask;

  gsic_ldl_mem #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_mem (
      .clk    (clk),
      .rd_en  (issue_fire && issue_reads_mem),
      .rd_col (issue_mem_col),
      .rd_idx (issue_mem_idx),
      .rd_data(mem_rd_data),
      .wr_en  (mem_wr_en),
      .wr_col (mem_wr_col),
      .wr_idx (mem_wr_idx),
      .wr_mask(mem_wr_mask),
      .wr_data(lane_word)
  );

  // S1 controls
  wire [ENG_CMD_W-1:0] op1 = op_reg[1];
  wire [ENG_OP_W-1:0] op1_kind = op1[ENG_OP_LSB+:ENG_OP_W];
  wire [LAYER_IDX_W-1:0] op1_aux = op1[ENG_AUX_IDX_LSB+:LAYER_IDX_W];
  wire [   WORD_W-1:0] x_bcast = (op1[ENG_XSEL_LSB+:2] == ENG_X_SV_AUX) ?
      sv_reg[op1_aux*WORD_W+:WORD_W] : op1[ENG_IMM_LSB+:WORD_W];
  wire [1:0] y_sel_s1 = (op1_kind == ENG_OP_LOAD) ? ENG_Y_MEM : op1[ENG_YSEL_LSB+:2];
  wire [VEC_W-1:0] y_masked;
  wire gram_swap_s1 = op1[ENG_MEM_IDX_LSB+:LAYER_IDX_W] > op1_aux;
  wire gram_diag_s1 = op1[ENG_MEM_IDX_LSB+:LAYER_IDX_W] == op1_aux;
  wire [   COEF_W-1:0] gram_im_s1 = gram_diag_s1 ? {COEF_W{1'b0}} :
      gram_swap_s1 ? -gram_rd_data[2*GRAM_W-1:GRAM_W] : gram_rd_data[2*GRAM_W-1:GRAM_W];

  always @(posedge clk) begin
    x_reg[2]         <= x_bcast;
    gram_word_reg[2] <= {gram_im_s1, gram_rd_data[GRAM_W-1:0]};
    for (stage = 3; stage <= LAST; stage = stage + 1) begin
      x_reg[stage]         <= x_reg[stage-1];
      gram_word_reg[stage] <= gram_word_reg[stage-1];
    end
  end

  // Loads of HV and SV at S1
  wire load_s1 = valid_reg[1] && (op1_kind == ENG_OP_LOAD);


  assign mem_wr_en   = op7_lane && (op7_dest == ENG_DEST_MEM);
  assign mem_wr_col  = op7[ENG_DEST_COL_BIT];
  assign mem_wr_idx  = op7_dest_idx;
  assign mem_wr_mask = op7_mask;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire lane6 = valid_reg[6] && (op_reg[6][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE);
      wire lane7 = op7_lane;
      localparam [3:0] LANE_INDEX = lane;

      gsic_ldl_lane u_lane (
          .clk(clk),
          .lane_index(LANE_INDEX),
          .s1_mem(mem_rd_data[lane*WORD_W+:WORD_W]),
          .s1_hv(hv_reg[lane*WORD_W+:WORD_W]),
          .s1_sv(sv_reg[lane*WORD_W+:WORD_W]),
          .s1_stage(stage_vec[lane*WORD_W+:WORD_W]),
          .s1_dg(dg_reg[lane*COEF_W+:COEF_W]),
          .s1_x_bcast(x_bcast),
          .s1_x_sel(op1[ENG_XSEL_LSB+:2]),
          .s1_y_sel(y_sel_s1),
          .s1_y_zero(y_zero_reg[lane]),
          .s1_yone_en(op1[ENG_YONE_EN_BIT]),
          .s1_yone(op1[ENG_YONE_LSB+:LAYER_IDX_W]),
          .s1_yone_shift(op1[ENG_YONE_SH_LSB+:4]),
          .s1_sub_dg(op1[ENG_MODE_LSB+:ENG_MODE_W] == ENG_MODE_SUB_DG),
          .s1_y_masked(y_masked[lane*WORD_W+:WORD_W]),
          .s2_x_conj(op_reg[2][ENG_XCONJ_BIT]),
          .s2_y_conj(op_reg[2][ENG_YCONJ_BIT]),
          .s4_x_conj(op_reg[4][ENG_XCONJ_BIT]),
          .s4_snap_neg   (valid_reg[4] && (op_reg[4][ENG_OP_LSB+:ENG_OP_W] == ENG_OP_LANE) &&
                          (op_reg[4][ENG_MODE_LSB+:ENG_MODE_W] == ENG_MODE_SNAP_NEG)),
          .s4_shift(op_reg[4][ENG_SHIFT_LSB+:ENG_SHIFT_W]),
          .s4_shift_lane(op_reg[4][ENG_SHLANE_LSB+:2]),
          .s4_dyn_shift(dyn_shift),
          .s4_pexp(pexp_reg[lane*ENG_PEXP_W+:ENG_PEXP_W]),
          .s5_bitlen(lane_probe[lane*ENG_BITLEN_W+:ENG_BITLEN_W]),
          .s6_mode(lane6 ? op_reg[6][ENG_MODE_LSB+:ENG_MODE_W] : ENG_MODE_PLAIN),
          .s7_final(lane7 ? op7[ENG_FINAL_LSB+:ENG_FINAL_W] : ENG_FINAL_NONE),
          .s7_insert(lane7 && op7[ENG_INS_EN_BIT] && (op7[ENG_INS_LANE_LSB+:LAYER_IDX_W] == lane)),
          .s7_insert_word(op7[ENG_INS_IMM_BIT] ? op7[ENG_IMM_LSB+:WORD_W] : x_reg[LAST]),
          .s7_diag_real(op7[ENG_DIAG_REAL_BIT] && (op7_dest_idx == lane)),
          .s7_word(lane_word[lane*WORD_W+:WORD_W]),
          .s7_bitlen(lane_bitlen[lane*ENG_BITLEN_W+:ENG_BITLEN_W]),
          .s7_wide(lane_wide[lane*ENG_WIDE_W+:ENG_WIDE_W]),
          .s7_texp(lane_texp[lane*ENG_PEXP_W+:ENG_PEXP_W])
      );
    end
  endgenerate

  // Vector registers: HV and SV loads at S1, S7 writes of SV, DG and PEXP
  integer lane_index;

  always @(posedge clk) begin
    if (load_s1 && !op1[ENG_LOAD_SV_BIT]) begin
      hv_reg <= y_masked;
    end
    if (load_s1 && op1[ENG_LOAD_SV_BIT]) begin
      sv_reg <= y_masked;
    end else if (op7_lane && (op7_dest == ENG_DEST_SV)) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        if (op7_mask[lane_index]) begin
          sv_reg[lane_index*WORD_W+:WORD_W] <= lane_word[lane_index*WORD_W+:WORD_W];
        end
      end
    end
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (op7_lane && op7_mask[lane_index] &&
          ((op7_dest == ENG_DEST_DG) ||
           ((op7_dest == ENG_DEST_MEM) && (op7_dest_idx == lane_index[LAYER_IDX_W-1:0])))) begin
        dg_reg[lane_index*COEF_W+:COEF_W] <= lane_word[lane_index*WORD_W+:COEF_W];
      end
      if (op7_lane && op7_mask[lane_index] && (op7[ENG_FINAL_LSB+:ENG_FINAL_W] == ENG_FINAL_TEXP)) begin
        pexp_reg[lane_index*ENG_PEXP_W+:ENG_PEXP_W] <= lane_texp[lane_index*ENG_PEXP_W+:ENG_PEXP_W];
      end
    end
  end

  // Responses, one cycle after S7
  reg                    rsp_valid_reg;
  reg  [  ENG_RSP_W-1:0] rsp_reg;
  reg  [  ENG_RSP_W-1:0] rsp_next;
  reg                    rsp_fire;
  wire [            1:0] op7_rsp = op7[ENG_RSP_LSB+:2];
  wire [LAYER_IDX_W-1:0] op7_aux = op7[ENG_AUX_IDX_LSB+:LAYER_IDX_W];

  always @* begin
    rsp_next = {ENG_RSP_W{1'b0}};
    rsp_next[ENG_RSP_OP_LSB+:ENG_OP_W] = op7_kind;
    rsp_fire = 1'b0;
    case (op7_kind)
      ENG_OP_LANE: begin
        rsp_fire = (op7_rsp != ENG_RSP_NONE);
        case (op7_rsp)
          ENG_RSP_BITLEN: rsp_next[ENG_RSP_DATA_LSB+:LANES*ENG_BITLEN_W] = lane_bitlen;
          ENG_RSP_WIDE:
          rsp_next[ENG_RSP_DATA_LSB+:ENG_WIDE_W] = lane_wide[op7_aux*ENG_WIDE_W+:ENG_WIDE_W];
          default: rsp_next[ENG_RSP_DATA_LSB+:VEC_W] = lane_word;
        endcase
      end
      ENG_OP_GRAM: begin
        rsp_fire = 1'b1;
        rsp_next[ENG_RSP_DATA_LSB+:WORD_W] = gram_word_reg[LAST];
      end
      ENG_OP_DIAG: begin
        rsp_fire = 1'b1;
        rsp_next[ENG_RSP_DATA_LSB+:LANES*COEF_W] = dg_reg;
      end
      ENG_OP_ACQUIRE: begin
        rsp_fire = 1'b1;
        rsp_next[ENG_RSP_DATA_LSB+:LANES*COEF_W] = dg_reg;
        rsp_next[ENG_RSP_S_LSB+:LANES*ENG_PEXP_W] = pexp_reg;
      end
      default: begin
        rsp_fire = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= valid_reg[LAST] && rsp_fire;
    end
  end

  always @(posedge clk) begin
    if (valid_reg[LAST] && rsp_fire) begin
      rsp_reg <= rsp_next;
    end
  end

  assign rsp_valid = rsp_valid_reg && !flush && rst_n;
  assign rsp       = rsp_reg;

  assign dg        = dg_reg;
  assign pexp      = pexp_reg;
  assign xl        = xl_reg;
  assign wexp      = wexp_reg;

endmodule
