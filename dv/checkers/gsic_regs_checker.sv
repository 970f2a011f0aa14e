// Bound assertions for gsic_regs.
module gsic_regs_checker #(
    parameter AXI_ADDR_W = 40
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_axil_awready,
    input logic                        s_axil_wready,
    input logic                        s_axil_arready,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic [                 1:0] s_axil_bresp,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic [                31:0] s_axil_rdata,
    input logic [                 1:0] s_axil_rresp,
    input logic                        desc_req_valid,
    input logic                        desc_req_ready,
    input logic [      AXI_ADDR_W-1:0] desc_req_addr,
    input logic                        desc_rsp_valid,
    input logic                        cpl_req_valid,
    input logic                        cpl_req_ready,
    input logic [      AXI_ADDR_W-1:0] cpl_req_addr,
    input logic [               127:0] cpl_req_data,
    input logic                        cpl_rsp_valid,
    input logic                        job_start,
    input logic                        job_start_reg,
    input logic                        job_done,
    input logic                        flush,
    input logic                        rd_idle,
    input logic                        wr_idle,
    input logic [177+3*AXI_ADDR_W-1:0] cfg_bundle,
    input logic [                 1:0] job_state_reg,
    input logic [                 1:0] cpl_state_reg,
    input logic                        fetch_wait_reg,
    input logic                        slot_empty,
    input logic                        halted_reg,
    input logic                        start_go,
    input logic [                31:0] busy_cycles_reg
);

  localparam [1:0] JOB_RUN = 2'd1;
  localparam [1:0] CPL_IDLE = 2'd0;
  localparam [1:0] CPL_WAIT = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset quiets every port
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !desc_req_valid &&
                   !cpl_req_valid && !job_start);

  // AXI4-Lite responses hold until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Requests hold until taken; only a flush may withdraw them
  a_desc_req_hold :
  assert property (desc_req_valid && !desc_req_ready |=> (desc_req_valid && $stable(
      desc_req_addr
  )) || flush);
  a_cpl_req_hold :
  assert property (cpl_req_valid && !cpl_req_ready |=> (cpl_req_valid && $stable(
      cpl_req_addr
  ) && $stable(
      cpl_req_data
  )) || flush);

  // One response per request, and at most the current and one prefetched descriptor
  a_desc_rsp_owed :
  assert property (desc_rsp_valid |-> fetch_wait_reg);
  a_desc_one_slot :
  assert property (desc_req_valid |-> slot_empty && !fetch_wait_reg);
  a_cpl_rsp_owed :
  assert property (cpl_rsp_valid |-> cpl_state_reg == CPL_WAIT);
  a_cpl_one :
  assert property (cpl_req_valid |-> cpl_state_reg != CPL_WAIT);

  // Job start is a pulse, the configuration holds while the job runs
  a_job_start_pulse :
  assert property (job_start |=> !job_start);
  a_cfg_stable :
  assert property (job_state_reg == JOB_RUN && !job_start_reg |-> $stable(cfg_bundle));
  a_job_done_owed :
  assert property (job_done && !flush |-> job_state_reg == JOB_RUN);

  // Nothing new during a queue reset, and the drain ends only when idle
  a_flush_quiet :
  assert property (flush |-> !desc_req_valid && !cpl_req_valid && !job_start);
  a_flush_end :
  assert property ($fell(flush) |-> $past(rd_idle && wr_idle && !fetch_wait_reg));
  a_halted_no_start :
  assert property (halted_reg |-> !start_go);

  a_busy_cycles_monotonic :
  assert property (busy_cycles_reg >= $past(busy_cycles_reg));

endmodule

bind gsic_regs gsic_regs_checker #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_addr(desc_req_addr),
    .desc_rsp_valid(desc_rsp_valid),
    .cpl_req_valid(cpl_req_valid),
    .cpl_req_ready(cpl_req_ready),
    .cpl_req_addr(cpl_req_addr),
    .cpl_req_data(cpl_req_data),
    .cpl_rsp_valid(cpl_rsp_valid),
    .job_start(job_start),
    .job_start_reg(job_start_reg),
    .job_done(job_done),
    .flush(flush),
    .rd_idle(rd_idle),
    .wr_idle(wr_idle),
    .cfg_bundle({
      cfg_op,
      cfg_ant,
      cfg_layers,
      cfg_prb_first,
      cfg_prb_count,
      cfg_nsym,
      cfg_qam,
      cfg_sigma2,
      cfg_y_addr,
      cfg_y_stride,
      cfg_h_addr,
      cfg_h_stride,
      cfg_llr_addr,
      cfg_rd_lead
    }),
    .job_state_reg(job_state_reg),
    .cpl_state_reg(cpl_state_reg),
    .fetch_wait_reg(fetch_wait_reg),
    .slot_empty(slot_empty),
    .halted_reg(halted_reg),
    .start_go(start_go),
    .busy_cycles_reg(busy_cycles_reg)
);
