// gsic_sched with behavioural stand-ins for gsic_rd, gsic_array, the inverse
// engine, gsic_sic, gsic_soft, gsic_llr and gsic_wr. The stand-ins run on the falling
// edge, so every handshake they see is the one the scheduler sees at the
// next rising edge. In SOFT gsic_rd reads each PRB's estimate into a free
// vbar set and gsic_soft reports the set full some time after it lands.
module tb_sched;

  localparam int MAX_LAYERS = 16;
  localparam int CREDITS = 24;
  localparam longint WATCHDOG = 100000;
  localparam longint RATED_BUDGET = 192000;
  // Extra delay of a set release that gsic_sic holds back, three times
  // that for gsic_soft, which otherwise releases long before gsic_sic
  localparam longint HOLD_CYCLES = 600;

  localparam logic [1:0] OPK_GRAM_LOAD = 2'd0;
  localparam logic [1:0] OPK_GRAM = 2'd1;
  localparam logic [1:0] OPK_GRAM_DIAG = 2'd2;
  localparam logic [1:0] OPK_Z = 2'd3;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_ERR_RD = 4'd3;
  localparam logic [3:0] ST_ERR_WR = 4'd4;

  typedef struct {
    string note;
    int layers;
    int nsym;
    int prb_first;
    int prb_count;
    int h_err_prb;
    int y_err_re;
    bit y_err_hold;
    bit wr_err;
    bit ideal;
    int inv_delay;
    int flush_at;
    bit rated;
    int op;
    bit hold;
    int short_cut;
    int est_delay;
  } job_t;

  typedef struct {
    int count;
    int set;
    int last;
  } group_t;

  typedef struct {
    longint due;
    bit is_z;
    int slot;
    bit last;
    bit gram_last;
  } result_t;

  typedef struct {
    int prb;
    longint due;
  } fetch_t;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  bit clk = 0;
  always #1 clk = ~clk;
  bit rst_n = 0;
  bit flush = 0;

  logic job_start = 0;
  logic [3:0] cfg_op = 0;
  logic [4:0] cfg_layers = 1;
  logic [8:0] cfg_prb_first = 0;
  logic [8:0] cfg_prb_count = 1;
  logic [3:0] cfg_nsym = 1;
  wire job_done;
  wire [3:0] job_status;
  wire [15:0] job_re_count;
  wire [8:0] job_fail_prb;
  wire [1:0] h_bank_free;
  logic h_fill_start = 0;
  logic h_fill_bank = 0;
  logic h_land_valid = 0;
  logic h_land_bank = 0;
  logic h_land_err = 0;
  wire [1:0] vbar_free;
  logic est_fill_start = 0;
  logic est_fill_set = 0;
  logic vbar_full = 0;
  logic vbar_full_set = 0;
  wire vbar_release;
  wire vbar_release_set;
  // The stand-ins drive these at the falling edge, and the sequence clears
  // them between jobs
  /* verilator lint_off MULTIDRIVEN */
  logic rd_cut_valid = 0;
  logic [15:0] rd_cut_re = 0;
  logic [8:0] rd_cut_prb = 0;
  logic rd_done = 0;
  /* verilator lint_on MULTIDRIVEN */
  wire arr_op_valid;
  logic arr_op_ready = 0;
  wire [1:0] arr_op_kind;
  wire arr_op_bank;
  wire [3:0] arr_op_col;
  wire [3:0] arr_op_i;
  wire [3:0] arr_op_j;
  wire arr_op_pop;
  wire arr_op_par;
  wire arr_op_last;
  logic arr_gram_done = 0;
  logic arr_z_re_done = 0;
  logic [3:0] arr_z_re_slot = 0;
  wire perm_rd_set;
  logic [63:0] perm_rd_layer;
  wire inv_start;
  wire inv_set;
  logic inv_done = 0;
  logic zf_take_valid = 0;
  logic [3:0] zf_take_slot = 0;
  wire grp_valid;
  logic grp_ready = 0;
  wire [4:0] grp_count;
  wire grp_set;
  wire grp_prb_last;
  logic set_release = 0;
  logic set_release_set = 0;
  logic soft_set_release = 0;
  logic soft_idle = 1;
  logic llr_re_done = 0;
  wire llr_end;
  logic wr_done = 0;
  /* verilator lint_off MULTIDRIVEN */
  logic wr_err = 0;
  /* verilator lint_on MULTIDRIVEN */

  gsic_sched #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .job_start       (job_start),
      .cfg_op          (cfg_op),
      .cfg_layers      (cfg_layers),
      .cfg_prb_first   (cfg_prb_first),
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
      .wr_err          (wr_err)
  );

  // Current job and its derived sizes
  job_t job;
  bit running = 0;
  int re_per_prb;
  int total_re;
  longint cycle = 0;
  longint job_t0;
  longint last_progress;

  function automatic int first_re(int prb);
    return prb * re_per_prb;
  endfunction

  task automatic fail(string msg);
    $display("FAIL tb_sched: %s (job %s, cycle %0d)", msg, job.note, cycle);
    $fatal(1);
  endtask

  // Detection order of each set, as gsic_order would leave it in gsic_buf
  logic [3:0] perm_set[2][16];
  int perm_prb[int][16];
  always_comb begin
    for (int s = 0; s < 16; s++) perm_rd_layer[s*4+:4] = perm_set[perm_rd_set][s];
  end

  // vbar sets: the PRB each holds, the estimates in flight to gsic_soft and
  // the loads it is forming, and when each PRB's set filled and its Gram
  // started
  int est_next;
  int vbar_prb[2];
  bit vbar_released[int];
  fetch_t est_land_q[$];
  fetch_t est_full_q[$];
  longint full_at[int];
  int grams_held;
  bit prologue_held;
  int vbar_refills;
  int vbar_dropped;

  // rd stand-in state
  int h_next;
  fetch_t h_q[$];
  int bank_prb[2];
  bit bank_err[2];
  int y_avail;
  int y_popped;
  int cut;
  bit y_err_done;
  int y_hold_wait;
  int pops_dropped;

  // array stand-in state
  result_t res_q[$];
  result_t done_q[$];
  int inflight;
  bit [15:0] slot_open;
  bit [15:0] slot_full;

  // Expected op stream position
  int exp_z_re;
  int exp_z_pos;
  int gram_prb;
  int gram_step;
  int gram_i;
  int gram_j;
  bit in_gram;
  bit z_mid_re;

  // engine, sic, llr and wr stand-ins
  bit inv_busy;
  longint inv_due;
  bit inv_target;
  int inv_prb;
  int gram_done_prb;
  bit sic_busy;
  longint sic_free_at;
  int sic_set_groups[2];
  bit set_filled[2];
  longint take_at[$];
  int take_slot[$];
  longint rel_at[$];
  int rel_set[$];
  int rel_prb;
  longint soft_rel_at[$];
  int soft_rel_set[$];
  bit soft_owed[2];
  longint soft_busy_until;
  bit set_freed_by_soft[2];
  int refills_after_sic;
  int refills_after_soft;
  int z_done_res;
  longint last_z_done_at;
  bit grp_shown;
  bit grp_shown_taken;
  int short_groups;
  int short_delay_max;
  int llr_pending;
  longint llr_next_at;
  int llr_count;
  longint wr_due;
  bit wr_pending;
  group_t groups[$];
  int llr_end_count;
  bit job_done_seen;
  logic [3:0] seen_status;
  int seen_re_count;
  int seen_fail_prb;

  task automatic clear_stand_ins();
    est_next = 0;
    vbar_prb = '{-1, -1};
    vbar_released.delete();
    est_land_q.delete();
    est_full_q.delete();
    full_at.delete();
    grams_held = 0;
    prologue_held = 0;
    vbar_refills = 0;
    vbar_dropped = 0;
    h_q.delete();
    res_q.delete();
    done_q.delete();
    take_at.delete();
    take_slot.delete();
    groups.delete();
    h_next = 0;
    bank_prb = '{-1, -1};
    bank_err = '{0, 0};
    y_avail = 0;
    y_popped = 0;
    cut = 1 << 30;
    y_err_done = 0;
    y_hold_wait = 0;
    pops_dropped = 0;
    inflight = 0;
    slot_open = '1;
    slot_full = '0;
    exp_z_re = 0;
    exp_z_pos = 0;
    gram_prb = 0;
    gram_step = 0;
    in_gram = 0;
    z_mid_re = 0;
    inv_busy = 0;
    inv_prb = 0;
    gram_done_prb = 0;
    sic_busy = 0;
    sic_set_groups = '{0, 0};
    set_filled = '{0, 0};
    rel_at.delete();
    rel_set.delete();
    rel_prb = 0;
    soft_rel_at.delete();
    soft_rel_set.delete();
    soft_owed = '{0, 0};
    soft_busy_until = 0;
    set_freed_by_soft = '{0, 0};
    refills_after_sic = 0;
    refills_after_soft = 0;
    z_done_res = 0;
    last_z_done_at = -100;
    grp_shown = 0;
    grp_shown_taken = 0;
    short_groups = 0;
    short_delay_max = 0;
    llr_pending = 0;
    llr_count = 0;
    wr_pending = 0;
    llr_end_count = 0;
    job_done_seen = 0;
    rd_cut_valid <= 0;
    rd_done <= 0;
    wr_err <= 0;
  endtask

  function automatic bit chance(int pct);
    return job.ideal || ($urandom_range(99) < pct);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Everything the stand-ins do happens here, one falling edge per cycle
  always @(negedge clk) begin
    h_fill_start <= 0;
    h_land_valid <= 0;
    est_fill_start <= 0;
    vbar_full <= 0;
    arr_gram_done <= 0;
    arr_z_re_done <= 0;
    inv_done <= 0;
    zf_take_valid <= 0;
    set_release <= 0;
    soft_set_release <= 0;
    llr_re_done <= 0;
    wr_done <= 0;
    if (running && rst_n && !flush) begin
      stand_in_rd();
      stand_in_estimate();
      stand_in_array();
      stand_in_engine();
      check_short_group();
      stand_in_sic();
      stand_in_soft();
      stand_in_llr_wr();
      if (cycle - last_progress > WATCHDOG) fail("no progress (watchdog)");
    end
  end

  // gsic_rd: H into the bank of the PRB's parity while it is free, y by lead
  // behind the H of its PRB, and the error cut with the lowest cut winning
  task automatic stand_in_rd();
    int latency = job.ideal ? 100 + 2 * job.layers : 100 + 2 * job.layers + $urandom_range(60);
    int window = job.ideal ? 40 : 24;
    if (h_next < job.prb_count && first_re(h_next) < cut && h_bank_free[h_next%2]) begin
      h_fill_start <= 1;
      h_fill_bank  <= h_next[0];
      h_q.push_back('{prb: h_next, due: cycle + longint'(latency)});
      h_next++;
    end
    if (h_q.size() != 0 && h_q[0].due <= cycle) begin
      fetch_t f = h_q.pop_front();
      bit err = (f.prb == job.h_err_prb);
      h_land_valid <= 1;
      h_land_bank  <= f.prb[0];
      h_land_err   <= err;
      bank_prb[f.prb%2] = f.prb;
      bank_err[f.prb%2] = err;
      if (err && first_re(f.prb) < cut) set_cut(first_re(f.prb));
    end
    if (y_avail < total_re && y_avail < cut && (y_avail / re_per_prb) < h_next &&
        y_avail - y_popped < window && y_avail != job.short_cut && chance(
            70
        )) begin
      if (y_avail == job.y_err_re && !y_err_done) begin
        if (!job.y_err_hold) begin
          y_err_done = 1;
          set_cut(y_avail);
        end
      end else begin
        y_avail++;
      end
    end
    // A held y error lands only after the pop of its RE has waited for it
    if (job.y_err_hold && !y_err_done && y_avail == job.y_err_re && y_popped == y_avail &&
        arr_op_valid && arr_op_kind == OPK_Z && arr_op_pop) begin
      y_hold_wait++;
      if (y_hold_wait == 4) begin
        y_err_done = 1;
        set_cut(y_avail);
      end
    end
    if (!rd_done && h_q.size() == 0 && (h_next == job.prb_count || first_re(
            h_next
        ) >= cut) && (y_avail == total_re || y_avail >= cut) && est_land_q.size() == 0 &&
            (cfg_op != 4'd2 || est_next == job.prb_count || first_re(
            est_next
        ) >= cut))
      rd_done <= 1;
  endtask

  // gsic_rd's estimate reads, in PRB order, each into the free vbar set of
  // its parity and only before the cut, and gsic_soft forming the loads of
  // each one after its beats have landed. gsic_soft drops an estimate whose
  // PRB the cut has reached. The read takes a set as soon as it is offered,
  // so a set offered early would be refilled at once.
  task automatic stand_in_estimate();
    int latency = job.ideal ? 100 : 80 + $urandom_range(60);
    for (int s = 0; s < 2; s++) begin
      if (vbar_free[s] && vbar_prb[s] >= 0 && !vbar_released.exists(vbar_prb[s]))
        fail($sformatf("vbar set %0d free while PRB %0d still owns it", s, vbar_prb[s]));
    end
    if (cfg_op != 4'd2 && (vbar_free != 2'b00 || vbar_release))
      fail("vbar set handoff outside SOFT");
    if (cfg_op == 4'd2 && est_next < job.prb_count && first_re(
            est_next
        ) < cut && vbar_free[est_next%2] && chance(
            80
        )) begin
      if (vbar_prb[est_next%2] >= 0 && !vbar_released.exists(vbar_prb[est_next%2]))
        fail($sformatf(
             "estimate of PRB %0d into set %0d before PRB %0d released it",
             est_next,
             est_next % 2,
             vbar_prb[est_next%2]
             ));
      if (est_next >= 2) vbar_refills++;
      est_fill_start <= 1;
      est_fill_set   <= est_next[0];
      vbar_prb[est_next%2] = est_next;
      est_land_q.push_back('{prb: est_next, due: cycle + longint'(latency)});
      est_next++;
    end
    if (est_land_q.size() != 0 && est_land_q[0].due <= cycle) begin
      fetch_t f = est_land_q.pop_front();
      f.due = cycle + longint'(4 * job.layers) + longint'(job.est_delay) +
          longint'(int'(job.ideal ? 0 : $urandom_range(40)));
      est_full_q.push_back(f);
    end
    if (est_full_q.size() != 0 && est_full_q[0].due <= cycle) begin
      fetch_t f = est_full_q.pop_front();
      if (first_re(f.prb) >= cut) begin
        vbar_dropped++;
      end else begin
        vbar_full <= 1;
        vbar_full_set <= f.prb[0];
        full_at[f.prb] = cycle;
      end
    end
  endtask

  task automatic set_cut(int re);
    cut = re;
    rd_cut_valid <= 1;
    rd_cut_re <= 16'(re);
    rd_cut_prb <= 9'(job.prb_first + re / re_per_prb);
  endtask

  // gsic_array: random op stalls, pops wait for y, results in order after a
  // latency, and a z result waits until the sic has taken its slot. The y
  // stream ends at the cut, and a pop that meets that end is taken and
  // dropped.
  task automatic stand_in_array();
    bit ready;
    bit is_pop = (arr_op_kind == OPK_Z) && arr_op_pop;
    bit y_end = y_popped >= cut;
    ready = chance(85) && (inflight < CREDITS) && !(is_pop && y_popped >= y_avail && !y_end);
    arr_op_ready <= ready;
    if (arr_op_valid && ready && is_pop && y_end) begin
      if (exp_z_re != cut || exp_z_pos != 0 || int'(arr_op_i) != (cut % re_per_prb) % 16)
        fail($sformatf(
             "pop at slot %0d taken at the cut %0d, expected RE %0d position %0d",
             arr_op_i,
             cut,
             exp_z_re,
             exp_z_pos
             ));
      pops_dropped++;
      last_progress = cycle;
    end else if (arr_op_valid && ready) begin
      check_op();
      inflight++;
      if (is_pop) y_popped++;
      res_q.push_back('{due: cycle + longint'(int'(job.ideal ? 8 : 8 + $urandom_range(6))),
                      is_z: (arr_op_kind == OPK_Z), slot: int'(arr_op_i), last: arr_op_last,
                      gram_last: (arr_op_kind != OPK_Z) && arr_op_last});
      last_progress = cycle;
    end
    // The head of the output FIFO frees its credit, and the write with its
    // done pulse follows two normalizer stages later
    if (res_q.size() != 0 && res_q[0].due <= cycle && !(res_q[0].is_z && !slot_open[res_q[0].slot])) begin
      result_t r = res_q.pop_front();
      inflight--;
      if (r.is_z && r.last) slot_open[r.slot] = 0;
      r.due = cycle + 2;
      done_q.push_back(r);
    end
    if (done_q.size() != 0 && done_q[0].due <= cycle) begin
      result_t r = done_q.pop_front();
      if (r.is_z && r.last) begin
        if (slot_full[r.slot]) fail($sformatf("slot %0d filled again before its take", r.slot));
        arr_z_re_done <= 1;
        arr_z_re_slot <= 4'(r.slot);
        slot_full[r.slot] = 1;
        last_z_done_at = cycle;
        z_done_res++;
        // A cut right after the z_re_done of the RE before it
        if (z_done_res == job.short_cut && cut > job.short_cut) set_cut(job.short_cut);
      end
      if (r.gram_last) arr_gram_done <= 1;
    end
  endtask

  // The op the scheduler hands over must be the next one of the exact
  // schedule: Gram(q) whole at an RE boundary, z in RE order with columns
  // from pi of its PRB, and every op on the bank that holds its PRB
  task automatic check_op();
    int q;
    if (arr_op_kind == OPK_Z) begin
      int rp;
      if (in_gram) fail("z op inside a Gram");
      if (exp_z_re >= total_re || exp_z_re >= cut)
        fail($sformatf("z op for RE %0d at or past the cut %0d", exp_z_re, cut));
      q  = exp_z_re / re_per_prb;
      rp = exp_z_re % re_per_prb;
      if (!perm_prb.exists(q)) fail($sformatf("z op of PRB %0d before its coefficient set", q));
      if (arr_op_bank != q[0] || arr_op_par != q[0] || int'(arr_op_col) != perm_prb[q][exp_z_pos] ||
          arr_op_i != 4'(rp % 16) || arr_op_j != 4'(exp_z_pos) || arr_op_pop != (exp_z_pos == 0) ||
          arr_op_last != (exp_z_pos == job.layers - 1))
        fail($sformatf(
             "z op RE %0d pos %0d: got bank %0d par %0d col %0d slot %0d pos %0d pop %0d last %0d, expected col %0d slot %0d",
             exp_z_re,
             exp_z_pos,
             arr_op_bank,
             arr_op_par,
             arr_op_col,
             arr_op_i,
             arr_op_j,
             arr_op_pop,
             arr_op_last,
             perm_prb[q][exp_z_pos],
             rp % 16
             ));
      if (bank_prb[q%2] != q)
        fail($sformatf("z op of PRB %0d on a bank holding PRB %0d", q, bank_prb[q%2]));
      z_mid_re = (exp_z_pos != job.layers - 1);
      if (exp_z_pos == job.layers - 1) begin
        exp_z_pos = 0;
        exp_z_re++;
      end else begin
        exp_z_pos++;
      end
    end else begin
      logic [1:0] kind;
      int col, oi, oj;
      bit last;
      if (!in_gram) begin
        if (z_mid_re) fail("Gram started inside an RE");
        in_gram = 1;
        gram_step = 0;
        gram_i = 0;
        gram_j = 0;
        if (gram_prb >= job.prb_count) fail("Gram past the last PRB");
        if (bank_prb[gram_prb%2] != gram_prb || bank_err[gram_prb%2])
          fail($sformatf(
               "Gram of PRB %0d on a bank holding PRB %0d (err %0d)",
               gram_prb,
               bank_prb[gram_prb%2],
               bank_err[gram_prb%2]
               ));
        if (first_re(gram_prb) >= cut) fail($sformatf("Gram of PRB %0d past the cut", gram_prb));
        if (cfg_op == 4'd2) begin
          if (!full_at.exists(gram_prb))
            fail($sformatf("Gram of PRB %0d before its vbar set was full", gram_prb));
          else if (cycle - full_at[gram_prb] <= longint'(job.layers) + 64'd8) begin
            grams_held++;
            if (gram_prb == 0) prologue_held = 1;
          end
        end
      end
      q = gram_prb;
      // Expected op at this step: diagonal, then a load and the rows above
      if (gram_step < job.layers) begin
        kind = OPK_GRAM_DIAG;
        col  = gram_step;
        oi   = gram_step;
        oj   = gram_step;
      end else if (gram_i == gram_j) begin
        kind = OPK_GRAM_LOAD;
        col  = gram_j;
        oi   = gram_j;
        oj   = gram_j;
      end else begin
        kind = OPK_GRAM;
        col  = gram_i;
        oi   = gram_i;
        oj   = gram_j;
      end
      last = (job.layers == 1) ? (gram_step == 0) : (kind == OPK_GRAM && gram_j == job.layers - 1 &&
                                                     gram_i == gram_j - 1);
      if (arr_op_kind != kind || arr_op_col != 4'(col) || arr_op_i != 4'(oi) || arr_op_j != 4'(oj) ||
          arr_op_bank != q[0] || arr_op_par != q[0] || arr_op_pop || arr_op_last != last)
        fail($sformatf(
             "Gram PRB %0d step %0d: got kind %0d col %0d i %0d j %0d last %0d, expected kind %0d col %0d i %0d j %0d last %0d",
             q,
             gram_step,
             arr_op_kind,
             arr_op_col,
             arr_op_i,
             arr_op_j,
             arr_op_last,
             kind,
             col,
             oi,
             oj,
             last
             ));
      gram_step++;
      if (gram_step == job.layers) begin
        gram_j = 1;
        gram_i = 1;
      end else if (gram_step > job.layers) begin
        if (kind == OPK_GRAM_LOAD) gram_i = 0;
        else if (gram_i == gram_j - 1) begin
          gram_j++;
          gram_i = gram_j;
        end else gram_i++;
      end
      if (last) begin
        in_gram = 0;
        gram_prb++;
      end
    end
  endtask

  // Inverse engine: inv_start after gram_done, into a set the sic has let go
  task automatic stand_in_engine();
    if (arr_gram_done) gram_done_prb++;
    if (inv_start) begin
      if (inv_busy) fail("inv_start while the engine is busy");
      if (inv_prb >= gram_done_prb) fail("inv_start before its Gram was done");
      if (inv_set != inv_prb[0]) fail($sformatf("inv_set %0d for PRB %0d", inv_set, inv_prb));
      if (set_filled[inv_set] || sic_set_groups[inv_set] != 0)
        fail($sformatf("set %0d refilled before the sic released it", inv_set));
      if (soft_owed[inv_set])
        fail($sformatf("set %0d refilled before gsic_soft released it", inv_set));
      if (inv_prb >= 2) begin
        if (set_freed_by_soft[inv_set]) refills_after_soft++;
        else refills_after_sic++;
      end
      inv_busy = 1;
      inv_target = inv_set;
      inv_due = cycle +
          longint'(int'(job.ideal ? job.inv_delay : 20 + $urandom_range(job.inv_delay)));
    end else if (inv_busy && inv_due <= cycle) begin
      int used[$];
      inv_busy = 0;
      inv_done <= 1;
      if (cfg_op == 4'd2) vbar_released[inv_prb] = 1;
      set_filled[inv_target] = 1;
      // A permutation of the used layers, the identity with ideal stand-ins
      for (int s = 0; s < job.layers; s++) used.push_back(s);
      if (!job.ideal) used.shuffle();
      for (int s = 0; s < 16; s++) begin
        perm_set[inv_target][s] = 4'(s < job.layers ? used[s] : 0);
        perm_prb[inv_prb][s] = s < job.layers ? used[s] : 0;
      end
      inv_prb++;
      last_progress = cycle;
    end
  endtask

  // gsic_sic: a group is complete when offered, its first pass takes slot r
  // in its cycle r, and the passes hold the sic for 16 cycles per layer
  task automatic stand_in_sic();
    bit ready;
    if (rel_at.size() != 0 && rel_at[0] <= cycle) begin
      // A set index is an int used through its low bit
      /* verilator lint_off UNUSEDSIGNAL */
      int set = rel_set.pop_front();
      /* verilator lint_on UNUSEDSIGNAL */
      void'(rel_at.pop_front());
      set_release <= 1;
      set_release_set <= set[0];
      sic_set_groups[set] = 0;
      set_filled[set] = 0;
      if (!soft_owed[set]) begin
        set_freed_by_soft[set] = 0;
      end
    end
    if (sic_busy && sic_free_at <= cycle) sic_busy = 0;
    ready = !sic_busy && chance(80);
    grp_ready <= ready;
    grp_shown_taken = grp_valid && ready;
    if (grp_valid && ready) begin
      group_t g = '{count: int'(grp_count), set: int'(grp_set), last: int'(grp_prb_last)};
      if (grp_count == 0 || grp_count > 16) fail($sformatf("group of %0d REs", grp_count));
      for (int r = 0; r < grp_count; r++)
      if (!slot_full[r]) fail($sformatf("group offered before slot %0d was full", r));
      for (int r = 0; r < grp_count; r++) begin
        take_at.push_back(cycle + 2 + longint'(r));
        take_slot.push_back(r);
      end
      groups.push_back(g);
      sic_set_groups[grp_set]++;
      // Now and then a slow group or a late release, so that the set and
      // slot handoffs are exercised with the sic behind the array
      sic_busy = 1;
      sic_free_at = cycle + longint'(16 * job.layers) +
          longint'(int'(chance(90) ? 0 : $urandom_range(150)));
      llr_pending += int'(grp_count);
      if (grp_prb_last) begin
        // With hold, gsic_sic holds back the release of even PRBs and
        // gsic_soft that of odd ones
        longint at = sic_free_at + longint'(int'(chance(70) ? 0 : $urandom_range(400)));
        longint soft_at = cycle + 1 + longint'(int'(chance(70) ? 0 : $urandom_range(300)));
        if (job.hold && rel_prb % 2 == 0) at += HOLD_CYCLES;
        if (job.hold && rel_prb % 2 == 1) soft_at += 3 * HOLD_CYCLES;
        if (rel_at.size() != 0 && rel_at[$] > at) at = rel_at[$];
        if (soft_rel_at.size() != 0 && soft_rel_at[$] > soft_at) soft_at = soft_rel_at[$];
        rel_at.push_back(at);
        rel_set.push_back(int'(grp_set));
        soft_rel_at.push_back(soft_at);
        soft_rel_set.push_back(int'(grp_set));
        soft_owed[grp_set] = 1;
        rel_prb++;
      end
      last_progress = cycle;
    end
    if (take_at.size() != 0 && take_at[0] <= cycle) begin
      // A slot index is an int used through its low four bits
      /* verilator lint_off UNUSEDSIGNAL */
      int slot = take_slot.pop_front();
      /* verilator lint_on UNUSEDSIGNAL */
      void'(take_at.pop_front());
      zf_take_valid <= 1;
      zf_take_slot  <= 4'(slot);
      slot_full[slot] = 0;
      slot_open[slot] = 1;
    end
  endtask

  // gsic_soft: one release per PRB in set order, from one cycle after the
  // handoff of the PRB's last group, and busy for a while after it
  task automatic stand_in_soft();
    if (soft_rel_at.size() != 0 && soft_rel_at[0] <= cycle) begin
      // A set index is an int used through its low bit
      /* verilator lint_off UNUSEDSIGNAL */
      int set = soft_rel_set.pop_front();
      /* verilator lint_on UNUSEDSIGNAL */
      void'(soft_rel_at.pop_front());
      soft_set_release <= 1;
      soft_owed[set] = 0;
      if (!set_filled[set] && sic_set_groups[set] == 0) begin
        set_freed_by_soft[set] = 1;
      end
      soft_busy_until = cycle + longint'(int'(chance(80) ? 0 : $urandom_range(60)));
    end
    soft_idle <= (soft_rel_at.size() == 0) && (soft_busy_until <= cycle) && (est_land_q.size() == 0) &&
        (est_full_q.size() == 0);
  endtask

  // A group of one or two REs is shown at least four cycles after the last
  // z_re_done, that is loaded three cycles after it, and exactly then when
  // the group register is free
  task automatic check_short_group();
    bit fresh = grp_valid && (!grp_shown || grp_shown_taken);
    if (fresh && grp_count <= 2) begin
      int delay = int'(cycle - last_z_done_at);
      short_groups++;
      if (delay > short_delay_max) short_delay_max = delay;
      if (delay < 4)
        fail($sformatf("group of %0d REs shown %0d cycles after a z_re_done", grp_count, delay));
      if (job.short_cut >= 0 && delay != 4)
        fail($sformatf(
             "group of %0d REs shown %0d cycles after its last z_re_done, expected 4",
             grp_count,
             delay
             ));
    end
    grp_shown = grp_valid;
  endtask

  // gsic_llr at one (RE, layer) per cycle, and gsic_wr's write responses
  task automatic stand_in_llr_wr();
    if (llr_pending > 0 && llr_next_at <= cycle && chance(90)) begin
      llr_re_done <= 1;
      llr_pending--;
      llr_count++;
      llr_next_at   = cycle + longint'(job.layers);
      last_progress = cycle;
    end
    if (llr_end) begin
      llr_end_count++;
      if (!soft_idle || soft_rel_at.size() != 0 || rel_at.size() != 0)
        fail("llr_end before gsic_soft is idle and every set is released");
      if (llr_pending != 0 || llr_count != (cut < total_re ? cut : total_re))
        fail($sformatf("llr_end with %0d REs done and %0d pending", llr_count, llr_pending));
      wr_pending = 1;
      wr_due = cycle + longint'(int'(job.ideal ? 100 : 50 + $urandom_range(150)));
    end
    if (job.wr_err && llr_count > total_re / 2) wr_err <= 1;
    if (wr_pending && wr_due <= cycle) begin
      wr_pending = 0;
      wr_done <= 1;
    end
    if (job_done) begin
      job_done_seen = 1;
      seen_status   = job_status;
      seen_re_count = int'(job_re_count);
      seen_fail_prb = int'(job_fail_prb);
    end
  endtask

  // vbar_release comes with every SOFT inv_done, on the inverse's set, and
  // never otherwise
  always @(posedge clk) begin
    if (running && rst_n && !flush) begin
      if (vbar_release != (inv_done && cfg_op == 4'd2) || (vbar_release && vbar_release_set != inv_target))
        fail($sformatf(
             "vbar_release %0d set %0d with inv_done %0d of set %0d",
             vbar_release,
             vbar_release_set,
             inv_done,
             inv_target
             ));
    end
  end

  // Bank frees: every z op of the PRB in the bank has been handed over
  logic [1:0] free_prev;
  always @(negedge clk) begin
    if (running && rst_n && !flush) begin
      for (int b = 0; b < 2; b++) begin
        if (h_bank_free[b] && !free_prev[b] && bank_prb[b] >= 0) begin
          automatic int q = bank_prb[b];
          if (exp_z_re < first_re(q) + re_per_prb && first_re(q) < cut)
            fail($sformatf("bank %0d freed before the last z op of PRB %0d", b, q));
        end
      end
    end
    free_prev <= h_bank_free;
  end

  // Expected groups for the final cut
  task automatic check_job_end();
    group_t want[$];
    int limit = (cut < total_re) ? cut : total_re;
    for (int q = 0; q < job.prb_count && first_re(q) < limit; q++) begin
      int n = limit - first_re(q);
      if (n > re_per_prb) n = re_per_prb;
      for (int r = 0; r < n; r += 16) begin
        int c = (n - r > 16) ? 16 : n - r;
        want.push_back('{count: c, set: q % 2, last: int'(r + c == n)});
      end
    end
    if (want.size() != groups.size())
      fail($sformatf("%0d groups handed over, expected %0d", groups.size(), want.size()));
    foreach (want[n])
      if (want[n] != groups[n])
        fail($sformatf(
             "group %0d: count %0d set %0d last %0d, expected count %0d set %0d last %0d",
             n,
             groups[n].count,
             groups[n].set,
             groups[n].last,
             want[n].count,
             want[n].set,
             want[n].last
             ));
    if (exp_z_re != limit || exp_z_pos != 0)
      fail($sformatf("z ops stopped at RE %0d, expected %0d", exp_z_re, limit));
    if (llr_end_count != 1) fail($sformatf("llr_end pulsed %0d times", llr_end_count));
    if (pops_dropped > 1 || (job.y_err_hold && pops_dropped != 1))
      fail($sformatf("%0d pops dropped at the cut", pops_dropped));
    if (job.short_cut >= 0 && short_groups == 0) fail("no group of one or two REs");
    if (cut < total_re) begin
      if (seen_status != ST_ERR_RD || seen_re_count != cut || seen_fail_prb != job.prb_first + cut / re_per_prb)
        fail($sformatf(
             "completion status %0d REs %0d PRB %0d, expected ERR_RD %0d PRB %0d",
             seen_status,
             seen_re_count,
             seen_fail_prb,
             cut,
             job.prb_first + cut / re_per_prb
             ));
    end else begin
      if (seen_status != (job.wr_err ? ST_ERR_WR : ST_OK) || seen_re_count != total_re || seen_fail_prb != 0)
        fail($sformatf(
             "completion status %0d REs %0d PRB %0d, expected %0d %0d 0",
             seen_status,
             seen_re_count,
             seen_fail_prb,
             job.wr_err ? ST_ERR_WR : ST_OK,
             total_re
             ));
    end
  endtask

  longint last_cycles;

  task automatic run_job(job_t j);
    longint cycles;
    job = j;
    re_per_prb = 12 * j.nsym;
    total_re = re_per_prb * j.prb_count;
    clear_stand_ins();
    perm_prb.delete();
    cfg_layers <= 5'(j.layers);
    cfg_nsym <= 4'(j.nsym);
    cfg_prb_first <= 9'(j.prb_first);
    cfg_prb_count <= 9'(j.prb_count);
    cfg_op <= 4'((j.op >= 0) ? j.op : $urandom_range(2));
    @(posedge clk);
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    job_t0 = cycle;
    last_progress = cycle;
    running = 1;
    if (j.flush_at >= 0) begin
      repeat (j.flush_at) @(posedge clk);
      flush <= 1;
      @(posedge clk);
      repeat (5) begin
        @(posedge clk);
        if (arr_op_valid || grp_valid || inv_start || llr_end || job_done || h_bank_free != 0)
          fail("scheduler active during flush");
      end
      flush <= 0;
      running = 0;
      @(posedge clk);
      $display("tb_sched: %-22s flushed after %0d cycles", j.note, j.flush_at);
      return;
    end
    while (!job_done_seen) @(posedge clk);
    cycles  = cycle - job_t0;
    running = 0;
    check_job_end();
    $display(
        "tb_sched: %-22s %0dx%0d %3d PRB nsym %2d: %6d REs, status %0d, %0d cycles, %0d pop dropped",
        j.note, 64, j.layers, j.prb_count, j.nsym, seen_re_count, seen_status, cycles,
        pops_dropped);
    if (j.hold || j.short_cut >= 0)
      $display(
          "tb_sched: %-22s refills after sic %0d, after soft %0d, short groups %0d at %0d",
          j.note,
          refills_after_sic,
          refills_after_soft,
          short_groups,
          short_delay_max
      );
    if (j.hold && (refills_after_sic == 0 || refills_after_soft == 0))
      fail("a held-back release never came last before a refill");
    if (cfg_op == 4'd2) begin
      $display(
          "tb_sched: %-22s vbar sets refilled %0d times, %0d Grams held for their set, %0d estimates dropped",
          j.note, vbar_refills, grams_held, vbar_dropped);
      if (j.prb_count >= 3 && cut >= total_re && vbar_refills != j.prb_count - 2)
        fail($sformatf("%0d vbar refills for %0d PRBs", vbar_refills, j.prb_count));
      // Late loads always hold the first Gram. With ideal stand-ins the
      // inverse of PRB p - 1 ends before the loads of PRB p whenever PRB p - 1
      // did not itself wait for the Gram store, so at least every other Gram
      // waits for its set.
      if (j.est_delay > 0 && (!prologue_held || (j.ideal && 2 * grams_held < gram_prb)))
        fail($sformatf(
             "only %0d Grams waited for their vbar set, the first %0d", grams_held, prologue_held));
    end
    last_cycles = cycles;
    if (j.rated && cycles > RATED_BUDGET)
      fail($sformatf("%0d cycles, over the %0d budget", cycles, RATED_BUDGET));
    repeat (3) @(posedge clk);
  endtask

  function automatic job_t mk(string note, int layers, int nsym, int prb_count, bit ideal = 0,
                              int h_err_prb = -1, int y_err_re = -1, bit write_err = 0,
                              int flush_at = -1);
    job_t j;
    j.note = note;
    j.layers = layers;
    j.nsym = nsym;
    j.prb_first = $urandom_range(273 - prb_count);
    j.prb_count = prb_count;
    j.h_err_prb = h_err_prb;
    j.y_err_re = y_err_re;
    j.y_err_hold = 0;
    j.wr_err = write_err;
    j.ideal = ideal;
    j.inv_delay = ideal ? 400 : 600;
    j.flush_at = flush_at;
    j.rated = 0;
    j.op = -1;
    j.hold = 0;
    j.short_cut = -1;
    j.est_delay = 0;
    return j;
  endfunction

  // Layers, nsym and the cut of each short group case: groups of 1 and 2
  // REs in the first, second and last group of a PRB
  int short_cuts[6][3] = '{
      '{4, 4, 17},
      '{4, 4, 66},
      '{1, 1, 13},
      '{2, 1, 26},
      '{3, 12, 289},
      '{16, 3, 34}
  };

  initial begin
    job_t j;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);

    // Normal jobs under random stalls
    run_job(mk("sic_4x12", 4, 12, 3));
    run_job(mk("layers16_nsym1", 16, 1, 4));
    run_job(mk("layers1_nsym14", 1, 14, 2));
    run_job(mk("layers3_nsym2", 3, 2, 5));
    run_job(mk("layers7_nsym5", 7, 5, 3));
    run_job(mk("one_prb", 2, 3, 1));
    // Read errors: H, y, H then an earlier y (DR-11), a group boundary, RE 0
    run_job(mk("h_error_prb2", 4, 3, 5, 0, 2));
    run_job(mk("y_error_re50", 2, 4, 3, 0, -1, 50));
    run_job(mk("h_then_y_error", 4, 4, 4, 0, 2, 60));
    run_job(mk("y_error_group_edge", 3, 4, 3, 0, -1, 32));
    run_job(mk("y_error_prb_edge", 3, 4, 3, 0, -1, 48));
    run_job(mk("y_error_re0", 4, 2, 2, 0, -1, 0));
    run_job(mk("h_error_prb0", 4, 2, 3, 0, 0));
    run_job(mk("write_error", 4, 6, 3, 0, -1, -1, 1));
    // Flush in mid-job, then a clean job
    run_job(mk("flush_mid_job", 4, 12, 4, 0, -1, -1, 0, 900));
    run_job(mk("after_flush", 5, 3, 3));
    // y errors that land while the pop of their RE waits: the array takes
    // the pop and drops it, at 4 layers and at 1 layer on a PRB's last RE
    j = mk("y_error_pending", 4, 3, 3, 0, -1, 41);
    j.y_err_hold = 1;
    run_job(j);
    j = mk("y_error_pending_l1", 1, 2, 3, 0, -1, 47);
    j.y_err_hold = 1;
    run_job(j);
    // sched_set_release: jobs of four PRBs in every op, gsic_sic holding back
    // the release of PRB 0 and 2 and gsic_soft that of PRB 1 and 3
    for (int op = 0; op < 3; op++) begin
      j = mk($sformatf("set_release_op%0d", op), 4, 4, 4);
      j.op = op;
      j.hold = 1;
      run_job(j);
      j = mk($sformatf("set_release_op%0d_l1", op), 1, 2, 4, 1);
      j.op = op;
      j.hold = 1;
      run_job(j);
    end
    // sched_short_group: groups of one and two REs closed by a cut right
    // after their last z_re_done
    foreach (short_cuts[n]) begin
      j = mk($sformatf("short_group_%0d", n), short_cuts[n][0], short_cuts[n][1], 3, 1);
      j.short_cut = short_cuts[n][2];
      j.op = n % 3;
      run_job(j);
      j = mk($sformatf("short_group_%0d_stall", n), short_cuts[n][0], short_cuts[n][1], 3);
      j.short_cut = short_cuts[n][2];
      run_job(j);
    end
    // sched_vbar: SOFT jobs whose loads come late, so that every Gram waits
    // for its vbar set, the first one in the prologue; cuts on the way
    j = mk("vbar_slow_loads", 4, 4, 5);
    j.op = 2;
    j.est_delay = 700;
    run_job(j);
    j = mk("vbar_slow_loads_l1", 1, 1, 6, 1);
    j.op = 2;
    j.est_delay = 500;
    run_job(j);
    j = mk("vbar_slow_loads_l16", 16, 2, 4);
    j.op = 2;
    j.est_delay = 900;
    run_job(j);
    j = mk("vbar_slow_loads_ideal", 8, 3, 6, 1);
    j.op = 2;
    j.est_delay = 700;
    run_job(j);
    j = mk("vbar_h_error", 4, 3, 5, 0, 2);
    j.op = 2;
    j.est_delay = 300;
    run_job(j);
    j = mk("vbar_y_error", 3, 4, 4, 0, -1, 70);
    j.op = 2;
    run_job(j);
    j = mk("vbar_flush", 4, 12, 4, 0, -1, -1, 0, 500);
    j.op = 2;
    run_job(j);
    j = mk("vbar_after_flush", 2, 3, 4);
    j.op = 2;
    run_job(j);
    // Rated modes with ideal stand-ins: the cycle count of the schedule, in
    // MMSE and in SOFT, which may cost only the prologue's wait for the
    // first loads
    begin
      static int sizes[3][3] = '{'{4, 273, 400}, '{8, 106, 750}, '{16, 51, 1600}};
      foreach (sizes[n]) begin
        longint mmse_cycles;
        for (int op = 1; op < 3; op++) begin
          j = mk(
              $sformatf(
                  "rated_64x%0d_%s", sizes[n][0], op == 1 ? "mmse" : "soft"
              ),
              sizes[n][0],
              12,
              sizes[n][1],
              1
          );
          j.prb_first = 0;
          j.inv_delay = sizes[n][2];
          j.rated = 1;
          j.op = op;
          run_job(j);
          if (op == 1) mmse_cycles = last_cycles;
          else if (last_cycles > mmse_cycles + 200)
            fail($sformatf("SOFT took %0d cycles, MMSE %0d", last_cycles, mmse_cycles));
        end
      end
    end
    $display("PASS tb_sched");
    $finish;
  end

endmodule
