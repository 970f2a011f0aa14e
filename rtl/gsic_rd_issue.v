// Read issue side of gsic_rd: job setup, the burst choice and the AR port.
// At job start we form the first H chunk address by shift-add, while
// gsic_rd_ywin forms the y window. The cursors of H (gsic_rd_hwin), y
// (gsic_rd_ywin) and the prior stream (gsic_rd_pwin) then offer bursts cut at
// each chunk end and every 4 KB boundary. Descriptor fetches win the AR slot,
// then H, then in op SOFT the estimate read (gsic_rd_est) and the prior
// stream, then y, and every burst pushes its tag for the landing side.
module gsic_rd_issue #(
    parameter AXI_ADDR_W = 40
) (
    clk,
    rst_n,
    run,
    flush,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arlen,
    desc_req_valid,
    desc_req_ready,
    desc_req_addr,
    job_start,
    cfg_op,
    cfg_ant,
    cfg_layers,
    cfg_qam,
    cfg_prb_first,
    cfg_prb_count,
    cfg_nsym,
    cfg_y_addr,
    cfg_y_stride,
    cfg_h_addr,
    cfg_h_stride,
    cfg_rd_lead,
    cfg_prior_addr,
    h_bank_free,
    h_fill_start,
    h_fill_bank,
    h_land_valid,
    h_land_bank,
    h_land_err,
    tag_push,
    tag_h,
    tag_y,
    tag_p,
    tag_e,
    tag_bank,
    tag_prb,
    tag_re,
    tag_pos,
    tag_len,
    ret_valid,
    ret_h,
    ret_job,
    ret_bank,
    ret_err,
    y_pop,
    e_ready,
    e_issued_all,
    e_addr,
    e_arlen,
    e_prb_done,
    pick_e,
    setup,
    pb_free_slots,
    pb_reserve,
    pb_reserve_beats,
    stream_bytes,
    stream_q0,
    stream_r0,
    stream_qp,
    stream_rp,
    stream_res,
    cut_valid,
    cut_re,
    rd_done,
    rd_idle
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BURST_W = 3;
  localparam LEN_W = 2;
  localparam CHUNK_W = 6;
  localparam POS_W = 17;
  localparam OUT_W = 5;
  localparam STEP_W = 5;
  localparam LEAD_W = 16;
  localparam RE_PRB_W = 8;
  localparam SLOT_COUNT_W = 4;
  localparam BYTE_W = 8;
  localparam QUOT_W = 7;
  localparam QP_W = 3;
  localparam [STEP_W-1:0] SETUP_BASE = 5'd1;
  localparam [STEP_W-1:0] SETUP_LAST = 5'd16;
  localparam [OUT_W-1:0] OUT_MAX = RD_MAX_OUTSTANDING;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire flush;

  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;

  input wire desc_req_valid;
  output wire desc_req_ready;
  input wire [AXI_ADDR_W-1:0] desc_req_addr;

  input wire job_start;
  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [DESC_QAM_W-1:0] cfg_qam;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [AXI_ADDR_W-1:0] cfg_y_addr;
  input wire [DESC_STRIDE_W-1:0] cfg_y_stride;
  input wire [AXI_ADDR_W-1:0] cfg_h_addr;
  input wire [DESC_STRIDE_W-1:0] cfg_h_stride;
  input wire [LEAD_W-1:0] cfg_rd_lead;
  input wire [AXI_ADDR_W-1:0] cfg_prior_addr;

  input wire [1:0] h_bank_free;
  output wire h_fill_start;
  output wire h_fill_bank;
  output wire h_land_valid;
  output wire h_land_bank;
  output wire h_land_err;

  output wire tag_push;
  output reg tag_h;
  output reg tag_y;
  output reg tag_p;
  output reg tag_e;
  output reg tag_bank;
  output reg [PRB_W-1:0] tag_prb;
  output reg [RE_W-1:0] tag_re;
  output reg [POS_W-1:0] tag_pos;
  output reg [LEN_W-1:0] tag_len;

  input wire ret_valid;
  input wire ret_h;
  input wire ret_job;
  input wire ret_bank;
  input wire ret_err;

  input wire y_pop;

  input wire e_ready;
  input wire e_issued_all;
  input wire [AXI_ADDR_W-1:0] e_addr;
  input wire [LEN_W-1:0] e_arlen;
  input wire [PRB_W-1:0] e_prb_done;
  output wire pick_e;
  output wire setup;

  input wire [SLOT_COUNT_W-1:0] pb_free_slots;
  output wire pb_reserve;
  output wire [BURST_W-1:0] pb_reserve_beats;
  output wire [BYTE_W-1:0] stream_bytes;
  output wire [QUOT_W-1:0] stream_q0;
  output wire [QUOT_W-1:0] stream_r0;
  output wire [QP_W-1:0] stream_qp;
  output wire [RE_PRB_W-1:0] stream_rp;
  output wire [RE_PRB_W-1:0] stream_res;
  input wire cut_valid;
  input wire [RE_W-1:0] cut_re;

  output wire rd_done;
  output wire rd_idle;

  // Control state
  reg ar_valid_reg;
  reg ar_valid_next;
  reg [OUT_W-1:0] out_count_reg;
  reg [OUT_W-1:0] out_count_next;
  reg [OUT_W-1:0] job_out_reg;
  reg [OUT_W-1:0] job_out_next;
  reg job_active_reg;
  reg job_active_next;
  reg setup_reg;
  reg setup_next;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] step_next;
  reg rd_done_reg;
  reg rd_done_next;

  // Datapath state
  reg [AXI_ADDR_W-1:0] ar_addr_reg;
  reg [AXI_ADDR_W-1:0] ar_addr_next;
  reg [LEN_W-1:0] ar_len_reg;
  reg [LEN_W-1:0] ar_len_next;
  reg [AXI_ADDR_W-1:0] mul_acc_reg;
  reg [AXI_ADDR_W-1:0] mul_acc_next;
  reg [AXI_ADDR_W-1:0] mul_addend_reg;
  reg [AXI_ADDR_W-1:0] mul_addend_next;
  reg [PRB_W-1:0] mul_bits_reg;
  reg [PRB_W-1:0] mul_bits_next;
  reg [RE_PRB_W-1:0] re_per_prb_reg;
  reg [RE_PRB_W-1:0] re_per_prb_next;

  // H cursor
  wire h_ready;
  wire h_issued_all;
  wire [AXI_ADDR_W-1:0] h_cur_addr;
  wire [LEN_W-1:0] h_arlen;
  wire h_bank;
  wire [PRB_W-1:0] h_prb;
  wire [PRB_W-1:0] h_prb_abs;
  wire [RE_W-1:0] h_re;
  wire [CHUNK_W-1:0] h_cur_pos;
  wire fill_idle;

  // y cursor and window
  wire y_ready;
  wire y_issued_all;
  wire [AXI_ADDR_W-1:0] y_cur_addr;
  wire [LEN_W-1:0] y_arlen;
  wire [POS_W-1:0] y_beat;
  wire [PRB_W-1:0] y_prb_abs;

  // Prior cursor
  wire p_active;
  wire p_ready;
  wire p_issued_all;
  wire [AXI_ADDR_W-1:0] p_cur_addr;
  wire [LEN_W-1:0] p_arlen;
  wire [RE_W-1:0] p_first_re;

  // Arbitration: descriptor, then H, then estimate, then prior, then y
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire can_issue = run && !flush && ar_free && (out_count_reg != OUT_MAX);
  wire job_issue = job_active_reg && !setup_reg && !flush && !job_start;
  wire h_want = job_issue && h_ready;
  wire e_want = job_issue && e_ready;
  wire p_want = job_issue && p_ready;
  wire y_want = job_issue && y_ready;
  wire pick_desc = can_issue && desc_req_valid;
  wire pick_h = can_issue && !desc_req_valid && h_want;
  wire pick_later = can_issue && !desc_req_valid && !h_want && !e_want;
  wire pick_p = pick_later && p_want;
  wire pick_y = pick_later && !p_want && y_want;
  wire pick_job = pick_h || pick_e || pick_p || pick_y;
  wire ar_load = pick_desc || pick_job;

  // y of a PRB waits for its H and, in op SOFT, for its estimate, because
  // the array takes y of a PRB only once the PRB's filter is placed
  wire [PRB_W-1:0] y_prb_bound = (e_prb_done < h_prb) ? e_prb_done : h_prb;

  // Tag of the chosen burst
  always @* begin
    tag_h    = 1'b0;
    tag_y    = 1'b0;
    tag_p    = 1'b0;
    tag_e    = 1'b0;
    tag_bank = 1'b0;
    tag_prb  = {PRB_W{1'b0}};
    tag_re   = {RE_W{1'b0}};
    tag_pos  = {POS_W{1'b0}};
    tag_len  = {LEN_W{1'b0}};
    if (pick_desc) begin
      tag_pos = {{(POS_W - 1) {1'b0}}, desc_req_addr[AXI_BEAT_SHIFT-1]};
    end else if (pick_h) begin
      tag_h    = 1'b1;
      tag_bank = h_bank;
      tag_prb  = h_prb_abs;
      tag_re   = h_re;
      tag_pos  = {{(POS_W - CHUNK_W) {1'b0}}, h_cur_pos};
      tag_len  = h_arlen;
    end else if (pick_e) begin
      tag_e   = 1'b1;
      tag_len = e_arlen;
    end else if (pick_p) begin
      tag_p   = 1'b1;
      tag_len = p_arlen;
    end else begin
      tag_y   = 1'b1;
      tag_prb = y_prb_abs;
      tag_pos = y_beat;
      tag_len = y_arlen;
    end
  end

  assign tag_push = ar_load;

  // AR register
  always @* begin
    ar_valid_next = ar_valid_reg;
    ar_addr_next  = ar_addr_reg;
    ar_len_next   = ar_len_reg;
    if (m_axi_arready) begin
      ar_valid_next = 1'b0;
    end
    if (ar_load) begin
      ar_valid_next = 1'b1;
      ar_len_next   = tag_len;
      if (pick_desc) begin
        ar_addr_next = {desc_req_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT], {AXI_BEAT_SHIFT{1'b0}}};
      end else if (pick_h) begin
        ar_addr_next = h_cur_addr;
      end else if (pick_e) begin
        ar_addr_next = e_addr;
      end else if (pick_p) begin
        ar_addr_next = p_cur_addr;
      end else begin
        ar_addr_next = y_cur_addr;
      end
    end
  end

  // Outstanding bursts, all and the job's own
  always @* begin
    out_count_next = out_count_reg;
    job_out_next   = job_out_reg;
    if (ar_load && !ret_valid) begin
      out_count_next = out_count_reg + 1'b1;
    end else if (!ar_load && ret_valid) begin
      out_count_next = out_count_reg - 1'b1;
    end
    if (pick_job && !(ret_valid && ret_job)) begin
      job_out_next = job_out_reg + 1'b1;
    end else if (!pick_job && ret_valid && ret_job) begin
      job_out_next = job_out_reg - 1'b1;
    end
  end

  // Job setup: shift-add multiply of the first H address
  always @* begin
    job_active_next = job_active_reg;
    setup_next      = setup_reg;
    step_next       = step_reg;
    mul_acc_next    = mul_acc_reg;
    mul_addend_next = mul_addend_reg;
    mul_bits_next   = mul_bits_reg;
    re_per_prb_next = re_per_prb_reg;

    if (flush) begin
      job_active_next = 1'b0;
      setup_next      = 1'b0;
    end else if (job_start) begin
      job_active_next = 1'b1;
      setup_next      = 1'b1;
      step_next       = {STEP_W{1'b0}};
      mul_acc_next    = cfg_h_addr;
      mul_addend_next = {{(AXI_ADDR_W - DESC_STRIDE_W) {1'b0}}, cfg_h_stride};
      mul_bits_next   = cfg_prb_first;
      re_per_prb_next = {1'b0, cfg_nsym, 3'b000} + {2'b00, cfg_nsym, 2'b00};
    end else if (setup_reg) begin
      step_next = step_reg + 1'b1;
      if (mul_bits_reg[0]) begin
        mul_acc_next = mul_acc_reg + mul_addend_reg;
      end
      mul_addend_next = {mul_addend_reg[AXI_ADDR_W-2:0], 1'b0};
      mul_bits_next   = {1'b0, mul_bits_reg[PRB_W-1:1]};
      if (step_reg == SETUP_LAST) begin
        setup_next = 1'b0;
      end
    end
  end

  gsic_rd_hwin #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_hwin (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .flush        (flush),
      .job_start    (job_start),
      .setup_last   (setup_reg && (step_reg == SETUP_LAST)),
      .setup_addr   (mul_acc_reg),
      .re_per_prb   (re_per_prb_reg),
      .cfg_ant      (cfg_ant),
      .cfg_layers   (cfg_layers),
      .cfg_prb_first(cfg_prb_first),
      .cfg_prb_count(cfg_prb_count),
      .cfg_h_stride (cfg_h_stride),
      .h_bank_free  (h_bank_free),
      .cut_valid    (cut_valid),
      .cut_re       (cut_re),
      .pick_h       (pick_h),
      .ret_valid    (ret_valid),
      .ret_h        (ret_h),
      .ret_bank     (ret_bank),
      .ret_err      (ret_err),
      .h_ready      (h_ready),
      .h_issued_all (h_issued_all),
      .h_addr       (h_cur_addr),
      .h_arlen      (h_arlen),
      .h_bank       (h_bank),
      .h_prb        (h_prb),
      .h_prb_abs    (h_prb_abs),
      .h_re         (h_re),
      .h_pos        (h_cur_pos),
      .fill_idle    (fill_idle),
      .h_fill_start (h_fill_start),
      .h_fill_bank  (h_fill_bank),
      .h_land_valid (h_land_valid),
      .h_land_bank  (h_land_bank),
      .h_land_err   (h_land_err)
  );

  gsic_rd_ywin #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_ywin (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .job_start    (job_start),
      .setup        (setup_reg),
      .setup_base   (setup_reg && (step_reg == SETUP_BASE)),
      .setup_last   (setup_reg && (step_reg == SETUP_LAST)),
      .cfg_ant      (cfg_ant),
      .cfg_layers   (cfg_layers),
      .cfg_prb_first(cfg_prb_first),
      .cfg_prb_count(cfg_prb_count),
      .cfg_nsym     (cfg_nsym),
      .cfg_y_addr   (cfg_y_addr),
      .cfg_y_stride (cfg_y_stride),
      .cfg_rd_lead  (cfg_rd_lead),
      .h_prb        (y_prb_bound),
      .p_active     (p_active),
      .p_first_re   (p_first_re),
      .y_pop        (y_pop),
      .cut_valid    (cut_valid),
      .cut_re       (cut_re),
      .pick_y       (pick_y),
      .y_ready      (y_ready),
      .y_issued_all (y_issued_all),
      .y_addr       (y_cur_addr),
      .y_arlen      (y_arlen),
      .y_beat       (y_beat),
      .y_prb_abs    (y_prb_abs)
  );

  gsic_rd_pwin #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_pwin (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .job_start     (job_start),
      .setup         (setup_reg),
      .step          (step_reg),
      .cfg_op        (cfg_op),
      .cfg_layers    (cfg_layers),
      .cfg_qam       (cfg_qam),
      .cfg_nsym      (cfg_nsym),
      .cfg_prb_count (cfg_prb_count),
      .cfg_prior_addr(cfg_prior_addr),
      .free_slots    (pb_free_slots),
      .cut_valid     (cut_valid),
      .cut_re        (cut_re),
      .pick_p        (pick_p),
      .p_active      (p_active),
      .p_ready       (p_ready),
      .p_issued_all  (p_issued_all),
      .p_addr        (p_cur_addr),
      .p_arlen       (p_arlen),
      .p_first_re    (p_first_re),
      .stream_bytes  (stream_bytes),
      .stream_q0     (stream_q0),
      .stream_r0     (stream_r0),
      .stream_qp     (stream_qp),
      .stream_rp     (stream_rp),
      .stream_res    (stream_res)
  );

  assign pick_e           = can_issue && !desc_req_valid && !h_want && e_want;
  assign pb_reserve       = pick_p;
  assign pb_reserve_beats = {1'b0, p_arlen} + 1'b1;

  // Job end and bus idle
  always @* begin
    rd_done_next = job_active_reg && !setup_reg && h_issued_all && y_issued_all && p_issued_all &&
        e_issued_all && (job_out_reg == {OUT_W{1'b0}}) && fill_idle;
    if (flush || job_start) begin
      rd_done_next = 1'b0;
    end
  end

  assign rd_idle = (out_count_reg == {OUT_W{1'b0}}) && !ar_valid_reg && fill_idle &&
      !(job_active_reg && !rd_done_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg   <= 1'b0;
      out_count_reg  <= {OUT_W{1'b0}};
      job_out_reg    <= {OUT_W{1'b0}};
      job_active_reg <= 1'b0;
      setup_reg      <= 1'b0;
      step_reg       <= {STEP_W{1'b0}};
      rd_done_reg    <= 1'b0;
    end else begin
      ar_valid_reg   <= ar_valid_next;
      out_count_reg  <= out_count_next;
      job_out_reg    <= job_out_next;
      job_active_reg <= job_active_next;
      setup_reg      <= setup_next;
      step_reg       <= step_next;
      rd_done_reg    <= rd_done_next;
    end
  end

  always @(posedge clk) begin
    ar_addr_reg    <= ar_addr_next;
    ar_len_reg     <= ar_len_next;
    mul_acc_reg    <= mul_acc_next;
    mul_addend_reg <= mul_addend_next;
    mul_bits_reg   <= mul_bits_next;
    re_per_prb_reg <= re_per_prb_next;
  end

  assign m_axi_arvalid  = ar_valid_reg && run;
  assign m_axi_araddr   = ar_addr_reg;
  assign m_axi_arlen    = {{(AXI_LEN_W - LEN_W) {1'b0}}, ar_len_reg};
  assign desc_req_ready = can_issue;
  assign rd_done        = rd_done_reg;
  assign setup          = setup_reg;

endmodule
