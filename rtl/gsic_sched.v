// Per-job control and the PRB pipeline. We feed the array one op per cycle:
// z ops of PRB p in detection order, and the Gram of the next PRB slipped in
// at an RE boundary as soon as its H bank, the Gram store and its coefficient
// set are ready, and in SOFT its vbar set full. Every handoff (H banks, vbar
// sets, Gram store, coefficient sets, z slots, groups) is an explicit flag
// or count here, and the job ends once reads, LLRs, writes, gsic_soft and
// the inverse engine have all drained.
module gsic_sched #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_op,
    cfg_layers,
    cfg_prb_first,
    cfg_prb_count,
    cfg_nsym,
    job_done,
    job_status,
    job_re_count,
    job_fail_prb,
    h_bank_free,
    h_fill_start,
    h_fill_bank,
    h_land_valid,
    h_land_bank,
    h_land_err,
    vbar_free,
    est_fill_start,
    est_fill_set,
    vbar_full,
    vbar_full_set,
    vbar_release,
    vbar_release_set,
    rd_cut_valid,
    rd_cut_re,
    rd_cut_prb,
    rd_done,
    arr_op_valid,
    arr_op_ready,
    arr_op_kind,
    arr_op_bank,
    arr_op_col,
    arr_op_i,
    arr_op_j,
    arr_op_pop,
    arr_op_par,
    arr_op_last,
    arr_gram_done,
    arr_z_re_done,
    arr_z_re_slot,
    perm_rd_set,
    perm_rd_layer,
    inv_start,
    inv_set,
    inv_done,
    zf_take_valid,
    zf_take_slot,
    grp_valid,
    grp_ready,
    grp_count,
    grp_set,
    grp_prb_last,
    set_release,
    set_release_set,
    soft_set_release,
    soft_idle,
    llr_re_done,
    llr_end,
    wr_done,
    wr_err
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PRB_CNT_W = PRB_W + 1;
  localparam GROUP_W = SLOT_W + 1;
  localparam DONE_W = SLOT_W + 2;
  localparam REC_DEPTH = 4;
  localparam REC_PTR_W = 2;
  localparam REC_CNT_W = 3;

  // Gram issue phases
  localparam [1:0] GRAM_DIAG = 2'd0;
  localparam [1:0] GRAM_LOAD = 2'd1;
  localparam [1:0] GRAM_OFF = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire job_start;
  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [NSYM_W-1:0] cfg_nsym;
  output reg job_done;
  output reg [STATUS_W-1:0] job_status;
  output reg [RE_W-1:0] job_re_count;
  output reg [PRB_W-1:0] job_fail_prb;

  output wire [1:0] h_bank_free;
  input wire h_fill_start;
  input wire h_fill_bank;
  input wire h_land_valid;
  input wire h_land_bank;
  input wire h_land_err;

  output wire [VBAR_SETS-1:0] vbar_free;
  input wire est_fill_start;
  input wire est_fill_set;
  input wire vbar_full;
  input wire vbar_full_set;
  output wire vbar_release;
  output wire vbar_release_set;

  input wire rd_cut_valid;
  input wire [RE_W-1:0] rd_cut_re;
  input wire [PRB_W-1:0] rd_cut_prb;
  input wire rd_done;

  output reg arr_op_valid;
  input wire arr_op_ready;
  output reg [1:0] arr_op_kind;
  output reg arr_op_bank;
  output reg [LAYER_IDX_W-1:0] arr_op_col;
  output reg [LAYER_IDX_W-1:0] arr_op_i;
  output reg [LAYER_IDX_W-1:0] arr_op_j;
  output reg arr_op_pop;
  output reg arr_op_par;
  output reg arr_op_last;
  input wire arr_gram_done;
  input wire arr_z_re_done;
  input wire [SLOT_W-1:0] arr_z_re_slot;

  output wire perm_rd_set;
  input wire [MAX_LAYERS*LAYER_IDX_W-1:0] perm_rd_layer;

  output reg inv_start;
  output reg inv_set;
  input wire inv_done;

  input wire zf_take_valid;
  input wire [SLOT_W-1:0] zf_take_slot;

  output reg grp_valid;
  input wire grp_ready;
  output reg [GROUP_W-1:0] grp_count;
  output reg grp_set;
  output reg grp_prb_last;
  input wire set_release;
  input wire set_release_set;
  input wire soft_set_release;
  input wire soft_idle;

  input wire llr_re_done;
  output reg llr_end;
  input wire wr_done;
  input wire wr_err;

  // The schedule is the same for SIC and MMSE, gsic_rd reports the cut in
  // absolute PRBs, and sixteen layers wrap to a last index of 15 in four
  // bits. Landing banks and released sets follow from the PRB order and are
  // only checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = |{cfg_prb_first, cfg_layers[LAYER_W-1], h_land_bank, set_release_set};
  /* verilator lint_on UNUSEDSIGNAL */

  // Job constants
  wire [      RE_W-1:0] re_per_prb = {{(RE_W - NSYM_W - 3) {1'b0}}, cfg_nsym, 3'b000} +
                                     {{(RE_W - NSYM_W - 2) {1'b0}}, cfg_nsym, 2'b00};
  wire [LAYER_IDX_W-1:0] last_layer = cfg_layers[LAYER_IDX_W-1:0] - 1'b1;
  wire [PRB_CNT_W-1:0] prb_count = {1'b0, cfg_prb_count};

  // Job state
  reg run_reg;
  reg wait_wr_reg;

  // H banks and landings
  reg [1:0] bank_free_reg;

  // vbar sets, SOFT only: free for an estimate, full once its loads are formed
  reg [VBAR_SETS-1:0] vbar_free_reg;
  reg [VBAR_SETS-1:0] vbar_full_reg;
  reg [PRB_CNT_W-1:0] landed_cnt_reg;
  reg h_err_reg;
  reg [PRB_CNT_W-1:0] h_err_prb_reg;

  // Gram, Gram store and inverse
  reg [PRB_CNT_W-1:0] gram_prb_reg;
  reg [RE_W-1:0] gram_re_base_reg;
  reg [RE_W-1:0] gram_busy_base_reg;
  reg gram_par_reg;
  reg gram_busy_reg;
  reg gram_run_reg;
  reg gram_wait_reg;
  reg [1:0] gram_phase_reg;
  reg [LAYER_IDX_W-1:0] gram_i_reg;
  reg [LAYER_IDX_W-1:0] gram_j_reg;
  reg inv_busy_reg;

  // Coefficient sets, counted in PRBs
  reg [PRB_CNT_W-1:0] s_cnt_reg;
  reg [PRB_CNT_W-1:0] rel_cnt_reg;
  reg [PRB_CNT_W-1:0] soft_rel_cnt_reg;
  reg [PRB_CNT_W-1:0] last_grp_cnt_reg;

  // z issue position
  reg [PRB_CNT_W-1:0] z_prb_reg;
  reg [RE_W-1:0] z_re_reg;
  reg [RE_W-1:0] z_re_in_prb_reg;
  reg [LAYER_IDX_W-1:0] z_pos_reg;
  reg [SLOT_W-1:0] z_slot_reg;
  reg z_stop_reg;

  // Sideband of the op in the output register
  reg [RE_W-1:0] op_re_reg;
  reg op_free_bank_reg;
  reg op_prb_last_re_reg;

  // Group records, from the first pop of a group until it is handed over
  reg [GROUP_W-1:0] rec_count_reg[0:REC_DEPTH-1];
  reg rec_set_reg[0:REC_DEPTH-1];
  reg rec_last_reg[0:REC_DEPTH-1];
  reg rec_closed_reg[0:REC_DEPTH-1];
  reg [REC_PTR_W-1:0] rec_head_reg;
  reg [REC_PTR_W-1:0] rec_tail_reg;
  reg [REC_CNT_W-1:0] rec_cnt_reg;
  reg open_valid_reg;
  reg [DONE_W-1:0] done_cnt_reg;
  reg [1:0] z_done_hist_reg;
  reg [GROUP_RES-1:0] slot_full_reg;

  // RE counts
  reg [RE_W-1:0] re_acc_cnt_reg;
  reg [RE_W-1:0] llr_cnt_reg;

  wire clear = !rst_n || flush;
  wire op_soft = (cfg_op == OP_SOFT);
  wire [REC_PTR_W-1:0] open_ptr = rec_tail_reg - 1'b1;

  // Op handshake. The array takes and drops a pop that the cut has overtaken
  // (pop_cut), because its y stream ends at the cut. Its y_cut agrees with
  // pop_cut, since a pending pop is always for the RE at the stream's head.
  wire op_accept = arr_op_valid && arr_op_ready;
  wire pop_pending = arr_op_valid && (arr_op_kind == OPK_Z) && arr_op_pop;
  wire pop_cut = pop_pending && rd_cut_valid && (rd_cut_re <= op_re_reg);
  wire op_take = op_accept && !pop_cut;
  wire acc_pop = op_take && pop_pending;
  wire load_en = !arr_op_valid || arr_op_ready;

  // A set is free once gsic_sic and gsic_soft have both released it, and
  // both release in set order, so the smaller count says how many are free
  wire [PRB_CNT_W-1:0] free_cnt = (soft_rel_cnt_reg < rel_cnt_reg) ? soft_rel_cnt_reg : rel_cnt_reg;

  // Gram readiness for the next PRB
  wire gram_h_ok = (gram_prb_reg < landed_cnt_reg) && !(h_err_reg && (gram_prb_reg >= h_err_prb_reg));
  wire gram_cut_ok = !(rd_cut_valid && (gram_re_base_reg >= rd_cut_re));
  wire gram_set_ok = (gram_prb_reg < free_cnt + {{(PRB_CNT_W - 2) {1'b0}}, 2'd2});
  // A SOFT Gram waits for the loads of its PRB (design review DR-25). Its
  // set cannot still be full from PRB p-2, which released it at its
  // inv_done before the Gram store came free.
  wire gram_vbar_ok = !op_soft || vbar_full_reg[gram_prb_reg[0]];
  wire gram_other_ok = run_reg && !gram_busy_reg && (gram_prb_reg < prb_count) && gram_h_ok &&
                       gram_cut_ok && gram_set_ok;
  wire gram_ready = gram_other_ok && gram_vbar_ok;
  // Only a full vbar set is missing, watched by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  wire gram_wait_vbar = gram_other_ok && !gram_vbar_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  // z readiness at the current position
  wire z_at_boundary = (z_pos_reg == {LAYER_IDX_W{1'b0}});
  wire z_cut_hit = (rd_cut_valid && (z_re_reg >= rd_cut_re)) ||
                   (h_err_reg && (z_prb_reg >= h_err_prb_reg));
  wire z_rec_ok = (z_slot_reg != {SLOT_W{1'b0}}) || !z_at_boundary ||
                  (rec_cnt_reg != REC_DEPTH[REC_CNT_W-1:0]);
  wire z_ready = run_reg && !z_stop_reg && (z_prb_reg < prb_count) && (z_prb_reg < s_cnt_reg) &&
                 !(z_at_boundary && z_cut_hit) && z_rec_ok && !pop_cut;
  wire z_prb_end = (z_re_in_prb_reg == re_per_prb - 1'b1);
  wire z_re_end = (z_pos_reg == last_layer);

  // Next op: the Gram sequence runs to its end once started
  wire gram_take = load_en && !gram_run_reg && gram_ready && z_at_boundary;
  wire gram_issue = load_en && (gram_run_reg || gram_take);
  wire z_issue = load_en && !gram_run_reg && !gram_take && z_ready;

  wire [LAYER_IDX_W-1:0] gram_i_now = gram_take ? {LAYER_IDX_W{1'b0}} : gram_i_reg;
  wire [LAYER_IDX_W-1:0] gram_j_now = gram_take ? {LAYER_IDX_W{1'b0}} : gram_j_reg;
  wire [1:0] gram_phase_now = gram_take ? GRAM_DIAG : gram_phase_reg;
  wire gram_par_now = gram_take ? gram_prb_reg[0] : gram_par_reg;
  wire gram_seq_end = ((gram_phase_now == GRAM_DIAG) && (gram_i_now == last_layer) &&
                       (last_layer == {LAYER_IDX_W{1'b0}})) ||
                      ((gram_phase_now == GRAM_OFF) && (gram_j_now == last_layer) &&
                       (gram_i_now == gram_j_now - 1'b1));

  assign perm_rd_set = z_prb_reg[0];
  // Column of the next z op: layer pi(j) of the PRB's set
  reg [LAYER_IDX_W-1:0] z_col;
  integer perm_pos;
  always @(*) begin
    z_col = perm_rd_layer[LAYER_IDX_W-1:0];
    for (perm_pos = 1; perm_pos < MAX_LAYERS; perm_pos = perm_pos + 1) begin
      if (z_pos_reg == perm_pos[LAYER_IDX_W-1:0]) begin
        z_col = perm_rd_layer[perm_pos*LAYER_IDX_W+:LAYER_IDX_W];
      end
    end
  end

  assign h_bank_free = bank_free_reg;
  assign vbar_free = vbar_free_reg;

  // The inverse that frees a coefficient set's PRB hands its vbar set back.
  // Every inverse started in SOFT had its set full.
  assign vbar_release = inv_done && op_soft;
  assign vbar_release_set = inv_set;

  // Op output register
  always @(posedge clk) begin
    if (clear) begin
      arr_op_valid <= 1'b0;
    end else if (load_en) begin
      arr_op_valid <= gram_issue || z_issue;
    end
  end

  always @(posedge clk) begin
    if (gram_issue) begin
      arr_op_bank        <= gram_par_now;
      arr_op_par         <= gram_par_now;
      arr_op_pop         <= 1'b0;
      arr_op_last        <= gram_seq_end;
      op_re_reg          <= gram_re_base_reg;
      op_free_bank_reg   <= 1'b0;
      op_prb_last_re_reg <= 1'b0;
      case (gram_phase_now)
        GRAM_DIAG: begin
          arr_op_kind <= OPK_GRAM_DIAG;
          arr_op_col  <= gram_i_now;
          arr_op_i    <= gram_i_now;
          arr_op_j    <= gram_i_now;
        end
        GRAM_LOAD: begin
          arr_op_kind <= OPK_GRAM_LOAD;
          arr_op_col  <= gram_j_now;
          arr_op_i    <= gram_j_now;
          arr_op_j    <= gram_j_now;
        end
        default: begin
          arr_op_kind <= OPK_GRAM;
          arr_op_col  <= gram_i_now;
          arr_op_i    <= gram_i_now;
          arr_op_j    <= gram_j_now;
        end
      endcase
    end else if (z_issue) begin
      arr_op_kind        <= OPK_Z;
      arr_op_bank        <= z_prb_reg[0];
      arr_op_par         <= z_prb_reg[0];
      arr_op_col         <= z_col;
      arr_op_i           <= z_slot_reg;
      arr_op_j           <= z_pos_reg;
      arr_op_pop         <= z_at_boundary;
      arr_op_last        <= z_re_end;
      op_re_reg          <= z_re_reg;
      op_free_bank_reg   <= z_re_end && z_prb_end;
      op_prb_last_re_reg <= z_prb_end;
    end
  end

  // Gram sequencer: diagonal, then per column j a load and the rows above
  always @(posedge clk) begin
    if (clear || job_start) begin
      gram_run_reg     <= 1'b0;
      gram_wait_reg    <= 1'b0;
      gram_busy_reg    <= 1'b0;
      gram_prb_reg     <= {PRB_CNT_W{1'b0}};
      gram_re_base_reg <= {RE_W{1'b0}};
      gram_phase_reg   <= GRAM_DIAG;
      gram_i_reg       <= {LAYER_IDX_W{1'b0}};
      gram_j_reg       <= {LAYER_IDX_W{1'b0}};
      gram_par_reg     <= 1'b0;
      inv_busy_reg     <= 1'b0;
      inv_start        <= 1'b0;
      inv_set          <= 1'b0;
    end else begin
      inv_start <= 1'b0;

      if (gram_take) begin
        gram_busy_reg      <= 1'b1;
        gram_par_reg       <= gram_prb_reg[0];
        gram_busy_base_reg <= gram_re_base_reg;
        gram_prb_reg       <= gram_prb_reg + 1'b1;
        gram_re_base_reg   <= gram_re_base_reg + re_per_prb;
      end

      if (gram_issue) begin
        if (gram_seq_end) begin
          gram_run_reg  <= 1'b0;
          gram_wait_reg <= 1'b1;
        end else begin
          gram_run_reg <= 1'b1;
        end
        case (gram_phase_now)
          GRAM_DIAG: begin
            if (gram_i_now == last_layer) begin
              gram_phase_reg <= GRAM_LOAD;
              gram_j_reg     <= {{(LAYER_IDX_W - 1) {1'b0}}, 1'b1};
            end else begin
              gram_phase_reg <= GRAM_DIAG;
              gram_i_reg     <= gram_i_now + 1'b1;
            end
          end
          GRAM_LOAD: begin
            gram_phase_reg <= GRAM_OFF;
            gram_i_reg     <= {LAYER_IDX_W{1'b0}};
          end
          default: begin
            if (gram_i_now == gram_j_now - 1'b1) begin
              gram_phase_reg <= GRAM_LOAD;
              gram_j_reg     <= gram_j_now + 1'b1;
            end else begin
              gram_i_reg <= gram_i_now + 1'b1;
            end
          end
        endcase
      end

      // A Gram whose PRB the cut has passed meanwhile gets no inverse
      if (arr_gram_done) begin
        gram_wait_reg <= 1'b0;
        if (rd_cut_valid && (gram_busy_base_reg >= rd_cut_re)) begin
          gram_busy_reg <= 1'b0;
        end else begin
          inv_start    <= 1'b1;
          inv_set      <= gram_par_reg;
          inv_busy_reg <= 1'b1;
        end
      end

      if (inv_done) begin
        inv_busy_reg  <= 1'b0;
        gram_busy_reg <= 1'b0;
      end
    end
  end

  // z position
  always @(posedge clk) begin
    if (clear || job_start) begin
      z_prb_reg       <= {PRB_CNT_W{1'b0}};
      z_re_reg        <= {RE_W{1'b0}};
      z_re_in_prb_reg <= {RE_W{1'b0}};
      z_pos_reg       <= {LAYER_IDX_W{1'b0}};
      z_slot_reg      <= {SLOT_W{1'b0}};
      z_stop_reg      <= 1'b0;
    end else begin
      if ((op_accept && pop_cut) || (run_reg && z_at_boundary && z_cut_hit)) begin
        z_stop_reg <= 1'b1;
      end
      if (z_issue) begin
        if (z_re_end) begin
          z_pos_reg <= {LAYER_IDX_W{1'b0}};
          z_re_reg  <= z_re_reg + 1'b1;
          if (z_prb_end) begin
            z_prb_reg       <= z_prb_reg + 1'b1;
            z_re_in_prb_reg <= {RE_W{1'b0}};
            z_slot_reg      <= {SLOT_W{1'b0}};
          end else begin
            z_re_in_prb_reg <= z_re_in_prb_reg + 1'b1;
            z_slot_reg      <= z_slot_reg + 1'b1;
          end
        end else begin
          z_pos_reg <= z_pos_reg + 1'b1;
        end
      end
    end
  end

  // H banks: taken by the fill, free again after the last z read
  always @(posedge clk) begin
    if (clear) begin
      bank_free_reg  <= 2'b00;
      landed_cnt_reg <= {PRB_CNT_W{1'b0}};
      h_err_reg      <= 1'b0;
      h_err_prb_reg  <= {PRB_CNT_W{1'b0}};
    end else if (job_start) begin
      bank_free_reg  <= 2'b11;
      landed_cnt_reg <= {PRB_CNT_W{1'b0}};
      h_err_reg      <= 1'b0;
      h_err_prb_reg  <= {PRB_CNT_W{1'b0}};
    end else begin
      if (h_fill_start) begin
        bank_free_reg[h_fill_bank] <= 1'b0;
      end
      if (op_take && op_free_bank_reg) begin
        bank_free_reg[arr_op_bank] <= 1'b1;
      end
      if (h_land_valid) begin
        landed_cnt_reg <= landed_cnt_reg + 1'b1;
        if (h_land_err && !h_err_reg) begin
          h_err_reg     <= 1'b1;
          h_err_prb_reg <= landed_cnt_reg;
        end
      end
    end
  end

  // vbar sets: taken by the estimate read, full when gsic_soft has the loads,
  // free again at the inv_done of the PRB that owns them
  always @(posedge clk) begin
    if (clear) begin
      vbar_free_reg <= {VBAR_SETS{1'b0}};
      vbar_full_reg <= {VBAR_SETS{1'b0}};
    end else if (job_start) begin
      vbar_free_reg <= {VBAR_SETS{op_soft}};
      vbar_full_reg <= {VBAR_SETS{1'b0}};
    end else begin
      if (est_fill_start) begin
        vbar_free_reg[est_fill_set] <= 1'b0;
      end
      if (vbar_full) begin
        vbar_full_reg[vbar_full_set] <= 1'b1;
      end
      if (vbar_release) begin
        vbar_free_reg[vbar_release_set] <= 1'b1;
        vbar_full_reg[vbar_release_set] <= 1'b0;
      end
    end
  end

  // Coefficient sets and RE counts
  always @(posedge clk) begin
    if (clear || job_start) begin
      s_cnt_reg        <= {PRB_CNT_W{1'b0}};
      rel_cnt_reg      <= {PRB_CNT_W{1'b0}};
      soft_rel_cnt_reg <= {PRB_CNT_W{1'b0}};
      re_acc_cnt_reg   <= {RE_W{1'b0}};
      llr_cnt_reg      <= {RE_W{1'b0}};
    end else begin
      if (inv_done) begin
        s_cnt_reg <= s_cnt_reg + 1'b1;
      end
      if (set_release) begin
        rel_cnt_reg <= rel_cnt_reg + 1'b1;
      end
      if (soft_set_release) begin
        soft_rel_cnt_reg <= soft_rel_cnt_reg + 1'b1;
      end
      if (acc_pop) begin
        re_acc_cnt_reg <= re_acc_cnt_reg + 1'b1;
      end
      if (llr_re_done) begin
        llr_cnt_reg <= llr_cnt_reg + 1'b1;
      end
    end
  end

  // Group records. A full group is closed by the first pop of the next one,
  // so that a cut landing exactly on a group boundary can still mark the
  // group before it as the PRB's last. A stop closes the open group already
  // in the cycle the array drops the pop, and done_now counts this cycle's
  // z_re_done, each to save a cycle before the sic can start the group.
  wire stop_close = open_valid_reg && ((op_accept && pop_cut) || (z_stop_reg && !pop_pending));
  wire [DONE_W-1:0] done_now = done_cnt_reg + {{(DONE_W - 1) {1'b0}}, arr_z_re_done};
  // z_re_done runs three cycles ahead of the fill write. A group of three
  // or more REs is still read after its last write, but one of one or two
  // REs is loaded only after three cycles without a z_re_done.
  wire rec_head_short = (rec_count_reg[rec_head_reg] < {{(GROUP_W - 2) {1'b0}}, 2'd3});
  wire z_done_recent = arr_z_re_done || (z_done_hist_reg != 2'b00);
  wire rec_head_ready = (rec_cnt_reg != {REC_CNT_W{1'b0}}) && rec_closed_reg[rec_head_reg] &&
                        ({{(DONE_W - GROUP_W) {1'b0}}, rec_count_reg[rec_head_reg]} <= done_now) &&
                        !(rec_head_short && z_done_recent);
  wire grp_load = rec_head_ready && (!grp_valid || grp_ready);
  wire rec_new = acc_pop && (arr_op_i == {SLOT_W{1'b0}});
  wire [DONE_W-1:0] done_sub = grp_load ?
      {{(DONE_W - GROUP_W) {1'b0}}, rec_count_reg[rec_head_reg]} : {DONE_W{1'b0}};

  integer rec;
  always @(posedge clk) begin
    if (clear || job_start) begin
      rec_head_reg   <= {REC_PTR_W{1'b0}};
      rec_tail_reg   <= {REC_PTR_W{1'b0}};
      rec_cnt_reg    <= {REC_CNT_W{1'b0}};
      open_valid_reg <= 1'b0;
      done_cnt_reg   <= {DONE_W{1'b0}};
      z_done_hist_reg <= 2'b00;
      for (rec = 0; rec < REC_DEPTH; rec = rec + 1) begin
        rec_closed_reg[rec] <= 1'b0;
      end
    end else begin
      done_cnt_reg <= done_now - done_sub;
      z_done_hist_reg <= {z_done_hist_reg[0], arr_z_re_done};

      if (rec_new) begin
        if (open_valid_reg) begin
          rec_closed_reg[open_ptr] <= 1'b1;
        end
        rec_count_reg[rec_tail_reg]  <= {{(GROUP_W - 1) {1'b0}}, 1'b1};
        rec_set_reg[rec_tail_reg]    <= arr_op_par;
        rec_last_reg[rec_tail_reg]   <= op_prb_last_re_reg;
        rec_closed_reg[rec_tail_reg] <= op_prb_last_re_reg;
        rec_tail_reg                 <= rec_tail_reg + 1'b1;
        open_valid_reg               <= !op_prb_last_re_reg;
      end else if (acc_pop) begin
        rec_count_reg[open_ptr] <= rec_count_reg[open_ptr] + 1'b1;
        if (op_prb_last_re_reg) begin
          rec_last_reg[open_ptr]   <= 1'b1;
          rec_closed_reg[open_ptr] <= 1'b1;
          open_valid_reg           <= 1'b0;
        end
      end else if (stop_close) begin
        rec_last_reg[open_ptr]   <= 1'b1;
        rec_closed_reg[open_ptr] <= 1'b1;
        open_valid_reg           <= 1'b0;
      end

      if (grp_load) begin
        rec_closed_reg[rec_head_reg] <= 1'b0;
        rec_head_reg                 <= rec_head_reg + 1'b1;
      end

      if (rec_new && !grp_load) begin
        rec_cnt_reg <= rec_cnt_reg + 1'b1;
      end else if (grp_load && !rec_new) begin
        rec_cnt_reg <= rec_cnt_reg - 1'b1;
      end
    end
  end

  // Group output register
  always @(posedge clk) begin
    if (clear || job_start) begin
      grp_valid        <= 1'b0;
      last_grp_cnt_reg <= {PRB_CNT_W{1'b0}};
    end else if (grp_load) begin
      grp_valid <= 1'b1;
      if (rec_last_reg[rec_head_reg]) begin
        last_grp_cnt_reg <= last_grp_cnt_reg + 1'b1;
      end
    end else if (grp_ready) begin
      grp_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grp_load) begin
      grp_count    <= rec_count_reg[rec_head_reg];
      grp_set      <= rec_set_reg[rec_head_reg];
      grp_prb_last <= rec_last_reg[rec_head_reg];
    end
  end

  // z slots: full from the array's write until the sic takes them
  always @(posedge clk) begin
    if (clear || job_start) begin
      slot_full_reg <= {GROUP_RES{1'b0}};
    end else begin
      if (arr_z_re_done) begin
        slot_full_reg[arr_z_re_slot] <= 1'b1;
      end
      if (zf_take_valid) begin
        slot_full_reg[zf_take_slot] <= 1'b0;
      end
    end
  end

  // Job end: every read back, every issued RE through the LLR path, the
  // inverse engine and gsic_soft idle and every set handed back by both
  wire issue_done = z_stop_reg || (z_prb_reg == prb_count);
  wire drained = issue_done && !arr_op_valid && !gram_run_reg && !gram_wait_reg && !inv_busy_reg &&
                 (rec_cnt_reg == {REC_CNT_W{1'b0}}) && !grp_valid &&
                 (slot_full_reg == {GROUP_RES{1'b0}}) && (llr_cnt_reg == re_acc_cnt_reg) &&
                 (last_grp_cnt_reg == free_cnt) && soft_idle;
  wire llr_fire = run_reg && !wait_wr_reg && rd_done && drained;

  always @(posedge clk) begin
    if (clear) begin
      run_reg     <= 1'b0;
      wait_wr_reg <= 1'b0;
      llr_end     <= 1'b0;
      job_done    <= 1'b0;
    end else begin
      llr_end  <= 1'b0;
      job_done <= 1'b0;
      if (job_start) begin
        run_reg     <= 1'b1;
        wait_wr_reg <= 1'b0;
      end else if (llr_fire) begin
        llr_end     <= 1'b1;
        wait_wr_reg <= 1'b1;
      end else if (wait_wr_reg && wr_done) begin
        run_reg     <= 1'b0;
        wait_wr_reg <= 1'b0;
        job_done    <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wait_wr_reg && wr_done) begin
      if (rd_cut_valid) begin
        job_status   <= ST_ERR_RD;
        job_re_count <= rd_cut_re;
        job_fail_prb <= rd_cut_prb;
      end else begin
        job_status   <= wr_err ? ST_ERR_WR : ST_OK;
        job_re_count <= llr_cnt_reg;
        job_fail_prb <= {PRB_W{1'b0}};
      end
    end
  end

endmodule
