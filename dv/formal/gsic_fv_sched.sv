// Formal harness for the PRB handoff of gsic_sched at four layers, jobs of
// one to three PRBs and one or two data symbols.
//
// The neighbours are small models driven by free inputs. gsic_rd fills and
// lands H banks in PRB order, delivers y REs in order and may cut the job at
// or past the first RE it has not delivered. The array takes ops in order,
// pops the next delivered y RE for each pop, takes and drops a pop that meets
// the end of the y stream at the cut, and reports each Gram and each RE's z
// later, writing a z slot only after the sic has taken it. The inverse
// engine answers each inv_start once. The sic takes the slots of each group
// in order, releases a PRB's set after its last group and finishes REs in
// order. gsic_soft releases each set too, in order and on its own time after
// the PRB's last group, and says when it is idle. In SOFT gsic_rd reads the
// estimate of each PRB before the cut, in order, into its vbar set while
// gsic_sched offers it free, and gsic_soft reports the sets full in the same
// order, at any time after (or never, for a PRB the cut has reached); it is
// not idle while a set below the cut waits for its loads. The harness keeps
// its own record of what every H bank, vbar set, coefficient set and z slot
// holds, and checks every op and group against it. The op is free among
// SIC, MMSE and SOFT and fixed during a job.
module gsic_fv_sched #(
    parameter MAX_LAYERS  = 4,
    parameter STALL_LIMIT = 4'd1
) (
    input logic                    clk,
    input logic                    flush,
    input logic                    start_in,
    input logic [             3:0] cfg_op,
    input logic [             4:0] cfg_layers,
    input logic [             8:0] cfg_prb_count,
    input logic [             3:0] cfg_nsym,
    input logic                    fill_in,
    input logic                    land_in,
    input logic                    land_err_in,
    input logic                    est_fill_in,
    input logic                    vbar_full_in,
    input logic                    deliver_in,
    input logic                    cut_in,
    input logic [             6:0] cut_re_in,
    input logic [             8:0] cut_prb_in,
    input logic                    rd_done_in,
    input logic                    op_ready_in,
    input logic                    arr_done_in,
    input logic                    inv_done_in,
    input logic [MAX_LAYERS*4-1:0] perm_in,
    input logic                    grp_ready_in,
    input logic                    take_in,
    input logic                    release_in,
    input logic                    soft_release_in,
    input logic                    soft_idle_in,
    input logic                    llr_in,
    input logic                    wr_done_in,
    input logic                    wr_err
);

  localparam [1:0] OPK_GRAM_DIAG = 2'd2;
  localparam [1:0] OPK_Z = 2'd3;
  localparam [3:0] OP_SOFT = 4'd2;
  localparam [3:0] ST_OK = 4'd0;
  localparam [3:0] ST_ERR_RD = 4'd3;
  localparam [3:0] ST_ERR_WR = 4'd4;
  localparam SEL_W = $clog2(MAX_LAYERS);

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;
  wire active = rst_n && !flush;

  // Design under test
  logic job_on;
  wire job_start = active && start_in && !job_on;
  wire job_done;
  wire [3:0] job_status;
  wire [15:0] job_re_count;
  wire [8:0] job_fail_prb;
  wire [1:0] h_bank_free;
  logic h_fill_start;
  logic h_fill_bank;
  logic h_land_valid;
  logic h_land_bank;
  logic h_land_err;
  wire [1:0] vbar_free;
  logic est_fill_start;
  logic est_fill_set;
  logic vbar_full;
  logic vbar_full_set;
  wire vbar_release;
  wire vbar_release_set;
  logic rd_cut_valid;
  logic [6:0] cut_re;
  logic [8:0] rd_cut_prb;
  logic rd_done;
  wire arr_op_valid;
  logic arr_op_ready;
  wire [1:0] arr_op_kind;
  wire arr_op_bank;
  wire [3:0] arr_op_col;
  wire [3:0] arr_op_i;
  wire [3:0] arr_op_j;
  wire arr_op_pop;
  wire arr_op_par;
  wire arr_op_last;
  logic arr_gram_done;
  logic arr_z_re_done;
  logic [3:0] arr_z_re_slot;
  wire perm_rd_set;
  logic [MAX_LAYERS*4-1:0] perm_tab[0:1];
  wire inv_start;
  wire inv_set;
  logic inv_done;
  logic zf_take_valid;
  logic [3:0] zf_take_slot;
  wire grp_valid;
  logic grp_ready;
  wire [4:0] grp_count;
  wire grp_set;
  wire grp_prb_last;
  logic set_release;
  logic set_release_set;
  logic soft_set_release;
  logic soft_idle;
  logic llr_re_done;
  wire llr_end;
  logic wr_done;

  gsic_sched #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .job_start      (job_start),
      .cfg_op         (cfg_op),
      .cfg_layers     (cfg_layers),
      .cfg_prb_first  (9'd0),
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
      .vbar_free      (vbar_free),
      .est_fill_start (est_fill_start),
      .est_fill_set   (est_fill_set),
      .vbar_full      (vbar_full),
      .vbar_full_set  (vbar_full_set),
      .vbar_release   (vbar_release),
      .vbar_release_set(vbar_release_set),
      .rd_cut_valid   (rd_cut_valid),
      .rd_cut_re      ({9'd0, cut_re}),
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
      .perm_rd_set    (perm_rd_set),
      .perm_rd_layer  (perm_tab[perm_rd_set]),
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
      .soft_set_release(soft_set_release),
      .soft_idle      (soft_idle),
      .llr_re_done    (llr_re_done),
      .llr_end        (llr_end),
      .wr_done        (wr_done),
      .wr_err         (wr_err)
  );

  // Job
  wire clear = !active || job_start;
  wire op_soft = (cfg_op == OP_SOFT);
  wire [6:0] re_per_prb = 7'(cfg_nsym) * 7'd12;
  wire [6:0] total = 7'(cfg_prb_count) * re_per_prb;
  wire [6:0] expect_res = rd_cut_valid ? cut_re : total;

  always_ff @(posedge clk) begin
    if (!active) job_on <= 1'b0;
    else if (job_start) job_on <= 1'b1;
    else if (job_done) job_on <= 1'b0;
  end

  function automatic logic [6:0] prb_base(input logic [2:0] prb);
    prb_base = 7'(prb) * re_per_prb;
  endfunction

  function automatic logic is_perm(input logic [MAX_LAYERS*4-1:0] layers, input logic [4:0] count);
    logic [MAX_LAYERS-1:0] seen;
    seen    = '0;
    is_perm = 1'b1;
    for (int s = 0; s < MAX_LAYERS; s++) begin
      if (s < count) begin
        if ({1'b0, layers[s*4+:4]} >= count) is_perm = 1'b0;
        else if (seen[layers[s*4+:SEL_W]]) is_perm = 1'b0;
        else seen[layers[s*4+:SEL_W]] = 1'b1;
      end
    end
  endfunction

  function automatic logic [3:0] layer_at(input logic [MAX_LAYERS*4-1:0] layers, input logic [3:0] pos);
    layer_at = 4'd0;
    for (int s = 0; s < MAX_LAYERS; s++) begin
      if (pos == 4'(s)) layer_at = layers[s*4+:4];
    end
  endfunction

  // Ops and the RE each one belongs to. The array pops y REs in stream
  // order, so the k-th pop takes RE k, and a pop that meets the cut is taken
  // and dropped.
  wire op_accept = arr_op_valid && arr_op_ready;
  wire is_z = (arr_op_kind == OPK_Z);
  wire is_pop = is_z && arr_op_pop;
  wire gram_head = arr_op_valid && (arr_op_kind == OPK_GRAM_DIAG) && (arr_op_i == 4'd0);
  wire gram_first = op_accept && gram_head;

  logic [6:0] popped;
  logic [3:0] z_pos;
  logic [2:0] z_prb;
  logic [6:0] z_in_prb;
  wire y_cut = rd_cut_valid && (popped >= cut_re);
  wire op_drop = op_accept && is_pop && y_cut;
  wire op_take = op_accept && !op_drop;
  wire new_prb = (z_in_prb == re_per_prb);
  wire [2:0] pop_prb = new_prb ? z_prb + 3'd1 : z_prb;
  wire [6:0] pop_in_prb = new_prb ? 7'd0 : z_in_prb;
  wire [2:0] op_prb = is_pop ? pop_prb : z_prb;
  wire [6:0] op_re = is_pop ? popped : popped - 7'd1;
  wire [3:0] op_slot = is_pop ? pop_in_prb[3:0] : z_in_prb[3:0] - 4'd1;
  wire op_prb_end = is_z && arr_op_last && ((is_pop ? pop_in_prb + 7'd1 : z_in_prb) == re_per_prb);

  logic [2:0] gram_cnt;
  wire [2:0] gram_prb = gram_head ? gram_cnt : gram_cnt - 3'd1;

  // ---------------------------------------------------------------------
  // gsic_rd: H fills and landings in PRB order, estimates into vbar sets,
  // y delivery, the cut
  logic [2:0] fill_cnt;
  logic [2:0] land_cnt;
  logic [2:0] est_cnt;
  logic [6:0] delivered;
  wire fill_cut = rd_cut_valid && (prb_base(fill_cnt) >= cut_re);
  wire fill_more = (fill_cnt < 3'(cfg_prb_count)) && !fill_cut;
  wire est_more = op_soft && (est_cnt < 3'(cfg_prb_count)) && !(rd_cut_valid && (prb_base(est_cnt) >= cut_re));

  always_comb begin
    h_fill_start = job_on && fill_in && fill_more && h_bank_free[fill_cnt[0]] && !rd_done;
    h_fill_bank  = fill_cnt[0];
    h_land_valid = job_on && land_in && (land_cnt < fill_cnt) && !rd_done;
    h_land_bank  = land_cnt[0];
    h_land_err   = land_err_in;
    est_fill_start = job_on && est_fill_in && est_more && vbar_free[est_cnt[0]] && !rd_done;
    est_fill_set   = est_cnt[0];
  end

  wire deliver = job_on && deliver_in && (delivered < total) &&
                 !(rd_cut_valid && (delivered >= cut_re)) && !rd_done;
  wire [6:0] delivered_next = delivered + 7'(deliver);
  wire cut_now = job_on && cut_in && !rd_done && (cut_re_in >= delivered_next) && (cut_re_in < total) &&
                 (!rd_cut_valid || (cut_re_in < cut_re));
  wire done_ok = (land_cnt == fill_cnt) && !fill_more && !est_more && (delivered == expect_res);

  always_ff @(posedge clk) begin
    if (clear) begin
      fill_cnt     <= '0;
      land_cnt     <= '0;
      est_cnt      <= '0;
      delivered    <= '0;
      rd_cut_valid <= 1'b0;
      cut_re       <= '0;
      rd_done      <= 1'b0;
    end else begin
      fill_cnt  <= fill_cnt + 3'(h_fill_start);
      land_cnt  <= land_cnt + 3'(h_land_valid);
      est_cnt   <= est_cnt + 3'(est_fill_start);
      delivered <= delivered_next;
      if (cut_now) begin
        rd_cut_valid <= 1'b1;
        cut_re       <= cut_re_in;
        rd_cut_prb   <= cut_prb_in;
      end
      if (job_on && rd_done_in && done_ok) rd_done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Array: ops in order, a pop only of a delivered RE, a Gram's done and
  // each RE's z done later, and an RE's z written only into a taken slot
  logic [1:0] aq_cnt;
  logic aq_z[0:1];
  logic [3:0] aq_slot[0:1];
  logic [6:0] aq_re[0:1];
  logic [15:0] slot_full;
  logic [6:0] slot_re[0:15];
  wire aq_push = op_take && arr_op_last;
  wire aq_pop = arr_done_in && (aq_cnt != 2'd0) && !(aq_z[0] && slot_full[aq_slot[0]]);
  wire [1:0] aq_at = aq_cnt - 2'(aq_pop);

  always_comb begin
    arr_op_ready  = job_on && op_ready_in && !(is_pop && (popped >= delivered) && !y_cut) &&
                    !(arr_op_last && (aq_cnt == 2'd2));
    arr_gram_done = aq_pop && !aq_z[0];
    arr_z_re_done = aq_pop && aq_z[0];
    arr_z_re_slot = aq_slot[0];
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      aq_cnt <= '0;
    end else begin
      aq_cnt <= aq_at + 2'(aq_push);
      if (aq_pop) begin
        aq_z[0]    <= aq_z[1];
        aq_slot[0] <= aq_slot[1];
        aq_re[0]   <= aq_re[1];
      end
      if (aq_push) begin
        aq_z[aq_at]    <= is_z;
        aq_slot[aq_at] <= arr_op_i;
        aq_re[aq_at]   <= op_re;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Inverse engine: one inverse at a time, and the set gets a new order
  logic inv_pend;
  logic inv_pend_set;
  always_comb inv_done = inv_pend && inv_done_in;

  always_ff @(posedge clk) begin
    if (clear) begin
      inv_pend <= 1'b0;
    end else if (inv_start) begin
      inv_pend     <= 1'b1;
      inv_pend_set <= inv_set;
    end else if (inv_done) begin
      inv_pend <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inv_done) perm_tab[inv_pend_set] <= perm_in;
  end

  // ---------------------------------------------------------------------
  // sic: up to two groups queued, slots taken in order, sets released in
  // PRB order after a PRB's last group, REs finished in order
  logic [1:0] sq_cnt;
  logic [4:0] sq_count[0:1];
  logic [6:0] sq_base[0:1];
  logic [3:0] take_idx;
  logic [6:0] taken;
  logic [1:0] rel_pend;
  logic [2:0] rel_cnt;
  logic [1:0] soft_pend;
  logic [2:0] soft_rel_cnt;
  logic [6:0] llr_cnt;
  logic wr_pend;
  logic wr_seen;
  logic wr_err_seen;
  logic [6:0] grp_base;
  wire grp_accept = grp_valid && grp_ready;

  // gsic_soft forms the loads of the estimated PRBs in order. A PRB below
  // the cut keeps it busy until its set is full.
  logic [2:0] vfull_cnt;
  wire est_busy = (vfull_cnt < est_cnt) && !(rd_cut_valid && (prb_base(vfull_cnt) >= cut_re));

  always_comb begin
    vbar_full     = job_on && vbar_full_in && (vfull_cnt < est_cnt);
    vbar_full_set = vfull_cnt[0];
  end

  always_ff @(posedge clk) begin
    if (clear) vfull_cnt <= '0;
    else vfull_cnt <= vfull_cnt + 3'(vbar_full);
  end

  always_comb begin
    grp_ready       = job_on && grp_ready_in && (sq_cnt != 2'd2);
    zf_take_valid   = job_on && take_in && (sq_cnt != 2'd0);
    zf_take_slot    = take_idx;
    set_release     = job_on && release_in && (rel_pend != 2'd0);
    set_release_set = rel_cnt[0];
    soft_set_release = job_on && soft_release_in && (soft_pend != 2'd0);
    // gsic_soft has nothing left once the job has drained
    soft_idle       = (soft_idle_in && !est_busy) || wr_pend || llr_end;
    llr_re_done     = job_on && llr_in && (llr_cnt < taken);
    wr_done         = wr_pend && wr_done_in;
  end

  wire take_end = zf_take_valid && ({1'b0, take_idx} == sq_count[0] - 5'd1);
  wire [1:0] sq_at = sq_cnt - 2'(take_end);

  always_ff @(posedge clk) begin
    if (clear) begin
      sq_cnt   <= '0;
      take_idx <= '0;
      taken    <= '0;
      rel_pend <= '0;
      rel_cnt  <= '0;
      soft_pend <= '0;
      soft_rel_cnt <= '0;
      llr_cnt  <= '0;
      wr_pend  <= 1'b0;
      wr_seen  <= 1'b0;
    end else begin
      sq_cnt <= sq_at + 2'(grp_accept);
      if (take_end) begin
        sq_count[0] <= sq_count[1];
        sq_base[0]  <= sq_base[1];
        take_idx    <= '0;
      end else if (zf_take_valid) begin
        take_idx <= take_idx + 4'd1;
      end
      if (grp_accept) begin
        sq_count[sq_at] <= grp_count;
        sq_base[sq_at]  <= grp_base;
      end
      taken    <= taken + 7'(zf_take_valid);
      rel_pend <= rel_pend + 2'(grp_accept && grp_prb_last) - 2'(set_release);
      rel_cnt  <= rel_cnt + 3'(set_release);
      soft_pend <= soft_pend + 2'(grp_accept && grp_prb_last) - 2'(soft_set_release);
      soft_rel_cnt <= soft_rel_cnt + 3'(soft_set_release);
      llr_cnt  <= llr_cnt + 7'(llr_re_done);
      if (llr_end) wr_pend <= 1'b1;
      else if (wr_done) wr_pend <= 1'b0;
      if (wr_done) begin
        wr_seen     <= 1'b1;
        wr_err_seen <= wr_err;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Ownership records

  // H banks: the PRB a bank holds, whether it landed complete and clean,
  // and whether an op that reads it is still to come
  logic [1:0] bank_live;
  logic [1:0] bank_landed;
  logic [1:0] bank_err;
  logic [2:0] bank_prb[0:1];

  // z results written, sets filled, and a pop that the array dropped at the
  // cut
  logic [6:0] z_done_cnt;
  logic [2:0] filled;
  logic dropped;
  logic [2:0] z_fin;

  // vbar sets: the PRB whose estimate each holds and whether its loads are
  // complete
  logic [1:0] vset_owned;
  logic [1:0] vset_full;
  logic [2:0] vset_prb[0:1];

  // Gram store and coefficient sets
  logic gram_out;
  logic gram_ready;
  logic [1:0] set_full;
  logic [1:0] soft_held;
  logic [1:0] set_filling;
  logic [2:0] set_prb[0:1];

  // Groups
  wire [6:0] grp_end = grp_base + 7'(grp_count);
  wire [2:0] grp_prb = (grp_base >= prb_base(3'd2)) ? 3'd2 : ((grp_base >= re_per_prb) ? 3'd1 : 3'd0);

  always_ff @(posedge clk) begin
    if (clear) begin
      bank_live   <= '0;
      bank_landed <= '0;
      bank_err    <= '0;
      popped      <= '0;
      z_pos       <= '0;
      z_prb       <= '0;
      z_in_prb    <= '0;
      gram_cnt    <= '0;
      gram_out    <= 1'b0;
      gram_ready  <= 1'b0;
      set_full    <= '0;
      soft_held   <= '0;
      set_filling <= '0;
      slot_full   <= '0;
      grp_base    <= '0;
      z_done_cnt  <= '0;
      filled      <= '0;
      dropped     <= 1'b0;
      z_fin       <= '0;
      vset_owned  <= '0;
      vset_full   <= '0;
    end else begin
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
      if (op_take && op_prb_end) z_fin <= z_fin + 3'd1;
      z_done_cnt <= z_done_cnt + 7'(arr_z_re_done);
      filled     <= filled + 3'(inv_done);
      if (op_drop) dropped <= 1'b1;

      if (h_fill_start) begin
        bank_live[h_fill_bank]   <= 1'b1;
        bank_landed[h_fill_bank] <= 1'b0;
        bank_err[h_fill_bank]    <= 1'b0;
        bank_prb[h_fill_bank]    <= fill_cnt;
      end
      // A fill that the cut stopped lands too, with an incomplete H
      if (h_land_valid) begin
        bank_landed[h_land_bank] <= 1'b1;
        bank_err[h_land_bank]    <= h_land_err || (rd_cut_valid && (cut_re <= prb_base(land_cnt)));
      end

      if (op_take && is_z) begin
        z_pos <= arr_op_last ? 4'd0 : z_pos + 4'd1;
        if (op_prb_end) bank_live[arr_op_bank] <= 1'b0;
      end
      if (op_take && is_pop) begin
        popped   <= popped + 7'd1;
        z_prb    <= pop_prb;
        z_in_prb <= pop_in_prb + 7'd1;
      end

      if (gram_first) begin
        gram_cnt <= gram_cnt + 3'd1;
        gram_out <= 1'b1;
      end
      // A Gram whose PRB the cut has passed gets no inverse
      if (arr_gram_done) begin
        gram_out   <= 1'b0;
        gram_ready <= !(rd_cut_valid && (prb_base(gram_cnt - 3'd1) >= cut_re));
      end
      if (inv_start) begin
        gram_ready           <= 1'b0;
        set_filling[inv_set] <= 1'b1;
        set_prb[inv_set]     <= gram_cnt - 3'd1;
      end
      if (inv_done) begin
        set_filling[inv_pend_set] <= 1'b0;
        set_full[inv_pend_set]    <= 1'b1;
      end
      if (set_release) set_full[set_release_set] <= 1'b0;
      if (inv_done) soft_held[inv_pend_set] <= 1'b1;
      if (soft_set_release) soft_held[soft_rel_cnt[0]] <= 1'b0;

      for (int r = 0; r < 16; r++) begin
        if (arr_z_re_done && (arr_z_re_slot == 4'(r))) begin
          slot_full[r] <= 1'b1;
          slot_re[r]   <= aq_re[0];
        end
        if (zf_take_valid && (zf_take_slot == 4'(r))) slot_full[r] <= 1'b0;
      end

      if (grp_accept) grp_base <= grp_end;
    end
  end

  // ---------------------------------------------------------------------
  // Progress: cycles of a job in which nothing moves at the ports of
  // gsic_sched although no neighbour owes it anything. gsic_rd owes a
  // landing, a fill or an estimate read it may start, or rd_done unless it
  // waits for a bank or a vbar set. The array owes an accept or a result
  // unless its next result waits for a full slot. gsic_soft owes the loads
  // of an estimated PRB below the cut.
  logic rd_done_prev;
  logic cut_valid_prev;
  logic [6:0] cut_re_prev;
  logic [3:0] stall;
  // A group of one or two REs waits until three cycles have passed without
  // a z_re_done, so the two cycles after one count as progress
  logic [1:0] z_done_prev;
  wire fill_waits = fill_more && !h_bank_free[fill_cnt[0]];
  wire est_waits = est_more && !vbar_free[est_cnt[0]];
  wire rd_owes = (fill_cnt != land_cnt) || (fill_more && !fill_waits) || (est_more && !est_waits) ||
                 (!rd_done && !fill_waits && !est_waits);
  wire array_owes = (arr_op_valid && !arr_op_ready) || ((aq_cnt != 2'd0) && !(aq_z[0] && slot_full[aq_slot[0]]));
  wire sic_owes = (grp_valid && !grp_ready) || (taken != grp_base) || (rel_pend != 2'd0) || (llr_cnt != taken);
  wire soft_owes = (soft_pend != 2'd0) || !soft_idle || est_busy;
  wire owed = rd_owes || array_owes || inv_pend || sic_owes || soft_owes || wr_pend;
  wire cut_moved = rd_cut_valid && (!cut_valid_prev || (cut_re != cut_re_prev));
  wire moved = h_fill_start || h_land_valid || op_accept || arr_gram_done || arr_z_re_done || inv_start ||
               inv_done || zf_take_valid || grp_accept || set_release || llr_re_done || llr_end || wr_done ||
               job_done || (rd_done && !rd_done_prev) || cut_moved || soft_set_release ||
               est_fill_start || vbar_full || (z_done_prev != 2'b00);

  always_ff @(posedge clk) begin
    z_done_prev    <= clear ? 2'b00 : {z_done_prev[0], arr_z_re_done};
    rd_done_prev   <= rd_done;
    cut_valid_prev <= rd_cut_valid;
    cut_re_prev    <= cut_re;
    if (clear || !job_on || moved || owed) stall <= '0;
    else if (stall != 4'hf) stall <= stall + 4'd1;
  end

  // The op of a cycle in which the array did not take it
  logic op_waited;
  logic [17:0] op_waited_fields;
  wire [17:0] op_fields = {arr_op_kind, arr_op_bank, arr_op_col, arr_op_i, arr_op_j, arr_op_pop, arr_op_par,
                           arr_op_last};

  always_ff @(posedge clk) begin
    op_waited        <= active && arr_op_valid && !arr_op_ready;
    op_waited_fields <= op_fields;
  end

`ifdef FORMAL
  // Environment
  always_comb begin
    assume (cfg_op <= OP_SOFT);
    assume ((cfg_layers >= 5'd1) && (cfg_layers <= 5'(MAX_LAYERS)));
    assume ((cfg_prb_count >= 9'd1) && (cfg_prb_count <= 9'd3));
    assume ((cfg_nsym >= 4'd1) && (cfg_nsym <= 4'd2));
    if (inv_done) assume (is_perm(perm_in, cfg_layers));
    // gsic_rd sets the cut at or before a PRB whose H read failed
    if (h_land_valid && h_land_err) assume (rd_cut_valid && (cut_re <= prb_base(land_cnt)));
  end

  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // gsic_regs loads the configuration in the cycle job_start rises
  always_ff @(posedge clk) begin
    if (past_valid && ($past(job_on) || $past(job_start)) && job_on) begin
      assume (cfg_op == $past(cfg_op));
      assume (cfg_layers == $past(cfg_layers));
      assume (cfg_prb_count == $past(cfg_prb_count));
      assume (cfg_nsym == $past(cfg_nsym));
    end
  end

`ifndef FV_PROPERTIES_ONLY
  // ---------------------------------------------------------------------
  // Induction invariants: the harness records against the state of
  // gsic_sched

  function automatic logic [2:0] prb_of(input logic [6:0] re);
    if (re >= prb_base(3'd3)) prb_of = 3'd3;
    else if (re >= prb_base(3'd2)) prb_of = 3'd2;
    else if (re >= re_per_prb) prb_of = 3'd1;
    else prb_of = 3'd0;
  endfunction

  function automatic logic [6:0] prb_end(input logic [6:0] re);
    prb_end = prb_base(prb_of(re) + 3'd1);
  endfunction

  function automatic logic [3:0] slot_of(input logic [6:0] re);
    slot_of = 4'(re - prb_base(prb_of(re)));
  endfunction

  // The next z op the array is to accept, and the one after it
  wire [6:0] next_re = (z_pos == 4'd0) ? popped : popped - 7'd1;
  wire next_last = ({1'b0, z_pos} == cfg_layers - 5'd1);
  wire [6:0] succ_re = next_last ? next_re + 7'd1 : next_re;
  wire [3:0] succ_pos = next_last ? 4'd0 : z_pos + 4'd1;
  wire op_is_z = arr_op_valid && is_z;
  wire ahead = op_is_z || dropped;
  wire [6:0] issue_re = ahead ? succ_re : next_re;
  wire [3:0] issue_pos = ahead ? succ_pos : z_pos;
  wire [6:0] next_in_prb = next_re - prb_base(prb_of(next_re));
  wire [6:0] handed = grp_base + (grp_valid ? 7'(grp_count) : 7'd0);
  wire [2:0] gram_taken = u_sched.gram_prb_reg[2:0];
  wire gram_seq = u_sched.gram_run_reg || u_sched.gram_wait_reg;

  logic [1:0] aq_grams;
  logic [1:0] aq_zs;
  always_comb begin
    aq_grams = '0;
    aq_zs    = '0;
    for (int e = 0; e < 2; e++) begin
      if (e < aq_cnt) begin
        if (aq_z[e]) aq_zs = aq_zs + 2'd1;
        else aq_grams = aq_grams + 2'd1;
      end
    end
  end

  // Group records of gsic_sched, oldest first
  logic rec_ok;
  logic [6:0] rec_sum;
  always_comb begin
    logic [6:0] start;
    logic [6:0] stop;
    logic [1:0] idx;
    rec_ok  = 1'b1;
    rec_sum = '0;
    start   = handed;
    for (int e = 0; e < 4; e++) begin
      idx = u_sched.rec_head_reg + 2'(e);
      if (e < u_sched.rec_cnt_reg) begin
        stop = start + 7'(u_sched.rec_count_reg[idx]);
        if ((u_sched.rec_count_reg[idx] == 5'd0) || (u_sched.rec_count_reg[idx] > 5'd16)) rec_ok = 1'b0;
        if ((stop > popped) || (stop > prb_end(start)) || (slot_of(start) != 4'd0)) rec_ok = 1'b0;
        if (u_sched.rec_set_reg[idx] != prb_of(start)[0]) rec_ok = 1'b0;
        if (e == u_sched.rec_cnt_reg - 3'd1) begin
          if (u_sched.open_valid_reg == u_sched.rec_closed_reg[idx]) rec_ok = 1'b0;
          if (u_sched.open_valid_reg && ((stop != popped) || u_sched.rec_last_reg[idx])) rec_ok = 1'b0;
        end else begin
          if (!u_sched.rec_closed_reg[idx]) rec_ok = 1'b0;
        end
        if (u_sched.rec_closed_reg[idx]) begin
          if (u_sched.rec_last_reg[idx]) begin
            if ((stop != prb_end(start)) && !(rd_cut_valid && (stop == cut_re))) rec_ok = 1'b0;
          end else begin
            if ((u_sched.rec_count_reg[idx] != 5'd16) || (stop == prb_end(start))) rec_ok = 1'b0;
          end
        end
        rec_sum = rec_sum + 7'(u_sched.rec_count_reg[idx]);
        start   = stop;
      end
    end
  end

  // Groups queued in the sic model
  logic sq_ok;
  always_comb begin
    sq_ok = 1'b1;
    if (sq_cnt == 2'd0) begin
      if ((taken != grp_base) || (take_idx != 4'd0)) sq_ok = 1'b0;
    end else begin
      if ((taken != sq_base[0] + 7'(take_idx)) || ({1'b0, take_idx} >= sq_count[0])) sq_ok = 1'b0;
      if ((sq_count[0] == 5'd0) || (sq_count[0] > 5'd16)) sq_ok = 1'b0;
      if (sq_cnt == 2'd1) begin
        if (grp_base != sq_base[0] + 7'(sq_count[0])) sq_ok = 1'b0;
      end else begin
        if ((sq_base[1] != sq_base[0] + 7'(sq_count[0])) || (grp_base != sq_base[1] + 7'(sq_count[1]))) sq_ok = 1'b0;
        if ((sq_count[1] == 5'd0) || (sq_count[1] > 5'd16)) sq_ok = 1'b0;
      end
    end
    if (sq_cnt > 2'd2) sq_ok = 1'b0;
    for (int e = 0; e < 2; e++) begin
      if (e < sq_cnt) begin
        if ((sq_base[e] >= grp_base) || (slot_of(sq_base[e]) != 4'd0)) sq_ok = 1'b0;
        if (sq_base[e] + 7'(sq_count[e]) > prb_end(sq_base[e])) sq_ok = 1'b0;
      end
    end
  end

  // z slots hold exactly the REs between the next take and the last z done
  logic slots_ok;
  logic [4:0] slots_full;
  always_comb begin
    slots_ok   = 1'b1;
    slots_full = '0;
    for (int r = 0; r < 16; r++) begin
      if (slot_full[r]) begin
        slots_full = slots_full + 5'd1;
        if ((slot_re[r] < taken) || (slot_re[r] >= z_done_cnt) || (slot_of(slot_re[r]) != 4'(r))) slots_ok = 1'b0;
      end
    end
    if (7'(slots_full) != z_done_cnt - taken) slots_ok = 1'b0;
    for (int e = 0; e < 16; e++) begin
      if ((taken + 7'(e) < z_done_cnt) && !(slot_full[slot_of(taken + 7'(e))] &&
                                            (slot_re[slot_of(taken + 7'(e))] == taken + 7'(e)))) begin
        slots_ok = 1'b0;
      end
    end
  end

  // z results in the array model follow the last z done in RE order
  logic aq_ok;
  always_comb begin
    logic [6:0] expect_re;
    aq_ok     = 1'b1;
    expect_re = z_done_cnt;
    for (int e = 0; e < 2; e++) begin
      if ((e < aq_cnt) && aq_z[e]) begin
        if ((aq_re[e] != expect_re) || (aq_slot[e] != slot_of(expect_re))) aq_ok = 1'b0;
        expect_re = expect_re + 7'd1;
      end
    end
  end

  always_comb begin
    if (active) begin
      assert (job_on == (u_sched.run_reg || job_done));
      if (u_sched.wait_wr_reg) assert (u_sched.run_reg);
      if (!job_on) begin
        assert (!u_sched.wait_wr_reg && !job_done && !llr_end && !arr_op_valid && !grp_valid && !inv_start);
        assert ((u_sched.rec_cnt_reg == 3'd0) && !u_sched.open_valid_reg && (u_sched.slot_full_reg == 16'd0));
        assert (!u_sched.gram_run_reg && !u_sched.gram_wait_reg && !u_sched.gram_busy_reg && !u_sched.inv_busy_reg);
        assert ((aq_cnt == 2'd0) && !inv_pend && (sq_cnt == 2'd0) && (rel_pend == 2'd0) && !wr_pend && !gram_ready);
        assert (soft_pend == 2'd0);
      end
    end
    if (active && job_on) begin
      // Ranges
      assert ((filled <= gram_taken) && (gram_taken <= 3'(cfg_prb_count)) && (rel_pend <= 2'd2));
      assert ((z_fin <= 3'(cfg_prb_count)) && (rel_cnt <= filled) && (gram_cnt <= gram_taken));
      assert (4'(rel_cnt) + 4'(rel_pend) <= 4'(filled));

      // Reads and the cut
      assert ((fill_cnt <= 3'(cfg_prb_count)) && (land_cnt <= fill_cnt) && (fill_cnt <= land_cnt + 3'd2));
      assert (u_sched.landed_cnt_reg == 10'(land_cnt));
      assert ((popped <= delivered) && (delivered <= expect_res) && (expect_res <= total));
      if (u_sched.h_err_reg) begin
        assert (rd_cut_valid && (cut_re <= prb_base(u_sched.h_err_prb_reg[2:0])));
        assert (u_sched.h_err_prb_reg < 10'(land_cnt));
      end
      if (rd_done) assert (done_ok);

      // z position
      assert (u_sched.re_acc_cnt_reg == 16'(popped));
      assert ((u_sched.z_re_reg == 16'(issue_re)) && (u_sched.z_pos_reg == issue_pos));
      assert (popped == prb_base(z_prb) + z_in_prb);
      assert ((z_in_prb <= re_per_prb) && ({1'b0, z_pos} < cfg_layers));
      if (popped == 7'd0) assert ((z_pos == 4'd0) && (z_prb == 3'd0) && (z_in_prb == 7'd0));
      else assert ((z_in_prb != 7'd0) && (z_prb == prb_of(popped - 7'd1)));
      assert (u_sched.z_re_reg == 16'(prb_base(u_sched.z_prb_reg[2:0])) + u_sched.z_re_in_prb_reg);
      assert (u_sched.z_slot_reg == u_sched.z_re_in_prb_reg[3:0]);
      assert ((u_sched.z_re_in_prb_reg < 16'(re_per_prb)) && (u_sched.z_prb_reg <= 10'(cfg_prb_count)));
      if (u_sched.z_prb_reg == 10'(cfg_prb_count)) assert (u_sched.z_re_in_prb_reg == 16'd0);
      if (op_is_z) begin
        assert ((arr_op_j == z_pos) && (arr_op_pop == (z_pos == 4'd0)) && (arr_op_last == next_last));
        assert ((arr_op_i == op_slot) && (arr_op_col == layer_at(perm_tab[arr_op_par], z_pos)));
        assert (u_sched.op_re_reg == 16'(next_re));
        assert ((op_prb == z_fin) && (op_prb < filled));
        assert (u_sched.op_prb_last_re_reg == (next_in_prb == re_per_prb - 7'd1));
        assert (u_sched.op_free_bank_reg == (u_sched.op_prb_last_re_reg && arr_op_last));
      end
      if (arr_op_valid && !is_z) assert (!u_sched.op_free_bank_reg);
      if (dropped) assert (u_sched.z_stop_reg && !op_is_z && (z_pos == 4'd0));
      if (u_sched.z_stop_reg && !dropped) assert (u_sched.z_pos_reg == 4'd0);
      if (u_sched.z_stop_reg) assert (rd_cut_valid && (popped + 7'(arr_op_valid && is_pop) >= cut_re));
      assert (z_fin == prb_of(next_re));

      // H banks
      for (int b = 0; b < 2; b++) begin
        assert (u_sched.bank_free_reg[b] == !bank_live[b]);
        if (bank_live[b]) begin
          assert ((bank_prb[b][0] == 1'(b)) && (bank_prb[b] < fill_cnt) && (bank_prb[b] + 3'd2 >= fill_cnt));
          assert (bank_prb[b] >= z_fin);
          assert (bank_landed[b] == (bank_prb[b] < land_cnt));
          if (bank_landed[b] && bank_err[b]) begin
            assert ((u_sched.h_err_reg && (u_sched.h_err_prb_reg <= 10'(bank_prb[b]))) ||
                    (rd_cut_valid && (cut_re <= prb_base(bank_prb[b]))));
          end
        end
      end
      // Every PRB filled and not finished sits in its bank, clean once its
      // Gram has started
      assert ((z_fin <= fill_cnt) && (fill_cnt <= z_fin + 3'd2) && (z_fin <= gram_taken));
      for (int k = 0; k < 2; k++) begin
        if (z_fin + 3'(k) < fill_cnt) begin
          assert (bank_live[z_fin[0]^1'(k)] && (bank_prb[z_fin[0]^1'(k)] == z_fin + 3'(k)));
        end
        if (z_fin + 3'(k) < gram_taken) begin
          assert (bank_landed[z_fin[0]^1'(k)] && !bank_err[z_fin[0]^1'(k)]);
        end
      end
      assert ((rel_cnt + 3'(rel_pend) <= z_fin) ||
              (rd_cut_valid && u_sched.z_stop_reg && !(op_is_z && arr_op_pop) &&
               (rel_cnt + 3'(rel_pend) == z_fin + 3'd1)));
      assert (gram_taken <= land_cnt);
      // Fills not yet landed sit in their banks
      if (fill_cnt > land_cnt) assert (bank_live[land_cnt[0]] && (bank_prb[land_cnt[0]] == land_cnt));
      if (fill_cnt > land_cnt + 3'd1) begin
        assert (bank_live[!land_cnt[0]] && (bank_prb[!land_cnt[0]] == land_cnt + 3'd1));
      end

      // Gram and inverse
      assert (u_sched.gram_prb_reg <= 10'(cfg_prb_count));
      assert (gram_taken == gram_cnt + 3'(gram_head));
      assert (!(u_sched.gram_run_reg && u_sched.gram_wait_reg));
      if (u_sched.gram_run_reg) begin
        case (u_sched.gram_phase_reg)
          2'd0: assert ({1'b0, u_sched.gram_i_reg} < cfg_layers);
          2'd1: assert ((u_sched.gram_j_reg != 4'd0) && ({1'b0, u_sched.gram_j_reg} < cfg_layers));
          2'd2: assert ((u_sched.gram_i_reg < u_sched.gram_j_reg) && ({1'b0, u_sched.gram_j_reg} < cfg_layers));
          default: assert (1'b0);
        endcase
        if (u_sched.gram_phase_reg == 2'd0) assert (u_sched.gram_i_reg != 4'd0);
      end
      if (arr_op_valid && !is_z) begin
        assert (gram_seq && ({1'b0, arr_op_j} < cfg_layers) && (arr_op_i <= arr_op_j));
        if (arr_op_kind == OPK_GRAM_DIAG) assert (arr_op_i == arr_op_j);
        if (!gram_head) assert (gram_out);
        if (arr_op_last) assert (arr_op_kind == ((cfg_layers == 5'd1) ? OPK_GRAM_DIAG : 2'd1));
        assert (arr_op_last == (u_sched.gram_wait_reg));
      end
      assert (u_sched.gram_re_base_reg == 16'(prb_base(gram_taken)));
      assert (gram_seq == ((arr_op_valid && !is_z) || gram_out));
      if (gram_seq) begin
        assert (u_sched.gram_par_reg == gram_prb[0]);
        assert (u_sched.gram_busy_base_reg == 16'(prb_base(gram_taken - 3'd1)));
      end
      if (aq_grams != 2'd0) assert ((aq_grams == 2'd1) && gram_out && u_sched.gram_wait_reg && !(arr_op_valid && !is_z));
      if (gram_out && (aq_grams == 2'd0)) assert (u_sched.gram_run_reg || (arr_op_valid && !is_z));
      assert (u_sched.gram_busy_reg == ((arr_op_valid && !is_z) || gram_out || gram_ready || inv_pend));
      assert (inv_start == gram_ready);
      if (gram_seq || gram_out) assert (!inv_pend && !gram_ready);
      if (gram_head) assert (!gram_out);
      if (inv_pend) assert (!gram_ready);
      assert (u_sched.inv_busy_reg == (inv_pend || inv_start));
      if (inv_start || inv_pend) assert (inv_set == gram_prb[0]);
      if (inv_pend) assert ((inv_pend_set == gram_prb[0]) && (filled == gram_taken - 3'd1));
      if (inv_pend) assert ((set_prb[inv_pend_set] == filled) && (inv_pend_set == filled[0]));
      if (gram_ready) assert (filled == gram_taken - 3'd1);
      if (!u_sched.gram_busy_reg) begin
        assert ((filled == gram_taken) ||
                ((filled == gram_taken - 3'd1) && rd_cut_valid && (prb_base(gram_taken - 3'd1) >= cut_re)));
      end
      if (gram_seq || gram_ready || inv_pend) assert (filled == gram_taken - 3'd1);

      // vbar sets: each owned by the PRBs from the last released one up to
      // the last estimated, full up to the last loads formed
      assert (u_sched.vbar_free_reg == (op_soft ? ~vset_owned : 2'b00));
      assert (u_sched.vbar_full_reg == vset_full);
      if (!op_soft) begin
        assert ((est_cnt == 3'd0) && (vfull_cnt == 3'd0) && (vset_owned == 2'b00));
      end else begin
        assert ((filled <= gram_taken) && (gram_taken <= vfull_cnt) && (vfull_cnt <= est_cnt));
        assert ((4'(est_cnt) <= 4'(filled) + 4'd2) && (est_cnt <= 3'(cfg_prb_count)));
        for (int s = 0; s < 2; s++) begin
          assert (vset_owned[s] == (((filled < est_cnt) && (filled[0] == 1'(s))) ||
                                    (4'(filled) + 4'd1 < 4'(est_cnt))));
          if (vset_owned[s]) assert ((vset_prb[s][0] == 1'(s)) && (filled <= vset_prb[s]) && (vset_prb[s] < est_cnt));
          assert (vset_full[s] == (vset_owned[s] && (vset_prb[s] < vfull_cnt)));
        end
      end

      // Coefficient sets
      assert (u_sched.s_cnt_reg == 10'(filled));
      assert (u_sched.rel_cnt_reg == 10'(rel_cnt));
      assert (u_sched.soft_rel_cnt_reg == 10'(soft_rel_cnt));
      assert ((soft_rel_cnt + 3'(soft_pend) == rel_cnt + 3'(rel_pend)) && (soft_pend <= 2'd2));
      assert ((soft_rel_cnt <= filled) && (filled <= soft_rel_cnt + 3'd2) && (gram_taken <= soft_rel_cnt + 3'd2));
      assert (u_sched.z_done_hist_reg == z_done_prev);
      assert ((rel_cnt <= filled) && (filled <= rel_cnt + 3'd2) && (gram_taken <= rel_cnt + 3'd2));
      assert (rel_cnt + 3'(rel_pend) <= filled);
      for (int s = 0; s < 2; s++) begin
        assert (set_filling[s] == (inv_pend && (inv_pend_set == 1'(s))));
        assert (set_full[s] == (((filled > rel_cnt) && (rel_cnt[0] == 1'(s))) || (filled > rel_cnt + 3'd1)));
        assert (soft_held[s] == (((filled > soft_rel_cnt) && (soft_rel_cnt[0] == 1'(s))) ||
                                 (filled > soft_rel_cnt + 3'd1)));
        if (set_full[s]) assert (set_prb[s] == ((rel_cnt[0] == 1'(s)) ? rel_cnt : rel_cnt + 3'd1));
      end
      assert (u_sched.last_grp_cnt_reg == 10'(rel_cnt) + 10'(rel_pend) + 10'(grp_valid && grp_prb_last));

      // Array results
      assert (aq_cnt <= 2'd2);
      assert (popped == z_done_cnt + 7'(aq_zs) + 7'(z_pos != 4'd0));
      assert (u_sched.slot_full_reg == slot_full);
      assert (u_sched.llr_cnt_reg == 16'(llr_cnt));
      assert ((llr_cnt <= taken) && (taken <= z_done_cnt));
      assert (u_sched.done_cnt_reg == 6'(z_done_cnt - handed));
      assert (handed <= popped);

      // Groups
      assert ((llr_cnt <= taken) && (taken <= grp_base) && (grp_base <= popped) && (popped <= total));
      assert (rec_ok && sq_ok && slots_ok && aq_ok);
      assert (u_sched.rec_cnt_reg <= 3'd4);
      assert (u_sched.rec_tail_reg == u_sched.rec_head_reg + u_sched.rec_cnt_reg[1:0]);
      assert (rec_sum == popped - handed);
      if (u_sched.open_valid_reg) begin
        assert ((u_sched.rec_cnt_reg != 3'd0) && (popped > handed) && (popped != prb_end(popped - 7'd1)));
      end
      if ((popped > handed) && (popped != prb_end(popped - 7'd1)) &&
          (!u_sched.z_stop_reg || (op_is_z && arr_op_pop))) begin
        assert (u_sched.open_valid_reg);
      end
      if ((popped != 7'd0) && (slot_of(popped) != 4'd0) && !u_sched.z_stop_reg) assert (popped > handed);
      if (op_is_z && arr_op_pop && (arr_op_i != 4'd0)) assert (u_sched.open_valid_reg);
      // Inside a PRB the group of the last pop stays open until the next pop
      // is taken, or until a stop when no pop waits
      if ((popped != 7'd0) && (popped != prb_end(popped - 7'd1)) &&
          (!u_sched.z_stop_reg || (op_is_z && arr_op_pop))) begin
        assert (u_sched.open_valid_reg && (popped > handed));
      end
      assert (handed <= z_done_cnt);
      if (popped != 7'd0) assert (prb_of(popped - 7'd1) < filled);
      if (grp_valid) begin
        assert ((grp_set == prb_of(grp_base)[0]) && (prb_of(grp_base) == rel_cnt + 3'(rel_pend)));
        assert ((grp_end <= prb_end(grp_base)) && (slot_of(grp_base) == 4'd0));
        assert ((grp_count >= 5'd1) && (grp_count <= 5'd16));
        if (grp_prb_last) assert ((grp_end == prb_end(grp_base)) || (rd_cut_valid && (grp_end == cut_re)));
        else assert ((grp_count == 5'd16) && (grp_end < prb_end(grp_base)));
      end
      assert ((rel_cnt + 3'(rel_pend) == prb_of(grp_base)) ||
              ((rel_cnt + 3'(rel_pend) == prb_of(grp_base) + 3'd1) && rd_cut_valid && (grp_base == cut_re)));

      // Job end
      if (u_sched.wait_wr_reg) begin
        assert (soft_pend == 2'd0);
        assert (u_sched.drained && rd_done && (popped == expect_res) && (taken == popped) && (llr_cnt == popped));
        assert ((aq_cnt == 2'd0) && (sq_cnt == 2'd0) && (rel_pend == 2'd0) && !inv_pend && !gram_ready);
      end
      assert (wr_pend == (u_sched.wait_wr_reg && !llr_end));
      if (wr_seen) assert (!u_sched.wait_wr_reg && !u_sched.run_reg);
    end
  end
`endif

  // Properties
  always_comb begin
    if (active) begin
      // Progress: gsic_sched never idles longer than STALL_LIMIT cycles
      // while no neighbour owes it anything
      assert (stall <= STALL_LIMIT);

      // Op handshake: an op the array did not take stays, unchanged
      if (op_waited) assert (arr_op_valid && (op_fields == op_waited_fields));

      // H banks: free only when no unfinished PRB sits in them
      for (int b = 0; b < 2; b++) begin
        if (h_bank_free[b]) assert (!bank_live[b]);
      end

      // Array ops read the landed, complete H of their own PRB
      if (arr_op_valid) begin
        assert (job_on);
        if (is_z) begin
          assert ((arr_op_bank == op_prb[0]) && (arr_op_par == op_prb[0]));
          assert (bank_live[arr_op_bank] && (bank_prb[arr_op_bank] == op_prb));
          assert (bank_landed[arr_op_bank] && !bank_err[arr_op_bank]);
          assert (set_full[arr_op_par] && (set_prb[arr_op_par] == op_prb));
        end else begin
          assert ((arr_op_bank == gram_prb[0]) && (arr_op_par == gram_prb[0]));
          assert (bank_live[arr_op_bank] && (bank_prb[arr_op_bank] == gram_prb));
          assert (bank_landed[arr_op_bank] && !bank_err[arr_op_bank]);
        end
      end

      // Every RE once and in order: the L positions of each pop follow in
      // detection order into the slot of the RE's place in its PRB
      if (op_accept && is_z) begin
        assert (arr_op_j == z_pos);
        assert (arr_op_pop == (z_pos == 4'd0));
        assert (arr_op_last == ({1'b0, z_pos} == cfg_layers - 5'd1));
        assert (arr_op_col == layer_at(perm_tab[arr_op_par], z_pos));
        assert (arr_op_i == op_slot);
      end

      // z slots: the sic takes only a full slot holding the RE it expects
      if (zf_take_valid) begin
        assert (slot_full[zf_take_slot]);
        assert (slot_re[zf_take_slot] == sq_base[0] + 7'(take_idx));
      end

      // Gram store: one Gram or inverse at a time, and a coefficient set is
      // refilled only after its release
      if (gram_first) assert (!gram_out && !gram_ready && !inv_pend);
      if (inv_start) begin
        assert (gram_ready && !inv_pend);
        assert (!set_full[inv_set] && !set_filling[inv_set] && !soft_held[inv_set]);
        assert (inv_set == gram_cnt[0] ^ 1'b1);
      end

      // Groups: REs of one PRB in order, on that PRB's set
      if (grp_valid) begin
        assert ((grp_count >= 5'd1) && (grp_count <= 5'd16));
        assert (grp_end <= popped);
        assert ((grp_set == grp_prb[0]) && set_full[grp_set] && (set_prb[grp_set] == grp_prb));
        if (grp_prb_last) begin
          assert ((grp_end == prb_base(grp_prb + 3'd1)) || (rd_cut_valid && (grp_end == cut_re)));
        end else begin
          assert ((grp_count == 5'd16) && (grp_end < prb_base(grp_prb + 3'd1)));
        end
      end
      if (set_release) assert (set_full[set_release_set]);
      if (soft_set_release) assert (soft_held[soft_rel_cnt[0]]);

      // vbar sets, SOFT only: offered free for an estimate only while no PRB
      // owns them, so a set is never refilled before its release; a SOFT
      // Gram starts only on the full set of its own PRB (design review
      // DR-25); the inverse of each PRB releases exactly the set it owns
      if (job_on && !op_soft) assert ((vbar_free == 2'b00) && !vbar_release);
      for (int s = 0; s < 2; s++) begin
        if (job_on && vbar_free[s]) assert (!vset_owned[s]);
      end
      if (gram_first && op_soft) begin
        assert (vset_owned[gram_prb[0]] && vset_full[gram_prb[0]] && (vset_prb[gram_prb[0]] == gram_prb));
      end
      if (vbar_release) begin
        assert (op_soft && inv_done && (vbar_release_set == inv_pend_set));
        assert (vset_owned[vbar_release_set] && vset_full[vbar_release_set]);
        assert (vset_prb[vbar_release_set] == filled);
      end
      if (op_soft && inv_done) assert (vbar_release);

      // Job end: every RE before the cut went through the LLR path, and
      // nothing is left outstanding
      if (llr_end) begin
        assert (job_on && rd_done && !wr_pend && !wr_seen);
        assert ((popped == expect_res) && (taken == expect_res) && (llr_cnt == expect_res));
      end
      if (job_done) begin
        assert (job_on && wr_seen);
        assert ((popped == expect_res) && (grp_base == expect_res) && (llr_cnt == expect_res));
        assert ((aq_cnt == 2'd0) && !inv_pend && (sq_cnt == 2'd0) && (rel_pend == 2'd0));
        assert (job_re_count == {9'd0, expect_res});
        assert (job_status == (rd_cut_valid ? ST_ERR_RD : (wr_err_seen ? ST_ERR_WR : ST_OK)));
        if (rd_cut_valid) assert (job_fail_prb == rd_cut_prb);
      end
    end
  end
`endif

endmodule
