// Test-plan cover points on gsic_top, counted in the coverage build
// Ports take whole buses as gsic_top names them, and a cover reads only some bits
/* verilator lint_off UNUSEDSIGNAL */
module gsic_cover #(
    parameter AXI_ADDR_W = 40,
    parameter MAX_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire irq,

    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [           7:0] m_axi_awlen,

    input wire                  job_start,
    input wire                  flush,
    input wire [           3:0] cfg_op,
    input wire [           1:0] cfg_ant,
    input wire [           4:0] cfg_layers,
    input wire [           8:0] cfg_prb_count,
    input wire [           3:0] cfg_nsym,
    input wire [          31:0] cfg_qam,
    input wire [AXI_ADDR_W-1:0] cfg_y_addr,
    input wire                  job_done,
    input wire [           3:0] job_status,
    input wire                  desc_rsp_valid,
    input wire                  desc_rsp_err,
    input wire                  cpl_req_valid,
    input wire                  cpl_req_ready,
    input wire [         127:0] cpl_req_data,
    input wire                  cpl_rsp_valid,
    input wire                  cpl_rsp_err,
    input wire                  rd_idle,
    input wire                  wr_idle,
    input wire                  h_land_valid,
    input wire                  h_land_err,
    input wire                  y_valid,
    input wire                  y_ready,
    input wire                  rd_cut_valid,
    input wire [          15:0] rd_cut_re,
    input wire                  zf_wr_en,
    input wire [           3:0] zf_wr_slot,
    input wire                  zf_take_valid,
    input wire [           3:0] zf_take_slot,
    input wire                  stage_wr_en,
    input wire [           3:0] stage_wr_stage,
    input wire [           3:0] stage_wr_layer,
    input wire                  stage_wr_zero,
    input wire [           1:0] recip_rsp_valid,
    input wire                  recip_rsp_sat,
    input wire                  est_valid,
    input wire                  est_ready,
    input wire                  est_zero,

    input wire run_ok,
    input wire slot_valid,
    input wire slot_free,
    input wire job_none,
    input wire job_running,
    input wire enable_on
);

  `include "gsic_defs.vh"

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire aw_page_end = m_axi_awaddr[AXI_PAGE_SHIFT-1:AXI_BEAT_SHIFT] + m_axi_awlen[4:0] == 5'd31;
  wire cpl_take = cpl_req_valid && cpl_req_ready;
  wire [CPL_STATUS_W-1:0] cpl_status = cpl_req_data[CPL_STATUS_LSB+:CPL_STATUS_W];
  wire axil_write = s_axil_awvalid && s_axil_awready;
  wire axil_read = s_axil_arvalid && s_axil_arready;
  wire est_take = est_valid && est_ready;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Job shapes
  cover_ant16 :
  cover property (job_start && cfg_ant == ANT_16);
  cover_ant32 :
  cover property (job_start && cfg_ant == ANT_32);
  cover_ant64 :
  cover property (job_start && cfg_ant == ANT_64);
  cover_layers1 :
  cover property (job_start && cfg_layers == 1);
  cover_layers_max :
  cover property (job_start && cfg_layers == MAX_LAYERS);
  cover_op_sic :
  cover property (job_start && cfg_op == OP_SIC);
  cover_op_mmse :
  cover property (job_start && cfg_op == OP_MMSE);
  cover_nsym1 :
  cover property (job_start && cfg_nsym == 1);
  cover_nsym14 :
  cover property (job_start && cfg_nsym == 14);
  cover_prb_max :
  cover property (job_start && cfg_prb_count == MAX_PRB);
  cover_qpsk :
  cover property (job_start && cfg_qam[1:0] == QAM_QPSK);
  cover_qam16 :
  cover property (job_start && cfg_qam[1:0] == QAM_16);
  cover_qam64 :
  cover property (job_start && cfg_qam[1:0] == QAM_64);
  cover_qam256 :
  cover property (job_start && cfg_qam[1:0] == QAM_256);
  cover_y_above_4g :
  cover property (job_start && cfg_y_addr[AXI_ADDR_W-1:32] != 0);

  // Job results and completions
  cover_done_ok :
  cover property (job_done && job_status == ST_OK);
  cover_done_err_rd :
  cover property (job_done && job_status == ST_ERR_RD);
  cover_done_err_wr :
  cover property (job_done && job_status == ST_ERR_WR);
  cover_cpl_err_desc :
  cover property (cpl_take && cpl_status == ST_ERR_DESC);
  cover_cpl_err_fetch :
  cover property (cpl_take && cpl_status == ST_ERR_FETCH);
  cover_cpl_phase0 :
  cover property (cpl_take && !cpl_req_data[CPL_PHASE_LSB]);
  cover_cpl_write_error :
  cover property (cpl_rsp_valid && cpl_rsp_err);
  cover_irq_rise :
  cover property ($rose(irq));

  // Queue and ring (DR-6)
  cover_start_waits_slot :
  cover property (run_ok && slot_valid && job_none && !slot_free);
  cover_prefetch_in_job :
  cover property (job_running && slot_valid);
  cover_enable_off_in_job :
  cover property (job_running && !enable_on);

  // Resets under traffic (DR-9)
  cover_qreset_start :
  cover property ($rose(flush));
  cover_flush_reads_open :
  cover property (flush && !rd_idle);
  cover_flush_writes_open :
  cover property (flush && !wr_idle);
  cover_flush_cpl_response :
  cover property (flush && cpl_rsp_valid);
  cover_reset_mid_traffic :
  cover property (disable iff (1'b0) $fell(rst_n) && $past(!rd_idle));
  cover_write_first_cycle :
  cover property (disable iff (1'b0) $rose(rst_n) && axil_write);
  cover_read_first_cycle :
  cover property (disable iff (1'b0) $rose(rst_n) && axil_read);

  // Read errors and the cut (DR-11)
  cover_desc_fetch_error :
  cover property (desc_rsp_valid && desc_rsp_err);
  cover_h_land_error :
  cover property (h_land_valid && h_land_err);
  cover_cut_lowered :
  cover property (rd_cut_valid && $past(rd_cut_valid) && rd_cut_re < $past(rd_cut_re));

  // Streams and handoffs (DR-1, DR-5)
  cover_y_stalled :
  cover property (y_valid && !y_ready);
  cover_slot_overlap :
  cover property (zf_wr_en && zf_take_valid && zf_wr_slot < zf_take_slot);
  cover_aw_page_end :
  cover property (aw_fire && m_axi_awlen < 3 && aw_page_end);

  // Ordering and saturation (DR-2, DR-8)
  cover_order_permuted :
  cover property (stage_wr_en && cfg_op == OP_SIC && stage_wr_layer != stage_wr_stage);
  cover_stage_zero :
  cover property (stage_wr_en && stage_wr_zero);
  cover_recip_saturated :
  cover property (recip_rsp_valid != 0 && recip_rsp_sat);
  cover_estimate_zero_scale :
  cover property (est_take && est_zero);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind gsic_top gsic_cover #(
    .AXI_ADDR_W(AXI_ADDR_W),
    .MAX_LAYERS(MAX_LAYERS)
) cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .irq(irq),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .job_start(job_start),
    .flush(flush),
    .cfg_op(cfg_op),
    .cfg_ant(cfg_ant),
    .cfg_layers(cfg_layers),
    .cfg_prb_count(cfg_prb_count),
    .cfg_nsym(cfg_nsym),
    .cfg_qam(cfg_qam),
    .cfg_y_addr(cfg_y_addr),
    .job_done(job_done),
    .job_status(job_status),
    .desc_rsp_valid(desc_rsp_valid),
    .desc_rsp_err(desc_rsp_err),
    .cpl_req_valid(cpl_req_valid),
    .cpl_req_ready(cpl_req_ready),
    .cpl_req_data(cpl_req_data),
    .cpl_rsp_valid(cpl_rsp_valid),
    .cpl_rsp_err(cpl_rsp_err),
    .rd_idle(rd_idle),
    .wr_idle(wr_idle),
    .h_land_valid(h_land_valid),
    .h_land_err(h_land_err),
    .y_valid(y_valid),
    .y_ready(y_ready),
    .rd_cut_valid(rd_cut_valid),
    .rd_cut_re(rd_cut_re),
    // The fill, stage and reciprocal nets are internal to gsic_core
    .zf_wr_en(u_core.zf_wr_en),
    .zf_wr_slot(u_core.zf_wr_slot),
    .zf_take_valid(zf_take_valid),
    .zf_take_slot(zf_take_slot),
    .stage_wr_en(u_core.stage_wr_en),
    .stage_wr_stage(u_core.stage_wr_stage),
    .stage_wr_layer(u_core.stage_wr_layer),
    .stage_wr_zero(u_core.stage_wr_zero),
    .recip_rsp_valid(u_core.recip_rsp_valid),
    .recip_rsp_sat(u_core.recip_rsp_sat),
    .est_valid(est_valid),
    .est_ready(est_ready),
    .est_zero(est_zero),
    // The queue state lives inside gsic_regs and has no port
    .run_ok(u_regs.run_ok),
    .slot_valid(u_regs.slot_valid),
    .slot_free(u_regs.cpl_slot_free),
    .job_none(u_regs.job_state_reg == u_regs.JOB_NONE),
    .job_running(u_regs.job_state_reg == u_regs.JOB_RUN),
    .enable_on(u_regs.enable_reg)
);
