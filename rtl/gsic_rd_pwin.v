// Prior stream cursor of gsic_rd_issue, for op SOFT.
// During job setup we form B (prior bytes per RE), q0 and r0 of 128 / B by a
// serial divide, the stream's beat count by two shift-add multiplies, and Qp
// and Rp of q0 / (12 nsym) for the landing side. The cursor then offers
// bursts of up to 4 beats, cut at 4 KB, whenever the prior buffer has room
// for the whole burst, and steps F, the first RE of the next beat, one beat
// a cycle behind the issued bursts for the order rule on y.
module gsic_rd_pwin #(
    parameter AXI_ADDR_W = 40
) (
    clk,
    rst_n,
    flush,
    job_start,
    setup,
    step,
    cfg_op,
    cfg_layers,
    cfg_qam,
    cfg_nsym,
    cfg_prb_count,
    cfg_prior_addr,
    free_slots,
    cut_valid,
    cut_re,
    pick_p,
    p_active,
    p_ready,
    p_issued_all,
    p_addr,
    p_arlen,
    p_first_re,
    stream_bytes,
    stream_q0,
    stream_r0,
    stream_qp,
    stream_rp,
    stream_res
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_W = 5;
  localparam BURST_W = 3;
  localparam LEN_W = 2;
  localparam CLAMP_W = 4;
  localparam SLOT_COUNT_W = 4;
  localparam LAG_W = 4;
  localparam QM_SUM_W = 7;
  localparam QAM_LAYERS = DESC_QAM_W / QAM_W;
  localparam BYTE_W = 8;
  localparam QUOT_W = 7;
  localparam REM_W = 9;
  localparam RE_PRB_W = 8;
  localparam QP_W = 3;
  localparam QP_REM_W = RE_PRB_W + QP_W;
  localparam TOTAL_W = 24;
  localparam BEATS_W = 17;
  localparam PAGE_BEAT_W = AXI_PAGE_SHIFT - AXI_BEAT_SHIFT;
  localparam BEAT_ADDR_W = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam [STEP_W-1:0] STEP_DIV_LAST = 5'd7;
  localparam [STEP_W-1:0] STEP_QP_LOAD = 5'd8;
  localparam [STEP_W-1:0] STEP_QP_LAST = 5'd11;
  localparam [STEP_W-1:0] STEP_NB_LAST = 5'd3;
  localparam [STEP_W-1:0] STEP_MUL_LOAD = 5'd4;
  localparam [STEP_W-1:0] STEP_MUL_LAST = 5'd13;
  localparam [STEP_W-1:0] STEP_BEATS = 5'd14;
  localparam [BYTE_W-1:0] BEAT_DIVIDEND = 8'h80;
  localparam [TOTAL_W-1:0] BEAT_ROUND = 24'd127;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire setup;
  input wire [STEP_W-1:0] step;

  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [DESC_QAM_W-1:0] cfg_qam;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [PRB_W-1:0] cfg_prb_count;
  // The prior stream starts on a beat
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ADDR_W-1:0] cfg_prior_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [SLOT_COUNT_W-1:0] free_slots;
  input wire cut_valid;
  input wire [RE_W-1:0] cut_re;
  input wire pick_p;

  output wire p_active;
  output wire p_ready;
  output wire p_issued_all;
  output wire [AXI_ADDR_W-1:0] p_addr;
  output wire [LEN_W-1:0] p_arlen;
  output wire [RE_W-1:0] p_first_re;
  output wire [BYTE_W-1:0] stream_bytes;
  output wire [QUOT_W-1:0] stream_q0;
  output wire [QUOT_W-1:0] stream_r0;
  output wire [QP_W-1:0] stream_qp;
  output wire [RE_PRB_W-1:0] stream_rp;
  output wire [RE_PRB_W-1:0] stream_res;

  // Prior bytes per RE: sum of Qm = 2 (code + 1) over the job's layers, as
  // an adder tree (node n adds nodes 2n + 1 and 2n + 2, leaves from 15)
  reg [QM_SUM_W-1:0] qm_tree[0:2*QAM_LAYERS-2];
  integer node;

  always @* begin
    for (node = 0; node < QAM_LAYERS; node = node + 1) begin
      if (node < cfg_layers) begin
        qm_tree[QAM_LAYERS-1+node] = {{(QM_SUM_W - QAM_W) {1'b0}}, cfg_qam[QAM_W*node+:QAM_W]} + 1'b1;
      end else begin
        qm_tree[QAM_LAYERS-1+node] = {QM_SUM_W{1'b0}};
      end
    end
    for (node = QAM_LAYERS - 2; node >= 0; node = node - 1) begin
      qm_tree[node] = qm_tree[2*node+1] + qm_tree[2*node+2];
    end
  end

  wire [QM_SUM_W-1:0] qm_half_sum = qm_tree[0];

  // Control state
  reg active_reg;
  reg active_next;
  reg [BEATS_W-1:0] left_reg;
  reg [BEATS_W-1:0] left_next;
  reg [LAG_W-1:0] lag_reg;
  reg [LAG_W-1:0] lag_next;
  reg [RE_W-1:0] f_reg;
  reg [RE_W-1:0] f_next;
  reg [QUOT_W-1:0] f_rem_reg;
  reg [QUOT_W-1:0] f_rem_next;

  // Datapath state
  reg [BYTE_W-1:0] bytes_reg;
  reg [BYTE_W-1:0] bytes_next;
  reg [RE_PRB_W-1:0] res_reg;
  reg [RE_PRB_W-1:0] res_next;
  reg [REM_W-1:0] div_rem_reg;
  reg [REM_W-1:0] div_rem_next;
  reg [BYTE_W-1:0] div_quot_reg;
  reg [BYTE_W-1:0] div_quot_next;
  reg [BYTE_W-1:0] div_bits_reg;
  reg [BYTE_W-1:0] div_bits_next;
  reg [QUOT_W-1:0] q0_reg;
  reg [QUOT_W-1:0] q0_next;
  reg [QUOT_W-1:0] r0_reg;
  reg [QUOT_W-1:0] r0_next;
  reg [QP_REM_W-1:0] qp_rem_reg;
  reg [QP_REM_W-1:0] qp_rem_next;
  reg [QP_REM_W-1:0] qp_div_reg;
  reg [QP_REM_W-1:0] qp_div_next;
  reg [QP_W-1:0] qp_reg;
  reg [QP_W-1:0] qp_next;
  reg [TOTAL_W-1:0] mul_acc_reg;
  reg [TOTAL_W-1:0] mul_acc_next;
  reg [TOTAL_W-1:0] mul_addend_reg;
  reg [TOTAL_W-1:0] mul_addend_next;
  reg [PRB_W-1:0] mul_bits_reg;
  reg [PRB_W-1:0] mul_bits_next;
  reg [AXI_ADDR_W-1:0] addr_reg;
  reg [AXI_ADDR_W-1:0] addr_next;

  // Serial divide step of 128 / B
  wire [REM_W-1:0] div_shift = {div_rem_reg[REM_W-2:0], div_bits_reg[BYTE_W-1]};
  wire div_fits = (div_shift >= {{(REM_W - BYTE_W) {1'b0}}, bytes_reg});
  wire [REM_W-1:0] div_sub = div_shift - {{(REM_W - BYTE_W) {1'b0}}, bytes_reg};

  // Divide step of q0 / (12 nsym)
  wire qp_fits = (qp_rem_reg >= qp_div_reg);

  // Products: 12 nsym B and the stream's beat count
  wire [TOTAL_W-1:0] res_bytes = {mul_acc_reg[TOTAL_W-4:0], 3'b000} +
      {mul_acc_reg[TOTAL_W-3:0], 2'b00};
  // Only the beat count of the rounded-up length is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TOTAL_W-1:0] total_rounded = mul_acc_reg + BEAT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  // Next burst: at most 4 beats, the beats left and the page end
  wire [CLAMP_W-1:0] left_clamped = (|left_reg[BEATS_W-1:2]) ? 4'd4 : {2'b00, left_reg[1:0]};
  wire [BURST_W-1:0] len;

  gsic_rd_burst #(
      .PAGE_BEAT_W(PAGE_BEAT_W),
      .CHUNK_W    (CLAMP_W),
      .BURST_W    (BURST_W)
  ) u_burst (
      .page_beat(addr_reg[AXI_PAGE_SHIFT-1:AXI_BEAT_SHIFT]),
      .remaining(left_clamped),
      .beats    (len)
  );

  wire [BEAT_ADDR_W-1:0] beat_addr = addr_reg[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
  wire [BEAT_ADDR_W-1:0] beat_after = beat_addr + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, len};

  // F steps one beat a cycle: q0 more REs, and one more when the remainder wraps
  wire [BYTE_W-1:0] f_rem_sum = {1'b0, f_rem_reg} + {1'b0, r0_reg};
  wire f_carry = (f_rem_sum >= bytes_reg);
  wire [QUOT_W-1:0] f_rem_wrapped = f_rem_sum[QUOT_W-1:0] - bytes_reg[QUOT_W-1:0];
  wire f_step = (lag_reg != {LAG_W{1'b0}});

  // A burst waits until F has caught up, so that the cut test sees the F of
  // its own first beat
  wire stream_cut = cut_valid && (f_reg >= cut_re);
  wire room = ({1'b0, free_slots} >= {2'b00, len});

  // Setup arithmetic
  always @* begin
    bytes_next      = bytes_reg;
    res_next        = res_reg;
    div_rem_next    = div_rem_reg;
    div_quot_next   = div_quot_reg;
    div_bits_next   = div_bits_reg;
    q0_next         = q0_reg;
    r0_next         = r0_reg;
    qp_rem_next     = qp_rem_reg;
    qp_div_next     = qp_div_reg;
    qp_next         = qp_reg;
    mul_acc_next    = mul_acc_reg;
    mul_addend_next = mul_addend_reg;
    mul_bits_next   = mul_bits_reg;

    if (job_start && !flush) begin
      bytes_next      = {qm_half_sum, 1'b0};
      res_next        = {1'b0, cfg_nsym, 3'b000} + {2'b00, cfg_nsym, 2'b00};
      div_rem_next    = {REM_W{1'b0}};
      div_quot_next   = {BYTE_W{1'b0}};
      div_bits_next   = BEAT_DIVIDEND;
      mul_acc_next    = {TOTAL_W{1'b0}};
      mul_addend_next = {{(TOTAL_W - QM_SUM_W - 1) {1'b0}}, qm_half_sum, 1'b0};
      mul_bits_next   = {{(PRB_W - NSYM_W) {1'b0}}, cfg_nsym};
    end else if (setup && !flush) begin
      // 128 / B, one quotient bit a step
      if (step <= STEP_DIV_LAST) begin
        div_bits_next = {div_bits_reg[BYTE_W-2:0], 1'b0};
        div_quot_next = {div_quot_reg[BYTE_W-2:0], div_fits};
        div_rem_next  = div_fits ? div_sub : div_shift;
      end

      // q0 / (12 nsym), quotient bits 2 to 0
      if (step == STEP_QP_LOAD) begin
        q0_next     = div_quot_reg[QUOT_W-1:0];
        r0_next     = div_rem_reg[QUOT_W-1:0];
        qp_rem_next = {{(QP_REM_W - BYTE_W) {1'b0}}, div_quot_reg};
        qp_div_next = {1'b0, res_reg, 2'b00};
        qp_next     = {QP_W{1'b0}};
      end else if ((step > STEP_QP_LOAD) && (step <= STEP_QP_LAST)) begin
        qp_next     = {qp_reg[QP_W-2:0], qp_fits};
        qp_rem_next = qp_fits ? (qp_rem_reg - qp_div_reg) : qp_rem_reg;
        qp_div_next = {1'b0, qp_div_reg[QP_REM_W-1:1]};
      end

      // nsym B, then 12 nsym B times prb_count
      if ((step <= STEP_NB_LAST) || ((step > STEP_MUL_LOAD) && (step <= STEP_MUL_LAST))) begin
        if (mul_bits_reg[0]) begin
          mul_acc_next = mul_acc_reg + mul_addend_reg;
        end
        mul_addend_next = {mul_addend_reg[TOTAL_W-2:0], 1'b0};
        mul_bits_next   = {1'b0, mul_bits_reg[PRB_W-1:1]};
      end else if (step == STEP_MUL_LOAD) begin
        mul_acc_next    = {TOTAL_W{1'b0}};
        mul_addend_next = res_bytes;
        mul_bits_next   = cfg_prb_count;
      end
    end
  end

  // Cursor and F
  always @* begin
    active_next = active_reg;
    left_next   = left_reg;
    lag_next    = lag_reg;
    f_next      = f_reg;
    f_rem_next  = f_rem_reg;
    addr_next   = addr_reg;

    if (f_step) begin
      lag_next   = lag_reg - 1'b1;
      f_next     = f_reg + {{(RE_W - QUOT_W) {1'b0}}, q0_reg} + {{(RE_W - 1) {1'b0}}, f_carry};
      f_rem_next = f_carry ? f_rem_wrapped : f_rem_sum[QUOT_W-1:0];
    end
    if (pick_p) begin
      lag_next  = lag_next + {{(LAG_W - BURST_W) {1'b0}}, len};
      left_next = left_reg - {{(BEATS_W - BURST_W) {1'b0}}, len};
      addr_next = {beat_after, {AXI_BEAT_SHIFT{1'b0}}};
    end
    if (setup && (step == STEP_BEATS) && active_reg) begin
      left_next = total_rounded[AXI_BEAT_SHIFT+:BEATS_W];
    end

    if (flush || job_start) begin
      active_next = job_start && !flush && (cfg_op == OP_SOFT);
      left_next   = {BEATS_W{1'b0}};
      lag_next    = {LAG_W{1'b0}};
      f_next      = {RE_W{1'b0}};
      f_rem_next  = {QUOT_W{1'b0}};
      addr_next   = {cfg_prior_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT], {AXI_BEAT_SHIFT{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      left_reg   <= {BEATS_W{1'b0}};
      lag_reg    <= {LAG_W{1'b0}};
      f_reg      <= {RE_W{1'b0}};
      f_rem_reg  <= {QUOT_W{1'b0}};
    end else begin
      active_reg <= active_next;
      left_reg   <= left_next;
      lag_reg    <= lag_next;
      f_reg      <= f_next;
      f_rem_reg  <= f_rem_next;
    end
  end

  always @(posedge clk) begin
    bytes_reg      <= bytes_next;
    res_reg        <= res_next;
    div_rem_reg    <= div_rem_next;
    div_quot_reg   <= div_quot_next;
    div_bits_reg   <= div_bits_next;
    q0_reg         <= q0_next;
    r0_reg         <= r0_next;
    qp_rem_reg     <= qp_rem_next;
    qp_div_reg     <= qp_div_next;
    qp_reg         <= qp_next;
    mul_acc_reg    <= mul_acc_next;
    mul_addend_reg <= mul_addend_next;
    mul_bits_reg   <= mul_bits_next;
    addr_reg       <= addr_next;
  end

  assign p_active = active_reg;
  assign p_ready      = active_reg && !setup && (left_reg != {BEATS_W{1'b0}}) && !f_step &&
      !stream_cut && room;
  assign p_issued_all = !active_reg || (left_reg == {BEATS_W{1'b0}}) || stream_cut;
  assign p_addr = addr_reg;
  assign p_arlen = len[LEN_W-1:0] - 1'b1;
  assign p_first_re = f_reg;
  assign stream_bytes = bytes_reg;
  assign stream_q0 = q0_reg;
  assign stream_r0 = r0_reg;
  assign stream_qp = qp_reg;
  assign stream_rp = qp_rem_reg[RE_PRB_W-1:0];
  assign stream_res = res_reg;

endmodule
