// Bound assertions for gsic_rd
module gsic_rd_checker #(
    parameter int AXI_ADDR_W = 40,
    parameter int NUM_ANT = 64
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // AXI read channels
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [           3:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [           3:0] m_axi_rid,
    input logic                  m_axi_rlast,

    // Unit ports
    input logic                  desc_req_valid,
    input logic                  desc_req_ready,
    input logic [AXI_ADDR_W-1:0] desc_req_addr,
    input logic                  desc_rsp_valid,
    input logic                  job_start,
    input logic [           1:0] cfg_ant,
    input logic [           4:0] cfg_layers,
    input logic [          15:0] cfg_rd_lead,
    input logic [           1:0] h_bank_free,
    input logic                  h_fill_start,
    input logic                  h_fill_bank,
    input logic                  h_wr_valid,
    input logic                  h_wr_bank,
    input logic [           3:0] h_wr_col,
    input logic                  h_land_valid,
    input logic                  h_land_bank,
    input logic                  y_valid,
    input logic                  y_cut,
    input logic                  y_ready,
    input logic [NUM_ANT*32-1:0] y_data,
    input logic                  rd_cut_valid,
    input logic [          15:0] rd_cut_re,
    input logic                  rd_done,
    input logic                  rd_idle,
    input logic [           3:0] cfg_op,
    input logic                  pb_valid,
    input logic                  pb_ready,
    input logic [        1023:0] pb_data,
    input logic                  est_valid,
    input logic                  est_ready,
    input logic [        1023:0] est_data,
    input logic                  est_first,
    input logic [           6:0] est_offset,
    input logic [           1:0] vbar_free,
    input logic                  est_fill_start,
    input logic                  est_fill_set,

    // Internal state
    input logic [ 4:0] out_count,
    input logic [ 4:0] job_out,
    input logic [ 1:0] fill_active,
    input logic [ 7:0] win,
    input logic [ 7:0] win_limit,
    input logic        tag_push,
    input logic        tag_push_h,
    input logic        tag_push_y,
    input logic        tag_ready,
    input logic        tag_pop,
    input logic        tag_valid,
    input logic [ 4:0] tag_count,
    input logic        r0_valid,
    input logic        take,
    input logic        beat_last,
    input logic        cur_h,
    input logic        cur_y,
    input logic        h_first,
    input logic        h_two,
    input logic        h_second,
    input logic        ret_valid,
    input logic        ybuf_room,
    input logic        ybuf_wr,
    input logic        ram_read,
    input logic [ 4:0] land_count,
    input logic [ 2:0] beat_count,
    input logic [15:0] out_re,
    input logic        ant16,
    input logic        ant32,

    // Prior stream
    input logic       tag_push_p,
    input logic       pb_reserve,
    input logic [2:0] pb_reserve_beats,
    input logic [3:0] pb_free,
    input logic [3:0] pb_reserved,
    input logic [3:0] pb_held,

    // Estimate read
    input logic                  tag_push_e,
    input logic [          15:0] tag_in_re,
    input logic                  pick_e,
    input logic [AXI_ADDR_W-1:0] e_addr,
    input logic [           2:0] e_len,
    input logic [           3:0] e_run_left,
    input logic [           2:0] e_free,
    input logic [           2:0] e_reserved,
    input logic [           2:0] e_held,
    input logic                  e_write,
    input logic                  e_drop
);

  import gsic_tb_pkg::fail;

  localparam int MAX_OUTSTANDING = 16;
  localparam int LAND_DEPTH = 24;
  localparam int OUT_DEPTH = 4;
  localparam int BURST_MAX_UNITS = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AR channel
  wire [AXI_ADDR_W+7:0] ar_request = {m_axi_araddr, m_axi_arlen};

  ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(ar_request))
  else fail("gsic_rd: AR dropped or changed before it was accepted");

  ar_shape :
  assert property (
      m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arsize == 3'd7 && m_axi_arburst == 2'b01 &&
      m_axi_arlen <= 8'd3 && m_axi_araddr[6:0] == '0 &&
      ({1'b0, m_axi_araddr[11:7]} + m_axi_arlen[5:0] <= 6'd31))
  else fail("gsic_rd: AR with a bad ID, size, burst, length, alignment or a 4 KB crossing");

  // A valid that follows a free AR channel is a new request
  wire ar_free = !m_axi_arvalid || m_axi_arready;

  ar_none_in_flush :
  assert property (flush |=> !(m_axi_arvalid && $past(ar_free)))
  else fail("gsic_rd: new AR during flush");

  outstanding_limit :
  assert property (int'(out_count) <= MAX_OUTSTANDING)
  else fail("gsic_rd: more than 16 bursts outstanding");

  // R channel
  r_expected :
  assert property (m_axi_rvalid |-> out_count != 0)
  else fail("gsic_rd: R beat with no burst outstanding");

  r_id :
  assert property (m_axi_rvalid |-> m_axi_rid == '0)
  else fail("gsic_rd: R beat with a nonzero ID");

  // RLAST must match the length kept in the tag
  logic r0_last;
  always_ff @(posedge clk) if (m_axi_rvalid && m_axi_rready) r0_last <= m_axi_rlast;

  r_last_matches_tag :
  assert property (take |-> beat_last == r0_last)
  else fail("gsic_rd: RLAST disagrees with the burst length in the tag");

  r_has_tag :
  assert property (m_axi_rvalid |-> tag_valid)
  else fail("gsic_rd: R beat with no tag at the head of the tag FIFO");

  // Kind of the beat on R, from the tags in issue order, since R returns in
  // order on one ID
  typedef enum logic [2:0] {
    KIND_DESC,
    KIND_H,
    KIND_Y,
    KIND_P,
    KIND_E
  } kind_t;

  kind_t burst_kind[$];
  kind_t r_kind;

  always_comb begin
    r_kind = KIND_DESC;
    if (burst_kind.size() != 0) r_kind = burst_kind[0];
  end

  // Descriptor, prior and estimate beats had their room reserved when their
  // burst was issued, so each is taken in the first cycle it is on R
  desc_never_refused :
  assert property (m_axi_rvalid && burst_kind.size() != 0 && r_kind == KIND_DESC |-> m_axi_rready)
  else fail("gsic_rd: RREADY low for a descriptor beat");

  prior_never_refused :
  assert property (m_axi_rvalid && r_kind == KIND_P |-> m_axi_rready)
  else fail("gsic_rd: RREADY low for a prior beat");

  est_never_refused :
  assert property (m_axi_rvalid && r_kind == KIND_E |-> m_axi_rready)
  else fail("gsic_rd: RREADY low for an estimate beat");

  // A y beat waits only for room in the landing FIFO, and an H beat only for
  // the second column of the 16-antenna H beat landing before it
  r_stall_reason :
  assert property (m_axi_rvalid && !m_axi_rready |->
      (r_kind == KIND_Y && !ybuf_room && !flush) || (r_kind == KIND_H && h_two))
  else fail($sformatf("gsic_rd: RREADY low for a beat of kind %s with room for it", r_kind.name()));

  // Every beat taken lands in the next cycle, and the two column writes of a
  // 16-antenna H beat never meet the next H beat's first
  r_lands_next :
  assert property (m_axi_rvalid && m_axi_rready |=> take)
  else fail("gsic_rd: R beat taken and not landed in the next cycle");

  h_writes_apart :
  assert property (!(h_first && h_second))
  else fail("gsic_rd: H beat landed while the second column of the one before was due");

  // RREADY low only while the array stalls, or for the second column of a
  // 16-antenna H beat. We call it a stall when the y beats that the array
  // has not taken fill the landing FIFO and at least one more, in the input
  // register or the beat registers. The beats are counted at the ports in
  // half-beats (one 16-antenna RE), by the kind of their burst.
  localparam int STALL_HALVES = 2 * (LAND_DEPTH + 1);
  localparam logic [1:0] ANT_CODE_16 = 2'd0;
  localparam logic [1:0] ANT_CODE_32 = 2'd1;

  int y_waiting;
  int re_halves;

  always_comb begin
    case (cfg_ant)
      ANT_CODE_16: re_halves = 1;
      ANT_CODE_32: re_halves = 2;
      default: re_halves = 4;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_kind.delete();
      y_waiting <= 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && burst_kind.size() != 0)
        void'(burst_kind.pop_front());
      if (tag_push)
        burst_kind.push_back(
            tag_push_h ? KIND_H : tag_push_y ? KIND_Y : tag_push_p ? KIND_P :
            tag_push_e ? KIND_E : KIND_DESC);
      if (flush || job_start) y_waiting <= 0;
      else
        y_waiting <= y_waiting + (m_axi_rvalid && m_axi_rready && r_kind == KIND_Y ? 2 : 0) -
            (y_valid && y_ready ? re_halves : 0);
    end
  end

  r_ready_unless_stalled :
  assert property (
      m_axi_rvalid && !m_axi_rready |-> y_waiting >= STALL_HALVES || (r_kind == KIND_H && h_two))
  else
    fail($sformatf(
         "gsic_rd: R held off with %0d y half-beats held, below %0d", y_waiting, STALL_HALVES));

  // Tag FIFO
  tag_no_overflow :
  assert property (tag_push |-> tag_ready)
  else fail("gsic_rd: tag FIFO overflow");

  tag_no_underflow :
  assert property (tag_pop |-> tag_valid)
  else fail("gsic_rd: tag FIFO underflow");

  // A tag leaves the FIFO with its burst's last R beat, which lands in the
  // next cycle, and the burst retires in the cycle after that
  tag_per_burst :
  assert property (out_count == tag_count + {4'd0, r0_valid && beat_last} + {4'd0, ret_valid})
  else fail("gsic_rd: tag count differs from the outstanding bursts");

  // Landing FIFO and beat registers
  land_no_overflow :
  assert property (ybuf_wr |-> int'(land_count) < LAND_DEPTH)
  else fail("gsic_rd: landing FIFO overflow");

  land_no_underflow :
  assert property (ram_read |-> land_count != 0)
  else fail("gsic_rd: landing FIFO read while empty");

  land_bound :
  assert property (int'(land_count) <= LAND_DEPTH)
  else fail("gsic_rd: landing FIFO count past its depth");

  beat_regs_bound :
  assert property (int'(beat_count) <= OUT_DEPTH)
  else fail("gsic_rd: output beat count past its depth");

  // y stream
  y_held :
  assert property (disable iff (!rst_n || flush) y_valid && !y_ready |=> y_valid && $stable(y_data))
  else fail("gsic_rd: y RE dropped or changed before it was accepted");

  y_before_cut :
  assert property (y_valid |-> !(rd_cut_valid && out_re >= rd_cut_re))
  else fail("gsic_rd: y RE offered at or past the cut");

  // y_valid and y_cut are flops loaded with the next cycle's counts and cut.
  // Each must equal what the beat registers and the cut of its own cycle
  // give, so no RE waits an extra cycle for its flag.
  wire have_re = (ant16 || ant32) ? (beat_count != 3'd0) : (beat_count > 3'd1);
  wire past_cut = rd_cut_valid && (out_re >= rd_cut_re);

  y_valid_in_step :
  assert property (y_valid == (have_re && !past_cut && !flush))
  else fail($sformatf("gsic_rd: y_valid %0d with %0d beats held", y_valid, beat_count));

  y_cut_in_step :
  assert property (y_cut == (past_cut && !flush))
  else fail($sformatf("gsic_rd: y_cut %0d at RE %0d, cut %0d", y_cut, out_re, rd_cut_re));

  // The cut carries over into the next cycle within the same job
  wire cut_carried = rd_cut_valid && !job_start && !flush;

  cut_only_lowers :
  assert property (rd_cut_valid && $past(cut_carried) |-> rd_cut_re <= $past(rd_cut_re))
  else fail("gsic_rd: cut moved up within a job");

  cut_not_below_output :
  assert property (rd_cut_valid |-> rd_cut_re >= out_re)
  else fail("gsic_rd: cut fell below an RE already delivered");

  // Window bound, in half-beats. The job's antenna code, layers and lead are
  // kept from job_start, because win still holds the previous job's count in
  // the job_start cycle and cfg_ant already names the next job. After a cut
  // that count stays up (dropped beats are never consumed) until job_start.
  localparam int WINDOW_CAP_UNITS = 128;

  function automatic int lead_window(int halves, int lead, int layers);
    int window = (layers == 0) ? 0 : halves * (lead / layers);
    return (window > WINDOW_CAP_UNITS) ? WINDOW_CAP_UNITS : window;
  endfunction

  int job_re_halves;
  int job_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_re_halves <= 1;
      job_window    <= 0;
    end else if (job_start) begin
      job_re_halves <= re_halves;
      job_window    <= lead_window(re_halves, int'(cfg_rd_lead), int'(cfg_layers));
    end
  end

  window_limit_matches :
  assert property (tag_push && tag_push_y |-> int'(win_limit) == job_window)
  else fail($sformatf("gsic_rd: y window limit %0d, expected %0d", win_limit, job_window));

  // Past the limit by one burst, plus the first beat of a 64-antenna RE that
  // a 4 KB cut left waiting for its second
  int burst_allowance;
  assign burst_allowance = BURST_MAX_UNITS + ((job_re_halves > 2) ? job_re_halves - 2 : 0);

  window_bound :
  assert property (int'(win) <= ((job_window > burst_allowance) ? job_window : burst_allowance))
  else fail($sformatf("gsic_rd: y window above its limit (%0d against %0d)", win, job_window));

  // Descriptor fetch
  // gsic_regs withdraws a request not yet taken when ENABLE goes to 0, and
  // the issue pick reads the request only in the cycle it takes it
  desc_req_held :
  assert property (desc_req_valid && !desc_req_ready |=> !desc_req_valid || $stable(desc_req_addr))
  else fail("gsic_rd: descriptor request changed before it was accepted");

  int desc_open;
  always_ff @(posedge clk) begin
    if (!rst_n) desc_open <= 0;
    else desc_open <= desc_open + int'(desc_req_valid && desc_req_ready) - int'(desc_rsp_valid);
  end

  desc_rsp_requested :
  assert property (desc_rsp_valid |-> desc_open > 0 || (desc_req_valid && desc_req_ready))
  else fail("gsic_rd: descriptor response without a request");

  // H banks: one fill per bank at a time, writes only into a bank being filled
  logic [1:0] filling;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) filling <= '0;
    else begin
      if (h_fill_start) filling[h_fill_bank] <= 1'b1;
      if (h_land_valid) filling[h_land_bank] <= 1'b0;
    end
  end

  logic [1:0] free_prev;
  always_ff @(posedge clk) free_prev <= h_bank_free;

  fill_free_bank :
  assert property (h_fill_start |-> free_prev[h_fill_bank] && !filling[h_fill_bank])
  else fail("gsic_rd: H fill started on a bank that was not free");

  land_filled_bank :
  assert property (disable iff (!rst_n || flush) h_land_valid |-> filling[h_land_bank])
  else fail("gsic_rd: H land on a bank with no fill");

  write_filled_bank :
  assert property (disable iff (!rst_n || flush)
      h_wr_valid |-> filling[h_wr_bank] && {1'b0, h_wr_col} < cfg_layers)
  else fail("gsic_rd: H write to a bank with no fill or past the layers");

  // gsic_rd_land loads its antenna decode at job_start, so in that cycle it
  // still decodes the previous job. No H or y beat may be at the landing
  // register then, and no y RE may be ready to leave the beat registers.
  decode_idle_at_start :
  assert property (
      job_start |-> !(r0_valid && (cur_h || cur_y)) &&
      (beat_count == 0 || (rd_cut_valid && out_re >= rd_cut_re)))
  else fail("gsic_rd: H or y beat in flight at job_start, before the antenna decode is loaded");

  // Job end and idle
  done_drained :
  assert property (rd_done |-> job_out == 0 && fill_active == 2'b00)
  else fail("gsic_rd: rd_done with a job burst or fill outstanding");

  done_cleared :
  assert property (job_start |=> !rd_done)
  else fail("gsic_rd: rd_done still high after job_start");

  idle_drained :
  assert property (rd_idle |-> out_count == 0 && !m_axi_arvalid)
  else fail("gsic_rd: rd_idle with a burst outstanding");

  // Prior buffer: every slot is free, reserved or held, a burst reserves
  // only free slots, and job_start or flush leaves every slot free
  localparam int PRIOR_SLOTS = 12;
  localparam logic [3:0] OP_CODE_SOFT = 4'd2;

  pbuf_slots_add_up :
  assert property (int'(pb_free) + int'(pb_reserved) + int'(pb_held) == PRIOR_SLOTS)
  else
    fail($sformatf(
         "gsic_rd: prior slots %0d free, %0d reserved, %0d held", pb_free, pb_reserved, pb_held));

  pbuf_reserve_free :
  assert property (pb_reserve |-> pb_reserve_beats != 0 && int'(pb_reserve_beats) <= int'(pb_free))
  else fail("gsic_rd: prior burst issued without room for all its beats");

  pbuf_cleared :
  assert property (job_start || flush |=> int'(pb_free) == PRIOR_SLOTS && !pb_valid)
  else fail("gsic_rd: prior buffer not empty after job_start or flush");

  pb_held_until_taken :
  assert property (disable iff (!rst_n || flush || job_start)
      pb_valid && !pb_ready |=> pb_valid && $stable(
      pb_data
  ))
  else fail("gsic_rd: prior beat dropped or changed before it was taken");

  pb_from_buffer :
  assert property (pb_valid |-> pb_held != 0)
  else fail("gsic_rd: prior beat offered from an empty buffer");

  pb_quiet_in_flush :
  assert property (flush || job_start |-> !pb_valid)
  else fail("gsic_rd: prior beat offered during flush or job_start");

  // The prior stream runs only in op SOFT, and rd_done waits for all of it
  logic job_soft;
  always_ff @(posedge clk) begin
    if (!rst_n) job_soft <= 1'b0;
    else if (job_start) job_soft <= (cfg_op == OP_CODE_SOFT);
  end

  prior_only_in_soft :
  assert property (tag_push_p |-> job_soft)
  else fail("gsic_rd: prior burst issued in a SIC or MMSE job");

  done_prior_returned :
  assert property (rd_done |-> pb_reserved == 0)
  else fail("gsic_rd: rd_done with a prior beat still to land");

  // Estimate read: bursts of 1 to 4 beats inside one run and one 4 KB page,
  // issued only into free slots of the 4-beat buffer and never for a PRB at
  // or past the cut
  localparam int EST_SLOTS = 4;
  localparam int PAGE_BEATS = 32;

  est_burst_shape :
  assert property (pick_e |-> e_len != 0 && e_len <= 3'd4 && {1'b0, e_len} <= e_run_left &&
                   int'(e_addr[11:7]) + int'(e_len) <= PAGE_BEATS)
  else
    fail($sformatf(
         "gsic_rd: estimate burst of %0d beats at %h with %0d beats left in its run",
         e_len,
         e_addr,
         e_run_left
         ));

  est_reserve_free :
  assert property (pick_e |-> e_len <= e_free)
  else fail($sformatf("gsic_rd: estimate burst of %0d beats with %0d slots free", e_len, e_free));

  est_slots_add_up :
  assert property (int'(e_free) + int'(e_reserved) + int'(e_held) == EST_SLOTS)
  else
    fail($sformatf(
         "gsic_rd: estimate slots %0d free, %0d reserved, %0d held", e_free, e_reserved, e_held));

  // Beats that return during a flush find the counts held empty
  est_land_reserved :
  assert property (disable iff (!rst_n || flush)
      e_write || e_drop |-> !(e_write && e_drop) && e_reserved != 0)
  else fail("gsic_rd: estimate beat landed or dropped without a reserved slot");

  est_none_past_cut :
  assert property (tag_push_e |-> !(rd_cut_valid && tag_in_re >= rd_cut_re))
  else
    fail($sformatf(
         "gsic_rd: estimate burst for the PRB at RE %0d issued with the cut at RE %0d",
         tag_in_re,
         rd_cut_re
         ));

  // The est port: a beat stays, with its sideband, until gsic_soft takes it
  est_held_until_taken :
  assert property (disable iff (!rst_n || flush || job_start)
      est_valid && !est_ready |=> est_valid && $stable(
      {est_data, est_first, est_offset}
  ))
  else fail("gsic_rd: estimate beat dropped or changed before it was taken");

  est_offset_on_first :
  assert property (est_valid && !est_first |-> est_offset == '0)
  else fail("gsic_rd: estimate offset on a beat that starts no run");

  est_from_buffer :
  assert property (est_valid |-> e_held != 0)
  else fail("gsic_rd: estimate beat offered from an empty buffer");

  est_quiet_in_flush :
  assert property (flush || job_start |-> !est_valid)
  else fail("gsic_rd: estimate beat offered during flush or job_start");

  est_cleared :
  assert property (job_start || flush |=> int'(e_free) == EST_SLOTS && !est_valid)
  else fail("gsic_rd: estimate buffer not empty after job_start or flush");

  est_only_in_soft :
  assert property (tag_push_e || est_fill_start |-> job_soft)
  else fail("gsic_rd: estimate read in a SIC or MMSE job");

  done_est_returned :
  assert property (rd_done |-> e_reserved == 0)
  else fail("gsic_rd: rd_done with an estimate beat still to land");

  // A vbar set is taken only while sched shows it free, and not again until
  // sched has dropped its free flag
  logic [1:0] vbar_prev;
  logic [1:0] vbar_taken;
  always_ff @(posedge clk) begin
    vbar_prev <= vbar_free;
    if (!rst_n || flush || job_start) vbar_taken <= '0;
    else begin
      for (int s = 0; s < 2; s++) begin
        if (est_fill_start && est_fill_set == s[0]) vbar_taken[s] <= 1'b1;
        else if (!vbar_free[s]) vbar_taken[s] <= 1'b0;
      end
    end
  end

  est_fill_free_set :
  assert property (est_fill_start |-> vbar_prev[est_fill_set] && !vbar_taken[est_fill_set])
  else fail($sformatf("gsic_rd: vbar set %0d taken while not free", est_fill_set));

  // Nothing is offered or accepted in reset
  quiet_in_reset :
  assert property (disable iff (1'b0)
      !rst_n |-> !m_axi_arvalid && !m_axi_rready && !desc_req_ready && !desc_rsp_valid &&
      !h_fill_start && !h_wr_valid && !h_land_valid && !y_valid && !pb_valid && !est_valid &&
      !est_fill_start)
  else fail("gsic_rd: a valid or ready output is high in reset");

endmodule

bind gsic_rd gsic_rd_checker #(
    .AXI_ADDR_W(AXI_ADDR_W),
    .NUM_ANT(NUM_ANT)
) u_gsic_rd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_addr(desc_req_addr),
    .desc_rsp_valid(desc_rsp_valid),
    .job_start(job_start),
    .cfg_ant(cfg_ant),
    .cfg_layers(cfg_layers),
    .cfg_rd_lead(cfg_rd_lead),
    .h_bank_free(h_bank_free),
    .h_fill_start(h_fill_start),
    .h_fill_bank(h_fill_bank),
    .h_wr_valid(h_wr_valid),
    .h_wr_bank(h_wr_bank),
    .h_wr_col(h_wr_col),
    .h_land_valid(h_land_valid),
    .h_land_bank(h_land_bank),
    .y_valid(y_valid),
    .y_cut(y_cut),
    .y_ready(y_ready),
    .y_data(y_data),
    .rd_cut_valid(rd_cut_valid),
    .rd_cut_re(rd_cut_re),
    .rd_done(rd_done),
    .rd_idle(rd_idle),
    .cfg_op(cfg_op),
    .pb_valid(pb_valid),
    .pb_ready(pb_ready),
    .pb_data(pb_data),
    .est_valid(est_valid),
    .est_ready(est_ready),
    .est_data(est_data),
    .est_first(est_first),
    .est_offset(est_offset),
    .vbar_free(vbar_free),
    .est_fill_start(est_fill_start),
    .est_fill_set(est_fill_set),
    .out_count(u_issue.out_count_reg),
    .job_out(u_issue.job_out_reg),
    .fill_active(u_issue.u_hwin.fill_active_reg),
    .win(u_issue.u_ywin.win_reg),
    .win_limit(u_issue.u_ywin.win_limit_reg),
    .tag_push(tag_push),
    .tag_push_h(tag_push_h),
    .tag_push_y(tag_push_y),
    .tag_ready(tag_ready),
    .tag_pop(tag_pop),
    .tag_valid(tag_valid),
    .tag_count(tag_count),
    .r0_valid(u_land.r0_valid_reg),
    .take(u_land.take),
    .beat_last(u_land.beat_last),
    .cur_h(u_land.cur_h_reg),
    .cur_y(u_land.cur_y_reg),
    .h_first(u_land.h_first),
    .h_two(u_land.h_two),
    .h_second(u_land.h_second_reg),
    .ret_valid(u_land.ret_valid_reg),
    .ybuf_room(u_land.ybuf_room),
    .ybuf_wr(u_land.y_write),
    .ram_read(u_land.u_ybuf.ram_read),
    .land_count(u_land.u_ybuf.land_count_reg),
    .beat_count(u_land.u_ybuf.out_count_reg),
    .out_re(u_land.u_ybuf.out_re_reg),
    .ant16(u_land.ant16_reg),
    .ant32(u_land.ant32_reg),
    .tag_push_p(tag_push_p),
    .pb_reserve(pb_reserve),
    .pb_reserve_beats(pb_reserve_beats),
    .pb_free(pb_free_slots),
    .pb_reserved(u_land.pb_reserved),
    .pb_held(u_land.pb_held),
    .tag_push_e(tag_push_e),
    .tag_in_re(tag_in_re),
    .pick_e(pick_e),
    .e_addr(e_addr),
    .e_len(u_est.len),
    .e_run_left(u_est.run_left_reg),
    .e_free(u_est.free_reg),
    .e_reserved(u_est.reserved_reg),
    .e_held(u_est.held_reg),
    .e_write(est_write),
    .e_drop(est_drop)
);

// ---------------------------------------------------------------------------
// Concurrent twins of the prior buffer proof (dv/formal/rd_pbuf.sby). We
// count reserved and landed beats from the ports of gsic_rd_pbuf and follow
// one written beat, picked by a private LFSR, to its take. gsic_rd stops the
// buffer exactly in reset, flush and job_start, where these twins are off,
// so no beat while stopped is pb_quiet_in_flush and quiet_in_reset above.
// The last two properties are the proof's assumptions about the cursor and
// the landing side of gsic_rd.
// The formal twins bind beside gsic_rd_checker and share this file
/* verilator lint_off DECLFILENAME */
module gsic_rd_pbuf_formal_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          clear,
    input logic          reserve,
    input logic [   2:0] reserve_beats,
    input logic          wr_en,
    input logic [1023:0] wr_data,
    input logic          drop,
    input logic [   3:0] free_slots,
    input logic [   3:0] reserved,
    input logic [   3:0] held,
    input logic          pb_valid,
    input logic          pb_ready,
    input logic [1023:0] pb_data
);

  localparam int SLOTS = 12;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  wire active = rst_n && !clear;
  wire take = active && pb_valid && pb_ready;
  wire write = active && wr_en;

  // Reserved beats and landed beats not yet taken, as in the proof
  wire [3:0] beats_reserved;
  wire [3:0] beats_held;
  wire [3:0] held_left;

  gsic_fv_pbuf_ref u_ref (
      .clk          (clk),
      .active       (active),
      .reserve      (reserve),
      .reserve_beats(reserve_beats),
      .wr_en        (wr_en),
      .drop         (drop),
      .take         (take),
      .reserved     (beats_reserved),
      .held         (beats_held),
      .held_left    (held_left)
  );

  // The tracked beat, picked with a private LFSR so that the testbench's
  // random stream is the same with and without this checker
  logic [15:0] lfsr;
  always_ff @(posedge clk) begin
    if (!active) lfsr <= 16'hB400;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire tracked_armed;
  wire [3:0] tracked_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1023:0] tracked_data;
  wire tracked_take;

  gsic_fv_track #(
      .WIDTH  (1024),
      .COUNT_W(4)
  ) u_track (
      .clk    (clk),
      .active (active),
      .push   (write),
      .pick   (lfsr[1:0] == 2'd0),
      .left   (held_left),
      .data_in(wr_data),
      .take   (take),
      .armed  (tracked_armed),
      .ahead  (tracked_ahead),
      .data   (tracked_data),
      .hit    (tracked_take)
  );

  // Every slot is free, reserved or held, and the counts at the ports are
  // the ones counted here
  a_fv_slot_counts :
  assert property ((int'(free_slots) + int'(beats_reserved) + int'(beats_held) == SLOTS) &&
                   (reserved == beats_reserved) && (held == beats_held))
  else
    $error(
        "gsic_rd_pbuf: %0d free, %0d reserved and %0d held at the ports, %0d reserved and %0d held counted",
        free_slots,
        reserved,
        held,
        beats_reserved,
        beats_held
    );

  // A beat only while one has landed and is not yet taken, and every beat
  // with its own data at its position
  a_fv_valid_held :
  assert property (pb_valid |-> beats_held != 4'd0)
  else $error("gsic_rd_pbuf: prior beat offered with none landed and not taken");
  a_fv_beat_in_order :
  assert property (tracked_take |-> pb_data == tracked_data)
  else $error("gsic_rd_pbuf: prior beat taken out of order or with other data");

  // The proof's assumptions: a burst of 1 to 4 beats reserves free slots
  // only, and a beat lands or is dropped only against a reservation, one a
  // cycle
  a_fv_reserve_room :
  assert property (reserve |-> (reserve_beats >= 3'd1) && (reserve_beats <= 3'd4) &&
                   ({1'b0, reserve_beats} <= free_slots))
  else $error("gsic_rd_pbuf: %0d beats reserved with %0d free", reserve_beats, free_slots);
  a_fv_land_reserved :
  assert property (wr_en || drop |-> !(wr_en && drop) && (beats_reserved != 4'd0))
  else $error("gsic_rd_pbuf: prior beat landed or dropped without a reservation");

endmodule

bind gsic_rd_pbuf gsic_rd_pbuf_formal_checker u_pbuf_formal_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .reserve      (reserve),
    .reserve_beats(reserve_beats),
    .wr_en        (wr_en),
    .wr_data      (wr_data),
    .drop         (drop),
    .free_slots   (free_slots),
    .reserved     (reserved),
    .held         (held),
    .pb_valid     (pb_valid),
    .pb_ready     (pb_ready),
    .pb_data      (pb_data)
);
