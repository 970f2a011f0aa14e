// y read cursor and read-lead window of gsic_rd_issue.
// During job setup we form the first y chunk address from prb_first * 3 and
// the window W = min(b * floor(lead / layers), 64 beats) by a serial divide.
// The cursor then walks y(prb, sym) chunk by chunk, and a burst is offered
// only for a PRB whose H (and in op SOFT its estimate) is fully issued and
// while the window has room. In op SOFT a burst also waits until the prior
// beats of its last RE are issued. A burst that reaches past a read cut is
// shortened to its beats before the cut.
module gsic_rd_ywin #(
    parameter AXI_ADDR_W = 40
) (
    clk,
    rst_n,
    flush,
    job_start,
    setup,
    setup_base,
    setup_last,
    cfg_ant,
    cfg_layers,
    cfg_prb_first,
    cfg_prb_count,
    cfg_nsym,
    cfg_y_addr,
    cfg_y_stride,
    cfg_rd_lead,
    h_prb,
    p_active,
    p_first_re,
    y_pop,
    cut_valid,
    cut_re,
    pick_y,
    y_ready,
    y_issued_all,
    y_addr,
    y_arlen,
    y_beat,
    y_prb_abs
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
  localparam LEAD_W = 16;
  localparam REM_W = LAYER_W + 1;
  localparam PAGE_BEAT_W = AXI_PAGE_SHIFT - AXI_BEAT_SHIFT;
  localparam BEAT_ADDR_W = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam PRB3_W = PRB_W + 2;
  localparam [WIN_W-1:0] WIN_MAX = 8'd128;
  localparam [AXI_ADDR_W-1:0] PRB_BYTES_16 = 768;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire setup;
  input wire setup_base;
  input wire setup_last;

  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [AXI_ADDR_W-1:0] cfg_y_addr;
  input wire [DESC_STRIDE_W-1:0] cfg_y_stride;
  input wire [LEAD_W-1:0] cfg_rd_lead;

  input wire [PRB_W-1:0] h_prb;
  input wire p_active;
  input wire [RE_W-1:0] p_first_re;
  input wire y_pop;
  input wire cut_valid;
  input wire [RE_W-1:0] cut_re;
  input wire pick_y;

  output wire y_ready;
  output wire y_issued_all;
  output wire [AXI_ADDR_W-1:0] y_addr;
  output wire [LEN_W-1:0] y_arlen;
  output wire [POS_W-1:0] y_beat;
  output wire [PRB_W-1:0] y_prb_abs;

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
  reg [CHUNK_W-1:0] y_chunk_beats;
  reg [AXI_ADDR_W-1:0] y_prb_bytes;
  reg [WIN_W-1:0] re_units;

  always @* begin
    case (cfg_ant)
      ANT_16: begin
        y_chunk_beats = 6'd6;
        y_prb_bytes   = PRB_BYTES_16;
        re_units      = 8'd1;
      end
      ANT_32: begin
        y_chunk_beats = 6'd12;
        y_prb_bytes   = PRB_BYTES_16 << 1;
        re_units      = 8'd2;
      end
      default: begin
        y_chunk_beats = 6'd24;
        y_prb_bytes   = PRB_BYTES_16 << 2;
        re_units      = 8'd4;
      end
    endcase
  end

  // Control state
  reg [WIN_W-1:0] win_limit_reg;
  reg [WIN_W-1:0] win_limit_next;
  reg [WIN_W-1:0] win_reg;
  reg [WIN_W-1:0] win_next;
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

  // Datapath state
  reg [PRB3_W-1:0] prb3_reg;
  reg [PRB3_W-1:0] prb3_next;
  reg [REM_W-1:0] div_rem_reg;
  reg [REM_W-1:0] div_rem_next;
  reg [LEAD_W-1:0] div_quot_reg;
  reg [LEAD_W-1:0] div_quot_next;
  reg [LEAD_W-1:0] div_lead_reg;
  reg [LEAD_W-1:0] div_lead_next;
  reg [PRB_W-1:0] y_prb_abs_reg;
  reg [PRB_W-1:0] y_prb_abs_next;
  reg [AXI_ADDR_W-1:0] y_base_reg;
  reg [AXI_ADDR_W-1:0] y_base_next;
  reg [AXI_ADDR_W-1:0] y_chunk_reg;
  reg [AXI_ADDR_W-1:0] y_chunk_next;
  reg [AXI_ADDR_W-1:0] y_addr_reg;
  reg [AXI_ADDR_W-1:0] y_addr_next;

  // Cursor: the next burst of y(y_prb, y_sym)
  wire [AXI_ADDR_W-1:0] y_cur_addr = y_busy_reg ? y_addr_reg : y_chunk_reg;
  wire [CHUNK_W-1:0] y_cur_rem = y_busy_reg ? y_rem_reg : y_chunk_beats;
  wire [BURST_W-1:0] y_len;

  gsic_rd_burst #(
      .PAGE_BEAT_W(PAGE_BEAT_W),
      .CHUNK_W    (CHUNK_W),
      .BURST_W    (BURST_W)
  ) u_burst (
      .page_beat(y_cur_addr[AXI_PAGE_SHIFT-1:AXI_BEAT_SHIFT]),
      .remaining(y_cur_rem),
      .beats    (y_len)
  );

  wire [RE_W-1:0] y_first_re = beat_first_re(y_beat_reg, cfg_ant);
  wire y_cut = cut_valid && (y_first_re >= cut_re);

  // First beat of the job wholly at or past the cut
  reg [POS_W-1:0] cut_beat;

  always @* begin
    case (cfg_ant)
      ANT_16:  cut_beat = {2'b00, cut_re[RE_W-1:1]} + {{(POS_W - 1) {1'b0}}, cut_re[0]};
      ANT_32:  cut_beat = {1'b0, cut_re};
      default: cut_beat = {cut_re, 1'b0};
    endcase
  end

  // A prior cut can fall inside the burst, and then only its beats before
  // the cut are read. A burst with none of them is never offered (y_cut).
  wire [POS_W-1:0] y_beats_kept = cut_beat - y_beat_reg;
  wire y_short = cut_valid && (y_beats_kept < {{(POS_W - BURST_W) {1'b0}}, y_len});
  wire [BURST_W-1:0] y_take = y_short ? y_beats_kept[BURST_W-1:0] : y_len;

  wire [CHUNK_W-1:0] y_rem_after = y_cur_rem - {{(CHUNK_W - BURST_W) {1'b0}}, y_take};
  wire [BEAT_ADDR_W-1:0] y_beat_addr = y_cur_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT];
  wire [BEAT_ADDR_W-1:0] y_beat_after = y_beat_addr + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, y_take};
  wire [WIN_W-1:0] y_take_units = {{(WIN_W - BURST_W - 1) {1'b0}}, y_take, 1'b0};
  wire [WIN_W:0] win_after = {1'b0, win_reg} + {1'b0, y_take_units};
  // A burst cut at 4 KB can end halfway through a 64-antenna RE, and that RE
  // is never consumed until its second beat is read. So we let one burst out
  // whenever less than a whole RE is waiting, not only when the window is empty.
  wire win_ok = (win_after <= {1'b0, win_limit_reg}) || (win_reg < re_units);
  // Order rule: F of the next prior beat must pass the last RE of the whole
  // burst. Once F has reached the cut, the beats of every RE before it are
  // issued and no more are, so a burst that straddles the cut goes without
  // them, shortened as above.
  wire [POS_W-1:0] y_last_beat = y_beat_reg + {{(POS_W - BURST_W) {1'b0}}, y_len} - 1'b1;
  reg [RE_W-1:0] y_last_re;

  always @* begin
    case (cfg_ant)
      ANT_16:  y_last_re = {y_last_beat[RE_W-2:0], 1'b1};
      ANT_32:  y_last_re = y_last_beat[RE_W-1:0];
      default: y_last_re = y_last_beat[POS_W-1:1];
    endcase
  end

  wire prior_ok = !p_active || (p_first_re > y_last_re) || (cut_valid && (p_first_re >= cut_re));
  wire y_sym_last = (y_sym_reg == cfg_nsym - 1'b1);
  wire y_prb_last = (y_prb_reg == cfg_prb_count - 1'b1);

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

  // Window divide during setup
  always @* begin
    win_limit_next = win_limit_reg;
    prb3_next      = prb3_reg;
    div_rem_next   = div_rem_reg;
    div_quot_next  = div_quot_reg;
    div_lead_next  = div_lead_reg;

    if (job_start && !flush) begin
      prb3_next     = {2'b00, cfg_prb_first} + {1'b0, cfg_prb_first, 1'b0};
      div_rem_next  = {REM_W{1'b0}};
      div_quot_next = {LEAD_W{1'b0}};
      div_lead_next = cfg_rd_lead;
    end else if (setup && !flush) begin
      if (!setup_last) begin
        div_lead_next = {div_lead_reg[LEAD_W-2:0], 1'b0};
        div_quot_next = {div_quot_reg[LEAD_W-2:0], div_fits};
        div_rem_next  = div_fits ? div_sub : div_shift;
      end else if (win_full > {2'b00, WIN_MAX}) begin
        win_limit_next = WIN_MAX;
      end else begin
        win_limit_next = win_full[WIN_W-1:0];
      end
    end
  end

  // Cursor and window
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
      y_beat_next = y_beat_reg + {{(POS_W - BURST_W) {1'b0}}, y_take};
      win_next    = win_next + y_take_units;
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
    if (setup_base) begin
      case (cfg_ant)
        ANT_16: y_base_next = cfg_y_addr + {{(AXI_ADDR_W - PRB3_W - 8) {1'b0}}, prb3_reg, 8'h00};
        ANT_32: y_base_next = cfg_y_addr + {{(AXI_ADDR_W - PRB3_W - 9) {1'b0}}, prb3_reg, 9'h000};
        default:
        y_base_next = cfg_y_addr + {{(AXI_ADDR_W - PRB3_W - 10) {1'b0}}, prb3_reg, 10'h000};
      endcase
    end
    if (setup_last) begin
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

  always @(posedge clk) begin
    if (!rst_n) begin
      win_limit_reg <= {WIN_W{1'b0}};
      win_reg       <= {WIN_W{1'b0}};
      y_prb_reg     <= {PRB_W{1'b0}};
      y_sym_reg     <= {NSYM_W{1'b0}};
      y_busy_reg    <= 1'b0;
      y_end_reg     <= 1'b0;
      y_rem_reg     <= {CHUNK_W{1'b0}};
      y_beat_reg    <= {POS_W{1'b0}};
    end else begin
      win_limit_reg <= win_limit_next;
      win_reg       <= win_next;
      y_prb_reg     <= y_prb_next;
      y_sym_reg     <= y_sym_next;
      y_busy_reg    <= y_busy_next;
      y_end_reg     <= y_end_next;
      y_rem_reg     <= y_rem_next;
      y_beat_reg    <= y_beat_next;
    end
  end

  always @(posedge clk) begin
    prb3_reg      <= prb3_next;
    div_rem_reg   <= div_rem_next;
    div_quot_reg  <= div_quot_next;
    div_lead_reg  <= div_lead_next;
    y_prb_abs_reg <= y_prb_abs_next;
    y_base_reg    <= y_base_next;
    y_chunk_reg   <= y_chunk_next;
    y_addr_reg    <= y_addr_next;
  end

  assign y_ready      = !y_end_reg && !y_cut && (y_prb_reg < h_prb) && win_ok && prior_ok;
  assign y_issued_all = y_end_reg || y_cut;
  assign y_addr       = y_cur_addr;
  assign y_arlen      = y_take[LEN_W-1:0] - 1'b1;
  assign y_beat       = y_beat_reg;
  assign y_prb_abs    = y_prb_abs_reg;

endmodule
