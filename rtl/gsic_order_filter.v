// Per-stage scalars and the parked filter row of each stage, in stage order.
// The front half asks the engine for E = lambda'_k p_kk (and in SOFT also
// for Es = sigma2' p_kk) and requests 1/E (1/Es in SOFT) and 1/mu. The back
// half turns the reciprocals into the SINR and gm, probes the bit lengths of
// gm * row k, parks the scaled row and writes the stage scalars with the SINR
// cap. The front runs at most two stages ahead.
module gsic_order_filter #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    flush,
    start,
    layers,
    layer_mask,
    sic,
    soft_job,
    qam,
    sigma2,
    load,
    ib,
    pexp,
    handed,
    pi,
    cut,
    cut_valid,
    done,
    cmd_want,
    cmd_word,
    cmd_tag,
    cmd_go,
    e_rsp,
    es_rsp,
    e_value,
    probe_rsp,
    probe_bitlen,
    recip_want,
    recip_data,
    recip_mu,
    recip_go,
    re_valid,
    rm_valid,
    recip_mant,
    recip_exp,
    stage_wr_en,
    stage_wr_stage,
    stage_wr_layer,
    stage_wr_qam,
    stage_wr_sinr,
    stage_wr_shift,
    stage_wr_zero,
    stage_wr_isnr,
    take_hold,
    park_hold,
    row_begin,
    row_layer,
    row_rm_mant,
    row_rm_exp,
    row_rs_mant,
    row_rs_exp,
    row_mu_zero,
    row_e_zero,
    row_flag_known,
    row_flag
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Job, latched by the parent when P is handed over
  input wire start;
  input wire [LAYER_W-1:0] layers;
  input wire [LANES-1:0] layer_mask;
  input wire sic;
  input wire soft_job;
  input wire [DESC_QAM_W-1:0] qam;
  input wire [GRAM_W-1:0] sigma2;
  input wire [LANES*GRAM_W-1:0] load;
  input wire [LANES*IB_W-1:0] ib;
  input wire [LANES*ENG_PEXP_W-1:0] pexp;
  input wire [LAYER_W-1:0] handed;
  input wire [LANES*LAYER_IDX_W-1:0] pi;
  input wire [LANES*LANES-1:0] cut;
  input wire [LANES-1:0] cut_valid;
  output wire done;

  // Engine commands and their responses
  output reg cmd_want;
  output reg [ENG_CMD_W-1:0] cmd_word;
  output reg [1:0] cmd_tag;
  input wire cmd_go;
  input wire e_rsp;
  input wire es_rsp;
  input wire [ENG_WIDE_W-1:0] e_value;
  input wire probe_rsp;
  input wire [LANES*ENG_BITLEN_W-1:0] probe_bitlen;

  // Reciprocal requests and results
  output wire recip_want;
  output wire [RECIP_IN_W-1:0] recip_data;
  output wire recip_mu;
  input wire recip_go;
  input wire re_valid;
  input wire rm_valid;
  input wire [RECIP_OUT_W-1:0] recip_mant;
  input wire [RECIP_EXP_W-1:0] recip_exp;

  // Stage scalars
  output wire stage_wr_en;
  output wire [LAYER_IDX_W-1:0] stage_wr_stage;
  output wire [LAYER_IDX_W-1:0] stage_wr_layer;
  output wire [QAM_W-1:0] stage_wr_qam;
  output wire [SINR_W-1:0] stage_wr_sinr;
  output wire [EST_SHIFT_W-1:0] stage_wr_shift;
  output wire stage_wr_zero;
  output wire [ISNR_W-1:0] stage_wr_isnr;

  // Weight unit: it holds the next take and the park until it has read row k
  input wire take_hold;
  input wire park_hold;
  output wire row_begin;
  output wire [LAYER_IDX_W-1:0] row_layer;
  output wire [RECIP_OUT_W-1:0] row_rm_mant;
  output wire [RECIP_EXP_W-1:0] row_rm_exp;
  output wire [RECIP_OUT_W-1:0] row_rs_mant;
  output wire [RECIP_EXP_W-1:0] row_rs_exp;
  output wire row_mu_zero;
  output wire row_e_zero;
  output wire row_flag_known;
  output wire row_flag;

  localparam WORD_W = 2 * COEF_W;
  localparam LANE_SEL_W = $clog2(LANES);
  localparam [MU_W-1:0] MU_ONE = 18'd131072;
  localparam [SINR_W-1:0] SINR_MAX = 16'hFFFF;
  localparam RECIP_W = RECIP_OUT_W + RECIP_EXP_W;
  localparam INFO_W = LAYER_IDX_W + 2;
  localparam E_W = 8;

  localparam [2:0] FF_IDLE = 3'd0;
  localparam [2:0] FF_WAIT = 3'd1;
  localparam [2:0] FF_RE = 3'd2;
  localparam [2:0] FF_RM = 3'd3;
  localparam [2:0] FF_ES = 3'd4;

  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_E = 2'd1;
  localparam [1:0] TAG_PROBE = 2'd2;
  localparam [1:0] TAG_ES = 2'd3;

  localparam [2:0] FB_IDLE = 3'd0;
  localparam [2:0] FB_SCALE = 3'd1;
  localparam [2:0] FB_PROBE = 3'd2;
  localparam [2:0] FB_PROBE_WAIT = 3'd3;
  localparam [2:0] FB_EROW = 3'd4;
  localparam [2:0] FB_PARK = 3'd5;
  localparam [2:0] FB_FINISH = 3'd6;
  localparam [2:0] FB_DONE = 3'd7;

  function [LANES-1:0] onehot;
    input [LAYER_IDX_W-1:0] index;
    begin
      onehot = {{(LANES - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Front half
  reg [2:0] ff_state_reg;
  reg [LAYER_W-1:0] ff_stage_reg;
  reg [LAYER_W-1:0] fb_stage_reg;
  reg [LAYER_IDX_W-1:0] ff_layer_reg;
  reg [MU_W-1:0] e_reg;
  reg [MU_W-1:0] es_reg;
  wire [MU_W-1:0] mu = MU_ONE - e_reg;
  wire [LAYER_IDX_W-1:0] next_layer = sic ? pi[ff_stage_reg[LAYER_IDX_W-1:0]*LAYER_IDX_W+:LAYER_IDX_W]
                                          : ff_stage_reg[LAYER_IDX_W-1:0];
  wire [ENG_PEXP_W-1:0] next_pexp = pexp[next_layer*ENG_PEXP_W+:ENG_PEXP_W];
  // 15 - 2 s[k], clamped at -17 where any nonzero E already saturates
  localparam signed [ENG_PEXP_W:0] E_PEXP_CLAMP = 16;
  localparam signed [ENG_SHIFT_W-1:0] E_SHIFT_MIN = -17;
  wire e_shift_clamp = $signed({next_pexp[ENG_PEXP_W-1], next_pexp}) >= E_PEXP_CLAMP;
  wire [ENG_SHIFT_W-1:0] e_shift_next = e_shift_clamp ? E_SHIFT_MIN : 7'd15 - {next_pexp, 1'b0};
  wire [GRAM_W-1:0] next_load = load[next_layer*GRAM_W+:GRAM_W];
  wire ff_may_start = (ff_state_reg == FF_IDLE) && (ff_stage_reg < handed) &&
                      (ff_stage_reg < fb_stage_reg + {{(LAYER_W - 2) {1'b0}}, 2'd2});
  wire ff_offer = ff_may_start || (ff_state_reg == FF_ES);
  reg cmd_back;
  reg front_held_reg;

  // An offered E or Es command stays offered until it is taken
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      front_held_reg <= 1'b0;
    end else begin
      front_held_reg <= cmd_want && !cmd_back && !cmd_go;
    end
  end

  // E and Es = satu(wide, 0, 2^17)
  wire signed [ENG_WIDE_W-1:0] e_signed = e_value;
  wire [MU_W-1:0] e_clamped = e_signed[ENG_WIDE_W-1] ? {MU_W{1'b0}} : (e_signed > $signed(
      {{(ENG_WIDE_W - MU_W) {1'b0}}, MU_ONE}
  )) ? MU_ONE : e_signed[MU_W-1:0];

  // Stage information for the back half. The zero bit that the weights read
  // is E = 0 or, in SOFT, Es = 0.
  wire info_push = recip_go && (ff_state_reg == FF_RE);
  wire e_zero = (e_reg == {MU_W{1'b0}}) || (soft_job && (es_reg == {MU_W{1'b0}}));
  wire info_out_valid;
  wire [INFO_W-1:0] info_head;
  wire info_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire info_in_ready;
  wire [1:0] info_count;
  wire re_in_ready;
  wire [1:0] re_count;
  wire rm_in_ready;
  wire [1:0] rm_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gsic_fifo #(
      .WIDTH  (INFO_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (info_push),
      .in_ready (info_in_ready),
      .in_data  ({e_zero, mu == {MU_W{1'b0}}, ff_layer_reg}),
      .out_valid(info_out_valid),
      .out_ready(info_pop),
      .out_data (info_head),
      .count    (info_count)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ff_state_reg <= FF_IDLE;
    end else begin
      case (ff_state_reg)
        FF_IDLE: begin
          if (cmd_go && !cmd_back && ff_may_start) begin
            ff_state_reg <= soft_job ? FF_ES : FF_WAIT;
          end
        end
        FF_ES: begin
          if (cmd_go && !cmd_back) begin
            ff_state_reg <= FF_WAIT;
          end
        end
        FF_WAIT: begin
          // in SOFT the Es response follows the E response
          if (soft_job ? es_rsp : e_rsp) begin
            ff_state_reg <= FF_RE;
          end
        end
        FF_RE: begin
          if (recip_go) begin
            ff_state_reg <= (mu == {MU_W{1'b0}}) ? FF_IDLE : FF_RM;
          end
        end
        default: begin
          if (recip_go) begin
            ff_state_reg <= FF_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      ff_stage_reg <= {LAYER_W{1'b0}};
    end else if (info_push) begin
      ff_stage_reg <= ff_stage_reg + 1'b1;
    end
    if (ff_state_reg == FF_IDLE) begin
      ff_layer_reg <= next_layer;
    end
    if (e_rsp) begin
      e_reg <= e_clamped;
    end
    if (es_rsp) begin
      es_reg <= e_clamped;
    end
  end

  // SOFT reads 1/Es where SIC and MMSE read 1/E, and nothing of SOFT needs
  // 1/E, so the request carries Es instead.
  assign recip_want = (ff_state_reg == FF_RE) || (ff_state_reg == FF_RM);
  assign recip_data = (ff_state_reg == FF_RE) ? (soft_job ? es_reg : e_reg) : mu;
  assign recip_mu   = (ff_state_reg == FF_RM);

  // Reciprocal results, in request order per kind
  wire               re_out_valid;
  wire [RECIP_W-1:0] re_head;
  wire               rm_out_valid;
  wire [RECIP_W-1:0] rm_head;
  wire               re_pop;
  wire               rm_pop;

  gsic_fifo #(
      .WIDTH  (RECIP_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (re_valid),
      .in_ready (re_in_ready),
      .in_data  ({recip_exp, recip_mant}),
      .out_valid(re_out_valid),
      .out_ready(re_pop),
      .out_data (re_head),
      .count    (re_count)
  );

  gsic_fifo #(
      .WIDTH  (RECIP_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_rm (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rm_valid),
      .in_ready (rm_in_ready),
      .in_data  ({recip_exp, recip_mant}),
      .out_valid(rm_out_valid),
      .out_ready(rm_pop),
      .out_data (rm_head),
      .count    (rm_count)
  );

  // ---------------------------------------------------------------------
  // Back half
  reg [2:0] fb_state_reg;
  reg [1:0] fb_count_reg;
  reg [LAYER_IDX_W-1:0] fb_layer_reg;
  reg fb_mu_zero_reg;
  reg fb_e_zero_reg;
  reg [RECIP_OUT_W-1:0] re_mant_reg;
  reg [RECIP_EXP_W-1:0] re_exp_reg;
  reg [RECIP_OUT_W-1:0] rm_mant_reg;
  reg [RECIP_EXP_W-1:0] rm_exp_reg;
  reg [SINR_W-1:0] sinr_reg;
  reg [COEF_W-1:0] gm_reg;
  reg zero_reg;
  reg [EST_SHIFT_W-1:0] est_shift_reg;
  reg [ENG_SHIFT_W-1:0] f_shift_reg;
  reg [LANES*ENG_BITLEN_W-1:0] bitlen_reg;
  reg [LANES-1:0] detected_reg;
  reg [LANES*SINR_W-1:0] cap_reg;

  wire fb_ready = info_out_valid && re_out_valid && (info_head[LAYER_IDX_W] || rm_out_valid);
  wire fb_take = (fb_state_reg == FB_IDLE) && fb_ready && !take_hold;

  assign info_pop = fb_take;
  assign re_pop   = fb_take;
  assign rm_pop   = fb_take && !info_head[LAYER_IDX_W];

  wire [ENG_PEXP_W-1:0] fb_pexp = pexp[fb_layer_reg*ENG_PEXP_W+:ENG_PEXP_W];
  wire [     QAM_W-1:0] fb_qam = qam[fb_layer_reg*QAM_W+:QAM_W];
  wire [     LANES-1:0] cols = sic ? (layer_mask & ~detected_reg) : layer_mask;

  // SINR = satu(rnd(RE, nE - 6) - 32, 0, 2^16 - 1), as RE * 32 shifted by
  // nE - 1. In SOFT RE is 1/Es and the subtrahend rnd(IB_k, 5).
  localparam SINR_SUM_W = RECIP_OUT_W + 6;
  localparam SINR_SUB_W = IB_W - 4;
  localparam [SINR_SUB_W-1:0] SINR_ONE = 32;
  reg [SINR_SUM_W-1:0] sinr_sum_reg;
  reg [RECIP_EXP_W-1:0] sinr_amount_reg;
  reg [SINR_SUB_W-1:0] sinr_sub_reg;
  wire [IB_W-1:0] fb_ib = ib[fb_layer_reg*IB_W+:IB_W];
  // rnd(IB_k, 5) keeps bits 17:5
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IB_W:0] fb_ib_half = {1'b0, fb_ib} + 18'd16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SINR_SUM_W-1:0] sinr_scaled = {1'b0, re_mant_reg, 5'b00000};
  wire [RECIP_EXP_W-1:0] sinr_amount = re_exp_reg - 1'b1;
  wire [ SINR_SUM_W-1:0] sinr_half = (sinr_amount == 0) ? {SINR_SUM_W{1'b0}} :
      ({{(SINR_SUM_W - 1) {1'b0}}, 1'b1} << (sinr_amount - 1'b1));
  wire [SINR_SUM_W-1:0] sinr_rounded = sinr_sum_reg >> sinr_amount_reg;
  wire [SINR_SUM_W-1:0] sinr_sub = {{(SINR_SUM_W - SINR_SUB_W) {1'b0}}, sinr_sub_reg};
  wire [SINR_SUM_W-1:0] sinr_diff = sinr_rounded - sinr_sub;
  wire [SINR_W-1:0] sinr_value = (sinr_rounded <= sinr_sub) ? {SINR_W{1'b0}} :
      (sinr_diff > {{(SINR_SUM_W - SINR_W) {1'b0}}, SINR_MAX}) ? SINR_MAX : sinr_diff[SINR_W-1:0];

  always @(posedge clk) begin
    sinr_sum_reg    <= sinr_scaled + sinr_half;
    sinr_amount_reg <= sinr_amount;
    if ((fb_state_reg == FB_SCALE) && (fb_count_reg == 2'd0)) begin
      sinr_sub_reg <= soft_job ? fb_ib_half[IB_W:5] : SINR_ONE;
    end
  end

  // ISNR = satu(rnd(RM, nM - 12) - 2^11, 0, 2^24 - 1), E / mu = 1/mu - 1
  localparam ISNR_SUM_W = RECIP_OUT_W + 12;
  localparam [ISNR_SUM_W-1:0] ISNR_ONE = 1 << ISNR_FRAC;
  localparam [ISNR_SUM_W-1:0] ISNR_TOP = (1 << ISNR_W) - 1;
  reg [ISNR_W-1:0] isnr_reg;
  wire [ISNR_SUM_W-1:0] isnr_wide = {{(ISNR_SUM_W - RECIP_OUT_W) {1'b0}}, rm_mant_reg};
  wire [ISNR_SUM_W-1:0] isnr_scaled = (rm_exp_reg > 5'd12) ?
      (((isnr_wide >> (rm_exp_reg - 5'd13)) + 1'b1) >> 1) : (isnr_wide << (5'd12 - rm_exp_reg));
  wire [ISNR_W-1:0] isnr_value = (isnr_scaled <= ISNR_ONE) ? {ISNR_W{1'b0}} :
      (isnr_scaled - ISNR_ONE > ISNR_TOP) ? ISNR_TOP[ISNR_W-1:0] :
      isnr_scaled[ISNR_W-1:0] - ISNR_ONE[ISNR_W-1:0];

  always @(posedge clk) begin
    if ((fb_state_reg == FB_SCALE) && (fb_count_reg == 2'd1)) begin
      isnr_reg <= isnr_value;
    end
  end

  // gm = rnd(RM SQRT_N, 16)
  // gm stays below 2^17, so the rounding keeps bits 33:16
  wire signed [RECIP_OUT_W+18:0] gm_product;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECIP_OUT_W+18:0] gm_rounded = gm_product + (1 << 15);
  /* verilator lint_on UNUSEDSIGNAL */

  gsic_order_csd #(
      .IN_W(RECIP_OUT_W + 1),
      .SQRT(1)
  ) u_gm (
      .clk     (clk),
      .in_value({1'b0, rm_mant_reg}),
      .qam     (fb_qam),
      .product (gm_product)
  );

  // Erow = max over the nonzero columns of bitlen + s, in two stages
  reg     [E_W-1:0] group_max_reg [0:3];
  reg     [    3:0] group_any_reg;
  reg     [E_W-1:0] erow_reg;
  reg               erow_any_reg;
  reg     [E_W-1:0] group_max     [0:3];
  reg     [    3:0] group_any;
  reg     [E_W-1:0] column_e;
  reg     [E_W-1:0] row_max;
  reg               row_any;
  integer           group;
  integer           member;
  integer           column;
  integer           row_group;

  always @* begin
    for (group = 0; group < 4; group = group + 1) begin
      group_max[group] = {E_W{1'b0}};
      group_any[group] = 1'b0;
      for (member = 0; member < 4; member = member + 1) begin
        column = (group * 4 + member) % LANES;
        column_e = {{(E_W - ENG_BITLEN_W) {1'b0}}, bitlen_reg[column*ENG_BITLEN_W+:ENG_BITLEN_W]} +
            {{(E_W - ENG_PEXP_W) {pexp[column*ENG_PEXP_W+ENG_PEXP_W-1]}},
             pexp[column*ENG_PEXP_W+:ENG_PEXP_W]};
        if ((group * 4 + member < LANES) && cols[column] &&
            (bitlen_reg[column*ENG_BITLEN_W+:ENG_BITLEN_W] != 0)) begin
          if (!group_any[group] || ($signed(column_e) > $signed(group_max[group]))) begin
            group_max[group] = column_e;
          end
          group_any[group] = 1'b1;
        end
      end
    end
  end

  always @* begin
    row_max = {E_W{1'b0}};
    row_any = 1'b0;
    for (row_group = 0; row_group < 4; row_group = row_group + 1) begin
      if (group_any_reg[row_group]) begin
        if (!row_any || ($signed(group_max_reg[row_group]) > $signed(row_max))) begin
          row_max = group_max_reg[row_group];
        end
        row_any = 1'b1;
      end
    end
  end

  integer stage_group;

  always @(posedge clk) begin
    for (stage_group = 0; stage_group < 4; stage_group = stage_group + 1) begin
      group_max_reg[stage_group] <= group_max[stage_group];
    end
    group_any_reg <= group_any;
    erow_reg      <= row_max;
    erow_any_reg  <= row_any;
  end

  // est_shift = 37 + nM - Erow - s[k]
  wire signed [E_W+1:0] est_full = 10'sd37 + $signed(
      {5'b0, rm_exp_reg}
  ) - $signed(
      {erow_reg[E_W-1], erow_reg[E_W-1], erow_reg}
  ) - $signed(
      {{(E_W + 2 - ENG_PEXP_W) {fb_pexp[ENG_PEXP_W-1]}}, fb_pexp}
  );

  // LLR SINR with the cap of the layer
  wire [SINR_W-1:0] layer_cap = cap_reg[fb_layer_reg*SINR_W+:SINR_W];
  wire [SINR_W-1:0] lsinr = zero_reg ? {SINR_W{1'b0}} :
      ((sinr_reg < layer_cap) ? sinr_reg : layer_cap);
  wire [LANES-1:0] stage_cut = cut[fb_stage_reg[LAYER_IDX_W-1:0]*LANES+:LANES];
  wire finish = (fb_state_reg == FB_FINISH) && cut_valid[fb_stage_reg[LANE_SEL_W-1:0]] && !flush && rst_n;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fb_state_reg <= FB_IDLE;
      fb_count_reg <= 2'd0;
    end else begin
      case (fb_state_reg)
        FB_IDLE: begin
          if (fb_take) begin
            fb_count_reg <= 2'd0;
            fb_state_reg <= FB_SCALE;
          end
        end
        FB_SCALE: begin
          // SINR after two cycles, gm after three
          if (fb_count_reg == 2'd3) begin
            fb_count_reg <= 2'd0;
            fb_state_reg <= fb_mu_zero_reg ? FB_PARK : FB_PROBE;
          end else begin
            fb_count_reg <= fb_count_reg + 1'b1;
          end
        end
        FB_PROBE: begin
          if (cmd_go && cmd_back) begin
            fb_state_reg <= FB_PROBE_WAIT;
          end
        end
        FB_PROBE_WAIT: begin
          if (probe_rsp) begin
            fb_count_reg <= 2'd0;
            fb_state_reg <= FB_EROW;
          end
        end
        FB_EROW: begin
          if (fb_count_reg == 2'd2) begin
            fb_count_reg <= 2'd0;
            fb_state_reg <= FB_PARK;
          end else begin
            fb_count_reg <= fb_count_reg + 1'b1;
          end
        end
        FB_PARK: begin
          if (cmd_go && cmd_back) begin
            fb_state_reg <= FB_FINISH;
          end
        end
        FB_FINISH: begin
          if (finish) begin
            fb_state_reg <= ((fb_stage_reg + 1'b1) == layers) ? FB_DONE : FB_IDLE;
          end
        end
        default: begin
          if (start) begin
            fb_state_reg <= FB_IDLE;
          end
        end
      endcase
      if (start) begin
        fb_state_reg <= FB_IDLE;
      end
    end
  end

  integer cap_lane;

  always @(posedge clk) begin
    if (start) begin
      fb_stage_reg <= {LAYER_W{1'b0}};
      detected_reg <= {LANES{1'b0}};
      cap_reg      <= {(LANES * SINR_W) {1'b1}};
    end else begin
      if (fb_take) begin
        fb_layer_reg   <= info_head[LAYER_IDX_W-1:0];
        fb_mu_zero_reg <= info_head[LAYER_IDX_W];
        fb_e_zero_reg  <= info_head[LAYER_IDX_W+1];
        re_mant_reg    <= re_head[RECIP_OUT_W-1:0];
        re_exp_reg     <= re_head[RECIP_OUT_W+:RECIP_EXP_W];
        rm_mant_reg    <= rm_head[RECIP_OUT_W-1:0];
        rm_exp_reg     <= rm_head[RECIP_OUT_W+:RECIP_EXP_W];
      end
      if ((fb_state_reg == FB_SCALE) && (fb_count_reg == 2'd2)) begin
        sinr_reg <= sinr_value;
      end
      if ((fb_state_reg == FB_SCALE) && (fb_count_reg == 2'd3)) begin
        gm_reg        <= gm_rounded[16+:COEF_W];
        zero_reg      <= fb_mu_zero_reg;
        est_shift_reg <= {EST_SHIFT_W{1'b0}};
        f_shift_reg   <= {ENG_SHIFT_W{1'b0}};
      end
      if (probe_rsp) begin
        bitlen_reg <= probe_bitlen;
      end
      if ((fb_state_reg == FB_EROW) && (fb_count_reg == 2'd2)) begin
        f_shift_reg <= erow_reg[ENG_SHIFT_W-1:0] - 7'd17;
        if (!erow_any_reg) begin
          zero_reg      <= 1'b0;
          est_shift_reg <= {EST_SHIFT_W{1'b0}};
          f_shift_reg   <= {ENG_SHIFT_W{1'b0}};
          gm_reg        <= {COEF_W{1'b0}};
        end else if (est_full < 0) begin
          zero_reg      <= 1'b1;
          est_shift_reg <= {EST_SHIFT_W{1'b0}};
        end else begin
          zero_reg <= 1'b0;
          if (est_full > EST_SHIFT_MAX) begin
            est_shift_reg <= EST_SHIFT_MAX[EST_SHIFT_W-1:0];
          end else begin
            est_shift_reg <= est_full[EST_SHIFT_W-1:0];
          end
        end
      end
      if (finish) begin
        detected_reg <= detected_reg | onehot(fb_layer_reg);
        fb_stage_reg <= fb_stage_reg + 1'b1;
        for (cap_lane = 0; cap_lane < LANES; cap_lane = cap_lane + 1) begin
          if (stage_cut[cap_lane] && (lsinr < cap_reg[cap_lane*SINR_W+:SINR_W])) begin
            cap_reg[cap_lane*SINR_W+:SINR_W] <= lsinr;
          end
        end
      end
    end
  end

  assign done = (fb_state_reg == FB_DONE);

  // Commands of both halves
  always @* begin
    cmd_word = {ENG_CMD_W{1'b0}};
    cmd_word[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
    cmd_word[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
    cmd_word[ENG_XSEL_LSB+:2] = ENG_X_IMM;
    cmd_back = ((fb_state_reg == FB_PROBE) || ((fb_state_reg == FB_PARK) && !park_hold)) &&
        !front_held_reg;
    cmd_want = cmd_back || ff_offer;
    cmd_tag = TAG_E;
    if (cmd_back) begin
      cmd_word[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = fb_layer_reg;
      cmd_word[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = fb_layer_reg;
      if (fb_state_reg == FB_PROBE) begin
        cmd_word[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, gm_reg};
        cmd_word[ENG_RSP_LSB+:2] = ENG_RSP_BITLEN;
        cmd_tag = TAG_PROBE;
      end else begin
        cmd_tag = TAG_NONE;
        // parked filter row, sqrt(N)/mu row k with the stage's shift
        cmd_word[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, zero_reg ? {COEF_W{1'b0}} : gm_reg};
        cmd_word[ENG_SHIFT_LSB+:ENG_SHIFT_W] = f_shift_reg;
        cmd_word[ENG_SHLANE_LSB+:2] = ENG_SH_MINUS;
        cmd_word[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
        cmd_word[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = fb_layer_reg;
        cmd_word[ENG_WMASK_LSB+:LANES] = cols;
      end
    end else begin
      // E = lambda'_k Q[k][k] and Es = sigma2' Q[k][k], kept wide for the
      // clamp at one
      cmd_word[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = next_layer;
      cmd_word[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = next_layer;
      cmd_word[ENG_IMM_LSB+:WORD_W] = {
        {COEF_W{1'b0}}, (ff_state_reg == FF_ES) ? sigma2 : next_load
      };
      cmd_word[ENG_SHIFT_LSB+:ENG_SHIFT_W] = e_shift_next;
      cmd_word[ENG_RSP_LSB+:2] = ENG_RSP_WIDE;
      if (ff_state_reg == FF_ES) begin
        cmd_tag = TAG_ES;
      end
    end
  end

  assign stage_wr_en    = finish;
  assign stage_wr_stage = fb_stage_reg[LAYER_IDX_W-1:0];
  assign stage_wr_layer = fb_layer_reg;
  assign stage_wr_qam   = fb_qam;
  assign stage_wr_sinr  = lsinr;
  assign stage_wr_shift = est_shift_reg;
  assign stage_wr_zero  = zero_reg;
  assign stage_wr_isnr  = zero_reg ? {ISNR_W{1'b0}} : isnr_reg;

  assign row_begin      = (fb_state_reg == FB_SCALE) && (fb_count_reg == 2'd0);
  assign row_layer      = fb_layer_reg;
  assign row_rm_mant    = rm_mant_reg;
  assign row_rm_exp     = rm_exp_reg;
  assign row_rs_mant    = re_mant_reg;
  assign row_rs_exp     = re_exp_reg;
  assign row_mu_zero    = fb_mu_zero_reg;
  assign row_e_zero     = fb_e_zero_reg;
  assign row_flag_known = (fb_state_reg == FB_PARK);
  assign row_flag       = zero_reg;

endmodule
