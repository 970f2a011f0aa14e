// The 64-lane complex MAC array: one dot product sum(conj(s) v) per cycle,
// with s an H column from a bank and v the held y RE, the held H column or
// s itself. Raw 40-bit results queue in an output FIFO, where the diagonal
// of each Gram fixes the PRB's block exponent before anything of that PRB is
// normalized and written out. A z word waits in the FIFO until gsic_sic has
// taken the previous occupant of its slot, so issue never stalls on that.
// A pop that meets the end of the y stream at a read cut is taken and
// dropped, so every op handed over is eventually accepted. In SOFT each z
// result also takes its soft symbol from gsic_soft at the head, and the add
// stages behind the normalizer turn z' into ztilde' before the write. The
// exponent of a SOFT PRB comes from G[i][i] plus the load lam_i of its vbar
// set, and the loads are rounded in the imaginary half of the normalizer
// while the real diagonal is flushed, each with IB_i of the same set beside.
// gsic_array_rank ranks the same diagonal writes for the factorization order
// of the inverse engine.
module gsic_array #(
    parameter NUM_ANT    = 64,
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_ant,
    cfg_layers,
    cfg_sigma2,
    cfg_op,
    cfg_qam,
    op_valid,
    op_ready,
    op_kind,
    op_bank,
    op_col,
    op_i,
    op_j,
    op_pop,
    op_par,
    op_last,
    y_valid,
    y_cut,
    y_ready,
    y_data,
    hb_rd_en,
    hb_rd_bank,
    hb_rd_col,
    hb_rd_data,
    gram_wr_en,
    gram_wr_row,
    gram_wr_col,
    gram_wr_data,
    gram_sigma2,
    gram_load,
    gram_rank,
    gram_order,
    gram_done,
    zf_wr_en,
    zf_wr_slot,
    zf_wr_pos,
    zf_wr_data,
    z_re_done,
    z_re_slot,
    zf_take_valid,
    zf_take_slot,
    xb_valid,
    xb_ready,
    xb_data,
    lam_rd_set,
    lam_rd_data,
    lam_rd_ib
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam DOT_W = 2 * SAMPLE_W + 2;
  localparam LEVELS = $clog2(NUM_ANT);
  localparam SUM_W = DOT_W + LEVELS;
  localparam TREE_LAT = (LEVELS + 1) / 2;
  localparam LANE_LAT = 3;
  localparam PIPE_LAT = LANE_LAT + TREE_LAT;
  localparam NORM_W = (GRAM_W > Z_W) ? GRAM_W : Z_W;
  localparam [GRAM_W-1:0] SIGMA2_FLOOR = SIGMA2_MIN;
  localparam SHIFT_W = 6;
  localparam LEN_W = 6;
  localparam GRAM_PEND_W = 5;

  // Output FIFO and the credit that keeps it from overflowing. The depth
  // covers the pipeline (8) plus the wait at a group boundary, when slot 0
  // of the next group sits at the head until the sic has started the group
  // before it and taken its slot 0 (about 8 more cycles).
  localparam FIFO_DEPTH = 24;
  localparam FIFO_COUNT_W = 5;
  localparam CREDIT_W = 5;

  // Result tag: kind, i, j, parity, last
  localparam RES_TAG_W = 2 + 2 * LAYER_IDX_W + 2;
  localparam RES_W = RES_TAG_W + 2 * ACC_W;

  // Normalizer destinations
  localparam [1:0] DEST_GRAM = 2'd0;
  localparam [1:0] DEST_Z = 2'd1;
  localparam [1:0] DEST_SIGMA2 = 2'd2;

  // Exponent sequence
  localparam [2:0] EXP_IDLE = 3'd0;
  localparam [2:0] EXP_SUM = 3'd1;
  localparam [2:0] EXP_LEN = 3'd2;
  localparam [2:0] EXP_FIX = 3'd3;
  localparam [2:0] EXP_FLUSH = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [SIGMA2_W-1:0] cfg_sigma2;
  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [DESC_QAM_W-1:0] cfg_qam;

  input wire op_valid;
  output wire op_ready;
  input wire [1:0] op_kind;
  input wire op_bank;
  input wire [LAYER_IDX_W-1:0] op_col;
  input wire [LAYER_IDX_W-1:0] op_i;
  input wire [LAYER_IDX_W-1:0] op_j;
  input wire op_pop;
  input wire op_par;
  input wire op_last;

  input wire y_valid;
  input wire y_cut;
  output wire y_ready;
  input wire [LANE_DATA_W-1:0] y_data;

  output wire hb_rd_en;
  output wire hb_rd_bank;
  output wire [LAYER_IDX_W-1:0] hb_rd_col;
  input wire [LANE_DATA_W-1:0] hb_rd_data;

  output wire gram_wr_en;
  output wire [LAYER_IDX_W-1:0] gram_wr_row;
  output wire [LAYER_IDX_W-1:0] gram_wr_col;
  output wire [2*GRAM_W-1:0] gram_wr_data;
  output reg [GRAM_W-1:0] gram_sigma2;
  output wire [MAX_LAYERS*GRAM_W-1:0] gram_load;
  output wire [MAX_LAYERS*LAYER_IDX_W-1:0] gram_rank;
  output wire [MAX_LAYERS*LAYER_IDX_W-1:0] gram_order;
  output wire gram_done;

  output wire zf_wr_en;
  output wire [SLOT_W-1:0] zf_wr_slot;
  output wire [LAYER_IDX_W-1:0] zf_wr_pos;
  output wire [ZF_W-1:0] zf_wr_data;
  output wire z_re_done;
  output wire [SLOT_W-1:0] z_re_slot;

  input wire zf_take_valid;
  input wire [SLOT_W-1:0] zf_take_slot;

  input wire xb_valid;
  output wire xb_ready;
  input wire [CPX_XBAR_W-1:0] xb_data;

  output wire lam_rd_set;
  input wire [MAX_LAYERS*LAM_W-1:0] lam_rd_data;
  input wire [MAX_LAYERS*IB_W-1:0] lam_rd_ib;

  wire clear = !rst_n || flush;
  wire op_soft = (cfg_op == OP_SOFT);

  // Op acceptance
  reg [CREDIT_W-1:0] credit_reg;

  wire is_pop = (op_kind == OPK_Z) && op_pop;
  wire pop_cut = is_pop && y_cut;
  wire accept_ok = rst_n && !flush && (credit_reg != FIFO_DEPTH[CREDIT_W-1:0]);
  wire accept = op_valid && op_ready;
  wire issue = accept && !pop_cut;
  wire produce = issue && (op_kind != OPK_GRAM_LOAD);

  assign op_ready   = accept_ok && (!is_pop || y_valid || y_cut);
  assign y_ready    = accept_ok && op_valid && is_pop;
  assign hb_rd_en   = issue;
  assign hb_rd_bank = op_bank;
  assign hb_rd_col  = op_col;

  reg [LANE_DATA_W-1:0] held_y_reg;

  always @(posedge clk) begin
    if (y_valid && y_ready) begin
      held_y_reg <= y_data;
    end
  end

  // Stage 1: the column arrives from the bank
  reg                   s1_valid_reg;
  reg [            1:0] s1_kind_reg;
  reg [LAYER_IDX_W-1:0] s1_i_reg;
  reg [LAYER_IDX_W-1:0] s1_j_reg;
  reg                   s1_par_reg;
  reg                   s1_last_reg;

  always @(posedge clk) begin
    if (clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_kind_reg <= op_kind;
      s1_i_reg    <= op_i;
      s1_j_reg    <= op_j;
      s1_par_reg  <= op_par;
      s1_last_reg <= op_last;
    end
  end

  // Lanes at or above ant are held at zero
  reg [NUM_ANT-1:0] lane_mask_reg;

  integer lane_index;
  always @(posedge clk) begin
    for (lane_index = 0; lane_index < NUM_ANT; lane_index = lane_index + 1) begin
      case (cfg_ant)
        ANT_16:  lane_mask_reg[lane_index] <= (lane_index < 16);
        ANT_32:  lane_mask_reg[lane_index] <= (lane_index < 32);
        default: lane_mask_reg[lane_index] <= 1'b1;
      endcase
    end
  end

  wire [LANE_DATA_W-1:0] s_vec;
  reg [LANE_DATA_W-1:0] held_h_reg;
  wire [LANE_DATA_W-1:0] v_vec = (s1_kind_reg == OPK_GRAM_DIAG) ? s_vec :
                                 (s1_kind_reg == OPK_GRAM) ? held_h_reg : held_y_reg;

  always @(posedge clk) begin
    if (s1_valid_reg && (s1_kind_reg == OPK_GRAM_LOAD)) begin
      held_h_reg <= s_vec;
    end
  end

  wire [NUM_ANT*DOT_W-1:0] dot_re;
  wire [NUM_ANT*DOT_W-1:0] dot_im;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_ANT; lane = lane + 1) begin : g_lane
      assign s_vec[lane*CPX_SAMPLE_W+:CPX_SAMPLE_W] =
          hb_rd_data[lane*CPX_SAMPLE_W+:CPX_SAMPLE_W] & {CPX_SAMPLE_W{lane_mask_reg[lane]}};

      gsic_array_lane u_lane (
          .clk   (clk),
          .s_word(s_vec[lane*CPX_SAMPLE_W+:CPX_SAMPLE_W]),
          .v_word(v_vec[lane*CPX_SAMPLE_W+:CPX_SAMPLE_W]),
          .dot_re(dot_re[lane*DOT_W+:DOT_W]),
          .dot_im(dot_im[lane*DOT_W+:DOT_W])
      );
    end
  endgenerate

  wire signed [SUM_W-1:0] sum_re;
  wire signed [SUM_W-1:0] sum_im;

  gsic_array_tree #(
      .INPUTS(NUM_ANT),
      .IN_W  (DOT_W)
  ) u_tree_re (
      .clk    (clk),
      .in_data(dot_re),
      .sum    (sum_re)
  );

  gsic_array_tree #(
      .INPUTS(NUM_ANT),
      .IN_W  (DOT_W)
  ) u_tree_im (
      .clk    (clk),
      .in_data(dot_im),
      .sum    (sum_im)
  );

  // Result tags beside the lanes and the tree
  reg     [ PIPE_LAT-1:0] tag_valid_reg;
  reg     [RES_TAG_W-1:0] tag_reg       [0:PIPE_LAT-1];

  integer                 stage;
  always @(posedge clk) begin
    if (clear) begin
      tag_valid_reg <= {PIPE_LAT{1'b0}};
    end else begin
      tag_valid_reg <= {
        tag_valid_reg[PIPE_LAT-2:0], s1_valid_reg && (s1_kind_reg != OPK_GRAM_LOAD)
      };
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= {s1_kind_reg, s1_i_reg, s1_j_reg, s1_par_reg, s1_last_reg};
    for (stage = 1; stage < PIPE_LAT; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  // Output FIFO of raw results
  wire                    fifo_out_valid;
  wire                    fifo_pop;
  wire [       RES_W-1:0] fifo_out_data;
  wire                    head_pop;
  wire [       ACC_W-1:0] result_re = {{(ACC_W - SUM_W) {sum_re[SUM_W-1]}}, sum_re};
  wire [       ACC_W-1:0] result_im = {{(ACC_W - SUM_W) {sum_im[SUM_W-1]}}, sum_im};

  // The credit bounds every result in flight, so in_ready is always high
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    fifo_in_ready;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gsic_fifo #(
      .WIDTH  (RES_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (tag_valid_reg[PIPE_LAT-1]),
      .in_ready (fifo_in_ready),
      .in_data  ({tag_reg[PIPE_LAT-1], result_im, result_re}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  always @(posedge clk) begin
    if (clear) begin
      credit_reg <= {CREDIT_W{1'b0}};
    end else if (produce && !fifo_pop) begin
      credit_reg <= credit_reg + 1'b1;
    end else if (fifo_pop && !produce) begin
      credit_reg <= credit_reg - 1'b1;
    end
  end

  // Head register: the FIFO's wide read select gets a stage of its own, and
  // a pop refills the head in the same cycle
  reg             head_valid_reg;
  reg [RES_W-1:0] head_data_reg;

  assign fifo_pop = fifo_out_valid && (!head_valid_reg || head_pop);

  always @(posedge clk) begin
    if (clear) begin
      head_valid_reg <= 1'b0;
    end else if (fifo_pop) begin
      head_valid_reg <= 1'b1;
    end else if (head_pop) begin
      head_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      head_data_reg <= fifo_out_data;
    end
  end

  wire head_valid = head_valid_reg;
  wire [RES_W-1:0] head_data = head_data_reg;

  wire signed [ACC_W-1:0] head_re = head_data[ACC_W-1:0];
  wire signed [ACC_W-1:0] head_im = head_data[2*ACC_W-1:ACC_W];
  wire [RES_TAG_W-1:0] head_tag = head_data[RES_W-1:2*ACC_W];
  wire [1:0] head_kind = head_tag[RES_TAG_W-1-:2];
  wire [LAYER_IDX_W-1:0] head_i = head_tag[2*LAYER_IDX_W+1:LAYER_IDX_W+2];
  wire [LAYER_IDX_W-1:0] head_j = head_tag[LAYER_IDX_W+1:2];
  wire head_par = head_tag[1];
  wire head_last = head_tag[0];

  // Block exponent and the held diagonal
  reg [2:0] exp_state_reg;
  reg exp_par_reg;
  reg [1:0] exp_valid_reg;
  reg [SHIFT_W-1:0] gram_shift_reg[0:1];
  reg [SHIFT_W-1:0] z_shift_reg[0:1];
  reg [LAYER_IDX_W-1:0] diag_cnt_reg;
  reg [LAYER_IDX_W-1:0] flush_cnt_reg;
  reg flush_sigma2_reg;
  reg diag_sum_valid_reg;
  reg diag_sum_first_reg;
  reg [ACC_W:0] diag_sum_reg;
  reg [ACC_W:0] diag_max_reg;
  reg [LEN_W-1:0] diag_len_reg;

  // Loads of the Gram being flushed
  reg [GRAM_PEND_W-1:0] gram_pend_reg;
  reg lam_set_reg;
  reg lam_sel_set_reg;
  reg lam_old_set_reg;
  reg [LAM_W-1:0] lam_sel_reg;
  reg [LAYER_IDX_W-1:0] lam_index;
  reg [LAM_W-1:0] lam_pick;
  reg [IB_W-1:0] ib_sel_reg;
  reg [IB_W-1:0] ib_pick;

  reg [ACC_W-1:0] chain_value_reg[0:MAX_LAYERS-1];
  reg [LAYER_IDX_W-1:0] chain_col_reg[0:MAX_LAYERS-1];
  reg chain_last_reg[0:MAX_LAYERS-1];

  // z slots the array may write: opened by the sic's take, closed when the
  // last position of an RE leaves the FIFO
  reg [GROUP_RES-1:0] slot_open_reg;

  // Sixteen layers wrap to a last index of 15 in four bits
  wire [LAYER_IDX_W-1:0] last_layer = cfg_layers[LAYER_IDX_W-1:0] - 1'b1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_layers = cfg_layers[LAYER_W-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire exp_idle = (exp_state_reg == EXP_IDLE);
  wire exp_flush = (exp_state_reg == EXP_FLUSH);
  wire lam_ok = !op_soft || ((lam_sel_set_reg == head_par) && (lam_old_set_reg == head_par));
  wire diag_pop = head_valid && (head_kind == OPK_GRAM_DIAG) && exp_idle && lam_ok;
  wire gram_pop = head_valid && (head_kind == OPK_GRAM) && !exp_flush && exp_valid_reg[head_par];
  wire take_now = zf_take_valid && (zf_take_slot == head_i);
  wire [1:0] k_ready;
  wire soft_ok = !op_soft || (xb_valid && k_ready[head_par]);
  wire z_pop = head_valid && (head_kind == OPK_Z) && !exp_flush && exp_valid_reg[head_par] &&
               (slot_open_reg[head_i] || take_now) && soft_ok;
  wire diag_final = diag_pop && (diag_cnt_reg == last_layer);
  wire flush_end = exp_flush && !flush_sigma2_reg && (flush_cnt_reg == last_layer);

  assign head_pop = diag_pop || gram_pop || z_pop;
  assign xb_ready = op_soft && z_pop;

  // Loads of the Gram's set: lam_i from gsic_soft in SOFT, sigma2 in SIC and
  // MMSE. lam_rd_set names the oldest Gram issued whose loads are not yet
  // flushed. Consecutive Grams alternate parity, so when one flushes while
  // another is pending the set flips. lam_sel_reg holds the load of the next
  // diagonal to pop or to flush, so the wide select is a stage ahead. The
  // diagonal waits until the set has been steady for two cycles, so the read
  // port may lag the set by a cycle. Only two Grams issued back to back at
  // one layer can ever wait.
  wire gram_push = issue && (op_kind == OPK_GRAM_DIAG) && (op_i == {LAYER_IDX_W{1'b0}});

  always @(posedge clk) begin
    if (clear) begin
      gram_pend_reg <= {GRAM_PEND_W{1'b0}};
      lam_set_reg   <= 1'b0;
    end else begin
      gram_pend_reg <= gram_pend_reg + {{(GRAM_PEND_W - 1) {1'b0}}, gram_push} -
                       {{(GRAM_PEND_W - 1) {1'b0}}, flush_end};
      if (gram_push && ((gram_pend_reg == {GRAM_PEND_W{1'b0}}) ||
                        (flush_end && (gram_pend_reg == {{(GRAM_PEND_W - 1) {1'b0}}, 1'b1})))) begin
        lam_set_reg <= op_par;
      end else if (flush_end && (gram_pend_reg > {{(GRAM_PEND_W - 1) {1'b0}}, 1'b1})) begin
        lam_set_reg <= !lam_set_reg;
      end
    end
  end

  assign lam_rd_set = lam_set_reg;

  always @(*) begin
    if (exp_idle) begin
      lam_index = diag_cnt_reg + {{(LAYER_IDX_W - 1) {1'b0}}, diag_pop};
    end else if (exp_flush && !flush_sigma2_reg && !flush_end) begin
      lam_index = flush_cnt_reg + 1'b1;
    end else begin
      lam_index = {LAYER_IDX_W{1'b0}};
    end
  end

  integer lam_lane;
  always @(*) begin
    lam_pick = lam_rd_data[LAM_W-1:0];
    ib_pick  = lam_rd_ib[IB_W-1:0];
    for (lam_lane = 1; lam_lane < MAX_LAYERS; lam_lane = lam_lane + 1) begin
      if (lam_index == lam_lane[LAYER_IDX_W-1:0]) begin
        lam_pick = lam_rd_data[lam_lane*LAM_W+:LAM_W];
        ib_pick  = lam_rd_ib[lam_lane*IB_W+:IB_W];
      end
    end
  end

  always @(posedge clk) begin
    lam_sel_reg     <= op_soft ? lam_pick : {{(LAM_W - SIGMA2_W) {1'b0}}, cfg_sigma2};
    ib_sel_reg      <= ib_pick;
    lam_sel_set_reg <= lam_set_reg;
    lam_old_set_reg <= lam_sel_set_reg;
  end

  function [LEN_W-1:0] bit_length;
    input [ACC_W:0] value;
    integer bit_index;
    begin
      bit_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index <= ACC_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_length = bit_index[LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (clear) begin
      exp_state_reg    <= EXP_IDLE;
      exp_valid_reg    <= 2'b00;
      diag_cnt_reg     <= {LAYER_IDX_W{1'b0}};
      flush_cnt_reg    <= {LAYER_IDX_W{1'b0}};
      flush_sigma2_reg <= 1'b0;
    end else begin
      case (exp_state_reg)
        EXP_IDLE: begin
          if (diag_pop) begin
            if (diag_cnt_reg == {LAYER_IDX_W{1'b0}}) begin
              exp_valid_reg[head_par] <= 1'b0;
            end
            if (diag_final) begin
              diag_cnt_reg  <= {LAYER_IDX_W{1'b0}};
              exp_par_reg   <= head_par;
              exp_state_reg <= EXP_SUM;
            end else begin
              diag_cnt_reg <= diag_cnt_reg + 1'b1;
            end
          end
        end
        EXP_SUM: begin
          exp_state_reg <= EXP_LEN;
        end
        EXP_LEN: begin
          exp_state_reg <= EXP_FIX;
        end
        EXP_FIX: begin
          flush_sigma2_reg <= 1'b1;
          flush_cnt_reg    <= {LAYER_IDX_W{1'b0}};
          exp_state_reg    <= EXP_FLUSH;
        end
        default: begin
          if (flush_sigma2_reg) begin
            flush_sigma2_reg <= 1'b0;
          end else if (flush_end) begin
            exp_valid_reg[exp_par_reg] <= 1'b1;
            exp_state_reg              <= EXP_IDLE;
          end else begin
            flush_cnt_reg <= flush_cnt_reg + 1'b1;
          end
        end
      endcase
    end
  end

  // m = max of G[i][i] + lam_i, k = bitlen(m) - 16, so k runs up to 23. Each
  // diagonal gets its load as it pops and the maximum follows a cycle later,
  // in EXP_SUM for the last one. G[i][i] is never negative. The normalizer
  // takes rnd shift + 15, which is bitlen - 1 for G' and bitlen + 1 for z'.
  always @(posedge clk) begin
    if (clear) begin
      diag_sum_valid_reg <= 1'b0;
    end else begin
      diag_sum_valid_reg <= diag_pop;
    end
  end

  always @(posedge clk) begin
    if (diag_pop) begin
      diag_sum_reg       <= {1'b0, head_re} + {{(ACC_W + 1 - LAM_W) {1'b0}}, lam_sel_reg};
      diag_sum_first_reg <= (diag_cnt_reg == {LAYER_IDX_W{1'b0}});
    end
    if (diag_sum_valid_reg && (diag_sum_first_reg || (diag_sum_reg > diag_max_reg))) begin
      diag_max_reg <= diag_sum_reg;
    end
    if (exp_state_reg == EXP_LEN) begin
      diag_len_reg <= bit_length(diag_max_reg);
    end
    if (exp_state_reg == EXP_FIX) begin
      gram_shift_reg[exp_par_reg] <= diag_len_reg - 1'b1;
      z_shift_reg[exp_par_reg]    <= diag_len_reg + 1'b1;
    end
  end

  // Raw diagonal entries wait here in arrival order
  integer link;
  always @(posedge clk) begin
    for (link = 0; link < MAX_LAYERS; link = link + 1) begin
      if (exp_flush && !flush_sigma2_reg) begin
        if (link < MAX_LAYERS - 1) begin
          chain_value_reg[link] <= chain_value_reg[link+1];
          chain_col_reg[link]   <= chain_col_reg[link+1];
          chain_last_reg[link]  <= chain_last_reg[link+1];
        end
      end else if (diag_pop && (diag_cnt_reg == link[LAYER_IDX_W-1:0])) begin
        chain_value_reg[link] <= head_re;
        chain_col_reg[link]   <= head_j;
        chain_last_reg[link]  <= head_last;
      end
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      slot_open_reg <= {GROUP_RES{1'b1}};
    end else begin
      slot_open_reg <= (slot_open_reg |
                        ({{(GROUP_RES - 1) {1'b0}}, zf_take_valid} << zf_take_slot)) &
                       ~({{(GROUP_RES - 1) {1'b0}}, z_pop && head_last} << head_i);
    end
  end

  // Normalizer input: sigma2 and the held diagonal during the flush, else
  // the FIFO head. The imaginary half takes the diagonal's load meanwhile.
  reg                   n_in_valid;
  reg                   n_in_load;
  reg [            1:0] n_in_dest;
  reg [LAYER_IDX_W-1:0] n_in_i;
  reg [LAYER_IDX_W-1:0] n_in_j;
  reg                   n_in_last;
  reg [      ACC_W-1:0] n_in_re;
  reg [      ACC_W-1:0] n_in_im;
  reg [    SHIFT_W-1:0] n_in_amount;

  always @(*) begin
    n_in_valid  = 1'b0;
    n_in_load   = 1'b0;
    n_in_dest   = DEST_GRAM;
    n_in_i      = head_i;
    n_in_j      = head_j;
    n_in_last   = head_last;
    n_in_re     = head_re;
    n_in_im     = head_im;
    n_in_amount = gram_shift_reg[head_par];
    if (exp_flush) begin
      n_in_valid  = 1'b1;
      n_in_amount = gram_shift_reg[exp_par_reg];
      n_in_im     = {ACC_W{1'b0}};
      if (flush_sigma2_reg) begin
        n_in_dest = DEST_SIGMA2;
        n_in_re   = {{(ACC_W - SIGMA2_W) {1'b0}}, cfg_sigma2};
        n_in_last = 1'b0;
      end else begin
        n_in_load = 1'b1;
        n_in_i    = chain_col_reg[0];
        n_in_j    = chain_col_reg[0];
        n_in_re   = chain_value_reg[0];
        n_in_im   = {{(ACC_W - LAM_W) {1'b0}}, lam_sel_reg};
        n_in_last = chain_last_reg[0];
      end
    end else if (z_pop) begin
      n_in_valid  = 1'b1;
      n_in_dest   = DEST_Z;
      n_in_amount = z_shift_reg[head_par];
    end else if (gram_pop) begin
      n_in_valid = 1'b1;
    end
  end

  wire signed [NORM_W-1:0] norm_re;
  wire signed [NORM_W-1:0] norm_im;

  gsic_array_norm u_norm_re (
      .clk      (clk),
      .in_value (n_in_re),
      .in_amount(n_in_amount),
      .in_narrow(n_in_dest == DEST_Z),
      .out_value(norm_re)
  );

  gsic_array_norm u_norm_im (
      .clk      (clk),
      .in_value (n_in_im),
      .in_amount(n_in_amount),
      .in_narrow(n_in_dest == DEST_Z),
      .out_value(norm_im)
  );

  // Tags of the two normalizer stages
  reg [1:0] n_valid_reg;
  reg [1:0] n_dest_reg[0:1];
  reg [LAYER_IDX_W-1:0] n_i_reg[0:1];
  reg [LAYER_IDX_W-1:0] n_j_reg[0:1];
  reg [1:0] n_last_reg;
  reg [1:0] n_load_reg;
  reg [1:0] n_par_reg;

  always @(posedge clk) begin
    if (clear) begin
      n_valid_reg <= 2'b00;
    end else begin
      n_valid_reg <= {n_valid_reg[0], n_in_valid};
    end
  end

  always @(posedge clk) begin
    n_dest_reg[0] <= n_in_dest;
    n_i_reg[0]    <= n_in_i;
    n_j_reg[0]    <= n_in_j;
    n_last_reg[0] <= n_in_last;
    n_load_reg[0] <= n_in_load;
    n_par_reg[0]  <= exp_par_reg;
    n_dest_reg[1] <= n_dest_reg[0];
    n_i_reg[1]    <= n_i_reg[0];
    n_j_reg[1]    <= n_j_reg[0];
    n_last_reg[1] <= n_last_reg[0];
    n_load_reg[1] <= n_load_reg[0];
    n_par_reg[1]  <= n_par_reg[0];
  end

  // Writes
  wire out_gram = n_valid_reg[1] && (n_dest_reg[1] == DEST_GRAM);
  wire out_z = n_valid_reg[1] && (n_dest_reg[1] == DEST_Z);
  wire out_sigma2 = n_valid_reg[1] && (n_dest_reg[1] == DEST_SIGMA2);
  wire out_load = out_gram && n_load_reg[1];

  assign gram_wr_en   = out_gram;
  assign gram_wr_row  = n_i_reg[1];
  assign gram_wr_col  = n_j_reg[1];
  assign gram_wr_data = {norm_im[GRAM_W-1:0] & {GRAM_W{!out_load}}, norm_re[GRAM_W-1:0]};
  wire gram_last_write = out_gram && n_last_reg[1];

  assign z_re_done = out_z && n_last_reg[1];
  assign z_re_slot = n_i_reg[1];

  // sigma2' is held at SIGMA2_MIN or above in every op. Below about 11 LSB
  // the Gram store's rounding can make the stored A indefinite, and the
  // engine's rounding can then clamp a pivot that cascades. Where the floor
  // binds, the SOFT loads follow it in u_add.
  wire sigma2_low = (norm_re < $signed(SIGMA2_FLOOR));
  wire [GRAM_W-1:0] sigma2_next = sigma2_low ? SIGMA2_FLOOR : norm_re[GRAM_W-1:0];

  always @(posedge clk) begin
    if (out_sigma2) begin
      gram_sigma2 <= sigma2_next;
    end
  end

  // Loads, ztilde factors, the ztilde add and the fill write, three cycles
  // after the normalizer. In SOFT the positions of a z op are its layers.
  wire [QAM_W-1:0] load_qam = cfg_qam[n_i_reg[1]*QAM_W+:QAM_W];
  wire load_last = (n_i_reg[1] == last_layer);
  wire [QAM_W-1:0] head_qam = cfg_qam[head_j*QAM_W+:QAM_W];
  wire k_clear = diag_pop && (diag_cnt_reg == {LAYER_IDX_W{1'b0}});
  /* verilator lint_off UNUSEDSIGNAL */
  wire zf_wr_last;
  /* verilator lint_on UNUSEDSIGNAL */

  gsic_array_add #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_add (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .op_soft    (op_soft),
      .sigma2_load(out_sigma2),
      .sigma2_next(sigma2_next),
      .sigma2_bind(sigma2_low),
      .sigma2     (gram_sigma2),
      .load_valid (out_load),
      .load_par   (n_par_reg[1]),
      .load_layer (n_i_reg[1]),
      .load_qam   (load_qam),
      .load_last  (load_last),
      .load_value (norm_im[GRAM_W-1:0]),
      .load_ib    (ib_sel_reg),
      .load       (gram_load),
      .k_clear    (k_clear),
      .k_clear_par(head_par),
      .k_ready    (k_ready),
      .pop        (z_pop),
      .pop_par    (head_par),
      .pop_layer  (head_j),
      .pop_qam    (head_qam),
      .pop_x6     (xb_data),
      .z_valid    (out_z),
      .z_slot     (n_i_reg[1]),
      .z_pos      (n_j_reg[1]),
      .z_last     (n_last_reg[1]),
      .z_value    ({norm_im[Z_W-1:0], norm_re[Z_W-1:0]}),
      .wr_en      (zf_wr_en),
      .wr_slot    (zf_wr_slot),
      .wr_pos     (zf_wr_pos),
      .wr_last    (zf_wr_last),
      .wr_data    (zf_wr_data)
  );

  // Factorization order from the flushed diagonal
  gsic_array_rank #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_rank (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (out_sigma2),
      .diag_valid(out_load),
      .diag_layer(n_i_reg[1]),
      .diag_last (load_last),
      .diag_value(norm_re[GRAM_W-2:0]),
      .done_in   (gram_last_write),
      .done_out  (gram_done),
      .rank      (gram_rank),
      .order     (gram_order)
  );

endmodule
