// Register block and job queue.
// Descriptors are fetched in ring order through gsic_rd into a one-entry
// prefetch slot, and the slot starts as the current job when a completion slot
// is free. A finished job's entry goes to gsic_regs_cpl, which writes it through
// gsic_wr. A queue reset raises flush until both AXI masters are idle.
module gsic_regs #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16,
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        irq,

    output wire                  desc_req_valid,
    input  wire                  desc_req_ready,
    output wire [AXI_ADDR_W-1:0] desc_req_addr,
    input  wire                  desc_rsp_valid,
    input  wire                  desc_rsp_err,
    input  wire [         511:0] desc_rsp_data,

    output wire                  job_start,
    output wire                  flush,
    output wire [           3:0] cfg_op,
    output wire [           1:0] cfg_ant,
    output wire [           4:0] cfg_layers,
    output wire [           8:0] cfg_prb_first,
    output wire [           8:0] cfg_prb_count,
    output wire [           3:0] cfg_nsym,
    output wire [          31:0] cfg_qam,
    output wire [          31:0] cfg_sigma2,
    output wire [AXI_ADDR_W-1:0] cfg_y_addr,
    output wire [          31:0] cfg_y_stride,
    output wire [AXI_ADDR_W-1:0] cfg_h_addr,
    output wire [          31:0] cfg_h_stride,
    output wire [AXI_ADDR_W-1:0] cfg_llr_addr,
    output wire [AXI_ADDR_W-1:0] cfg_prior_addr,
    output wire [           2:0] cfg_prior_exp,
    output wire [          15:0] cfg_rd_lead,

    input wire        job_done,
    input wire [ 3:0] job_status,
    input wire [15:0] job_re_count,
    input wire [ 8:0] job_fail_prb,

    output wire                  cpl_req_valid,
    input  wire                  cpl_req_ready,
    output wire [AXI_ADDR_W-1:0] cpl_req_addr,
    output wire [         127:0] cpl_req_data,
    input  wire                  cpl_rsp_valid,
    input  wire                  cpl_rsp_err,
    input  wire [           1:0] cpl_rsp_resp,

    input wire rd_idle,
    input wire wr_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DESC_SHIFT = 6;
  localparam DESC_BASE_W = AXI_ADDR_W - DESC_SHIFT;
  localparam [CYCLE_W-1:0] CYCLE_MAX = {CYCLE_W{1'b1}};
  localparam REG_WORD_LSB = 2;

  // Build capabilities, read-only
  localparam [AXIL_ADDR_W-1:0] REG_CAPS = 12'h01C;
  localparam CAPS_FIELD_W = 8;
  localparam [AXIL_DATA_W-1:0] CAPS_VALUE = {
    {(AXIL_DATA_W - CAPS_SOFT_BIT - 1) {1'b0}},
    1'b1,
    MAX_LAYERS[CAPS_FIELD_W-1:0],
    NUM_ANT[CAPS_FIELD_W-1:0]
  };

  // Current job states
  localparam [1:0] JOB_NONE = 2'd0;
  localparam [1:0] JOB_RUN = 2'd1;
  localparam [1:0] JOB_END = 2'd2;

  // Register interface from the AXI4-Lite front end
  wire                              reg_wr_valid;
  wire [AXIL_ADDR_W-1:REG_WORD_LSB] reg_wr_addr;
  wire [           AXIL_DATA_W-1:0] reg_wr_data;
  wire [                       3:0] reg_wr_strb;
  wire [AXIL_ADDR_W-1:REG_WORD_LSB] reg_rd_addr;
  reg  [           AXIL_DATA_W-1:0] reg_rd_data;
  wire [           AXIL_DATA_W-1:0] cpl_rd_data;
  wire [           AXIL_DATA_W-1:0] desc_ring_rd_data;

  // Prefetch slot
  wire                              slot_take;
  wire                              slot_empty;
  wire                              slot_checking;
  wire                              slot_valid;
  wire [              STATUS_W-1:0] slot_status;
  wire [                       3:0] slot_op;
  wire [            ANT_CODE_W-1:0] slot_ant;
  wire [               LAYER_W-1:0] slot_layers;
  wire [                NSYM_W-1:0] slot_nsym;
  wire [                 PRB_W-1:0] slot_prb_first;
  wire [                 PRB_W-1:0] slot_prb_count;
  wire [            DESC_QAM_W-1:0] slot_qam;
  wire [              SIGMA2_W-1:0] slot_sigma2;
  wire [            AXI_ADDR_W-1:0] slot_y_addr;
  wire [         DESC_STRIDE_W-1:0] slot_y_stride;
  wire [            AXI_ADDR_W-1:0] slot_h_addr;
  wire [         DESC_STRIDE_W-1:0] slot_h_stride;
  wire [            AXI_ADDR_W-1:0] slot_llr_addr;
  wire [                 TAG_W-1:0] slot_tag;
  wire [            AXI_ADDR_W-1:0] slot_prior_addr;
  wire [           PRIOR_EXP_W-1:0] slot_prior_exp;

  // Control and status registers
  reg                               enable_reg;
  reg                               enable_next;
  reg                               qreset_reg;
  reg                               qreset_next;
  reg                               drain_seen_reg;
  reg                               drain_seen_next;
  reg  [                      15:0] rd_lead_reg;
  reg  [                      15:0] rd_lead_next;
  reg  [               CYCLE_W-1:0] busy_cycles_reg;
  reg  [               CYCLE_W-1:0] busy_cycles_next;

  // Descriptor ring
  wire [           DESC_BASE_W-1:0] desc_base;
  wire [           RING_SIZE_W-1:0] desc_size;
  wire [            RING_IDX_W-1:0] desc_tail;
  reg  [            RING_IDX_W-1:0] desc_head_reg;
  reg  [            RING_IDX_W-1:0] desc_head_next;

  // Descriptor fetch
  reg                               fetch_valid_reg;
  reg                               fetch_valid_next;
  reg  [            AXI_ADDR_W-1:0] fetch_addr_reg;
  reg  [            AXI_ADDR_W-1:0] fetch_addr_next;
  reg                               fetch_wait_reg;
  reg                               fetch_wait_next;

  // Current job
  reg  [                       1:0] job_state_reg;
  reg  [                       1:0] job_state_next;
  reg                               job_start_reg;
  reg                               job_start_next;
  reg  [                 TAG_W-1:0] job_tag_reg;
  reg  [                 TAG_W-1:0] job_tag_next;
  reg  [            RING_IDX_W-1:0] job_index_reg;
  reg  [            RING_IDX_W-1:0] job_index_next;
  reg  [              STATUS_W-1:0] job_result_reg;
  reg  [              STATUS_W-1:0] job_result_next;
  reg  [                  RE_W-1:0] job_res_count_reg;
  reg  [                  RE_W-1:0] job_res_count_next;
  reg  [                 PRB_W-1:0] job_res_prb_reg;
  reg  [                 PRB_W-1:0] job_res_prb_next;
  reg  [               CYCLE_W-1:0] job_cycles_reg;
  reg  [               CYCLE_W-1:0] job_cycles_next;

  // Configuration of the running job
  reg  [                       3:0] cfg_op_reg;
  reg  [            ANT_CODE_W-1:0] cfg_ant_reg;
  reg  [               LAYER_W-1:0] cfg_layers_reg;
  reg  [                 PRB_W-1:0] cfg_prb_first_reg;
  reg  [                 PRB_W-1:0] cfg_prb_count_reg;
  reg  [                NSYM_W-1:0] cfg_nsym_reg;
  reg  [            DESC_QAM_W-1:0] cfg_qam_reg;
  reg  [              SIGMA2_W-1:0] cfg_sigma2_reg;
  reg  [            AXI_ADDR_W-1:0] cfg_y_addr_reg;
  reg  [         DESC_STRIDE_W-1:0] cfg_y_stride_reg;
  reg  [            AXI_ADDR_W-1:0] cfg_h_addr_reg;
  reg  [         DESC_STRIDE_W-1:0] cfg_h_stride_reg;
  reg  [            AXI_ADDR_W-1:0] cfg_llr_addr_reg;
  reg  [            AXI_ADDR_W-1:0] cfg_prior_addr_reg;
  reg  [           PRIOR_EXP_W-1:0] cfg_prior_exp_reg;
  reg  [                      15:0] cfg_rd_lead_reg;

  // Completion ring
  wire                              cpl_entry_take;
  wire                              cpl_slot_free;
  wire                              cpl_idle;
  wire                              cpl_waiting;
  wire                              halted;
  wire                              fault;

  gsic_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr_valid  (reg_wr_valid),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data)
  );

  gsic_regs_desc #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (qreset_reg),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp_err   (desc_rsp_err),
      .desc_rsp_data  (desc_rsp_data),
      .slot_take      (slot_take),
      .slot_empty     (slot_empty),
      .slot_checking  (slot_checking),
      .slot_valid     (slot_valid),
      .slot_status    (slot_status),
      .slot_op        (slot_op),
      .slot_ant       (slot_ant),
      .slot_layers    (slot_layers),
      .slot_nsym      (slot_nsym),
      .slot_prb_first (slot_prb_first),
      .slot_prb_count (slot_prb_count),
      .slot_qam       (slot_qam),
      .slot_sigma2    (slot_sigma2),
      .slot_y_addr    (slot_y_addr),
      .slot_y_stride  (slot_y_stride),
      .slot_h_addr    (slot_h_addr),
      .slot_h_stride  (slot_h_stride),
      .slot_llr_addr  (slot_llr_addr),
      .slot_tag       (slot_tag),
      .slot_prior_addr(slot_prior_addr),
      .slot_prior_exp (slot_prior_exp)
  );

  // Ring index increment modulo the ring size
  function [RING_IDX_W-1:0] ring_next;
    input [RING_IDX_W-1:0] index;
    input [RING_SIZE_W-1:0] size;
    begin
      if ({1'b0, index} == size - 1'b1) begin
        ring_next = {RING_IDX_W{1'b0}};
      end else begin
        ring_next = index + 1'b1;
      end
    end
  endfunction

  wire [AXIL_ADDR_W-1:REG_WORD_LSB] wr_word = reg_wr_addr;
  wire wr_ctrl = reg_wr_valid && (wr_word == REG_CTRL[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_rd_lead = reg_wr_valid && (wr_word == REG_RD_LEAD[AXIL_ADDR_W-1:REG_WORD_LSB]);

  // Byte strobes: CTRL sits in byte 0, RD_LEAD in bytes 1 and 0
  wire [31:0] ctrl_word = {30'd0, qreset_reg, enable_reg};
  wire [15:0] rd_lead_written = {
    reg_wr_strb[1] ? reg_wr_data[15:8] : rd_lead_reg[15:8],
    reg_wr_strb[0] ? reg_wr_data[7:0] : rd_lead_reg[7:0]
  };

  wire qreset_request = wr_ctrl && reg_wr_strb[0] && reg_wr_data[CTRL_QRESET_BIT] && !qreset_reg;

  // Queue decisions
  wire fetch_allowed = enable_reg && !qreset_reg;
  wire run_ok = fetch_allowed && !halted;
  wire fetch_go = run_ok && slot_empty && !fetch_valid_reg && !fetch_wait_reg &&
      (desc_tail != desc_head_reg);
  wire start_go = run_ok && slot_valid && (job_state_reg == JOB_NONE) && cpl_slot_free;
  wire start_valid_job = start_go && (slot_status == ST_OK);
  wire fetch_take = desc_req_valid && desc_req_ready;
  wire job_finished = job_done && (job_state_reg == JOB_RUN) && !qreset_reg;
  wire drain_clear = rd_idle && wr_idle && !fetch_wait_reg && !cpl_waiting;
  wire qreset_finish = qreset_reg && drain_seen_reg && drain_clear;

  assign slot_take = start_go;

  wire [RING_IDX_W-1:0] desc_head_step = ring_next(desc_head_reg, desc_size);

  // Status bits. A job that ends while the queue is halted stays in JOB_END
  // until the queue reset, since its entry is never written, so IDLE is built
  // from BUSY rather than from JOB_NONE.
  wire job_ended = (job_state_reg == JOB_END);
  wire busy = (job_state_reg == JOB_RUN) || (job_ended && !halted) ||
      fetch_valid_reg || fetch_wait_reg || slot_checking || !cpl_idle;
  wire job_ready = run_ok && (desc_tail != desc_head_reg) && cpl_slot_free;
  wire idle = !busy && !job_ready && rd_idle && wr_idle && !qreset_reg;

  gsic_regs_ring #(
      .AXI_ADDR_W  (AXI_ADDR_W),
      .ENTRY_SHIFT (DESC_SHIFT),
      .BASE_LO_ADDR(REG_DESC_BASE_LO),
      .BASE_HI_ADDR(REG_DESC_BASE_HI),
      .SIZE_ADDR   (REG_DESC_SIZE),
      .TAIL_ADDR   (REG_DESC_TAIL)
  ) u_desc_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (qreset_reg),
      .flush_done  (qreset_finish),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr_addr (reg_wr_addr),
      .reg_wr_data (reg_wr_data),
      .reg_wr_strb (reg_wr_strb),
      .reg_rd_addr (reg_rd_addr),
      .reg_rd_data (desc_ring_rd_data),
      .base        (desc_base),
      .size        (desc_size),
      .tail        (desc_tail)
  );

  gsic_regs_cpl #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (qreset_reg),
      .flush_done   (qreset_finish),
      .reg_wr_valid (reg_wr_valid),
      .reg_wr_addr  (reg_wr_addr),
      .reg_wr_data  (reg_wr_data),
      .reg_wr_strb  (reg_wr_strb),
      .reg_rd_addr  (reg_rd_addr),
      .reg_rd_data  (cpl_rd_data),
      .job_end      (job_ended),
      .job_tag      (job_tag_reg),
      .job_index    (job_index_reg),
      .job_result   (job_result_reg),
      .job_re_count (job_res_count_reg),
      .job_fail_prb (job_res_prb_reg),
      .job_cycles   (job_cycles_reg),
      .entry_take   (cpl_entry_take),
      .slot_free    (cpl_slot_free),
      .ring_idle    (cpl_idle),
      .rsp_wait     (cpl_waiting),
      .halted       (halted),
      .fault        (fault),
      .irq          (irq),
      .cpl_req_valid(cpl_req_valid),
      .cpl_req_ready(cpl_req_ready),
      .cpl_req_addr (cpl_req_addr),
      .cpl_req_data (cpl_req_data),
      .cpl_rsp_valid(cpl_rsp_valid),
      .cpl_rsp_err  (cpl_rsp_err),
      .cpl_rsp_resp (cpl_rsp_resp)
  );

  always @* begin
    enable_next        = enable_reg;
    qreset_next        = qreset_reg;
    drain_seen_next    = 1'b0;
    rd_lead_next       = rd_lead_reg;
    busy_cycles_next   = busy_cycles_reg;
    desc_head_next     = desc_head_reg;
    fetch_valid_next   = fetch_valid_reg;
    fetch_addr_next    = fetch_addr_reg;
    fetch_wait_next    = fetch_wait_reg;
    job_state_next     = job_state_reg;
    job_start_next     = 1'b0;
    job_tag_next       = job_tag_reg;
    job_index_next     = job_index_reg;
    job_result_next    = job_result_reg;
    job_res_count_next = job_res_count_reg;
    job_res_prb_next   = job_res_prb_reg;
    job_cycles_next    = job_cycles_reg;

    // Firmware writes
    if (wr_ctrl && reg_wr_strb[0]) begin
      enable_next = reg_wr_data[CTRL_ENABLE_BIT];
    end
    if (qreset_request) begin
      qreset_next = 1'b1;
    end
    if (wr_rd_lead) begin
      rd_lead_next = rd_lead_written;
    end

    // Descriptor fetch, one in flight
    if (fetch_take) begin
      fetch_valid_next = 1'b0;
      fetch_wait_next  = 1'b1;
    end
    if (fetch_go) begin
      fetch_valid_next = 1'b1;
      fetch_addr_next = {
        desc_base + {{(DESC_BASE_W - RING_IDX_W) {1'b0}}, desc_head_reg}, {DESC_SHIFT{1'b0}}
      };
    end
    if (desc_rsp_valid) begin
      fetch_wait_next = 1'b0;
    end
    // A request gsic_rd has not taken is withdrawn once ENABLE reads 0, so no
    // fetch is issued after the B response of the write that cleared it
    if (!fetch_allowed) begin
      fetch_valid_next = 1'b0;
    end

    // Job start, a rejected descriptor ending at once
    if (start_go) begin
      desc_head_next  = desc_head_step;
      job_tag_next    = slot_tag;
      job_index_next  = desc_head_reg;
      job_cycles_next = {CYCLE_W{1'b0}};
      if (start_valid_job) begin
        job_state_next = JOB_RUN;
        job_start_next = 1'b1;
      end else begin
        job_state_next     = JOB_END;
        job_result_next    = slot_status;
        job_res_count_next = {RE_W{1'b0}};
        job_res_prb_next   = {PRB_W{1'b0}};
      end
    end

    // Running job
    if ((job_state_reg == JOB_RUN) && (job_cycles_reg != CYCLE_MAX)) begin
      job_cycles_next = job_cycles_reg + 1'b1;
    end
    if (job_finished) begin
      job_state_next     = JOB_END;
      job_result_next    = job_status;
      job_res_count_next = job_re_count;
      job_res_prb_next   = (job_status == ST_ERR_RD) ? job_fail_prb : {PRB_W{1'b0}};
      job_cycles_next    = job_cycles_reg;
    end

    // Entry taken by the completion ring
    if (cpl_entry_take) begin
      job_state_next = JOB_NONE;
    end

    if (busy && (busy_cycles_reg != CYCLE_MAX)) begin
      busy_cycles_next = busy_cycles_reg + 1'b1;
    end

    // Queue reset drain and restart
    if (qreset_reg) begin
      drain_seen_next = drain_clear;
    end
    if (qreset_finish) begin
      qreset_next     = 1'b0;
      drain_seen_next = 1'b0;
      desc_head_next  = {RING_IDX_W{1'b0}};
      job_state_next  = JOB_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg        <= 1'b0;
      qreset_reg        <= 1'b0;
      drain_seen_reg    <= 1'b0;
      rd_lead_reg       <= RD_LEAD_DEFAULT;
      busy_cycles_reg   <= {CYCLE_W{1'b0}};
      desc_head_reg     <= {RING_IDX_W{1'b0}};
      fetch_valid_reg   <= 1'b0;
      fetch_addr_reg    <= {AXI_ADDR_W{1'b0}};
      fetch_wait_reg    <= 1'b0;
      job_state_reg     <= JOB_NONE;
      job_start_reg     <= 1'b0;
      job_tag_reg       <= {TAG_W{1'b0}};
      job_index_reg     <= {RING_IDX_W{1'b0}};
      job_result_reg    <= ST_OK;
      job_res_count_reg <= {RE_W{1'b0}};
      job_res_prb_reg   <= {PRB_W{1'b0}};
      job_cycles_reg    <= {CYCLE_W{1'b0}};
    end else begin
      enable_reg        <= enable_next;
      qreset_reg        <= qreset_next;
      drain_seen_reg    <= drain_seen_next;
      rd_lead_reg       <= rd_lead_next;
      busy_cycles_reg   <= busy_cycles_next;
      desc_head_reg     <= desc_head_next;
      fetch_valid_reg   <= fetch_valid_next;
      fetch_addr_reg    <= fetch_addr_next;
      fetch_wait_reg    <= fetch_wait_next;
      job_state_reg     <= job_state_next;
      job_start_reg     <= job_start_next;
      job_tag_reg       <= job_tag_next;
      job_index_reg     <= job_index_next;
      job_result_reg    <= job_result_next;
      job_res_count_reg <= job_res_count_next;
      job_res_prb_reg   <= job_res_prb_next;
      job_cycles_reg    <= job_cycles_next;
    end
  end

  // Job configuration, loaded when a valid job starts
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_op_reg         <= OP_SIC;
      cfg_ant_reg        <= ANT_64;
      cfg_layers_reg     <= {LAYER_W{1'b0}};
      cfg_prb_first_reg  <= {PRB_W{1'b0}};
      cfg_prb_count_reg  <= {PRB_W{1'b0}};
      cfg_nsym_reg       <= {NSYM_W{1'b0}};
      cfg_qam_reg        <= {DESC_QAM_W{1'b0}};
      cfg_sigma2_reg     <= {SIGMA2_W{1'b0}};
      cfg_y_addr_reg     <= {AXI_ADDR_W{1'b0}};
      cfg_y_stride_reg   <= {DESC_STRIDE_W{1'b0}};
      cfg_h_addr_reg     <= {AXI_ADDR_W{1'b0}};
      cfg_h_stride_reg   <= {DESC_STRIDE_W{1'b0}};
      cfg_llr_addr_reg   <= {AXI_ADDR_W{1'b0}};
      cfg_prior_addr_reg <= {AXI_ADDR_W{1'b0}};
      cfg_prior_exp_reg  <= {PRIOR_EXP_W{1'b0}};
      cfg_rd_lead_reg    <= RD_LEAD_DEFAULT;
    end else if (start_valid_job) begin
      cfg_op_reg         <= slot_op;
      cfg_ant_reg        <= slot_ant;
      cfg_layers_reg     <= slot_layers;
      cfg_prb_first_reg  <= slot_prb_first;
      cfg_prb_count_reg  <= slot_prb_count;
      cfg_nsym_reg       <= slot_nsym;
      cfg_qam_reg        <= slot_qam;
      cfg_sigma2_reg     <= slot_sigma2;
      cfg_y_addr_reg     <= slot_y_addr;
      cfg_y_stride_reg   <= slot_y_stride;
      cfg_h_addr_reg     <= slot_h_addr;
      cfg_h_stride_reg   <= slot_h_stride;
      cfg_llr_addr_reg   <= slot_llr_addr;
      cfg_prior_addr_reg <= slot_prior_addr;
      cfg_prior_exp_reg  <= slot_prior_exp;
      cfg_rd_lead_reg    <= rd_lead_reg;
    end
  end

  // Register reads
  wire [AXIL_ADDR_W-1:REG_WORD_LSB] rd_word = reg_rd_addr;
  always @* begin
    reg_rd_data = 32'd0;
    case (rd_word)
      REG_ID[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = GSIC_ID;
      REG_VERSION[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = GSIC_VERSION;
      REG_CAPS[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = CAPS_VALUE;
      REG_CTRL[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = ctrl_word;
      REG_STATUS[AXIL_ADDR_W-1:REG_WORD_LSB]: begin
        reg_rd_data[STATUS_BUSY_BIT]   = busy;
        reg_rd_data[STATUS_IDLE_BIT]   = idle;
        reg_rd_data[STATUS_HALTED_BIT] = halted;
        reg_rd_data[STATUS_FAULT_BIT]  = fault;
      end
      REG_RD_LEAD[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[15:0] = rd_lead_reg;
      REG_DESC_HEAD[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[RING_IDX_W-1:0] = desc_head_reg;
      REG_BUSY_CYCLES[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = busy_cycles_reg;
      default: reg_rd_data = desc_ring_rd_data | cpl_rd_data;
    endcase
  end

  // Outputs
  assign flush          = qreset_reg;
  assign desc_req_valid = rst_n && fetch_valid_reg && fetch_allowed;
  assign desc_req_addr  = fetch_addr_reg;
  assign job_start      = rst_n && job_start_reg && !qreset_reg;
  assign cfg_op         = cfg_op_reg;
  assign cfg_ant        = cfg_ant_reg;
  assign cfg_layers     = cfg_layers_reg;
  assign cfg_prb_first  = cfg_prb_first_reg;
  assign cfg_prb_count  = cfg_prb_count_reg;
  assign cfg_nsym       = cfg_nsym_reg;
  assign cfg_qam        = cfg_qam_reg;
  assign cfg_sigma2     = cfg_sigma2_reg;
  assign cfg_y_addr     = cfg_y_addr_reg;
  assign cfg_y_stride   = cfg_y_stride_reg;
  assign cfg_h_addr     = cfg_h_addr_reg;
  assign cfg_h_stride   = cfg_h_stride_reg;
  assign cfg_llr_addr   = cfg_llr_addr_reg;
  assign cfg_prior_addr = cfg_prior_addr_reg;
  assign cfg_prior_exp  = cfg_prior_exp_reg;
  assign cfg_rd_lead    = cfg_rd_lead_reg;

endmodule
