// Formal harness for the AXI4-Lite slave of gsic_regs.
//
// Every input of gsic_regs is free, the AXI4-Lite master obeys the protocol,
// and rst_n may drop at any time. The harness counts the requests each
// channel has accepted and the responses given, and keeps the address and
// data of the writes and reads still open, so that each register access can
// be matched to the request it serves.
//
// With FV_COUNTERS defined (regs_counters.sby) the same harness proves the
// two saturating counters instead, at their full 32 bits, and the master is
// left free as well.
module gsic_fv_regs (
    input logic         clk,
    input logic         rst_in,
    input logic         s_axil_awvalid,
    input logic [ 11:0] s_axil_awaddr,
    input logic [  2:0] s_axil_awprot,
    input logic         s_axil_wvalid,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bready,
    input logic         s_axil_arvalid,
    input logic [ 11:0] s_axil_araddr,
    input logic [  2:0] s_axil_arprot,
    input logic         s_axil_rready,
    input logic         desc_req_ready,
    input logic         desc_rsp_valid,
    input logic         desc_rsp_err,
    input logic [511:0] desc_rsp_data,
    input logic         job_done,
    input logic [  3:0] job_status,
    input logic [ 15:0] job_re_count,
    input logic [  8:0] job_fail_prb,
    input logic         cpl_req_ready,
    input logic         cpl_rsp_valid,
    input logic         cpl_rsp_err,
    input logic         rd_idle,
    input logic         wr_idle
);

  localparam AXI_ADDR_W = 40;
  localparam WAIT_LIMIT = 2;
  localparam OPEN_MAX = 3;

  // Reset in the first cycle, and whenever rst_in asks for it
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started && !rst_in;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;
  wire desc_req_valid;
  wire [AXI_ADDR_W-1:0] desc_req_addr;
  wire job_start;
  wire flush;
  wire [3:0] cfg_op;
  wire [1:0] cfg_ant;
  wire [4:0] cfg_layers;
  wire [8:0] cfg_prb_first;
  wire [8:0] cfg_prb_count;
  wire [3:0] cfg_nsym;
  wire [31:0] cfg_qam;
  wire [31:0] cfg_sigma2;
  wire [AXI_ADDR_W-1:0] cfg_y_addr;
  wire [31:0] cfg_y_stride;
  wire [AXI_ADDR_W-1:0] cfg_h_addr;
  wire [31:0] cfg_h_stride;
  wire [AXI_ADDR_W-1:0] cfg_llr_addr;
  wire [15:0] cfg_rd_lead;
  wire cpl_req_valid;
  wire [AXI_ADDR_W-1:0] cpl_req_addr;
  wire [127:0] cpl_req_data;

  gsic_regs #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_regs (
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
      .irq           (irq),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_err  (desc_rsp_err),
      .desc_rsp_data (desc_rsp_data),
      .job_start     (job_start),
      .flush         (flush),
      .cfg_op        (cfg_op),
      .cfg_ant       (cfg_ant),
      .cfg_layers    (cfg_layers),
      .cfg_prb_first (cfg_prb_first),
      .cfg_prb_count (cfg_prb_count),
      .cfg_nsym      (cfg_nsym),
      .cfg_qam       (cfg_qam),
      .cfg_sigma2    (cfg_sigma2),
      .cfg_y_addr    (cfg_y_addr),
      .cfg_y_stride  (cfg_y_stride),
      .cfg_h_addr    (cfg_h_addr),
      .cfg_h_stride  (cfg_h_stride),
      .cfg_llr_addr  (cfg_llr_addr),
      .cfg_rd_lead   (cfg_rd_lead),
      .job_done      (job_done),
      .job_status    (job_status),
      .job_re_count  (job_re_count),
      .job_fail_prb  (job_fail_prb),
      .cpl_req_valid (cpl_req_valid),
      .cpl_req_ready (cpl_req_ready),
      .cpl_req_addr  (cpl_req_addr),
      .cpl_req_data  (cpl_req_data),
      .cpl_rsp_valid (cpl_rsp_valid),
      .cpl_rsp_err   (cpl_rsp_err),
      .rd_idle       (rd_idle),
      .wr_idle       (wr_idle)
  );

  // Register accesses inside the slave
  wire reg_wr_valid = u_regs.reg_wr_valid;
  wire [11:2] reg_wr_addr = u_regs.reg_wr_addr;
  wire [31:0] reg_wr_data = u_regs.reg_wr_data;
  wire [3:0] reg_wr_strb = u_regs.reg_wr_strb;
  wire read_fire = u_regs.u_axil.read_fire;
  wire [11:2] reg_rd_addr = u_regs.reg_rd_addr;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire r_take = s_axil_rvalid && s_axil_rready;

  // Write requests: addresses and data in arrival order, four deep each
  logic [2:0] aw_open;
  logic [2:0] w_open;
  logic [2:0] wr_done_cnt;
  logic [9:0] aw_addr_q[0:3];
  logic [31:0] w_data_q[0:3];
  logic [3:0] w_strb_q[0:3];
  wire [2:0] aw_at = aw_open - 3'(b_take);
  wire [2:0] w_at = w_open - 3'(b_take);

  // Writes with both halves taken that have not reached the registers
  wire [2:0] wr_both = (aw_open < w_open) ? aw_open : w_open;
  wire [2:0] wr_owed = wr_both - wr_done_cnt;

  // Read requests
  logic [2:0] ar_open;
  logic [2:0] rd_done_cnt;
  logic [9:0] ar_addr_q[0:3];
  wire [2:0] ar_at = ar_open - 3'(r_take);

  // Cycles a request has waited for its response with the channel free
  logic [2:0] b_wait;
  logic [2:0] r_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open     <= '0;
      w_open      <= '0;
      wr_done_cnt <= '0;
      ar_open     <= '0;
      rd_done_cnt <= '0;
      b_wait      <= '0;
      r_wait      <= '0;
    end else begin
      aw_open     <= aw_at + 3'(aw_take);
      w_open      <= w_at + 3'(w_take);
      ar_open     <= ar_at + 3'(ar_take);
      wr_done_cnt <= wr_done_cnt + 3'(reg_wr_valid) - 3'(b_take);
      rd_done_cnt <= rd_done_cnt + 3'(read_fire) - 3'(r_take);

      if (b_take) begin
        for (int i = 0; i < OPEN_MAX; i++) begin
          aw_addr_q[i] <= aw_addr_q[i+1];
          w_data_q[i]  <= w_data_q[i+1];
          w_strb_q[i]  <= w_strb_q[i+1];
        end
      end
      if (aw_take) aw_addr_q[aw_at[1:0]] <= s_axil_awaddr[11:2];
      if (w_take) begin
        w_data_q[w_at[1:0]] <= s_axil_wdata;
        w_strb_q[w_at[1:0]] <= s_axil_wstrb;
      end
      if (r_take) begin
        for (int i = 0; i < OPEN_MAX; i++) ar_addr_q[i] <= ar_addr_q[i+1];
      end
      if (ar_take) ar_addr_q[ar_at[1:0]] <= s_axil_araddr[11:2];

      if ((aw_open > wr_done_cnt) && (w_open > wr_done_cnt) && !s_axil_bvalid) b_wait <= b_wait + 3'd1;
      else b_wait <= '0;
      if ((ar_open > rd_done_cnt) && !s_axil_rvalid) r_wait <= r_wait + 3'd1;
      else r_wait <= '0;
    end
  end

`ifdef FORMAL
  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

`ifndef FV_COUNTERS
  // The master holds each request until it is taken
  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n) && rst_n) begin
      if ($past(s_axil_awvalid && !s_axil_awready)) begin
        assume (s_axil_awvalid && (s_axil_awaddr == $past(s_axil_awaddr)));
      end
      if ($past(s_axil_wvalid && !s_axil_wready)) begin
        assume (s_axil_wvalid && (s_axil_wdata == $past(s_axil_wdata)) && (s_axil_wstrb == $past(s_axil_wstrb)));
      end
      if ($past(s_axil_arvalid && !s_axil_arready)) begin
        assume (s_axil_arvalid && (s_axil_araddr == $past(s_axil_araddr)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n) && rst_n) begin
      // Responses hold until taken
      if ($past(s_axil_bvalid && !s_axil_bready)) assert (s_axil_bvalid && (s_axil_bresp == $past(s_axil_bresp)));
      if ($past(s_axil_rvalid && !s_axil_rready)) begin
        assert (s_axil_rvalid && (s_axil_rdata == $past(s_axil_rdata)) && (s_axil_rresp == $past(s_axil_rresp)));
      end
    end
  end

  // Register writes with a timed rule, and the state they set
  wire wr_ctrl = reg_wr_valid && (reg_wr_addr == 10'h002) && reg_wr_strb[0];
  wire wr_irq_status = reg_wr_valid && (reg_wr_addr == 10'h004) && reg_wr_strb[0];
  wire wr_irq_enable = reg_wr_valid && (reg_wr_addr == 10'h005) && reg_wr_strb[0];
  wire wr_desc_tail = reg_wr_valid && (reg_wr_addr == 10'h00B);
  wire wr_cpl_tail = reg_wr_valid && (reg_wr_addr == 10'h014);
  wire enable = u_regs.enable_reg;
  wire qreset_finish = u_regs.qreset_finish;
  wire [2:0] irq_status = u_regs.u_cpl.irq_status_reg;
  wire [2:0] irq_enable = u_regs.u_cpl.irq_enable_reg;
  wire [2:0] irq_set = {qreset_finish, u_regs.u_cpl.cpl_failed, u_regs.u_cpl.cpl_posted};
  wire [7:0] desc_tail = u_regs.desc_tail;
  wire [7:0] cpl_tail = u_regs.u_cpl.cpl_tail;

  // Each such write has taken effect in the next cycle. A tail write while
  // QRESET reads 1 is ignored, and the end of the reset clears the tail.
  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n) && rst_n) begin
      if ($past(wr_ctrl)) assert (enable == $past(reg_wr_data[0]));
      if ($past(wr_ctrl && reg_wr_data[1] && !flush)) assert (flush);
      if ($past(wr_irq_enable)) assert (irq_enable == $past(reg_wr_data[2:0]));
      if ($past(wr_irq_status)) assert ((irq_status & $past(reg_wr_data[2:0] & ~irq_set)) == 3'd0);
      if ($past(wr_desc_tail && !flush)) begin
        assert (desc_tail == ($past(reg_wr_strb[0]) ? $past(reg_wr_data[7:0]) : $past(desc_tail)));
      end
      if ($past(wr_desc_tail && flush)) assert (desc_tail == ($past(qreset_finish) ? 8'd0 : $past(desc_tail)));
      if ($past(wr_cpl_tail && !flush)) begin
        assert (cpl_tail == ($past(reg_wr_strb[0]) ? $past(reg_wr_data[7:0]) : $past(cpl_tail)));
      end
      if ($past(wr_cpl_tail && flush)) assert (cpl_tail == ($past(qreset_finish) ? 8'd0 : $past(cpl_tail)));
    end
  end

  always_comb begin
    if (!rst_n) begin
      // Nothing is accepted or answered in reset
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
    end else begin
      // At most three of each kind open, and no response without a request
      assert ((aw_open <= 3'(OPEN_MAX)) && (w_open <= 3'(OPEN_MAX)) && (ar_open <= 3'(OPEN_MAX)));
      if (s_axil_bvalid) assert ((aw_open != 3'd0) && (w_open != 3'd0) && (wr_done_cnt != 3'd0));
      if (s_axil_rvalid) assert ((ar_open != 3'd0) && (rd_done_cnt != 3'd0));

      // Each write reaches the registers in the cycle after the later of its
      // AW and W handshakes, whatever BREADY does
      assert (wr_owed <= 3'd1);
      assert (reg_wr_valid == (wr_owed == 3'd1));

      // Each write reaches the registers once, with its own address and data,
      // before its response
      assert (wr_done_cnt <= aw_open);
      assert (wr_done_cnt <= w_open);
      if (reg_wr_valid) begin
        assert ((aw_open > wr_done_cnt) && (w_open > wr_done_cnt));
        assert (reg_wr_addr == aw_addr_q[wr_done_cnt[1:0]]);
        assert ((reg_wr_data == w_data_q[wr_done_cnt[1:0]]) && (reg_wr_strb == w_strb_q[wr_done_cnt[1:0]]));
      end

      // Each read samples its own address once, before its response
      assert (rd_done_cnt <= ar_open);
      if (read_fire) begin
        assert (ar_open > rd_done_cnt);
        assert (reg_rd_addr == ar_addr_q[rd_done_cnt[1:0]]);
      end

      // irq follows the registers in the same cycle, and a fetch is
      // requested only while ENABLE is 1 and no queue reset runs
      assert (irq == |(irq_status & irq_enable));
      assert (!desc_req_valid || (enable && !flush));

      // Progress: a response comes within two cycles once its channel is free
      assert (b_wait <= 3'(WAIT_LIMIT));
      assert (r_wait <= 3'(WAIT_LIMIT));
      assert ((s_axil_bresp == 2'b00) && (s_axil_rresp == 2'b00));
    end
  end
`else
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [1:0] JOB_RUN = 2'd1;
  localparam CPL_CYCLES_LSB = 96;

  // Counters and the state that drives them
  wire [31:0] busy_cycles = u_regs.busy_cycles_reg;
  wire busy = u_regs.busy;
  wire [31:0] job_cycles = u_regs.job_cycles_reg;
  wire job_running = (u_regs.job_state_reg == JOB_RUN);
  wire start_go = u_regs.start_go;
  wire entry_take = u_regs.cpl_entry_take;
  wire qreset_finish = u_regs.qreset_finish;

  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n)) begin
      // BUSY_CYCLES counts busy cycles, stops at all ones and never wraps
      assert (busy_cycles == $past(busy_cycles) + 32'($past(busy) && ($past(busy_cycles) != COUNT_MAX)));
      if ($past(busy_cycles) == COUNT_MAX) assert (busy_cycles == COUNT_MAX);

      // Only rst_n clears BUSY_CYCLES, and a queue reset keeps it
      if ($past(qreset_finish)) assert (busy_cycles >= $past(busy_cycles));

      // The job's count starts at 0, counts while the job runs, stops at all
      // ones and holds once the job has ended
      if ($past(start_go)) begin
        assert (job_cycles == 32'd0);
      end else if ($past(job_running)) begin
        assert (job_cycles == $past(job_cycles) + 32'(($past(job_cycles) != COUNT_MAX) && !$past(job_done && !flush)));
        if ($past(job_cycles) == COUNT_MAX) assert (job_cycles == COUNT_MAX);
      end else begin
        assert (job_cycles == $past(job_cycles));
      end

      // The completion entry carries the count as it stood when the job ended
      if ($past(entry_take)) assert (cpl_req_data[CPL_CYCLES_LSB+:32] == $past(job_cycles));
    end
  end
`endif
`endif

endmodule
