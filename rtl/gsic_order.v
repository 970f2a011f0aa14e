// Detection order and stage coefficients of one PRB, as the client of the
// inverse engine's command port. The selection chain picks the smallest
// remaining diagonal of P, downdates P on the engine lanes and parks the
// scaled Gram column in the freed column. The filter unit follows it stage
// by stage and parks the scaled filter row in the freed row. The placement
// pass then reads the parked rows in detection order and writes them,
// permuted, into the coefficient set.
module gsic_order #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_op,
    cfg_layers,
    cfg_qam,
    gram_sigma2,
    gram_load,
    inv_set,
    inv_done,
    cmd_valid,
    cmd_ready,
    cmd,
    rsp_valid,
    rsp,
    recip_req_valid,
    recip_req_ready,
    recip_req_data,
    recip_rsp_valid,
    recip_rsp_data,
    recip_rsp_exp,
    recip_rsp_sat,
    coef_wr_en,
    coef_wr_set,
    coef_wr_row,
    coef_wr_data,
    stage_wr_en,
    stage_wr_set,
    stage_wr_stage,
    stage_wr_layer,
    stage_wr_qam,
    stage_wr_sinr,
    stage_wr_shift,
    stage_wr_zero,
    stage_wr_isnr,
    w_rd_set,
    w_rd_row,
    w_rd_data,
    ib_rd_set,
    ib_rd_data
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [DESC_QAM_W-1:0] cfg_qam;
  input wire [GRAM_W-1:0] gram_sigma2;
  // lambda'_i of layer i, held with the Gram store like gram_sigma2
  input wire [MAX_LAYERS*GRAM_W-1:0] gram_load;

  input wire inv_set;
  output wire inv_done;

  // Engine command port
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [ENG_CMD_W-1:0] cmd;
  input wire rsp_valid;
  // The echoed opcode in bits 3:0 is checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ENG_RSP_W-1:0] rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reciprocal
  output wire recip_req_valid;
  input wire recip_req_ready;
  output wire [RECIP_IN_W-1:0] recip_req_data;
  input wire recip_rsp_valid;
  input wire [RECIP_OUT_W-1:0] recip_rsp_data;
  input wire [RECIP_EXP_W-1:0] recip_rsp_exp;
  input wire recip_rsp_sat;

  // Coefficient set and stage scalars
  output wire coef_wr_en;
  output wire coef_wr_set;
  output wire [LAYER_IDX_W-1:0] coef_wr_row;
  output wire [MAX_LAYERS*2*COEF_W-1:0] coef_wr_data;
  output wire stage_wr_en;
  output wire stage_wr_set;
  output wire [LAYER_IDX_W-1:0] stage_wr_stage;
  output wire [LAYER_IDX_W-1:0] stage_wr_layer;
  output wire [QAM_W-1:0] stage_wr_qam;
  output wire [SINR_W-1:0] stage_wr_sinr;
  output wire [EST_SHIFT_W-1:0] stage_wr_shift;
  output wire stage_wr_zero;
  output wire [ISNR_W-1:0] stage_wr_isnr;

  // Weight rows of SOFT
  input wire w_rd_set;
  input wire [LAYER_IDX_W-1:0] w_rd_row;
  output wire [(MAX_LAYERS-1)*WGT_ENTRY_W-1:0] w_rd_data;

  // 1/vbar_j of the PRB's vbar set, read by SOFT only
  output wire ib_rd_set;
  input wire [MAX_LAYERS*IB_W-1:0] ib_rd_data;

  localparam LANES = MAX_LAYERS;
  localparam WORD_W = 2 * COEF_W;
  localparam VEC_W = LANES * WORD_W;

  // Main phases
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_ACQ = 3'd1;
  localparam [2:0] PH_ACQ_WAIT = 3'd2;
  localparam [2:0] PH_RUN = 3'd3;
  localparam [2:0] PH_PLACE = 3'd4;
  localparam [2:0] PH_RELEASE = 3'd5;

  // Response tags
  localparam RSP_TAG_W = 3 + LAYER_IDX_W;
  localparam [2:0] TAG_ACQ = 3'd0;
  localparam [2:0] TAG_GRAM = 3'd1;
  localparam [2:0] TAG_DIAG = 3'd2;
  localparam [2:0] TAG_E = 3'd3;
  localparam [2:0] TAG_PROBE = 3'd4;
  localparam [2:0] TAG_ROW = 3'd5;
  localparam [2:0] TAG_WEIGHT = 3'd6;
  localparam [2:0] TAG_ES = 3'd7;
  localparam [1:0] RTAG_Q = 2'd0;
  localparam [1:0] RTAG_E = 2'd1;
  localparam [1:0] RTAG_M = 2'd2;

  function [LANES-1:0] lanes_below;
    input [LAYER_W-1:0] bound;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lanes_below[lane] = (lane < bound);
      end
    end
  endfunction

  // Job parameters, latched when P is handed over
  reg  [                 2:0] phase_reg;
  reg  [         LAYER_W-1:0] layers_reg;
  reg                         sic_reg;
  reg                         soft_reg;
  reg  [      DESC_QAM_W-1:0] qam_reg;
  reg  [          GRAM_W-1:0] sigma2_reg;
  wire [           LANES-1:0] layer_mask = lanes_below(layers_reg);

  // Per-layer state shared by the chain and the filter unit
  reg  [LANES*ENG_PEXP_W-1:0] pexp_reg;

  // Response and reciprocal tag queues
  wire                        tag_push;
  wire [       RSP_TAG_W-1:0] tag_push_data;
  wire                        tag_in_ready;
  wire [       RSP_TAG_W-1:0] tag_head;
  wire                        rtag_push;
  wire [                 1:0] rtag_push_data;
  wire                        rtag_in_ready;
  wire [                 1:0] rtag_head;
  // Responses never outrun their tags, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        tag_out_valid;
  wire [                 4:0] tag_count;
  wire                        rtag_out_valid;
  wire [                 2:0] rtag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gsic_fifo #(
      .WIDTH  (RSP_TAG_W),
      .DEPTH  (16),
      .COUNT_W(5)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (tag_push),
      .in_ready (tag_in_ready),
      .in_data  (tag_push_data),
      .out_valid(tag_out_valid),
      .out_ready(rsp_valid),
      .out_data (tag_head),
      .count    (tag_count)
  );

  gsic_fifo #(
      .WIDTH  (2),
      .DEPTH  (4),
      .COUNT_W(3)
  ) u_rtag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rtag_push),
      .in_ready (rtag_in_ready),
      .in_data  (rtag_push_data),
      .out_valid(rtag_out_valid),
      .out_ready(recip_rsp_valid),
      .out_data (rtag_head),
      .count    (rtag_count)
  );

  wire [                  2:0] rsp_kind = tag_head[LAYER_IDX_W+:3];
  wire [      LAYER_IDX_W-1:0] rsp_aux = tag_head[LAYER_IDX_W-1:0];
  wire [            VEC_W-1:0] rsp_row = rsp[ENG_RSP_DATA_LSB+:VEC_W];
  wire                         acq_rsp = rsp_valid && (rsp_kind == TAG_ACQ);
  wire                         gram_rsp = rsp_valid && (rsp_kind == TAG_GRAM);
  wire                         diag_rsp = rsp_valid && (rsp_kind == TAG_DIAG);
  wire                         e_rsp = rsp_valid && (rsp_kind == TAG_E);
  wire                         es_rsp = rsp_valid && (rsp_kind == TAG_ES);
  wire                         probe_rsp = rsp_valid && (rsp_kind == TAG_PROBE);
  wire                         row_rsp = rsp_valid && (rsp_kind == TAG_ROW);
  wire                         weight_rsp = rsp_valid && (rsp_kind == TAG_WEIGHT);

  // ---------------------------------------------------------------------
  // Selection chain
  wire                         chain_done;
  wire                         ch_want;
  wire [        ENG_CMD_W-1:0] ch_cmd;
  wire                         ch_critical;
  wire                         ch_diag;
  wire [      LAYER_IDX_W-1:0] ch_layer;
  wire                         ch_go;
  wire                         gram_want;
  wire [        ENG_CMD_W-1:0] gram_cmd;
  wire [      LAYER_IDX_W-1:0] gram_target;
  wire                         gram_go;
  wire                         qc_pending;
  wire [           COEF_W-1:0] qc_data;
  wire                         qc_go;
  wire [          LAYER_W-1:0] handed;
  wire [LANES*LAYER_IDX_W-1:0] pi_vec;
  wire [      LANES*LANES-1:0] cut_vec;
  wire [            LANES-1:0] cut_valid_vec;

  gsic_order_chain #(
      .LANES(LANES)
  ) u_chain (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (acq_rsp),
      .start_sic   (cfg_op == OP_SIC),
      .start_layers(cfg_layers),
      .start_diag  (rsp[ENG_RSP_DATA_LSB+:LANES*COEF_W]),
      .layers      (layers_reg),
      .qam         (qam_reg),
      .pexp        (pexp_reg),
      .phase_idle  (phase_reg == PH_IDLE),
      .cmd_want    (ch_want),
      .cmd_word    (ch_cmd),
      .cmd_critical(ch_critical),
      .cmd_diag    (ch_diag),
      .cmd_layer   (ch_layer),
      .cmd_go      (ch_go),
      .gram_want   (gram_want),
      .gram_word   (gram_cmd),
      .gram_target (gram_target),
      .gram_go     (gram_go),
      .gram_rsp    (gram_rsp),
      .gram_data   (rsp[ENG_RSP_DATA_LSB+:2*GRAM_W]),
      .diag_rsp    (diag_rsp),
      .rsp_row     (rsp_row),
      .qc_pending  (qc_pending),
      .qc_data     (qc_data),
      .qc_go       (qc_go),
      .rq_valid    (recip_rsp_valid && (rtag_head == RTAG_Q)),
      .rq_mant     (recip_rsp_data),
      .rq_exp      (recip_rsp_exp),
      .done        (chain_done),
      .handed      (handed),
      .pi          (pi_vec),
      .cut         (cut_vec),
      .cut_valid   (cut_valid_vec)
  );

  // ---------------------------------------------------------------------
  // Filter unit
  wire                   fi_start = acq_rsp;
  wire                   fi_done;
  wire                   fi_want;
  wire [  ENG_CMD_W-1:0] fi_cmd;
  wire [            1:0] fi_tag;
  wire                   fi_go;
  wire                   fr_want;
  wire [ RECIP_IN_W-1:0] fr_data;
  wire                   fr_mu;
  wire                   fr_go;
  wire                   fi_stage_en;
  wire [LAYER_IDX_W-1:0] fi_stage;
  wire [LAYER_IDX_W-1:0] fi_layer;
  wire [      QAM_W-1:0] fi_qam;
  wire [     SINR_W-1:0] fi_sinr;
  wire [EST_SHIFT_W-1:0] fi_shift;
  wire                   fi_zero;
  wire [     ISNR_W-1:0] fi_isnr;
  wire                   wt_take_hold;
  wire                   wt_park_hold;
  wire                   wt_row_begin;
  wire [LAYER_IDX_W-1:0] wt_row_layer;
  wire [RECIP_OUT_W-1:0] wt_rm_mant;
  wire [RECIP_EXP_W-1:0] wt_rm_exp;
  wire [RECIP_OUT_W-1:0] wt_rs_mant;
  wire [RECIP_EXP_W-1:0] wt_rs_exp;
  wire                   wt_mu_zero;
  wire                   wt_e_zero;
  wire                   wt_flag_known;
  wire                   wt_flag;

  gsic_order_filter #(
      .LANES(LANES)
  ) u_filter (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (fi_start),
      .layers        (layers_reg),
      .layer_mask    (layer_mask),
      .sic           (sic_reg),
      .soft_job      (soft_reg),
      .qam           (qam_reg),
      .sigma2        (sigma2_reg),
      .load          (gram_load),
      .ib            (ib_rd_data),
      .pexp          (pexp_reg),
      .handed        (handed),
      .pi            (pi_vec),
      .cut           (cut_vec),
      .cut_valid     (cut_valid_vec),
      .done          (fi_done),
      .cmd_want      (fi_want),
      .cmd_word      (fi_cmd),
      .cmd_tag       (fi_tag),
      .cmd_go        (fi_go),
      .e_rsp         (e_rsp),
      .es_rsp        (es_rsp),
      .e_value       (rsp[ENG_RSP_DATA_LSB+:ENG_WIDE_W]),
      .probe_rsp     (probe_rsp),
      .probe_bitlen  (rsp[ENG_RSP_DATA_LSB+:LANES*ENG_BITLEN_W]),
      .recip_want    (fr_want),
      .recip_data    (fr_data),
      .recip_mu      (fr_mu),
      .recip_go      (fr_go),
      .re_valid      (recip_rsp_valid && (rtag_head == RTAG_E)),
      .rm_valid      (recip_rsp_valid && (rtag_head == RTAG_M)),
      .recip_mant    (recip_rsp_data),
      .recip_exp     (recip_rsp_exp),
      .stage_wr_en   (fi_stage_en),
      .stage_wr_stage(fi_stage),
      .stage_wr_layer(fi_layer),
      .stage_wr_qam  (fi_qam),
      .stage_wr_sinr (fi_sinr),
      .stage_wr_shift(fi_shift),
      .stage_wr_zero (fi_zero),
      .stage_wr_isnr (fi_isnr),
      .take_hold     (wt_take_hold),
      .park_hold     (wt_park_hold),
      .row_begin     (wt_row_begin),
      .row_layer     (wt_row_layer),
      .row_rm_mant   (wt_rm_mant),
      .row_rm_exp    (wt_rm_exp),
      .row_rs_mant   (wt_rs_mant),
      .row_rs_exp    (wt_rs_exp),
      .row_mu_zero   (wt_mu_zero),
      .row_e_zero    (wt_e_zero),
      .row_flag_known(wt_flag_known),
      .row_flag      (wt_flag)
  );

  // ---------------------------------------------------------------------
  // Weight unit, SOFT only
  wire                 wt_want;
  wire [ENG_CMD_W-1:0] wt_cmd;
  wire                 wt_go;
  wire                 wt_done;

  gsic_order_weight #(
      .LANES(LANES)
  ) u_weight (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (acq_rsp),
      .soft_job      (soft_reg),
      .layers        (layers_reg),
      .sigma2        (sigma2_reg),
      .ib            (ib_rd_data),
      .pexp          (pexp_reg),
      .inv_set       (inv_set),
      .row_begin     (wt_row_begin),
      .row_layer     (wt_row_layer),
      .row_rm_mant   (wt_rm_mant),
      .row_rm_exp    (wt_rm_exp),
      .row_rs_mant   (wt_rs_mant),
      .row_rs_exp    (wt_rs_exp),
      .row_mu_zero   (wt_mu_zero),
      .row_e_zero    (wt_e_zero),
      .row_flag_known(wt_flag_known),
      .row_flag      (wt_flag),
      .take_hold     (wt_take_hold),
      .park_hold     (wt_park_hold),
      .cmd_want      (wt_want),
      .cmd_word      (wt_cmd),
      .cmd_go        (wt_go),
      .rsp_valid     (weight_rsp),
      .rsp_row       (rsp_row),
      .done          (wt_done),
      .w_rd_set      (w_rd_set),
      .w_rd_row      (w_rd_row),
      .w_rd_data     (w_rd_data)
  );

  // ---------------------------------------------------------------------
  // Acquire, placement reads, release
  reg [LAYER_W-1:0] place_issue_reg;
  reg [LAYER_W-1:0] place_written_reg;
  reg [ENG_CMD_W-1:0] main_cmd;
  reg main_want;
  wire [LAYER_IDX_W-1:0] place_layer =
      pi_vec[place_issue_reg[LAYER_IDX_W-1:0]*LAYER_IDX_W+:LAYER_IDX_W];

  always @* begin
    main_cmd  = {ENG_CMD_W{1'b0}};
    main_want = 1'b0;
    case (phase_reg)
      PH_ACQ: begin
        main_want = 1'b1;
        main_cmd[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_ACQUIRE;
      end
      PH_PLACE: begin
        main_want = (place_issue_reg != layers_reg);
        main_cmd[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
        main_cmd[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = place_layer;
        main_cmd[ENG_YSEL_LSB+:2] = ENG_Y_MEM;
        main_cmd[ENG_XSEL_LSB+:2] = ENG_X_IMM;
        main_cmd[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, {(COEF_W - 1) {1'b0}}, 1'b1};
        main_cmd[ENG_RSP_LSB+:2] = ENG_RSP_ROW;
      end
      PH_RELEASE: begin
        main_want = (place_written_reg == layers_reg) && wt_done;
        main_cmd[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_RELEASE;
      end
      default: begin
        main_want = 1'b0;
      end
    endcase
  end

  // Command arbiter. The choice is held while a command waits, so that the
  // port sees a stable command until it is accepted.
  localparam [2:0] SRC_MAIN = 3'd0;
  localparam [2:0] SRC_CHAIN = 3'd1;
  localparam [2:0] SRC_FILTER = 3'd2;
  localparam [2:0] SRC_GRAM = 3'd3;
  localparam [2:0] SRC_WEIGHT = 3'd4;
  reg [          2:0] source;
  reg [          2:0] held_source_reg;
  reg                 held_reg;
  reg [ENG_CMD_W-1:0] out_cmd;
  reg                 out_want;
  reg                 out_tagged;
  reg [RSP_TAG_W-1:0] out_tag;

  always @* begin
    if (held_reg) begin
      source = held_source_reg;
    end else if (main_want) begin
      source = SRC_MAIN;
    end else if (ch_want && ch_critical) begin
      source = SRC_CHAIN;
    end else if (fi_want) begin
      source = SRC_FILTER;
    end else if (wt_want) begin
      source = SRC_WEIGHT;
    end else if (ch_want) begin
      source = SRC_CHAIN;
    end else begin
      source = SRC_GRAM;
    end
    out_tagged = 1'b0;
    out_tag    = {TAG_ACQ, {LAYER_IDX_W{1'b0}}};
    case (source)
      SRC_MAIN: begin
        out_cmd = main_cmd;
        out_want = main_want;
        out_tagged = (phase_reg != PH_RELEASE);
        out_tag    = (phase_reg == PH_PLACE) ? {TAG_ROW, place_issue_reg[LAYER_IDX_W-1:0]} :
                                               {TAG_ACQ, {LAYER_IDX_W{1'b0}}};
      end
      SRC_FILTER: begin
        out_cmd = fi_cmd;
        out_want = fi_want;
        out_tagged = (fi_tag != 2'd0);
        out_tag = {
          (fi_tag == 2'd2) ? TAG_PROBE : (fi_tag == 2'd3) ? TAG_ES : TAG_E, {LAYER_IDX_W{1'b0}}
        };
      end
      SRC_WEIGHT: begin
        out_cmd    = wt_cmd;
        out_want   = wt_want;
        out_tagged = 1'b1;
        out_tag    = {TAG_WEIGHT, {LAYER_IDX_W{1'b0}}};
      end
      SRC_GRAM: begin
        out_cmd    = gram_cmd;
        out_want   = gram_want;
        out_tagged = 1'b1;
        out_tag    = {TAG_GRAM, gram_target};
      end
      default: begin
        out_cmd    = ch_cmd;
        out_want   = ch_want;
        out_tagged = ch_diag;
        out_tag    = {TAG_DIAG, ch_layer};
      end
    endcase
  end

  assign cmd_valid     = out_want && (!out_tagged || tag_in_ready) && !flush && rst_n;
  assign cmd           = out_cmd;
  assign tag_push      = cmd_valid && cmd_ready && out_tagged;
  assign tag_push_data = out_tag;

  wire accept = cmd_valid && cmd_ready;
  wire main_go = accept && (source == SRC_MAIN);
  assign ch_go   = accept && (source == SRC_CHAIN);
  assign gram_go = accept && (source == SRC_GRAM);

  assign fi_go   = accept && (source == SRC_FILTER);
  assign wt_go   = accept && (source == SRC_WEIGHT);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= 1'b0;
    end else begin
      held_reg        <= cmd_valid && !cmd_ready;
      held_source_reg <= source;
    end
  end

  // Reciprocal requests: the chain's pivot first, held once presented
  reg  rq_held_reg;
  reg  rq_held_chain_reg;
  wire rq_chain = rq_held_reg ? rq_held_chain_reg : qc_pending;

  assign recip_req_valid = (qc_pending || fr_want) && rtag_in_ready && !flush && rst_n;
  assign recip_req_data  = rq_chain ? {{(RECIP_IN_W - COEF_W) {1'b0}}, qc_data} : fr_data;
  assign rtag_push       = recip_req_valid && recip_req_ready;
  assign rtag_push_data  = rq_chain ? RTAG_Q : (fr_mu ? RTAG_M : RTAG_E);
  assign fr_go           = rtag_push && !rq_chain;
  assign qc_go           = rtag_push && rq_chain;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rq_held_reg <= 1'b0;
    end else begin
      rq_held_reg       <= recip_req_valid && !recip_req_ready;
      rq_held_chain_reg <= rq_chain;
    end
  end

  // ---------------------------------------------------------------------
  // Placement of row pi(t), permuted by pi, into row t
  reg     [      VEC_W-1:0] place_row_reg;
  reg     [LAYER_IDX_W-1:0] place_row_stage_reg;
  reg                       place_row_valid_reg;
  reg     [      VEC_W-1:0] place_out_reg;
  reg     [LAYER_IDX_W-1:0] place_out_stage_reg;
  reg                       place_out_valid_reg;
  reg     [      VEC_W-1:0] placed;
  integer                   position;

  always @* begin
    for (position = 0; position < LANES; position = position + 1) begin
      if (position < layers_reg) begin
        placed[position*WORD_W+:WORD_W] =
            place_row_reg[pi_vec[position*LAYER_IDX_W+:LAYER_IDX_W]*WORD_W+:WORD_W];
      end else begin
        placed[position*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      place_row_valid_reg <= 1'b0;
      place_out_valid_reg <= 1'b0;
    end else begin
      place_row_valid_reg <= row_rsp;
      place_out_valid_reg <= place_row_valid_reg;
    end
  end

  always @(posedge clk) begin
    place_row_reg       <= rsp_row;
    place_row_stage_reg <= rsp_aux;
    place_out_reg       <= placed;
    place_out_stage_reg <= place_row_stage_reg;
  end

  // Rows and stages at or above L are written as zero while the chain runs
  reg [LAYER_W-1:0] zero_row_reg;
  wire zero_write = (phase_reg == PH_RUN) && (zero_row_reg < LANES[LAYER_W-1:0]) && !fi_stage_en && !flush && rst_n;

  assign coef_wr_en     = (place_out_valid_reg || zero_write) && !flush && rst_n;
  assign coef_wr_set    = inv_set;
  assign coef_wr_row    = place_out_valid_reg ? place_out_stage_reg : zero_row_reg[LAYER_IDX_W-1:0];
  assign coef_wr_data   = place_out_valid_reg ? place_out_reg : {VEC_W{1'b0}};

  assign stage_wr_en    = fi_stage_en || zero_write;
  assign stage_wr_set   = inv_set;
  assign stage_wr_stage = fi_stage_en ? fi_stage : zero_row_reg[LAYER_IDX_W-1:0];
  assign stage_wr_layer = fi_stage_en ? fi_layer : {LAYER_IDX_W{1'b0}};
  assign stage_wr_qam   = fi_stage_en ? fi_qam : {QAM_W{1'b0}};
  assign stage_wr_sinr  = fi_stage_en ? fi_sinr : {SINR_W{1'b0}};
  assign stage_wr_shift = fi_stage_en ? fi_shift : {EST_SHIFT_W{1'b0}};
  assign stage_wr_zero  = fi_stage_en && fi_zero;
  assign stage_wr_isnr  = fi_stage_en ? fi_isnr : {ISNR_W{1'b0}};

  reg inv_done_reg;
  assign inv_done  = inv_done_reg && rst_n;
  assign ib_rd_set = inv_set;

  // ---------------------------------------------------------------------
  // Main phase
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_reg    <= PH_IDLE;
      inv_done_reg <= 1'b0;
    end else begin
      inv_done_reg <= 1'b0;
      case (phase_reg)
        PH_IDLE: phase_reg <= PH_ACQ;
        PH_ACQ: begin
          if (main_go) begin
            phase_reg <= PH_ACQ_WAIT;
          end
        end
        PH_ACQ_WAIT: begin
          if (acq_rsp) begin
            phase_reg <= PH_RUN;
          end
        end
        PH_RUN: begin
          if (chain_done && fi_done) begin
            phase_reg <= PH_PLACE;
          end
        end
        PH_PLACE: begin
          if (place_issue_reg == layers_reg) begin
            phase_reg <= PH_RELEASE;
          end
        end
        PH_RELEASE: begin
          if (main_go) begin
            phase_reg    <= PH_IDLE;
            inv_done_reg <= 1'b1;
          end
        end
        default: phase_reg <= PH_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      zero_row_reg <= LANES[LAYER_W-1:0];
    end else if (acq_rsp) begin
      zero_row_reg <= cfg_layers;
    end else if (zero_write) begin
      zero_row_reg <= zero_row_reg + 1'b1;
    end
    if (acq_rsp) begin
      layers_reg <= cfg_layers;
      sic_reg    <= (cfg_op == OP_SIC);
      soft_reg   <= (cfg_op == OP_SOFT);
      qam_reg    <= cfg_qam;
      sigma2_reg <= gram_sigma2;
      pexp_reg   <= rsp[ENG_RSP_S_LSB+:LANES*ENG_PEXP_W];
    end
  end

  // Placement counters
  always @(posedge clk) begin
    if (!rst_n || flush || (phase_reg == PH_IDLE)) begin
      place_issue_reg   <= {LAYER_W{1'b0}};
      place_written_reg <= {LAYER_W{1'b0}};
    end else begin
      if (main_go && (phase_reg == PH_PLACE)) begin
        place_issue_reg <= place_issue_reg + 1'b1;
      end
      if (place_out_valid_reg) begin
        place_written_reg <= place_written_reg + 1'b1;
      end
    end
  end

  // The reciprocals' saturation flag is not needed here. A saturated 1/E or
  // 1/p_kk keeps the largest code, and mu = 0 is tested directly.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_recip_sat = recip_rsp_sat;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
