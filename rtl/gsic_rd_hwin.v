// H read cursor and H bank fills of gsic_rd_issue.
// The cursor walks H(i) chunk by chunk from the first H address that job
// setup forms, and offers a burst for the PRB of a free H bank until the cut.
// Each bank counts its outstanding bursts and lands, in fill order, once the
// whole fill has returned, with the error flag of its bursts.
module gsic_rd_hwin #(
    parameter AXI_ADDR_W = 40
) (
    clk,
    rst_n,
    run,
    flush,
    job_start,
    setup_last,
    setup_addr,
    re_per_prb,
    cfg_ant,
    cfg_layers,
    cfg_prb_first,
    cfg_prb_count,
    cfg_h_stride,
    h_bank_free,
    cut_valid,
    cut_re,
    pick_h,
    ret_valid,
    ret_h,
    ret_bank,
    ret_err,
    h_ready,
    h_issued_all,
    h_addr,
    h_arlen,
    h_bank,
    h_prb,
    h_prb_abs,
    h_re,
    h_pos,
    fill_idle,
    h_fill_start,
    h_fill_bank,
    h_land_valid,
    h_land_bank,
    h_land_err
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BURST_W = 3;
  localparam LEN_W = 2;
  localparam CHUNK_W = 6;
  localparam OUT_W = 5;
  localparam RE_PRB_W = 8;
  localparam PAGE_BEAT_W = AXI_PAGE_SHIFT - AXI_BEAT_SHIFT;
  localparam BEAT_ADDR_W = AXI_ADDR_W - AXI_BEAT_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire flush;
  input wire job_start;
  input wire setup_last;
  input wire [AXI_ADDR_W-1:0] setup_addr;
  input wire [RE_PRB_W-1:0] re_per_prb;

  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [DESC_STRIDE_W-1:0] cfg_h_stride;

  input wire [1:0] h_bank_free;
  input wire cut_valid;
  input wire [RE_W-1:0] cut_re;
  input wire pick_h;
  input wire ret_valid;
  input wire ret_h;
  input wire ret_bank;
  input wire ret_err;

  output wire h_ready;
  output wire h_issued_all;
  output wire [AXI_ADDR_W-1:0] h_addr;
  output wire [LEN_W-1:0] h_arlen;
  output wire h_bank;
  output wire [PRB_W-1:0] h_prb;
  output wire [PRB_W-1:0] h_prb_abs;
  output wire [RE_W-1:0] h_re;
  output wire [CHUNK_W-1:0] h_pos;
  output wire fill_idle;

  output wire h_fill_start;
  output wire h_fill_bank;
  output wire h_land_valid;
  output wire h_land_bank;
  output wire h_land_err;

  // H chunk length in beats
  reg [CHUNK_W-1:0] h_chunk_beats;

  always @* begin
    case (cfg_ant)
      ANT_16:
      h_chunk_beats = {2'b00, cfg_layers[LAYER_W-1:1]} + {{(CHUNK_W - 1) {1'b0}}, cfg_layers[0]};
      ANT_32: h_chunk_beats = {1'b0, cfg_layers};
      default: h_chunk_beats = {cfg_layers, 1'b0};
    endcase
  end

  // Control state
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

  // Datapath state
  reg [PRB_W-1:0] h_prb_abs_reg;
  reg [PRB_W-1:0] h_prb_abs_next;
  reg [AXI_ADDR_W-1:0] h_base_reg;
  reg [AXI_ADDR_W-1:0] h_base_next;
  reg [AXI_ADDR_W-1:0] h_addr_reg;
  reg [AXI_ADDR_W-1:0] h_addr_next;

  // Cursor: the next burst of H(h_prb)
  wire [AXI_ADDR_W-1:0] h_cur_addr = h_busy_reg ? h_addr_reg : h_base_reg;
  wire [CHUNK_W-1:0] h_cur_rem = h_busy_reg ? h_rem_reg : h_chunk_beats;
  wire [CHUNK_W-1:0] h_cur_pos = h_busy_reg ? h_pos_reg : {CHUNK_W{1'b0}};
  wire [BURST_W-1:0] h_len;

  gsic_rd_burst #(
      .PAGE_BEAT_W(PAGE_BEAT_W),
      .CHUNK_W    (CHUNK_W),
      .BURST_W    (BURST_W)
  ) u_burst (
      .page_beat(h_cur_addr[AXI_PAGE_SHIFT-1:AXI_BEAT_SHIFT]),
      .remaining(h_cur_rem),
      .beats    (h_len)
  );

  wire [CHUNK_W-1:0] h_rem_after = h_cur_rem - {{(CHUNK_W - BURST_W) {1'b0}}, h_len};
  wire [BEAT_ADDR_W-1:0] h_beat_addr = h_cur_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
  wire [BEAT_ADDR_W-1:0] h_beat_after = h_beat_addr + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, h_len};
  wire h_cur_bank = h_prb_reg[0];
  wire h_pending = (h_prb_reg < cfg_prb_count);
  wire h_cut = cut_valid && (h_re_reg >= cut_re);
  wire h_bank_ok = h_bank_free[h_cur_bank] && !claim_reg[h_cur_bank] &&
      !fill_active_reg[h_cur_bank];

  // Cursor and bank fills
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
    if (pick_h && !h_cur_bank) begin
      fill_count0_next = fill_count0_next + 1'b1;
    end
    if (ret_valid && ret_h && !ret_bank) begin
      fill_count0_next = fill_count0_next - 1'b1;
      fill_err_next[0] = fill_err_reg[0] || ret_err;
    end
    if (pick_h && h_cur_bank) begin
      fill_count1_next = fill_count1_next + 1'b1;
    end
    if (ret_valid && ret_h && ret_bank) begin
      fill_count1_next = fill_count1_next - 1'b1;
      fill_err_next[1] = fill_err_reg[1] || ret_err;
    end

    if (pick_h) begin
      if (!h_busy_reg) begin
        h_fill_start_next            = 1'b1;
        h_fill_bank_next             = h_cur_bank;
        claim_next[h_cur_bank]       = 1'b1;
        fill_active_next[h_cur_bank] = 1'b1;
        fill_issued_next[h_cur_bank] = 1'b0;
        fill_err_next[h_cur_bank]    = 1'b0;
      end
      if (h_rem_after == {CHUNK_W{1'b0}}) begin
        h_busy_next = 1'b0;
        fill_issued_next[h_cur_bank] = 1'b1;
        h_prb_next = h_prb_reg + 1'b1;
        h_prb_abs_next = h_prb_abs_reg + 1'b1;
        h_re_next = h_re_reg + {{(RE_W - RE_PRB_W) {1'b0}}, re_per_prb};
        h_base_next = h_base_reg + {{(AXI_ADDR_W - DESC_STRIDE_W) {1'b0}}, cfg_h_stride};
      end else begin
        h_busy_next = 1'b1;
        h_rem_next  = h_rem_after;
        h_pos_next  = h_cur_pos + {{(CHUNK_W - BURST_W) {1'b0}}, h_len};
        h_addr_next = {h_beat_after, {AXI_BEAT_SHIFT{1'b0}}};
      end
    end else if (h_busy_reg && h_cut) begin
      // The cut fell on an H in progress, so we stop it and land what is out
      h_busy_next                  = 1'b0;
      fill_issued_next[h_cur_bank] = 1'b1;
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

    if (setup_last) begin
      h_base_next = setup_addr;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      h_prb_reg        <= {PRB_W{1'b0}};
      h_busy_reg       <= 1'b0;
      h_rem_reg        <= {CHUNK_W{1'b0}};
      h_pos_reg        <= {CHUNK_W{1'b0}};
      h_re_reg         <= {RE_W{1'b0}};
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
    end else begin
      h_prb_reg        <= h_prb_next;
      h_busy_reg       <= h_busy_next;
      h_rem_reg        <= h_rem_next;
      h_pos_reg        <= h_pos_next;
      h_re_reg         <= h_re_next;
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
    end
  end

  always @(posedge clk) begin
    h_prb_abs_reg <= h_prb_abs_next;
    h_base_reg    <= h_base_next;
    h_addr_reg    <= h_addr_next;
  end

  assign h_ready      = h_pending && !h_cut && (h_busy_reg || h_bank_ok);
  assign h_issued_all = !h_pending || h_cut;
  assign h_addr       = h_cur_addr;
  assign h_arlen      = h_len[LEN_W-1:0] - 1'b1;
  assign h_bank       = h_cur_bank;
  assign h_prb        = h_prb_reg;
  assign h_prb_abs    = h_prb_abs_reg;
  assign h_re         = h_re_reg;
  assign h_pos        = h_cur_pos;
  assign fill_idle    = (fill_active_reg == 2'b00);
  assign h_fill_start = h_fill_start_reg && run;
  assign h_fill_bank  = h_fill_bank_reg;
  assign h_land_valid = h_land_valid_reg && run;
  assign h_land_bank  = h_land_bank_reg;
  assign h_land_err   = h_land_err_reg;

endmodule
