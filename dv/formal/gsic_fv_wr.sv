// Formal harness for the write bursts of gsic_wr at a 16-bit address.
//
// The LLR stream, the completion requests, flush and the AXI slave are free
// within their protocols: jobs run one at a time, a completion is requested
// only between jobs, and B answers only a burst whose AW and last W beat have
// both been seen. The harness lines up each W burst with its AW in order.
module gsic_fv_wr (
    input logic          clk,
    input logic          flush,
    input logic          start_in,
    input logic [  15:0] cfg_llr_addr,
    input logic          llr_valid,
    input logic [  63:0] llr_data,
    input logic [   3:0] llr_bytes,
    input logic          end_in,
    input logic          cpl_req_valid,
    input logic [  15:0] cpl_req_addr,
    input logic [ 127:0] cpl_req_data,
    input logic          m_axi_awready,
    input logic          m_axi_wready,
    input logic          b_in,
    input logic [   1:0] m_axi_bresp,
    input logic          pick
);

  localparam AXI_ADDR_W = 16;
  localparam AQ_DEPTH = 8;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire m_axi_awvalid;
  wire [3:0] m_axi_awid;
  wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  wire [1023:0] m_axi_wdata;
  wire [127:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid;
  wire m_axi_bready;
  wire wr_idle;
  wire llr_ready;
  wire wr_done;
  wire wr_err;
  wire cpl_req_ready;
  wire cpl_rsp_valid;
  wire cpl_rsp_err;
  wire [1:0] cpl_rsp_resp;

  // Jobs and completions, one at a time
  logic job_on;
  logic ended;
  logic cpl_open;
  wire job_start = rst_n && !flush && start_in && !job_on && !cpl_open;
  wire llr_end = job_on && !ended && end_in && !llr_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      job_on   <= 1'b0;
      ended    <= 1'b0;
      cpl_open <= 1'b0;
    end else begin
      if (job_start) begin
        job_on <= 1'b1;
        ended  <= 1'b0;
      end
      if (llr_end) ended <= 1'b1;
      if (wr_done) job_on <= 1'b0;
      if (cpl_req_valid && cpl_req_ready) cpl_open <= 1'b1;
      if (cpl_rsp_valid) cpl_open <= 1'b0;
    end
  end

  gsic_wr #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (m_axi_bresp),
      .flush        (flush),
      .wr_idle      (wr_idle),
      .job_start    (job_start),
      .cfg_llr_addr (cfg_llr_addr),
      .llr_valid    (llr_valid),
      .llr_ready    (llr_ready),
      .llr_data     (llr_data),
      .llr_bytes    (llr_bytes),
      .llr_end      (llr_end),
      .wr_done      (wr_done),
      .wr_err       (wr_err),
      .cpl_req_valid(cpl_req_valid),
      .cpl_req_ready(cpl_req_ready),
      .cpl_req_addr (cpl_req_addr),
      .cpl_req_data (cpl_req_data),
      .cpl_rsp_valid(cpl_rsp_valid),
      .cpl_rsp_err  (cpl_rsp_err),
      .cpl_rsp_resp (cpl_rsp_resp)
  );

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  // W bursts are matched to AWs in order. aw_open counts AWs whose W burst
  // has not ended, w_ahead marks a W burst that ended before its AW, and one
  // AW picked by the solver is followed until its own W burst.
  logic [3:0] aw_open;
  logic w_ahead;
  logic [1:0] w_ahead_len;
  logic [1:0] w_beat;
  logic armed;
  logic [1:0] tracked_len;
  logic [3:0] tracked_ahead;
  wire w_end = w_take && m_axi_wlast;
  wire aw_match = aw_take && w_ahead;
  wire w_same = w_end && aw_take && !w_ahead && (aw_open == 4'd0);
  wire w_close = w_end && (aw_open != 4'd0);
  wire aw_queue = aw_take && !w_ahead && !w_same;
  wire pick_ok = aw_queue && pick && !armed;
  wire tracked_w = armed && (tracked_ahead == 4'd0);

  // B may answer a burst once its AW and last W beat have both passed
  logic [3:0] bursts_done;
  always_comb m_axi_bvalid = b_in && (bursts_done != 4'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open     <= '0;
      w_ahead     <= 1'b0;
      w_beat      <= '0;
      armed       <= 1'b0;
      bursts_done <= '0;
    end else begin
      if (w_take) w_beat <= m_axi_wlast ? 2'd0 : w_beat + 2'd1;
      bursts_done <= bursts_done + 4'(aw_match) + 4'(w_close) + 4'(w_same) - 4'(b_take);
      aw_open <= aw_open + 4'(aw_queue) - 4'(w_close);
      if (aw_match) w_ahead <= 1'b0;
      if (w_end && !w_close && !w_same) begin
        w_ahead     <= 1'b1;
        w_ahead_len <= w_beat;
      end

      if (pick_ok) begin
        armed         <= 1'b1;
        tracked_len   <= m_axi_awlen[1:0];
        tracked_ahead <= aw_open - 4'(w_close);
      end else if (armed && w_close) begin
        if (tracked_ahead == 4'd0) armed <= 1'b0;
        else tracked_ahead <= tracked_ahead - 4'd1;
      end
    end
  end

`ifdef FORMAL
  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // Environment: byte transfers of 1 to 8 bytes held until taken, a 128-byte
  // aligned LLR region, 16-byte aligned completion slots, B held until taken
  always_comb begin
    assume (cfg_llr_addr[6:0] == 7'd0);
    assume (cpl_req_addr[3:0] == 4'd0);
    if (llr_valid) assume (job_on && !ended && (llr_bytes >= 4'd1) && (llr_bytes <= 4'd8));
    if (cpl_req_valid) assume (!job_on && !cpl_open);
  end

  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n && !flush) && !flush) begin
      if ($past(llr_valid && !llr_ready)) begin
        assume (llr_valid && (llr_bytes == $past(llr_bytes)) && (llr_data == $past(llr_data)));
      end
      if ($past(cpl_req_valid && !cpl_req_ready)) begin
        assume (cpl_req_valid && (cpl_req_addr == $past(cpl_req_addr)));
      end
      if ($past(job_on)) assume (cfg_llr_addr == $past(cfg_llr_addr));
    end
    if (past_valid && $past(m_axi_bvalid && !m_axi_bready)) begin
      assume (m_axi_bvalid && (m_axi_bresp == $past(m_axi_bresp)));
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n) && rst_n) begin
      if ($past(m_axi_awvalid && !m_axi_awready)) begin
        assert (m_axi_awvalid && (m_axi_awaddr == $past(m_axi_awaddr)) && (m_axi_awlen == $past(m_axi_awlen)));
      end
      if ($past(m_axi_wvalid && !m_axi_wready)) begin
        assert (m_axi_wvalid && (m_axi_wlast == $past(m_axi_wlast)) && (m_axi_wstrb == $past(m_axi_wstrb)));
      end
    end
  end

`ifndef FV_PROPERTIES_ONLY
  // Induction invariants: the harness records against the AW register,
  // the W and B queues and the W beat counter of gsic_wr
  // W queue entries are {completion, AWLEN}, with LLR bursts of 1 or 2 beats
  wire aw_loaded = u_wr.awvalid_reg;
  wire [1:0] aw_len_reg = {1'b0, u_wr.awlen_reg};
  wire [3:0] wq_count = u_wr.u_w_queue.count_reg;
  wire [2:0] wq_rd = u_wr.u_w_queue.rd_ptr_reg;
  wire [2:0] wq_wr = u_wr.u_w_queue.wr_ptr_reg;
  wire [3:0] bq_count = u_wr.u_b_queue.count_reg;
  wire [2:0] bq_rd = u_wr.u_b_queue.rd_ptr_reg;
  wire [2:0] bq_wr = u_wr.u_b_queue.wr_ptr_reg;
  wire [1:0] wq_head_entry = u_wr.u_w_queue.store[wq_rd];
  wire [1:0] wq_tail_entry = u_wr.u_w_queue.store[wq_wr-3'd1];
  wire [1:0] wq_tracked_entry = u_wr.u_w_queue.store[wq_rd+tracked_ahead[2:0]];
  wire [2:0] wq_head = {wq_head_entry[1], 1'b0, wq_head_entry[0]};
  wire [2:0] wq_tail = {wq_tail_entry[1], 1'b0, wq_tail_entry[0]};
  wire [2:0] wq_tracked = {wq_tracked_entry[1], 1'b0, wq_tracked_entry[0]};
  wire [2:0] held = u_wr.held_reg;
  wire [1:0] send_slot = u_wr.send_slot_reg;
  wire [1:0] fill_slot = u_wr.fill_slot_reg;

  // Completion entries in the B queue, and whether each W queue entry
  // agrees with the B queue entry of the same burst
  logic [3:0] bq_cpl;
  logic queues_agree;
  always_comb begin
    bq_cpl       = '0;
    queues_agree = 1'b1;
    for (int e = 0; e < 8; e++) begin
      if ((e < bq_count) && u_wr.u_b_queue.store[bq_rd+3'(e)][0]) bq_cpl = bq_cpl + 4'd1;
      if ((e < wq_count) && (u_wr.u_w_queue.store[wq_rd+3'(e)][1] !=
                             u_wr.u_b_queue.store[bq_rd+bursts_done[2:0]+3'(e)][0])) begin
        queues_agree = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // At most one completion in flight
      assert (bq_cpl == 4'(u_wr.cpl_busy_reg));
      assert (queues_agree);

      // The beat buffer holds at most its four slots, and the slot being
      // filled is free
      assert (held <= 3'd4);
      assert (held[1:0] == fill_slot - send_slot);
      if (u_wr.fill_reg != 7'd0) assert (held != 3'd4);
      assert (wq_count <= 4'd8);
      assert (wq_count[2:0] == wq_wr - wq_rd);
      assert (bq_count <= 4'd8);
      assert (bq_count[2:0] == bq_wr - bq_rd);
      assert (bursts_done <= 4'd8);
      assert (5'(bq_count) == 5'(wq_count) + 5'(bursts_done) + 5'(w_ahead));
      assert (w_beat == u_wr.wbeat_reg);
      if (wq_count == 4'd0) assert (w_beat == 2'd0);
      else assert (w_beat <= wq_head[1:0]);
      if (w_ahead) begin
        assert (aw_loaded && (wq_count == 4'd0) && (w_ahead_len == aw_len_reg));
      end else begin
        assert (5'(aw_open) + 5'(aw_loaded) == 5'(wq_count));
        if (aw_loaded) assert (wq_tail[1:0] == aw_len_reg);
      end
      if (armed) begin
        assert (tracked_ahead < aw_open);
        assert (wq_tracked[1:0] == tracked_len);
      end
      if (aw_loaded) assert ({1'b0, u_wr.awaddr_reg[7]} + aw_len_reg <= 2'd1);
    end
  end

`endif

  always_comb begin
    if (rst_n) begin
      // Burst shape: 1 to 4 beats of 128 bytes, INCR, inside one 4 KB page
      if (m_axi_awvalid) begin
        assert (m_axi_awlen <= 8'd3);
        assert ((m_axi_awsize == 3'd7) && (m_axi_awburst == 2'b01) && (m_axi_awid == 4'd0));
        assert ({1'b0, m_axi_awaddr[11:7]} + {4'd0, m_axi_awlen[1:0]} <= 6'd31);
        assert ((m_axi_awaddr[6:0] == 7'd0) || ((m_axi_awaddr[3:0] == 4'd0) && (m_axi_awlen == 8'd0)));
      end

      // Each W burst has exactly the length of its AW, WLAST on the last beat
      if (w_take && tracked_w) begin
        if (m_axi_wlast) assert (w_beat == tracked_len);
        else assert (w_beat < tracked_len);
      end
      if (w_same) assert (w_beat == m_axi_awlen[1:0]);
      if (aw_match) assert (w_ahead_len == m_axi_awlen[1:0]);
      // A W burst runs ahead of its AW by at most one burst
      if (w_end && !w_close && !w_same) assert (!w_ahead);
      assert (aw_open <= 4'd8);
      if (w_ahead) assert (aw_open == 4'd0);
    end
  end
`endif

endmodule
