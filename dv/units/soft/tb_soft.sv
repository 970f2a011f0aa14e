// Unit test of gsic_soft against the model's vectors (gen.py), with the real
// gsic_recip as a three-user arbiter and random traffic on the other users.
// The testbench plays gsic_rd (prior and estimate beats, the cut), the array
// (takes), gsic_sched (vbar sets, inverses, group handoffs) and gsic_sic.

module tb_soft #(
    parameter MAX_LAYERS = 16
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The vector file always holds 16 rows, stages, loads and scales
  localparam FILE_LAYERS = 16;
  localparam ROW_W = (MAX_LAYERS - 1) * WGT_ENTRY_W;
  localparam FILE_ROW_W = (FILE_LAYERS - 1) * WGT_ENTRY_W;
  localparam SINR_VEC_W = MAX_LAYERS * SINR_W;
  localparam USERS = 3;
  localparam CYCLE_LIMIT = 4_000_000;
  localparam STALL_LIMIT = 20_000;
  localparam NO_CUT = 16'hffff;
  localparam MODE_FAST = 1;
  localparam MODE_FLUSH = 2;
  localparam MODE_LATE = 3;
  localparam MODE_ESTCUT = 4;
  localparam MODE_SUMCUT = 5;
  localparam MODE_LOADCUT = 6;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic job_start = 1'b0;
  logic [3:0] cfg_op = 4'd0;
  logic [LAYER_W-1:0] cfg_layers = 5'd1;
  logic [DESC_QAM_W-1:0] cfg_qam = '0;
  logic [NSYM_W-1:0] cfg_nsym = 4'd1;
  logic [PRB_W-1:0] cfg_prb_count = '0;
  logic [PRIOR_EXP_W-1:0] cfg_prior_exp = '0;
  logic [SIGMA2_W-1:0] cfg_sigma2 = 32'd1;
  logic pb_valid = 1'b0;
  wire pb_ready;
  logic [AXI_DATA_W-1:0] pb_data = '0;
  logic rd_cut_valid = 1'b0;
  logic [RE_W-1:0] rd_cut_re = '0;
  logic est_valid = 1'b0;
  wire est_ready;
  logic [AXI_DATA_W-1:0] est_data = '0;
  logic est_first = 1'b0;
  logic [EST_OFFSET_W-1:0] est_offset = '0;
  wire vbar_full;
  wire vbar_full_set;
  logic vbar_release = 1'b0;
  logic vbar_release_set = 1'b0;
  logic lam_rd_set = 1'b0;
  wire [MAX_LAYERS*LAM_W-1:0] lam_rd_data;
  wire [MAX_LAYERS*IB_W-1:0] lam_rd_ib;
  logic ib_rd_set = 1'b0;
  wire [MAX_LAYERS*IB_W-1:0] ib_rd_data;
  wire xb_valid;
  logic xb_ready = 1'b0;
  wire [CPX_XBAR_W-1:0] xb_data;
  logic grp_valid = 1'b0;
  logic grp_ready = 1'b0;
  logic [SLOT_W:0] grp_count = '0;
  logic grp_set = 1'b0;
  logic grp_prb_last = 1'b0;
  wire w_rd_set;
  wire [LAYER_IDX_W-1:0] w_rd_row;
  logic [ROW_W-1:0] w_rd_data;
  wire soft_rd_set;
  logic [SINR_VEC_W-1:0] soft_rd_sinr;
  wire sc_valid;
  logic sc_ready = 1'b0;
  wire [LAYER_IDX_W-1:0] sc_layer;
  wire [SINR_W-1:0] sc_sinr;
  wire soft_set_release;
  wire soft_idle;

  logic [USERS-1:0] req_valid;
  wire [USERS-1:0] req_ready;
  wire [USERS*RECIP_IN_W-1:0] req_data;
  // The answers to the other users are not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  wire [USERS-1:0] rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_OUT_W-1:0] rsp_data;
  wire [RECIP_EXP_W-1:0] rsp_exp;
  wire rsp_sat;
  logic [1:0] other_valid = '0;
  logic [2*RECIP_IN_W-1:0] other_data = '0;
  wire soft_req_valid;
  wire [RECIP_IN_W-1:0] soft_req_data;

  assign req_valid = {soft_req_valid, other_valid};
  assign req_data  = {soft_req_data, other_data};

  gsic_soft #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .job_start       (job_start),
      .cfg_op          (cfg_op),
      .cfg_layers      (cfg_layers),
      .cfg_qam         (cfg_qam),
      .cfg_nsym        (cfg_nsym),
      .cfg_prb_count   (cfg_prb_count),
      .cfg_prior_exp   (cfg_prior_exp),
      .cfg_sigma2      (cfg_sigma2),
      .pb_valid        (pb_valid),
      .pb_ready        (pb_ready),
      .pb_data         (pb_data),
      .rd_cut_valid    (rd_cut_valid),
      .rd_cut_re       (rd_cut_re),
      .est_valid       (est_valid),
      .est_ready       (est_ready),
      .est_data        (est_data),
      .est_first       (est_first),
      .est_offset      (est_offset),
      .vbar_full       (vbar_full),
      .vbar_full_set   (vbar_full_set),
      .vbar_release    (vbar_release),
      .vbar_release_set(vbar_release_set),
      .lam_rd_set      (lam_rd_set),
      .lam_rd_data     (lam_rd_data),
      .lam_rd_ib       (lam_rd_ib),
      .ib_rd_set       (ib_rd_set),
      .ib_rd_data      (ib_rd_data),
      .xb_valid        (xb_valid),
      .xb_ready        (xb_ready),
      .xb_data         (xb_data),
      .grp_valid       (grp_valid),
      .grp_ready       (grp_ready),
      .grp_count       (grp_count),
      .grp_set         (grp_set),
      .grp_prb_last    (grp_prb_last),
      .w_rd_set        (w_rd_set),
      .w_rd_row        (w_rd_row),
      .w_rd_data       (w_rd_data),
      .soft_rd_set     (soft_rd_set),
      .soft_rd_sinr    (soft_rd_sinr),
      .recip_req_valid (soft_req_valid),
      .recip_req_ready (req_ready[2]),
      .recip_req_data  (soft_req_data),
      .recip_rsp_valid (rsp_valid[2]),
      .recip_rsp_data  (rsp_data),
      .recip_rsp_exp   (rsp_exp),
      .recip_rsp_sat   (rsp_sat),
      .sc_valid        (sc_valid),
      .sc_ready        (sc_ready),
      .sc_layer        (sc_layer),
      .sc_sinr         (sc_sinr),
      .soft_set_release(soft_set_release),
      .soft_idle       (soft_idle)
  );

  gsic_recip #(
      .USERS(USERS)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_data (req_data),
      .rsp_valid(rsp_valid),
      .rsp_data (rsp_data),
      .rsp_exp  (rsp_exp),
      .rsp_sat  (rsp_sat)
  );

  // Vectors
  int job_op[$];
  int job_layers[$];
  int job_nsym[$];
  int job_prbs[$];
  int job_exp[$];
  int job_qam[$];
  int job_cut[$];
  int job_zero[$];
  int job_clear_at[$];
  int job_beat_first[$];
  int job_beats[$];
  int job_x6_first[$];
  int job_x6_count[$];
  int job_group_first[$];
  int job_groups[$];
  int job_mode[$];
  int job_sigma2[$];
  int job_prb_first[$];
  logic [AXI_DATA_W-1:0] beats[$];
  int prb_est_first[$];
  int prb_est_count[$];
  logic [AXI_DATA_W-1:0] est_beats[$];
  int est_beat_first[$];
  int est_beat_offset[$];
  int prb_vc[$];
  int prb_ib[$];
  longint prb_lam[$];
  logic [ROW_W-1:0] weight_rows[$];
  logic [SINR_VEC_W-1:0] lsinr_rows[$];
  int exp_x6[$];
  int group_count[$];
  int group_set[$];
  int group_last[$];
  int group_prb[$];
  int group_scale[$];

  int errors = 0;
  string fail_reason = "";

  task automatic fail(input string reason);
    if (errors == 0) fail_reason = reason;
    errors++;
    if (errors <= 10) $display("ERROR tb_soft: %s", reason);
  endtask

  task automatic load_vectors(input string path);
    int fd;
    string token;
    int fields[14];
    logic [AXI_DATA_W-1:0] beat;
    logic [FILE_ROW_W-1:0] row;
    logic [SINR_VEC_W-1:0] sinr;
    longint wide;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", token) != 1) begin
        fail("vector file ends without END");
        break;
      end
      if (token == "END") break;
      if (token == "JOB") begin
        for (int i = 0; i < 14; i++) void'($fscanf(fd, "%h", fields[i]));
        job_op.push_back(fields[0]);
        job_layers.push_back(fields[1]);
        job_nsym.push_back(fields[2]);
        job_prbs.push_back(fields[3]);
        job_exp.push_back(fields[4]);
        job_qam.push_back(fields[5]);
        job_cut.push_back(fields[6]);
        job_zero.push_back(fields[7]);
        job_clear_at.push_back(fields[8]);
        job_beat_first.push_back(beats.size());
        job_beats.push_back(fields[9]);
        job_x6_first.push_back(exp_x6.size());
        job_x6_count.push_back(fields[10]);
        job_group_first.push_back(group_count.size());
        job_groups.push_back(fields[11]);
        job_mode.push_back(fields[12]);
        job_sigma2.push_back(fields[13]);
        job_prb_first.push_back(prb_est_first.size());
      end else if (token == "B") begin
        void'($fscanf(fd, "%h", beat));
        beats.push_back(beat);
      end else if (token == "PRB") begin
        void'($fscanf(fd, "%h %h", value, fields[0]));
        prb_est_first.push_back(est_beats.size());
        prb_est_count.push_back(fields[0]);
      end else if (token == "E") begin
        void'($fscanf(fd, "%h %h %h", fields[0], fields[1], beat));
        est_beat_first.push_back(fields[0]);
        est_beat_offset.push_back(fields[1]);
        est_beats.push_back(beat);
      end else if (token == "V" || token == "I" || token == "L") begin
        for (int k = 0; k < FILE_LAYERS; k++) begin
          void'($fscanf(fd, "%h", wide));
          if (token == "V") prb_vc.push_back(int'(wide));
          else if (token == "I") prb_ib.push_back(int'(wide));
          else prb_lam.push_back(wide);
        end
      end else if (token == "W") begin
        void'($fscanf(fd, "%h", row));
        weight_rows.push_back(row[ROW_W-1:0]);
      end else if (token == "S") begin
        sinr = '0;
        for (int k = 0; k < FILE_LAYERS; k++) begin
          void'($fscanf(fd, "%h", value));
          if (k < MAX_LAYERS) sinr[k*SINR_W+:SINR_W] = SINR_W'(value);
        end
        lsinr_rows.push_back(sinr);
      end else if (token == "X") begin
        void'($fscanf(fd, "%h", value));
        exp_x6.push_back(value);
      end else if (token == "G") begin
        for (int i = 0; i < 4; i++) void'($fscanf(fd, "%h", fields[i]));
        group_count.push_back(fields[0]);
        group_set.push_back(fields[1]);
        group_last.push_back(fields[2]);
        group_prb.push_back(fields[3]);
        for (int k = 0; k < FILE_LAYERS; k++) begin
          void'($fscanf(fd, "%h", value));
          group_scale.push_back(value);
        end
      end else begin
        fail({"unknown vector line ", token});
        break;
      end
    end
    $fclose(fd);
  endtask

  // State of the running job
  int cur_job = -1;
  logic running = 1'b0;
  logic soft_job = 1'b0;
  logic clearing = 1'b0;
  int layers = 1;
  int prb_res = 12;
  int beat_next = 0;
  int beat_end = 0;
  int take_count = 0;
  int take_limit = 0;
  int take_done_cycle[$];
  int handed = 0;
  int groups_done = 0;
  int scales_sent = 0;
  int releases = 0;
  logic release_due = 1'b0;
  int x6_checked = 0;
  int scales_checked = 0;
  int releases_checked = 0;
  int zero_checks = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int ready_percent = 60;
  int beat_percent = 70;
  int grp_percent = 40;
  int sc_percent = 70;
  int est_percent = 70;
  int inv_percent = 30;
  longint first_take_cycle = 0;
  longint first_issue_cycle = -1;
  longint first_valid_cycle = -1;
  longint handoff_cycle[$];
  longint first_scale_wait = 0;
  longint last_scale_wait = 0;
  longint last_take_cycle = 0;
  int take_misses = 0;

  // gsic_rd's estimate read and gsic_sched's vbar sets and inverses
  int est_prb = 0;
  int est_next = 0;
  logic est_active = 1'b0;
  int est_taken_prb = 0;
  longint est_first_take = -1;
  int vbar_owner[2];
  logic vbar_is_free[2];
  logic vbar_is_full[2];
  logic lam_read[2];
  logic ib_read[2];
  int fulls = 0;
  int inv_prb = 0;
  int coef_prb[2];
  int prbs_with_groups = 0;
  logic cut_prev = 1'b0;
  logic [RE_W-1:0] cut_prev_re = '0;
  int load_checks = 0;
  int fulls_checked = 0;
  int est_drops = 0;
  int job_drops_first = 0;
  logic cut_raised = 1'b0;

  // Estimator rate: idle cycles between the first and last (RE, layer) of
  // each estimate, and the wait from the last one to vbar_full
  longint est_issue_first = -1;
  longint est_issue_last = -1;
  int est_issues = 0;
  int est_gap_max = 0;
  longint est_done_cycle[$];
  longint full_wait_max = 0;

  // gsic_order's weight rows and gsic_buf's LSINR of the PRB in each set
  int set_row[2] = '{-1, -1};

  always @* begin
    if (set_row[w_rd_set] >= 0) w_rd_data = weight_rows[set_row[w_rd_set]*FILE_LAYERS+w_rd_row];
    else w_rd_data = '0;
    if (set_row[soft_rd_set] >= 0) soft_rd_sinr = lsinr_rows[set_row[soft_rd_set]];
    else soft_rd_sinr = '0;
  end

  function automatic int prb_index(input int prb);
    return job_prb_first[cur_job] + prb;
  endfunction

  function automatic int group_end_entry(input int group);
    int res = 0;
    for (int g = job_group_first[cur_job]; g <= group; g++) res += group_count[g];
    return res * layers;
  endfunction

  // A PRB whose first RE is at or past the cut gets no estimate
  function automatic logic prb_cut(input int prb, input logic valid, input logic [RE_W-1:0] re);
    return valid && (prb * prb_res >= int'(re));
  endfunction

  // The first count estimate beats of a PRB are in, or all of them for 0
  function automatic logic est_beats_in(input int prb, input int count);
    int first = prb_est_first[prb_index(prb)];
    int total = prb_est_count[prb_index(prb)];
    if (est_prb > prb) return 1'b1;
    if (est_prb < prb || !est_active) return 1'b0;
    return est_next - first >= ((count == 0 || count > total) ? total : count);
  endfunction

  // The loads of a full set against the model, through the read ports. The
  // load port carries IB beside lam.
  task automatic check_loads(input logic set, input logic lam_port);
    int prb = vbar_owner[set];
    int index = prb_index(prb);
    for (int k = 0; k < layers; k++) begin
      logic [IB_W-1:0] ib = lam_port ? lam_rd_ib[k*IB_W+:IB_W] : ib_rd_data[k*IB_W+:IB_W];
      if (lam_port) begin
        if (lam_rd_data[k*LAM_W+:LAM_W] != LAM_W'(prb_lam[index*FILE_LAYERS+k]))
          fail($sformatf(
               "job %0d PRB %0d: lam of layer %0d is %0d, model %0d",
               cur_job,
               prb,
               k,
               lam_rd_data[k*LAM_W+:LAM_W],
               prb_lam[index*FILE_LAYERS+k]
               ));
        if (job_zero[cur_job] != 0 && lam_rd_data[k*LAM_W+:LAM_W] != LAM_W'(job_sigma2[cur_job]))
          fail($sformatf(
               "job %0d PRB %0d: lam of layer %0d is not sigma2 with zero priors", cur_job, prb, k
               ));
      end
      if (ib != IB_W'(prb_ib[index*FILE_LAYERS+k]))
        fail($sformatf(
             "job %0d PRB %0d: IB of layer %0d is %0d on the %s port, model %0d",
             cur_job,
             prb,
             k,
             ib,
             lam_port ? "load" : "IB",
             prb_ib[index*FILE_LAYERS+k]
             ));
    end
    load_checks++;
  endtask

  // Every handshake is sampled before the edge; the drives change after it
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && running) begin
      int group;
      int expected;
      int g;
      int k;
      int index;
      logic [SINR_VEC_W-1:0] lsinr;
      logic send_last;
      logic group_ready;
      int entry_end;
      logic next_valid;
      logic raise_cut;
      logic est_open;

      // Release pulses exactly one cycle after the event that frees the set
      if (!clearing) begin
        if (soft_set_release !== release_due) begin
          fail($sformatf(
               "job %0d: soft_set_release %0b, expected %0b (release %0d)",
               cur_job,
               soft_set_release,
               release_due,
               releases
               ));
        end
        if (release_due) releases_checked++;
      end
      if (soft_set_release) begin
        coef_prb[releases%2] = -1;
        set_row[releases%2]  = -1;
        releases++;
      end
      release_due = 1'b0;

      // soft_idle stays low while a handed-over group waits for its scales,
      // and while an estimate below the cut has begun but is not full
      if (soft_job && !clearing && handed > groups_done && soft_idle)
        fail($sformatf("job %0d: soft_idle high with group %0d waiting", cur_job, groups_done));
      est_open = est_first_take >= 0 && cycle > est_first_take + 1 &&
          fulls + int'(vbar_full) < est_taken_prb &&
          !prb_cut(est_taken_prb - 1, cut_prev, cut_prev_re) &&
          !prb_cut(est_taken_prb - 1, rd_cut_valid, rd_cut_re);
      if (soft_job && !clearing && soft_idle && est_open)
        fail($sformatf(
             "job %0d: soft_idle high with the estimate of PRB %0d open", cur_job, est_taken_prb - 1
             ));
      if (!soft_job && (xb_valid || sc_valid || pb_ready || est_ready || vbar_full))
        fail($sformatf(
             "job %0d: xb_valid, sc_valid, pb_ready, est_ready or vbar_full in SIC or MMSE", cur_job
             ));

      // Latency of the first entry, from the unpacker to xb_valid
      if (u_dut.u_unpack.issue && first_issue_cycle < 0) first_issue_cycle = cycle;
      if (xb_valid && first_valid_cycle < 0) first_valid_cycle = cycle;

      // The read cut: at once, for a bad beat only after the beats before
      // it, and for the cut of an estimate once two of its beats are in
      raise_cut = 1'b0;
      if (job_cut[cur_job] != int'(NO_CUT) && !rd_cut_valid) begin
        case (job_mode[cur_job])
          MODE_LATE: raise_cut = beat_next == beat_end && $urandom_range(99) < 5;
          MODE_ESTCUT: raise_cut = est_beats_in(job_cut[cur_job] / prb_res, 2);
          MODE_SUMCUT: raise_cut = est_beats_in(job_cut[cur_job] / prb_res, 0);
          MODE_LOADCUT:
          raise_cut = u_dut.u_load.busy_reg && u_dut.u_load.issued_reg != 0 &&
              int'(u_dut.u_load.set_reg) == job_cut[cur_job] / prb_res % 2 &&
              est_prb > job_cut[cur_job] / prb_res;
          default: raise_cut = 1'b1;
        endcase
      end
      rd_cut_re <= job_cut[cur_job][RE_W-1:0];
      if (raise_cut) begin
        rd_cut_valid <= 1'b1;
        cut_raised = 1'b1;
      end

      // Prior beats
      if (pb_valid && pb_ready) beat_next++;
      if (!(pb_valid && !pb_ready)) begin
        next_valid = !clearing && (beat_next < beat_end) && ($urandom_range(99) < beat_percent);
        pb_valid <= next_valid;
        if (next_valid) pb_data <= beats[beat_next];
      end

      // vbar_full: once per estimate, in PRB order, only below the cut
      if (vbar_full) begin
        if (!soft_job || clearing) begin
          if (!soft_job) fail($sformatf("job %0d: vbar_full outside SOFT", cur_job));
        end else if (vbar_is_free[vbar_full_set] || vbar_is_full[vbar_full_set] ||
                     vbar_owner[vbar_full_set] != fulls) begin
          fail($sformatf(
               "job %0d: vbar_full of set %0d, owned by PRB %0d, with %0d sets full",
               cur_job,
               vbar_full_set,
               vbar_owner[vbar_full_set],
               fulls
               ));
        end else begin
          // The loads saw the cut of the cycle before the pulse
          if (prb_cut(vbar_owner[vbar_full_set], cut_prev, cut_prev_re))
            fail($sformatf(
                 "job %0d: vbar_full of PRB %0d at or past the cut RE %0d",
                 cur_job,
                 vbar_owner[vbar_full_set],
                 cut_prev_re
                 ));
          vbar_is_full[vbar_full_set] = 1'b1;
          if (est_done_cycle.size() != 0) begin
            if (cycle - est_done_cycle[0] > full_wait_max)
              full_wait_max = cycle - est_done_cycle[0];
            void'(est_done_cycle.pop_front());
          end
          fulls++;
          fulls_checked++;
          last_progress = cycle;
        end
      end

      // The loads of full sets on both read ports
      if (soft_job && !clearing && vbar_is_full[lam_rd_set] && !vbar_is_free[lam_rd_set]) begin
        check_loads(lam_rd_set, 1'b1);
        lam_read[lam_rd_set] = 1'b1;
      end
      if (soft_job && !clearing && vbar_is_full[ib_rd_set] && !vbar_is_free[ib_rd_set]) begin
        check_loads(ib_rd_set, 1'b0);
        ib_read[ib_rd_set] = 1'b1;
      end
      lam_rd_set <= 1'($urandom_range(1));
      ib_rd_set  <= 1'($urandom_range(1));

      // Estimate read: the PRBs in order, each once its vbar set is free
      if (est_valid && est_ready) begin
        if (est_first_take < 0 || est_next == prb_est_first[prb_index(est_prb)]) begin
          est_first_take = cycle;
          est_taken_prb  = est_prb + 1;
        end
        est_next++;
        last_progress = cycle;
      end
      if (est_active && !(est_valid && !est_ready) && (est_next == prb_est_first[prb_index(
              est_prb
          )] + prb_est_count[prb_index(
              est_prb
          )] || prb_cut(
              est_prb, rd_cut_valid || raise_cut, job_cut[cur_job][RE_W-1:0]
          ))) begin
        if (est_next != prb_est_first[prb_index(est_prb)] + prb_est_count[prb_index(est_prb)])
          est_drops++;
        est_active = 1'b0;
        est_prb++;
      end
      if (soft_job && !clearing && !est_active && est_prb < job_prbs[cur_job] &&
          vbar_is_free[est_prb%2] &&
          !prb_cut(
              est_prb, rd_cut_valid || raise_cut, job_cut[cur_job][RE_W-1:0]
          )) begin
        est_active = 1'b1;
        est_next = prb_est_first[prb_index(est_prb)];
        vbar_is_free[est_prb%2] = 1'b0;
        vbar_is_full[est_prb%2] = 1'b0;
        lam_read[est_prb%2] = 1'b0;
        ib_read[est_prb%2] = 1'b0;
        vbar_owner[est_prb%2] = est_prb;
      end
      if (!(est_valid && !est_ready)) begin
        next_valid = est_active && !clearing && est_next < prb_est_first[prb_index(est_prb)] +
            prb_est_count[prb_index(est_prb)] && $urandom_range(99) < est_percent;
        est_valid <= next_valid;
        if (next_valid) begin
          est_data   <= est_beats[est_next];
          est_first  <= est_beat_first[est_next][0];
          est_offset <= EST_OFFSET_W'(est_beat_offset[est_next]);
        end
      end

      // Estimator rate, from the unit's own issue
      if (u_dut.u_est.issue) begin
        if (est_issues == 0) est_issue_first = cycle;
        est_issue_last = cycle;
        est_issues++;
        if (est_issues == 12 * layers) begin
          if (int'(est_issue_last - est_issue_first) + 1 - est_issues > est_gap_max)
            est_gap_max = int'(est_issue_last - est_issue_first) + 1 - est_issues;
          est_issues = 0;
          est_done_cycle.push_back(cycle);
        end
      end

      // Inverse of the next PRB: its coefficient set free and, in SOFT, its
      // vbar set full and its loads read by the Gram and gsic_order. The
      // placement writes the weights and LSINR, and the vbar set is
      // released at the same time.
      vbar_release <= 1'b0;
      if (!clearing && inv_prb < prbs_with_groups && coef_prb[inv_prb%2] < 0 &&
          (!soft_job || (vbar_is_full[inv_prb%2] && vbar_owner[inv_prb%2] == inv_prb &&
                         lam_read[inv_prb%2] && ib_read[inv_prb%2])) &&
          $urandom_range(
              99
          ) < inv_percent) begin
        coef_prb[inv_prb%2] = inv_prb;
        set_row[inv_prb%2]  = prb_index(inv_prb);
        if (soft_job) begin
          vbar_release <= 1'b1;
          vbar_release_set <= inv_prb[0];
          vbar_is_free[inv_prb%2] = 1'b1;
          vbar_is_full[inv_prb%2] = 1'b0;
        end
        inv_prb++;
      end

      // The array's takes
      if (xb_valid && xb_ready) begin
        expected = exp_x6[job_x6_first[cur_job]+take_count];
        if (take_count >= take_limit) fail($sformatf("job %0d: take past the limit", cur_job));
        else if (int'(xb_data) != expected)
          fail($sformatf(
               "job %0d: x6 %0d is %03x, model %03x", cur_job, take_count, xb_data, expected));
        if (job_zero[cur_job] != 0) begin
          if (xb_data != '0)
            fail($sformatf("job %0d: x6 %0d nonzero, priors zero", cur_job, take_count));
          zero_checks++;
        end
        if (take_count == 0) first_take_cycle = cycle;
        last_take_cycle = cycle;
        take_count++;
        x6_checked++;
        last_progress = cycle;
        take_done_cycle.push_back(int'(cycle));
      end
      // The array computes z of a PRB only once the PRB's inverse is done.
      // Without stalls, it misses no cycle from its first take on.
      if (xb_ready && !xb_valid && take_count > 0) take_misses++;
      xb_ready <= !clearing && (take_count < take_limit) && inv_prb > take_count / (prb_res * layers) &&
          ($urandom_range(
          99
      ) < ready_percent);

      // Group handoff, watched by gsic_soft
      if (grp_valid && grp_ready) begin
        group = job_group_first[cur_job] + handed;
        if (!soft_job && group_last[group] != 0) release_due = 1'b1;
        handoff_cycle.push_back(cycle);
        handed++;
        last_progress = cycle;
      end
      group = job_group_first[cur_job] + handed;
      // A group goes over two cycles after its last take at the earliest, as
      // gsic_sched does on the array's z_re_done, and only while its PRB
      // holds the coefficient set
      group_ready = handed < job_groups[cur_job] && coef_prb[group_set[group]] == group_prb[group];
      if (group_ready && soft_job) begin
        entry_end   = group_end_entry(group);
        group_ready = take_count >= entry_end && take_done_cycle[entry_end-1] + 1 <= int'(cycle);
      end
      if (grp_valid && !grp_ready) begin
        grp_ready <= ($urandom_range(99) < grp_percent + 10);
      end else if (!clearing && group_ready && ($urandom_range(99) < grp_percent)) begin
        grp_valid    <= 1'b1;
        grp_ready    <= ($urandom_range(99) < grp_percent + 10);
        grp_count    <= group_count[group][SLOT_W:0];
        grp_set      <= group_set[group][0];
        grp_prb_last <= group_last[group][0];
      end else begin
        grp_valid <= 1'b0;
        grp_ready <= 1'b0;
      end

      // Scales to gsic_sic, in handoff order and layers 0 to L-1
      send_last = 1'b0;
      if (sc_valid && sc_ready) begin
        g = scales_sent / layers;
        k = scales_sent % layers;
        group = job_group_first[cur_job] + g;
        if (g >= handed) begin
          fail($sformatf("job %0d: scale of group %0d before its handoff", cur_job, g));
        end else begin
          expected = group_scale[group*FILE_LAYERS+k];
          index = prb_index(group_prb[group]);
          lsinr = lsinr_rows[index];
          if (int'(sc_layer) != k || int'(sc_sinr) != expected)
            fail($sformatf(
                 "job %0d: group %0d scale %0d/%0d is %0d, model %0d",
                 cur_job,
                 g,
                 sc_layer,
                 k,
                 sc_sinr,
                 expected
                 ));
          if (job_zero[cur_job] != 0) begin
            if (sc_sinr != lsinr[k*SINR_W+:SINR_W])
              fail($sformatf(
                   "job %0d: SSINR %0d differs from LSINR %0d with zero priors",
                   cur_job,
                   sc_sinr,
                   lsinr[k*SINR_W+:SINR_W]
                   ));
            zero_checks++;
          end
          if (k == 0 && cycle - handoff_cycle[g] > first_scale_wait)
            first_scale_wait = cycle - handoff_cycle[g];
          if (k == layers - 1 && cycle - handoff_cycle[g] > last_scale_wait)
            last_scale_wait = cycle - handoff_cycle[g];
          if (k == layers - 1) begin
            groups_done++;
            if (group_last[group] != 0) send_last = 1'b1;
          end
        end
        scales_sent++;
        scales_checked++;
        last_progress = cycle;
      end
      if (soft_job && send_last) release_due = 1'b1;
      sc_ready <= ($urandom_range(99) < sc_percent);
      cut_prev = rd_cut_valid;
      cut_prev_re = rd_cut_re;
    end else begin
      rd_cut_valid <= 1'b0;
      pb_valid <= 1'b0;
      est_valid <= 1'b0;
      xb_ready <= 1'b0;
      grp_valid <= 1'b0;
      grp_ready <= 1'b0;
      vbar_release <= 1'b0;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Other users of gsic_recip request at random and hold until granted
  always @(posedge clk) begin
    for (int u = 0; u < 2; u++) begin
      if (!other_valid[u] || req_ready[u]) begin
        other_valid[u] <= rst_n && ($urandom_range(99) < 15);
        other_data[u*RECIP_IN_W+:RECIP_IN_W] <= RECIP_IN_W'($urandom);
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL tb_soft: cycle limit reached");
      $fatal(1);
    end
    if (running && cycle - last_progress > STALL_LIMIT) begin
      $display(
          "FAIL tb_soft: job %0d stalled, %0d of %0d takes, %0d of %0d groups, %0d scales, %0d vbar sets full, estimate of PRB %0d",
          cur_job, take_count, take_limit, handed, job_groups[cur_job], scales_sent, fulls,
          est_prb);
      $fatal(1);
    end
  end

  task automatic start_job(input int job);
    @(posedge clk);
    cur_job     = job;
    layers      = job_layers[job];
    prb_res     = 12 * job_nsym[job];
    soft_job    = (job_op[job] == 2);
    beat_next   = job_beat_first[job];
    beat_end    = job_beat_first[job] + job_beats[job];
    take_count  = 0;
    take_misses = 0;
    take_limit  = (job_clear_at[job] != 0) ? job_clear_at[job] : job_x6_count[job];
    take_done_cycle.delete();
    handoff_cycle.delete();
    first_scale_wait = 0;
    first_issue_cycle = -1;
    first_valid_cycle = -1;
    last_scale_wait = 0;
    handed = 0;
    groups_done = 0;
    scales_sent = 0;
    releases = 0;
    release_due = 1'b0;
    clearing = 1'b0;
    est_prb = 0;
    est_next = 0;
    est_active = 1'b0;
    est_taken_prb = 0;
    est_first_take = -1;
    est_issues = 0;
    est_done_cycle.delete();
    fulls = 0;
    inv_prb = 0;
    cut_prev = 1'b0;
    cut_raised = 1'b0;
    job_drops_first = est_drops;
    for (int s = 0; s < 2; s++) begin
      vbar_owner[s] = -1;
      vbar_is_free[s] = 1'b1;
      vbar_is_full[s] = 1'b0;
      lam_read[s] = 1'b0;
      ib_read[s] = 1'b0;
      coef_prb[s] = -1;
      set_row[s] = -1;
    end
    prbs_with_groups = 0;
    for (int g = job_group_first[job]; g < job_group_first[job] + job_groups[job]; g++)
      if (group_prb[g] + 1 > prbs_with_groups) prbs_with_groups = group_prb[g] + 1;
    ready_percent = job_mode[job] == MODE_FAST ? 100 : 40 + 15 * (job % 5);
    beat_percent  = job_mode[job] == MODE_FAST ? 100 : 70;
    grp_percent   = job_mode[job] == MODE_FAST ? 100 : 40;
    sc_percent    = job_mode[job] == MODE_FAST ? 100 : 70;
    est_percent   = job_mode[job] == MODE_FAST ? 100 : 30 + 20 * (job % 4);
    inv_percent   = job_mode[job] == MODE_FAST ? 100 : 30;
    last_progress = cycle;
    cfg_op        <= job_op[job][3:0];
    cfg_layers    <= job_layers[job][LAYER_W-1:0];
    cfg_qam       <= job_qam[job][DESC_QAM_W-1:0];
    cfg_nsym      <= job_nsym[job][NSYM_W-1:0];
    cfg_prb_count <= job_prbs[job][PRB_W-1:0];
    cfg_prior_exp <= job_exp[job][PRIOR_EXP_W-1:0];
    cfg_sigma2    <= job_sigma2[job][SIGMA2_W-1:0];
    job_start     <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    @(posedge clk);
    running = 1'b1;
  endtask

  initial begin
    string build_dir;
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    load_vectors({build_dir, "/soft_vectors.txt"});
    if (errors != 0) begin
      $display("FAIL tb_soft: %s", fail_reason);
      $fatal(1);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!soft_idle) fail("soft_idle low after reset");

    for (int job = 0; job < job_op.size(); job++) begin
      start_job(job);
      if (job_clear_at[job] != 0) begin
        // Half the entries, then a job_start or a flush clears the unit in
        // mid-flight
        while (take_count < take_limit) @(posedge clk);
        clearing = 1'b1;
        repeat ($urandom_range(4)) @(posedge clk);
        $display("tb_soft: job %0d cleared by %0s after %0d takes, %0d groups, %0d scales", job,
                 job_mode[job] == MODE_FLUSH ? "a flush" : "the next job_start", take_count,
                 handed, scales_sent);
        running = 1'b0;
        if (job_mode[job] == MODE_FLUSH) begin
          flush <= 1'b1;
          repeat (2) @(posedge clk);
          flush <= 1'b0;
          @(posedge clk);
          if (!soft_idle || xb_valid || sc_valid || soft_set_release || soft_req_valid || vbar_full)
            fail($sformatf("job %0d: activity after the flush", job));
        end
        continue;
      end
      while (handed < job_groups[job] || scales_sent < (soft_job ? job_groups[job] * layers : 0))
      @(posedge clk);
      repeat (3) @(posedge clk);
      running = 1'b0;
      if (take_count != job_x6_count[job])
        fail($sformatf("job %0d: %0d takes of %0d", job, take_count, job_x6_count[job]));
      if (releases != job_prbs_with_groups(job))
        fail($sformatf(
             "job %0d: %0d set releases, expected %0d", job, releases, job_prbs_with_groups(job)));
      if (soft_job && fulls < prbs_with_groups)
        fail($sformatf("job %0d: %0d vbar sets full for %0d PRBs", job, fulls, prbs_with_groups));
      if (!soft_idle) fail($sformatf("job %0d: soft_idle low at the end", job));
      if (job_mode[job] == MODE_ESTCUT && est_drops == job_drops_first)
        fail($sformatf("job %0d: no estimate was cut short", job));
      if ((job_mode[job] == MODE_SUMCUT || job_mode[job] == MODE_LOADCUT) && !cut_raised)
        fail($sformatf("job %0d: the cut was never raised", job));
      if (job_mode[job] == MODE_FAST) begin
        // With no stall anywhere the array gets one entry in every cycle
        // that it may take one
        $display("tb_soft: job %0d without stalls: %0d takes in %0d cycles, %0d cycles missed",
                 job, take_count, last_take_cycle - first_take_cycle + 1, take_misses);
        $display("tb_soft: job %0d first entry unpacked in cycle %0d, xb_valid %0d cycles later",
                 job, first_issue_cycle, first_valid_cycle - first_issue_cycle);
        $display("tb_soft: job %0d handoff to first scale at most %0d cycles, to last %0d", job,
                 first_scale_wait, last_scale_wait);
        $display(
            "tb_soft: job %0d estimator: at most %0d idle cycles inside a PRB, vbar_full at most %0d cycles after its last (RE, layer)",
            job, est_gap_max, full_wait_max);
        if (take_misses != 0)
          fail($sformatf("job %0d: the array missed %0d cycles without stalls", job, take_misses));
        if (est_gap_max > (job_nsym[job] < 4 ? job_nsym[job] : 4))
          fail($sformatf(
               "job %0d: %0d idle cycles inside an estimate without stalls", job, est_gap_max));
      end
      est_gap_max   = 0;
      full_wait_max = 0;
      $display(
          "tb_soft: job %0d op %0d, %0d layers, nsym %0d: %0d x6, %0d groups, %0d releases, %0d vbar sets full",
          job, job_op[job], job_layers[job], job_nsym[job], take_count, handed, releases, fulls);
      if (errors != 0) break;
    end

    repeat (20) @(posedge clk);
    $display(
        "tb_soft: %0d x6, %0d scales, %0d vbar fulls and %0d load reads checked, %0d release cycles, %0d zero-prior checks, %0d estimates cut short",
        x6_checked, scales_checked, fulls_checked, load_checks, releases_checked, zero_checks,
        est_drops);
    if (errors == 0 && x6_checked > 0 && scales_checked > 0 && releases_checked > 0 &&
        fulls_checked > 0 && load_checks > 0 && est_drops > 0) begin
      $display("PASS tb_soft");
      $finish;
    end else begin
      if (errors == 0) fail_reason = "nothing was checked";
      $display("FAIL tb_soft: %s", fail_reason);
      $fatal(1);
    end
  end

  function automatic int job_prbs_with_groups(input int job);
    int count = 0;
    for (int g = job_group_first[job]; g < job_group_first[job] + job_groups[job]; g++)
    if (group_last[g] != 0) count++;
    return count;
  endfunction

endmodule
