// Miter of gsic_sched and its M07 mutant (open_valid_reg set at clear and job start)
module gsic_miter_m07 (
    clk,
    rst_in,
    flush,
    job_start,
    cfg_op,
    cfg_layers,
    cfg_prb_first,
    cfg_prb_count,
    cfg_nsym,
    h_fill_start,
    h_fill_bank,
    h_land_valid,
    h_land_bank,
    h_land_err,
    rd_cut_valid,
    rd_cut_re,
    rd_cut_prb,
    rd_done,
    arr_op_ready,
    arr_gram_done,
    arr_z_re_done,
    arr_z_re_slot,
    perm_rd_layer,
    inv_done,
    zf_take_valid,
    zf_take_slot,
    grp_ready,
    set_release,
    set_release_set,
    soft_set_release,
    soft_idle,
    est_fill_start,
    est_fill_set,
    vbar_full,
    vbar_full_set,
    llr_re_done,
    wr_done,
    wr_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam MAX_LAYERS = 16;
  localparam GROUP_W = SLOT_W + 1;

  input wire clk;
  input wire rst_in;
  input wire flush;
  input wire job_start;
  input wire [3:0] cfg_op;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire h_fill_start;
  input wire h_fill_bank;
  input wire h_land_valid;
  input wire h_land_bank;
  input wire h_land_err;
  input wire rd_cut_valid;
  input wire [RE_W-1:0] rd_cut_re;
  input wire [PRB_W-1:0] rd_cut_prb;
  input wire rd_done;
  input wire arr_op_ready;
  input wire arr_gram_done;
  input wire arr_z_re_done;
  input wire [SLOT_W-1:0] arr_z_re_slot;
  input wire [MAX_LAYERS*LAYER_IDX_W-1:0] perm_rd_layer;
  input wire inv_done;
  input wire zf_take_valid;
  input wire [SLOT_W-1:0] zf_take_slot;
  input wire grp_ready;
  input wire set_release;
  input wire set_release_set;
  input wire soft_set_release;
  input wire soft_idle;
  input wire est_fill_start;
  input wire est_fill_set;
  input wire vbar_full;
  input wire vbar_full_set;
  input wire llr_re_done;
  input wire wr_done;
  input wire wr_err;

  // Reset in the first cycle, free afterwards
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in;

  wire gold_job_done;
  wire [STATUS_W-1:0] gold_job_status;
  wire [RE_W-1:0] gold_job_re_count;
  wire [PRB_W-1:0] gold_job_fail_prb;
  wire [1:0] gold_h_bank_free;
  wire gold_arr_op_valid;
  wire [1:0] gold_arr_op_kind;
  wire gold_arr_op_bank;
  wire [LAYER_IDX_W-1:0] gold_arr_op_col;
  wire [LAYER_IDX_W-1:0] gold_arr_op_i;
  wire [LAYER_IDX_W-1:0] gold_arr_op_j;
  wire gold_arr_op_pop;
  wire gold_arr_op_par;
  wire gold_arr_op_last;
  wire gold_perm_rd_set;
  wire gold_inv_start;
  wire gold_inv_set;
  wire gold_grp_valid;
  wire [GROUP_W-1:0] gold_grp_count;
  wire gold_grp_set;
  wire gold_grp_prb_last;
  wire gold_llr_end;
  wire [VBAR_SETS-1:0] gold_vbar_free;
  wire gold_vbar_release;
  wire gold_vbar_release_set;

  wire mutant_job_done;
  wire [STATUS_W-1:0] mutant_job_status;
  wire [RE_W-1:0] mutant_job_re_count;
  wire [PRB_W-1:0] mutant_job_fail_prb;
  wire [1:0] mutant_h_bank_free;
  wire mutant_arr_op_valid;
  wire [1:0] mutant_arr_op_kind;
  wire mutant_arr_op_bank;
  wire [LAYER_IDX_W-1:0] mutant_arr_op_col;
  wire [LAYER_IDX_W-1:0] mutant_arr_op_i;
  wire [LAYER_IDX_W-1:0] mutant_arr_op_j;
  wire mutant_arr_op_pop;
  wire mutant_arr_op_par;
  wire mutant_arr_op_last;
  wire mutant_perm_rd_set;
  wire mutant_inv_start;
  wire mutant_inv_set;
  wire mutant_grp_valid;
  wire [GROUP_W-1:0] mutant_grp_count;
  wire mutant_grp_set;
  wire mutant_grp_prb_last;
  wire mutant_llr_end;
  wire [VBAR_SETS-1:0] mutant_vbar_free;
  wire mutant_vbar_release;
  wire mutant_vbar_release_set;

  gsic_sched #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job_start(job_start),
      .cfg_op(cfg_op),
      .cfg_layers(cfg_layers),
      .cfg_prb_first(cfg_prb_first),
      .cfg_prb_count(cfg_prb_count),
      .cfg_nsym(cfg_nsym),
      .h_fill_start(h_fill_start),
      .h_fill_bank(h_fill_bank),
      .h_land_valid(h_land_valid),
      .h_land_bank(h_land_bank),
      .h_land_err(h_land_err),
      .rd_cut_valid(rd_cut_valid),
      .rd_cut_re(rd_cut_re),
      .rd_cut_prb(rd_cut_prb),
      .rd_done(rd_done),
      .arr_op_ready(arr_op_ready),
      .arr_gram_done(arr_gram_done),
      .arr_z_re_done(arr_z_re_done),
      .arr_z_re_slot(arr_z_re_slot),
      .perm_rd_layer(perm_rd_layer),
      .inv_done(inv_done),
      .zf_take_valid(zf_take_valid),
      .zf_take_slot(zf_take_slot),
      .grp_ready(grp_ready),
      .set_release(set_release),
      .set_release_set(set_release_set),
      .soft_set_release(soft_set_release),
      .soft_idle(soft_idle),
      .llr_re_done(llr_re_done),
      .wr_done(wr_done),
      .wr_err(wr_err),
      .job_done(gold_job_done),
      .job_status(gold_job_status),
      .job_re_count(gold_job_re_count),
      .job_fail_prb(gold_job_fail_prb),
      .h_bank_free(gold_h_bank_free),
      .arr_op_valid(gold_arr_op_valid),
      .arr_op_kind(gold_arr_op_kind),
      .arr_op_bank(gold_arr_op_bank),
      .arr_op_col(gold_arr_op_col),
      .arr_op_i(gold_arr_op_i),
      .arr_op_j(gold_arr_op_j),
      .arr_op_pop(gold_arr_op_pop),
      .arr_op_par(gold_arr_op_par),
      .arr_op_last(gold_arr_op_last),
      .perm_rd_set(gold_perm_rd_set),
      .inv_start(gold_inv_start),
      .inv_set(gold_inv_set),
      .grp_valid(gold_grp_valid),
      .grp_count(gold_grp_count),
      .grp_set(gold_grp_set),
      .grp_prb_last(gold_grp_prb_last),
      .llr_end(gold_llr_end),
      .est_fill_start(est_fill_start),
      .est_fill_set(est_fill_set),
      .vbar_full(vbar_full),
      .vbar_full_set(vbar_full_set),
      .vbar_free(gold_vbar_free),
      .vbar_release(gold_vbar_release),
      .vbar_release_set(gold_vbar_release_set)
  );

  gsic_sched_mutant #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job_start(job_start),
      .cfg_op(cfg_op),
      .cfg_layers(cfg_layers),
      .cfg_prb_first(cfg_prb_first),
      .cfg_prb_count(cfg_prb_count),
      .cfg_nsym(cfg_nsym),
      .h_fill_start(h_fill_start),
      .h_fill_bank(h_fill_bank),
      .h_land_valid(h_land_valid),
      .h_land_bank(h_land_bank),
      .h_land_err(h_land_err),
      .rd_cut_valid(rd_cut_valid),
      .rd_cut_re(rd_cut_re),
      .rd_cut_prb(rd_cut_prb),
      .rd_done(rd_done),
      .arr_op_ready(arr_op_ready),
      .arr_gram_done(arr_gram_done),
      .arr_z_re_done(arr_z_re_done),
      .arr_z_re_slot(arr_z_re_slot),
      .perm_rd_layer(perm_rd_layer),
      .inv_done(inv_done),
      .zf_take_valid(zf_take_valid),
      .zf_take_slot(zf_take_slot),
      .grp_ready(grp_ready),
      .set_release(set_release),
      .set_release_set(set_release_set),
      .soft_set_release(soft_set_release),
      .soft_idle(soft_idle),
      .llr_re_done(llr_re_done),
      .wr_done(wr_done),
      .wr_err(wr_err),
      .job_done(mutant_job_done),
      .job_status(mutant_job_status),
      .job_re_count(mutant_job_re_count),
      .job_fail_prb(mutant_job_fail_prb),
      .h_bank_free(mutant_h_bank_free),
      .arr_op_valid(mutant_arr_op_valid),
      .arr_op_kind(mutant_arr_op_kind),
      .arr_op_bank(mutant_arr_op_bank),
      .arr_op_col(mutant_arr_op_col),
      .arr_op_i(mutant_arr_op_i),
      .arr_op_j(mutant_arr_op_j),
      .arr_op_pop(mutant_arr_op_pop),
      .arr_op_par(mutant_arr_op_par),
      .arr_op_last(mutant_arr_op_last),
      .perm_rd_set(mutant_perm_rd_set),
      .inv_start(mutant_inv_start),
      .inv_set(mutant_inv_set),
      .grp_valid(mutant_grp_valid),
      .grp_count(mutant_grp_count),
      .grp_set(mutant_grp_set),
      .grp_prb_last(mutant_grp_prb_last),
      .llr_end(mutant_llr_end),
      .est_fill_start(est_fill_start),
      .est_fill_set(est_fill_set),
      .vbar_full(vbar_full),
      .vbar_full_set(vbar_full_set),
      .vbar_free(mutant_vbar_free),
      .vbar_release(mutant_vbar_release),
      .vbar_release_set(mutant_vbar_release_set)
  );

  // The configuration changes only with a job start, a flush or out of
  // reset, as gsic_regs holds it
  reg [3+LAYER_W+2*PRB_W+NSYM_W:0] cfg_last;
  reg rst_last;
  wire [3+LAYER_W+2*PRB_W+NSYM_W:0] cfg_now = {
    cfg_op, cfg_layers, cfg_prb_first, cfg_prb_count, cfg_nsym
  };
  always @(posedge clk) begin
    cfg_last <= cfg_now;
    rst_last <= rst_n;
  end
  always @* begin
    if (started && rst_last && !job_start && !flush) assume (cfg_now == cfg_last);
  end

  // Every output equal in every cycle
  always @* begin
    assert (gold_job_done == mutant_job_done);
    assert (gold_job_status == mutant_job_status);
    assert (gold_job_re_count == mutant_job_re_count);
    assert (gold_job_fail_prb == mutant_job_fail_prb);
    assert (gold_h_bank_free == mutant_h_bank_free);
    assert (gold_arr_op_valid == mutant_arr_op_valid);
    assert (gold_arr_op_kind == mutant_arr_op_kind);
    assert (gold_arr_op_bank == mutant_arr_op_bank);
    assert (gold_arr_op_col == mutant_arr_op_col);
    assert (gold_arr_op_i == mutant_arr_op_i);
    assert (gold_arr_op_j == mutant_arr_op_j);
    assert (gold_arr_op_pop == mutant_arr_op_pop);
    assert (gold_arr_op_par == mutant_arr_op_par);
    assert (gold_arr_op_last == mutant_arr_op_last);
    assert (gold_perm_rd_set == mutant_perm_rd_set);
    assert (gold_inv_start == mutant_inv_start);
    assert (gold_inv_set == mutant_inv_set);
    assert (gold_grp_valid == mutant_grp_valid);
    assert (gold_grp_count == mutant_grp_count);
    assert (gold_grp_set == mutant_grp_set);
    assert (gold_grp_prb_last == mutant_grp_prb_last);
    assert (gold_llr_end == mutant_llr_end);
    assert (gold_vbar_free == mutant_vbar_free);
    assert (gold_vbar_release == mutant_vbar_release);
    assert (gold_vbar_release_set == mutant_vbar_release_set);
  end

  // Induction strengthening: the two copies hold the same state, except that
  // the mutant may still hold an open group record from the job start, and
  // record entries outside the live window may differ
  integer entry;
  always @* begin
    assert (u_gold.run_reg == u_mutant.run_reg);
    assert (u_gold.wait_wr_reg == u_mutant.wait_wr_reg);
    assert (u_gold.bank_free_reg == u_mutant.bank_free_reg);
    assert (u_gold.landed_cnt_reg == u_mutant.landed_cnt_reg);
    assert (u_gold.h_err_reg == u_mutant.h_err_reg);
    assert (u_gold.h_err_prb_reg == u_mutant.h_err_prb_reg);
    assert (u_gold.gram_prb_reg == u_mutant.gram_prb_reg);
    assert (u_gold.gram_re_base_reg == u_mutant.gram_re_base_reg);
    assert (u_gold.gram_busy_base_reg == u_mutant.gram_busy_base_reg);
    assert (u_gold.gram_par_reg == u_mutant.gram_par_reg);
    assert (u_gold.gram_busy_reg == u_mutant.gram_busy_reg);
    assert (u_gold.gram_run_reg == u_mutant.gram_run_reg);
    assert (u_gold.gram_wait_reg == u_mutant.gram_wait_reg);
    assert (u_gold.gram_phase_reg == u_mutant.gram_phase_reg);
    assert (u_gold.gram_i_reg == u_mutant.gram_i_reg);
    assert (u_gold.gram_j_reg == u_mutant.gram_j_reg);
    assert (u_gold.inv_busy_reg == u_mutant.inv_busy_reg);
    assert (u_gold.s_cnt_reg == u_mutant.s_cnt_reg);
    assert (u_gold.rel_cnt_reg == u_mutant.rel_cnt_reg);
    assert (u_gold.soft_rel_cnt_reg == u_mutant.soft_rel_cnt_reg);
    assert (u_gold.last_grp_cnt_reg == u_mutant.last_grp_cnt_reg);
    assert (u_gold.z_prb_reg == u_mutant.z_prb_reg);
    assert (u_gold.z_re_reg == u_mutant.z_re_reg);
    assert (u_gold.z_re_in_prb_reg == u_mutant.z_re_in_prb_reg);
    assert (u_gold.z_pos_reg == u_mutant.z_pos_reg);
    assert (u_gold.z_slot_reg == u_mutant.z_slot_reg);
    assert (u_gold.z_stop_reg == u_mutant.z_stop_reg);
    assert (u_gold.op_re_reg == u_mutant.op_re_reg);
    assert (u_gold.op_free_bank_reg == u_mutant.op_free_bank_reg);
    assert (u_gold.op_prb_last_re_reg == u_mutant.op_prb_last_re_reg);
    assert (u_gold.rec_head_reg == u_mutant.rec_head_reg);
    assert (u_gold.rec_tail_reg == u_mutant.rec_tail_reg);
    assert (u_gold.rec_cnt_reg == u_mutant.rec_cnt_reg);
    assert (u_gold.done_cnt_reg == u_mutant.done_cnt_reg);
    assert (u_gold.z_done_hist_reg == u_mutant.z_done_hist_reg);
    assert (u_gold.slot_full_reg == u_mutant.slot_full_reg);
    assert (u_gold.re_acc_cnt_reg == u_mutant.re_acc_cnt_reg);
    assert (u_gold.llr_cnt_reg == u_mutant.llr_cnt_reg);
    assert (u_gold.vbar_free_reg == u_mutant.vbar_free_reg);
    assert (u_gold.vbar_full_reg == u_mutant.vbar_full_reg);
    assert ((u_gold.open_valid_reg == u_mutant.open_valid_reg) ||
            (!u_gold.open_valid_reg && (u_gold.rec_cnt_reg == 3'd0) &&
             (u_gold.rec_head_reg == 2'd0) && (u_gold.rec_tail_reg == 2'd0)));
    assert (u_gold.rec_cnt_reg <= 3'd4);
    // A slot-0 pop in the op register still has room for its record, and
    // the z position stays within the layers of the job
    assert (u_gold.z_slot_reg == u_gold.z_re_in_prb_reg[3:0]);
    if (!job_start && !flush) assert (u_gold.z_pos_reg <= u_gold.last_layer);
    if (u_gold.arr_op_valid && (u_gold.arr_op_kind == OPK_Z) && u_gold.arr_op_pop &&
        (u_gold.arr_op_i == 0)) begin
      assert (u_gold.rec_cnt_reg < 3'd4);
      if ((u_gold.z_slot_reg == 0) && (u_gold.z_pos_reg == 0)) assert (u_gold.rec_cnt_reg == 0);
    end
    assert (u_gold.rec_tail_reg - u_gold.rec_head_reg == u_gold.rec_cnt_reg[1:0]);
    for (entry = 0; entry < 4; entry = entry + 1) begin
      if ({1'b0, 2'(entry) - u_gold.rec_head_reg} < u_gold.rec_cnt_reg) begin
        assert (u_gold.rec_count_reg[entry] == u_mutant.rec_count_reg[entry]);
        assert (u_gold.rec_set_reg[entry] == u_mutant.rec_set_reg[entry]);
        assert (u_gold.rec_last_reg[entry] == u_mutant.rec_last_reg[entry]);
        assert (u_gold.rec_closed_reg[entry] == u_mutant.rec_closed_reg[entry]);
      end
    end
  end
endmodule
