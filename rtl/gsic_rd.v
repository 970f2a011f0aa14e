// AXI4 read master for descriptors, H matrices, y samples and, in op SOFT,
// the prior stream and the per-PRB estimate read. gsic_rd_issue walks the
// job's chunks, the prior stream and the estimate runs of gsic_rd_est and
// issues bursts in order with one ARID, and pushes a tag per burst into an
// in-order FIFO. gsic_rd_land sets RREADY by the tag of the beat on R, pops
// the tags as the bursts return and routes every R beat to gsic_regs, the H
// bank, the y landing FIFO, the prior buffer or the estimate buffer, and
// keeps the error cut.
module gsic_rd #(
    parameter NUM_ANT = 64,
    // Column indices are LAYER_IDX_W wide, so the layer limit needs no logic
    /* verilator lint_off UNUSEDPARAM */
    parameter MAX_LAYERS = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter AXI_ADDR_W = 40
) (
    clk,
    rst_n,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    flush,
    rd_idle,
    desc_req_valid,
    desc_req_ready,
    desc_req_addr,
    desc_rsp_valid,
    desc_rsp_err,
    desc_rsp_data,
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
    h_wr_valid,
    h_wr_bank,
    h_wr_col,
    h_wr_seg,
    h_wr_data,
    h_land_valid,
    h_land_bank,
    h_land_err,
    y_valid,
    y_cut,
    y_ready,
    y_data,
    pb_valid,
    pb_ready,
    pb_data,
    est_valid,
    est_ready,
    est_data,
    est_first,
    est_offset,
    vbar_free,
    est_fill_start,
    est_fill_set,
    rd_cut_valid,
    rd_cut_re,
    rd_cut_prb,
    rd_done
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam LEAD_W = 16;
  localparam LEN_W = 2;
  localparam POS_W = 17;
  localparam BURST_W = 3;
  localparam SLOT_COUNT_W = 4;
  localparam BYTE_W = 8;
  localparam QUOT_W = 7;
  localparam QP_W = 3;
  localparam RE_PRB_W = 8;
  localparam TAG_FIFO_W = 4 + 1 + PRB_W + RE_W + POS_W + LEN_W;
  localparam TAG_COUNT_W = 5;

  input wire clk;
  input wire rst_n;

  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  // ARID is always 0 and burst lengths come from the tag FIFO, so RID and
  // RLAST are left to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;

  input wire flush;
  output wire rd_idle;

  input wire desc_req_valid;
  output wire desc_req_ready;
  input wire [AXI_ADDR_W-1:0] desc_req_addr;
  output wire desc_rsp_valid;
  output wire desc_rsp_err;
  output wire [DESC_W-1:0] desc_rsp_data;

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
  output wire h_wr_valid;
  output wire h_wr_bank;
  output wire [LAYER_IDX_W-1:0] h_wr_col;
  output wire h_wr_seg;
  output wire [AXI_DATA_W-1:0] h_wr_data;
  output wire h_land_valid;
  output wire h_land_bank;
  output wire h_land_err;

  output wire y_valid;
  output wire y_cut;
  input wire y_ready;
  output wire [LANE_DATA_W-1:0] y_data;

  output wire pb_valid;
  input wire pb_ready;
  output wire [AXI_DATA_W-1:0] pb_data;

  output wire est_valid;
  input wire est_ready;
  output wire [AXI_DATA_W-1:0] est_data;
  output wire est_first;
  output wire [EST_OFFSET_W-1:0] est_offset;
  input wire [VBAR_SETS-1:0] vbar_free;
  output wire est_fill_start;
  output wire est_fill_set;

  output wire rd_cut_valid;
  output wire [RE_W-1:0] rd_cut_re;
  output wire [PRB_W-1:0] rd_cut_prb;
  output wire rd_done;


  // Issue side to tag FIFO
  wire tag_push;
  wire tag_push_h;
  wire tag_push_y;
  wire tag_push_p;
  wire tag_push_e;
  wire tag_push_bank;
  wire [PRB_W-1:0] tag_push_prb;
  wire [RE_W-1:0] tag_push_re;
  wire [POS_W-1:0] tag_push_pos;
  wire [LEN_W-1:0] tag_push_len;

  // Tag FIFO to landing side
  wire tag_valid;
  wire tag_pop;
  wire [TAG_FIFO_W-1:0] tag_head;
  // The FIFO cannot fill, because it holds no more tags than bursts are
  // outstanding and issue stops at 16
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_ready;
  wire [TAG_COUNT_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Landing side back to issue
  wire ret_valid;
  wire ret_h;
  wire ret_job;
  wire ret_bank;
  wire ret_err;
  wire y_pop;

  // Prior stream between the two sides
  wire [SLOT_COUNT_W-1:0] pb_free_slots;
  wire pb_reserve;
  wire [BURST_W-1:0] pb_reserve_beats;
  wire [BYTE_W-1:0] stream_bytes;
  wire [QUOT_W-1:0] stream_q0;
  wire [QUOT_W-1:0] stream_r0;
  wire [QP_W-1:0] stream_qp;
  wire [RE_PRB_W-1:0] stream_rp;
  wire [RE_PRB_W-1:0] stream_res;

  // Estimate read between the two sides
  wire setup;
  wire e_ready;
  wire e_issued_all;
  wire [AXI_ADDR_W-1:0] e_addr;
  wire [LEN_W-1:0] e_arlen;
  wire [PRB_W-1:0] e_prb_done;
  wire pick_e;
  wire [PRB_W-1:0] e_prb_abs;
  wire [RE_W-1:0] e_re;
  wire e_run_start;
  wire [EST_OFFSET_W-1:0] e_offset;
  wire [AXI_DATA_W-1:0] land_data;
  wire est_write;
  wire est_drop;
  wire est_wr_first;
  wire [EST_OFFSET_W-1:0] est_wr_offset;
  wire [RE_W-1:0] est_wr_re;

  // An estimate burst carries the PRB and first RE of its PRB, as H does, and
  // in place of a position the run's start flag and byte offset
  wire [PRB_W-1:0] tag_in_prb = tag_push_e ? e_prb_abs : tag_push_prb;
  wire [RE_W-1:0] tag_in_re = tag_push_e ? e_re : tag_push_re;
  wire [POS_W-1:0] tag_in_pos = tag_push_e ?
      {{(POS_W - EST_OFFSET_W - 1) {1'b0}}, e_run_start, e_offset} : tag_push_pos;

  gsic_rd_issue #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (rst_n),
      .flush           (flush),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .desc_req_valid  (desc_req_valid),
      .desc_req_ready  (desc_req_ready),
      .desc_req_addr   (desc_req_addr),
      .job_start       (job_start),
      .cfg_op          (cfg_op),
      .cfg_ant         (cfg_ant),
      .cfg_layers      (cfg_layers),
      .cfg_qam         (cfg_qam),
      .cfg_prb_first   (cfg_prb_first),
      .cfg_prb_count   (cfg_prb_count),
      .cfg_nsym        (cfg_nsym),
      .cfg_y_addr      (cfg_y_addr),
      .cfg_y_stride    (cfg_y_stride),
      .cfg_h_addr      (cfg_h_addr),
      .cfg_h_stride    (cfg_h_stride),
      .cfg_rd_lead     (cfg_rd_lead),
      .cfg_prior_addr  (cfg_prior_addr),
      .h_bank_free     (h_bank_free),
      .h_fill_start    (h_fill_start),
      .h_fill_bank     (h_fill_bank),
      .h_land_valid    (h_land_valid),
      .h_land_bank     (h_land_bank),
      .h_land_err      (h_land_err),
      .tag_push        (tag_push),
      .tag_h           (tag_push_h),
      .tag_y           (tag_push_y),
      .tag_p           (tag_push_p),
      .tag_e           (tag_push_e),
      .tag_bank        (tag_push_bank),
      .tag_prb         (tag_push_prb),
      .tag_re          (tag_push_re),
      .tag_pos         (tag_push_pos),
      .tag_len         (tag_push_len),
      .ret_valid       (ret_valid),
      .ret_h           (ret_h),
      .ret_job         (ret_job),
      .ret_bank        (ret_bank),
      .ret_err         (ret_err),
      .y_pop           (y_pop),
      .e_ready         (e_ready),
      .e_issued_all    (e_issued_all),
      .e_addr          (e_addr),
      .e_arlen         (e_arlen),
      .e_prb_done      (e_prb_done),
      .pick_e          (pick_e),
      .setup           (setup),
      .pb_free_slots   (pb_free_slots),
      .pb_reserve      (pb_reserve),
      .pb_reserve_beats(pb_reserve_beats),
      .stream_bytes    (stream_bytes),
      .stream_q0       (stream_q0),
      .stream_r0       (stream_r0),
      .stream_qp       (stream_qp),
      .stream_rp       (stream_rp),
      .stream_res      (stream_res),
      .cut_valid       (rd_cut_valid),
      .cut_re          (rd_cut_re),
      .rd_done         (rd_done),
      .rd_idle         (rd_idle)
  );

  gsic_fifo #(
      .WIDTH  (TAG_FIFO_W),
      .DEPTH  (RD_MAX_OUTSTANDING),
      .COUNT_W(TAG_COUNT_W)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(tag_push),
      .in_ready(tag_ready),
      .in_data({
        tag_push_h,
        tag_push_y,
        tag_push_p,
        tag_push_e,
        tag_push_bank,
        tag_in_prb,
        tag_in_re,
        tag_in_pos,
        tag_push_len
      }),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag_head),
      .count(tag_count)
  );

  gsic_rd_land #(
      .NUM_ANT(NUM_ANT)
  ) u_land (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (rst_n),
      .flush           (flush),
      .job_start       (job_start),
      .cfg_ant         (cfg_ant),
      .cfg_layers      (cfg_layers),
      .cfg_prb_first   (cfg_prb_first),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .tag_valid       (tag_valid),
      .tag_pop         (tag_pop),
      .tag_h           (tag_head[TAG_FIFO_W-1]),
      .tag_y           (tag_head[TAG_FIFO_W-2]),
      .tag_p           (tag_head[TAG_FIFO_W-3]),
      .tag_e           (tag_head[TAG_FIFO_W-4]),
      .tag_bank        (tag_head[TAG_FIFO_W-5]),
      .tag_prb         (tag_head[RE_W+POS_W+LEN_W+:PRB_W]),
      .tag_re          (tag_head[POS_W+LEN_W+:RE_W]),
      .tag_pos         (tag_head[LEN_W+:POS_W]),
      .tag_len         (tag_head[LEN_W-1:0]),
      .desc_rsp_valid  (desc_rsp_valid),
      .desc_rsp_err    (desc_rsp_err),
      .desc_rsp_data   (desc_rsp_data),
      .h_wr_valid      (h_wr_valid),
      .h_wr_bank       (h_wr_bank),
      .h_wr_col        (h_wr_col),
      .h_wr_seg        (h_wr_seg),
      .h_wr_data       (h_wr_data),
      .y_valid         (y_valid),
      .y_cut           (y_cut),
      .y_ready         (y_ready),
      .y_data          (y_data),
      .y_pop           (y_pop),
      .stream_bytes    (stream_bytes),
      .stream_q0       (stream_q0),
      .stream_r0       (stream_r0),
      .stream_qp       (stream_qp),
      .stream_rp       (stream_rp),
      .stream_res      (stream_res),
      .pb_reserve      (pb_reserve),
      .pb_reserve_beats(pb_reserve_beats),
      .pb_free_slots   (pb_free_slots),
      .pb_valid        (pb_valid),
      .pb_ready        (pb_ready),
      .pb_data         (pb_data),
      .land_data       (land_data),
      .est_write       (est_write),
      .est_drop        (est_drop),
      .est_first       (est_wr_first),
      .est_offset      (est_wr_offset),
      .est_re          (est_wr_re),
      .ret_valid       (ret_valid),
      .ret_h           (ret_h),
      .ret_job         (ret_job),
      .ret_bank        (ret_bank),
      .ret_err         (ret_err),
      .cut_valid       (rd_cut_valid),
      .cut_re          (rd_cut_re),
      .cut_prb         (rd_cut_prb)
  );

  gsic_rd_est #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (rst_n),
      .flush         (flush),
      .job_start     (job_start),
      .setup         (setup),
      .cfg_op        (cfg_op),
      .cfg_nsym      (cfg_nsym),
      .cfg_prb_first (cfg_prb_first),
      .cfg_prb_count (cfg_prb_count),
      .cfg_prior_addr(cfg_prior_addr),
      .stream_bytes  (stream_bytes),
      .cut_valid     (rd_cut_valid),
      .cut_re        (rd_cut_re),
      .vbar_free     (vbar_free),
      .est_fill_start(est_fill_start),
      .est_fill_set  (est_fill_set),
      .pick          (pick_e),
      .e_ready       (e_ready),
      .e_issued_all  (e_issued_all),
      .e_addr        (e_addr),
      .e_arlen       (e_arlen),
      .e_prb_done    (e_prb_done),
      .e_prb_abs     (e_prb_abs),
      .e_re          (e_re),
      .e_run_start   (e_run_start),
      .e_offset      (e_offset),
      .wr_en         (est_write),
      .wr_data       (land_data),
      .wr_first      (est_wr_first),
      .wr_offset     (est_wr_offset),
      .wr_re         (est_wr_re),
      .drop          (est_drop),
      .est_valid     (est_valid),
      .est_ready     (est_ready),
      .est_data      (est_data),
      .est_first     (est_first),
      .est_offset    (est_offset)
  );

  assign m_axi_arid    = {AXI_ID_W{1'b0}};
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_DEFAULT;
  assign m_axi_arprot  = AXI_PROT_DEFAULT;

endmodule
