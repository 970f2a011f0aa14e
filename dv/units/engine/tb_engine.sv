// Inverse engine testbench: gsic_ldl, gsic_recip and gsic_order against the
// reference model's trace, with a Gram store model and its loads and
// factorization order, two IB sets, a coefficient-set sink, the weight rows
// of SOFT read back from both w sets, random stalls on the command port and a
// third reciprocal user.
module tb_engine #(
    parameter MAX_LAYERS = 16,
    parameter string NAME = "tb_engine",
    // the budget pass and the counts of probes, weights and corners
    parameter bit FULL = 1'b1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 2 * COEF_W;
  localparam USERS = 3;
  localparam CASE_WATCHDOG = 20000;
  localparam STALL_PERCENT = 20;
  localparam ST_MIRROR = 15;
  localparam ST_READY = 16;
  localparam ST_OWNED = 17;
  // Response tags of gsic_order whose answer a corner case replaces by zero
  localparam [2:0] TAG_E = 3'd3;
  localparam [2:0] TAG_ES = 3'd7;
  localparam CORNER_E = 1;
  localparam CORNER_ES = 2;
  // Inverse chain cycles must fit the period of the rated mode
  localparam PERIOD_L4 = 586;
  localparam PERIOD_L8 = 1188;
  localparam PERIOD_L16 = 2440;
  // Arrays addressed straight from a 4-bit index port span every index
  localparam INDEX_SPAN = 1 << LAYER_IDX_W;

  // The clock starts low at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #1 clk = ~clk;

  // Configuration and handshakes driven by the testbench
  logic                              inv_start = 1'b0;
  logic                              inv_set = 1'b0;
  logic [               LAYER_W-1:0] cfg_layers = '0;
  logic [                       3:0] cfg_op = OP_SIC;
  logic [            DESC_QAM_W-1:0] cfg_qam = '0;
  logic [                GRAM_W-1:0] gram_sigma2 = '0;
  wire                               inv_done;

  // Loads lambda' and the factorization order beside the Gram store, and the
  // two IB sets of gsic_soft
  logic [     MAX_LAYERS*GRAM_W-1:0] gram_load = '0;
  logic [MAX_LAYERS*LAYER_IDX_W-1:0] gram_rank;
  logic [MAX_LAYERS*LAYER_IDX_W-1:0] gram_order;
  logic [                  IB_W-1:0] ib_mem           [2][MAX_LAYERS];
  wire                               ib_rd_set;
  logic [       MAX_LAYERS*IB_W-1:0] ib_rd_data;

  always_comb begin
    for (int j = 0; j < MAX_LAYERS; j++) ib_rd_data[j*IB_W+:IB_W] = ib_mem[ib_rd_set][j];
  end

  // Gram store model
  wire                    gram_rd_en;
  wire  [LAYER_IDX_W-1:0] gram_rd_row;
  wire  [LAYER_IDX_W-1:0] gram_rd_col;
  logic [   2*GRAM_W-1:0] gram_rd_data;
  logic [   2*GRAM_W-1:0] gram_mem     [INDEX_SPAN][INDEX_SPAN];

  // Before the first edge in reset the engine's outputs hold random state
  always @(posedge clk) begin
    if (gram_rd_en && rst_n) begin
      gram_rd_data <= gram_mem[gram_rd_row][gram_rd_col];
      if (gram_rd_row > gram_rd_col) begin
        fail($sformatf("Gram store read below the diagonal (%0d, %0d)", gram_rd_row, gram_rd_col));
      end
      if (int'(gram_rd_col) >= MAX_LAYERS) begin
        fail($sformatf("Gram store read past the layers (%0d, %0d)", gram_rd_row, gram_rd_col));
      end
    end
  end

  // Command port with random stalls between the client and the engine: a
  // one-entry slice that refuses new commands at random and keeps a refused
  // one offered, so both sides see a legal handshake
  wire                  order_cmd_valid;
  wire                  order_cmd_ready;
  wire  [ENG_CMD_W-1:0] order_cmd;
  wire  [ENG_CMD_W-1:0] eng_cmd;
  wire                  eng_cmd_valid;
  wire                  ldl_cmd_ready;
  wire                  eng_rsp_valid;
  wire  [ENG_RSP_W-1:0] eng_rsp;
  logic [ENG_RSP_W-1:0] order_rsp;
  // The command port is open until the first clock edge draws a stall
  /* verilator lint_off PROCASSINIT */
  logic                 allow = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                 stalls_on = 1'b1;
  logic                 slice_full;
  logic [ENG_CMD_W-1:0] slice_cmd;

  always @(posedge clk) allow <= !stalls_on || ($urandom_range(99) >= STALL_PERCENT);

  assign eng_cmd_valid   = slice_full || (order_cmd_valid && allow);
  assign eng_cmd         = slice_full ? slice_cmd : order_cmd;
  assign order_cmd_ready = !slice_full && allow;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slice_full <= 1'b0;
    end else if (slice_full) begin
      if (ldl_cmd_ready) slice_full <= 1'b0;
    end else if (order_cmd_valid && allow && !ldl_cmd_ready) begin
      slice_full <= 1'b1;
      slice_cmd  <= order_cmd;
    end
  end

  // Reciprocal shared by three users
  wire  [           USERS-1:0] recip_req_valid;
  wire  [           USERS-1:0] recip_req_ready;
  wire  [USERS*RECIP_IN_W-1:0] recip_req_data;
  wire  [           USERS-1:0] recip_rsp_valid;
  wire  [     RECIP_OUT_W-1:0] recip_rsp_data;
  wire  [     RECIP_EXP_W-1:0] recip_rsp_exp;
  wire                         recip_rsp_sat;
  // No probe is offered before the first clock edge
  /* verilator lint_off PROCASSINIT */
  logic                        probe_valid = 1'b0;
  logic [      RECIP_IN_W-1:0] probe_data = '0;
  /* verilator lint_on PROCASSINIT */

  assign recip_req_valid[2] = probe_valid;
  assign recip_req_data[2*RECIP_IN_W+:RECIP_IN_W] = probe_data;

  // Coefficient-set sink
  wire                         coef_wr_en;
  wire                         coef_wr_set;
  wire [      LAYER_IDX_W-1:0] coef_wr_row;
  wire [MAX_LAYERS*WORD_W-1:0] coef_wr_data;
  wire                         stage_wr_en;
  wire                         stage_wr_set;
  wire [      LAYER_IDX_W-1:0] stage_wr_stage;
  wire [      LAYER_IDX_W-1:0] stage_wr_layer;
  wire [            QAM_W-1:0] stage_wr_qam;
  wire [           SINR_W-1:0] stage_wr_sinr;
  wire [      EST_SHIFT_W-1:0] stage_wr_shift;
  wire                         stage_wr_zero;
  wire [           ISNR_W-1:0] stage_wr_isnr;
  localparam ENTRIES = MAX_LAYERS - 1;
  logic                           w_rd_set = 1'b0;
  logic [        LAYER_IDX_W-1:0] w_rd_row = '0;
  wire  [ENTRIES*WGT_ENTRY_W-1:0] w_rd_data;

  gsic_ldl #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_ldl (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .inv_start      (inv_start),
      .cfg_layers     (cfg_layers),
      .gram_sigma2    (gram_sigma2),
      .gram_load      (gram_load),
      .gram_rank      (gram_rank),
      .gram_order     (gram_order),
      .gram_rd_en     (gram_rd_en),
      .gram_rd_row    (gram_rd_row),
      .gram_rd_col    (gram_rd_col),
      .gram_rd_data   (gram_rd_data),
      .cmd_valid      (eng_cmd_valid),
      .cmd_ready      (ldl_cmd_ready),
      .cmd            (eng_cmd),
      .rsp_valid      (eng_rsp_valid),
      .rsp            (eng_rsp),
      .recip_req_valid(recip_req_valid[0]),
      .recip_req_ready(recip_req_ready[0]),
      .recip_req_data (recip_req_data[0+:RECIP_IN_W]),
      .recip_rsp_valid(recip_rsp_valid[0]),
      .recip_rsp_data (recip_rsp_data),
      .recip_rsp_exp  (recip_rsp_exp),
      .recip_rsp_sat  (recip_rsp_sat)
  );

  gsic_recip #(
      .USERS(USERS)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(recip_req_valid),
      .req_ready(recip_req_ready),
      .req_data (recip_req_data),
      .rsp_valid(recip_rsp_valid),
      .rsp_data (recip_rsp_data),
      .rsp_exp  (recip_rsp_exp),
      .rsp_sat  (recip_rsp_sat)
  );

  gsic_order #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_op         (cfg_op),
      .cfg_layers     (cfg_layers),
      .cfg_qam        (cfg_qam),
      .gram_sigma2    (gram_sigma2),
      .gram_load      (gram_load),
      .inv_set        (inv_set),
      .inv_done       (inv_done),
      .cmd_valid      (order_cmd_valid),
      .cmd_ready      (order_cmd_ready),
      .cmd            (order_cmd),
      .rsp_valid      (eng_rsp_valid),
      .rsp            (order_rsp),
      .recip_req_valid(recip_req_valid[1]),
      .recip_req_ready(recip_req_ready[1]),
      .recip_req_data (recip_req_data[RECIP_IN_W+:RECIP_IN_W]),
      .recip_rsp_valid(recip_rsp_valid[1]),
      .recip_rsp_data (recip_rsp_data),
      .recip_rsp_exp  (recip_rsp_exp),
      .recip_rsp_sat  (recip_rsp_sat),
      .coef_wr_en     (coef_wr_en),
      .coef_wr_set    (coef_wr_set),
      .coef_wr_row    (coef_wr_row),
      .coef_wr_data   (coef_wr_data),
      .stage_wr_en    (stage_wr_en),
      .stage_wr_set   (stage_wr_set),
      .stage_wr_stage (stage_wr_stage),
      .stage_wr_layer (stage_wr_layer),
      .stage_wr_qam   (stage_wr_qam),
      .stage_wr_sinr  (stage_wr_sinr),
      .stage_wr_shift (stage_wr_shift),
      .stage_wr_zero  (stage_wr_zero),
      .stage_wr_isnr  (stage_wr_isnr),
      .w_rd_set       (w_rd_set),
      .w_rd_row       (w_rd_row),
      .w_rd_data      (w_rd_data),
      .ib_rd_set      (ib_rd_set),
      .ib_rd_data     (ib_rd_data)
  );

  // Bookkeeping
  int    errors = 0;
  int    checks = 0;
  // Cycles count from time 0, reset or not
  /* verilator lint_off PROCASSINIT */
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */
  string case_name = "";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR [%s] cycle %0d: %s", case_name, cycle, message);
    end
  endfunction

  function automatic int signed_field(logic [COEF_W-1:0] value);
    return int'(signed'(value));
  endfunction

  // Expected trace of the current case
  int L;
  int op;
  int order[MAX_LAYERS];
  int rank[MAX_LAYERS];
  int corner;
  int load_expected[MAX_LAYERS];
  int ib_expected[MAX_LAYERS];
  int sic;
  int soft_op;
  logic [DESC_QAM_W-1:0] qam_word;
  int sigma2p;
  int p_re[MAX_LAYERS][MAX_LAYERS];
  int p_im[MAX_LAYERS][MAX_LAYERS];
  int pexp_expected[MAX_LAYERS];
  int st_layer[MAX_LAYERS];
  int st_sinr[MAX_LAYERS];
  int st_zero[MAX_LAYERS];
  int st_shift[MAX_LAYERS];
  int st_qam[MAX_LAYERS];
  int st_isnr[MAX_LAYERS];
  int w_wm[MAX_LAYERS][MAX_LAYERS];
  int w_we[MAX_LAYERS][MAX_LAYERS];
  bit w_seen[MAX_LAYERS][MAX_LAYERS];
  int stage_of_layer[MAX_LAYERS];
  int after_re[MAX_LAYERS][MAX_LAYERS][MAX_LAYERS];
  int after_im[MAX_LAYERS][MAX_LAYERS][MAX_LAYERS];
  bit after_valid[MAX_LAYERS][MAX_LAYERS][MAX_LAYERS];
  int s_re[MAX_LAYERS][MAX_LAYERS];
  int s_im[MAX_LAYERS][MAX_LAYERS];
  bit case_active = 1'b0;
  bit after_reset = 1'b0;

  // Sink state of the set being written
  logic [WORD_W-1:0] got_coef[INDEX_SPAN][MAX_LAYERS];
  bit got_row[INDEX_SPAN];
  bit got_stage[INDEX_SPAN];
  int got_layer[INDEX_SPAN];
  int got_qam[INDEX_SPAN];
  int got_sinr[INDEX_SPAN];
  int got_shift[INDEX_SPAN];
  int got_zero[INDEX_SPAN];
  int got_isnr[INDEX_SPAN];
  int q_rows_seen;
  int downdate_rows_seen = 0;
  // Counted from time 0, reset or not
  /* verilator lint_off PROCASSINIT */
  int corner_answers = 0;
  /* verilator lint_on PROCASSINIT */

  // A corner case answers every E (or Es) command of gsic_order with zero
  wire [2:0] order_rsp_kind = u_order.rsp_kind;
  wire zero_answer = case_active && eng_rsp_valid &&
      (((corner == CORNER_E) && (order_rsp_kind == TAG_E)) ||
       ((corner == CORNER_ES) && (order_rsp_kind == TAG_ES)));

  always_comb begin
    order_rsp = eng_rsp;
    if (zero_answer) order_rsp[ENG_RSP_DATA_LSB+:ENG_WIDE_W] = '0;
  end

  always @(posedge clk) if (zero_answer) corner_answers <= corner_answers + 1;

  // While an inverse runs, the other IB set is refilled for another PRB
  always @(posedge clk) begin
    if (case_active) ib_mem[!inv_set][$urandom_range(MAX_LAYERS-1)] <= IB_W'($urandom);
  end

  always @(posedge clk) begin
    if (case_active && coef_wr_en) begin
      if (coef_wr_set !== inv_set) fail("coefficient row written to the wrong set");
      if (int'(coef_wr_row) >= MAX_LAYERS) begin
        fail($sformatf("coefficient row %0d written", coef_wr_row));
      end
      got_row[coef_wr_row] <= 1'b1;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        got_coef[coef_wr_row][j] <= coef_wr_data[j*WORD_W+:WORD_W];
      end
    end
    if (case_active && stage_wr_en) begin
      if (stage_wr_set !== inv_set) fail("stage scalars written to the wrong set");
      if (int'(stage_wr_stage) >= MAX_LAYERS) begin
        fail($sformatf("stage %0d scalars written", stage_wr_stage));
      end
      got_stage[stage_wr_stage] <= 1'b1;
      got_layer[stage_wr_stage] <= int'(stage_wr_layer);
      got_qam[stage_wr_stage]   <= int'(stage_wr_qam);
      got_sinr[stage_wr_stage]  <= int'(stage_wr_sinr);
      got_shift[stage_wr_stage] <= int'(stage_wr_shift);
      got_zero[stage_wr_stage]  <= int'(stage_wr_zero);
      got_isnr[stage_wr_stage]  <= int'(stage_wr_isnr);
    end
  end

  // Inside the engine: P after the inversion and after every downdate
  wire [LAYER_IDX_W-1:0] op7_dest_idx = u_ldl.u_pipe.op_reg[7][ENG_DEST_IDX_LSB+:LAYER_IDX_W];
  wire [ENG_FINAL_W-1:0] op7_final = u_ldl.u_pipe.op_reg[7][ENG_FINAL_LSB+:ENG_FINAL_W];
  wire [ ENG_MODE_W-1:0] op7_mode = u_ldl.u_pipe.op_reg[7][ENG_MODE_LSB+:ENG_MODE_W];
  wire [LAYER_IDX_W-1:0] op7_ins_lane = u_ldl.u_pipe.op_reg[7][ENG_INS_LANE_LSB+:LAYER_IDX_W];

  function automatic void check_word(string what, int row, int b, logic [WORD_W-1:0] w, int want_re,
                                     int want_im);
    checks++;
    if (signed_field(w[COEF_W-1:0]) != want_re || signed_field(w[WORD_W-1:COEF_W]) != want_im) begin
      fail($sformatf(
           "%sP[%0d][%0d] = (%0d, %0d), model (%0d, %0d)",
           what,
           row,
           b,
           signed_field(
               w[COEF_W-1:0]
           ),
           signed_field(
               w[WORD_W-1:COEF_W]
           ),
           want_re,
           want_im
           ));
    end
  endfunction

  // A row of P from the guard rounding, on the lanes whose rank is not below
  // the row's, or its mirror on the others
  function automatic void check_p_row();
    int row = int'(op7_dest_idx);
    bit mirror = (op7_final != ENG_FINAL_GUARD);
    if (row >= L) begin
      fail($sformatf("row %0d of P written", row));
      return;
    end
    if (!mirror) q_rows_seen++;
    for (int b = 0; b < L; b++) begin
      if ((rank[b] < rank[row]) == mirror) begin
        check_word("", row, b, u_ldl.u_pipe.lane_word[b*WORD_W+:WORD_W], p_re[row][b],
                   p_im[row][b]);
      end
    end
  endfunction

  // A downdated row, against P after the stage of the layer in op7_ins_lane
  function automatic void check_downdate();
    int row = int'(op7_dest_idx);
    int k = int'(op7_ins_lane);
    int t;
    if (k >= MAX_LAYERS) begin
      fail($sformatf("downdate by layer %0d", k));
      return;
    end
    t = stage_of_layer[k];
    downdate_rows_seen++;
    for (int b = 0; b < L; b++) begin
      if (after_valid[t][row][b]) begin
        check_word($sformatf("stage %0d ", t), row, b, u_ldl.u_pipe.lane_word[b*WORD_W+:WORD_W],
                   after_re[t][row][b], after_im[t][row][b]);
      end
    end
    if (!after_valid[t][row][row]) fail($sformatf("downdate of row %0d at stage %0d", row, t));
  endfunction

  function automatic void check_layer_exponents();
    for (int a = 0; a < L; a++) begin
      checks++;
      if (int'(signed'(u_ldl.u_pipe.pexp_reg[a*ENG_PEXP_W+:ENG_PEXP_W])) != pexp_expected[a]) begin
        fail($sformatf(
             "layer exponent %0d = %0d, model %0d",
             a,
             int'(signed'(u_ldl.u_pipe.pexp_reg[a*ENG_PEXP_W+:ENG_PEXP_W])),
             pexp_expected[a]
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (case_active && u_ldl.u_pipe.mem_wr_en) begin
      if ((op7_final == ENG_FINAL_GUARD) || (u_ldl.u_seq.state_reg == ST_MIRROR)) check_p_row();
      if ((u_ldl.u_seq.state_reg == ST_OWNED) && (op7_mode == ENG_MODE_SUB_MEM)) check_downdate();
    end
    if (case_active && (u_ldl.u_seq.state_reg == ST_READY) && (u_ldl.u_seq.state_next == ST_OWNED)) begin
      check_layer_exponents();
    end
  end

  // Third reciprocal user against the formula of the numerics specification
  int seed_table[32] = '{
      1008,
      978,
      950,
      923,
      898,
      874,
      851,
      830,
      809,
      790,
      771,
      753,
      736,
      720,
      705,
      690,
      676,
      662,
      649,
      636,
      624,
      612,
      601,
      590,
      580,
      570,
      560,
      551,
      542,
      533,
      524,
      516
  };
  int probe_queue[$];
  int probe_done = 0;

  function automatic void recip_model(input longint x, output longint r, output int n,
                                      output bit saturated);
    longint mant, y0, t1, y1, t2, y2;
    saturated = (x == 0);
    if (x == 0) x = 1;
    n = $clog2(x + 1);
    mant = x << (18 - n);
    y0 = longint'(seed_table[5'((mant>>12)&31)]);
    t1 = ((64'd1 << 28) - mant * y0 + (64'd1 << 10)) >>> 11;
    y1 = (y0 * t1 + (64'd1 << 7)) >>> 8;
    t2 = ((64'd1 << 36) - mant * y1 + (64'd1 << 17)) >>> 18;
    y2 = (y1 * t2 + (64'd1 << 17)) >>> 18;
    r = (y2 < 65536) ? 65536 : (y2 > 131071) ? 131071 : y2;
  endfunction

  function automatic void check_probe();
    longint r;
    int n;
    bit s;
    int x = probe_queue.pop_front();
    recip_model(longint'(x), r, n, s);
    checks++;
    probe_done++;
    if (longint'(recip_rsp_data) != r || int'(recip_rsp_exp) != n || recip_rsp_sat != s) begin
      fail($sformatf(
           "recip(%0d) = (%0d, %0d, %0d), model (%0d, %0d, %0d)",
           x,
           recip_rsp_data,
           recip_rsp_exp,
           recip_rsp_sat,
           r,
           n,
           s
           ));
    end
  endfunction

  always @(posedge clk) begin
    // a flush or a reset drops every request in flight
    if (flush || !rst_n) probe_queue.delete();
    if (probe_valid && recip_req_ready[2]) begin
      probe_queue.push_back(int'(probe_data));
      probe_valid <= 1'b0;
    end
    if (rst_n && !flush && stalls_on && !probe_valid && ($urandom_range(99) < 10)) begin
      probe_valid <= 1'b1;
      probe_data  <= ($urandom_range(9) == 0) ? '0 : RECIP_IN_W'($urandom);
    end
    if (recip_rsp_valid[2]) check_probe();
  end

  // Reading the vector file
  int fd;
  int case_total;

  task automatic read_case(output bit ok);
    string tag;
    int a, b, c, d, e, f;
    for (int i = 0; i < MAX_LAYERS; i++) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int t = 0; t < MAX_LAYERS; t++) after_valid[t][i][j] = 1'b0;
        w_seen[i][j]   = 1'b0;
        gram_mem[i][j] = (2 * GRAM_W)'({$urandom, $urandom});
      end
    end
    ok = 1'b0;
    if ($fscanf(fd, " %s", tag) != 1 || tag != "case") return;
    if ($fscanf(fd, " %d %d %d %d %d %s", L, op, qam_word, sigma2p, corner, case_name) != 6) return;
    sic = (op == 1) ? 1 : 0;
    soft_op = (op == 2) ? 1 : 0;
    // the order follows the case line, and lanes at or above L keep their
    // own place
    if ($fscanf(fd, " %s", tag) != 1 || tag != "o") begin
      fail("no order in the vector file");
      return;
    end
    for (int t = 0; t < MAX_LAYERS; t++) begin
      order[t] = t;
      rank[t]  = t;
    end
    for (int t = 0; t < L; t++) begin
      if ($fscanf(fd, " %d", a) != 1 || a < 0 || a >= L) begin
        fail($sformatf("order entry %0d in the vector file", t));
        return;
      end
      order[t] = a;
      rank[a]  = t;
    end
    // SIC and MMSE load every lane with sigma2'; SOFT lanes at or above L
    // hold values that must not be used
    for (int j = 0; j < MAX_LAYERS; j++) begin
      load_expected[j] = (soft_op != 0) ? int'($urandom_range(1 << 16, 1)) : sigma2p;
      ib_expected[j]   = int'($urandom_range((1 << IB_W) - 1));
    end
    forever begin
      if ($fscanf(fd, " %s", tag) != 1) return;
      case (tag)
        "g": begin
          void'($fscanf(fd, " %d %d %d %d", a, b, c, d));
          gram_mem[a][b] = {GRAM_W'(d), GRAM_W'(c)};
        end
        "p": begin
          void'($fscanf(fd, " %d %d %d %d", a, b, c, d));
          p_re[a][b] = c;
          p_im[a][b] = d;
        end
        "x": begin
          void'($fscanf(fd, " %d %d", a, b));
          pexp_expected[a] = b;
        end
        "l": begin
          void'($fscanf(fd, " %d %d %d", a, b, c));
          if (a >= MAX_LAYERS || b < 1 || b > (1 << 16)) begin
            fail($sformatf("load (%0d, %0d) in the vector file", a, b));
            return;
          end
          load_expected[a] = b;
          ib_expected[a]   = c;
        end
        "t": begin
          int isnr;
          void'($fscanf(fd, " %d %d %d %d %d %d %d", a, b, c, d, e, f, isnr));
          st_isnr[a] = isnr;
          st_layer[a] = b;
          st_sinr[a] = c;
          st_zero[a] = d;
          st_shift[a] = e;
          st_qam[a] = f;
          stage_of_layer[b] = a;
        end
        "d": begin
          int t;
          void'($fscanf(fd, " %d %d %d %d %d", t, a, b, c, d));
          if (t >= MAX_LAYERS) begin
            fail($sformatf("stage %0d in the vector file", t));
            return;
          end
          after_re[t][a][b] = c;
          after_im[t][a][b] = d;
          after_valid[t][a][b] = 1'b1;
        end
        "s": begin
          void'($fscanf(fd, " %d %d %d %d", a, b, c, d));
          s_re[a][b] = c;
          s_im[a][b] = d;
        end
        "w": begin
          void'($fscanf(fd, " %d %d %d %d", a, b, c, d));
          if (a >= MAX_LAYERS || b >= ENTRIES) begin
            fail($sformatf("weight (%0d, %0d) in the vector file", a, b));
            return;
          end
          w_wm[a][b]   = c;
          w_we[a][b]   = d;
          w_seen[a][b] = 1'b1;
        end
        "end": begin
          ok = 1'b1;
          return;
        end
        default: begin
          fail($sformatf("bad tag %s in the vector file", tag));
          return;
        end
      endcase
    end
  endtask

  task automatic check_set();
    for (int t = 0; t < MAX_LAYERS; t++) begin
      if (!got_row[t]) fail($sformatf("coefficient row %0d never written", t));
      if (!got_stage[t]) fail($sformatf("stage %0d scalars never written", t));
      for (int j = 0; j < MAX_LAYERS; j++) begin
        automatic int want_re = (t < L && j < L) ? s_re[t][j] : 0;
        automatic int want_im = (t < L && j < L) ? s_im[t][j] : 0;
        checks++;
        if (signed_field(
                got_coef[t][j][COEF_W-1:0]
            ) != want_re || signed_field(
                got_coef[t][j][WORD_W-1:COEF_W]
            ) != want_im) begin
          fail($sformatf(
               "S[%0d][%0d] = (%0d, %0d), model (%0d, %0d)",
               t,
               j,
               signed_field(
                   got_coef[t][j][COEF_W-1:0]
               ),
               signed_field(
                   got_coef[t][j][WORD_W-1:COEF_W]
               ),
               want_re,
               want_im
               ));
        end
      end
      checks++;
      if (t < L) begin
        if (got_layer[t] != st_layer[t] || got_qam[t] != st_qam[t] || got_sinr[t] != st_sinr[t] ||
            got_shift[t] != st_shift[t] || got_zero[t] != st_zero[t]) begin
          fail($sformatf(
               "stage %0d = layer %0d qam %0d sinr %0d shift %0d zero %0d, model %0d %0d %0d %0d %0d",
               t,
               got_layer[t],
               got_qam[t],
               got_sinr[t],
               got_shift[t],
               got_zero[t],
               st_layer[t],
               st_qam[t],
               st_sinr[t],
               st_shift[t],
               st_zero[t]
               ));
        end
      end else if (got_layer[t] != 0 || got_sinr[t] != 0 || got_shift[t] != 0 || got_zero[t] != 0) begin
        fail($sformatf("stage %0d beyond the layers is not zero", t));
      end
      checks++;
      if (got_isnr[t] != ((t < L) ? st_isnr[t] : 0)) begin
        fail($sformatf("stage %0d ISNR %0d, model %0d", t, got_isnr[t], (t < L) ? st_isnr[t] : 0));
      end
    end
    if (q_rows_seen != L) fail($sformatf("%0d rows of P written, expected %0d", q_rows_seen, L));
  endtask

  // Both w sets: what each should hold after its last PRB, zero after SIC
  // and MMSE, read back row by row through the read port
  int set_wm              [2]                 [MAX_LAYERS][MAX_LAYERS];
  int set_we              [2]                 [MAX_LAYERS][MAX_LAYERS];
  int set_L               [2];
  bit set_soft            [2];
  bit set_known           [2] = '{1'b0, 1'b0};
  int weights_checked = 0;

  task automatic expect_set(input bit set);
    set_L[set] = L;
    set_soft[set] = (soft_op != 0);
    set_known[set] = 1'b1;
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (soft_op != 0 && k < L && e < L - 1) begin
          if (!w_seen[k][e]) fail($sformatf("weight (%0d, %0d) missing in the vector file", k, e));
          set_wm[set][k][e] = w_wm[k][e];
          set_we[set][k][e] = w_we[k][e];
        end else begin
          set_wm[set][k][e] = 0;
          set_we[set][k][e] = 0;
        end
      end
    end
  endtask

  task automatic check_w_set(input bit set, input string what);
    for (int k = 0; k < MAX_LAYERS; k++) begin
      w_rd_set = set;
      w_rd_row = LAYER_IDX_W'(k);
      @(negedge clk);
      for (int e = 0; e < ENTRIES; e++) begin
        automatic logic [WGT_ENTRY_W-1:0] entry = w_rd_data[e*WGT_ENTRY_W+:WGT_ENTRY_W];
        checks++;
        if (set_soft[set] && k < set_L[set] && e < set_L[set] - 1) weights_checked++;
        if (int'(entry[WGT_W-1:0]) != set_wm[set][k][e] ||
            int'(entry[WGT_ENTRY_W-1:WGT_W]) != set_we[set][k][e]) begin
          fail($sformatf(
               "%s w set %0d row %0d entry %0d = (wm %0d, we %0d), model (%0d, %0d)",
               what,
               set,
               k,
               e,
               entry[WGT_W-1:0],
               entry[WGT_ENTRY_W-1:WGT_W],
               set_wm[set][k][e],
               set_we[set][k][e]
               ));
        end
      end
    end
  endtask

  // Cycle budget per op (MMSE 0, SIC 1, SOFT 2) and layer count
  bit budget_pass = 1'b0;
  longint cycles_sum[3][MAX_LAYERS+1];
  longint cycles_max[3][MAX_LAYERS+1];
  int cycles_count[3][MAX_LAYERS+1];

  task automatic clear_cycles();
    for (int kind = 0; kind < 3; kind++) begin
      for (int l = 0; l <= MAX_LAYERS; l++) begin
        cycles_sum[kind][l]   = 0;
        cycles_max[kind][l]   = 0;
        cycles_count[kind][l] = 0;
      end
    end
  endtask

  task automatic set_identity_order();
    for (int j = 0; j < MAX_LAYERS; j++) begin
      gram_order[j*LAYER_IDX_W+:LAYER_IDX_W] = LAYER_IDX_W'(j);
      gram_rank[j*LAYER_IDX_W+:LAYER_IDX_W]  = LAYER_IDX_W'(j);
    end
  endtask

  // abort: 0 runs the case, 1 cuts it with a flush, 2 with a reset
  task automatic run_case(input bit set, input int abort);
    longint start_cycle;
    int waited;
    for (int t = 0; t < MAX_LAYERS; t++) begin
      got_row[t]   = 1'b0;
      got_stage[t] = 1'b0;
    end
    q_rows_seen = 0;
    downdate_rows_seen = 0;
    cfg_layers = LAYER_W'(L);
    cfg_op = (soft_op != 0) ? OP_SOFT : (sic != 0) ? OP_SIC : OP_MMSE;
    cfg_qam = DESC_QAM_W'(qam_word);
    if (sigma2p < 1 || sigma2p >= (1 << GRAM_W)) begin
      fail($sformatf("sigma2' %0d out of range", sigma2p));
    end
    gram_sigma2 = GRAM_W'(sigma2p);
    for (int j = 0; j < MAX_LAYERS; j++) begin
      gram_load[j*GRAM_W+:GRAM_W] = GRAM_W'(load_expected[j]);
      gram_order[j*LAYER_IDX_W+:LAYER_IDX_W] = LAYER_IDX_W'(order[j]);
      gram_rank[j*LAYER_IDX_W+:LAYER_IDX_W] = LAYER_IDX_W'(rank[j]);
      ib_mem[set][j] = IB_W'(ib_expected[j]);
      // the other set holds another PRB's values
      ib_mem[!set][j] = IB_W'($urandom);
    end
    inv_set = set;
    case_active = 1'b1;
    if (!after_reset) repeat ($urandom_range(20)) @(posedge clk);
    after_reset = 1'b0;
    inv_start <= 1'b1;
    @(posedge clk);
    inv_start <= 1'b0;
    start_cycle = cycle;
    if (abort != 0) begin
      // a queue reset or a reset in mid-inverse: everything must drop and
      // stay quiet, and after a reset the next inverse starts in the first
      // cycle
      repeat ($urandom_range(10, 900)) @(posedge clk);
      if (abort == 1) flush <= 1'b1;
      else rst_n <= 1'b0;
      // gsic_array returns the order to the identity in the cycle after the
      // queue reset or rst_n, while the engine's own window has closed
      @(posedge clk);
      set_identity_order();
      repeat (2) @(posedge clk);
      flush <= 1'b0;
      rst_n <= 1'b1;
      if (abort == 2) begin
        after_reset = 1'b1;
        case_active = 1'b0;
        return;
      end
      repeat (40) begin
        @(posedge clk);
        if (inv_done) fail("inv_done after a flush");
      end
      case_active = 1'b0;
      return;
    end
    waited = 0;
    while (!inv_done) begin
      @(posedge clk);
      waited++;
      if (waited > CASE_WATCHDOG) begin
        fail("watchdog: no inv_done");
        $display("FAIL %s: watchdog in case %s", NAME, case_name);
        $fatal(1);
      end
    end
    @(posedge clk);
    case_active = 1'b0;
    cycles_sum[op][L] += cycle - start_cycle;
    cycles_count[op][L]++;
    if (cycle - start_cycle > cycles_max[op][L]) cycles_max[op][L] = cycle - start_cycle;
    if (budget_pass) $display("budget %s %0d", case_name, cycle - start_cycle);
    check_set();
    // the w set just written, then the other one, which this PRB must not touch
    expect_set(set);
    check_w_set(set, "");
    if (set_known[!set]) check_w_set(!set, "other set:");
    if ((sic != 0) && downdate_rows_seen != L * (L - 1) / 2) begin
      fail($sformatf("%0d downdated rows, expected %0d", downdate_rows_seen, L * (L - 1) / 2));
    end
  endtask

  initial begin
    string build;
    bit ok;
    int index;
    string vectors;
    index = 0;
    if (!$value$plusargs("build=%s", build)) build = "build/unit/engine";
    if (!$value$plusargs("cases=%s", vectors)) vectors = {build, "/engine_cases.txt"};
    fd = $fopen(vectors, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", NAME, vectors);
      $fatal(1);
    end
    void'($fscanf(fd, " cases %d", case_total));
    clear_cycles();
    set_identity_order();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    forever begin
      read_case(ok);
      if (!ok) break;
      // every tenth case is first cut by a flush, another by a reset
      if (index % 10 == 7) run_case(index[0], 1);
      if (index % 10 == 3) run_case(index[0], 2);
      run_case(index[0], 0);
      index++;
    end
    repeat (30) @(posedge clk);
    if (index != case_total) fail($sformatf("ran %0d of %0d cases", index, case_total));
    $fclose(fd);
    if (checks == 0) fail("no value checked");
    if (!FULL) $display("%s: %0d cases, %0d checks", NAME, index, checks);
    if (FULL) begin
      // Budget pass: the rated layer counts again, with no stalls and no
      // competing reciprocal requests
      clear_cycles();
      budget_pass = 1'b1;
      stalls_on   = 1'b0;
      repeat (30) @(posedge clk);
      fd = $fopen({build, "/engine_budget.txt"}, "r");
      if (fd == 0) begin
        $display("FAIL %s: cannot open %s/engine_budget.txt", NAME, build);
        $fatal(1);
      end
      void'($fscanf(fd, " cases %d", case_total));
      forever begin
        read_case(ok);
        if (!ok) break;
        run_case(index[0], 0);
        index++;
      end
      if (probe_done < 100) fail($sformatf("only %0d reciprocal probes answered", probe_done));
      if (weights_checked == 0) fail("no SOFT weight checked");
      if (corner_answers == 0) fail("no E or Es answer forced to zero");
      $display("tb_engine: %0d cases, %0d checks, %0d weights, %0d reciprocal probes", index,
               checks, weights_checked, probe_done);
      // SIC and MMSE together first, the figures of the engine's timing table
      $display("tb_engine: inverse chain cycles per PRB, inv_start to inv_done, no stalls");
      for (int l = 1; l <= MAX_LAYERS; l++) begin
        if (cycles_count[0][l] + cycles_count[1][l] > 0) begin
          $display(
              "  layers %2d: mean %5.0f max %5d over %0d PRBs", l,
              real'(cycles_sum[0][l] + cycles_sum[1][l]) / (cycles_count[0][l] + cycles_count[1][l]),
              (cycles_max[0][l] > cycles_max[1][l]) ? cycles_max[0][l] : cycles_max[1][l],
              cycles_count[0][l] + cycles_count[1][l]);
        end
      end
      for (int kind = 0; kind < 3; kind++) begin
        automatic string op_name = (kind == 0) ? "MMSE" : (kind == 1) ? "SIC" : "SOFT";
        $display("tb_engine: %s alone", op_name);
        for (int l = 1; l <= MAX_LAYERS; l++) begin
          if (cycles_count[kind][l] > 0) begin
            $display("  layers %2d: mean %5.0f max %5d over %0d PRBs", l,
                     real'(cycles_sum[kind][l]) / cycles_count[kind][l], cycles_max[kind][l],
                     cycles_count[kind][l]);
          end
        end
      end
      // every rated layer count that the build holds, against its period
      for (int l = 4; l <= MAX_LAYERS; l = l * 2) begin
        automatic longint period = (l == 4) ? PERIOD_L4 : (l == 8) ? PERIOD_L8 : PERIOD_L16;
        for (int kind = 0; kind < 3; kind++) begin
          if (cycles_count[kind][l] == 0) begin
            fail($sformatf("budget pass has no op %0d PRB at %0d layers", kind, l));
          end else if (cycles_max[kind][l] > period) begin
            fail($sformatf(
                 "op %0d at %0d layers takes %0d cycles, over the period of %0d",
                 kind,
                 l,
                 cycles_max[kind][l],
                 period
                 ));
          end
        end
      end
    end
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1);
    end
  end

endmodule
