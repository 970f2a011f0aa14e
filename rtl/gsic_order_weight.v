// Weight rows of a SOFT job, one per stage, into the w set of the
// coefficient set being written. For each stage the unit reads sigma2' times
// row k of P from the engine before the filter row is parked over it, forms
// the row factor from 1/mu and 1/Es and then runs the L - 1 entries, one a
// cycle, through a pipeline that takes each entry's column factor from IB_j
// and rounds every weight to its own exponent.
module gsic_order_weight #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    flush,
    start,
    soft_job,
    layers,
    sigma2,
    ib,
    pexp,
    inv_set,
    row_begin,
    row_layer,
    row_rm_mant,
    row_rm_exp,
    row_rs_mant,
    row_rs_exp,
    row_mu_zero,
    row_e_zero,
    row_flag_known,
    row_flag,
    take_hold,
    park_hold,
    cmd_want,
    cmd_word,
    cmd_go,
    rsp_valid,
    rsp_row,
    done,
    w_rd_set,
    w_rd_row,
    w_rd_data
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 2 * COEF_W;
  localparam VEC_W = LANES * WORD_W;
  localparam ENTRIES = LANES - 1;
  localparam ROW_W = ENTRIES * WGT_ENTRY_W;
  localparam MAG_W = COEF_W;
  localparam MAG_LEN_W = 5;
  localparam SQ_W = 2 * WGT_W;
  localparam SUM_W = SQ_W + 1;
  localparam C_W = 8;
  localparam N_W = RECIP_EXP_W + 1;
  localparam SHIFT_W = 6;
  localparam WM_RIGHT_W = 5;
  localparam WM_LEFT_W = 4;
  localparam [WGT_W-1:0] WGT_MAX = {WGT_W{1'b1}};
  localparam [WGT_EXP_W-1:0] WGT_EXP_TOP = {WGT_EXP_W{1'b1}};
  localparam DEPTH = 10;
  // Side-pipe entries read where the partial c and where T are formed
  localparam STAGE_PART = 5;
  localparam STAGE_T = 7;
  // c = C_BASE + nM + nS - hr - p - s - 2 g - cq - 2 eb
  localparam [C_W-1:0] C_BASE = 8'd40;
  // the reciprocals to 8 bits, rnd(R, 9)
  localparam signed [SHIFT_W-1:0] RECIP8_SHIFT = 6'sd9;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Job, latched by the parent when P is handed over
  input wire start;
  input wire soft_job;
  input wire [LAYER_W-1:0] layers;
  input wire [GRAM_W-1:0] sigma2;
  input wire [LANES*IB_W-1:0] ib;
  input wire [LANES*ENG_PEXP_W-1:0] pexp;
  input wire inv_set;

  // Stage taken by the filter's back half, its registers stable until the
  // next take
  input wire row_begin;
  input wire [LAYER_IDX_W-1:0] row_layer;
  input wire [RECIP_OUT_W-1:0] row_rm_mant;
  input wire [RECIP_EXP_W-1:0] row_rm_exp;
  input wire [RECIP_OUT_W-1:0] row_rs_mant;
  input wire [RECIP_EXP_W-1:0] row_rs_exp;
  input wire row_mu_zero;
  input wire row_e_zero;
  input wire row_flag_known;
  input wire row_flag;
  output wire take_hold;
  output wire park_hold;

  // Engine command and its response
  output wire cmd_want;
  output reg [ENG_CMD_W-1:0] cmd_word;
  input wire cmd_go;
  input wire rsp_valid;
  input wire [VEC_W-1:0] rsp_row;
  output wire done;

  // Weight row read
  input wire w_rd_set;
  input wire [LAYER_IDX_W-1:0] w_rd_row;
  output wire [ROW_W-1:0] w_rd_data;

  function [MAG_LEN_W-1:0] bit_length;
    input [MAG_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {MAG_LEN_W{1'b0}};
      for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_length = bit_index[MAG_LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function [MAG_W-1:0] magnitude;
    input [COEF_W-1:0] value;
    begin
      magnitude = value[COEF_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // Part to 8 bits, min(255, rnd(value, shift)), exact left shift for shift <= 0
  function [WGT_W-1:0] part8;
    input [MAG_W-1:0] value;
    input signed [SHIFT_W-1:0] shift;
    reg [MAG_W:0] rounded;
    reg [SHIFT_W-1:0] amount;
    begin
      if (shift > 0) begin
        amount  = shift - 1'b1;
        rounded = (({1'b0, value} >> amount) + 1'b1) >> 1;
        part8   = (|rounded[MAG_W:WGT_W]) ? WGT_MAX : rounded[WGT_W-1:0];
      end else begin
        amount = -shift;
        part8  = value[WGT_W-1:0] << amount;
      end
    end
  endfunction

  // Row control
  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_CMD = 2'd1;
  localparam [1:0] W_WAIT = 2'd2;

  reg [1:0] state_reg;
  reg rsp_kept_reg;
  reg flag_known_reg;
  reg flag_reg;
  reg scale_step_reg;
  reg product_step_reg;
  reg pass_active_reg;
  reg [LAYER_W-1:0] pass_entry_reg;
  reg [LAYER_IDX_W-1:0] pass_row_reg;
  reg [C_W-1:0] pass_rowc_reg;
  reg [WGT_W-1:0] pass_r8_reg;
  reg [VEC_W-1:0] a_row_reg;
  reg [DEPTH-1:0] pipe_valid_reg;
  reg [C_W-1:0] rowc_reg;
  reg [WGT_W-1:0] r8_reg;

  // The flag of the stage is final once the filter's back half parks its row
  wire flag_now = row_flag_known ? row_flag : flag_reg;
  wire row_zero = flag_now || row_mu_zero || row_e_zero || (layers == 1);
  wire row_ready = (state_reg == W_WAIT) && rsp_kept_reg && (flag_known_reg || row_flag_known);
  wire pass_start = row_ready && !row_zero;
  wire last_entry = pass_active_reg && (pass_entry_reg + 5'd2 >= layers);

  assign take_hold = (state_reg != W_IDLE);
  assign park_hold = (state_reg == W_CMD);
  assign cmd_want  = (state_reg == W_CMD) && !pass_active_reg && !flush && rst_n;
  assign done      = (state_reg == W_IDLE) && !pass_active_reg && (pipe_valid_reg == {DEPTH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      state_reg        <= W_IDLE;
      rsp_kept_reg     <= 1'b0;
      flag_known_reg   <= 1'b0;
      scale_step_reg   <= 1'b0;
      product_step_reg <= 1'b0;
      pass_active_reg  <= 1'b0;
    end else begin
      case (state_reg)
        W_IDLE: begin
          if (row_begin && soft_job) begin
            state_reg <= W_CMD;
          end
        end
        W_CMD: begin
          if (cmd_go) begin
            state_reg <= W_WAIT;
          end
        end
        default: begin
          if (row_ready) begin
            state_reg <= W_IDLE;
          end
        end
      endcase
      scale_step_reg   <= row_begin && soft_job;
      product_step_reg <= scale_step_reg;
      if (rsp_valid) begin
        rsp_kept_reg <= 1'b1;
      end else if (row_ready) begin
        rsp_kept_reg <= 1'b0;
      end
      if (state_reg == W_IDLE) begin
        flag_known_reg <= 1'b0;
      end else if (row_flag_known) begin
        flag_known_reg <= 1'b1;
      end
      if (pass_start) begin
        pass_active_reg <= 1'b1;
      end else if (last_entry) begin
        pass_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (row_flag_known) begin
      flag_reg <= row_flag;
    end
    if (rsp_valid) begin
      a_row_reg <= rsp_row;
    end
    if (pass_start) begin
      pass_entry_reg <= {LAYER_W{1'b0}};
      pass_row_reg   <= row_layer;
      pass_rowc_reg  <= rowc_reg;
      pass_r8_reg    <= r8_reg;
    end else if (pass_active_reg) begin
      pass_entry_reg <= pass_entry_reg + 1'b1;
    end
  end

  // sigma2' row k at 15 - s[k] - s[j] per lane, the product of E
  wire [ENG_PEXP_W-1:0] row_pexp = pexp[row_layer*ENG_PEXP_W+:ENG_PEXP_W];

  always @* begin
    cmd_word = {ENG_CMD_W{1'b0}};
    cmd_word[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
    cmd_word[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = row_layer;
    cmd_word[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
    cmd_word[ENG_XSEL_LSB+:2] = ENG_X_IMM;
    cmd_word[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, sigma2};
    cmd_word[ENG_SHIFT_LSB+:ENG_SHIFT_W] = 7'd15 - {{(ENG_SHIFT_W - ENG_PEXP_W) {row_pexp[ENG_PEXP_W-1]}}, row_pexp};
    cmd_word[ENG_SHLANE_LSB+:2] = ENG_SH_MINUS;
    cmd_word[ENG_RSP_LSB+:2] = ENG_RSP_ROW;
  end

  // Row factor: rm8 and rs8 from 1/mu and 1/Es, Yp = rm8 rs8,
  // r8 = min(255, rnd(Yp, hr - 8)) with hr = bitlen(Yp)
  reg [WGT_W-1:0] rm8_reg;
  reg [WGT_W-1:0] rs8_reg;
  reg [N_W-1:0] n_sum_reg;
  reg [SQ_W-1:0] yp_reg;

  wire [MAG_LEN_W-1:0] yp_length = bit_length({{(MAG_W - SQ_W) {1'b0}}, yp_reg});
  wire signed [SHIFT_W-1:0] yp_shift = $signed({1'b0, yp_length}) - 6'sd8;

  always @(posedge clk) begin
    if (row_begin) begin
      rm8_reg   <= part8({{(MAG_W - RECIP_OUT_W) {1'b0}}, row_rm_mant}, RECIP8_SHIFT);
      rs8_reg   <= part8({{(MAG_W - RECIP_OUT_W) {1'b0}}, row_rs_mant}, RECIP8_SHIFT);
      n_sum_reg <= {1'b0, row_rm_exp} + {1'b0, row_rs_exp};
    end
    if (scale_step_reg) begin
      yp_reg <= rm8_reg * rs8_reg;
    end
    if (product_step_reg) begin
      rowc_reg <= C_BASE + {{(C_W - N_W) {1'b0}}, n_sum_reg} - {{(C_W - MAG_LEN_W) {1'b0}}, yp_length};
      r8_reg <= part8({{(MAG_W - SQ_W) {1'b0}}, yp_reg}, yp_shift);
    end
  end

  // Entry pipeline, entry e of row k is layer e, or e + 1 from k on
  wire [LAYER_IDX_W-1:0] pass_lane = (pass_entry_reg[LAYER_IDX_W-1:0] < pass_row_reg) ?
      pass_entry_reg[LAYER_IDX_W-1:0] : pass_entry_reg[LAYER_IDX_W-1:0] + 1'b1;
  wire [WORD_W-1:0] pass_word = a_row_reg[pass_lane*WORD_W+:WORD_W];
  wire [IB_W-1:0] pass_ib = ib[pass_lane*IB_W+:IB_W];

  reg [LAYER_IDX_W-1:0] entry_reg[0:DEPTH-1];
  reg [LAYER_IDX_W-1:0] row_reg[0:DEPTH-1];
  reg [C_W-1:0] rowc_pipe_reg[0:DEPTH-1];
  reg [WGT_W-1:0] r8_pipe_reg[0:DEPTH-1];
  reg signed [SHIFT_W-1:0] g_reg[1:DEPTH-1];

  // 1: part magnitudes and IB_j
  reg [MAG_W-1:0] mag_re_reg;
  reg [MAG_W-1:0] mag_im_reg;
  reg [IB_W-1:0] ib_reg;
  // 2: g = bitlen(max) - 8, eb = bitlen(IB) - 8
  reg [MAG_W-1:0] len_re_reg;
  reg [MAG_W-1:0] len_im_reg;
  reg [IB_W-1:0] ib_len_reg;
  reg signed [SHIFT_W-1:0] eb_reg;
  // 3: parts and ib8 to 8 bits
  reg [WGT_W-1:0] a8_reg;
  reg [WGT_W-1:0] b8_reg;
  reg [WGT_W-1:0] ib8_reg;
  reg signed [SHIFT_W-1:0] eb8_reg;
  // 4: squares
  reg [SQ_W-1:0] sq_a_reg;
  reg [SQ_W-1:0] sq_b_reg;
  reg [SQ_W-1:0] cq_full_reg;
  reg signed [SHIFT_W-1:0] eb_sq_reg;
  // 5: S, and C8 with cq + 2 eb
  reg [SUM_W-1:0] s_reg;
  reg [WGT_W-1:0] c8_reg;
  reg signed [C_W-1:0] cqe_reg;
  // 6: S8 and s
  reg [WGT_W-1:0] s8_reg;
  reg signed [SHIFT_W-1:0] s_shift_reg;
  reg [WGT_W-1:0] c8_hold_reg;
  reg signed [C_W-1:0] cqe_hold_reg;
  // 7: P = S8 C8 and c without p
  reg [SQ_W-1:0] p_full_reg;
  reg signed [C_W-1:0] part_reg;
  // 8: P8 and p
  reg [WGT_W-1:0] p8_reg;
  reg signed [SHIFT_W-1:0] p_shift_reg;
  reg signed [C_W-1:0] part_hold_reg;
  // 9: T and c
  reg [SQ_W-1:0] t_reg;
  reg signed [C_W-1:0] c_reg;
  // 10: we
  reg [SQ_W-1:0] t_out_reg;
  reg signed [C_W-1:0] c_out_reg;
  reg [WGT_EXP_W-1:0] we_reg;

  wire signed [SHIFT_W-1:0] g_value = $signed({1'b0, bit_length(mag_re_reg | mag_im_reg)}) - 6'sd8;
  wire signed [SHIFT_W-1:0] eb_value = $signed(
      {1'b0, bit_length({{(MAG_W - IB_W) {1'b0}}, ib_reg})}
  ) - 6'sd8;
  wire [MAG_LEN_W-1:0] cq_length = bit_length({{(MAG_W - SQ_W) {1'b0}}, cq_full_reg});
  wire signed [SHIFT_W-1:0] cq_value = $signed({1'b0, cq_length}) - 6'sd8;
  wire [MAG_LEN_W-1:0] s_length = bit_length({{(MAG_W - SUM_W) {1'b0}}, s_reg});
  wire signed [SHIFT_W-1:0] s_value = $signed({1'b0, s_length}) - 6'sd8;
  wire [MAG_LEN_W-1:0] p_length = bit_length({{(MAG_W - SQ_W) {1'b0}}, p_full_reg});
  wire signed [SHIFT_W-1:0] p_value = $signed({1'b0, p_length}) - 6'sd8;

  // c without p: rowc - s - 2 g - (cq + 2 eb)
  wire signed [C_W-1:0] part_value = $signed(
      rowc_pipe_reg[STAGE_PART]
  ) - $signed(
      {{(C_W - SHIFT_W) {s_shift_reg[SHIFT_W-1]}}, s_shift_reg}
  ) - $signed(
      {g_reg[STAGE_PART][SHIFT_W-1], g_reg[STAGE_PART], 1'b0}
  ) - cqe_hold_reg;
  wire [MAG_LEN_W-1:0] t_length = bit_length({{(MAG_W - SQ_W) {1'b0}}, t_reg});
  wire signed [C_W-1:0] we_full = c_reg + 8'sd8 - $signed({3'b000, t_length});
  wire [WGT_EXP_W-1:0] we_value = (we_full < 0) ? {WGT_EXP_W{1'b0}} : (we_full > $signed(
      {{(C_W - WGT_EXP_W) {1'b0}}, WGT_EXP_TOP}
  )) ? WGT_EXP_TOP : we_full[WGT_EXP_W-1:0];

  // wm = min(255, rnd(T, c - we)), a right shift past 17 leaves 0
  wire signed [C_W-1:0] wm_shift = c_out_reg - $signed({{(C_W - WGT_EXP_W) {1'b0}}, we_reg});
  wire [WM_RIGHT_W-1:0] wm_right = (wm_shift > 8'sd17) ? 5'd16 : wm_shift[WM_RIGHT_W-1:0] - 1'b1;
  wire [SQ_W:0] wm_rounded = (({1'b0, t_out_reg} >> wm_right) + 1'b1) >> 1;
  wire signed [C_W-1:0] wm_negated = -wm_shift;
  wire [WM_LEFT_W-1:0] wm_left = (wm_negated > 8'sd8) ? 4'd8 : wm_negated[WM_LEFT_W-1:0];
  wire [SQ_W+8:0] wm_raised = {9'd0, t_out_reg} << wm_left;
  wire [WGT_W-1:0] wm_value = (wm_shift > 8'sd17) ? {WGT_W{1'b0}} : (wm_shift > 0) ?
      ((|wm_rounded[SQ_W:WGT_W]) ? WGT_MAX : wm_rounded[WGT_W-1:0]) :
      ((|wm_raised[SQ_W+8:WGT_W]) ? WGT_MAX : wm_raised[WGT_W-1:0]);

  integer stage;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      pipe_valid_reg <= {DEPTH{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[DEPTH-2:0], pass_active_reg};
    end
  end

  always @(posedge clk) begin
    entry_reg[0]     <= pass_entry_reg[LAYER_IDX_W-1:0];
    row_reg[0]       <= pass_row_reg;
    rowc_pipe_reg[0] <= pass_rowc_reg;
    r8_pipe_reg[0]   <= pass_r8_reg;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      entry_reg[stage]     <= entry_reg[stage-1];
      row_reg[stage]       <= row_reg[stage-1];
      rowc_pipe_reg[stage] <= rowc_pipe_reg[stage-1];
      r8_pipe_reg[stage]   <= r8_pipe_reg[stage-1];
    end
    g_reg[1] <= g_value;
    for (stage = 2; stage < DEPTH; stage = stage + 1) begin
      g_reg[stage] <= g_reg[stage-1];
    end

    mag_re_reg <= magnitude(pass_word[COEF_W-1:0]);
    mag_im_reg <= magnitude(pass_word[WORD_W-1:COEF_W]);
    ib_reg <= pass_ib;
    len_re_reg <= mag_re_reg;
    len_im_reg <= mag_im_reg;
    ib_len_reg <= ib_reg;
    eb_reg <= eb_value;
    a8_reg <= part8(len_re_reg, g_reg[1]);
    b8_reg <= part8(len_im_reg, g_reg[1]);
    ib8_reg <= part8({{(MAG_W - IB_W) {1'b0}}, ib_len_reg}, eb_reg);
    eb8_reg <= eb_reg;
    sq_a_reg <= a8_reg * a8_reg;
    sq_b_reg <= b8_reg * b8_reg;
    cq_full_reg <= ib8_reg * ib8_reg;
    eb_sq_reg <= eb8_reg;
    s_reg <= {1'b0, sq_a_reg} + {1'b0, sq_b_reg};
    c8_reg <= part8({{(MAG_W - SQ_W) {1'b0}}, cq_full_reg}, cq_value);
    cqe_reg <= $signed(
        {{(C_W - SHIFT_W) {cq_value[SHIFT_W-1]}}, cq_value}
    ) + $signed(
        {eb_sq_reg[SHIFT_W-1], eb_sq_reg, 1'b0}
    );
    s8_reg <= part8({{(MAG_W - SUM_W) {1'b0}}, s_reg}, s_value);
    s_shift_reg <= s_value;
    c8_hold_reg <= c8_reg;
    cqe_hold_reg <= cqe_reg;
    p_full_reg <= s8_reg * c8_hold_reg;
    part_reg <= part_value;
    p8_reg <= part8({{(MAG_W - SQ_W) {1'b0}}, p_full_reg}, p_value);
    p_shift_reg <= p_value;
    part_hold_reg <= part_reg;
    t_reg <= p8_reg * r8_pipe_reg[STAGE_T];
    c_reg <= part_hold_reg - $signed({{(C_W - SHIFT_W) {p_shift_reg[SHIFT_W-1]}}, p_shift_reg});
    t_out_reg <= t_reg;
    c_out_reg <= c_reg;
    we_reg <= we_value;
  end

  // Two w sets, cleared when the inverse of their coefficient set starts
  wire wr_en = pipe_valid_reg[DEPTH-1] && !flush && rst_n;
  wire [WGT_ENTRY_W-1:0] wr_entry = {we_reg, wm_value};
  wire [2*LANES*ROW_W-1:0] w_rows;

  genvar row;
  genvar entry;
  generate
    for (row = 0; row < 2 * LANES; row = row + 1) begin : g_row
      localparam ROW_SET = (row >= LANES) ? 1'b1 : 1'b0;
      localparam integer ROW_NUMBER = row % LANES;
      localparam [LAYER_IDX_W-1:0] ROW_INDEX = ROW_NUMBER[LAYER_IDX_W-1:0];
      wire row_hit = wr_en && (inv_set == ROW_SET) && (row_reg[DEPTH-1] == ROW_INDEX);
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        localparam integer ENTRY_NUMBER = entry;
        localparam [LAYER_IDX_W-1:0] ENTRY_INDEX = ENTRY_NUMBER[LAYER_IDX_W-1:0];
        reg [WGT_ENTRY_W-1:0] value_reg;

        always @(posedge clk) begin
          if (start && (inv_set == ROW_SET)) begin
            value_reg <= {WGT_ENTRY_W{1'b0}};
          end else if (row_hit && (entry_reg[DEPTH-1] == ENTRY_INDEX)) begin
            value_reg <= wr_entry;
          end
        end

        assign w_rows[(row*ENTRIES+entry)*WGT_ENTRY_W+:WGT_ENTRY_W] = value_reg;
      end
    end
  endgenerate

  wire [LAYER_IDX_W:0] read_index = {1'b0, w_rd_row} + (w_rd_set ? LANES[LAYER_IDX_W:0] : {(LAYER_IDX_W + 1) {1'b0}});

  assign w_rd_data = w_rows[read_index*ROW_W+:ROW_W];

endmodule
