// Assertions on gsic_sched: handshakes, pulses, and every handoff rule of the
// PRB pipeline, tracked here from the unit's ports alone.
module gsic_sched_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic job_start,
    input logic [3:0] cfg_op,
    input logic [8:0] cfg_prb_count,
    input logic [3:0] cfg_nsym,
    input logic job_done,
    input logic [3:0] job_status,
    input logic [15:0] job_re_count,
    input logic [8:0] job_fail_prb,
    input logic [1:0] h_bank_free,
    input logic h_fill_start,
    input logic h_fill_bank,
    input logic h_land_valid,
    input logic h_land_bank,
    input logic h_land_err,
    input logic [1:0] vbar_free,
    input logic est_fill_start,
    input logic est_fill_set,
    input logic vbar_full,
    input logic vbar_full_set,
    input logic vbar_release,
    input logic vbar_release_set,
    input logic rd_cut_valid,
    input logic [15:0] rd_cut_re,
    input logic [8:0] rd_cut_prb,
    input logic rd_done,
    input logic arr_op_valid,
    input logic arr_op_ready,
    input logic [1:0] arr_op_kind,
    input logic arr_op_bank,
    input logic [3:0] arr_op_col,
    input logic [3:0] arr_op_i,
    input logic [3:0] arr_op_j,
    input logic arr_op_pop,
    input logic arr_op_par,
    input logic arr_op_last,
    input logic arr_gram_done,
    input logic arr_z_re_done,
    input logic [3:0] arr_z_re_slot,
    input logic inv_start,
    input logic inv_set,
    input logic inv_done,
    input logic zf_take_valid,
    input logic [3:0] zf_take_slot,
    input logic grp_valid,
    input logic grp_ready,
    input logic [4:0] grp_count,
    input logic grp_set,
    input logic grp_prb_last,
    input logic set_release,
    input logic set_release_set,
    input logic soft_set_release,
    input logic soft_idle,
    input logic llr_end,
    input logic [15:0] op_re_reg
);

  localparam logic [1:0] OPK_GRAM_DIAG = 2'd2;
  localparam logic [1:0] OPK_Z = 2'd3;
  localparam logic [3:0] OP_SOFT = 4'd2;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_ERR_RD = 4'd3;
  localparam logic [3:0] ST_ERR_WR = 4'd4;

  wire active = rst_n && !flush;
  wire op_soft = (cfg_op == OP_SOFT);
  wire op_accept = arr_op_valid && arr_op_ready;
  wire is_pop = (arr_op_kind == OPK_Z) && arr_op_pop;
  wire cut_overtakes = rd_cut_valid && (rd_cut_re <= op_re_reg);
  wire grp_accept = grp_valid && grp_ready;
  wire [15:0] re_per_prb = 16'(cfg_nsym) * 16'd12;

  // Op handshake: an op stays up and unchanged until the array accepts it.
  // A pop that the cut has overtaken is accepted too and dropped by the
  // array, and no z op follows it in the job.
  a_op_valid_held :
  assert property (@(posedge clk) disable iff (!active) arr_op_valid && !arr_op_ready |=> arr_op_valid)
  else $error("gsic_sched: arr_op_valid fell before the op was accepted");

  wire [17:0] op_payload = {
    arr_op_kind, arr_op_bank, arr_op_col, arr_op_i, arr_op_j, arr_op_pop, arr_op_par, arr_op_last
  };

  a_op_payload_held :
  assert property (@(posedge clk) disable iff (!active) arr_op_valid && !arr_op_ready |=> $stable(
      op_payload
  ))
  else $error("gsic_sched: array op changed before it was accepted");

  logic z_ended;
  always_ff @(posedge clk) begin
    if (!active || job_start) z_ended <= 1'b0;
    else if (op_accept && is_pop && cut_overtakes) z_ended <= 1'b1;
  end

  cover property (@(posedge clk) disable iff (!active) op_accept && is_pop && cut_overtakes);

  a_no_z_after_cut :
  assert property (@(posedge clk) disable iff (!active) z_ended |-> !(arr_op_valid && (arr_op_kind == OPK_Z)))
  else $error("gsic_sched: z op after the pop that met the read cut");

  // Group handshake
  assert property (@(posedge clk) disable iff (!active)
                   grp_valid && !grp_ready |=> grp_valid && $stable(
      {grp_count, grp_set, grp_prb_last}
  ))
  else $error("gsic_sched: group dropped or changed before it was accepted");

  // Pulses
  assert property (@(posedge clk) disable iff (!active) job_done |=> !job_done)
  else $error("gsic_sched: job_done longer than one cycle");
  assert property (@(posedge clk) disable iff (!active) llr_end |=> !llr_end)
  else $error("gsic_sched: llr_end longer than one cycle");
  assert property (@(posedge clk) disable iff (!active) inv_start |=> !inv_start)
  else $error("gsic_sched: inv_start longer than one cycle");

  // Reset and flush clear everything the unit drives
  assert property (@(posedge clk) !active |=>
                   !arr_op_valid && !grp_valid && !inv_start && !llr_end && !job_done && (h_bank_free == 2'b00) &&
                   (vbar_free == 2'b00))
  else $error("gsic_sched: output active after reset or flush");

  // Job state, for the rules below
  logic job_on;
  logic llr_end_seen;
  always_ff @(posedge clk) begin
    if (!active) begin
      job_on <= 1'b0;
      llr_end_seen <= 1'b0;
    end else if (job_start) begin
      job_on <= 1'b1;
      llr_end_seen <= 1'b0;
    end else begin
      if (job_done) job_on <= 1'b0;
      if (llr_end) llr_end_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!active) job_start |-> !job_on)
  else $error("gsic_sched: job_start during a job");
  assert property (@(posedge clk) disable iff (!active) llr_end |-> job_on && !llr_end_seen && rd_done)
  else $error("gsic_sched: llr_end outside a job, twice, or before every read returned");
  assert property (@(posedge clk) disable iff (!active) job_done |-> job_on && llr_end_seen)
  else $error("gsic_sched: job_done before llr_end");
  assert property (@(posedge clk) disable iff (!active) (arr_op_valid || grp_valid || inv_start) |-> job_on)
  else $error("gsic_sched: pipeline activity outside a job");

  // H banks: filled only while free, free drops the cycle after the fill
  // starts, and ops read only a bank that has landed without an error and
  // has not been freed since
  logic [1:0] readable;
  logic [1:0] free_prev;
  always_ff @(posedge clk) begin
    free_prev <= h_bank_free;
    if (!active || job_start) begin
      readable <= 2'b00;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (h_land_valid && (h_land_bank == 1'(b)) && !h_land_err) readable[b] <= 1'b1;
        if (h_bank_free[b] && !free_prev[b]) readable[b] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active) h_fill_start |-> h_bank_free[h_fill_bank])
  else $error("gsic_sched: bank %0d filled while not free", h_fill_bank);
  assert property (@(posedge clk) disable iff (!active || job_start)
                   h_fill_start |=> !h_bank_free[$past(
      h_fill_bank
  )])
  else $error("gsic_sched: h_bank_free still high after the fill started");
  assert property (@(posedge clk) disable iff (!active) arr_op_valid |-> readable[arr_op_bank])
  else $error("gsic_sched: op on bank %0d, which holds no landed H", arr_op_bank);

  // Coefficient sets: full from inv_done until the sic releases them; z ops
  // and groups use only full sets, and an inverse fills only a set that
  // both the sic and gsic_soft have released. gsic_soft releases in set
  // order, so its next release is of the set after its last one.
  logic [1:0] set_full;
  logic [1:0] soft_held;
  logic soft_next_set;
  logic inv_out;
  logic gram_out;
  logic gram_complete;
  always_ff @(posedge clk) begin
    if (!active || job_start) begin
      set_full <= 2'b00;
      soft_held <= 2'b00;
      soft_next_set <= 1'b0;
      inv_out <= 1'b0;
      gram_out <= 1'b0;
      gram_complete <= 1'b0;
    end else begin
      if (inv_done) set_full[inv_set] <= 1'b1;
      if (set_release) set_full[set_release_set] <= 1'b0;
      if (inv_done) soft_held[inv_set] <= 1'b1;
      if (soft_set_release) begin
        soft_held[soft_next_set] <= 1'b0;
        soft_next_set <= !soft_next_set;
      end
      if (inv_start) inv_out <= 1'b1;
      else if (inv_done) inv_out <= 1'b0;
      if (op_accept && (arr_op_kind == OPK_GRAM_DIAG) && (arr_op_i == 4'd0)) gram_out <= 1'b1;
      else if (arr_gram_done) gram_out <= 1'b0;
      if (arr_gram_done) gram_complete <= 1'b1;
      else if (inv_start) gram_complete <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!active) arr_op_valid && (arr_op_kind == OPK_Z) |-> set_full[arr_op_par])
  else $error("gsic_sched: z op before its coefficient set was complete");
  assert property (@(posedge clk) disable iff (!active) grp_valid |-> set_full[grp_set])
  else $error("gsic_sched: group on a set that is not complete");
  assert property (@(posedge clk) disable iff (!active) inv_start |-> !set_full[inv_set] && !inv_out && gram_complete)
  else
    $error(
        "gsic_sched: inverse into set %0d before its release, or without a finished Gram", inv_set
    );
  assert property (@(posedge clk) disable iff (!active) inv_start |-> !soft_held[inv_set])
  else $error("gsic_sched: inverse into set %0d before gsic_soft released it", inv_set);
  assert property (@(posedge clk) disable iff (!active) set_release |-> set_full[set_release_set])
  else $error("gsic_sched: release of a set that was not in use");
  assert property (@(posedge clk) disable iff (!active) soft_set_release |-> soft_held[soft_next_set])
  else $error("gsic_sched: gsic_soft released set %0d, which was not in use", soft_next_set);
  assert property (@(posedge clk) disable iff (!active) llr_end |-> $past(soft_idle))
  else $error("gsic_sched: job drained while gsic_soft was busy");

  // vbar sets (SOFT only). The k-th estimate read of a job takes set k mod 2
  // for PRB k while the set is free. The set is full once gsic_soft has its
  // loads, and the inverse of its PRB releases it. A SOFT Gram starts only
  // on the full set of its own PRB (design review DR-25), and a set is never
  // offered for a new estimate before its release.
  logic [1:0] vset_owned;
  logic [1:0] vset_full;
  logic [9:0] vset_prb[2];
  logic [9:0] est_cnt;
  logic [9:0] gram_start_cnt;
  logic [9:0] inv_prb_cnt;
  wire gram_start = op_accept && (arr_op_kind == OPK_GRAM_DIAG) && (arr_op_i == 4'd0);
  always_ff @(posedge clk) begin
    if (!active || job_start) begin
      vset_owned     <= '0;
      vset_full      <= '0;
      est_cnt        <= '0;
      gram_start_cnt <= '0;
      inv_prb_cnt    <= '0;
    end else begin
      if (est_fill_start) begin
        vset_owned[est_fill_set] <= 1'b1;
        vset_prb[est_fill_set]   <= est_cnt;
        est_cnt                  <= est_cnt + 10'd1;
      end
      if (vbar_full) vset_full[vbar_full_set] <= 1'b1;
      if (vbar_release) begin
        vset_owned[vbar_release_set] <= 1'b0;
        vset_full[vbar_release_set]  <= 1'b0;
      end
      if (gram_start) gram_start_cnt <= gram_start_cnt + 10'd1;
      if (inv_done) inv_prb_cnt <= inv_prb_cnt + 10'd1;
    end
  end

  a_vbar_soft_only :
  assert property (@(posedge clk) disable iff (!active) !op_soft && job_on |-> (vbar_free == 2'b00) && !vbar_release)
  else $error("gsic_sched: vbar set handoff outside SOFT");
  a_vbar_fill_free :
  assert property (@(posedge clk) disable iff (!active) est_fill_start |->
                   vbar_free[est_fill_set] && (est_fill_set == est_cnt[0]))
  else
    $error("gsic_sched: estimate read %0d into set %0d, which is not free", est_cnt, est_fill_set);
  a_vbar_fill_taken :
  assert property (@(posedge clk) disable iff (!active || job_start) est_fill_start |=> !vbar_free[$past(
      est_fill_set
  )])
  else $error("gsic_sched: vbar_free still high after the estimate read took the set");
  a_vbar_free_unowned :
  assert property (@(posedge clk) disable iff (!active) (vbar_free & vset_owned) == 2'b00)
  else $error("gsic_sched: vbar set offered for an estimate before its release");
  a_vbar_full_owned :
  assert property (@(posedge clk) disable iff (!active) vbar_full |->
                   vset_owned[vbar_full_set] && !vset_full[vbar_full_set])
  else $error("gsic_sched: vbar_full for set %0d, which has no estimate in flight", vbar_full_set);
  a_vbar_gram_full :
  assert property (@(posedge clk) disable iff (!active) gram_start && op_soft |->
                   vset_full[arr_op_par] && (vset_prb[arr_op_par] == gram_start_cnt))
  else
    $error("gsic_sched: SOFT Gram of PRB %0d started before its vbar set was full", gram_start_cnt);
  a_vbar_release :
  assert property (@(posedge clk) disable iff (!active) vbar_release |->
                   inv_done && (vbar_release_set == inv_set) && vset_full[inv_set] &&
                   (vset_prb[inv_set] == inv_prb_cnt))
  else $error("gsic_sched: vbar set %0d released by the inverse of another PRB", vbar_release_set);
  a_vbar_release_all :
  assert property (@(posedge clk) disable iff (!active) op_soft && inv_done |-> vbar_release)
  else $error("gsic_sched: SOFT inverse done without releasing its vbar set");
  a_vbar_done :
  assert property (@(posedge clk) disable iff (!active) job_done && op_soft && !rd_cut_valid |->
                   (vset_owned == 2'b00) && (vbar_free == 2'b11) &&
                   (est_cnt == 10'(cfg_prb_count)))
  else $error("gsic_sched: SOFT job ended with a vbar set still owned");

  cover property (@(posedge clk) disable iff (!active) est_fill_start && (est_cnt >= 10'd2));

  // Gram store: a new Gram starts only after the last inverse has let go of
  // the store (or was skipped because the cut passed its PRB)
  assert property (@(posedge clk) disable iff (!active)
                   op_accept && (arr_op_kind == OPK_GRAM_DIAG) && (arr_op_i == 4'd0) |->
                     !gram_out && !inv_out && !gram_complete)
  else $error("gsic_sched: Gram started while the Gram store was still in use");

  // z fill group, per slot: full from the array's last write of an RE until
  // the sic takes it, and a group is handed over only with all its slots full
  logic [15:0] slot_full;
  always_ff @(posedge clk) begin
    if (!active || job_start) begin
      slot_full <= '0;
    end else begin
      slot_full <= (slot_full | (16'(arr_z_re_done) << arr_z_re_slot)) & ~(16'(zf_take_valid) << zf_take_slot);
    end
  end

  wire [15:0] grp_mask = 16'((17'd1 << grp_count) - 17'd1);
  assert property (@(posedge clk) disable iff (!active) arr_z_re_done |-> !slot_full[arr_z_re_slot])
  else $error("gsic_sched: z slot %0d written again before the sic took it", arr_z_re_slot);
  assert property (@(posedge clk) disable iff (!active) grp_valid |-> ((slot_full & grp_mask) == grp_mask))
  else $error("gsic_sched: group handed over before all its slots were full");
  assert property (@(posedge clk) disable iff (!active) grp_valid |-> (grp_count >= 5'd1) && (grp_count <= 5'd16))
  else $error("gsic_sched: group of %0d REs", grp_count);

  // Groups never span PRBs: every group but a PRB's last holds 16 REs, a PRB
  // holds exactly 12 * nsym REs unless the cut ends it, and the set
  // alternates PRB by PRB
  logic [15:0] prb_res;
  logic [15:0] job_res;
  logic prb_par;
  logic cut_prb_seen;
  always_ff @(posedge clk) begin
    if (!active || job_start) begin
      prb_res <= '0;
      job_res <= '0;
      prb_par <= 1'b0;
      cut_prb_seen <= 1'b0;
    end else if (grp_accept) begin
      job_res <= job_res + 16'(grp_count);
      if (grp_prb_last) begin
        prb_res <= '0;
        prb_par <= !prb_par;
        if (prb_res + 16'(grp_count) != re_per_prb) cut_prb_seen <= 1'b1;
      end else begin
        prb_res <= prb_res + 16'(grp_count);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active) grp_accept && !grp_prb_last |-> grp_count == 5'd16)
  else $error("gsic_sched: short group %0d that is not the last of its PRB", grp_count);
  assert property (@(posedge clk) disable iff (!active) grp_accept |-> prb_res + 16'(grp_count) <= re_per_prb)
  else $error("gsic_sched: group runs past the end of its PRB");
  assert property (@(posedge clk) disable iff (!active)
                   grp_accept && grp_prb_last && (prb_res + 16'(grp_count) != re_per_prb) |-> rd_cut_valid)
  else $error("gsic_sched: PRB closed short without a read cut");
  assert property (@(posedge clk) disable iff (!active) grp_accept |-> (grp_set == prb_par) && !cut_prb_seen)
  else $error("gsic_sched: group on the wrong set, or after the PRB the cut ended");

  // Completion: the RE count is exact, and the status follows the cut and
  // the write error
  assert property (@(posedge clk) disable iff (!active)
                   job_done |-> (rd_cut_valid ? (job_status == ST_ERR_RD) && (job_re_count == rd_cut_re) &&
                                                (job_fail_prb == rd_cut_prb) && (job_res == rd_cut_re) :
                                                ((job_status == ST_OK) || (job_status == ST_ERR_WR)) &&
                                                (job_re_count == job_res) && (job_fail_prb == 9'd0) &&
                                                (job_res == 16'(re_per_prb * 16'(cfg_prb_count)))))
  else
    $error(
        "gsic_sched: completion status %0d, %0d REs, PRB %0d, %0d REs handed to the sic",
        job_status,
        job_re_count,
        job_fail_prb,
        job_res
    );

  // Known control outputs once out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arr_op_valid, grp_valid, inv_start, llr_end, job_done, h_bank_free}
  ))
  else $error("gsic_sched: unknown control output");

endmodule

bind gsic_sched gsic_sched_checker u_gsic_sched_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .job_start       (job_start),
    .cfg_op          (cfg_op),
    .cfg_prb_count   (cfg_prb_count),
    .cfg_nsym        (cfg_nsym),
    .job_done        (job_done),
    .job_status      (job_status),
    .job_re_count    (job_re_count),
    .job_fail_prb    (job_fail_prb),
    .h_bank_free     (h_bank_free),
    .h_fill_start    (h_fill_start),
    .h_fill_bank     (h_fill_bank),
    .h_land_valid    (h_land_valid),
    .h_land_bank     (h_land_bank),
    .h_land_err      (h_land_err),
    .vbar_free       (vbar_free),
    .est_fill_start  (est_fill_start),
    .est_fill_set    (est_fill_set),
    .vbar_full       (vbar_full),
    .vbar_full_set   (vbar_full_set),
    .vbar_release    (vbar_release),
    .vbar_release_set(vbar_release_set),
    .rd_cut_valid    (rd_cut_valid),
    .rd_cut_re       (rd_cut_re),
    .rd_cut_prb      (rd_cut_prb),
    .rd_done         (rd_done),
    .arr_op_valid    (arr_op_valid),
    .arr_op_ready    (arr_op_ready),
    .arr_op_kind     (arr_op_kind),
    .arr_op_bank     (arr_op_bank),
    .arr_op_col      (arr_op_col),
    .arr_op_i        (arr_op_i),
    .arr_op_j        (arr_op_j),
    .arr_op_pop      (arr_op_pop),
    .arr_op_par      (arr_op_par),
    .arr_op_last     (arr_op_last),
    .arr_gram_done   (arr_gram_done),
    .arr_z_re_done   (arr_z_re_done),
    .arr_z_re_slot   (arr_z_re_slot),
    .inv_start       (inv_start),
    .inv_set         (inv_set),
    .inv_done        (inv_done),
    .zf_take_valid   (zf_take_valid),
    .zf_take_slot    (zf_take_slot),
    .grp_valid       (grp_valid),
    .grp_ready       (grp_ready),
    .grp_count       (grp_count),
    .grp_set         (grp_set),
    .grp_prb_last    (grp_prb_last),
    .set_release     (set_release),
    .set_release_set (set_release_set),
    .soft_set_release(soft_set_release),
    .soft_idle       (soft_idle),
    .llr_end         (llr_end),
    .op_re_reg       (op_re_reg)
);

// ---------------------------------------------------------------------------
// Concurrent twins of the PRB handoff proof (dv/formal/sched_handoff.sby).
// The harness records are rebuilt here from the ports: the PRB each H bank
// and coefficient set holds, the RE each z slot holds, and where the z
// stream and the groups stand. They follow the harness's view of the
// neighbours (H lands in PRB order, the array finishes in order, the sic
// takes slots in order), so a neighbour that breaks those rules fires here
// too.
// The formal twins bind beside gsic_sched_checker and share this file
/* verilator lint_off DECLFILENAME */
module gsic_sched_formal_checker #(
    parameter int MAX_LAYERS = 16,
    parameter logic [3:0] STALL_LIMIT = 4'd1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    job_start,
    input logic [             3:0] cfg_op,
    input logic [             4:0] cfg_layers,
    input logic [             8:0] cfg_prb_count,
    input logic [             3:0] cfg_nsym,
    input logic                    job_done,
    input logic [             3:0] job_status,
    input logic [            15:0] job_re_count,
    input logic [             8:0] job_fail_prb,
    input logic [             1:0] h_bank_free,
    input logic                    h_fill_start,
    input logic                    h_fill_bank,
    input logic                    h_land_valid,
    input logic                    h_land_err,
    input logic [             1:0] vbar_free,
    input logic                    est_fill_start,
    input logic                    est_fill_set,
    input logic                    vbar_full,
    input logic                    vbar_full_set,
    input logic                    vbar_release,
    input logic                    vbar_release_set,
    input logic                    rd_cut_valid,
    input logic [            15:0] rd_cut_re,
    input logic [             8:0] rd_cut_prb,
    input logic                    rd_done,
    input logic                    arr_op_valid,
    input logic                    arr_op_ready,
    input logic [             1:0] arr_op_kind,
    input logic                    arr_op_bank,
    input logic [             3:0] arr_op_col,
    input logic [             3:0] arr_op_i,
    input logic [             3:0] arr_op_j,
    input logic                    arr_op_pop,
    input logic                    arr_op_par,
    input logic                    arr_op_last,
    input logic                    arr_gram_done,
    input logic                    arr_z_re_done,
    input logic [             3:0] arr_z_re_slot,
    input logic                    perm_rd_set,
    input logic [MAX_LAYERS*4-1:0] perm_rd_layer,
    input logic                    inv_start,
    input logic                    inv_set,
    input logic                    inv_done,
    input logic                    zf_take_valid,
    input logic [             3:0] zf_take_slot,
    input logic                    grp_valid,
    input logic                    grp_ready,
    input logic [             4:0] grp_count,
    input logic                    grp_set,
    input logic                    grp_prb_last,
    input logic                    set_release,
    input logic                    set_release_set,
    input logic                    soft_set_release,
    input logic                    soft_idle,
    input logic                    llr_re_done,
    input logic                    llr_end,
    input logic                    wr_done,
    input logic                    wr_err,
    input logic                    run_reg,
    input logic                    wait_wr_reg,
    input logic [             1:0] bank_free_reg,
    input logic [             1:0] vbar_free_reg,
    input logic [             1:0] vbar_full_reg,
    input logic [             9:0] landed_cnt_reg,
    input logic [             9:0] gram_prb_reg,
    input logic [            15:0] gram_re_base_reg,
    input logic                    gram_busy_reg,
    input logic                    gram_run_reg,
    input logic                    gram_wait_reg,
    input logic                    inv_busy_reg,
    input logic [             9:0] s_cnt_reg,
    input logic [             9:0] rel_cnt_reg,
    input logic [             9:0] soft_rel_cnt_reg,
    input logic [             1:0] z_done_hist_reg,
    input logic [             9:0] z_prb_reg,
    input logic [            15:0] z_re_reg,
    input logic [            15:0] z_re_in_prb_reg,
    input logic [             3:0] z_slot_reg,
    input logic [             1:0] rec_head_reg,
    input logic [             1:0] rec_tail_reg,
    input logic [             2:0] rec_cnt_reg,
    input logic                    open_valid_reg,
    input logic [            15:0] slot_full_reg,
    input logic [            15:0] re_acc_cnt_reg,
    input logic [            15:0] llr_cnt_reg
);

  localparam logic [1:0] OPK_GRAM_DIAG = 2'd2;
  localparam logic [1:0] OPK_Z = 2'd3;
  localparam logic [3:0] OP_SOFT = 4'd2;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_ERR_RD = 4'd3;
  localparam logic [3:0] ST_ERR_WR = 4'd4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  wire active = rst_n && !flush;
  wire clear = !active || job_start;
  wire op_soft = (cfg_op == OP_SOFT);

  // Job
  wire [15:0] re_per_prb = 16'(cfg_nsym) * 16'd12;
  wire [15:0] total = 16'(cfg_prb_count) * re_per_prb;
  wire [15:0] expect_res = rd_cut_valid ? rd_cut_re : total;

  function automatic logic [15:0] prb_base(input logic [9:0] prb);
    prb_base = 16'(prb) * re_per_prb;
  endfunction

  function automatic logic [3:0] layer_at(input logic [MAX_LAYERS*4-1:0] layers,
                                          input logic [3:0] pos);
    layer_at = 4'd0;
    for (int s = 0; s < MAX_LAYERS; s++) begin
      if (pos == 4'(s)) layer_at = layers[s*4+:4];
    end
  endfunction

  logic job_on;
  always_ff @(posedge clk) begin
    if (!active) job_on <= 1'b0;
    else if (job_start) job_on <= 1'b1;
    else if (job_done) job_on <= 1'b0;
  end

  // Ops and the RE each z op belongs to. The k-th pop takes RE k, and a pop
  // at or past the cut is taken and dropped by the array.
  wire op_accept = arr_op_valid && arr_op_ready;
  wire is_z = (arr_op_kind == OPK_Z);
  wire is_pop = is_z && arr_op_pop;
  wire gram_head = arr_op_valid && (arr_op_kind == OPK_GRAM_DIAG) && (arr_op_i == 4'd0);
  wire gram_first = op_accept && gram_head;

  logic [15:0] popped;
  logic [3:0] z_pos;
  logic [9:0] z_prb;
  logic [15:0] z_in_prb;
  wire pop_cut = is_pop && rd_cut_valid && (rd_cut_re <= popped);
  wire op_take = op_accept && !pop_cut;
  wire new_prb = (z_in_prb == re_per_prb);
  wire [9:0] pop_prb = new_prb ? z_prb + 10'd1 : z_prb;
  wire [15:0] pop_in_prb = new_prb ? 16'd0 : z_in_prb;
  wire [9:0] op_prb = is_pop ? pop_prb : z_prb;
  wire [3:0] op_slot = is_pop ? pop_in_prb[3:0] : z_in_prb[3:0] - 4'd1;
  wire op_prb_end = is_z && arr_op_last && ((is_pop ? pop_in_prb + 16'd1 : z_in_prb) == re_per_prb);

  logic [9:0] gram_cnt;
  wire [9:0] gram_prb = gram_head ? gram_cnt : gram_cnt - 10'd1;

  // H banks: the PRB each holds, whether it landed complete and clean, and
  // whether a z op that reads it is still to come. Banks land in PRB order.
  logic [9:0] fill_cnt;
  logic [9:0] land_cnt;
  logic [1:0] bank_live;
  logic [1:0] bank_landed;
  logic [1:0] bank_err;
  logic [9:0] bank_prb[0:1];

  // vbar sets: the k-th estimate read takes set k mod 2 for PRB k, gsic_soft
  // fills them in the same order, and the inverse of their PRB releases them
  logic [9:0] est_cnt;
  logic [9:0] vfull_cnt;
  logic [1:0] vset_owned;
  logic [1:0] vset_full;
  logic [9:0] vset_prb[0:1];

  // Gram store, inverse and coefficient sets
  logic gram_out;
  logic gram_ready;
  logic inv_pend;
  logic inv_pend_set;
  logic [1:0] set_full;
  logic [1:0] set_filling;
  logic [9:0] set_prb[0:1];
  logic [MAX_LAYERS*4-1:0] perm_tab[0:1];

  // z slots, filled in RE order by the array and taken in RE order
  logic [15:0] z_done_cnt;
  logic [15:0] taken;
  logic [15:0] slot_full;
  logic [15:0] slot_re[0:15];

  // Array ops whose results are still out, oldest first, each with its
  // kind and z slot
  logic [15:0] arr_out;
  logic [4:0] arr_queue[$];

  // Inverses done and sets released
  logic [9:0] filled;
  logic [9:0] released;
  logic [9:0] soft_released;
  logic [1:0] soft_held;

  // Groups, released sets, LLRs and the write-back
  logic [15:0] grp_base;
  logic [9:0] grp_prb;
  logic [9:0] rel_pend;
  logic [9:0] soft_pend;
  logic [1:0] z_done_prev;
  logic [15:0] llr_cnt;
  logic wr_pend;
  logic wr_seen;
  logic wr_err_seen;
  wire grp_accept = grp_valid && grp_ready;
  wire [15:0] grp_end = grp_base + 16'(grp_count);

  always_ff @(posedge clk) begin
    if (clear) begin
      popped        <= '0;
      z_pos         <= '0;
      z_prb         <= '0;
      z_in_prb      <= '0;
      gram_cnt      <= '0;
      filled        <= '0;
      released      <= '0;
      soft_released <= '0;
      soft_held     <= '0;
      soft_pend     <= '0;
      z_done_prev   <= '0;
      fill_cnt      <= '0;
      land_cnt      <= '0;
      bank_live     <= '0;
      bank_landed   <= '0;
      bank_err      <= '0;
      gram_out      <= 1'b0;
      gram_ready    <= 1'b0;
      inv_pend      <= 1'b0;
      set_full      <= '0;
      set_filling   <= '0;
      z_done_cnt    <= '0;
      taken         <= '0;
      slot_full     <= '0;
      arr_out       <= '0;
      grp_base      <= '0;
      grp_prb       <= '0;
      rel_pend      <= '0;
      llr_cnt       <= '0;
      wr_pend       <= 1'b0;
      wr_seen       <= 1'b0;
      est_cnt       <= '0;
      vfull_cnt     <= '0;
      vset_owned    <= '0;
      vset_full     <= '0;
    end else begin
      // vbar sets
      est_cnt   <= est_cnt + 10'(est_fill_start);
      vfull_cnt <= vfull_cnt + 10'(vbar_full);
      if (est_fill_start) begin
        vset_owned[est_fill_set] <= 1'b1;
        vset_full[est_fill_set]  <= 1'b0;
        vset_prb[est_fill_set]   <= est_cnt;
      end
      if (vbar_full) vset_full[vbar_full_set] <= 1'b1;
      if (vbar_release) begin
        vset_owned[vbar_release_set] <= 1'b0;
        vset_full[vbar_release_set]  <= 1'b0;
      end

      // H fills and landings
      fill_cnt <= fill_cnt + 10'(h_fill_start);
      land_cnt <= land_cnt + 10'(h_land_valid);
      if (h_fill_start) begin
        bank_live[h_fill_bank]   <= 1'b1;
        bank_landed[h_fill_bank] <= 1'b0;
        bank_err[h_fill_bank]    <= 1'b0;
        bank_prb[h_fill_bank]    <= fill_cnt;
      end
      if (h_land_valid) begin
        bank_landed[land_cnt[0]] <= 1'b1;
        bank_err[land_cnt[0]] <= h_land_err || (rd_cut_valid && (rd_cut_re <= prb_base(land_cnt)));
      end

      // z stream
      if (op_take && is_z) begin
        z_pos <= arr_op_last ? 4'd0 : z_pos + 4'd1;
        if (op_prb_end) bank_live[arr_op_bank] <= 1'b0;
      end
      if (op_take && is_pop) begin
        popped   <= popped + 16'd1;
        z_prb    <= pop_prb;
        z_in_prb <= pop_in_prb + 16'd1;
      end
      arr_out <= arr_out + 16'(op_take && arr_op_last) - 16'(arr_gram_done) - 16'(arr_z_re_done);

      // Gram, inverse and sets. A Gram whose PRB the cut has passed gets
      // no inverse.
      if (gram_first) begin
        gram_cnt <= gram_cnt + 10'd1;
        gram_out <= 1'b1;
      end
      if (arr_gram_done) begin
        gram_out   <= 1'b0;
        gram_ready <= !(rd_cut_valid && (prb_base(gram_cnt - 10'd1) >= rd_cut_re));
      end
      if (inv_start) begin
        gram_ready           <= 1'b0;
        inv_pend             <= 1'b1;
        inv_pend_set         <= inv_set;
        set_filling[inv_set] <= 1'b1;
        set_prb[inv_set]     <= gram_cnt - 10'd1;
      end else if (inv_done) begin
        inv_pend                  <= 1'b0;
        set_filling[inv_pend_set] <= 1'b0;
        set_full[inv_pend_set]    <= 1'b1;
      end
      if (set_release) set_full[set_release_set] <= 1'b0;
      filled   <= filled + 10'(inv_done);
      released <= released + 10'(set_release);
      if (inv_done) soft_held[inv_pend_set] <= 1'b1;
      if (soft_set_release) soft_held[soft_released[0]] <= 1'b0;
      soft_released <= soft_released + 10'(soft_set_release);
      z_done_prev   <= {z_done_prev[0], arr_z_re_done};

      // z slots
      z_done_cnt    <= z_done_cnt + 16'(arr_z_re_done);
      taken         <= taken + 16'(zf_take_valid);
      for (int r = 0; r < 16; r++) begin
        if (arr_z_re_done && (arr_z_re_slot == 4'(r))) begin
          slot_full[r] <= 1'b1;
          slot_re[r]   <= z_done_cnt;
        end
        if (zf_take_valid && (zf_take_slot == 4'(r))) slot_full[r] <= 1'b0;
      end

      // Groups and the job end
      if (grp_accept) begin
        grp_base <= grp_end;
        if (grp_prb_last) grp_prb <= grp_prb + 10'd1;
      end
      rel_pend  <= rel_pend + 10'(grp_accept && grp_prb_last) - 10'(set_release);
      soft_pend <= soft_pend + 10'(grp_accept && grp_prb_last) - 10'(soft_set_release);
      llr_cnt   <= llr_cnt + 16'(llr_re_done);
      if (llr_end) wr_pend <= 1'b1;
      else if (wr_done) wr_pend <= 1'b0;
      if (wr_done) begin
        wr_seen     <= 1'b1;
        wr_err_seen <= wr_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      arr_queue.delete();
    end else begin
      for (int n = 0; n < 2; n++) begin
        if ((n < (int'(arr_gram_done) + int'(arr_z_re_done))) && (arr_queue.size() != 0)) begin
          void'(arr_queue.pop_front());
        end
      end
      if (op_take && arr_op_last) arr_queue.push_back({is_z, arr_op_i});
    end
  end

  // Progress: cycles of a job in which nothing moves at the ports although
  // no neighbour owes the sched anything. gsic_rd owes a landing, a fill or
  // an estimate read it may start, or rd_done unless it waits for a bank or
  // a vbar set. The array owes an accept or a result unless its next result
  // waits for a full slot. gsic_soft owes the loads of an estimated PRB
  // below the cut.
  logic rd_done_prev;
  logic cut_valid_prev;
  logic [15:0] cut_re_prev;
  logic [3:0] stall;
  // A group of one or two REs waits until three cycles have passed without
  // a z_re_done, so the two cycles after one count as progress
  wire short_hold = z_done_prev != 2'b00;
  wire fill_more = (fill_cnt < 10'(cfg_prb_count)) && !(rd_cut_valid && (prb_base(
      fill_cnt
  ) >= rd_cut_re));
  wire [4:0] arr_head = (arr_queue.size() != 0) ? arr_queue[0] : 5'd0;
  wire est_more = op_soft && (est_cnt < 10'(cfg_prb_count)) && !(rd_cut_valid && (prb_base(
      est_cnt
  ) >= rd_cut_re));
  wire fill_waits = fill_more && !h_bank_free[fill_cnt[0]];
  wire est_waits = est_more && !vbar_free[est_cnt[0]];
  wire rd_owes = (fill_cnt != land_cnt) || (fill_more && !fill_waits) || (est_more && !est_waits) ||
                 (!rd_done && !fill_waits && !est_waits);
  wire est_busy = (vfull_cnt < est_cnt) && !(rd_cut_valid && (prb_base(vfull_cnt) >= rd_cut_re));
  wire array_owes = (arr_op_valid && !arr_op_ready) ||
                    ((arr_out != 16'd0) && !(arr_head[4] && slot_full[arr_head[3:0]]));
  wire sic_owes = (grp_valid && !grp_ready) || (taken != grp_base) || (rel_pend != 10'd0) ||
                  (llr_cnt != taken);
  wire soft_owes = (soft_pend != 10'd0) || !soft_idle || est_busy;
  wire owed = rd_owes || array_owes || inv_pend || sic_owes || soft_owes || wr_pend;
  wire cut_moved = rd_cut_valid && (!cut_valid_prev || (rd_cut_re != cut_re_prev));
  wire moved = h_fill_start || h_land_valid || op_accept || arr_gram_done || arr_z_re_done ||
               inv_start || inv_done || zf_take_valid || grp_accept || set_release || llr_re_done ||
               llr_end || wr_done || job_done || (rd_done && !rd_done_prev) || cut_moved ||
               soft_set_release || est_fill_start || vbar_full || short_hold;

  always_ff @(posedge clk) begin
    rd_done_prev   <= rd_done;
    cut_valid_prev <= rd_cut_valid;
    cut_re_prev    <= rd_cut_re;
    if (clear || !job_on || moved || owed) stall <= '0;
    else if (stall != 4'hf) stall <= stall + 4'd1;
  end

  // The order of a set, as the sched reads it while the set is complete
  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (set_full[s] && (perm_rd_set == 1'(s))) perm_tab[s] <= perm_rd_layer;
    end
  end

  // Progress: the sched never idles longer than STALL_LIMIT cycles while
  // no neighbour owes it anything
  a_fv_progress :
  assert property (stall <= STALL_LIMIT)
  else $error("gsic_sched: idle for %0d cycles with nothing owed to it", stall);

  // H banks: free only when no unfinished PRB sits in them
  a_fv_bank_free :
  assert property ((h_bank_free & bank_live) == '0)
  else
    $error(
        "gsic_sched: H banks %b free while banks %b hold unfinished PRBs", h_bank_free, bank_live
    );

  // Array ops read the landed, complete H of their own PRB
  a_fv_op_in_job :
  assert property (arr_op_valid |-> job_on)
  else $error("gsic_sched: array op outside a job");
  a_fv_z_bank :
  assert property (arr_op_valid && is_z |->
                   (arr_op_bank == op_prb[0]) && (arr_op_par == op_prb[0]) &&
                   bank_live[arr_op_bank] && (bank_prb[arr_op_bank] == op_prb) &&
                   bank_landed[arr_op_bank] && !bank_err[arr_op_bank])
  else
    $error(
        "gsic_sched: z op of PRB %0d on bank %0d, which does not hold its landed H",
        op_prb,
        arr_op_bank
    );
  a_fv_z_set :
  assert property (arr_op_valid && is_z |-> set_full[arr_op_par] && (set_prb[arr_op_par] == op_prb))
  else
    $error(
        "gsic_sched: z op of PRB %0d on set %0d, which does not hold its coefficients",
        op_prb,
        arr_op_par
    );
  a_fv_gram_bank :
  assert property (arr_op_valid && !is_z |->
                   (arr_op_bank == gram_prb[0]) && (arr_op_par == gram_prb[0]) &&
                   bank_live[arr_op_bank] && (bank_prb[arr_op_bank] == gram_prb) &&
                   bank_landed[arr_op_bank] && !bank_err[arr_op_bank])
  else
    $error(
        "gsic_sched: Gram op of PRB %0d on bank %0d, which does not hold its landed H",
        gram_prb,
        arr_op_bank
    );

  // Every RE once and in order: the L positions of each pop follow in
  // detection order into the slot of the RE's place in its PRB
  a_fv_z_order :
  assert property (op_accept && is_z |-> (arr_op_j == z_pos) && (arr_op_pop == (z_pos == 4'd0)) &&
                   (arr_op_last == ({1'b0, z_pos} == cfg_layers - 5'd1)) && (arr_op_i == op_slot))
  else
    $error(
        "gsic_sched: z op at position %0d slot %0d, expected position %0d slot %0d",
        arr_op_j,
        arr_op_i,
        z_pos,
        op_slot
    );
  a_fv_z_col :
  assert property (op_accept && is_z |-> arr_op_col == layer_at(perm_tab[arr_op_par], z_pos))
  else
    $error(
        "gsic_sched: z op at position %0d reads layer %0d, not the set's order", z_pos, arr_op_col
    );

  // z slots: the sic takes only a full slot holding the RE it expects
  a_fv_take :
  assert property (zf_take_valid |-> slot_full[zf_take_slot] && (slot_re[zf_take_slot] == taken))
  else $error("gsic_sched: sic took slot %0d for RE %0d, which is not there", zf_take_slot, taken);

  // Gram store: one Gram or inverse at a time, and a coefficient set is
  // refilled only after its release
  a_fv_gram_start :
  assert property (gram_first |-> !gram_out && !gram_ready && !inv_pend)
  else $error("gsic_sched: Gram started while the Gram store was in use");
  a_fv_inv_start :
  assert property (inv_start |-> gram_ready && !inv_pend && !set_full[inv_set] &&
                   !set_filling[inv_set] && !soft_held[inv_set] &&
                   (inv_set == !gram_cnt[0]))
  else $error("gsic_sched: inverse started into set %0d out of turn", inv_set);

  // Groups: REs of one PRB in order, on that PRB's set
  a_fv_grp_size :
  assert property (grp_valid |-> (grp_count >= 5'd1) && (grp_count <= 5'd16) && (grp_end <= popped))
  else
    $error("gsic_sched: group of %0d REs ending at RE %0d, %0d popped", grp_count, grp_end, popped);
  a_fv_grp_set :
  assert property (grp_valid |-> (grp_set == grp_prb[0]) && set_full[grp_set] &&
                   (set_prb[grp_set] == grp_prb))
  else
    $error(
        "gsic_sched: group of PRB %0d on set %0d, which does not hold its coefficients",
        grp_prb,
        grp_set
    );
  a_fv_grp_end :
  assert property (grp_valid |-> (grp_prb_last ? ((grp_end == prb_base(
      grp_prb + 10'd1
  )) || (rd_cut_valid && (grp_end == rd_cut_re))) : ((grp_count == 5'd16) && (grp_end < prb_base(
      grp_prb + 10'd1
  )))))
  else $error("gsic_sched: group ending at RE %0d is wrongly marked for PRB %0d", grp_end, grp_prb);
  a_fv_release :
  assert property (set_release |-> set_full[set_release_set])
  else $error("gsic_sched: release of set %0d, which is not in use", set_release_set);

  // vbar sets, SOFT only: offered free for an estimate only while no PRB
  // owns them, so a set is never refilled before its release; a SOFT Gram
  // starts only on the full set of its own PRB (design review DR-25); the
  // inverse of each PRB releases exactly the set it owns
  a_fv_vbar_soft_only :
  assert property (job_on && !op_soft |-> (vbar_free == 2'b00) && !vbar_release)
  else $error("gsic_sched: vbar set handoff outside SOFT");
  a_fv_vbar_free :
  assert property (job_on |-> (vbar_free & vset_owned) == 2'b00)
  else $error("gsic_sched: vbar sets %b free while sets %b are owned", vbar_free, vset_owned);
  a_fv_vbar_gram :
  assert property (gram_first && op_soft |-> vset_owned[gram_prb[0]] && vset_full[gram_prb[0]] &&
                   (vset_prb[gram_prb[0]] == gram_prb))
  else $error("gsic_sched: SOFT Gram of PRB %0d before its vbar set was full", gram_prb);
  a_fv_vbar_release :
  assert property (vbar_release |-> op_soft && inv_done && (vbar_release_set == inv_pend_set) &&
                   vset_owned[vbar_release_set] && vset_full[vbar_release_set] &&
                   (vset_prb[vbar_release_set] == filled))
  else $error("gsic_sched: vbar set %0d released by the inverse of another PRB", vbar_release_set);
  a_fv_vbar_release_all :
  assert property (op_soft && inv_done |-> vbar_release)
  else $error("gsic_sched: SOFT inverse done without releasing its vbar set");

  // Job end: every RE before the cut went through the LLR path, and
  // nothing is left outstanding
  a_fv_llr_end :
  assert property (llr_end |-> job_on && rd_done && !wr_pend && !wr_seen &&
                   (popped == expect_res) &&
                   (taken == expect_res) && (llr_cnt == expect_res))
  else
    $error(
        "gsic_sched: llr_end with %0d REs popped, %0d taken, %0d LLRs, %0d expected",
        popped,
        taken,
        llr_cnt,
        expect_res
    );
  a_fv_done_counts :
  assert property (job_done |-> job_on && wr_seen && (popped == expect_res) &&
                   (grp_base == expect_res) &&
                   (llr_cnt == expect_res))
  else
    $error(
        "gsic_sched: job_done with %0d REs popped, %0d grouped, %0d LLRs, %0d expected",
        popped,
        grp_base,
        llr_cnt,
        expect_res
    );
  a_fv_done_drained :
  assert property (job_done |-> (arr_out == 16'd0) && !inv_pend && (taken == grp_base) &&
                   (rel_pend == 10'd0) && (soft_pend == 10'd0))
  else $error("gsic_sched: job_done with work outstanding");
  a_fv_done_status :
  assert property (job_done |-> (job_re_count == expect_res) &&
                   (job_status == (rd_cut_valid ? ST_ERR_RD : (wr_err_seen ? ST_ERR_WR : ST_OK))) &&
                   (!rd_cut_valid || (job_fail_prb == rd_cut_prb)))
  else
    $error(
        "gsic_sched: completion status %0d, %0d REs, PRB %0d",
        job_status,
        job_re_count,
        job_fail_prb
    );

  // Induction invariants of the proof that rest only on the sched's own
  // registers and on the records above
  a_fv_inv_job :
  assert property ((job_on == (run_reg || job_done)) && (!wait_wr_reg || run_reg))
  else $error("gsic_sched: run state out of step with the job");
  a_fv_inv_idle :
  assert property (!job_on |-> !wait_wr_reg && (rec_cnt_reg == 3'd0) && !open_valid_reg &&
                   (slot_full_reg == 16'd0) && !gram_run_reg && !gram_wait_reg && !gram_busy_reg &&
                   !inv_busy_reg)
  else $error("gsic_sched: pipeline state left over between jobs");
  a_fv_inv_counts :
  assert property (job_on |-> (landed_cnt_reg == land_cnt) && (re_acc_cnt_reg == popped) &&
                   (s_cnt_reg == filled) && (rel_cnt_reg == released) && (llr_cnt_reg == llr_cnt) &&
                   (soft_rel_cnt_reg == soft_released) && (z_done_hist_reg == z_done_prev) &&
                   (slot_full_reg == slot_full))
  else $error("gsic_sched: internal counts differ from the handshakes seen at the ports");
  a_fv_inv_banks :
  assert property (job_on |-> bank_free_reg == ~bank_live)
  else $error("gsic_sched: bank free flags %b, banks in use %b", bank_free_reg, bank_live);
  a_fv_inv_vbar :
  assert property (job_on |-> (vbar_free_reg == (op_soft ? ~vset_owned : 2'b00)) &&
                   (vbar_full_reg == vset_full))
  else
    $error(
        "gsic_sched: vbar flags free %b full %b, sets owned %b full %b",
        vbar_free_reg,
        vbar_full_reg,
        vset_owned,
        vset_full
    );
  a_fv_inv_z_pos :
  assert property (job_on |-> (z_re_reg == prb_base(
      z_prb_reg
  ) + z_re_in_prb_reg) && (z_slot_reg == z_re_in_prb_reg[3:0]) && (z_re_in_prb_reg < re_per_prb) &&
      (z_prb_reg <= 10'(cfg_prb_count)) &&
      ((z_prb_reg != 10'(cfg_prb_count)) || (z_re_in_prb_reg == 16'd0)))
  else
    $error(
        "gsic_sched: z position PRB %0d RE %0d in PRB %0d is inconsistent",
        z_prb_reg,
        z_re_reg,
        z_re_in_prb_reg
    );
  a_fv_inv_gram :
  assert property (job_on |-> !(gram_run_reg && gram_wait_reg) &&
                   (gram_prb_reg <= 10'(cfg_prb_count)) &&
                   (gram_re_base_reg == prb_base(
      gram_prb_reg
  )) && (inv_busy_reg == (inv_pend || inv_start)) &&
      (gram_busy_reg == ((arr_op_valid && !is_z) || gram_out || gram_ready || inv_pend)))
  else $error("gsic_sched: Gram and inverse state inconsistent");
  a_fv_inv_records :
  assert property (job_on |-> (rec_cnt_reg <= 3'd4) &&
                   (rec_tail_reg == rec_head_reg + rec_cnt_reg[1:0]))
  else $error("gsic_sched: group record queue count %0d inconsistent", rec_cnt_reg);

endmodule

bind gsic_sched gsic_sched_formal_checker #(
    .MAX_LAYERS(MAX_LAYERS)
) u_sched_formal_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .job_start       (job_start),
    .cfg_op          (cfg_op),
    .cfg_layers      (cfg_layers),
    .cfg_prb_count   (cfg_prb_count),
    .cfg_nsym        (cfg_nsym),
    .job_done        (job_done),
    .job_status      (job_status),
    .job_re_count    (job_re_count),
    .job_fail_prb    (job_fail_prb),
    .h_bank_free     (h_bank_free),
    .h_fill_start    (h_fill_start),
    .h_fill_bank     (h_fill_bank),
    .h_land_valid    (h_land_valid),
    .h_land_err      (h_land_err),
    .vbar_free       (vbar_free),
    .est_fill_start  (est_fill_start),
    .est_fill_set    (est_fill_set),
    .vbar_full       (vbar_full),
    .vbar_full_set   (vbar_full_set),
    .vbar_release    (vbar_release),
    .vbar_release_set(vbar_release_set),
    .rd_cut_valid    (rd_cut_valid),
    .rd_cut_re       (rd_cut_re),
    .rd_cut_prb      (rd_cut_prb),
    .rd_done         (rd_done),
    .arr_op_valid    (arr_op_valid),
    .arr_op_ready    (arr_op_ready),
    .arr_op_kind     (arr_op_kind),
    .arr_op_bank     (arr_op_bank),
    .arr_op_col      (arr_op_col),
    .arr_op_i        (arr_op_i),
    .arr_op_j        (arr_op_j),
    .arr_op_pop      (arr_op_pop),
    .arr_op_par      (arr_op_par),
    .arr_op_last     (arr_op_last),
    .arr_gram_done   (arr_gram_done),
    .arr_z_re_done   (arr_z_re_done),
    .arr_z_re_slot   (arr_z_re_slot),
    .perm_rd_set     (perm_rd_set),
    .perm_rd_layer   (perm_rd_layer),
    .inv_start       (inv_start),
    .inv_set         (inv_set),
    .inv_done        (inv_done),
    .zf_take_valid   (zf_take_valid),
    .zf_take_slot    (zf_take_slot),
    .grp_valid       (grp_valid),
    .grp_ready       (grp_ready),
    .grp_count       (grp_count),
    .grp_set         (grp_set),
    .grp_prb_last    (grp_prb_last),
    .set_release     (set_release),
    .set_release_set (set_release_set),
    .soft_set_release(soft_set_release),
    .soft_idle       (soft_idle),
    .llr_re_done     (llr_re_done),
    .llr_end         (llr_end),
    .wr_done         (wr_done),
    .wr_err          (wr_err),
    .run_reg         (run_reg),
    .wait_wr_reg     (wait_wr_reg),
    .bank_free_reg   (bank_free_reg),
    .vbar_free_reg   (vbar_free_reg),
    .vbar_full_reg   (vbar_full_reg),
    .landed_cnt_reg  (landed_cnt_reg),
    .gram_prb_reg    (gram_prb_reg),
    .gram_re_base_reg(gram_re_base_reg),
    .gram_busy_reg   (gram_busy_reg),
    .gram_run_reg    (gram_run_reg),
    .gram_wait_reg   (gram_wait_reg),
    .inv_busy_reg    (inv_busy_reg),
    .s_cnt_reg       (s_cnt_reg),
    .rel_cnt_reg     (rel_cnt_reg),
    .soft_rel_cnt_reg(soft_rel_cnt_reg),
    .z_done_hist_reg (z_done_hist_reg),
    .z_prb_reg       (z_prb_reg),
    .z_re_reg        (z_re_reg),
    .z_re_in_prb_reg (z_re_in_prb_reg),
    .z_slot_reg      (z_slot_reg),
    .rec_head_reg    (rec_head_reg),
    .rec_tail_reg    (rec_tail_reg),
    .rec_cnt_reg     (rec_cnt_reg),
    .open_valid_reg  (open_valid_reg),
    .slot_full_reg   (slot_full_reg),
    .re_acc_cnt_reg  (re_acc_cnt_reg),
    .llr_cnt_reg     (llr_cnt_reg)
);
