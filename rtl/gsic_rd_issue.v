// Read issue side of gsic_rd: job setup, chunk cursors and the AR port.
// At job start we form the first H and y chunk addresses by shift-add and the
// y window by a serial divide, then walk H(i) and y(i, t) chunk by chunk and
// cut each chunk into bursts of 1 to 4 beats that end at the chunk end and at
// every 4 KB boundary. Descriptor fetches win the AR slot, then H, then y, and
// every burst pushes its tag for the landing side.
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
    cfg_ant,
    cfg_layers,
    cfg_prb_first,
    cfg_prb_count,
    cfg_nsym,
    cfg_y_addr,
    cfg_y_stride,
    cfg_h_addr,
    cfg_h_stride,
    cfg_rd_lead,
    h_bank_free,
    h_fill_start,
    h_fill_bank,
    h_land_valid,
    h_land_bank,
    h_land_err,
    tag_push,
    tag_h,
    tag_y,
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
  localparam WIN_W = 8;
  localparam OUT_W = 5;
  localparam STEP_W = 5;
  localparam LEAD_W = 16;
  localparam REM_W = LAYER_W + 1;
  localparam RE_PRB_W = 8;
  localparam PAGE_BEAT_W = AXI_PAGE_SHIFT - AXI_BEAT_SHIFT;
  localparam BEAT_ADDR_W = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam PRB3_W = PRB_W + 2;
  localparam [STEP_W-1:0] SETUP_LAST = 5'd16;
  localparam [WIN_W-1:0] WIN_MAX = 8'd128;
  localparam [OUT_W-1:0] OUT_MAX = RD_MAX_OUTSTANDING;
  localparam [BURST_W-1:0] BURST_MAX = AXI_BURST_MAX_BEATS;
  localparam [AXI_ADDR_W-1:0] PRB_BYTES_16 = 768;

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
  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [AXI_ADDR_W-1:0] cfg_y_addr;
  input wire [DESC_STRIDE_W-1:0] cfg_y_stride;
  input wire [AXI_ADDR_W-1:0] cfg_h_addr;
  input wire [DESC_STRIDE_W-1:0] cfg_h_stride;
  input wire [LEAD_W-1:0] cfg_rd_lead;

  input wire [1:0] h_bank_free;
  output wire h_fill_start;
  output wire h_fill_bank;
  output wire h_land_valid;
  output wire h_land_bank;
  output wire h_land_err;

  output wire tag_push;
  output reg tag_h;
  output reg tag_y;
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
  input wire cut_valid;
  input wire [RE_W-1:0] cut_re;

  output wire rd_done;
  output wire rd_idle;

  // Bursts of 1 to 4 beats that stop at the chunk end and the 4 KB page end
  function [BURST_W-1:0] burst_beats;
    input [PAGE_BEAT_W-1:0] page_beat;
    input [CHUNK_W-1:0] remaining;
    reg [BURST_W-1:0] page_cap;
    begin
      if (&page_beat[PAGE_BEAT_W-1:2]) begin
        page_cap = BURST_MAX - {1'b0, page_beat[1:0]};
      end else begin
        page_cap = BURST_MAX;
      end
      if (remaining < {{(CHUNK_W - BURST_W) {1'b0}}, page_cap}) begin
        burst_beats = remaining[BURST_W-1:0];
      end else begin
        burst_beats = page_cap;
      end
    end
  endfunction

  // First RE held by a y beat of the job
  function [RE_W-1:0] beat_first_re;
    input [POS_W-1:0] beat;
    input [ANT_CODE_W-1:0] ant;
    begin
      case (ant)
        ANT_16:  beat_first_re = {beat[RE_W-2:0], 1'b0};
        ANT_32:  beat_first_re = beat[RE_W-1:0];
        default: beat_first_re = beat[POS_W-1:1];
      endcase
    end
  endfunction

  // Configuration decode
  reg [   CHUNK_W-1:0] y_chunk_beats;
  reg [   CHUNK_W-1:0] h_chunk_beats;
  reg [AXI_ADDR_W-1:0] y_prb_bytes;
  reg [     WIN_W-1:0] re_units;

  always @* begin
    case (cfg_ant)
      ANT_16: begin
        y_chunk_beats = 6'd6;
        h_chunk_beats = {2'b00, cfg_layers[LAYER_W-1:1]} + {{(CHUNK_W - 1) {1'b0}}, cfg_layers[0]};
        y_prb_bytes   = PRB_BYTES_16;
        re_units      = 8'd1;
      end
      ANT_32: begin
        y_chunk_beats = 6'd12;
        h_chunk_beats = {1'b0, cfg_layers};
        y_prb_bytes   = PRB_BYTES_16 << 1;
        re_units      = 8'd2;
      end
      default: begin
        y_chunk_beats = 6'd24;
        h_chunk_beats = {cfg_layers, 1'b0};
        y_prb_bytes   = PRB_BYTES_16 << 2;
        re_units      = 8'd4;
      end
    endcase
  end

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
  reg [WIN_W-1:0] win_limit_reg;
  reg [WIN_W-1:0] win_limit_next;
  reg [WIN_W-1:0] win_reg;
  reg [WIN_W-1:0] win_next;
  reg [PRB_W-1:0] h_prb_reg;
  reg [PRB_W-1:0] h_prb_next;
  reg h_busy_reg;
  reg h_busy_next;
  reg [CHUNK_W-1:0] h_rem_reg;
  reg [CHUNK_W-1:0] h_rem_next;
  reg [CHUNK_W-1:0] h_pos_reg;
  reg [CHUNK_W-1:0] h_pos_next;
  reg [RE_W-1:0] h_re_reg;
  reg [RE_W-1:0] h_re_next;
  reg [PRB_W-1:0] y_prb_reg;
  reg [PRB_W-1:0] y_prb_next;
  reg [NSYM_W-1:0] y_sym_reg;
  reg [NSYM_W-1:0] y_sym_next;
  reg y_busy_reg;
  reg y_busy_next;
  reg y_end_reg;
  reg y_end_next;
  reg [CHUNK_W-1:0] y_rem_reg;
  reg [CHUNK_W-1:0] y_rem_next;
  reg [POS_W-1:0] y_beat_reg;
  reg [POS_W-1:0] y_beat_next;
  reg [1:0] claim_reg;
  reg [1:0] claim_next;
  reg [1:0] fill_active_reg;
  reg [1:0] fill_active_next;
  reg [1:0] fill_issued_reg;
  reg [1:0] fill_issued_next;
  reg [1:0] fill_err_reg;
  reg [1:0] fill_err_next;
  reg [OUT_W-1:0] fill_count0_reg;
  reg [OUT_W-1:0] fill_count0_next;
  reg [OUT_W-1:0] fill_count1_reg;
  reg [OUT_W-1:0] fill_count1_next;
  reg land_bank_reg;
  reg land_bank_next;
  reg h_fill_start_reg;
  reg h_fill_start_next;
  reg h_fill_bank_reg;
  reg h_fill_bank_next;
  reg h_land_valid_reg;
  reg h_land_valid_next;
  reg h_land_bank_reg;
  reg h_land_bank_next;
  reg h_land_err_reg;
  reg h_land_err_next;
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
  reg [PRB3_W-1:0] prb3_reg;
  reg [PRB3_W-1:0] prb3_next;
  reg [REM_W-1:0] div_rem_reg;
  reg [REM_W-1:0] div_rem_next;
  reg [LEAD_W-1:0] div_quot_reg;
  reg [LEAD_W-1:0] div_quot_next;
  reg [LEAD_W-1:0] div_lead_reg;
  reg [LEAD_W-1:0] div_lead_next;
  reg [RE_PRB_W-1:0] re_per_prb_reg;
  reg [RE_PRB_W-1:0] re_per_prb_next;
  reg [PRB_W-1:0] h_prb_abs_reg;
  reg [PRB_W-1:0] h_prb_abs_next;
  reg [AXI_ADDR_W-1:0] h_base_reg;
  reg [AXI_ADDR_W-1:0] h_base_next;
  reg [AXI_ADDR_W-1:0] h_addr_reg;
  reg [AXI_ADDR_W-1:0] h_addr_next;
  reg [PRB_W-1:0] y_prb_abs_reg;
  reg [PRB_W-1:0] y_prb_abs_next;
  reg [AXI_ADDR_W-1:0] y_base_reg;
  reg [AXI_ADDR_W-1:0] y_base_next;
  reg [AXI_ADDR_W-1:0] y_chunk_reg;
  reg [AXI_ADDR_W-1:0] y_chunk_next;
  reg [AXI_ADDR_W-1:0] y_addr_reg;
  reg [AXI_ADDR_W-1:0] y_addr_next;

  // H cursor: the next burst of H(h_prb)
  wire [AXI_ADDR_W-1:0] h_cur_addr = h_busy_reg ? h_addr_reg : h_base_reg;
  wire [CHUNK_W-1:0] h_cur_rem = h_busy_reg ? h_rem_reg : h_chunk_beats;
  wire [CHUNK_W-1:0] h_cur_pos = h_busy_reg ? h_pos_reg : {CHUNK_W{1'b0}};
  wire [BURST_W-1:0] h_len = burst_beats(h_cur_addr[AXI_PAGE_SHIFT-1:AXI_BEAT_SHIFT], h_cur_rem);
  wire [CHUNK_W-1:0] h_rem_after = h_cur_rem - {{(CHUNK_W - BURST_W) {1'b0}}, h_len};
  wire [BEAT_ADDR_W-1:0] h_beat_addr = h_cur_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
  wire [BEAT_ADDR_W-1:0] h_beat_after = h_beat_addr + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, h_len};
  wire h_bank = h_prb_reg[0];
  wire h_pending = (h_prb_reg < cfg_prb_count);
  wire h_cut = cut_valid && (h_re_reg >= cut_re);
  wire h_bank_ok = h_bank_free[h_bank] && !claim_reg[h_bank] && !fill_active_reg[h_bank];

  // y cursor: the next burst of y(y_prb, y_sym)
  wire [AXI_ADDR_W-1:0] y_cur_addr = y_busy_reg ? y_addr_reg : y_chunk_reg;
  wire [CHUNK_W-1:0] y_cur_rem = y_busy_reg ? y_rem_reg : y_chunk_beats;
  wire [BURST_W-1:0] y_len = burst_beats(y_cur_addr[AXI_PAGE_SHIFT-1:AXI_BEAT_SHIFT], y_cur_rem);
  wire [CHUNK_W-1:0] y_rem_after = y_cur_rem - {{(CHUNK_W - BURST_W) {1'b0}}, y_len};
  wire [BEAT_ADDR_W-1:0] y_beat_addr = y_cur_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
  wire [BEAT_ADDR_W-1:0] y_beat_after = y_beat_addr + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, y_len};
  wire [RE_W-1:0] y_first_re = beat_first_re(y_beat_reg, cfg_ant);
  wire y_cut = cut_valid && (y_first_re >= cut_re);
  wire [WIN_W-1:0] y_len_units = {{(WIN_W - BURST_W - 1) {1'b0}}, y_len, 1'b0};
  wire [WIN_W:0] win_after = {1'b0, win_reg} + {1'b0, y_len_units};
  // A burst cut at 4 KB can end halfway through a 64-antenna RE, and that RE
  // is never consumed until its second beat is read. So we let one burst out
  // whenever less than a whole RE is waiting, not only when the window is empty.
  wire win_ok = (win_after <= {1'b0, win_limit_reg}) || (win_reg < re_units);
  wire y_sym_last = (y_sym_reg == cfg_nsym - 1'b1);
  wire y_prb_last = (y_prb_reg == cfg_prb_count - 1'b1);

  // Arbitration: descriptor, then H, then y
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire can_issue = run && !flush && ar_free && (out_count_reg != OUT_MAX);
  wire job_issue = job_active_reg && !setup_reg && !flush && !job_start;
  wire h_want = job_issue && h_pending && !h_cut && (h_busy_reg || h_bank_ok);
  wire y_want = job_issue && !y_end_reg && !y_cut && (y_prb_reg < h_prb_reg) && win_ok;
  wire pick_desc = can_issue && desc_req_valid;
  wire pick_h = can_issue && !desc_req_valid && h_want;
  wire pick_y = can_issue && !desc_req_valid && !h_want && y_want;
  wire ar_load = pick_desc || pick_h || pick_y;
  wire h_issued_all = !h_pending || h_cut;
  wire y_issued_all = y_end_reg || y_cut;

  // Serial divide step for floor(lead / layers)
  wire [REM_W-1:0] div_shift = {div_rem_reg[REM_W-2:0], div_lead_reg[LEAD_W-1]};
  wire div_fits = (div_shift >= {1'b0, cfg_layers});
  wire [REM_W-1:0] div_sub = div_shift - {1'b0, cfg_layers};

  // Window in half-beats, capped at 64 beats
  wire [WIN_W-1:0] quot_capped = (|div_quot_reg[LEAD_W-1:7]) ? WIN_MAX : div_quot_reg[WIN_W-1:0];
  reg [WIN_W+1:0] win_full;

  always @* begin
    case (cfg_ant)
      ANT_16:  win_full = {2'b00, quot_capped};
      ANT_32:  win_full = {1'b0, quot_capped, 1'b0};
      default: win_full = {quot_capped, 2'b00};
    endcase
  end

  // Tag of the chosen burst
  always @* begin
    tag_h    = 1'b0;
    tag_y    = 1'b0;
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
      tag_prb  = h_prb_abs_reg;
      tag_re   = h_re_reg;
      tag_pos  = {{(POS_W - CHUNK_W) {1'b0}}, h_cur_pos};
      tag_len  = h_len[LEN_W-1:0] - 1'b1;
    end else begin
      tag_y   = 1'b1;
      tag_prb = y_prb_abs_reg;
      tag_pos = y_beat_reg;
      tag_len = y_len[LEN_W-1:0] - 1'b1;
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
    if ((pick_h || pick_y) && !(ret_valid && ret_job)) begin
      job_out_next = job_out_reg + 1'b1;
    end else if (!(pick_h || pick_y) && ret_valid && ret_job) begin
      job_out_next = job_out_reg - 1'b1;
    end
  end

  // Job setup: shift-add multiplies and the window divide
  always @* begin
    job_active_next = job_active_reg;
    setup_next      = setup_reg;
    step_next       = step_reg;
    win_limit_next  = win_limit_reg;
    mul_acc_next    = mul_acc_reg;
    mul_addend_next = mul_addend_reg;
    mul_bits_next   = mul_bits_reg;
    prb3_next       = prb3_reg;
    div_rem_next    = div_rem_reg;
    div_quot_next   = div_quot_reg;
    div_lead_next   = div_lead_reg;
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
      prb3_next       = {2'b00, cfg_prb_first} + {1'b0, cfg_prb_first, 1'b0};
      div_rem_next    = {REM_W{1'b0}};
      div_quot_next   = {LEAD_W{1'b0}};
      div_lead_next   = cfg_rd_lead;
      re_per_prb_next = {1'b0, cfg_nsym, 3'b000} + {2'b00, cfg_nsym, 2'b00};
    end else if (setup_reg) begin
      step_next = step_reg + 1'b1;
      if (mul_bits_reg[0]) begin
        mul_acc_next = mul_acc_reg + mul_addend_reg;
      end
      mul_addend_next = {mul_addend_reg[AXI_ADDR_W-2:0], 1'b0};
      mul_bits_next   = {1'b0, mul_bits_reg[PRB_W-1:1]};
      if (step_reg != SETUP_LAST) begin
        div_lead_next = {div_lead_reg[LEAD_W-2:0], 1'b0};
        div_quot_next = {div_quot_reg[LEAD_W-2:0], div_fits};
        div_rem_next  = div_fits ? div_sub : div_shift;
      end else begin
        setup_next = 1'b0;
        if (win_full > {2'b00, WIN_MAX}) begin
          win_limit_next = WIN_MAX;
        end else begin
          win_limit_next = win_full[WIN_W-1:0];
        end
      end
    end
  end

  // H cursor and bank fills
  always @* begin
    h_prb_next        = h_prb_reg;
    h_prb_abs_next    = h_prb_abs_reg;
    h_busy_next       = h_busy_reg;
    h_rem_next        = h_rem_reg;
    h_pos_next        = h_pos_reg;
    h_re_next         = h_re_reg;
    h_base_next       = h_base_reg;
    h_addr_next       = h_addr_reg;
    claim_next        = claim_reg;
    fill_active_next  = fill_active_reg;
    fill_issued_next  = fill_issued_reg;
    fill_err_next     = fill_err_reg;
    fill_count0_next  = fill_count0_reg;
    fill_count1_next  = fill_count1_reg;
    land_bank_next    = land_bank_reg;
    h_fill_start_next = 1'b0;
    h_fill_bank_next  = h_fill_bank_reg;
    h_land_valid_next = 1'b0;
    h_land_bank_next  = h_land_bank_reg;
    h_land_err_next   = h_land_err_reg;

    // A claimed bank stays unusable until sched has dropped its free flag
    claim_next        = claim_reg & h_bank_free;

    // Burst count per bank
    if (pick_h && !h_bank) begin
      fill_count0_next = fill_count0_next + 1'b1;
    end
    if (ret_valid && ret_h && !ret_bank) begin
      fill_count0_next = fill_count0_next - 1'b1;
      fill_err_next[0] = fill_err_reg[0] || ret_err;
    end
    if (pick_h && h_bank) begin
      fill_count1_next = fill_count1_next + 1'b1;
    end
    if (ret_valid && ret_h && ret_bank) begin
      fill_count1_next = fill_count1_next - 1'b1;
      fill_err_next[1] = fill_err_reg[1] || ret_err;
    end

    if (pick_h) begin
      if (!h_busy_reg) begin
        h_fill_start_next        = 1'b1;
        h_fill_bank_next         = h_bank;
        claim_next[h_bank]       = 1'b1;
        fill_active_next[h_bank] = 1'b1;
        fill_issued_next[h_bank] = 1'b0;
        fill_err_next[h_bank]    = 1'b0;
      end
      if (h_rem_after == {CHUNK_W{1'b0}}) begin
        h_busy_next = 1'b0;
        fill_issued_next[h_bank] = 1'b1;
        h_prb_next = h_prb_reg + 1'b1;
        h_prb_abs_next = h_prb_abs_reg + 1'b1;
        h_re_next = h_re_reg + {{(RE_W - RE_PRB_W) {1'b0}}, re_per_prb_reg};
        h_base_next = h_base_reg + {{(AXI_ADDR_W - DESC_STRIDE_W) {1'b0}}, cfg_h_stride};
      end else begin
        h_busy_next = 1'b1;
        h_rem_next  = h_rem_after;
        h_pos_next  = h_cur_pos + {{(CHUNK_W - BURST_W) {1'b0}}, h_len};
        h_addr_next = {h_beat_after, {AXI_BEAT_SHIFT{1'b0}}};
      end
    end else if (h_busy_reg && h_cut) begin
      // The cut fell on an H in progress, so we stop it and land what is out
      h_busy_next              = 1'b0;
      fill_issued_next[h_bank] = 1'b1;
    end

    // Land in fill order once every burst of the fill has returned
    if (fill_active_reg[land_bank_reg] && fill_issued_reg[land_bank_reg] &&
        ((land_bank_reg ? fill_count1_reg : fill_count0_reg) == {OUT_W{1'b0}})) begin
      h_land_valid_next               = 1'b1;
      h_land_bank_next                = land_bank_reg;
      h_land_err_next                 = fill_err_reg[land_bank_reg];
      fill_active_next[land_bank_reg] = 1'b0;
      land_bank_next                  = !land_bank_reg;
    end

    if (setup_reg && (step_reg == SETUP_LAST)) begin
      h_base_next = mul_acc_reg;
    end

    if (flush || job_start) begin
      h_prb_next        = {PRB_W{1'b0}};
      h_prb_abs_next    = cfg_prb_first;
      h_busy_next       = 1'b0;
      h_re_next         = {RE_W{1'b0}};
      claim_next        = 2'b00;
      fill_active_next  = 2'b00;
      fill_issued_next  = 2'b00;
      land_bank_next    = 1'b0;
      h_fill_start_next = 1'b0;
      h_land_valid_next = 1'b0;
    end
  end

  // y cursor and window
  always @* begin
    y_prb_next     = y_prb_reg;
    y_prb_abs_next = y_prb_abs_reg;
    y_sym_next     = y_sym_reg;
    y_busy_next    = y_busy_reg;
    y_end_next     = y_end_reg;
    y_rem_next     = y_rem_reg;
    y_beat_next    = y_beat_reg;
    y_base_next    = y_base_reg;
    y_chunk_next   = y_chunk_reg;
    y_addr_next    = y_addr_reg;
    win_next       = win_reg;

    if (pick_y) begin
      y_beat_next = y_beat_reg + {{(POS_W - BURST_W) {1'b0}}, y_len};
      win_next    = win_next + y_len_units;
      if (y_rem_after == {CHUNK_W{1'b0}}) begin
        y_busy_next = 1'b0;
        if (y_sym_last) begin
          y_sym_next     = {NSYM_W{1'b0}};
          y_prb_next     = y_prb_reg + 1'b1;
          y_prb_abs_next = y_prb_abs_reg + 1'b1;
          y_base_next    = y_base_reg + y_prb_bytes;
          y_chunk_next   = y_base_reg + y_prb_bytes;
          y_end_next     = y_prb_last;
        end else begin
          y_sym_next   = y_sym_reg + 1'b1;
          y_chunk_next = y_chunk_reg + {{(AXI_ADDR_W - DESC_STRIDE_W) {1'b0}}, cfg_y_stride};
        end
      end else begin
        y_busy_next = 1'b1;
        y_rem_next  = y_rem_after;
        y_addr_next = {y_beat_after, {AXI_BEAT_SHIFT{1'b0}}};
      end
    end
    if (y_pop) begin
      win_next = win_next - re_units;
    end

    // First chunk address: y + prb_first * 12 * ant * 4
    if (setup_reg && (step_reg == {{(STEP_W - 1) {1'b0}}, 1'b1})) begin
      case (cfg_ant)
        ANT_16: y_base_next = cfg_y_addr + {{(AXI_ADDR_W - PRB3_W - 8) {1'b0}}, prb3_reg, 8'h00};
        ANT_32: y_base_next = cfg_y_addr + {{(AXI_ADDR_W - PRB3_W - 9) {1'b0}}, prb3_reg, 9'h000};
        default:
        y_base_next = cfg_y_addr + {{(AXI_ADDR_W - PRB3_W - 10) {1'b0}}, prb3_reg, 10'h000};
      endcase
    end
    if (setup_reg && (step_reg == SETUP_LAST)) begin
      y_chunk_next = y_base_reg;
    end

    if (flush || job_start) begin
      y_prb_next     = {PRB_W{1'b0}};
      y_prb_abs_next = cfg_prb_first;
      y_sym_next     = {NSYM_W{1'b0}};
      y_busy_next    = 1'b0;
      y_end_next     = 1'b0;
      y_beat_next    = {POS_W{1'b0}};
      win_next       = {WIN_W{1'b0}};
    end
  end

  // Job end and bus idle
  always @* begin
    rd_done_next = job_active_reg && !setup_reg && h_issued_all && y_issued_all &&
        (job_out_reg == {OUT_W{1'b0}}) && (fill_active_reg == 2'b00);
    if (flush || job_start) begin
      rd_done_next = 1'b0;
    end
  end

  assign rd_idle = (out_count_reg == {OUT_W{1'b0}}) && !ar_valid_reg &&
      (fill_active_reg == 2'b00) && !(job_active_reg && !rd_done_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg     <= 1'b0;
      out_count_reg    <= {OUT_W{1'b0}};
      job_out_reg      <= {OUT_W{1'b0}};
      job_active_reg   <= 1'b0;
      setup_reg        <= 1'b0;
      step_reg         <= {STEP_W{1'b0}};
      win_limit_reg    <= {WIN_W{1'b0}};
      win_reg          <= {WIN_W{1'b0}};
      h_prb_reg        <= {PRB_W{1'b0}};
      h_busy_reg       <= 1'b0;
      h_rem_reg        <= {CHUNK_W{1'b0}};
      h_pos_reg        <= {CHUNK_W{1'b0}};
      h_re_reg         <= {RE_W{1'b0}};
      y_prb_reg        <= {PRB_W{1'b0}};
      y_sym_reg        <= {NSYM_W{1'b0}};
      y_busy_reg       <= 1'b0;
      y_end_reg        <= 1'b0;
      y_rem_reg        <= {CHUNK_W{1'b0}};
      y_beat_reg       <= {POS_W{1'b0}};
      claim_reg        <= 2'b00;
      fill_active_reg  <= 2'b00;
      fill_issued_reg  <= 2'b00;
      fill_err_reg     <= 2'b00;
      fill_count0_reg  <= {OUT_W{1'b0}};
      fill_count1_reg  <= {OUT_W{1'b0}};
      land_bank_reg    <= 1'b0;
      h_fill_start_reg <= 1'b0;
      h_fill_bank_reg  <= 1'b0;
      h_land_valid_reg <= 1'b0;
      h_land_bank_reg  <= 1'b0;
      h_land_err_reg   <= 1'b0;
      rd_done_reg      <= 1'b0;
    end else begin
      ar_valid_reg     <= ar_valid_next;
      out_count_reg    <= out_count_next;
      job_out_reg      <= job_out_next;
      job_active_reg   <= job_active_next;
      setup_reg        <= setup_next;
      step_reg         <= step_next;
      win_limit_reg    <= win_limit_next;
      win_reg          <= win_next;
      h_prb_reg        <= h_prb_next;
      h_busy_reg       <= h_busy_next;
      h_rem_reg        <= h_rem_next;
      h_pos_reg        <= h_pos_next;
      h_re_reg         <= h_re_next;
      y_prb_reg        <= y_prb_next;
      y_sym_reg        <= y_sym_next;
      y_busy_reg       <= y_busy_next;
      y_end_reg        <= y_end_next;
      y_rem_reg        <= y_rem_next;
      y_beat_reg       <= y_beat_next;
      claim_reg        <= claim_next;
      fill_active_reg  <= fill_active_next;
      fill_issued_reg  <= fill_issued_next;
      fill_err_reg     <= fill_err_next;
      fill_count0_reg  <= fill_count0_next;
      fill_count1_reg  <= fill_count1_next;
      land_bank_reg    <= land_bank_next;
      h_fill_start_reg <= h_fill_start_next;
      h_fill_bank_reg  <= h_fill_bank_next;
      h_land_valid_reg <= h_land_valid_next;
      h_land_bank_reg  <= h_land_bank_next;
      h_land_err_reg   <= h_land_err_next;
      rd_done_reg      <= rd_done_next;
    end
  end

  always @(posedge clk) begin
    ar_addr_reg    <= ar_addr_next;
    ar_len_reg     <= ar_len_next;
    mul_acc_reg    <= mul_acc_next;
    mul_addend_reg <= mul_addend_next;
    mul_bits_reg   <= mul_bits_next;
    prb3_reg       <= prb3_next;
    div_rem_reg    <= div_rem_next;
    div_quot_reg   <= div_quot_next;
    div_lead_reg   <= div_lead_next;
    re_per_prb_reg <= re_per_prb_next;
    h_prb_abs_reg  <= h_prb_abs_next;
    h_base_reg     <= h_base_next;
    h_addr_reg     <= h_addr_next;
    y_prb_abs_reg  <= y_prb_abs_next;
    y_base_reg     <= y_base_next;
    y_chunk_reg    <= y_chunk_next;
    y_addr_reg     <= y_addr_next;
  end

  assign m_axi_arvalid  = ar_valid_reg && run;
  assign m_axi_araddr   = ar_addr_reg;
  assign m_axi_arlen    = {{(AXI_LEN_W - LEN_W) {1'b0}}, ar_len_reg};
  assign desc_req_ready = can_issue;
  assign h_fill_start   = h_fill_start_reg && run;
  assign h_fill_bank    = h_fill_bank_reg;
  assign h_land_valid   = h_land_valid_reg && run;
  assign h_land_bank    = h_land_bank_reg;
  assign h_land_err     = h_land_err_reg;
  assign rd_done        = rd_done_reg;

endmodule
