// Miter of gsic_order_chain and its M31 mutant (lowest() loop started at LANES + 1)
module gsic_miter_m31 (
    clk,
    rst_in,
    flush,
    start,
    start_sic,
    start_layers,
    start_diag,
    layers,
    qam,
    pexp,
    phase_idle,
    cmd_go,
    gram_go,
    gram_rsp,
    gram_data,
    diag_rsp,
    rsp_row,
    qc_go,
    rq_valid,
    rq_mant,
    rq_exp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam LANES = 16;
  localparam VEC_W = LANES * 2 * COEF_W;

  input wire clk;
  input wire rst_in;
  input wire flush;
  input wire start;
  input wire start_sic;
  input wire [LAYER_W-1:0] start_layers;
  input wire [LANES*COEF_W-1:0] start_diag;
  input wire [LAYER_W-1:0] layers;
  input wire [DESC_QAM_W-1:0] qam;
  input wire [LANES*ENG_PEXP_W-1:0] pexp;
  input wire phase_idle;
  input wire cmd_go;
  input wire gram_go;
  input wire gram_rsp;
  input wire [2*GRAM_W-1:0] gram_data;
  input wire diag_rsp;
  input wire [VEC_W-1:0] rsp_row;
  input wire qc_go;
  input wire rq_valid;
  input wire [RECIP_OUT_W-1:0] rq_mant;
  input wire [RECIP_EXP_W-1:0] rq_exp;

  // Reset in the first cycle, free afterwards
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in;

  wire gold_cmd_want;
  wire [ENG_CMD_W-1:0] gold_cmd_word;
  wire gold_cmd_critical;
  wire gold_cmd_diag;
  wire [LAYER_IDX_W-1:0] gold_cmd_layer;
  wire gold_gram_want;
  wire [ENG_CMD_W-1:0] gold_gram_word;
  wire [LAYER_IDX_W-1:0] gold_gram_target;
  wire gold_qc_pending;
  wire [COEF_W-1:0] gold_qc_data;
  wire gold_done;
  wire [LAYER_W-1:0] gold_handed;
  wire [LANES*LAYER_IDX_W-1:0] gold_pi;
  wire [LANES*LANES-1:0] gold_cut;
  wire [LANES-1:0] gold_cut_valid;

  wire mutant_cmd_want;
  wire [ENG_CMD_W-1:0] mutant_cmd_word;
  wire mutant_cmd_critical;
  wire mutant_cmd_diag;
  wire [LAYER_IDX_W-1:0] mutant_cmd_layer;
  wire mutant_gram_want;
  wire [ENG_CMD_W-1:0] mutant_gram_word;
  wire [LAYER_IDX_W-1:0] mutant_gram_target;
  wire mutant_qc_pending;
  wire [COEF_W-1:0] mutant_qc_data;
  wire mutant_done;
  wire [LAYER_W-1:0] mutant_handed;
  wire [LANES*LAYER_IDX_W-1:0] mutant_pi;
  wire [LANES*LANES-1:0] mutant_cut;
  wire [LANES-1:0] mutant_cut_valid;

  gsic_order_chain #(
      .LANES(LANES)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .start_sic(start_sic),
      .start_layers(start_layers),
      .start_diag(start_diag),
      .layers(layers),
      .qam(qam),
      .pexp(pexp),
      .phase_idle(phase_idle),
      .cmd_go(cmd_go),
      .gram_go(gram_go),
      .gram_rsp(gram_rsp),
      .gram_data(gram_data),
      .diag_rsp(diag_rsp),
      .rsp_row(rsp_row),
      .qc_go(qc_go),
      .rq_valid(rq_valid),
      .rq_mant(rq_mant),
      .rq_exp(rq_exp),
      .cmd_want(gold_cmd_want),
      .cmd_word(gold_cmd_word),
      .cmd_critical(gold_cmd_critical),
      .cmd_diag(gold_cmd_diag),
      .cmd_layer(gold_cmd_layer),
      .gram_want(gold_gram_want),
      .gram_word(gold_gram_word),
      .gram_target(gold_gram_target),
      .qc_pending(gold_qc_pending),
      .qc_data(gold_qc_data),
      .done(gold_done),
      .handed(gold_handed),
      .pi(gold_pi),
      .cut(gold_cut),
      .cut_valid(gold_cut_valid)
  );

  gsic_order_chain_mutant #(
      .LANES(LANES)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .start_sic(start_sic),
      .start_layers(start_layers),
      .start_diag(start_diag),
      .layers(layers),
      .qam(qam),
      .pexp(pexp),
      .phase_idle(phase_idle),
      .cmd_go(cmd_go),
      .gram_go(gram_go),
      .gram_rsp(gram_rsp),
      .gram_data(gram_data),
      .diag_rsp(diag_rsp),
      .rsp_row(rsp_row),
      .qc_go(qc_go),
      .rq_valid(rq_valid),
      .rq_mant(rq_mant),
      .rq_exp(rq_exp),
      .cmd_want(mutant_cmd_want),
      .cmd_word(mutant_cmd_word),
      .cmd_critical(mutant_cmd_critical),
      .cmd_diag(mutant_cmd_diag),
      .cmd_layer(mutant_cmd_layer),
      .gram_want(mutant_gram_want),
      .gram_word(mutant_gram_word),
      .gram_target(mutant_gram_target),
      .qc_pending(mutant_qc_pending),
      .qc_data(mutant_qc_data),
      .done(mutant_done),
      .handed(mutant_handed),
      .pi(mutant_pi),
      .cut(mutant_cut),
      .cut_valid(mutant_cut_valid)
  );

  // Every output equal in every cycle. The Gram payload is compared only
  // while gram_want is high, because gsic_order passes it on only then.
  always @* begin
    assert (gold_cmd_want == mutant_cmd_want);
    assert (gold_cmd_word == mutant_cmd_word);
    assert (gold_cmd_critical == mutant_cmd_critical);
    assert (gold_cmd_diag == mutant_cmd_diag);
    assert (gold_cmd_layer == mutant_cmd_layer);
    assert (gold_gram_want == mutant_gram_want);
    assert (gold_qc_pending == mutant_qc_pending);
    assert (gold_qc_data == mutant_qc_data);
    assert (gold_done == mutant_done);
    assert (gold_handed == mutant_handed);
    assert (gold_pi == mutant_pi);
    assert (gold_cut == mutant_cut);
    assert (gold_cut_valid == mutant_cut_valid);
    if (gold_gram_want) begin
      assert (gold_gram_word == mutant_gram_word);
      assert (gold_gram_target == mutant_gram_target);
    end
  end

  // Induction strengthening: both copies hold the same state, and a stage
  // that reaches the downdate has at least one other layer left
  integer lane;
  integer level;
  always @* begin
    if ((u_gold.ch_state_reg == 3'd3) || (u_gold.ch_state_reg == 3'd4)) begin
      assert (u_gold.ch_others_reg != {LANES{1'b0}});
    end
    if (u_gold.ch_state_reg == 3'd5) assert (u_gold.dd_left_reg != {LANES{1'b0}});
    assert (u_gold.diag_reg == u_mutant.diag_reg);
    assert (u_gold.remaining_reg == u_mutant.remaining_reg);
    assert (u_gold.pi_reg == u_mutant.pi_reg);
    assert (u_gold.cut_reg == u_mutant.cut_reg);
    assert (u_gold.cut_valid_reg == u_mutant.cut_valid_reg);
    assert (u_gold.handed_reg == u_mutant.handed_reg);
    assert (u_gold.ch_state_reg == u_mutant.ch_state_reg);
    assert (u_gold.ch_stage_reg == u_mutant.ch_stage_reg);
    assert (u_gold.ch_layer_reg == u_mutant.ch_layer_reg);
    assert (u_gold.ch_others_reg == u_mutant.ch_others_reg);
    assert (u_gold.dd_left_reg == u_mutant.dd_left_reg);
    assert (u_gold.gram_left_reg == u_mutant.gram_left_reg);
    assert (u_gold.rq_mant_reg == u_mutant.rq_mant_reg);
    assert (u_gold.rq_exp_reg == u_mutant.rq_exp_reg);
    assert (u_gold.rq_valid_reg == u_mutant.rq_valid_reg);
    assert (u_gold.qc_pending_reg == u_mutant.qc_pending_reg);
    assert (u_gold.qc_reg == u_mutant.qc_reg);
    assert (u_gold.diag_seen_reg == u_mutant.diag_seen_reg);
    assert (u_gold.tree_ready_reg == u_mutant.tree_ready_reg);
    assert (u_gold.tree_winner_reg == u_mutant.tree_winner_reg);
    assert (u_gold.tree_start_reg == u_mutant.tree_start_reg);
    assert (u_gold.gc_valid_reg == u_mutant.gc_valid_reg);
    assert (u_gold.gc_word_reg == u_mutant.gc_word_reg);
    assert (u_gold.u_gc_re.upper_reg == u_mutant.u_gc_re.upper_reg);
    assert (u_gold.u_gc_re.lower_reg == u_mutant.u_gc_re.lower_reg);
    assert (u_gold.u_gc_re.product_reg == u_mutant.u_gc_re.product_reg);
    assert (u_gold.u_gc_im.upper_reg == u_mutant.u_gc_im.upper_reg);
    assert (u_gold.u_gc_im.lower_reg == u_mutant.u_gc_im.lower_reg);
    assert (u_gold.u_gc_im.product_reg == u_mutant.u_gc_im.product_reg);
    assert (u_gold.u_gc_fifo.wr_ptr_reg == u_mutant.u_gc_fifo.wr_ptr_reg);
    assert (u_gold.u_gc_fifo.rd_ptr_reg == u_mutant.u_gc_fifo.rd_ptr_reg);
    assert (u_gold.u_gc_fifo.count_reg == u_mutant.u_gc_fifo.count_reg);
    assert (u_gold.u_tree.valid_reg == u_mutant.u_tree.valid_reg);
    for (lane = 0; lane < 16; lane = lane + 1) begin
      assert (u_gold.u_gc_fifo.store[lane] == u_mutant.u_gc_fifo.store[lane]);
      assert (u_gold.u_tree.key_reg[lane] == u_mutant.u_tree.key_reg[lane]);
      assert (u_gold.u_tree.index_reg[lane] == u_mutant.u_tree.index_reg[lane]);
    end
    for (level = 0; level < 8; level = level + 1) begin
      assert (u_gold.u_tree.g_level[1].level_key[level] == u_mutant.u_tree.g_level[1].level_key[level]);
      assert (u_gold.u_tree.g_level[1].level_index[level] == u_mutant.u_tree.g_level[1].level_index[level]);
    end
    for (level = 0; level < 4; level = level + 1) begin
      assert (u_gold.u_tree.g_level[2].level_key[level] == u_mutant.u_tree.g_level[2].level_key[level]);
      assert (u_gold.u_tree.g_level[2].level_index[level] == u_mutant.u_tree.g_level[2].level_index[level]);
    end
    for (level = 0; level < 2; level = level + 1) begin
      assert (u_gold.u_tree.g_level[3].level_key[level] == u_mutant.u_tree.g_level[3].level_key[level]);
      assert (u_gold.u_tree.g_level[3].level_index[level] == u_mutant.u_tree.g_level[3].level_index[level]);
    end
    for (level = 0; level < 1; level = level + 1) begin
      assert (u_gold.u_tree.g_level[4].level_key[level] == u_mutant.u_tree.g_level[4].level_key[level]);
      assert (u_gold.u_tree.g_level[4].level_index[level] == u_mutant.u_tree.g_level[4].level_index[level]);
    end
  end
endmodule
