// Bound assertions for gsic_order: the command and reciprocal handshakes,
// the response-tag and Gram-column queues, the filter's result queues, the
// weight unit's place between a stage's reciprocals and its park, the loads
// and IB inputs, the weight exponent sums that must not wrap, and the
// selection rule: every stage takes the smallest remaining diagonal key,
// lowest layer index on ties, computed here independently of the tree.
module gsic_order_checker #(
    parameter LANES = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic [                 2:0] phase,
    input logic                        inv_set,
    input logic                        inv_done,
    input logic                        cmd_valid,
    input logic                        cmd_ready,
    input logic [       ENG_CMD_W-1:0] cmd,
    input logic                        rsp_valid,
    input logic [        ENG_OP_W-1:0] rsp_op,
    input logic [                 2:0] rsp_kind,
    input logic                        tag_push,
    input logic                        tag_in_ready,
    input logic                        tag_out_valid,
    input logic                        recip_req_valid,
    input logic                        recip_req_ready,
    input logic [      RECIP_IN_W-1:0] recip_req_data,
    input logic                        recip_rsp_valid,
    input logic                        rtag_out_valid,
    input logic                        gc_push,
    input logic                        gc_in_ready,
    input logic                        gc_pop,
    input logic                        gc_out_valid,
    input logic                        info_push,
    input logic                        info_in_ready,
    input logic                        re_push,
    input logic                        re_in_ready,
    input logic                        rm_push,
    input logic                        rm_in_ready,
    input logic                        coef_wr_en,
    input logic                        stage_wr_en,
    input logic                        tree_done,
    input logic [     LAYER_IDX_W-1:0] tree_winner,
    input logic [           LANES-1:0] remaining,
    input logic [    LANES*COEF_W-1:0] diag,
    input logic [LANES*ENG_PEXP_W-1:0] pexp,
    input logic                        soft_job,
    input logic                        weight_go,
    input logic                        weight_park_hold,
    input logic                        weight_take_hold,
    input logic                        weight_done,
    input logic                        weight_wr_en,
    input logic                        filter_go,
    input logic                        filter_take,
    input logic [         LAYER_W-1:0] layers,
    input logic [          GRAM_W-1:0] gram_sigma2,
    input logic [    LANES*GRAM_W-1:0] gram_load,
    input logic [      LANES*IB_W-1:0] ib_rd_data,
    input logic                        ib_rd_set,
    input logic                        rowc_step,
    input logic [                 5:0] rowc_n_sum,
    input logic [                 4:0] rowc_hr,
    input logic                        pipe_part,
    input logic [                 7:0] part_rowc,
    input logic [                 5:0] part_s,
    input logic [                 5:0] part_g,
    input logic [                 7:0] part_cqe,
    input logic                        pipe_c,
    input logic [                 7:0] c_part,
    input logic [                 5:0] c_p
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] PHASE_RUN = 3'd3;
  localparam [2:0] PHASE_RELEASE = 3'd5;
  localparam [2:0] TAG_ACQ = 3'd0;
  localparam [2:0] TAG_GRAM = 3'd1;

  // The integer max(Q[a][a], 0) * 2^(2 s[a] + 2), below 2^69 for s of 0 to 25
  function automatic logic [127:0] layer_key(int layer);
    logic signed [COEF_W-1:0] value = signed'(diag[layer*COEF_W+:COEF_W]);
    int exponent = int'(signed'(pexp[layer*ENG_PEXP_W+:ENG_PEXP_W]));
    if (value < 0) return '0;
    return 128'(value) << (2 * exponent + 2);
  endfunction

  logic selection_ok;
  wire [(1 << LAYER_IDX_W)-1:0] remaining_wide = (1 << LAYER_IDX_W)'(remaining);

  always_comb begin
    // a winner past the lanes is never a remaining layer
    selection_ok = (int'(tree_winner) < LANES) && remaining_wide[tree_winner];
    for (int a = 0; a < LANES; a++) begin
      if (remaining[a] && (layer_key(a) < layer_key(int'(tree_winner)))) selection_ok = 1'b0;
      if (remaining[a] && (a < int'(tree_winner)) && (layer_key(
              a
          ) == layer_key(
              int'(tree_winner)
          ))) begin
        selection_ok = 1'b0;
      end
    end
  end

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  a_recip_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   recip_req_valid && !recip_req_ready |=> recip_req_valid && $stable(
      recip_req_data
  ));

  a_no_request_in_flush :
  assert property (@(posedge clk) flush |-> !cmd_valid && !recip_req_valid);

  a_tag_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);

  a_rsp_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid |-> tag_out_valid);

  a_rsp_kind :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid |->
                   rsp_op == ((rsp_kind == TAG_ACQ) ? ENG_OP_ACQUIRE :
                                                   (rsp_kind == TAG_GRAM) ? ENG_OP_GRAM :
                                                                            ENG_OP_LANE));

  a_recip_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n || flush) recip_rsp_valid |-> rtag_out_valid);

  a_gc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gc_push |-> gc_in_ready);

  a_gc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gc_pop |-> gc_out_valid);

  a_filter_queues :
  assert property (@(posedge clk) disable iff (!rst_n) (!info_push || info_in_ready) && (!re_push || re_in_ready) &&
                   (!rm_push || rm_in_ready));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done |=> !inv_done);

  a_no_write_in_flush :
  assert property (@(posedge clk) flush |-> !coef_wr_en && !stage_wr_en);

  a_set_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   (phase >= PHASE_RUN) && (phase <= PHASE_RELEASE) && $past(
      phase >= PHASE_RUN
  ) |-> $stable(
      inv_set
  ));

  a_weight_soft_only :
  assert property (@(posedge clk) disable iff (!rst_n || flush) weight_go |-> soft_job);

  // The park overwrites row k, so it must wait for the weight command of the stage
  a_park_after_weight :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   filter_go && weight_park_hold |-> cmd[ENG_DEST_LSB+:2] != ENG_DEST_MEM);

  a_take_after_weight :
  assert property (@(posedge clk) disable iff (!rst_n || flush) weight_take_hold |-> !filter_take);

  a_weights_before_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) inv_done |-> weight_done);

  a_no_weight_write_in_flush :
  assert property (@(posedge clk) flush |-> !weight_wr_en);

  a_smallest_remaining :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tree_done |-> selection_ok);

  // The loads and IB of the PRB hold from the hand-over to inv_done. SIC
  // and MMSE load every lane with sigma2'. SOFT reads IB_j in [1024, 65536]
  // (vbar_j from 1 down to v_min = 1/64) from the inverse's set.
  wire  running = (phase >= PHASE_RUN) && (phase <= PHASE_RELEASE);
  logic loads_sigma2;
  // 1024 / v_min, and one more for the rounding of the reciprocal
  localparam int IB_MAX_VALUE = (1 << IB_FRAC) * int'(VC_ONE) / int'(VC_MIN) + 1;
  localparam logic [IB_W-1:0] IB_MAX = IB_W'(IB_MAX_VALUE);
  logic ib_in_range;
  logic [LANES*IB_W-1:0] ib_used;

  always_comb begin
    loads_sigma2 = 1'b1;
    ib_in_range = 1'b1;
    ib_used = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (gram_load[lane*GRAM_W+:GRAM_W] != gram_sigma2) loads_sigma2 = 1'b0;
      if (lane < int'(layers)) begin
        ib_used[lane*IB_W+:IB_W] = ib_rd_data[lane*IB_W+:IB_W];
        if ((ib_rd_data[lane*IB_W+:IB_W] < IB_W'(1 << IB_FRAC)) ||
            (ib_rd_data[lane*IB_W+:IB_W] > IB_MAX)) begin
          ib_in_range = 1'b0;
        end
      end
    end
  end

  a_load_sigma2 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) running && !soft_job |-> loads_sigma2);

  a_load_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) running && $past(
      running
  ) |-> $stable(
      gram_load
  ));

  a_ib_set :
  assert property (@(posedge clk) disable iff (!rst_n) ib_rd_set == inv_set);

  a_ib_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) soft_job && running && $past(
      running
  ) |-> $stable(
      ib_used
  ));

  a_ib_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush) soft_job && running |-> ib_in_range);

  // The exponent c of a weight is summed in 8 signed bits, which none of its
  // parts may wrap
  function automatic bit fits8(int value);
    return (value >= -128) && (value <= 127);
  endfunction

  a_rowc_fits :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rowc_step |-> fits8(
      40 + int'(rowc_n_sum) - int'(rowc_hr)
  ));

  a_part_fits :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pipe_part |-> fits8(
      int'($signed(
          part_rowc
      )) - int'($signed(
          part_s
      )) - 2 * int'($signed(
          part_g
      )) - int'($signed(
          part_cqe))
  ));

  a_c_fits :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pipe_c |-> fits8(
      int'($signed(c_part)) - int'($signed(c_p))
  ));

endmodule

bind gsic_order gsic_order_checker #(
    .LANES(MAX_LAYERS)
) u_gsic_order_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .phase           (phase_reg),
    .inv_set         (inv_set),
    .inv_done        (inv_done),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .cmd             (cmd),
    .rsp_valid       (rsp_valid),
    .rsp_op          (rsp[ENG_RSP_OP_LSB+:ENG_OP_W]),
    .rsp_kind        (rsp_kind),
    .tag_push        (tag_push),
    .tag_in_ready    (tag_in_ready),
    .tag_out_valid   (tag_out_valid),
    .recip_req_valid (recip_req_valid),
    .recip_req_ready (recip_req_ready),
    .recip_req_data  (recip_req_data),
    .recip_rsp_valid (recip_rsp_valid),
    .rtag_out_valid  (rtag_out_valid),
    .gc_push         (u_chain.gc_valid_reg[2]),
    .gc_in_ready     (u_chain.gc_in_ready),
    .gc_pop          (u_chain.gc_pop),
    .gc_out_valid    (u_chain.gc_out_valid),
    .info_push       (u_filter.info_push),
    .info_in_ready   (u_filter.info_in_ready),
    .re_push         (u_filter.re_valid),
    .re_in_ready     (u_filter.re_in_ready),
    .rm_push         (u_filter.rm_valid),
    .rm_in_ready     (u_filter.rm_in_ready),
    .coef_wr_en      (coef_wr_en),
    .stage_wr_en     (stage_wr_en),
    .tree_done       (u_chain.tree_done),
    .tree_winner     (u_chain.tree_winner),
    .remaining       (u_chain.remaining_reg),
    .diag            (u_chain.diag_reg),
    .pexp            (pexp_reg),
    .soft_job        (soft_reg),
    .weight_go       (wt_go),
    .weight_park_hold(wt_park_hold),
    .weight_take_hold(wt_take_hold),
    .weight_done     (wt_done),
    .weight_wr_en    (u_weight.wr_en),
    .filter_go       (fi_go),
    .filter_take     (u_filter.fb_take),
    .layers          (layers_reg),
    .gram_sigma2     (gram_sigma2),
    .gram_load       (gram_load),
    .ib_rd_data      (ib_rd_data),
    .ib_rd_set       (ib_rd_set),
    .rowc_step       (u_weight.product_step_reg),
    .rowc_n_sum      (u_weight.n_sum_reg),
    .rowc_hr         (u_weight.yp_length),
    .pipe_part       (u_weight.pipe_valid_reg[5]),
    .part_rowc       (u_weight.rowc_pipe_reg[5]),
    .part_s          (u_weight.s_shift_reg),
    .part_g          (u_weight.g_reg[5]),
    .part_cqe        (u_weight.cqe_hold_reg),
    .pipe_c          (u_weight.pipe_valid_reg[7]),
    .c_part          (u_weight.part_hold_reg),
    .c_p             (u_weight.p_shift_reg)
);
