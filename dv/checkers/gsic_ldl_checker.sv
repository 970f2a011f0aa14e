// Bound assertions for gsic_ldl: the command and pivot handshakes, Gram
// store reads and the loads and order beside them, a response for every
// command that asks for one, and an independent model of the read-after-write
// interlock of the lane pipeline. A second checker bound to every lane asserts
// that no exact value is cut, and a third one the pivot unit of gsic_ldl_seq.
module gsic_ldl_checker #(
    parameter LANES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         inv_start,
    input logic [                  4:0] state,
    input logic [          LAYER_W-1:0] layers,
    input logic [           GRAM_W-1:0] sigma2,
    input logic [     LANES*GRAM_W-1:0] gram_load,
    input logic [LANES*LAYER_IDX_W-1:0] gram_rank,
    input logic [LANES*LAYER_IDX_W-1:0] gram_order,
    input logic                         diag_valid,
    input logic [           GRAM_W-1:0] diag_gram,
    input logic [           GRAM_W-1:0] diag_load,
    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input logic [        ENG_CMD_W-1:0] cmd,
    input logic                         rsp_valid,
    input logic                         gram_rd_en,
    input logic [      LAYER_IDX_W-1:0] gram_rd_row,
    input logic [      LAYER_IDX_W-1:0] gram_rd_col,
    input logic                         recip_req_valid,
    input logic                         recip_req_ready,
    input logic [       RECIP_IN_W-1:0] recip_req_data,
    input logic                         issue_fire,
    input logic [        ENG_CMD_W-1:0] issue_op,
    input logic                         mem_rd_en,
    input logic                         mem_wr_en
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [4:0] STATE_IDLE = 5'd0;
  localparam WRITE_AGE = 7;

  // Commands that produce a response, minus the responses seen
  int pending_rsp;

  function automatic bit wants_rsp(logic [ENG_OP_W-1:0] kind, logic [1:0] rsp_code);
    return (kind == ENG_OP_ACQUIRE) || (kind == ENG_OP_GRAM) || (kind == ENG_OP_DIAG) ||
           ((kind == ENG_OP_LANE) && (rsp_code != ENG_RSP_NONE));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_rsp <= 0;
    end else begin
      pending_rsp <= pending_rsp +
          ((cmd_valid && cmd_ready && wants_rsp(cmd[ENG_OP_LSB+:ENG_OP_W], cmd[ENG_RSP_LSB+:2])) ?
           1 : 0) - (rsp_valid ? 1 : 0);
    end
  end

  // The last seven issued operations, whose writes are still to come
  logic [ENG_CMD_W-1:0] issued_op[WRITE_AGE];
  logic [WRITE_AGE-1:0] issued_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issued_valid <= '0;
    end else begin
      issued_valid <= {issued_valid[WRITE_AGE-2:0], issue_fire};
    end
    issued_op[0] <= issue_op;
    for (int i = 1; i < WRITE_AGE; i++) issued_op[i] <= issued_op[i-1];
  end

  function automatic bit writes_over(logic [ENG_CMD_W-1:0] writer, logic read_col,
                                     logic [LAYER_IDX_W-1:0] read_idx);
    logic [(1 << LAYER_IDX_W)-1:0] mask = (1 << LAYER_IDX_W)'(writer[ENG_WMASK_LSB+:LANES]);
    if ((writer[ENG_OP_LSB+:ENG_OP_W] != ENG_OP_LANE) || (writer[ENG_DEST_LSB+:2] != ENG_DEST_MEM)) begin
      return 1'b0;
    end
    if (writer[ENG_DEST_COL_BIT] == read_col) begin
      return writer[ENG_DEST_IDX_LSB+:LAYER_IDX_W] == read_idx;
    end
    return mask[read_idx];
  endfunction

  logic read_hits_pending;

  always_comb begin
    read_hits_pending = 1'b0;
    for (int i = 0; i < WRITE_AGE; i++) begin
      if (issued_valid[i] && writes_over(
              issued_op[i], issue_op[ENG_MEM_COL_BIT], issue_op[ENG_MEM_IDX_LSB+:LAYER_IDX_W]
          )) begin
        read_hits_pending = 1'b1;
      end
    end
  end

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  a_no_accept_in_reset :
  assert property (@(posedge clk) (!rst_n || flush) |-> !cmd_ready);

  a_no_rsp_in_flush :
  assert property (@(posedge clk) flush |-> !rsp_valid);

  a_rsp_has_cmd :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid |-> pending_rsp > 0);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) inv_start |-> state == STATE_IDLE);

  a_gram_upper :
  assert property (@(posedge clk) disable iff (!rst_n) gram_rd_en |-> gram_rd_row <= gram_rd_col);

  a_pivot_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   recip_req_valid && !recip_req_ready |=> recip_req_valid && $stable(
      recip_req_data
  ));

  a_pivot_positive :
  assert property (@(posedge clk) disable iff (!rst_n) recip_req_valid |-> recip_req_data != '0);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   issue_fire && mem_rd_en |-> !read_hits_pending);

  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |=> !mem_wr_en);

  // The loads live with the Gram store, so they hold from inv_start until
  // the client releases the engine, and every used one lies in
  // [sigma2', 2^16]
  logic loads_in_range;

  always_comb begin
    loads_in_range = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if ((lane < int'(layers)) && ((gram_load[lane*GRAM_W+:GRAM_W] < sigma2) ||
                                    (gram_load[lane*GRAM_W+:GRAM_W] > GRAM_W'(1 << 16)))) begin
        loads_in_range = 1'b0;
      end
    end
  end

  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) state != STATE_IDLE |-> $stable(
      gram_load
  ));

  a_load_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush) state != STATE_IDLE |-> loads_in_range);

  // The order lives with the Gram store as well. The engine is busy from
  // inv_start until the client's RELEASE, the cycle before inv_done, and a
  // queue reset or rst_n returns it to idle, after which gsic_array may set
  // the order to the identity. The engine needs rank and order to be
  // inverses, and the identity at and above the layers keeps those lanes
  // out of every rank mask.
  logic order_consistent;

  always_comb begin
    order_consistent = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      automatic int position = int'(gram_rank[lane*LAYER_IDX_W+:LAYER_IDX_W]);
      if ((position >= LANES) ||
          (int'(gram_order[position*LAYER_IDX_W+:LAYER_IDX_W]) != lane) ||
          ((lane >= int'(layers)) && (position != lane))) begin
        order_consistent = 1'b0;
      end
    end
  end

  a_order_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) state != STATE_IDLE |-> $stable(
      gram_rank
  ) && $stable(
      gram_order
  ));

  a_order_consistent :
  assert property (@(posedge clk) disable iff (!rst_n || flush) state != STATE_IDLE |-> order_consistent);

  // Rank mode of YHI belongs to the sequencer, so a client's YHI keeps its
  // meaning
  a_client_no_rank_mode :
  assert property (@(posedge clk) disable iff (!rst_n || flush) cmd_valid |-> !cmd[ENG_YHI_RANK_BIT]);

  // G'[i][i] + lambda'_i <= 2^16 + SIGMA2_MIN, the floor raising a sigma2'
  // that rounds below it, so the diagonal of A stays positive. Where the
  // floor binds in SOFT a load is rnd(IB, 6), up to SIGMA2_MIN / v_min, and
  // G'[i][i] is at most 2^16.
  localparam int DIAG_MAX = (1 << 16) + SIGMA2_MIN;
  localparam int DIAG_MAX_IB = (1 << 16) + SIGMA2_MIN * int'(VC_ONE) / int'(VC_MIN);

  wire load_from_ib = (diag_load > sigma2) && (sigma2 == GRAM_W'(SIGMA2_MIN));

  a_diag_sum :
  assert property (@(posedge clk) disable iff (!rst_n || flush) diag_valid |->
                   !diag_gram[GRAM_W-1] && (int'(diag_gram) + int'(diag_load) <=
                                            (load_from_ib ? DIAG_MAX_IB : DIAG_MAX)));

endmodule

// Exactness of one lane: the accumulator never drops bits, a term never
// leaves its symmetric range, and a snapshot (a W sum) fits its register
// The lane and sequencer checkers are bound beside gsic_ldl_checker and share
// its file
/* verilator lint_off DECLFILENAME */
module gsic_ldl_lane_checker (
    input logic                           clk,
    input logic                           rst_n,
    input logic        [  ENG_MODE_W-1:0] s6_mode,
    input logic        [ ENG_FINAL_W-1:0] s7_final,
    input logic signed [  ENG_TERM_W-1:0] rounded_re,
    input logic signed [  ENG_TERM_W-1:0] rounded_im,
    input logic signed [   ENG_ACC_W-1:0] acc_re,
    input logic signed [   ENG_ACC_W-1:0] acc_im,
    input logic        [ENG_BITLEN_W-1:0] snap_bits
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WIDE = ENG_ACC_W + 1;

  function automatic bit fits(logic signed [WIDE-1:0] value, int width);
    logic signed [WIDE-1:0] limit = 1 <<< (width - 1);
    return (value >= -limit) && (value < limit);
  endfunction

  function automatic bit in_term_range(logic signed [ENG_TERM_W-1:0] value);
    return value != {1'b1, {(ENG_TERM_W - 1) {1'b0}}};
  endfunction

  a_term_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s6_mode == ENG_MODE_ACC_FIRST) || (s6_mode == ENG_MODE_ACC_NEXT) |->
                   in_term_range(
      rounded_re
  ) && in_term_range(
      rounded_im
  ));

  a_acc_next_fits :
  assert property (@(posedge clk) disable iff (!rst_n) s6_mode == ENG_MODE_ACC_NEXT |-> fits(
      WIDE'(acc_re) + WIDE'(rounded_re), ENG_ACC_W
  ) && fits(
      WIDE'(acc_im) + WIDE'(rounded_im), ENG_ACC_W
  ));

  // a W sum stays below 2^58, so its top bit length is at most 58
  a_snap_fits :
  assert property (@(posedge clk) disable iff (!rst_n) s7_final == ENG_FINAL_SNAP |-> fits(
      WIDE'(acc_re), 59
  ) && fits(
      WIDE'(acc_im), 59
  ) && (snap_bits <= 58));

endmodule

// The pivot unit of the sequencer: a new pivot replaces the column of the one
// in flight and takes priority over its handshake, so none may be set while a
// reciprocal request is pending, offered or unanswered
module gsic_ldl_seq_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [4:0] state,
    input logic       pivot_set,
    input logic       pivot_pending,
    input logic       pivot_request,
    input logic       pivot_busy
);

  localparam [4:0] STATE_IDLE = 5'd0;

  a_pivot_set_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   pivot_set && (state != STATE_IDLE) |-> !pivot_pending && !pivot_request && !pivot_busy);

endmodule

bind gsic_ldl gsic_ldl_checker #(
    .LANES(MAX_LAYERS)
) u_gsic_ldl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .inv_start      (inv_start),
    .state          (u_seq.state_reg),
    .layers         (u_seq.layers_reg),
    .sigma2         (u_seq.sigma2_reg),
    .gram_load      (gram_load),
    .gram_rank      (gram_rank),
    .gram_order     (gram_order),
    .diag_valid     (load_data_valid_reg && (load_data_lane_reg == load_data_layer_reg)),
    .diag_gram      (gram_rd_data[GRAM_W-1:0]),
    .diag_load      (load_lambda_reg),
    .cmd_valid      (cmd_valid),
    .cmd_ready      (cmd_ready),
    .cmd            (cmd),
    .rsp_valid      (rsp_valid),
    .gram_rd_en     (gram_rd_en),
    .gram_rd_row    (gram_rd_row),
    .gram_rd_col    (gram_rd_col),
    .recip_req_valid(recip_req_valid),
    .recip_req_ready(recip_req_ready),
    .recip_req_data (recip_req_data),
    .issue_fire     (issue_fire),
    .issue_op       (issue_op),
    .mem_rd_en      (issue_fire && u_pipe.issue_reads_mem),
    .mem_wr_en      (u_pipe.mem_wr_en)
);

bind gsic_ldl_lane gsic_ldl_lane_checker u_gsic_ldl_lane_checker (
    .clk       (clk),
    .rst_n     (gsic_ldl_pipe.rst_n),
    .s6_mode   (s6_mode),
    .s7_final  (s7_final),
    .rounded_re(rounded_re),
    .rounded_im(rounded_im),
    .acc_re    (acc_re_reg),
    .acc_im    (acc_im_reg),
    .snap_bits (snap_bits)
);

bind gsic_ldl_seq gsic_ldl_seq_checker u_gsic_ldl_seq_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .state        (state_reg),
    .pivot_set    (pivot_set),
    .pivot_pending(pivot_pending_reg),
    .pivot_request(pivot_request_reg),
    .pivot_busy   (pivot_busy_reg)
);
