// gsic_array with gsic_buf against the reference model's G', z', sigma2',
// loads lambda' and factorization order, and in SOFT jobs its ztilde' and
// x6, with xbar entries offered with gaps and the loads and IB of each PRB on
// a vbar set read port.

module tb_array #(
    parameter int NUM_ANT = 64,
    parameter int MAX_LAYERS = 16,
    parameter string NAME = "tb_array"
);

  localparam int LANE_W = NUM_ANT * 32;
  // One H segment is a bus beat of 32 antennas, or the whole column below
  localparam int SEG_LANES = NUM_ANT < 32 ? NUM_ANT : 32;
  localparam int NUM_SEG = NUM_ANT / SEG_LANES;
  localparam int GRAM_W = 18;
  localparam int Z_W = 18;
  localparam int ZF_W = 48;
  localparam int XB_W = 12;
  localparam int LAM_W = 39;
  localparam int IB_W = 17;
  localparam int OP_SOFT = 2;
  // Head pop to z_re_done as in release 1.0.1, and to the write
  localparam longint DONE_LAT = 2;
  localparam longint WRITE_LAT = DONE_LAT + 3;
  localparam longint WATCHDOG = 200000;
  // gram_done rises at the later of the last Gram write and this many
  // cycles after the last diagonal write, when the factorization order is
  // final
  localparam longint RANK_LAT = 3;

  typedef struct {
    bit is_load;
    int prb;
    int kind;
    int bank;
    int col;
    int i;
    int j;
    int pop;
    int par;
    int last;
  } op_t;

  typedef struct {
    int prb;
    int row;
    int col;
    int re;
    int im;
  } gram_t;

  typedef struct {
    int slot;
    int pos;
    int re;
    int im;
    int x6;
  } zword_t;

  typedef struct {
    longint cycle;
    bit last;
    int slot;
  } zpop_t;

  typedef struct {
    int slot;
    longint due;
  } take_t;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  bit clk = 0;
  bit rst_n = 0;
  bit flush = 0;
  always #1 clk = ~clk;

  logic [1:0] cfg_ant;
  logic [4:0] cfg_layers;
  logic [31:0] cfg_sigma2;
  logic [3:0] cfg_op;
  logic [31:0] cfg_qam;

  logic op_valid;
  wire op_ready;
  logic [1:0] op_kind;
  logic op_bank;
  logic [3:0] op_col;
  logic [3:0] op_i;
  logic [3:0] op_j;
  logic op_pop;
  logic op_par;
  logic op_last;

  logic y_valid;
  logic y_cut;
  wire y_ready;
  logic [LANE_W-1:0] y_data;

  wire hb_rd_en;
  wire hb_rd_bank;
  wire [3:0] hb_rd_col;
  wire [LANE_W-1:0] hb_rd_data;

  wire gram_wr_en;
  wire [3:0] gram_wr_row;
  wire [3:0] gram_wr_col;
  wire [2*GRAM_W-1:0] gram_wr_data;
  wire [GRAM_W-1:0] gram_sigma2;
  wire [MAX_LAYERS*GRAM_W-1:0] gram_load;
  wire [MAX_LAYERS*4-1:0] gram_rank;
  wire [MAX_LAYERS*4-1:0] gram_order;
  wire gram_done;

  wire zf_wr_en;
  wire [3:0] zf_wr_slot;
  wire [3:0] zf_wr_pos;
  wire [ZF_W-1:0] zf_wr_data;
  wire z_re_done;
  wire [3:0] z_re_slot;

  logic xb_valid;
  wire xb_ready;
  logic [XB_W-1:0] xb_data;

  wire lam_rd_set;
  wire [MAX_LAYERS*LAM_W-1:0] lam_rd_data;
  wire [MAX_LAYERS*IB_W-1:0] lam_rd_ib;

  logic zf_rd_en;
  logic [3:0] zf_rd_slot;
  wire [MAX_LAYERS*ZF_W-1:0] zf_rd_data;
  logic zf_take_valid;
  logic [3:0] zf_take_slot;

  logic h_wr_valid;
  logic h_wr_bank;
  logic [3:0] h_wr_col;
  logic h_wr_seg;
  logic [1023:0] h_wr_data;

  gsic_array #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS)
  ) u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_ant      (cfg_ant),
      .cfg_layers   (cfg_layers),
      .cfg_sigma2   (cfg_sigma2),
      .cfg_op       (cfg_op),
      .cfg_qam      (cfg_qam),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_kind      (op_kind),
      .op_bank      (op_bank),
      .op_col       (op_col),
      .op_i         (op_i),
      .op_j         (op_j),
      .op_pop       (op_pop),
      .op_par       (op_par),
      .op_last      (op_last),
      .y_valid      (y_valid),
      .y_cut        (y_cut),
      .y_ready      (y_ready),
      .y_data       (y_data),
      .hb_rd_en     (hb_rd_en),
      .hb_rd_bank   (hb_rd_bank),
      .hb_rd_col    (hb_rd_col),
      .hb_rd_data   (hb_rd_data),
      .gram_wr_en   (gram_wr_en),
      .gram_wr_row  (gram_wr_row),
      .gram_wr_col  (gram_wr_col),
      .gram_wr_data (gram_wr_data),
      .gram_sigma2  (gram_sigma2),
      .gram_load    (gram_load),
      .gram_rank    (gram_rank),
      .gram_order   (gram_order),
      .gram_done    (gram_done),
      .zf_wr_en     (zf_wr_en),
      .zf_wr_slot   (zf_wr_slot),
      .zf_wr_pos    (zf_wr_pos),
      .zf_wr_data   (zf_wr_data),
      .z_re_done    (z_re_done),
      .z_re_slot    (z_re_slot),
      .zf_take_valid(zf_take_valid),
      .zf_take_slot (zf_take_slot),
      .xb_valid     (xb_valid),
      .xb_ready     (xb_ready),
      .xb_data      (xb_data),
      .lam_rd_set   (lam_rd_set),
      .lam_rd_data  (lam_rd_data),
      .lam_rd_ib    (lam_rd_ib)
  );

  // The Gram store, coefficient sets and stage scalars are not used here
  /* verilator lint_off PINCONNECTEMPTY */
  gsic_buf #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .h_wr_valid    (h_wr_valid),
      .h_wr_bank     (h_wr_bank),
      .h_wr_col      (h_wr_col),
      .h_wr_seg      (h_wr_seg),
      .h_wr_data     (h_wr_data),
      .hb_rd_en      (hb_rd_en),
      .hb_rd_bank    (hb_rd_bank),
      .hb_rd_col     (hb_rd_col),
      .hb_rd_data    (hb_rd_data),
      .gram_wr_en    (gram_wr_en),
      .gram_wr_row   (gram_wr_row),
      .gram_wr_col   (gram_wr_col),
      .gram_wr_data  (gram_wr_data),
      .gram_rd_en    (1'b0),
      .gram_rd_row   (4'd0),
      .gram_rd_col   (4'd0),
      .gram_rd_data  (),
      .zf_wr_en      (zf_wr_en),
      .zf_wr_slot    (zf_wr_slot),
      .zf_wr_pos     (zf_wr_pos),
      .zf_wr_data    (zf_wr_data),
      .zf_rd_en      (zf_rd_en),
      .zf_rd_slot    (zf_rd_slot),
      .zf_rd_data    (zf_rd_data),
      .coef_wr_en    (1'b0),
      .coef_wr_set   (1'b0),
      .coef_wr_row   (4'd0),
      .coef_wr_data  ('0),
      .stage_wr_en   (1'b0),
      .stage_wr_set  (1'b0),
      .stage_wr_stage(4'd0),
      .stage_wr_layer(4'd0),
      .stage_wr_qam  (2'd0),
      .stage_wr_sinr (16'd0),
      .stage_wr_shift(6'd0),
      .stage_wr_zero (1'b0),
      .stage_wr_isnr (24'd0),
      .coef_rd_en    (1'b0),
      .coef_rd_set   (1'b0),
      .coef_rd_row   (4'd0),
      .coef_rd_data  (),
      .stage_rd_set  (1'b0),
      .stage_rd_layer(),
      .stage_rd_qam  (),
      .stage_rd_sinr (),
      .stage_rd_shift(),
      .stage_rd_zero (),
      .stage_rd_isnr (),
      .perm_rd_set   (1'b0),
      .perm_rd_layer (),
      .soft_rd_set   (1'b0),
      .soft_rd_sinr  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A second normalizer, driven with edge values from the model's rnd/sat
  logic [39:0] norm_in;
  logic [ 5:0] norm_amount;
  wire  [17:0] norm_out;

  gsic_array_norm u_norm (
      .clk      (clk),
      .in_value (norm_in),
      .in_amount(norm_amount),
      .in_narrow(1'b0),
      .out_value(norm_out)
  );

  task automatic check_normalizer(string path);
    int nfd;
    longint x, want, xs[$], wants[$];
    int amount, amounts[$];
    nfd = $fopen({path, "/norm_vectors.txt"}, "r");
    if (nfd == 0) fail("cannot open norm_vectors.txt");
    while ($fscanf(
        nfd, "%d %d %d", x, amount, want
    ) == 3) begin
      xs.push_back(x);
      amounts.push_back(amount);
      wants.push_back(want);
    end
    $fclose(nfd);
    if (xs.size() < 1000) fail("too few normalizer vectors");
    // The output of vector n appears two edges after it is driven
    for (int n = 0; n < xs.size() + 2; n++) begin
      if (n < xs.size()) begin
        norm_in <= xs[n][39:0];
        norm_amount <= amounts[n][5:0];
      end
      @(posedge clk);
      if (n >= 2 && longint'($signed(norm_out)) != wants[n-2])
        fail($sformatf(
             "normalizer x %0d shift %0d: got %0d, expected %0d",
             xs[n-2],
             amounts[n-2] - 15,
             $signed(
                 norm_out
             ),
             wants[n-2]
             ));
    end
    $display("tb_array: normalizer matched on %0d edge and random values", xs.size());
  endtask

  // Vectors of the current job
  // Every field of the job line is read, not all of them used
  /* verilator lint_off UNUSEDSIGNAL */
  int job_ant;
  int job_layers;
  longint job_sigma2;
  int job_prbs;
  /* verilator lint_on UNUSEDSIGNAL */
  int job_op;
  logic [31:0] job_qam;
  logic [XB_W-1:0] xb_q[$];
  string job_note;
  bit [31:0] h_words[int];
  logic [LANE_W-1:0] y_q[$];
  op_t ops_q[$];
  gram_t gram_q[$];
  zword_t z_q[$];
  int exp_s2[int];
  int exp_k[int];
  int exp_kfac[int][MAX_LAYERS];
  int exp_lamp[int][MAX_LAYERS];
  int exp_order[int][MAX_LAYERS];
  int exp_rank[int][MAX_LAYERS];
  longint job_lam[int][MAX_LAYERS];
  int job_ib[int][MAX_LAYERS];

  int fd;
  longint cycle = 0;
  longint last_progress = 0;
  int gram_count = 0;
  int z_count = 0;
  int take_count = 0;
  int jobs_run = 0;
  int pops_dropped = 0;
  int xb_taken = 0;
  int soft_words = 0;
  int soft_nonzero = 0;
  int k_held = 0;
  int k_checked = 0;
  int loads_checked = 0;
  int soft_loads_raised = 0;
  int max_exponent = -100;
  int lam_waits = 0;

  // gram_done of the PRB whose last Gram word is written, due in cycle
  // done_due, and the diagonal of the Gram being written
  int done_prb = -1;
  longint done_due = 0;
  longint diag_end_cycle = 0;
  int diag_seen[MAX_LAYERS];
  int orders_checked = 0;
  int order_ties = 0;
  int done_waits[17];

  // PRBs by rnd(sigma2, k): below the sigma2' floor, and the values 0, 1,
  // 15, 16 and 17 around it
  localparam int SIGMA2_MIN = 16;
  int floor_edges[5] = '{0, 1, 15, 16, 17};
  int floor_bound = 0;
  bit floor_seen[int];
  // SOFT PRBs at 15, 16 and 17, and loads that the floor raised from IB
  int soft_floor_edges[3] = '{15, 16, 17};
  bit soft_floor_seen[int];
  int soft_floor_bound = 0;
  int soft_ib_loads = 0;

  // Round half up by shift bits, an exact left shift for shift <= 0
  function automatic longint rnd(longint value, int shift);
    if (shift > 0) return (value + (longint'(1) <<< (shift - 1))) >>> shift;
    return value <<< -shift;
  endfunction

  // vbar sets as gsic_soft would hold them: set s holds the loads of PRB
  // set_prb[s] from before that PRB's Gram until its gram_done, and junk
  // otherwise. Grams finished in the current job.
  int set_prb[2] = '{-1, -1};
  int grams_done = 0;
  int load_check_prb = -1;

  // K_m sets completed per parity in the current job, each for the next
  // PRB of that parity
  int k_sets[2] = '{0, 0};
  bit [1:0] k_ready_last = 2'b00;

  // Head pops of z results and the z_re_done pulses not yet matched to
  // their writes
  zpop_t zpop_q[$];
  zpop_t done_q[$];

  // Read cut of the current job: the y stream ends at RE y_limit
  int y_limit = 1 << 30;

  // Take model state
  take_t pending_q[$];
  bit [15:0] slot_full = '0;
  logic [ZF_W-1:0] slot_words[16][16];
  bit accepting = 1'b0;
  int take_delay_max = 30;
  int op_gap_pct = 15;
  int y_stall_pct = 20;
  int xb_gap_pct = 25;

  task automatic fail(string msg);
    $display("FAIL %s: %s (job %s, cycle %0d)", NAME, msg, job_note, cycle);
    $fatal(1);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Reading one job from the vector file; returns 0 at the end of the file
  function automatic int read_job();
    string tag;
    // The row index of an H line is read past
    /* verilator lint_off UNUSEDSIGNAL */
    int code, a, prb, col, r, x6;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] w;
    logic [LANE_W-1:0] vec;
    op_t o;
    gram_t g;
    zword_t z;
    h_words.delete();
    y_q.delete();
    ops_q.delete();
    gram_q.delete();
    z_q.delete();
    xb_q.delete();
    exp_s2.delete();
    exp_k.delete();
    exp_kfac.delete();
    exp_lamp.delete();
    exp_order.delete();
    exp_rank.delete();
    job_lam.delete();
    job_ib.delete();
    code = $fscanf(fd, "%s", tag);
    if (code != 1) return 0;
    if (tag != "job") begin
      $display("FAIL %s: vector file out of step at '%s'", NAME, tag);
      $fatal(1);
    end
    code = $fscanf(
        fd,
        "%d %d %d %d %d %h %s",
        job_ant,
        job_layers,
        job_sigma2,
        job_prbs,
        job_op,
        job_qam,
        job_note
    );
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (tag == "end") break;
      case (tag)
        "h": begin
          code = $fscanf(fd, "%d %d", prb, col);
          for (a = 0; a < NUM_ANT; a++) begin
            code = $fscanf(fd, "%h", w);
            h_words[(prb*16+col)*NUM_ANT+a] = w;
          end
        end
        "y": begin
          code = $fscanf(fd, "%d", r);
          for (a = 0; a < NUM_ANT; a++) begin
            code = $fscanf(fd, "%h", w);
            vec[a*32+:32] = w;
          end
          y_q.push_back(vec);
        end
        "l": begin
          code = $fscanf(fd, "%d", prb);
          o = '{is_load: 1, prb: prb, default: 0};
          ops_q.push_back(o);
        end
        "o": begin
          o.is_load = 0;
          code = $fscanf(fd, "%d %d %d %d %d %d %d %d", o.kind, o.bank, o.col, o.i, o.j, o.pop,
                         o.par, o.last);
          ops_q.push_back(o);
        end
        "g": begin
          code = $fscanf(fd, "%d %d %d %d %d", g.prb, g.row, g.col, g.re, g.im);
          gram_q.push_back(g);
        end
        "r": begin
          code = $fscanf(fd, "%d", prb);
          for (int m = 0; m < job_layers; m++) code = $fscanf(fd, "%d", exp_order[prb][m]);
          for (int m = 0; m < job_layers; m++) code = $fscanf(fd, "%d", exp_rank[prb][m]);
        end
        "s": begin
          code = $fscanf(fd, "%d", prb);
          code = $fscanf(fd, "%d %d", exp_s2[prb], exp_k[prb]);
          for (int m = 0; m < job_layers; m++) code = $fscanf(fd, "%d", exp_kfac[prb][m]);
          for (int m = 0; m < job_layers; m++) code = $fscanf(fd, "%d", exp_lamp[prb][m]);
        end
        "a": begin
          code = $fscanf(fd, "%d", prb);
          for (int m = 0; m < job_layers; m++) code = $fscanf(fd, "%d", job_lam[prb][m]);
        end
        "b": begin
          code = $fscanf(fd, "%d", prb);
          for (int m = 0; m < job_layers; m++) code = $fscanf(fd, "%d", job_ib[prb][m]);
        end
        "z": begin
          code = $fscanf(fd, "%d %d %d %d %d", z.slot, z.pos, z.re, z.im, z.x6);
          z_q.push_back(z);
        end
        "x": begin
          code = $fscanf(fd, "%d", x6);
          xb_q.push_back(x6[XB_W-1:0]);
        end
        default: begin
          $display("FAIL %s: bad vector tag '%s'", NAME, tag);
          $fatal(1);
        end
      endcase
    end
    return 1;
  endfunction

  // The vbar set of PRB prb takes its loads once the Gram of the PRB two
  // before it is done, as the release of gsic_sched would allow, after a few
  // cycles of junk
  task automatic fill_set(int prb);
    longint start = cycle;
    while (grams_done < prb - 1) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) fail($sformatf("Gram %0d never done", prb - 2));
    end
    set_prb[prb%2] = -1;
    repeat ($urandom_range(3)) @(posedge clk);
    set_prb[prb%2] = prb;
  endtask

  // Each set is a register, junk while free. The read port is the set
  // register itself, or in odd jobs its copy a cycle later, as the array
  // must take either.
  logic [MAX_LAYERS*LAM_W-1:0] set_data[2];
  logic [MAX_LAYERS*IB_W-1:0] set_ib[2];
  logic [MAX_LAYERS*LAM_W-1:0] port_late;
  logic [MAX_LAYERS*IB_W-1:0] port_ib_late;
  bit port_lag = 0;

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        if (set_prb[s] >= 0 && job_lam.exists(set_prb[s]) && j < job_layers) begin
          set_data[s][j*LAM_W+:LAM_W] <= LAM_W'(job_lam[set_prb[s]][j]);
          set_ib[s][j*IB_W+:IB_W] <= IB_W'(job_ib[set_prb[s]][j]);
        end else begin
          set_data[s][j*LAM_W+:LAM_W] <= LAM_W'({$urandom, $urandom});
          set_ib[s][j*IB_W+:IB_W] <= IB_W'($urandom);
        end
      end
    end
    port_late <= set_data[lam_rd_set];
    port_ib_late <= set_ib[lam_rd_set];
  end

  assign lam_rd_data = port_lag ? port_late : set_data[lam_rd_set];
  assign lam_rd_ib   = port_lag ? port_ib_late : set_ib[lam_rd_set];

  // H bank load of one PRB through the gsic_rd write port
  task automatic load_bank(int prb);
    for (int col = 0; col < job_layers; col++) begin
      for (int seg = 0; seg < NUM_SEG; seg++) begin
        h_wr_valid <= 1'b1;
        h_wr_bank  <= prb[0];
        h_wr_col   <= col[3:0];
        h_wr_seg   <= seg[0];
        for (int a = 0; a < SEG_LANES; a++) begin
          h_wr_data[a*32+:32] <= h_words[(prb*16+col)*NUM_ANT+seg*SEG_LANES+a];
        end
        @(posedge clk);
      end
    end
    h_wr_valid <= 1'b0;
  endtask

  task automatic present_op(op_t o);
    op_valid <= 1'b1;
    op_kind  <= o.kind[1:0];
    op_bank  <= o.bank[0];
    op_col   <= o.col[3:0];
    op_i     <= o.i[3:0];
    op_j     <= o.j[3:0];
    op_pop   <= o.pop[0];
    op_par   <= o.par[0];
    op_last  <= o.last[0];
  endtask

  // The pop of RE y_limit meets the end of the y stream. With cut_first the
  // stream ends before the pop is offered, otherwise the pop waits for y
  // first. Either way the array must take it without a column read or a y
  // transfer, and nothing of it may reach the outputs.
  task automatic drive_cut_pop(op_t o, bit cut_first);
    if (cut_first) begin
      y_cut <= 1'b1;
      repeat (2) @(posedge clk);
    end
    present_op(o);
    if (!cut_first) begin
      repeat (4) begin
        @(posedge clk);
        if (op_ready) fail("pop taken with no y RE and no cut");
      end
      y_cut <= 1'b1;
    end
    do @(posedge clk); while (!op_ready);
    if (hb_rd_en || y_valid) fail("pop at the cut read a column or took a y RE");
    pops_dropped++;
    op_valid <= 1'b0;
  endtask

  // Issue every op of the job; returns early when the job is aborted or
  // reaches its cut. op_valid is written once per time step, because the
  // simulator keeps the first of two nonblocking writes made in one step by
  // a timed process.
  task automatic drive_ops(int abort_after, bit cut_first);
    int issued = 0;
    int pops = 0;
    foreach (ops_q[n]) begin
      op_t o = ops_q[n];
      if (abort_after >= 0 && issued >= abort_after) break;
      if (!o.is_load && o.kind == 3 && o.pop == 1) begin
        if (pops == y_limit) begin
          drive_cut_pop(o, cut_first);
          return;
        end
        pops++;
      end
      if (o.is_load) begin
        op_valid <= 1'b0;
        @(posedge clk);
        if (job_op == OP_SOFT) fill_set(o.prb);
        load_bank(o.prb);
        continue;
      end
      if (op_gap_pct > 0 && $urandom_range(99) < op_gap_pct) begin
        op_valid <= 1'b0;
        do @(posedge clk); while ($urandom_range(99) < op_gap_pct);
      end
      present_op(o);
      do @(posedge clk); while (!op_ready);
      issued++;
    end
    op_valid <= 1'b0;
  endtask

  // y stream, one RE per transfer in order, valid held until ready
  int y_next = 0;
  always @(posedge clk) begin
    if (!rst_n || flush || !accepting) begin
      y_valid <= 1'b0;
      if (!accepting) y_next <= 0;
    end else begin
      if (y_valid && y_ready) y_next <= y_next + 1;
      if (y_valid && !y_ready) begin
        y_valid <= 1'b1;
      end else begin
        int idx;
        idx = (y_valid && y_ready) ? y_next + 1 : y_next;
        if (idx < y_q.size() && idx < y_limit && !(y_stall_pct > 0 && $urandom_range(
                99
            ) < y_stall_pct)) begin
          y_valid <= 1'b1;
          y_data  <= y_q[idx];
        end else begin
          y_valid <= 1'b0;
        end
      end
    end
  end

  // xbar entries of a SOFT job in order, with random gaps, valid held until
  // taken. Other jobs offer a junk entry that must never be taken.
  int xb_next = 0;
  always @(posedge clk) begin
    if (!rst_n || flush || !accepting) begin
      xb_valid <= 1'b0;
      if (!accepting) xb_next <= 0;
    end else if (job_op != OP_SOFT) begin
      if (!xb_valid) xb_data <= XB_W'($urandom);
      xb_valid <= 1'b1;
    end else begin
      if (xb_valid && xb_ready) xb_next <= xb_next + 1;
      if (!(xb_valid && !xb_ready)) begin
        int idx;
        idx = (xb_valid && xb_ready) ? xb_next + 1 : xb_next;
        if (idx < xb_q.size() && !(xb_gap_pct > 0 && $urandom_range(99) < xb_gap_pct)) begin
          xb_valid <= 1'b1;
          xb_data  <= xb_q[idx];
        end else begin
          xb_valid <= 1'b0;
        end
      end
    end
  end

  // Signed I (imag 0) or Q (imag 1) of a Gram or z word, I in the low half.
  // The two words share one width.
  function automatic int part(logic [2*Z_W-1:0] word, bit imag);
    return imag ? int'($signed(word[2*Z_W-1:Z_W])) : int'($signed(word[Z_W-1:0]));
  endfunction

  // At gram_done of PRB q: sigma2', the exponent and the factorization
  // order, rank and order of every lane. The loads follow a cycle later.
  task automatic check_gram_done(int q);
    automatic longint rounded = rnd(job_sigma2, exp_k[q]);
    bit tie = 1'b0;
    grams_done++;
    load_check_prb = q;
    if (set_prb[q%2] == q) set_prb[q%2] = -1;
    if (exp_k[q] > max_exponent) max_exponent = exp_k[q];
    if (int'(gram_sigma2) != exp_s2[q])
      fail($sformatf("PRB %0d sigma2' %0d, expected %0d", q, gram_sigma2, exp_s2[q]));
    if (rounded < longint'(SIGMA2_MIN)) floor_bound++;
    floor_seen[int'(rounded)] = 1'b1;
    if (job_op == OP_SOFT) begin
      soft_floor_seen[int'(rounded)] = 1'b1;
      if (rounded < longint'(SIGMA2_MIN)) soft_floor_bound++;
    end
    if (u_array.gram_shift_reg[q%2] != 6'(exp_k[q] + 15))
      fail($sformatf(
           "PRB %0d exponent %0d, expected %0d", q, int'(u_array.gram_shift_reg[q%2]) - 15, exp_k[q]
           ));
    if (!exp_order.exists(q)) fail($sformatf("no order for PRB %0d", q));
    for (int lane = 0; lane < MAX_LAYERS; lane++) begin
      int want_order;
      int want_rank;
      want_order = (lane < job_layers) ? exp_order[q][lane] : lane;
      want_rank  = (lane < job_layers) ? exp_rank[q][lane] : lane;
      if (int'(gram_order[lane*4+:4]) != want_order || int'(gram_rank[lane*4+:4]) != want_rank)
        fail($sformatf(
             "PRB %0d lane %0d: order %0d rank %0d, expected %0d and %0d",
             q,
             lane,
             gram_order[lane*4+:4],
             gram_rank[lane*4+:4],
             want_order,
             want_rank
             ));
    end
    for (int i = 0; i < job_layers; i++)
      for (int j = 0; j < i; j++) if (diag_seen[i] == diag_seen[j]) tie = 1'b1;
    if (tie) order_ties++;
    orders_checked++;
  endtask

  // Result monitor, which keeps its counters and slot state in blocking updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      zpop_q.delete();
      done_q.delete();
      done_prb = -1;
    end
    k_ready_last <= u_array.k_ready;
    if (rst_n && !flush && accepting) begin
      // Head pops, the reference for z_re_done and the write
      if (u_array.z_pop) begin
        zpop_q.push_back('{cycle: cycle, last: u_array.head_last, slot: int'(u_array.head_i)});
      end
      if (u_array.head_valid && u_array.head_kind == 2'd3 && !u_array.exp_flush &&
          u_array.exp_valid_reg[u_array.head_par] && xb_valid && job_op == OP_SOFT &&
          !u_array.k_ready[u_array.head_par])
        k_held++;
      if (xb_valid && xb_ready) xb_taken++;
      if (u_array.head_valid && u_array.head_kind == 2'd2 && u_array.exp_idle && !u_array.lam_ok)
        lam_waits++;
      // K_j of a PRB, in every op, once every layer's is formed
      for (int p = 0; p < 2; p++) begin
        if (u_array.k_ready[p] && !k_ready_last[p]) begin
          int q;
          q = 2 * k_sets[p] + p;
          if (!exp_kfac.exists(q)) fail($sformatf("K formed for PRB %0d of no vector", q));
          for (int m = 0; m < job_layers; m++)
          if (int'(u_array.u_add.k_reg[p*MAX_LAYERS+m]) != exp_kfac[q][m])
            fail($sformatf(
                 "PRB %0d K_%0d %0d, expected %0d",
                 q,
                 m,
                 u_array.u_add.k_reg[p*MAX_LAYERS+m],
                 exp_kfac[q][m]
                 ));
          k_sets[p]++;
          k_checked++;
        end
      end
      // lambda' of every lane, the cycle after the PRB's gram_done
      if (load_check_prb >= 0) begin
        int q;
        bit soft_binds;
        q = load_check_prb;
        soft_binds = (job_op == OP_SOFT) && (rnd(job_sigma2, exp_k[q]) < longint'(SIGMA2_MIN));
        for (int j = 0; j < MAX_LAYERS; j++) begin
          int want;
          want = (j < job_layers) ? exp_lamp[q][j] : exp_s2[q];
          if (int'(gram_load[j*GRAM_W+:GRAM_W]) != want)
            fail($sformatf(
                 "PRB %0d lambda'_%0d %0d, expected %0d", q, j, gram_load[j*GRAM_W+:GRAM_W], want));
          if (j < job_layers && want > exp_s2[q]) soft_loads_raised++;
          if (j < job_layers && want > SIGMA2_MIN && soft_binds) soft_ib_loads++;
        end
        loads_checked++;
        load_check_prb = -1;
      end
      if (xb_ready && job_op != OP_SOFT) fail("xbar entry taken outside SOFT");
      if (gram_wr_en) begin
        gram_t g;
        int got_re;
        int got_im;
        if (gram_q.size() == 0) fail("unexpected Gram write");
        g = gram_q.pop_front();
        got_re = part(gram_wr_data, 0);
        got_im = part(gram_wr_data, 1);
        if (gram_wr_row != g.row[3:0] || gram_wr_col != g.col[3:0] ||
            got_re != g.re || got_im != g.im)
          fail($sformatf(
               "Gram PRB %0d G'[%0d][%0d]: got (%0d,%0d) (%0d,%0d), expected (%0d,%0d) (%0d,%0d)",
               g.prb,
               g.row,
               g.col,
               gram_wr_row,
               gram_wr_col,
               got_re,
               got_im,
               g.row,
               g.col,
               g.re,
               g.im
               ));
        if (g.row == g.col) diag_seen[g.row] = g.re;
        if (g.row == g.col && g.row == job_layers - 1) diag_end_cycle = cycle;
        if (gram_q.size() == 0 || gram_q[0].prb != g.prb) begin
          done_prb = g.prb;
          done_due = (diag_end_cycle + RANK_LAT > cycle) ? diag_end_cycle + RANK_LAT : cycle;
          done_waits[job_layers] += int'(done_due - cycle);
        end
        gram_count++;
        last_progress <= cycle;
      end
      if (gram_done != (done_prb >= 0 && cycle == done_due))
        fail($sformatf("gram_done %0d, PRB %0d due in cycle %0d", gram_done, done_prb, done_due));
      if (gram_done) begin
        check_gram_done(done_prb);
        done_prb = -1;
      end
      if (zf_wr_en) begin
        zword_t z;
        zpop_t zp;
        int got_re;
        int got_im;
        if (z_q.size() == 0) fail("unexpected z write");
        z = z_q.pop_front();
        got_re = part(zf_wr_data[2*Z_W-1:0], 0);
        got_im = part(zf_wr_data[2*Z_W-1:0], 1);
        if (slot_full[zf_wr_slot])
          fail($sformatf("z write to slot %0d before the sic took it", zf_wr_slot));
        if (zf_wr_slot != z.slot[3:0] || zf_wr_pos != z.pos[3:0] ||
            got_re != z.re || got_im != z.im || zf_wr_data[ZF_W-1-:XB_W] != z.x6[XB_W-1:0])
          fail($sformatf(
               "z slot %0d pos %0d: got (%0d,%0d) x6 %03h at (%0d,%0d), expected (%0d,%0d) x6 %03h",
               z.slot,
               z.pos,
               got_re,
               got_im,
               zf_wr_data[ZF_W-1-:XB_W],
               zf_wr_slot,
               zf_wr_pos,
               z.re,
               z.im,
               z.x6[XB_W-1:0]
               ));
        if (zpop_q.size() == 0) fail("z write without a head pop");
        zp = zpop_q.pop_front();
        if (cycle - zp.cycle != WRITE_LAT)
          fail($sformatf(
               "z write %0d cycles after its head pop, expected %0d", cycle - zp.cycle, WRITE_LAT));
        if (zp.last != (z.pos == job_layers - 1)) fail($sformatf("last flag on pos %0d", z.pos));
        if (zp.last) begin
          zpop_t done;
          if (done_q.size() == 0) fail("last z write of an RE without its z_re_done");
          done = done_q.pop_front();
          if (cycle - done.cycle != WRITE_LAT - DONE_LAT || done.slot != int'(zf_wr_slot))
            fail($sformatf(
                 "z_re_done of slot %0d %0d cycles ahead of the last write to slot %0d",
                 done.slot,
                 cycle - done.cycle,
                 zf_wr_slot
                 ));
          slot_full[zf_wr_slot] = 1'b1;
          pending_q.push_back('{slot: int'(zf_wr_slot),
                              due: cycle + longint'($urandom_range(take_delay_max))});
        end
        if (job_op == OP_SOFT) begin
          soft_words++;
          if (zf_wr_data[ZF_W-1-:XB_W] != '0) soft_nonzero++;
        end
        slot_words[zf_wr_slot][zf_wr_pos] = zf_wr_data;
        z_count++;
        last_progress <= cycle;
      end
      // z_re_done keeps its release 1.0.1 place, two cycles after the
      // head pop of the RE's last position
      if (z_re_done) begin
        bit found;
        found = 0;
        foreach (zpop_q[n])
        if (zpop_q[n].cycle == cycle - DONE_LAT && zpop_q[n].last &&
            zpop_q[n].slot == int'(z_re_slot))
          found = 1;
        if (!found)
          fail($sformatf("z_re_done of slot %0d not %0d cycles after its pop", z_re_slot, DONE_LAT
               ));
        done_q.push_back('{cycle: cycle, last: 1'b1, slot: int'(z_re_slot)});
      end
    end
    if ((flush || !rst_n) && (op_ready || y_ready)) fail("ready while flushed or in reset");
    if (cycle - last_progress > WATCHDOG) fail("no progress (watchdog)");
  end
  /* verilator lint_on BLKSEQ */

  // sic stand-in: read back a full slot, compare it, then take it
  initial begin
    zf_rd_en = 0;
    zf_take_valid = 0;
    zf_rd_slot = 0;
    zf_take_slot = 0;
    forever begin
      @(posedge clk);
      zf_take_valid <= 1'b0;
      if (!rst_n || flush) begin
        pending_q.delete();
        slot_full = '0;
        continue;
      end
      if (pending_q.size() != 0) begin
        int pick;
        take_t t;
        pick = $urandom_range(pending_q.size() - 1);
        t = pending_q[pick];
        if (t.due <= cycle) begin
          pending_q.delete(pick);
          zf_rd_en   <= 1'b1;
          zf_rd_slot <= t.slot[3:0];
          @(posedge clk);
          zf_rd_en <= 1'b0;
          @(posedge clk);
          if (!rst_n || flush) continue;
          for (int pos = 0; pos < job_layers; pos++)
          if (zf_rd_data[pos*ZF_W+:ZF_W] !== slot_words[t.slot][pos])
            fail($sformatf(
                 "slot %0d pos %0d read back %h, written %h",
                 t.slot,
                 pos,
                 zf_rd_data[pos*ZF_W+:ZF_W],
                 slot_words[t.slot][pos]
                 ));
          zf_take_valid <= 1'b1;
          zf_take_slot  <= t.slot[3:0];
          slot_full[t.slot] = 1'b0;
          take_count++;
        end
      end
    end
  end

  task automatic wait_drained();
    longint start = cycle;
    while (gram_q.size() != 0 || z_q.size() != 0 || pending_q.size() != 0 || slot_full != 0 ||
           zpop_q.size() != 0 || done_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) fail("job did not drain (watchdog)");
    end
    repeat (40) @(posedge clk);
  endtask

  // End the job's y stream at RE re: only the results of the REs before it
  // and of the Grams issued ahead of its pop are expected
  task automatic set_cut(int re);
    int pops = 0;
    int grams = 0;
    gram_t kept[$];
    y_limit = re;
    foreach (ops_q[n]) begin
      if (!ops_q[n].is_load && ops_q[n].kind == 3 && ops_q[n].pop == 1) begin
        if (pops == re) break;
        pops++;
      end
      if (!ops_q[n].is_load && ops_q[n].kind == 2 && ops_q[n].i == 0) grams++;
    end
    foreach (gram_q[n]) if (gram_q[n].prb < grams) kept.push_back(gram_q[n]);
    gram_q = kept;
    while (z_q.size() > re * job_layers) void'(z_q.pop_back());
  endtask

  // Abort a job part-way with flush or reset, then drop its expectations
  task automatic abort_job(bit by_reset);
    if (by_reset) rst_n <= 1'b0;
    else flush <= 1'b1;
    op_valid <= 1'b0;
    @(posedge clk);
    // A write already in the output register may still land in this cycle
    repeat (3) begin
      @(posedge clk);
      if (gram_wr_en || zf_wr_en || gram_done || z_re_done) fail("write while flushed or in reset");
    end
    rst_n <= 1'b1;
    flush <= 1'b0;
    gram_q.delete();
    z_q.delete();
    @(posedge clk);
  endtask

  initial begin
    string path;
    int abort_at;
    longint t0, t1;
    op_valid = 0;
    y_valid = 0;
    y_cut = 0;
    h_wr_valid = 0;
    cfg_ant = 2;
    cfg_layers = 1;
    cfg_sigma2 = 1;
    cfg_op = 0;
    cfg_qam = 0;
    xb_data = 0;
    if (!$value$plusargs("build=%s", path)) path = "build/unit/array";
    fd = $fopen({path, "/array_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s/array_vectors.txt", NAME, path);
      $fatal(1);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check_normalizer(path);

    while (read_job() != 0) begin
      cfg_ant    <= job_ant[1:0];
      cfg_layers <= job_layers[4:0];
      cfg_sigma2 <= job_sigma2[31:0];
      cfg_op     <= job_op[3:0];
      cfg_qam    <= job_qam;
      set_prb = '{-1, -1};
      grams_done = 0;
      load_check_prb = -1;
      port_lag = jobs_run[0];
      repeat (3) @(posedge clk);
      accepting = 1'b1;
      abort_at  = -1;
      if (job_note == "random_2" || job_note == "random_6" || job_note == "soft_random_1")
        abort_at = ops_q.size() / 2;
      if (job_note == "rate" || job_note == "soft_rate" || job_note == "soft_l1_back_to_back") begin
        op_gap_pct = 0;
        y_stall_pct = 0;
        take_delay_max = 0;
        xb_gap_pct = 0;
      end
      if (job_note == "cut_wait" || job_note == "cut_first" || job_note == "soft_cut") begin
        op_gap_pct = 15;
        y_stall_pct = 20;
        take_delay_max = 30;
        set_cut(y_q.size() / 2 + 3);
      end
      t0 = cycle;
      drive_ops(abort_at, job_note == "cut_first");
      t1 = cycle;
      if (abort_at >= 0) begin
        abort_job(job_note == "random_6");
      end else begin
        wait_drained();
      end
      if (job_op == OP_SOFT && abort_at < 0 &&
          xb_taken != (y_limit < y_q.size() ? y_limit : y_q.size()) * job_layers)
        fail($sformatf("%0d xbar entries taken for %0d z results", xb_taken, y_q.size() * job_layers
             ));
      xb_taken = 0;
      k_sets   = '{0, 0};
      if (job_note == "rate" || job_note == "soft_rate") begin
        int n_ops;
        n_ops = 0;
        foreach (ops_q[n]) if (!ops_q[n].is_load) n_ops++;
        $display("tb_array: %s job issued %0d ops in %0d cycles (%0d loads of H)", job_note, n_ops,
                 t1 - t0, ops_q.size() - n_ops);
        // Each bank load takes 2 cycles per column here and stops issue
        if (real'(n_ops) / real'(t1 - t0 - 2 * 4 * 3) < 0.97) fail("array issue rate under 97%");
      end
      accepting = 1'b0;
      y_cut <= 1'b0;
      y_limit = 1 << 30;
      jobs_run++;
    end
    if (jobs_run < 10) fail("too few jobs in the vector file");
    if (pops_dropped != 3) fail($sformatf("%0d pops dropped at a cut, expected 3", pops_dropped));
    if (soft_words < 1000 || soft_nonzero < soft_words / 4)
      fail($sformatf("too few SOFT fill words (%0d, %0d with x6 nonzero)", soft_words, soft_nonzero
           ));
    $display("tb_array: %0d jobs, %0d Gram words, %0d z words, %0d slot takes, %0d pops dropped",
             jobs_run, gram_count, z_count, take_count, pops_dropped);
    $display(
        "tb_array: %0d SOFT fill words (%0d with x6 nonzero), %0d cycles a SOFT z waited for K",
        soft_words, soft_nonzero, k_held);
    if (k_checked < 40) fail($sformatf("K checked for only %0d PRBs", k_checked));
    if (loads_checked < 40 || soft_loads_raised < 20)
      fail($sformatf(
           "loads checked for only %0d PRBs, %0d SOFT loads above sigma2'",
           loads_checked,
           soft_loads_raised
           ));
    if (max_exponent != 23) fail($sformatf("largest exponent %0d, expected 23", max_exponent));
    $display(
        "tb_array: K of %0d PRBs and the loads of %0d PRBs matched (%0d above sigma2'), k up to %0d",
        k_checked, loads_checked, soft_loads_raised, max_exponent);
    if (orders_checked < 40 || order_ties < 10)
      fail($sformatf(
           "order checked on only %0d PRBs, %0d with tied diagonals", orders_checked, order_ties));
    if (done_waits[1] == 0 || done_waits[2] == 0)
      fail("gram_done never waited for the order at 1 and 2 layers");
    $display("tb_array: order and rank of %0d PRBs matched (%0d with tied diagonals)",
             orders_checked, order_ties);
    $display("tb_array: gram_done waited %0d cycles at 1 layer, %0d at 2, %0d at 3 and %0d above",
             done_waits[1], done_waits[2], done_waits[3],
             done_waits.sum() - done_waits[1] - done_waits[2] - done_waits[3]);
    $display("tb_array: %0d cycles a SOFT diagonal waited for its set", lam_waits);
    if (lam_waits == 0) fail("no SOFT diagonal ever waited for its set");
    foreach (floor_edges[n])
    if (!floor_seen.exists(floor_edges[n]))
      fail($sformatf("no PRB with rnd(sigma2, k) = %0d", floor_edges[n]));
    $display("tb_array: sigma2' floored on %0d PRBs", floor_bound);
    foreach (soft_floor_edges[n])
    if (!soft_floor_seen.exists(soft_floor_edges[n]))
      fail($sformatf("no SOFT PRB with rnd(sigma2, k) = %0d", soft_floor_edges[n]));
    if (soft_ib_loads == 0) fail("no SOFT load raised from IB where the floor binds");
    $display("tb_array: floor bound on %0d SOFT PRBs, %0d of their loads above sigma2'",
             soft_floor_bound, soft_ib_loads);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
