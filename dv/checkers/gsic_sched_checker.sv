// Assertions on gsic_sched: handshakes, pulses, and every handoff rule of the
// PRB pipeline, tracked here from the unit's ports alone.
module gsic_sched_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic job_start,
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
    input logic llr_end,
    input logic [15:0] op_re_reg
);

  localparam logic [1:0] OPK_GRAM_DIAG = 2'd2;
  localparam logic [1:0] OPK_Z = 2'd3;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_ERR_RD = 4'd3;
  localparam logic [3:0] ST_ERR_WR = 4'd4;

  wire active = rst_n && !flush;
  wire op_accept = arr_op_valid && arr_op_ready;
  wire is_pop = (arr_op_kind == OPK_Z) && arr_op_pop;
  wire cut_overtakes = rd_cut_valid && (rd_cut_re <= op_re_reg);
  wire grp_accept = grp_valid && grp_ready;
  wire [15:0] re_per_prb = 16'(cfg_nsym) * 16'd12;

  // Handshakes. The one exception: a pending z pop may be withdrawn when
  // the read cut moves at or below its RE, because that RE never arrives.
  assert property (@(posedge clk) disable iff (!active)
                   arr_op_valid && !arr_op_ready && !(is_pop && cut_overtakes) |=>
                     arr_op_valid && $stable(
      {arr_op_kind, arr_op_bank, arr_op_col, arr_op_i, arr_op_j,
                                              arr_op_pop, arr_op_par, arr_op_last}
  ))
  else $error("gsic_sched: array op dropped or changed before it was accepted");
  assert property (@(posedge clk) disable iff (!active) op_accept && is_pop |-> !cut_overtakes)
  else $error("gsic_sched: z pop accepted at or past the read cut");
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
                   !arr_op_valid && !grp_valid && !inv_start && !llr_end && !job_done && (h_bank_free == 2'b00))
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
  // and groups use only full sets, and an inverse fills only a released set
  logic [1:0] set_full;
  logic inv_out;
  logic gram_out;
  logic gram_complete;
  always_ff @(posedge clk) begin
    if (!active || job_start) begin
      set_full <= 2'b00;
      inv_out <= 1'b0;
      gram_out <= 1'b0;
      gram_complete <= 1'b0;
    end else begin
      if (inv_done) set_full[inv_set] <= 1'b1;
      if (set_release) set_full[set_release_set] <= 1'b0;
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
  assert property (@(posedge clk) disable iff (!active) set_release |-> set_full[set_release_set])
  else $error("gsic_sched: release of a set that was not in use");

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
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .job_start      (job_start),
    .cfg_prb_count  (cfg_prb_count),
    .cfg_nsym       (cfg_nsym),
    .job_done       (job_done),
    .job_status     (job_status),
    .job_re_count   (job_re_count),
    .job_fail_prb   (job_fail_prb),
    .h_bank_free    (h_bank_free),
    .h_fill_start   (h_fill_start),
    .h_fill_bank    (h_fill_bank),
    .h_land_valid   (h_land_valid),
    .h_land_bank    (h_land_bank),
    .h_land_err     (h_land_err),
    .rd_cut_valid   (rd_cut_valid),
    .rd_cut_re      (rd_cut_re),
    .rd_cut_prb     (rd_cut_prb),
    .rd_done        (rd_done),
    .arr_op_valid   (arr_op_valid),
    .arr_op_ready   (arr_op_ready),
    .arr_op_kind    (arr_op_kind),
    .arr_op_bank    (arr_op_bank),
    .arr_op_col     (arr_op_col),
    .arr_op_i       (arr_op_i),
    .arr_op_j       (arr_op_j),
    .arr_op_pop     (arr_op_pop),
    .arr_op_par     (arr_op_par),
    .arr_op_last    (arr_op_last),
    .arr_gram_done  (arr_gram_done),
    .arr_z_re_done  (arr_z_re_done),
    .arr_z_re_slot  (arr_z_re_slot),
    .inv_start      (inv_start),
    .inv_set        (inv_set),
    .inv_done       (inv_done),
    .zf_take_valid  (zf_take_valid),
    .zf_take_slot   (zf_take_slot),
    .grp_valid      (grp_valid),
    .grp_ready      (grp_ready),
    .grp_count      (grp_count),
    .grp_set        (grp_set),
    .grp_prb_last   (grp_prb_last),
    .set_release    (set_release),
    .set_release_set(set_release_set),
    .llr_end        (llr_end),
    .op_re_reg      (op_re_reg)
);
