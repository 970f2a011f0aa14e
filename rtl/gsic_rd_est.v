// Estimate read of op SOFT: the cursor over each PRB's sample runs and the
// 4-beat landing buffer in front of gsic_soft's estimator. The run offsets,
// run length and PRB length are formed by shift-add during job setup. A PRB's
// runs go out in order once its vbar set is free, as bursts cut at 4 beats
// and 4 KB that fit the free slots, and landed beats leave in order on the
// est port unless their PRB is at or past the cut.
module gsic_rd_est #(
    parameter AXI_ADDR_W = 40
) (
    clk,
    rst_n,
    run,
    flush,
    job_start,
    setup,
    cfg_op,
    cfg_nsym,
    cfg_prb_first,
    cfg_prb_count,
    cfg_prior_addr,
    stream_bytes,
    cut_valid,
    cut_re,
    vbar_free,
    est_fill_start,
    est_fill_set,
    pick,
    e_ready,
    e_issued_all,
    e_addr,
    e_arlen,
    e_prb_done,
    e_prb_abs,
    e_re,
    e_run_start,
    e_offset,
    wr_en,
    wr_data,
    wr_first,
    wr_offset,
    wr_re,
    drop,
    est_valid,
    est_ready,
    est_data,
    est_first,
    est_offset
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTE_W = 8;
  localparam FACTOR_W = 8;
  localparam PRODUCT_W = 15;
  localparam FACTORS = EST_RUNS_MAX + 1;
  localparam RUN_RES_W = 4;
  localparam RUN_IDX_W = 2;
  localparam RUN_BEATS_W = 4;
  localparam SPAN_W = 11;
  localparam BURST_W = 3;
  localparam LEN_W = 2;
  localparam SLOT_ADDR_W = 2;
  localparam SLOT_COUNT_W = 3;
  localparam PAGE_BEAT_W = AXI_PAGE_SHIFT - AXI_BEAT_SHIFT;
  localparam BEAT_ADDR_W = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam [SLOT_COUNT_W-1:0] SLOTS_ALL = EST_BUF_BEATS;
  localparam [NSYM_W-1:0] NSYM_SPREAD = 4'd4;

  // Factor index of the run length and of the PRB length; factors 1 to 3
  // are the offsets of runs 1 to 3
  localparam FACTOR_RUN = 0;
  localparam FACTOR_PRB = EST_RUNS_MAX;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire flush;
  input wire job_start;
  input wire setup;

  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  // The prior stream starts on a beat
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ADDR_W-1:0] cfg_prior_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BYTE_W-1:0] stream_bytes;
  input wire cut_valid;
  input wire [RE_W-1:0] cut_re;

  input wire [VBAR_SETS-1:0] vbar_free;
  output wire est_fill_start;
  output wire est_fill_set;

  input wire pick;
  output wire e_ready;
  output wire e_issued_all;
  output wire [AXI_ADDR_W-1:0] e_addr;
  output wire [LEN_W-1:0] e_arlen;
  output wire [PRB_W-1:0] e_prb_done;
  output wire [PRB_W-1:0] e_prb_abs;
  output wire [RE_W-1:0] e_re;
  output wire e_run_start;
  output wire [EST_OFFSET_W-1:0] e_offset;

  input wire wr_en;
  input wire [AXI_DATA_W-1:0] wr_data;
  input wire wr_first;
  input wire [EST_OFFSET_W-1:0] wr_offset;
  input wire [RE_W-1:0] wr_re;
  input wire drop;

  output wire est_valid;
  input wire est_ready;
  output wire [AXI_DATA_W-1:0] est_data;
  output wire est_first;
  output wire [EST_OFFSET_W-1:0] est_offset;

  // Run shape: n_s = min(nsym, 4) runs of 12 / n_s REs, run i from symbol
  // t_i = floor(i nsym / n_s), which is i below 4 symbols and i nsym / 4
  // from there on
  wire nsym_spread = (cfg_nsym >= NSYM_SPREAD);
  wire [RUN_IDX_W-1:0] runs_last = nsym_spread ? 2'd3 : cfg_nsym[RUN_IDX_W-1:0] - 1'b1;
  reg [RUN_RES_W-1:0] run_res;

  always @* begin
    case (cfg_nsym)
      4'd1: run_res = 4'd12;
      4'd2: run_res = 4'd6;
      4'd3: run_res = 4'd4;
      default: run_res = 4'd3;
    endcase
  end

  // Only the quotient by 4 of 3 nsym is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NSYM_W+1:0] nsym_triple = {2'b00, cfg_nsym} + {1'b0, cfg_nsym, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NSYM_W-1:0] sym1 = nsym_spread ? {2'b00, cfg_nsym[NSYM_W-1:2]} : 4'd1;
  wire [NSYM_W-1:0] sym2 = nsym_spread ? {1'b0, cfg_nsym[NSYM_W-1:1]} : 4'd2;
  wire [NSYM_W-1:0] sym3 = nsym_spread ? nsym_triple[NSYM_W+1:2] : 4'd3;

  // First RE of run i within the PRB, 12 t_i + i * RUN
  function [FACTOR_W-1:0] run_first_re;
    input [NSYM_W-1:0] symbol;
    input [FACTOR_W-1:0] subcarrier;
    begin
      run_first_re = {1'b0, symbol, 3'b000} + {2'b00, symbol, 2'b00} + subcarrier;
    end
  endfunction

  wire [FACTOR_W-1:0] sub1 = {4'd0, run_res};
  wire [FACTOR_W-1:0] sub2 = {3'd0, run_res, 1'b0};
  wire [FACTOR_W-1:0] sub3 = sub1 + sub2;

  wire [FACTOR_W-1:0] prb_res = {1'b0, cfg_nsym, 3'b000} + {2'b00, cfg_nsym, 2'b00};
  reg [FACTOR_W-1:0] factor_load[0:FACTORS-1];

  always @* begin
    factor_load[FACTOR_RUN] = sub1;
    factor_load[1] = run_first_re(sym1, sub1);
    factor_load[2] = run_first_re(sym2, sub2);
    factor_load[3] = run_first_re(sym3, sub3);
    factor_load[FACTOR_PRB] = prb_res;
  end

  // Control state
  reg active_reg;
  reg active_next;
  reg load_reg;
  reg load_next;
  reg [PRB_W-1:0] prb_reg;
  reg [PRB_W-1:0] prb_next;
  reg [RUN_IDX_W-1:0] run_idx_reg;
  reg [RUN_IDX_W-1:0] run_idx_next;
  reg [RUN_IDX_W-1:0] runs_last_reg;
  reg [RUN_IDX_W-1:0] runs_last_next;
  reg loaded_reg;
  reg loaded_next;
  reg run_start_reg;
  reg run_start_next;
  reg [RUN_BEATS_W-1:0] run_left_reg;
  reg [RUN_BEATS_W-1:0] run_left_next;
  reg owned_reg;
  reg owned_next;
  reg [VBAR_SETS-1:0] claim_reg;
  reg [VBAR_SETS-1:0] claim_next;
  reg fill_start_reg;
  reg fill_start_next;
  reg fill_set_reg;
  reg fill_set_next;

  // Datapath state
  reg [FACTOR_W-1:0] factor_reg[0:FACTORS-1];
  reg [FACTOR_W-1:0] factor_next[0:FACTORS-1];
  reg [PRODUCT_W-1:0] product_reg[0:FACTORS-1];
  reg [PRODUCT_W-1:0] product_next[0:FACTORS-1];
  reg [PRODUCT_W-1:0] addend_reg;
  reg [PRODUCT_W-1:0] addend_next;
  reg [PRB_W-1:0] prb_abs_reg;
  reg [PRB_W-1:0] prb_abs_next;
  reg [RE_W-1:0] prb_re_reg;
  reg [RE_W-1:0] prb_re_next;
  reg [AXI_ADDR_W-1:0] prb_addr_reg;
  reg [AXI_ADDR_W-1:0] prb_addr_next;
  reg [BEAT_ADDR_W-1:0] run_beat_reg;
  reg [BEAT_ADDR_W-1:0] run_beat_next;
  reg [EST_OFFSET_W-1:0] run_offset_reg;
  reg [EST_OFFSET_W-1:0] run_offset_next;

  integer factor;

  // Run and PRB lengths in bytes, and the offset of the next run
  wire [SPAN_W-1:0] run_bytes = product_reg[FACTOR_RUN][SPAN_W-1:0];
  wire [PRODUCT_W-1:0] prb_bytes = product_reg[FACTOR_PRB];
  reg [PRODUCT_W-1:0] run_offset_bytes;

  always @* begin
    case (run_idx_reg)
      2'd1: run_offset_bytes = product_reg[1];
      2'd2: run_offset_bytes = product_reg[2];
      2'd3: run_offset_bytes = product_reg[3];
      default: run_offset_bytes = {PRODUCT_W{1'b0}};
    endcase
  end

  // The run's first byte, and the beats from the one that holds it to the
  // one that holds its last byte
  wire [AXI_ADDR_W-1:0] run_first_byte = prb_addr_reg +
      {{(AXI_ADDR_W - PRODUCT_W) {1'b0}}, run_offset_bytes};
  wire [EST_OFFSET_W-1:0] run_first_offset = run_first_byte[EST_OFFSET_W-1:0];
  // Only the beat count of the span is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] run_span = {{(SPAN_W - EST_OFFSET_W) {1'b0}}, run_first_offset} + run_bytes -
      1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RUN_BEATS_W-1:0] run_beats = run_span[SPAN_W-1:AXI_BEAT_SHIFT] + 1'b1;

  // Next burst: at most 4 beats, the beats left in the run and the page end
  wire [BURST_W-1:0] len;

  gsic_rd_burst #(
      .PAGE_BEAT_W(PAGE_BEAT_W),
      .CHUNK_W    (RUN_BEATS_W),
      .BURST_W    (BURST_W)
  ) u_burst (
      .page_beat(run_beat_reg[PAGE_BEAT_W-1:0]),
      .remaining(run_left_reg),
      .beats    (len)
  );

  wire [RUN_BEATS_W-1:0] run_left_after = run_left_reg - {1'b0, len};
  wire [BEAT_ADDR_W-1:0] run_beat_after = run_beat_reg + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, len};

  // Slot counts, from the buffer below
  reg [SLOT_COUNT_W-1:0] free_reg;
  reg [SLOT_COUNT_W-1:0] free_next;

  wire set = prb_reg[0];
  wire set_ok = vbar_free[set] && !claim_reg[set];
  wire prb_left = (prb_reg < cfg_prb_count);
  wire prb_cut = cut_valid && (prb_re_reg >= cut_re);
  wire room = (free_reg >= len);

  // Setup products: five shift-add multiplies by B, one factor bit a step.
  // B is ready one cycle after job_start.
  always @* begin
    active_next    = active_reg;
    load_next      = 1'b0;
    runs_last_next = runs_last_reg;
    addend_next    = addend_reg;
    for (factor = 0; factor < FACTORS; factor = factor + 1) begin
      factor_next[factor]  = factor_reg[factor];
      product_next[factor] = product_reg[factor];
    end

    if (job_start && !flush) begin
      load_next      = 1'b1;
      runs_last_next = runs_last;
      for (factor = 0; factor < FACTORS; factor = factor + 1) begin
        factor_next[factor]  = factor_load[factor];
        product_next[factor] = {PRODUCT_W{1'b0}};
      end
    end else if (load_reg) begin
      addend_next = {{(PRODUCT_W - BYTE_W) {1'b0}}, stream_bytes};
    end else if (setup) begin
      addend_next = {addend_reg[PRODUCT_W-2:0], 1'b0};
      for (factor = 0; factor < FACTORS; factor = factor + 1) begin
        if (factor_reg[factor][0]) begin
          product_next[factor] = product_reg[factor] + addend_reg;
        end
        factor_next[factor] = {1'b0, factor_reg[factor][FACTOR_W-1:1]};
      end
    end

    if (flush || job_start) begin
      active_next = job_start && !flush && (cfg_op == OP_SOFT);
    end
  end

  // Cursor: load a run, then issue its bursts; a PRB takes its vbar set
  // with its first burst
  always @* begin
    prb_next        = prb_reg;
    prb_abs_next    = prb_abs_reg;
    prb_re_next     = prb_re_reg;
    prb_addr_next   = prb_addr_reg;
    run_idx_next    = run_idx_reg;
    loaded_next     = loaded_reg;
    run_start_next  = run_start_reg;
    run_left_next   = run_left_reg;
    run_beat_next   = run_beat_reg;
    run_offset_next = run_offset_reg;
    owned_next      = owned_reg;
    fill_start_next = 1'b0;
    fill_set_next   = fill_set_reg;

    // A claimed set stays unusable until sched has dropped its free flag
    claim_next      = claim_reg & vbar_free;

    if (active_reg && !setup && !loaded_reg && prb_left && !prb_cut) begin
      loaded_next     = 1'b1;
      run_start_next  = 1'b1;
      run_left_next   = run_beats;
      run_beat_next   = run_first_byte[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
      run_offset_next = run_first_offset;
    end

    if (pick) begin
      if (!owned_reg) begin
        owned_next      = 1'b1;
        claim_next[set] = 1'b1;
        fill_start_next = 1'b1;
        fill_set_next   = set;
      end
      run_start_next = 1'b0;
      run_left_next  = run_left_after;
      run_beat_next  = run_beat_after;
      if (run_left_after == {RUN_BEATS_W{1'b0}}) begin
        loaded_next = 1'b0;
        if (run_idx_reg == runs_last_reg) begin
          run_idx_next  = {RUN_IDX_W{1'b0}};
          owned_next    = 1'b0;
          prb_next      = prb_reg + 1'b1;
          prb_abs_next  = prb_abs_reg + 1'b1;
          prb_re_next   = prb_re_reg + {{(RE_W - FACTOR_W) {1'b0}}, prb_res};
          prb_addr_next = prb_addr_reg + {{(AXI_ADDR_W - PRODUCT_W) {1'b0}}, prb_bytes};
        end else begin
          run_idx_next = run_idx_reg + 1'b1;
        end
      end
    end

    if (flush || job_start) begin
      prb_next        = {PRB_W{1'b0}};
      prb_abs_next    = cfg_prb_first;
      prb_re_next     = {RE_W{1'b0}};
      prb_addr_next   = {cfg_prior_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT], {AXI_BEAT_SHIFT{1'b0}}};
      run_idx_next    = {RUN_IDX_W{1'b0}};
      loaded_next     = 1'b0;
      owned_next      = 1'b0;
      claim_next      = {VBAR_SETS{1'b0}};
      fill_start_next = 1'b0;
    end
  end

  // Landing buffer: 4 beat slots in flops, each free, reserved (burst
  // issued, beat not landed) or held. Beats land in issue order, so the
  // slot reserved for a beat is the next write slot, and the 2-bit pointers
  // wrap at the buffer's 4 slots.
  reg [AXI_DATA_W-1:0] slot_data[0:EST_BUF_BEATS-1];
  reg [EST_OFFSET_W-1:0] slot_offset[0:EST_BUF_BEATS-1];
  reg [RE_W-1:0] slot_re[0:EST_BUF_BEATS-1];
  reg [EST_BUF_BEATS-1:0] slot_first;

  reg [SLOT_COUNT_W-1:0] reserved_reg;
  reg [SLOT_COUNT_W-1:0] reserved_next;
  reg [SLOT_COUNT_W-1:0] held_reg;
  reg [SLOT_COUNT_W-1:0] held_next;
  reg [SLOT_ADDR_W-1:0] wr_ptr_reg;
  reg [SLOT_ADDR_W-1:0] wr_ptr_next;
  reg [SLOT_ADDR_W-1:0] rd_ptr_reg;
  reg [SLOT_ADDR_W-1:0] rd_ptr_next;
  reg shown_reg;
  reg shown_next;

  // A head beat whose PRB the cut has reached leaves without being offered,
  // unless it was already offered, because est_valid then holds until taken
  wire stop = flush || job_start || !run;

  // Every slot reserved or held, watched by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  wire buf_full = (free_reg == {SLOT_COUNT_W{1'b0}});
  /* verilator lint_on UNUSEDSIGNAL */

  wire head_here = (held_reg != {SLOT_COUNT_W{1'b0}}) && !stop;
  wire head_cut = cut_valid && (slot_re[rd_ptr_reg] >= cut_re);
  wire offer = head_here && (shown_reg || !head_cut);
  wire pop = offer && est_ready;
  wire discard = head_here && !shown_reg && head_cut;

  always @* begin
    free_next     = free_reg;
    reserved_next = reserved_reg;
    held_next     = held_reg;
    wr_ptr_next   = wr_ptr_reg;
    rd_ptr_next   = rd_ptr_reg;
    shown_next    = offer && !est_ready;

    if (pick) begin
      free_next     = free_next - len;
      reserved_next = reserved_next + len;
    end
    if (wr_en || drop) begin
      reserved_next = reserved_next - 1'b1;
    end
    if (drop) begin
      free_next = free_next + 1'b1;
    end
    if (pop || discard) begin
      free_next = free_next + 1'b1;
    end

    if (wr_en) begin
      wr_ptr_next = wr_ptr_reg + 1'b1;
    end
    if (pop || discard) begin
      rd_ptr_next = rd_ptr_reg + 1'b1;
    end
    if (wr_en && !(pop || discard)) begin
      held_next = held_reg + 1'b1;
    end else if (!wr_en && (pop || discard)) begin
      held_next = held_reg - 1'b1;
    end

    // Held empty through a flush, so beats that return during it are dropped
    if (flush || job_start) begin
      free_next     = SLOTS_ALL;
      reserved_next = {SLOT_COUNT_W{1'b0}};
      held_next     = {SLOT_COUNT_W{1'b0}};
      wr_ptr_next   = {SLOT_ADDR_W{1'b0}};
      rd_ptr_next   = {SLOT_ADDR_W{1'b0}};
      shown_next    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      load_reg       <= 1'b0;
      prb_reg        <= {PRB_W{1'b0}};
      run_idx_reg    <= {RUN_IDX_W{1'b0}};
      runs_last_reg  <= {RUN_IDX_W{1'b0}};
      loaded_reg     <= 1'b0;
      run_start_reg  <= 1'b0;
      run_left_reg   <= {RUN_BEATS_W{1'b0}};
      owned_reg      <= 1'b0;
      claim_reg      <= {VBAR_SETS{1'b0}};
      fill_start_reg <= 1'b0;
      fill_set_reg   <= 1'b0;
      free_reg       <= SLOTS_ALL;
      reserved_reg   <= {SLOT_COUNT_W{1'b0}};
      held_reg       <= {SLOT_COUNT_W{1'b0}};
      wr_ptr_reg     <= {SLOT_ADDR_W{1'b0}};
      rd_ptr_reg     <= {SLOT_ADDR_W{1'b0}};
      shown_reg      <= 1'b0;
    end else begin
      active_reg     <= active_next;
      load_reg       <= load_next;
      prb_reg        <= prb_next;
      run_idx_reg    <= run_idx_next;
      runs_last_reg  <= runs_last_next;
      loaded_reg     <= loaded_next;
      run_start_reg  <= run_start_next;
      run_left_reg   <= run_left_next;
      owned_reg      <= owned_next;
      claim_reg      <= claim_next;
      fill_start_reg <= fill_start_next;
      fill_set_reg   <= fill_set_next;
      free_reg       <= free_next;
      reserved_reg   <= reserved_next;
      held_reg       <= held_next;
      wr_ptr_reg     <= wr_ptr_next;
      rd_ptr_reg     <= rd_ptr_next;
      shown_reg      <= shown_next;
    end
  end

  always @(posedge clk) begin
    for (factor = 0; factor < FACTORS; factor = factor + 1) begin
      factor_reg[factor]  <= factor_next[factor];
      product_reg[factor] <= product_next[factor];
    end
    addend_reg     <= addend_next;
    prb_abs_reg    <= prb_abs_next;
    prb_re_reg     <= prb_re_next;
    prb_addr_reg   <= prb_addr_next;
    run_beat_reg   <= run_beat_next;
    run_offset_reg <= run_offset_next;
    if (wr_en) begin
      slot_data[wr_ptr_reg]   <= wr_data;
      slot_offset[wr_ptr_reg] <= wr_offset;
      slot_re[wr_ptr_reg]     <= wr_re;
      slot_first[wr_ptr_reg]  <= wr_first;
    end
  end

  assign est_fill_start = fill_start_reg && run;
  assign est_fill_set = fill_set_reg;
  assign e_ready = active_reg && !setup && loaded_reg && !prb_cut && room && (owned_reg || set_ok);
  assign e_issued_all = !active_reg || !prb_left || prb_cut;
  assign e_addr = {run_beat_reg, {AXI_BEAT_SHIFT{1'b0}}};
  assign e_arlen = len[LEN_W-1:0] - 1'b1;
  assign e_prb_done = active_reg ? prb_reg : {PRB_W{1'b1}};
  assign e_prb_abs = prb_abs_reg;
  assign e_re = prb_re_reg;
  assign e_run_start = run_start_reg;
  assign e_offset = run_start_reg ? run_offset_reg : {EST_OFFSET_W{1'b0}};
  assign est_valid = offer;
  assign est_data = slot_data[rd_ptr_reg];
  assign est_first = slot_first[rd_ptr_reg];
  assign est_offset = slot_offset[rd_ptr_reg];

endmodule
