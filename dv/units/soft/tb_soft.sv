// Unit test of gsic_soft against the model's vectors (gen.py), with the real
// gsic_recip as a three-user arbiter and random traffic on the other users.

module tb_soft #(
    parameter MAX_LAYERS = 16
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The vector file always holds 16 rows, stages and scales per PRB or group
  localparam FILE_LAYERS = 16;
  localparam ROW_W = (MAX_LAYERS - 1) * WGT_ENTRY_W;
  localparam SINR_VEC_W = MAX_LAYERS * SINR_W;
  localparam USERS = 3;
  localparam CYCLE_LIMIT = 2_000_000;
  localparam STALL_LIMIT = 20_000;
  localparam NO_CUT = 16'hffff;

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
  logic pb_valid = 1'b0;
  wire pb_ready;
  logic [AXI_DATA_W-1:0] pb_data = '0;
  logic rd_cut_valid = 1'b0;
  logic [RE_W-1:0] rd_cut_re = '0;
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
      .pb_valid        (pb_valid),
      .pb_ready        (pb_ready),
      .pb_data         (pb_data),
      .rd_cut_valid    (rd_cut_valid),
      .rd_cut_re       (rd_cut_re),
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
  int job_fast[$];
  int job_prb_first[$];
  logic [AXI_DATA_W-1:0] beats[$];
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
    int fields[13];
    logic [AXI_DATA_W-1:0] beat;
    logic [(FILE_LAYERS-1)*WGT_ENTRY_W-1:0] row;
    logic [FILE_LAYERS*SINR_W-1:0] sinr;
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
        for (int i = 0; i < 13; i++) void'($fscanf(fd, "%h", fields[i]));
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
        job_fast.push_back(fields[12]);
        job_prb_first.push_back(weight_rows.size() / FILE_LAYERS);
      end else if (token == "B") begin
        void'($fscanf(fd, "%h", beat));
        beats.push_back(beat);
      end else if (token == "PRB") begin
        void'($fscanf(fd, "%h", value));
      end else if (token == "W") begin
        void'($fscanf(fd, "%h", row));
        weight_rows.push_back(row[ROW_W-1:0]);
      end else if (token == "S") begin
        void'($fscanf(fd, "%h", sinr));
        lsinr_rows.push_back(sinr[SINR_VEC_W-1:0]);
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
  int beat_next = 0;
  int beat_end = 0;
  int take_count = 0;
  int take_limit = 0;
  int take_done_cycle[$];
  int handed = 0;
  int groups_done = 0;
  int scales_sent = 0;
  int releases = 0;
  int prb_in_set[2];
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
  longint first_take_cycle = 0;
  longint first_issue_cycle = -1;
  longint first_valid_cycle = -1;
  longint handoff_cycle[$];
  longint first_scale_wait = 0;
  longint last_scale_wait = 0;
  longint last_take_cycle = 0;

  // gsic_order's weight rows and gsic_buf's LSINR of the PRB in each set
  int set_row[2] = '{-1, -1};

  always @* begin
    if (set_row[w_rd_set] >= 0) w_rd_data = weight_rows[set_row[w_rd_set]*FILE_LAYERS+w_rd_row];
    else w_rd_data = '0;
    if (set_row[soft_rd_set] >= 0) soft_rd_sinr = lsinr_rows[set_row[soft_rd_set]];
    else soft_rd_sinr = '0;
  end

  function automatic int set_prb_index(input int prb);
    int index;
    if (cur_job < 0 || prb >= job_prbs[cur_job]) return -1;
    index = job_prb_first[cur_job] + prb;
    if (index >= lsinr_rows.size()) return -1;
    return index;
  endfunction

  function automatic int group_end_entry(input int group);
    int res = 0;
    for (int g = job_group_first[cur_job]; g <= group; g++) res += group_count[g];
    return res * layers;
  endfunction

  // Every handshake is sampled before the edge; the drives change after it
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && running) begin
      int group;
      int expected;
      int g;
      int k;
      logic [SINR_VEC_W-1:0] lsinr;
      logic send_last;
      logic group_ready;
      int entry_end;
      logic next_valid;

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
        prb_in_set[releases%2] += 2;
        set_row[releases%2] = set_prb_index(prb_in_set[releases%2]);
        releases++;
      end
      release_due = 1'b0;

      // soft_idle stays low while a handed-over group waits for its scales
      if (soft_job && !clearing && handed > groups_done && soft_idle)
        fail($sformatf("job %0d: soft_idle high with group %0d waiting", cur_job, groups_done));
      if (!soft_job && (xb_valid || sc_valid || pb_ready))
        fail($sformatf("job %0d: xb_valid, sc_valid or pb_ready in SIC or MMSE", cur_job));

      // Latency of the first entry, from the unpacker to xb_valid
      if (u_dut.u_unpack.issue && first_issue_cycle < 0) first_issue_cycle = cycle;
      if (xb_valid && first_valid_cycle < 0) first_valid_cycle = cycle;

      // The read cut, raised at once or, for a bad beat, only after the
      // beats before it
      rd_cut_re <= job_cut[cur_job][RE_W-1:0];
      if (job_cut[cur_job] == int'(NO_CUT)) rd_cut_valid <= 1'b0;
      else if (job_fast[cur_job] != 3 || (beat_next == beat_end && $urandom_range(99) < 5))
        rd_cut_valid <= 1'b1;

      // Prior beats
      if (pb_valid && pb_ready) beat_next++;
      if (!(pb_valid && !pb_ready)) begin
        next_valid = !clearing && (beat_next < beat_end) && ($urandom_range(99) < beat_percent);
        pb_valid <= next_valid;
        if (next_valid) pb_data <= beats[beat_next];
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
      xb_ready <= !clearing && (take_count < take_limit) && ($urandom_range(99) < ready_percent);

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
      group_ready = handed < job_groups[cur_job] &&
          prb_in_set[group_set[group]] == group_prb[group];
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
          lsinr = lsinr_rows[job_prb_first[cur_job]+group_prb[group]];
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
    end else begin
      rd_cut_valid <= 1'b0;
      pb_valid <= 1'b0;
      xb_ready <= 1'b0;
      grp_valid <= 1'b0;
      grp_ready <= 1'b0;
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
      $display("FAIL tb_soft: job %0d stalled, %0d of %0d takes, %0d of %0d groups, %0d scales",
               cur_job, take_count, take_limit, handed, job_groups[cur_job], scales_sent);
      $fatal(1);
    end
  end

  task automatic start_job(input int job);
    @(posedge clk);
    cur_job    = job;
    layers     = job_layers[job];
    soft_job   = (job_op[job] == 2);
    beat_next  = job_beat_first[job];
    beat_end   = job_beat_first[job] + job_beats[job];
    take_count = 0;
    take_limit = (job_clear_at[job] != 0) ? job_clear_at[job] : job_x6_count[job];
    take_done_cycle.delete();
    handoff_cycle.delete();
    first_scale_wait  = 0;
    first_issue_cycle = -1;
    first_valid_cycle = -1;
    last_scale_wait   = 0;
    handed            = 0;
    groups_done       = 0;
    scales_sent       = 0;
    releases          = 0;
    prb_in_set[0]     = 0;
    prb_in_set[1]     = 1;
    set_row[0]        = set_prb_index(0);
    set_row[1]        = set_prb_index(1);
    release_due       = 1'b0;
    clearing          = 1'b0;
    ready_percent     = job_fast[job] == 1 ? 100 : 40 + 15 * (job % 5);
    beat_percent      = job_fast[job] == 1 ? 100 : 70;
    grp_percent       = job_fast[job] == 1 ? 100 : 40;
    sc_percent        = job_fast[job] == 1 ? 100 : 70;
    last_progress     = cycle;
    cfg_op        <= job_op[job][3:0];
    cfg_layers    <= job_layers[job][LAYER_W-1:0];
    cfg_qam       <= job_qam[job][DESC_QAM_W-1:0];
    cfg_nsym      <= job_nsym[job][NSYM_W-1:0];
    cfg_prb_count <= job_prbs[job][PRB_W-1:0];
    cfg_prior_exp <= job_exp[job][PRIOR_EXP_W-1:0];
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
                 job_fast[job] == 2 ? "a flush" : "the next job_start", take_count, handed,
                 scales_sent);
        running = 1'b0;
        if (job_fast[job] == 2) begin
          flush <= 1'b1;
          repeat (2) @(posedge clk);
          flush <= 1'b0;
          @(posedge clk);
          if (!soft_idle || xb_valid || sc_valid || soft_set_release || soft_req_valid)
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
      if (!soft_idle) fail($sformatf("job %0d: soft_idle low at the end", job));
      if (job_fast[job] == 1) begin
        // With no stall anywhere the array gets one entry every cycle
        $display("tb_soft: job %0d without stalls: %0d takes in %0d cycles", job, take_count,
                 last_take_cycle - first_take_cycle + 1);
        $display("tb_soft: job %0d first entry unpacked in cycle %0d, xb_valid %0d cycles later",
                 job, first_issue_cycle, first_valid_cycle - first_issue_cycle);
        $display("tb_soft: job %0d handoff to first scale at most %0d cycles, to last %0d", job,
                 first_scale_wait, last_scale_wait);
        if (last_take_cycle - first_take_cycle + 1 != longint'(take_count))
          fail($sformatf(
               "job %0d: %0d takes over %0d cycles without stalls",
               job,
               take_count,
               last_take_cycle - first_take_cycle + 1
               ));
      end
      $display("tb_soft: job %0d op %0d, %0d layers, nsym %0d: %0d x6, %0d groups, %0d releases",
               job, job_op[job], job_layers[job], job_nsym[job], take_count, handed, releases);
      if (errors != 0) break;
    end

    repeat (20) @(posedge clk);
    $display("tb_soft: %0d x6 and %0d scales checked, %0d release cycles, %0d zero-prior checks",
             x6_checked, scales_checked, releases_checked, zero_checks);
    if (errors == 0 && x6_checked > 0 && scales_checked > 0 && releases_checked > 0) begin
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
