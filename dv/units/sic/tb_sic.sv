// Unit test of gsic_sic against the model's vectors (gen.py).

module tb_sic #(
    parameter MAX_LAYERS = 16,
    parameter string NAME = "tb_sic"
);

  localparam SLOTS = 16;
  localparam WORD_W = 36;
  localparam VEC_W = MAX_LAYERS * WORD_W;
  localparam ZF_W = 48;
  localparam ISNR_W = 24;
  localparam ZVEC_W = MAX_LAYERS * ZF_W;
  localparam OP_SOFT = 2;
  localparam ROW_SEL_W = $clog2(MAX_LAYERS);
  localparam CYCLE_LIMIT = 400000;
  localparam STALL_LIMIT = 20000;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic flush;
  logic [3:0] cfg_op;
  logic [4:0] cfg_layers;

  logic grp_valid;
  wire grp_ready;
  logic [4:0] grp_count;
  logic grp_set;
  logic grp_prb_last;

  wire zf_rd_en;
  wire [3:0] zf_rd_slot;
  logic [ZVEC_W-1:0] zf_rd_data;
  wire zf_take_valid;
  wire [3:0] zf_take_slot;

  wire coef_rd_en;
  wire coef_rd_set;
  wire [3:0] coef_rd_row;
  logic [VEC_W-1:0] coef_rd_data;

  wire stage_rd_set;
  logic [MAX_LAYERS*4-1:0] stage_rd_layer;
  logic [MAX_LAYERS*2-1:0] stage_rd_qam;
  logic [MAX_LAYERS*16-1:0] stage_rd_sinr;
  logic [MAX_LAYERS-1:0] stage_rd_zero;
  logic [MAX_LAYERS*6-1:0] stage_rd_shift;
  logic [MAX_LAYERS*ISNR_W-1:0] stage_rd_isnr;

  logic sc_valid;
  wire sc_ready;
  logic [3:0] sc_layer;
  logic [15:0] sc_sinr;

  wire set_release;
  wire set_release_set;

  wire est_valid;
  logic est_ready;
  wire [11:0] est_re;
  wire [11:0] est_im;
  wire [1:0] est_qam;
  wire [15:0] est_sinr;
  wire est_zero;
  wire est_last;

  gsic_sic #(
      .MAX_LAYERS(MAX_LAYERS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_op         (cfg_op),
      .cfg_layers     (cfg_layers),
      .grp_valid      (grp_valid),
      .grp_ready      (grp_ready),
      .grp_count      (grp_count),
      .grp_set        (grp_set),
      .grp_prb_last   (grp_prb_last),
      .zf_rd_en       (zf_rd_en),
      .zf_rd_slot     (zf_rd_slot),
      .zf_rd_data     (zf_rd_data),
      .zf_take_valid  (zf_take_valid),
      .zf_take_slot   (zf_take_slot),
      .coef_rd_en     (coef_rd_en),
      .coef_rd_set    (coef_rd_set),
      .coef_rd_row    (coef_rd_row),
      .coef_rd_data   (coef_rd_data),
      .stage_rd_set   (stage_rd_set),
      .stage_rd_layer (stage_rd_layer),
      .stage_rd_qam   (stage_rd_qam),
      .stage_rd_sinr  (stage_rd_sinr),
      .stage_rd_zero  (stage_rd_zero),
      .stage_rd_shift (stage_rd_shift),
      .stage_rd_isnr  (stage_rd_isnr),
      .sc_valid       (sc_valid),
      .sc_ready       (sc_ready),
      .sc_layer       (sc_layer),
      .sc_sinr        (sc_sinr),
      .set_release    (set_release),
      .set_release_set(set_release_set),
      .est_valid      (est_valid),
      .est_ready      (est_ready),
      .est_re         (est_re),
      .est_im         (est_im),
      .est_qam        (est_qam),
      .est_sinr       (est_sinr),
      .est_zero       (est_zero),
      .est_last       (est_last)
  );

  // Vectors
  int job_op[$];
  int job_layers[$];
  int job_mode[$];
  int job_first_prb[$];
  int job_prbs[$];
  int job_first_group[$];
  int job_groups[$];
  int job_est_end[$];
  int prb_res[$];
  int prb_first_z[$];
  int prb_job[$];
  int prb_last_group[$];
  logic [VEC_W-1:0] rows[$];
  int st_layer[$];
  int st_qam[$];
  int st_sinr[$];
  int st_zero[$];
  int st_shift[$];
  int st_isnr[$];
  int scales[$];
  logic [ZVEC_W-1:0] zvec[$];
  int exp_re[$];
  int exp_im[$];
  int exp_qam[$];
  int exp_sinr[$];
  int exp_zero[$];
  int exp_last[$];
  int grp_first_z[$];
  int grp_size[$];
  int grp_prb[$];
  int grp_last[$];

  localparam MODE_STALL = 0;
  localparam MODE_FAST = 1;
  localparam MODE_FLUSH = 2;

  int errors = 0;
  int cycle = 0;
  int soft_groups = 0;
  string fail_reason = "";

  task automatic fail(input string msg);
    if (errors == 0) fail_reason = msg;
    errors++;
    if (errors <= 10) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  task automatic load_vectors(input string path);
    int fd;
    int code;
    string tok;
    string mode;
    int a, b, c, d, e, f;
    logic [WORD_W-1:0] w;
    logic [ZF_W-1:0] zw;
    logic [VEC_W-1:0] vec;
    logic [ZVEC_W-1:0] zv;
    int n_prb = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", tok);
      if (code != 1 || tok == "END") break;
      if (tok == "JOB") begin
        code = $fscanf(fd, "%d %d %d %s", a, b, c, mode);
        if (job_op.size() > 0) job_est_end.push_back(exp_re.size());
        job_op.push_back(a);
        job_layers.push_back(b);
        job_prbs.push_back(c);
        job_first_prb.push_back(prb_res.size());
        job_mode.push_back(
            mode == "fast" ? MODE_FAST : (mode == "flush" ? MODE_FLUSH : MODE_STALL));
        job_first_group.push_back(grp_size.size());
        job_groups.push_back(0);
      end else if (tok == "PRB") begin
        code = $fscanf(fd, "%d", a);
        prb_res.push_back(a);
        prb_first_z.push_back(zvec.size());
        prb_job.push_back(job_op.size() - 1);
        for (int first = 0; first < a; first += SLOTS) begin
          grp_first_z.push_back(zvec.size() + first);
          grp_size.push_back((a - first) < SLOTS ? (a - first) : SLOTS);
          grp_prb.push_back(prb_res.size() - 1);
          grp_last.push_back(int'((first + SLOTS) >= a));
          job_groups[job_groups.size()-1]++;
        end
        prb_last_group.push_back(grp_size.size() - 1);
      end else if (tok == "ROW") begin
        for (int pos = 0; pos < MAX_LAYERS; pos++) begin
          code = $fscanf(fd, "%h", w);
          vec[pos*WORD_W+:WORD_W] = w;
        end
        rows.push_back(vec);
      end else if (tok == "Z") begin
        for (int pos = 0; pos < MAX_LAYERS; pos++) begin
          code = $fscanf(fd, "%h", zw);
          zv[pos*ZF_W+:ZF_W] = zw;
        end
        zvec.push_back(zv);
      end else if (tok == "SCALE") begin
        for (int layer = 0; layer < MAX_LAYERS; layer++) begin
          code = $fscanf(fd, "%h", a);
          scales.push_back(a);
        end
      end else if (tok == "STAGE") begin
        code = $fscanf(fd, "%h %h %h %h %h %h", a, b, c, d, e, f);
        st_layer.push_back(a);
        st_qam.push_back(b);
        st_sinr.push_back(c);
        st_zero.push_back(d);
        st_shift.push_back(e);
        st_isnr.push_back(f);
      end else if (tok == "EST") begin
        code = $fscanf(fd, "%h %h %h %h %h %h", a, b, c, d, e, f);
        exp_re.push_back(a);
        exp_im.push_back(b);
        exp_qam.push_back(c);
        exp_sinr.push_back(d);
        exp_zero.push_back(e);
        exp_last.push_back(f);
      end else begin
        fail($sformatf("bad token %s", tok));
        break;
      end
    end
    job_est_end.push_back(exp_re.size());
    $fclose(fd);
    n_prb = prb_res.size();
    for (int job = 0; job < job_op.size(); job++) begin
      if (job_op[job] == OP_SOFT) soft_groups += job_groups[job];
    end
    if (scales.size() != soft_groups * MAX_LAYERS) begin
      fail($sformatf("%0d scales for %0d SOFT groups", scales.size(), soft_groups));
    end
    $display("tb_sic: %0d jobs, %0d PRBs, %0d groups, %0d estimates", job_op.size(), n_prb,
             grp_size.size(), exp_re.size());
  endtask

  // Coefficient sets and stage scalars, as gsic_buf holds them
  logic [VEC_W-1:0] set_rows[2][MAX_LAYERS];
  int set_layer[2][MAX_LAYERS];
  int set_qam[2][MAX_LAYERS];
  int set_sinr[2][MAX_LAYERS];
  int set_zero[2][MAX_LAYERS];
  int set_shift[2][MAX_LAYERS];
  int set_isnr[2][MAX_LAYERS];
  bit set_held[2];
  int set_prb[2];
  bit prb_loaded[int];

  // A set index is an int used through its low bit
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic garbage_set(input int s);
    /* verilator lint_on UNUSEDSIGNAL */
    for (int row = 0; row < MAX_LAYERS; row++) begin
      for (int k = 0; k < VEC_W / 32; k++) set_rows[s][row][k*32+:32] = $urandom;
      set_layer[s][row] = $urandom_range(15);
      set_qam[s][row]   = $urandom_range(3);
      set_sinr[s][row]  = $urandom_range(65535);
      set_zero[s][row]  = $urandom_range(1);
      set_shift[s][row] = $urandom_range(63);
      set_isnr[s][row]  = $urandom_range((1 << ISNR_W) - 1);
    end
  endtask

  always_comb begin
    for (int s = 0; s < MAX_LAYERS; s++) begin
      stage_rd_layer[s*4+:4] = set_layer[stage_rd_set][s][3:0];
      stage_rd_qam[s*2+:2] = set_qam[stage_rd_set][s][1:0];
      stage_rd_sinr[s*16+:16] = set_sinr[stage_rd_set][s][15:0];
      stage_rd_zero[s] = set_zero[stage_rd_set][s][0];
      stage_rd_shift[s*6+:6] = set_shift[stage_rd_set][s][5:0];
      stage_rd_isnr[s*ISNR_W+:ISNR_W] = set_isnr[stage_rd_set][s][ISNR_W-1:0];
    end
  end

  // z fill group
  logic [ZVEC_W-1:0] slot_data[SLOTS];
  int slot_owner[SLOTS];
  int z_written[int];

  always @(posedge clk) begin
    if (zf_rd_en) zf_rd_data <= slot_data[zf_rd_slot];
    if (coef_rd_en && rst_n) begin
      if (int'(coef_rd_row) >= MAX_LAYERS) fail($sformatf("coefficient row %0d read", coef_rd_row));
      coef_rd_data <= set_rows[coef_rd_set][coef_rd_row[ROW_SEL_W-1:0]];
    end
  end

  // Driver state
  int cur_job = -1;
  bit abort = 1'b0;
  int accepted = 0;
  int launched = 0;
  int out_idx = 0;
  int releases = 0;
  int last_rd_slot = -1;
  int last_rd_cycle = 0;
  int last_launch_cycle  [$];
  int last_progress = 0;

  // Throughput in fast jobs
  int fast_groups = 0;
  int fast_bad = 0;
  int fast_cycles = 0;
  int job_gaps = 0;
  int job_gap_cycles = 0;
  int checked = 0;

  task automatic reset_model();
    for (int r = 0; r < SLOTS; r++) begin
      slot_owner[r] = -1;
      for (int k = 0; k < ZVEC_W / 32; k++) slot_data[r][k*32+:32] = $urandom;
    end
    for (int s = 0; s < 2; s++) begin
      set_held[s] = 1'b0;
      set_prb[s]  = -1;
      garbage_set(s);
    end
  endtask

  // Set loader: set of PRB p is the job's PRB index mod 2, loaded once free
  task automatic load_sets(input int job);
    for (int p = 0; p < job_prbs[job]; p++) begin
      int gp = job_first_prb[job] + p;
      /* verilator lint_off UNUSEDSIGNAL */
      int s = p % 2;
      /* verilator lint_on UNUSEDSIGNAL */
      while (set_held[s] && !abort) @(negedge clk);
      if (abort) return;
      if (job_mode[job] != MODE_FAST) repeat ($urandom_range(20)) @(negedge clk);
      for (int row = 0; row < MAX_LAYERS; row++) begin
        set_rows[s][row]  = rows[gp*MAX_LAYERS+row];
        set_layer[s][row] = st_layer[gp*MAX_LAYERS+row];
        set_qam[s][row]   = st_qam[gp*MAX_LAYERS+row];
        set_sinr[s][row]  = st_sinr[gp*MAX_LAYERS+row];
        set_zero[s][row]  = st_zero[gp*MAX_LAYERS+row];
        set_shift[s][row] = st_shift[gp*MAX_LAYERS+row];
        set_isnr[s][row]  = st_isnr[gp*MAX_LAYERS+row];
      end
      set_held[s] = 1'b1;
      set_prb[s] = gp;
      prb_loaded[gp] = 1'b1;
    end
  endtask

  // z writer: slots in order, each as soon as the sic has taken it
  task automatic write_z(input int job);
    for (int g = job_first_group[job]; g < job_first_group[job] + job_groups[job]; g++) begin
      z_written[g] = 0;
      for (int r = 0; r < grp_size[g]; r++) begin
        while (slot_owner[r] != -1 && !abort) @(negedge clk);
        if (abort) return;
        if (job_mode[job] != MODE_FAST) repeat ($urandom_range(3)) @(negedge clk);
        slot_data[r]  = zvec[grp_first_z[g]+r];
        slot_owner[r] = g;
        z_written[g]++;
      end
    end
  endtask

  // Group issue: stall jobs wait for complete z, fast jobs offer the group
  // at once and rely on the z writer keeping ahead of the first pass
  task automatic issue_groups(input int job);
    for (int g = job_first_group[job]; g < job_first_group[job] + job_groups[job]; g++) begin
      int p = grp_prb[g];
      while (!prb_loaded.exists(p) && !abort) @(negedge clk);
      if (job_mode[job] != MODE_FAST) begin
        while ((!z_written.exists(g) || z_written[g] < grp_size[g]) && !abort) @(negedge clk);
        repeat ($urandom_range(12)) @(negedge clk);
      end
      if (abort) return;
      grp_valid = 1'b1;
      grp_count = grp_size[g][4:0];
      grp_set = 1'((p - job_first_prb[job]) % 2);
      grp_prb_last = grp_last[g][0];
      while (!grp_ready && !abort) @(negedge clk);
      @(negedge clk);
      grp_valid = 1'b0;
    end
  endtask

  // Scale driver in the place of gsic_soft: the scales of each group, layers in
  // order, once the group is handed over and after a random delay. In stall
  // jobs the first group and about one in ten others wait long enough that
  // the output walk has to wait for them.
  int scales_taken = 0;
  int scale_waits = 0;
  int scale_holds = 0;
  int long_delays = 0;

  task automatic drive_scales(input int job);
    int first_soft = 0;
    for (int j = 0; j < job; j++) begin
      if (job_op[j] == OP_SOFT) first_soft += job_groups[j];
    end
    if (job_op[job] != OP_SOFT) return;
    for (int g = 0; g < job_groups[job]; g++) begin
      int delay;
      while (accepted <= g && !abort) @(negedge clk);
      if (abort) return;
      if (job_mode[job] == MODE_FAST) delay = $urandom_range(8);
      else if (g == 0 || $urandom_range(9) == 0) begin
        delay = 400 + $urandom_range(1600);
        long_delays++;
      end else if ($urandom_range(3) == 0) delay = 20 + $urandom_range(200);
      else delay = $urandom_range(20);
      repeat (delay) @(negedge clk);
      for (int layer = 0; layer < job_layers[job]; layer++) begin
        if (abort) return;
        sc_valid = 1'b1;
        sc_layer = layer[3:0];
        sc_sinr  = scales[(first_soft+g)*MAX_LAYERS+layer][15:0];
        while (!sc_ready && !abort) @(negedge clk);
        @(negedge clk);
        sc_valid = 1'b0;
        sc_layer = 4'($urandom);
        sc_sinr  = 16'($urandom);
        if (job_mode[job] != MODE_FAST && $urandom_range(3) == 0)
          repeat ($urandom_range(4)) @(negedge clk);
      end
    end
  endtask

  // Monitors, evaluated at the falling edge for the coming rising edge.
  // Blocking updates are safe there, half a cycle away from the edge the
  // design samples on.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (rst_n && !flush) begin
      if (grp_valid && grp_ready) accepted++;

      if (zf_take_valid) begin
        int r;
        r = int'(zf_take_slot);
        if (r != last_rd_slot || cycle != last_rd_cycle + 1)
          fail($sformatf("take of slot %0d not after its read", r));
        slot_owner[r] = -1;
        for (int k = 0; k < ZVEC_W / 32; k++) slot_data[r][k*32+:32] = $urandom;
      end

      if (zf_rd_en) begin
        int r;
        int g;
        r = int'(zf_rd_slot);
        if (r == 0) begin
          g = job_first_group[cur_job] + launched;
          if (launched > 0 && job_mode[cur_job] == MODE_FAST) begin
            int gap;
            int want;
            gap  = cycle - last_launch_cycle[$];
            want = 16 * job_layers[cur_job];
            fast_groups++;
            fast_cycles += gap;
            job_gaps++;
            job_gap_cycles += gap;
            if (gap != want) fast_bad++;
          end
          last_launch_cycle.push_back(cycle);
          launched++;
        end else begin
          g = job_first_group[cur_job] + launched - 1;
          if (r != last_rd_slot + 1 || cycle != last_rd_cycle + 1) begin
            fail($sformatf("slot %0d read out of order (last %0d)", r, last_rd_slot));
          end
        end
        if (launched > accepted) fail("group read before it was accepted");
        if (slot_owner[r] != g) begin
          fail($sformatf("slot %0d read for group %0d but it holds group %0d", r, g, slot_owner[r]
               ));
        end
        last_rd_slot  = r;
        last_rd_cycle = cycle;
      end

      if (sc_ready && cfg_op != 4'(OP_SOFT)) fail("sc_ready high outside SOFT");
      if (sc_valid && sc_ready) scales_taken++;
      if (sc_valid && !sc_ready) scale_holds++;
      if (dut.u_reorder.cfg_soft && dut.u_reorder.busy_reg[dut.u_reorder.out_half_reg] &&
          !dut.u_reorder.scaled_reg[dut.u_reorder.out_half_reg] &&
          5'(dut.u_reorder.out_slot_reg) < dut.u_reorder.ready_reg[dut.u_reorder.out_half_reg])
        scale_waits++;

      if (coef_rd_en && !set_held[coef_rd_set])
        fail($sformatf("read of set %0d while not held", coef_rd_set));

      if (set_release) begin
        int s;
        int p;
        s = int'(set_release_set);
        p = set_prb[s];
        if (!set_held[s]) begin
          fail($sformatf("release of set %0d that is not held", s));
        end else if (accepted <= prb_last_group[p] - job_first_group[cur_job]) begin
          fail($sformatf("set %0d released before the last group of its PRB was accepted", s));
        end
        set_held[s] = 1'b0;
        releases++;
        garbage_set(s);
      end
    end
  end

  // Estimate checker with random stalls
  always @(negedge clk) begin
    if (!rst_n || flush) begin
      est_ready = 1'b0;
    end else begin
      if (cur_job >= 0 && job_mode[cur_job] != MODE_STALL) est_ready = 1'b1;
      else est_ready = ($urandom_range(99) >= 35);
      if (est_valid && est_ready) begin
        if (out_idx >= job_est_end[cur_job]) begin
          fail("estimate past the end of the job");
        end else if (est_re != exp_re[out_idx][11:0] || est_im != exp_im[out_idx][11:0] ||
                     est_qam != exp_qam[out_idx][1:0] || est_sinr != exp_sinr[out_idx][15:0] ||
                     est_zero != exp_zero[out_idx][0] || est_last != exp_last[out_idx][0]) begin
          fail($sformatf(
               "estimate %0d: got %03x %03x q%0d s%0d z%0d l%0d, want %03x %03x q%0d s%0d z%0d l%0d",
               out_idx,
               est_re,
               est_im,
               est_qam,
               est_sinr,
               est_zero,
               est_last,
               exp_re[out_idx],
               exp_im[out_idx],
               exp_qam[out_idx],
               exp_sinr[out_idx],
               exp_zero[out_idx],
               exp_last[out_idx]
               ));
        end
        out_idx++;
        checked++;
        last_progress = cycle;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL %s: cycle limit reached at %0d", NAME, cycle);
      $fatal(1);
    end
    if (cur_job >= 0 && cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL %s: no estimate for %0d cycles (job %0d, %0d of %0d)", NAME, STALL_LIMIT,
               cur_job, out_idx, job_est_end[cur_job]);
      $fatal(1);
    end
  end

  // Queue reset in the middle of a job: everything in flight is dropped
  task automatic flush_job(input int job);
    int target = job_first_group[job] + 3;
    while (accepted < target - job_first_group[job]) @(negedge clk);
    repeat (40 + $urandom_range(30)) @(negedge clk);
    abort = 1'b1;
    flush = 1'b1;
    grp_valid = 1'b0;
    sc_valid = 1'b0;
    repeat (2) begin
      @(negedge clk);
      if (est_valid || grp_ready || sc_ready)
        fail("est_valid, grp_ready or sc_ready high during flush");
    end
    repeat (3) @(negedge clk);
    flush = 1'b0;
    reset_model();
    repeat (200) begin
      @(negedge clk);
      if (est_valid || zf_rd_en || coef_rd_en || set_release || zf_take_valid)
        fail("activity after flush");
    end
    $display("tb_sic: flushed job %0d after %0d of %0d estimates", job,
             out_idx - (job > 0 ? job_est_end[job-1] : 0),
             job_est_end[job] - (job > 0 ? job_est_end[job-1] : 0));
    out_idx = job_est_end[job];
  endtask

  initial begin
    string build_dir;
    int job_releases;
    int job_scales;
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    rst_n = 1'b0;
    flush = 1'b0;
    grp_valid = 1'b0;
    grp_count = '0;
    grp_set = 1'b0;
    grp_prb_last = 1'b0;
    sc_valid = 1'b0;
    sc_layer = '0;
    sc_sinr = '0;
    cfg_op = 4'd0;
    cfg_layers = 5'd1;
    est_ready = 1'b0;
    reset_model();
    load_vectors({build_dir, "/sic_vectors.txt"});
    if (errors != 0) begin
      $display("FAIL %s: %s", NAME, fail_reason);
      $fatal(1);
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int job = 0; job < job_op.size(); job++) begin
      // Configuration changes only while the unit is idle
      repeat (4) @(negedge clk);
      cur_job = job;
      accepted = 0;
      launched = 0;
      abort = 1'b0;
      last_launch_cycle.delete();
      job_gaps = 0;
      job_gap_cycles = 0;
      job_releases = releases;
      job_scales = scales_taken;
      cfg_op = job_op[job][3:0];
      cfg_layers = job_layers[job][4:0];
      last_progress = cycle;
      @(negedge clk);
      if (job_mode[job] == MODE_FLUSH) begin
        fork
          load_sets(job);
          write_z(job);
          issue_groups(job);
          drive_scales(job);
          flush_job(job);
        join
      end else begin
        fork
          load_sets(job);
          write_z(job);
          issue_groups(job);
          drive_scales(job);
        join
        while (out_idx < job_est_end[job]) @(negedge clk);
        repeat (30) @(negedge clk);
        if (releases - job_releases != job_prbs[job]) begin
          fail($sformatf(
               "job %0d: %0d set releases for %0d PRBs", job, releases - job_releases, job_prbs[job]
               ));
        end
        if (job_mode[job] == MODE_FAST) begin
          $display(
              "tb_sic: job %0d, %0d layers: %0d back-to-back group starts, %0d cycles per group",
              job, job_layers[job], job_gaps, job_gaps > 0 ? job_gap_cycles / job_gaps : 0);
        end
        if (scales_taken - job_scales != (job_op[job] == OP_SOFT ? job_groups[job] * job_layers[job] : 0)) begin
          fail($sformatf("job %0d: %0d scales taken", job, scales_taken - job_scales));
        end
        if (set_held[0] || set_held[1])
          fail($sformatf("job %0d: a set is still held at the end", job));
        if (accepted != job_groups[job] || launched != job_groups[job]) begin
          fail($sformatf(
               "job %0d: %0d groups accepted, %0d started, %0d issued",
               job,
               accepted,
               launched,
               job_groups[job]
               ));
        end
      end
      if (errors != 0) break;
    end

    repeat (20) @(negedge clk);
    if (fast_groups == 0) fail("no back-to-back groups measured");
    $display("tb_sic: %0d estimates checked, %0d dropped by the flush, %0d set releases", checked,
             exp_re.size() - checked, releases);
    $display("tb_sic: fast jobs %0d group starts, %0d cycles in all, %0d not at 16 x layers",
             fast_groups, fast_cycles, fast_bad);
    $display(
        "tb_sic: %0d scales taken for %0d SOFT groups, %0d long scale delays, %0d cycles a slot waited for its scales, %0d cycles a scale waited at the port",
        scales_taken, soft_groups, long_delays, scale_waits, scale_holds);
    if (soft_groups != 0 && (scale_waits == 0 || long_delays == 0))
      fail("no estimate ever waited for its group's scales");
    if (soft_groups != 0 && scale_holds == 0) fail("no scale ever waited for its group's launch");
    if (fast_bad != 0)
      fail("a group in a fast job did not start 16 x layers cycles after the one before");
    if (errors == 0 && out_idx == exp_re.size()) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      if (errors == 0) fail_reason = "not every estimate was seen";
      $display("FAIL %s: %s", NAME, fail_reason);
      $fatal(1);
    end
  end

endmodule
