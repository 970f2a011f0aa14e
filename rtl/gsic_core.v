// Compute datapath of the block: the H, Gram and coefficient stores, the MAC
// array, the inverse engine with its reciprocal, the ordering and the SIC stage
// loop, and gsic_soft, which turns the priors of op SOFT into soft symbols,
// per-layer loads and group scales. gsic_sched drives every unit here through
// the op, inverse, vbar set and group ports, and the estimates leave for
// gsic_llr.
module gsic_core #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_op,
    cfg_ant,
    cfg_layers,
    cfg_qam,
    cfg_sigma2,
    cfg_nsym,
    cfg_prb_count,
    cfg_prior_exp,
    h_wr_valid,
    h_wr_bank,
    h_wr_col,
    h_wr_seg,
    h_wr_data,
    y_valid,
    y_cut,
    y_ready,
    y_data,
    pb_valid,
    pb_ready,
    pb_data,
    est_beat_valid,
    est_beat_ready,
    est_beat_data,
    est_beat_first,
    est_beat_offset,
    rd_cut_valid,
    rd_cut_re,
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
    zf_take_valid,
    zf_take_slot,
    perm_rd_set,
    perm_rd_layer,
    inv_start,
    inv_set,
    inv_done,
    grp_valid,
    grp_ready,
    grp_count,
    grp_set,
    grp_prb_last,
    set_release,
    set_release_set,
    soft_set_release,
    soft_idle,
    vbar_full,
    vbar_full_set,
    vbar_release,
    vbar_release_set,
    est_valid,
    est_ready,
    est_re,
    est_im,
    est_qam,
    est_sinr,
    est_zero,
    est_last
);

  `include "gsic_defs.vh"

  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam H_SEG_W = AXI_DATA_W;
  localparam COEF_ROW_W = MAX_LAYERS * 2 * COEF_W;
  localparam ZF_VEC_W = MAX_LAYERS * ZF_W;
  localparam W_ROW_W = (MAX_LAYERS - 1) * WGT_ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;

  // Job configuration
  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [DESC_QAM_W-1:0] cfg_qam;
  input wire [SIGMA2_W-1:0] cfg_sigma2;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire [PRIOR_EXP_W-1:0] cfg_prior_exp;

  // H fetch into the banks
  input wire h_wr_valid;
  input wire h_wr_bank;
  input wire [LAYER_IDX_W-1:0] h_wr_col;
  input wire h_wr_seg;
  input wire [H_SEG_W-1:0] h_wr_data;

  // y stream
  input wire y_valid;
  input wire y_cut;
  output wire y_ready;
  input wire [LANE_DATA_W-1:0] y_data;

  // Prior beats and the read cut
  input wire pb_valid;
  output wire pb_ready;
  input wire [AXI_DATA_W-1:0] pb_data;

  // Estimate beats of op SOFT, one PRB's sample runs at a time
  input wire est_beat_valid;
  output wire est_beat_ready;
  input wire [AXI_DATA_W-1:0] est_beat_data;
  input wire est_beat_first;
  input wire [EST_OFFSET_W-1:0] est_beat_offset;

  input wire rd_cut_valid;
  input wire [RE_W-1:0] rd_cut_re;

  // Array operations
  input wire arr_op_valid;
  output wire arr_op_ready;
  input wire [1:0] arr_op_kind;
  input wire arr_op_bank;
  input wire [LAYER_IDX_W-1:0] arr_op_col;
  input wire [LAYER_IDX_W-1:0] arr_op_i;
  input wire [LAYER_IDX_W-1:0] arr_op_j;
  input wire arr_op_pop;
  input wire arr_op_par;
  input wire arr_op_last;
  output wire arr_gram_done;
  output wire arr_z_re_done;
  output wire [SLOT_W-1:0] arr_z_re_slot;

  // z slot taken by the stage loop
  output wire zf_take_valid;
  output wire [SLOT_W-1:0] zf_take_slot;

  // Permutation read-back
  input wire perm_rd_set;
  output wire [MAX_LAYERS*LAYER_IDX_W-1:0] perm_rd_layer;

  // Inverse engine
  input wire inv_start;
  input wire inv_set;
  output wire inv_done;

  // Detection groups
  input wire grp_valid;
  output wire grp_ready;
  input wire [SLOT_W:0] grp_count;
  input wire grp_set;
  input wire grp_prb_last;
  output wire set_release;
  output wire set_release_set;
  output wire soft_set_release;
  output wire soft_idle;

  // vbar sets
  output wire vbar_full;
  output wire vbar_full_set;
  input wire vbar_release;
  input wire vbar_release_set;

  // Estimates to the demapper
  output wire est_valid;
  input wire est_ready;
  output wire [EST_W-1:0] est_re;
  output wire [EST_W-1:0] est_im;
  output wire [QAM_W-1:0] est_qam;
  output wire [SINR_W-1:0] est_sinr;
  output wire est_zero;
  output wire est_last;

  // H bank reads by the array
  wire                              hb_rd_en;
  wire                              hb_rd_bank;
  wire [           LAYER_IDX_W-1:0] hb_rd_col;
  wire [           LANE_DATA_W-1:0] hb_rd_data;

  // Gram store
  wire                              gram_wr_en;
  wire [           LAYER_IDX_W-1:0] gram_wr_row;
  wire [           LAYER_IDX_W-1:0] gram_wr_col;
  wire [              2*GRAM_W-1:0] gram_wr_data;
  wire                              gram_rd_en;
  wire [           LAYER_IDX_W-1:0] gram_rd_row;
  wire [           LAYER_IDX_W-1:0] gram_rd_col;
  wire [              2*GRAM_W-1:0] gram_rd_data;
  wire [                GRAM_W-1:0] gram_sigma2;
  wire [     MAX_LAYERS*GRAM_W-1:0] gram_load;
  wire [MAX_LAYERS*LAYER_IDX_W-1:0] gram_rank;
  wire [MAX_LAYERS*LAYER_IDX_W-1:0] gram_order;

  // z fill group
  wire                              zf_wr_en;
  wire [                SLOT_W-1:0] zf_wr_slot;
  wire [           LAYER_IDX_W-1:0] zf_wr_pos;
  wire [                  ZF_W-1:0] zf_wr_data;
  wire                              zf_rd_en;
  wire [                SLOT_W-1:0] zf_rd_slot;
  wire [              ZF_VEC_W-1:0] zf_rd_data;

  // Coefficient sets and stage scalars
  wire                              coef_wr_en;
  wire                              coef_wr_set;
  wire [           LAYER_IDX_W-1:0] coef_wr_row;
  wire [            COEF_ROW_W-1:0] coef_wr_data;
  wire                              stage_wr_en;
  wire                              stage_wr_set;
  wire [           LAYER_IDX_W-1:0] stage_wr_stage;
  wire [           LAYER_IDX_W-1:0] stage_wr_layer;
  wire [                 QAM_W-1:0] stage_wr_qam;
  wire [                SINR_W-1:0] stage_wr_sinr;
  wire [           EST_SHIFT_W-1:0] stage_wr_shift;
  wire                              stage_wr_zero;
  wire [                ISNR_W-1:0] stage_wr_isnr;
  wire                              coef_rd_en;
  wire                              coef_rd_set;
  wire [           LAYER_IDX_W-1:0] coef_rd_row;
  wire [            COEF_ROW_W-1:0] coef_rd_data;
  wire                              stage_rd_set;
  wire [MAX_LAYERS*LAYER_IDX_W-1:0] stage_rd_layer;
  wire [      MAX_LAYERS*QAM_W-1:0] stage_rd_qam;
  wire [     MAX_LAYERS*SINR_W-1:0] stage_rd_sinr;
  wire [MAX_LAYERS*EST_SHIFT_W-1:0] stage_rd_shift;
  wire [            MAX_LAYERS-1:0] stage_rd_zero;
  wire [     MAX_LAYERS*ISNR_W-1:0] stage_rd_isnr;

  // Soft symbols, weights and group scales
  wire                              xb_valid;
  wire                              xb_ready;
  wire [            CPX_XBAR_W-1:0] xb_data;
  wire                              w_rd_set;
  wire [           LAYER_IDX_W-1:0] w_rd_row;
  wire [               W_ROW_W-1:0] w_rd_data;
  wire                              soft_rd_set;
  wire [     MAX_LAYERS*SINR_W-1:0] soft_rd_sinr;
  wire                              sc_valid;
  wire                              sc_ready;
  wire [           LAYER_IDX_W-1:0] sc_layer;
  wire [                SINR_W-1:0] sc_sinr;

  // Loads and 1/vbar of a vbar set
  wire                              lam_rd_set;
  wire [      MAX_LAYERS*LAM_W-1:0] lam_rd_data;
  wire [       MAX_LAYERS*IB_W-1:0] lam_rd_ib;
  wire                              ib_rd_set;
  wire [       MAX_LAYERS*IB_W-1:0] ib_rd_data;

  // Inverse engine internals
  wire                              eng_cmd_valid;
  wire                              eng_cmd_ready;
  wire [             ENG_CMD_W-1:0] eng_cmd;
  wire                              eng_rsp_valid;
  wire [             ENG_RSP_W-1:0] eng_rsp;
  wire [           RECIP_USERS-1:0] recip_req_valid;
  wire [           RECIP_USERS-1:0] recip_req_ready;
  wire [RECIP_USERS*RECIP_IN_W-1:0] recip_req_data;
  wire [           RECIP_USERS-1:0] recip_rsp_valid;
  wire [           RECIP_OUT_W-1:0] recip_rsp_data;
  wire [           RECIP_EXP_W-1:0] recip_rsp_exp;
  wire                              recip_rsp_sat;

  gsic_buf #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .h_wr_valid    (h_wr_valid),
      .h_wr_bank     (h_wr_bank),
      .h_wr_col      (h_wr_col),
      .h_wr_seg      (h_wr_seg),
      .h_wr_data     (h_wr_data),
      .hb_rd_en      (hb_rd_en),
      .hb_rd_bank    (hb_rd_bank),
      .hb_rd_col     (hb_rd_col),
      .hb_rd_data    (hb_rd_data),
      .gram_wr_en    (gram_wr_en),
      .gram_wr_row   (gram_wr_row),
      .gram_wr_col   (gram_wr_col),
      .gram_wr_data  (gram_wr_data),
      .gram_rd_en    (gram_rd_en),
      .gram_rd_row   (gram_rd_row),
      .gram_rd_col   (gram_rd_col),
      .gram_rd_data  (gram_rd_data),
      .zf_wr_en      (zf_wr_en),
      .zf_wr_slot    (zf_wr_slot),
      .zf_wr_pos     (zf_wr_pos),
      .zf_wr_data    (zf_wr_data),
      .zf_rd_en      (zf_rd_en),
      .zf_rd_slot    (zf_rd_slot),
      .zf_rd_data    (zf_rd_data),
      .coef_wr_en    (coef_wr_en),
      .coef_wr_set   (coef_wr_set),
      .coef_wr_row   (coef_wr_row),
      .coef_wr_data  (coef_wr_data),
      .stage_wr_en   (stage_wr_en),
      .stage_wr_set  (stage_wr_set),
      .stage_wr_stage(stage_wr_stage),
      .stage_wr_layer(stage_wr_layer),
      .stage_wr_qam  (stage_wr_qam),
      .stage_wr_sinr (stage_wr_sinr),
      .stage_wr_shift(stage_wr_shift),
      .stage_wr_zero (stage_wr_zero),
      .stage_wr_isnr (stage_wr_isnr),
      .coef_rd_en    (coef_rd_en),
      .coef_rd_set   (coef_rd_set),
      .coef_rd_row   (coef_rd_row),
      .coef_rd_data  (coef_rd_data),
      .stage_rd_set  (stage_rd_set),
      .stage_rd_layer(stage_rd_layer),
      .stage_rd_qam  (stage_rd_qam),
      .stage_rd_sinr (stage_rd_sinr),
      .stage_rd_shift(stage_rd_shift),
      .stage_rd_zero (stage_rd_zero),
      .stage_rd_isnr (stage_rd_isnr),
      .soft_rd_set   (soft_rd_set),
      .soft_rd_sinr  (soft_rd_sinr),
      .perm_rd_set   (perm_rd_set),
      .perm_rd_layer (perm_rd_layer)
  );

  gsic_array #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS)
  ) u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_op       (cfg_op),
      .cfg_ant      (cfg_ant),
      .cfg_layers   (cfg_layers),
      .cfg_qam      (cfg_qam),
      .cfg_sigma2   (cfg_sigma2),
      .op_valid     (arr_op_valid),
      .op_ready     (arr_op_ready),
      .op_kind      (arr_op_kind),
      .op_bank      (arr_op_bank),
      .op_col       (arr_op_col),
      .op_i         (arr_op_i),
      .op_j         (arr_op_j),
      .op_pop       (arr_op_pop),
      .op_par       (arr_op_par),
      .op_last      (arr_op_last),
      .y_valid      (y_valid),
      .y_cut        (y_cut),
      .y_ready      (y_ready),
      .y_data       (y_data),
      .xb_valid     (xb_valid),
      .xb_ready     (xb_ready),
      .xb_data      (xb_data),
      .lam_rd_set   (lam_rd_set),
      .lam_rd_data  (lam_rd_data),
      .lam_rd_ib    (lam_rd_ib),
      .hb_rd_en     (hb_rd_en),
      .hb_rd_bank   (hb_rd_bank),
      .hb_rd_col    (hb_rd_col),
      .hb_rd_data   (hb_rd_data),
      .gram_wr_en   (gram_wr_en),
      .gram_wr_row  (gram_wr_row),
      .gram_wr_col  (gram_wr_col),
      .gram_wr_data (gram_wr_data),
      .gram_sigma2  (gram_sigma2),
      .gram_load    (gram_load),
      .gram_rank    (gram_rank),
      .gram_order   (gram_order),
      .gram_done    (arr_gram_done),
      .zf_wr_en     (zf_wr_en),
      .zf_wr_slot   (zf_wr_slot),
      .zf_wr_pos    (zf_wr_pos),
      .zf_wr_data   (zf_wr_data),
      .z_re_done    (arr_z_re_done),
      .z_re_slot    (arr_z_re_slot),
      .zf_take_valid(zf_take_valid),
      .zf_take_slot (zf_take_slot)
  );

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
      .cmd_ready      (eng_cmd_ready),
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
      .USERS(RECIP_USERS)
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
      .cmd_valid      (eng_cmd_valid),
      .cmd_ready      (eng_cmd_ready),
      .cmd            (eng_cmd),
      .rsp_valid      (eng_rsp_valid),
      .rsp            (eng_rsp),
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

  gsic_sic #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_sic (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_op         (cfg_op),
      .cfg_layers     (cfg_layers),
      .grp_valid      (grp_valid),
      .grp_ready      (grp_ready),
      .grp_count      (grp_count),
      .grp_set        (grp_set),
      .grp_prb_last   (grp_prb_last),
      .zf_rd_en       (zf_rd_en),
      .zf_rd_slot     (zf_rd_slot),
      .zf_rd_data     (zf_rd_data),
      .zf_take_valid  (zf_take_valid),
      .zf_take_slot   (zf_take_slot),
      .coef_rd_en     (coef_rd_en),
      .coef_rd_set    (coef_rd_set),
      .coef_rd_row    (coef_rd_row),
      .coef_rd_data   (coef_rd_data),
      .stage_rd_set   (stage_rd_set),
      .stage_rd_layer (stage_rd_layer),
      .stage_rd_qam   (stage_rd_qam),
      .stage_rd_sinr  (stage_rd_sinr),
      .stage_rd_shift (stage_rd_shift),
      .stage_rd_zero  (stage_rd_zero),
      .stage_rd_isnr  (stage_rd_isnr),
      .sc_valid       (sc_valid),
      .sc_ready       (sc_ready),
      .sc_layer       (sc_layer),
      .sc_sinr        (sc_sinr),
      .set_release    (set_release),
      .set_release_set(set_release_set),
      .est_valid      (est_valid),
      .est_ready      (est_ready),
      .est_re         (est_re),
      .est_im         (est_im),
      .est_qam        (est_qam),
      .est_sinr       (est_sinr),
      .est_zero       (est_zero),
      .est_last       (est_last)
  );

  gsic_soft #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_soft (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .job_start       (job_start),
      .cfg_op          (cfg_op),
      .cfg_layers      (cfg_layers),
      .cfg_qam         (cfg_qam),
      .cfg_nsym        (cfg_nsym),
      .cfg_prb_count   (cfg_prb_count),
      .cfg_prior_exp   (cfg_prior_exp),
      .cfg_sigma2      (cfg_sigma2),
      .pb_valid        (pb_valid),
      .pb_ready        (pb_ready),
      .pb_data         (pb_data),
      .est_valid       (est_beat_valid),
      .est_ready       (est_beat_ready),
      .est_data        (est_beat_data),
      .est_first       (est_beat_first),
      .est_offset      (est_beat_offset),
      .rd_cut_valid    (rd_cut_valid),
      .rd_cut_re       (rd_cut_re),
      .xb_valid        (xb_valid),
      .xb_ready        (xb_ready),
      .xb_data         (xb_data),
      .grp_valid       (grp_valid),
      .grp_ready       (grp_ready),
      .grp_count       (grp_count),
      .grp_set         (grp_set),
      .grp_prb_last    (grp_prb_last),
      .w_rd_set        (w_rd_set),
      .w_rd_row        (w_rd_row),
      .w_rd_data       (w_rd_data),
      .soft_rd_set     (soft_rd_set),
      .soft_rd_sinr    (soft_rd_sinr),
      .recip_req_valid (recip_req_valid[2]),
      .recip_req_ready (recip_req_ready[2]),
      .recip_req_data  (recip_req_data[2*RECIP_IN_W+:RECIP_IN_W]),
      .recip_rsp_valid (recip_rsp_valid[2]),
      .recip_rsp_data  (recip_rsp_data),
      .recip_rsp_exp   (recip_rsp_exp),
      .recip_rsp_sat   (recip_rsp_sat),
      .sc_valid        (sc_valid),
      .sc_ready        (sc_ready),
      .sc_layer        (sc_layer),
      .sc_sinr         (sc_sinr),
      .soft_set_release(soft_set_release),
      .soft_idle       (soft_idle),
      .vbar_full       (vbar_full),
      .vbar_full_set   (vbar_full_set),
      .vbar_release    (vbar_release),
      .vbar_release_set(vbar_release_set),
      .lam_rd_set      (lam_rd_set),
      .lam_rd_data     (lam_rd_data),
      .lam_rd_ib       (lam_rd_ib),
      .ib_rd_set       (ib_rd_set),
      .ib_rd_data      (ib_rd_data)
  );

endmodule
