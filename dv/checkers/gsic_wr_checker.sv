// Bound assertions for gsic_wr.
module gsic_wr_checker #(
    parameter AXI_ADDR_W = 40
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [        1023:0] m_axi_wdata,
    input logic [         127:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bready,
    input logic                  flush,
    input logic                  wr_idle,
    input logic                  llr_valid,
    input logic                  llr_ready,
    input logic [          63:0] llr_data,
    input logic [           3:0] llr_bytes,
    input logic                  wr_done,
    input logic                  cpl_req_ready,
    input logic                  cpl_rsp_valid,
    input logic                  beat_complete,
    input logic                  buffer_push,
    input logic                  beat_out_valid,
    input logic [           2:0] held_reg,
    input logic [           1:0] fill_slot_reg,
    input logic [           1:0] send_slot_reg,
    input logic [           6:0] fill_reg,
    input logic                  wq_in_valid,
    input logic                  wq_in_ready,
    input logic                  wq_out_valid,
    input logic [           3:0] wq_count,
    input logic                  bq_in_ready,
    input logic [           3:0] bq_count,
    input logic                  w_is_cpl,
    input logic [           2:0] pend_reg,
    input logic [           3:0] llr_out_reg,
    input logic                  cpl_busy_reg,
    input logic                  head_valid_reg,
    input logic                  skid_valid_reg,
    input logic [          63:0] head_data_reg,
    input logic [           3:0] head_bytes_reg,
    input logic                  pack_take,
    input logic                  ending_reg,
    input logic                  ended_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A burst presented in a cycle that does not continue a stalled one
  logic aw_held;
  always_ff @(posedge clk) aw_held <= rst_n && m_axi_awvalid && !m_axi_awready;
  wire aw_new = m_axi_awvalid && !aw_held;

  // Reset quiets every port
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
                   !llr_ready && !cpl_req_ready);

  // Handshakes hold
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Burst shape: on a beat, or one beat on an entry, inside one 4 KB page
  a_aw_shape :
  assert property (m_axi_awvalid |-> (m_axi_awaddr[6:0] == 7'd0 ||
                   (m_axi_awaddr[3:0] == 4'd0 && m_axi_awlen == 8'd0)) && (m_axi_awlen <= 8'd3) &&
                   ({1'b0, m_axi_awaddr[11:7]} + m_axi_awlen[5:0] <= 6'd31));

  // A burst never needs more beats than the buffer holds: at most two,
  // inside one 256-byte block
  a_aw_block :
  assert property (m_axi_awvalid |-> 9'(m_axi_awaddr[7]) + 9'(m_axi_awlen) <= 9'd1);

  // Flush stops new bursts and new inputs
  a_flush_no_new_aw :
  assert property (aw_new |-> !$past(flush));
  a_flush_no_input :
  assert property (flush |-> !llr_ready && !cpl_req_ready);

  // The beat buffer never overflows. The packers write only the slot being
  // filled and, for the bytes past a completed beat, the slot after it, and
  // both must be free.
  wire [7:0] fill_sum = {1'b0, fill_reg} + 8'(head_bytes_reg);
  a_buffer_bound :
  assert property (held_reg <= 3'd4);
  a_buffer_room :
  assert property (buffer_push |-> held_reg != 3'd4);
  a_buffer_fill_free :
  assert property (pack_take || fill_reg != 7'd0 |-> held_reg != 3'd4);
  a_buffer_spill_free :
  assert property (pack_take && fill_sum > 8'd128 |-> held_reg <= 3'd2);
  a_buffer_complete :
  assert property (beat_complete |-> pack_take && fill_sum >= 8'd128);
  a_buffer_slots :
  assert property (fill_slot_reg - send_slot_reg == held_reg[1:0]);

  // Queues never overflow and W data is always present
  a_w_queue_room :
  assert property (wq_in_valid |-> wq_in_ready && bq_in_ready);
  a_w_within_b :
  assert property (wq_count <= bq_count);
  a_w_data_ready :
  assert property (wq_out_valid && !w_is_cpl |-> beat_out_valid);
  a_pending_held :
  assert property (pend_reg <= held_reg);
  a_llr_within_b :
  assert property (llr_out_reg <= bq_count);

  // Input skid buffer against a queue of the transfers taken at the port.
  // The packers must take them in order, each once, until a flush.
  typedef logic [67:0] transfer_t;
  transfer_t taken_q[3];
  logic [1:0] taken_count;
  wire llr_take = llr_valid && llr_ready;
  wire [1:0] stage_count = 2'(head_valid_reg) + 2'(skid_valid_reg);
  wire [1:0] push_index = taken_count - 2'(pack_take);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      taken_count <= '0;
    end else begin
      if (pack_take) begin
        taken_q[0] <= taken_q[1];
        taken_q[1] <= taken_q[2];
      end
      if (llr_take && push_index != 2'd3) taken_q[push_index] <= {llr_bytes, llr_data};
      taken_count <= taken_count + 2'(llr_take) - 2'(pack_take);
    end
  end

  a_stage_in_order :
  assert property (pack_take |-> taken_count != 2'd0 && {head_bytes_reg, head_data_reg} == taken_q[0]);
  a_stage_count :
  assert property (stage_count == taken_count);
  a_stage_head_first :
  assert property (skid_valid_reg |-> head_valid_reg);
  a_stage_head_hold :
  assert property (head_valid_reg && !pack_take && !flush |=> head_valid_reg && $stable(
      head_data_reg
  ) && $stable(
      head_bytes_reg
  ));

  // Ready is high exactly when the skid entry is free and the job has not
  // ended, so it follows from flops alone and the stage runs at full rate
  a_stage_ready :
  assert property (llr_ready == (!flush && !skid_valid_reg && !ending_reg && !ended_reg));

  // The job ends only after the stage has drained into the packers
  a_stage_empty_at_end :
  assert property (ended_reg |-> !head_valid_reg);

  // Done and idle only with nothing owed
  a_done_clean :
  assert property (wr_done |-> llr_out_reg == 4'd0 && pend_reg == 3'd0);
  a_idle_clean :
  assert property (wr_idle |-> bq_count == 4'd0 && wq_count == 4'd0 && !m_axi_awvalid);
  a_cpl_rsp_owed :
  assert property (cpl_rsp_valid |-> $past(cpl_busy_reg) && !cpl_busy_reg);

endmodule

bind gsic_wr gsic_wr_checker #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_wr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bready  (m_axi_bready),
    .flush         (flush),
    .wr_idle       (wr_idle),
    .llr_valid     (llr_valid),
    .llr_ready     (llr_ready),
    .llr_data      (llr_data),
    .llr_bytes     (llr_bytes),
    .wr_done       (wr_done),
    .cpl_req_ready (cpl_req_ready),
    .cpl_rsp_valid (cpl_rsp_valid),
    .beat_complete (beat_complete),
    .buffer_push   (buffer_push),
    .beat_out_valid(beat_out_valid),
    .held_reg      (held_reg),
    .fill_slot_reg (fill_slot_reg),
    .send_slot_reg (send_slot_reg),
    .fill_reg      (fill_reg),
    .wq_in_valid   (wq_in_valid),
    .wq_in_ready   (wq_in_ready),
    .wq_out_valid  (wq_out_valid),
    .wq_count      (wq_count),
    .bq_in_ready   (bq_in_ready),
    .bq_count      (bq_count),
    .w_is_cpl      (w_is_cpl),
    .pend_reg      (pend_reg),
    .llr_out_reg   (llr_out_reg),
    .cpl_busy_reg  (cpl_busy_reg),
    .head_valid_reg(head_valid_reg),
    .skid_valid_reg(skid_valid_reg),
    .head_data_reg (head_data_reg),
    .head_bytes_reg(head_bytes_reg),
    .pack_take     (pack_take),
    .ending_reg    (ending_reg),
    .ended_reg     (ended_reg)
);

// ---------------------------------------------------------------------------
// Concurrent twins of the write-burst proof (dv/formal/wr_burst.sby). The
// burst shape and the AW and W holds are a_aw_shape, a_aw_hold and a_w_hold
// above. Here one AW, picked at random, is followed to its own W burst.
// The formal twins bind beside gsic_wr_checker and share this file
/* verilator lint_off DECLFILENAME */
module gsic_wr_formal_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic [3:0] m_axi_awid,
    input logic [1:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_wlast
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire w_end = w_take && m_axi_wlast;

  // AWs whose W burst has not ended, a W burst ahead of its AW, the tracked AW
  logic [3:0] aw_open;
  logic w_ahead;
  logic [1:0] w_ahead_len;
  logic [1:0] w_beat;
  logic armed;
  logic [1:0] tracked_len;
  logic [3:0] tracked_ahead;
  wire aw_match = aw_take && w_ahead;
  wire w_same = w_end && aw_take && !w_ahead && (aw_open == 4'd0);
  wire w_close = w_end && (aw_open != 4'd0);
  wire aw_queue = aw_take && !w_ahead && !w_same;
  wire tracked_w = armed && (tracked_ahead == 4'd0);

  // The pick comes from a private LFSR so that the testbench's random
  // stream is the same with and without this checker
  logic [15:0] lfsr;
  always_ff @(posedge clk) begin
    if (!rst_n) lfsr <= 16'hACE1;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_ahead <= 1'b0;
      w_beat  <= '0;
      armed   <= 1'b0;
    end else begin
      if (w_take) w_beat <= m_axi_wlast ? 2'd0 : w_beat + 2'd1;
      aw_open <= aw_open + 4'(aw_queue) - 4'(w_close);
      if (aw_match) w_ahead <= 1'b0;
      if (w_end && !w_close && !w_same) begin
        w_ahead     <= 1'b1;
        w_ahead_len <= w_beat;
      end
      if (aw_queue && !armed && (lfsr[1:0] == 2'd0)) begin
        armed         <= 1'b1;
        tracked_len   <= m_axi_awlen[1:0];
        tracked_ahead <= aw_open - 4'(w_close);
      end else if (armed && w_close) begin
        if (tracked_ahead == 4'd0) armed <= 1'b0;
        else tracked_ahead <= tracked_ahead - 4'd1;
      end
    end
  end

  // Each W burst has exactly its AW's length, WLAST on the last beat
  a_fv_w_len :
  assert property (w_take && tracked_w |-> (m_axi_wlast ? (w_beat == tracked_len) : (w_beat < tracked_len)))
  else $error("gsic_wr: W burst length differs from its AW");
  a_fv_w_same :
  assert property (w_same |-> w_beat == m_axi_awlen[1:0])
  else $error("gsic_wr: W burst length differs from its AW");
  a_fv_w_ahead :
  assert property (aw_match |-> w_ahead_len == m_axi_awlen[1:0])
  else $error("gsic_wr: W burst ahead of its AW has the wrong length");
  a_fv_w_ahead_one :
  assert property (w_end && !w_close && !w_same |-> !w_ahead)
  else $error("gsic_wr: W runs more than one burst ahead of AW");
  a_fv_aw_open :
  assert property (aw_open <= 4'd8)
  else $error("gsic_wr: more than eight bursts owe W data");
  a_fv_w_ahead_alone :
  assert property (w_ahead |-> aw_open == 4'd0)
  else $error("gsic_wr: W burst ahead of its AW while other AWs owe W data");

  // Every AW is an INCR burst of full 128-byte beats on ID 0
  a_fv_aw_fixed :
  assert property (m_axi_awvalid |-> (m_axi_awsize == 3'd7) && (m_axi_awburst == 2'b01) &&
                   (m_axi_awid == 4'd0))
  else
    $error("gsic_wr: AW with size %0d, burst %0d, ID %0d", m_axi_awsize, m_axi_awburst, m_axi_awid);

endmodule

bind gsic_wr gsic_wr_formal_checker u_wr_formal_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awlen  (m_axi_awlen[1:0]),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wlast  (m_axi_wlast)
);
