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
    input logic [180+4*AXI_ADDR_W-1:0] cfg_bundle,
    input logic [                 1:0] job_state_reg,
    input logic                        cpl_waiting,
    input logic                        fetch_wait_reg,
    input logic                        slot_empty,
    input logic                        halted,
    input logic                        start_go,
    input logic [                31:0] busy_cycles_reg,
    input logic                        busy,
    input logic [                31:0] job_cycles_reg,
    input logic                        cpl_entry_take,
    input logic                        s_axil_awvalid,
    input logic [                11:2] s_axil_awaddr,
    input logic                        s_axil_wvalid,
    input logic [                31:0] s_axil_wdata,
    input logic [                 3:0] s_axil_wstrb,
    input logic                        s_axil_arvalid,
    input logic [                11:2] s_axil_araddr,
    input logic                        reg_wr_valid,
    input logic [                11:2] reg_wr_addr,
    input logic [                31:0] reg_wr_data,
    input logic [                 3:0] reg_wr_strb,
    input logic                        read_fire,
    input logic [                11:2] reg_rd_addr,
    input logic                        enable_reg,
    input logic                        qreset_finish,
    input logic [                 7:0] desc_tail,
    input logic [                 7:0] cpl_tail,
    input logic                        irq,
    input logic [                 2:0] irq_status_reg,
    input logic [                 2:0] irq_enable_reg,
    input logic                        cpl_posted,
    input logic                        cpl_failed
);

  localparam [1:0] JOB_RUN = 2'd1;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam CPL_CYCLES_LSB = 96;
  localparam WAIT_LIMIT = 2;
  localparam OPEN_MAX = 3;

  // Register words and bits as the interface specification lists them
  localparam [11:2] WORD_CTRL = 10'h002;
  localparam [11:2] WORD_IRQ_STATUS = 10'h004;
  localparam [11:2] WORD_IRQ_ENABLE = 10'h005;
  localparam [11:2] WORD_DESC_TAIL = 10'h00B;
  localparam [11:2] WORD_CPL_TAIL = 10'h014;
  localparam CTRL_ENABLE_BIT = 0;
  localparam CTRL_QRESET_BIT = 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset quiets every port
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !desc_req_valid &&
                   !cpl_req_valid && !job_start);

  // AXI4-Lite responses hold until taken
  wire [33:0] r_payload = {s_axil_rdata, s_axil_rresp};

  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(r_payload));

  // Requests hold until taken. A flush may withdraw either, and ENABLE 0 a
  // descriptor fetch.
  wire desc_req_waiting = desc_req_valid && !desc_req_ready;
  wire fetch_open = enable_reg && !flush;
  wire cpl_req_waiting = cpl_req_valid && !cpl_req_ready;
  wire [AXI_ADDR_W+127:0] cpl_request = {cpl_req_addr, cpl_req_data};

  a_desc_req_hold :
  assert property (desc_req_waiting |=> (desc_req_valid && $stable(desc_req_addr)) || !fetch_open);
  a_cpl_req_hold :
  assert property (cpl_req_waiting |=> (cpl_req_valid && $stable(cpl_request)) || flush);

  // One response per request, and at most the current and one prefetched descriptor
  a_desc_rsp_owed :
  assert property (desc_rsp_valid |-> fetch_wait_reg);
  a_desc_one_slot :
  assert property (desc_req_valid |-> slot_empty && !fetch_wait_reg);
  a_cpl_rsp_owed :
  assert property (cpl_rsp_valid |-> cpl_waiting);
  a_cpl_one :
  assert property (cpl_req_valid |-> !cpl_waiting);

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
  assert property (halted |-> !start_go);

  // Register writes. Each takes effect in the cycle it reaches the registers,
  // which the twins below tie to the cycle after its later handshake.
  wire wr_ctrl = reg_wr_valid && reg_wr_addr == WORD_CTRL && reg_wr_strb[0];
  wire wr_irq_status = reg_wr_valid && reg_wr_addr == WORD_IRQ_STATUS && reg_wr_strb[0];
  wire wr_irq_enable = reg_wr_valid && reg_wr_addr == WORD_IRQ_ENABLE && reg_wr_strb[0];
  wire wr_desc_tail = reg_wr_valid && reg_wr_addr == WORD_DESC_TAIL;
  wire wr_cpl_tail = reg_wr_valid && reg_wr_addr == WORD_CPL_TAIL;
  wire qreset_start = wr_ctrl && reg_wr_data[CTRL_QRESET_BIT] && !flush;

  // What each write leaves in the next cycle. A W1C loses to a set in the
  // same cycle, and a tail write while QRESET reads 1 is ignored.
  wire [2:0] irq_cleared = reg_wr_data[2:0] & ~{qreset_finish, cpl_failed, cpl_posted};
  wire [7:0] desc_tail_written = reg_wr_strb[0] ? reg_wr_data[7:0] : desc_tail;
  wire [7:0] cpl_tail_written = reg_wr_strb[0] ? reg_wr_data[7:0] : cpl_tail;
  wire [7:0] desc_tail_kept = qreset_finish ? 8'd0 : desc_tail;
  wire [7:0] cpl_tail_kept = qreset_finish ? 8'd0 : cpl_tail;

  a_enable_write :
  assert property (wr_ctrl |=> enable_reg == $past(reg_wr_data[CTRL_ENABLE_BIT]));
  a_qreset_write :
  assert property (qreset_start |=> flush);
  a_irq_enable_write :
  assert property (wr_irq_enable |=> irq_enable_reg == $past(reg_wr_data[2:0]));
  a_irq_w1c :
  assert property (wr_irq_status |=> (irq_status_reg & $past(irq_cleared)) == 3'd0);
  a_irq_level :
  assert property (irq == |(irq_status_reg & irq_enable_reg));
  a_desc_tail_write :
  assert property (wr_desc_tail && !flush |=> desc_tail == $past(desc_tail_written));
  a_desc_tail_ignored :
  assert property (wr_desc_tail && flush |=> desc_tail == $past(desc_tail_kept));
  a_cpl_tail_write :
  assert property (wr_cpl_tail && !flush |=> cpl_tail == $past(cpl_tail_written));
  a_cpl_tail_ignored :
  assert property (wr_cpl_tail && flush |=> cpl_tail == $past(cpl_tail_kept));

  // A fetch is requested only while ENABLE is 1 and no queue reset runs, so
  // a request not taken by the cycle the ENABLE 0 write takes effect never is
  a_fetch_enabled :
  assert property (desc_req_valid |-> fetch_open);

  // Saturating counters, the concurrent twins of dv/formal/regs_counters.sby.
  // $past reaches back into a one-cycle rst_n pulse, which clears the count,
  // so each property looks only at cycles that follow a cycle out of reset.
  // The expected next counts are formed here and sampled with $past.
  wire job_running = job_state_reg == JOB_RUN;
  wire job_stopped = !job_running && !start_go;
  wire job_counting = job_cycles_reg != COUNT_MAX && !(job_done && !flush);
  wire [31:0] busy_cycles_step = busy_cycles_reg + 32'(busy && busy_cycles_reg != COUNT_MAX);
  wire [31:0] job_cycles_step = job_cycles_reg + 32'(job_counting);
  wire [31:0] cpl_cycles = cpl_req_data[CPL_CYCLES_LSB+:32];

  a_busy_cycles_monotonic :
  assert property (!$past(rst_n) || busy_cycles_reg >= $past(busy_cycles_reg));
  a_busy_cycles_step :
  assert property (!$past(rst_n) || busy_cycles_reg == $past(busy_cycles_step));
  a_job_cycles_start :
  assert property (!$past(rst_n) || !$past(start_go) || job_cycles_reg == 32'd0);
  a_job_cycles_step :
  assert property (!$past(rst_n && job_running) || job_cycles_reg == $past(job_cycles_step));
  a_job_cycles_held :
  assert property (!$past(rst_n && job_stopped) || job_cycles_reg == $past(job_cycles_reg));
  a_cpl_cycles :
  assert property (!$past(rst_n && cpl_entry_take) || cpl_cycles == $past(job_cycles_reg));

  // ---------------------------------------------------------------------------
  // Concurrent twins of the AXI4-Lite proof (dv/formal/regs_axil.sby). Reset
  // quiet and the B and R holds are a_reset_quiet, a_b_hold and a_r_hold above.

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire r_take = s_axil_rvalid && s_axil_rready;

  // Open requests, oldest first, and the accesses already made for them
  logic [2:0] aw_open;
  logic [2:0] w_open;
  logic [2:0] ar_open;
  logic [2:0] wr_done_cnt;
  logic [2:0] rd_done_cnt;
  logic [9:0] aw_addr_q[0:3];
  logic [31:0] w_data_q[0:3];
  logic [3:0] w_strb_q[0:3];
  logic [9:0] ar_addr_q[0:3];
  logic [2:0] b_wait;
  logic [2:0] r_wait;
  wire [2:0] aw_at = aw_open - 3'(b_take);
  wire [2:0] w_at = w_open - 3'(b_take);
  wire [2:0] ar_at = ar_open - 3'(r_take);

  // Writes with both halves taken that have not reached the registers
  wire [2:0] wr_both = (aw_open < w_open) ? aw_open : w_open;
  wire [2:0] wr_owed = wr_both - wr_done_cnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open     <= '0;
      w_open      <= '0;
      ar_open     <= '0;
      wr_done_cnt <= '0;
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
      if (aw_take) aw_addr_q[aw_at[1:0]] <= s_axil_awaddr;
      if (w_take) begin
        w_data_q[w_at[1:0]] <= s_axil_wdata;
        w_strb_q[w_at[1:0]] <= s_axil_wstrb;
      end
      if (r_take) begin
        for (int i = 0; i < OPEN_MAX; i++) ar_addr_q[i] <= ar_addr_q[i+1];
      end
      if (ar_take) ar_addr_q[ar_at[1:0]] <= s_axil_araddr;
      if ((aw_open > wr_done_cnt) && (w_open > wr_done_cnt) && !s_axil_bvalid)
        b_wait <= b_wait + 3'd1;
      else b_wait <= '0;
      if ((ar_open > rd_done_cnt) && !s_axil_rvalid) r_wait <= r_wait + 3'd1;
      else r_wait <= '0;
    end
  end

  // At most three open of each kind, and no response without a request
  a_fv_open :
  assert property ((aw_open <= 3'(OPEN_MAX)) && (w_open <= 3'(OPEN_MAX)) &&
                   (ar_open <= 3'(OPEN_MAX)))
  else $error("gsic_regs: more than three AXI4-Lite requests of one kind open");
  a_fv_b_owed :
  assert property (s_axil_bvalid |-> (aw_open != 3'd0) && (w_open != 3'd0) && (wr_done_cnt != 3'd0))
  else $error("gsic_regs: B response without a write");
  a_fv_r_owed :
  assert property (s_axil_rvalid |-> (ar_open != 3'd0) && (rd_done_cnt != 3'd0))
  else $error("gsic_regs: R response without a read");

  // Each write reaches the registers exactly in the cycle after the later of
  // its AW and W handshakes, whatever BREADY does
  a_fv_wr_next :
  assert property ((wr_owed <= 3'd1) && (reg_wr_valid == (wr_owed == 3'd1)))
  else $error("gsic_regs: write not performed in the cycle after its handshakes");

  // Each access reaches the registers once, with its own address and data
  a_fv_wr_once :
  assert property ((wr_done_cnt <= aw_open) && (wr_done_cnt <= w_open))
  else $error("gsic_regs: register write without its request");
  a_fv_wr_match :
  assert property (reg_wr_valid |-> (aw_open > wr_done_cnt) && (w_open > wr_done_cnt) &&
                   (reg_wr_addr == aw_addr_q[wr_done_cnt[1:0]]) &&
                   (reg_wr_data == w_data_q[wr_done_cnt[1:0]]) &&
                   (reg_wr_strb == w_strb_q[wr_done_cnt[1:0]]))
  else $error("gsic_regs: register write does not match its request");
  a_fv_rd_once :
  assert property (rd_done_cnt <= ar_open)
  else $error("gsic_regs: register read without its request");
  a_fv_rd_match :
  assert property (read_fire |-> (ar_open > rd_done_cnt) &&
                   (reg_rd_addr == ar_addr_q[rd_done_cnt[1:0]]))
  else $error("gsic_regs: register read does not match its request");

  // Progress and response codes
  a_fv_b_wait :
  assert property (b_wait <= 3'(WAIT_LIMIT))
  else $error("gsic_regs: write response late");
  a_fv_r_wait :
  assert property (r_wait <= 3'(WAIT_LIMIT))
  else $error("gsic_regs: read response late");
  a_fv_okay :
  assert property ((s_axil_bresp == 2'b00) && (s_axil_rresp == 2'b00))
  else $error("gsic_regs: response other than OKAY");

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
      cfg_prior_addr,
      cfg_prior_exp,
      cfg_rd_lead
    }),
    .job_state_reg(job_state_reg),
    .cpl_waiting(cpl_waiting),
    .fetch_wait_reg(fetch_wait_reg),
    .slot_empty(slot_empty),
    .halted(halted),
    .start_go(start_go),
    .busy_cycles_reg(busy_cycles_reg),
    .busy(busy),
    .job_cycles_reg(job_cycles_reg),
    .cpl_entry_take(cpl_entry_take),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awaddr(s_axil_awaddr[11:2]),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_araddr(s_axil_araddr[11:2]),
    .reg_wr_valid(reg_wr_valid),
    .reg_wr_addr(reg_wr_addr),
    .reg_wr_data(reg_wr_data),
    .reg_wr_strb(reg_wr_strb),
    .read_fire(u_axil.read_fire),
    .reg_rd_addr(reg_rd_addr),
    .enable_reg(enable_reg),
    .qreset_finish(qreset_finish),
    .desc_tail(desc_tail),
    .cpl_tail(u_cpl.cpl_tail),
    .irq(irq),
    .irq_status_reg(u_cpl.irq_status_reg),
    .irq_enable_reg(u_cpl.irq_enable_reg),
    .cpl_posted(u_cpl.cpl_posted),
    .cpl_failed(u_cpl.cpl_failed)
);

