// gsic_wr unit testbench: random LLR streams against an AXI4 memory model.

module tb_wr;

  localparam AXI_ADDR_W = 40;
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;
  localparam longint unsigned CPL_REGION = 64'h80_0000_0000;
  localparam longint unsigned CPL_REGION_SIZE = 64'h10_0000;
  localparam int BEAT_BYTES = 128;
  localparam int MAX_OUTSTANDING = 8;
  localparam int BUFFER_BEATS = 4;
  localparam int BURST_BEATS = 2;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [           3:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [        1023:0] m_axi_wdata;
  logic [         127:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [           3:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  flush;
  logic                  wr_idle;
  logic                  job_start;
  logic [AXI_ADDR_W-1:0] cfg_llr_addr;
  logic                  llr_valid;
  logic                  llr_ready;
  logic [          63:0] llr_data;
  logic [           3:0] llr_bytes;
  logic                  llr_end;
  logic                  wr_done;
  logic                  wr_err;
  logic                  cpl_req_valid;
  logic                  cpl_req_ready;
  logic [AXI_ADDR_W-1:0] cpl_req_addr;
  logic [         127:0] cpl_req_data;
  logic                  cpl_rsp_valid;
  logic                  cpl_rsp_err;
  logic [           1:0] cpl_rsp_resp;

  gsic_wr #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) dut (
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
      .m_axi_bid    (m_axi_bid),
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

  // Failure reporting
  longint cycle = 0;
  task automatic fail(string msg);
    $display("FAIL tb_wr: %s (cycle %0d)", msg, cycle);
    $fatal(1, "FAIL tb_wr: %s", msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // Memory model settings, changed per job by the sequence
  int aw_bp_pct = 0;
  int w_bp_pct = 0;
  int b_lat_min = 0;
  int b_lat_max = 0;
  int llr_err_pct = 0;
  longint aw_ready_at = -1;

  // Expected stream of the current LLR job
  byte unsigned exp_stream[$];
  longint unsigned job_llr_addr;
  int job_bytes;
  bit job_written[int];
  bit job_expect_err;
  int job_llr_b_pending;
  int job_id = 0;

  // Completion expectations
  longint unsigned cpl_addr_q[$];
  logic [127:0] cpl_data_q[$];
  bit cpl_err_q[$];
  int cpl_rsp_expected = 0;
  int cpl_rsp_seen = 0;
  bit cpl_rsp_err_q[$];
  bit [1:0] cpl_rsp_resp_q[$];

  // AXI slave queues
  typedef struct {
    longint unsigned addr;
    int len;
    longint cycle;
  } aw_t;
  typedef struct {
    logic [1023:0] data;
    logic [127:0]  strb;
    bit            last;
  } w_t;
  typedef struct {
    longint due;
    logic [1:0] resp;
    bit is_cpl;
    bit cpl_bad;
  } b_t;
  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  longint last_b_due = 0;
  int bursts_seen = 0;
  bit flush_prev = 1'b0;
  bit aw_pending_prev = 1'b0;
  bit aw_fire_prev = 1'b0;

  function automatic bit in_cpl_region(longint unsigned addr);
    return (addr >= CPL_REGION) && (addr < CPL_REGION + CPL_REGION_SIZE);
  endfunction

  // One complete burst: check it and schedule its response
  task automatic apply_burst(aw_t aw);
    longint unsigned beat_addr;
    w_t w;
    b_t b;
    bit is_cpl;
    is_cpl = in_cpl_region(aw.addr);
    if (!is_cpl && aw.addr % 64'(BEAT_BYTES) != 0) fail($sformatf("unaligned AWADDR %h", aw.addr));
    if (aw.len > 3) fail($sformatf("AWLEN %0d above 3", aw.len));
    if ((aw.addr % 4096) / 64'(BEAT_BYTES) + longint'(aw.len) + 1 > 4096 / 64'(BEAT_BYTES))
      fail($sformatf("burst at %h len %0d crosses 4 KB", aw.addr, aw.len + 1));
    if (!is_cpl && (aw.addr / 64'(BEAT_BYTES)) % 64'(BURST_BEATS) + longint'(aw.len) + 1 > 64'(BURST_BEATS))
      fail($sformatf("LLR burst at %h of %0d beats crosses 256 bytes", aw.addr, aw.len + 1));
    b.is_cpl  = is_cpl;
    b.cpl_bad = 1'b0;
    for (int beat = 0; beat <= aw.len; beat++) begin
      w = w_q.pop_front();
      beat_addr = ((aw.addr & ~64'(BEAT_BYTES - 1)) + beat * BEAT_BYTES) & ADDR_MASK;
      if (w.last != (beat == aw.len))
        fail($sformatf("WLAST wrong on beat %0d of %0d", beat, aw.len + 1));
      if (is_cpl) begin
        longint unsigned caddr;
        logic [127:0] exp_strb;
        if (aw.len != 0) fail("completion burst longer than one beat");
        if (cpl_addr_q.size() == 0) fail("completion write without a request");
        caddr = cpl_addr_q.pop_front();
        if (caddr != aw.addr) fail($sformatf("completion at %h, expected %h", aw.addr, caddr));
        exp_strb = 128'hFFFF << ((caddr % 64'(BEAT_BYTES)) / 16 * 16);
        if (w.strb != exp_strb)
          fail($sformatf("completion strobes %h, expected %h", w.strb, exp_strb));
        if (w.data[int'(caddr%64'(BEAT_BYTES))*8+:128] != cpl_data_q.pop_front())
          fail("completion data wrong");
        b.cpl_bad = cpl_err_q.pop_front();
      end else begin
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          longint unsigned off;
          bit expected_lane;
          off = ((beat_addr + 64'(lane)) - job_llr_addr) & ADDR_MASK;
          expected_lane = (off < 64'(job_bytes));
          if (w.strb[lane] != expected_lane)
            fail($sformatf(
                 "strobe of byte %h is %0d, expected %0d",
                 beat_addr + 64'(lane),
                 w.strb[lane],
                 expected_lane
                 ));
          if (w.strb[lane]) begin
            if (job_written.exists(int'(off))) fail($sformatf("LLR byte %0d written twice", off));
            job_written[int'(off)] = 1'b1;
            if (w.data[lane*8+:8] != exp_stream[off])
              fail($sformatf(
                   "LLR byte %0d is %h, expected %h", off, w.data[lane*8+:8], exp_stream[off]));
          end
        end
      end
    end
    if (is_cpl) begin
      b.resp = b.cpl_bad ? {1'b1, 1'($urandom_range(1))} : 2'b00;
    end else begin
      job_llr_b_pending++;
      if ($urandom_range(99) < llr_err_pct) begin
        b.resp = ($urandom_range(1) == 0) ? 2'b10 : 2'b11;
        job_expect_err = 1'b1;
      end else begin
        b.resp = 2'b00;
      end
    end
    b.due = cycle + longint'($urandom_range(b_lat_max, b_lat_min));
    if (b.due < last_b_due) b.due = last_b_due;
    last_b_due = b.due;
    b_q.push_back(b);
    bursts_seen++;
  endtask

  // Sample every handshake at the clock edge. The monitors keep their queues
  // and counters in blocking updates, and the completion queues are pushed
  // here and popped by the response monitor one cycle or more later.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      aw_pending_prev <= 1'b0;
      aw_fire_prev <= 1'b0;
      flush_prev <= 1'b0;
    end else begin
      // A new AW may not appear after a cycle with flush high
      if (m_axi_awvalid && !(aw_pending_prev && !aw_fire_prev) && flush_prev)
        fail("new AW issued during flush");
      aw_pending_prev <= m_axi_awvalid;
      aw_fire_prev <= m_axi_awvalid && m_axi_awready;
      flush_prev <= flush;
      if (m_axi_awvalid) begin
        if (m_axi_awid != 0 || m_axi_awsize != 3'd7 || m_axi_awburst != 2'b01 ||
            m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000)
          fail("AW attributes wrong");
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t aw;
        aw.addr  = 64'(m_axi_awaddr);
        aw.len   = int'(m_axi_awlen);
        aw.cycle = cycle;
        aw_q.push_back(aw);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_t w;
        w.data = m_axi_wdata;
        w.strb = m_axi_wstrb;
        w.last = m_axi_wlast;
        w_q.push_back(w);
      end
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].len + 1) begin
        apply_burst(aw_q.pop_front());
      end
      if (w_q.size() > 4 * MAX_OUTSTANDING) fail("W beats without an AW");
      if (m_axi_bvalid && m_axi_bready) begin
        b_t b;
        b = b_q.pop_front();
        if (b.is_cpl) begin
          cpl_rsp_err_q.push_back(b.cpl_bad);
          cpl_rsp_resp_q.push_back(b.resp);
        end else begin
          job_llr_b_pending--;
        end
      end
    end
  end

  // Drive the slave side between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= 2'b00;
      m_axi_bid     <= 4'd0;
    end else begin
      m_axi_awready <= ($urandom_range(99) >= aw_bp_pct) || (cycle == aw_ready_at);
      m_axi_wready  <= ($urandom_range(99) >= w_bp_pct);
      if (b_q.size() > 0 && b_q[0].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_q[0].resp;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end

  // Response monitors
  int wr_done_count = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_done) wr_done_count++;
      if (cpl_rsp_valid) begin
        bit exp_err;
        cpl_rsp_seen++;
        if (cpl_rsp_err_q.size() == 0) fail("cpl_rsp_valid without a completion response");
        exp_err = cpl_rsp_err_q.pop_front();
        if (cpl_rsp_err != exp_err)
          fail($sformatf("cpl_rsp_err %0d, expected %0d", cpl_rsp_err, exp_err));
        if (cpl_rsp_resp != cpl_rsp_resp_q.pop_front())
          fail($sformatf("cpl_rsp_resp %0d differs from the completion's BRESP", cpl_rsp_resp));
      end
    end
  end

  // Stall accounting for the throughput run
  longint stall_cycles = 0;
  longint stream_cycles = 0;
  bit count_stalls = 1'b0;
  always @(posedge clk) begin
    if (count_stalls && llr_valid) begin
      stream_cycles++;
      if (!llr_ready) stall_cycles++;
    end
  end

  // Input stage corners that the run must reach
  longint skid_full_cycles = 0;
  longint end_over_stage = 0;
  always @(posedge clk) begin
    if (rst_n && dut.skid_valid_reg) skid_full_cycles++;
    if (rst_n && dut.ending_reg && dut.head_valid_reg) end_over_stage++;
  end
  /* verilator lint_on MULTIDRIVENPROC */
  /* verilator lint_on BLKSEQ */

  // Stimulus helpers
  task automatic idle_inputs();
    job_start     = 1'b0;
    llr_valid     = 1'b0;
    llr_end       = 1'b0;
    cpl_req_valid = 1'b0;
    flush         = 1'b0;
  endtask

  task automatic start_job(longint unsigned addr, int nbytes);
    exp_stream.delete();
    for (int i = 0; i < nbytes; i++) exp_stream.push_back(byte'($urandom));
    job_llr_addr = addr;
    job_bytes = nbytes;
    job_written.delete();
    job_expect_err = 1'b0;
    job_llr_b_pending = 0;
    job_id++;
    @(negedge clk);
    cfg_llr_addr = AXI_ADDR_W'(addr);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // Feeds the stream; stops early when stop_at transfers have gone (flush)
  task automatic feed(int stall_pct, int max_chunk, int stop_at, output int sent);
    int pos;
    int transfers;
    int n;
    pos = 0;
    transfers = 0;
    n = 0;
    while (pos < job_bytes && transfers != stop_at) begin
      if ($urandom_range(99) < stall_pct) begin
        llr_valid = 1'b0;
      end else begin
        n = $urandom_range(max_chunk, (max_chunk == 8 && stall_pct == 0) ? 8 : 1);
        if (n > job_bytes - pos) n = job_bytes - pos;
        llr_valid = 1'b1;
        llr_bytes = 4'(n);
        llr_data  = {$urandom, $urandom};
        for (int i = 0; i < n; i++) llr_data[i*8+:8] = exp_stream[pos+i];
        // Hold until taken
        forever begin
          @(posedge clk);
          if (llr_ready) break;
          @(negedge clk);
        end
        pos += n;
        transfers++;
        @(negedge clk);
        llr_valid = 1'b0;
        continue;
      end
      @(negedge clk);
    end
    llr_valid = 1'b0;
    sent = pos;
  endtask

  task automatic end_stream_and_check(int end_delay);
    int done_before;
    longint t0;
    repeat (end_delay) @(negedge clk);
    done_before = wr_done_count;
    llr_end = 1'b1;
    @(negedge clk);
    llr_end = 1'b0;
    t0 = cycle;
    while (wr_done_count == done_before) begin
      @(negedge clk);
      if (cycle - t0 > 20000) fail("wr_done never came");
    end
    if (wr_done_count != done_before + 1) fail("wr_done pulsed more than once");
    if (job_written.num() != job_bytes)
      fail($sformatf("wr_done with %0d of %0d bytes written", job_written.num(), job_bytes));
    if (job_llr_b_pending != 0) fail("wr_done done_before every LLR response");
    if (wr_err != job_expect_err)
      fail($sformatf("wr_err %0d, expected %0d", wr_err, job_expect_err));
    // No second pulse
    repeat (5) @(negedge clk);
    if (wr_done_count != done_before + 1) fail("extra wr_done pulse");
  endtask

  task automatic send_cpl(longint unsigned addr, logic [127:0] data, bit bad);
    cpl_addr_q.push_back(addr);
    cpl_data_q.push_back(data);
    cpl_err_q.push_back(bad);
    cpl_rsp_expected++;
    cpl_req_valid = 1'b1;
    cpl_req_addr  = AXI_ADDR_W'(addr);
    cpl_req_data  = data;
    forever begin
      @(posedge clk);
      if (cpl_req_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    cpl_req_valid = 1'b0;
    cpl_req_addr  = 'x;
    cpl_req_data  = 'x;
  endtask

  task automatic wait_cpl_rsp();
    longint t0;
    t0 = cycle;
    while (cpl_rsp_seen != cpl_rsp_expected) begin
      @(negedge clk);
      if (cycle - t0 > 20000) fail("completion response never came");
    end
  endtask

  task automatic wait_idle();
    longint t0;
    t0 = cycle;
    while (!(wr_idle && aw_q.size() == 0 && b_q.size() == 0 && w_q.size() == 0)) begin
      @(negedge clk);
      if (cycle - t0 > 20000) fail("never idle");
    end
  endtask

  function automatic longint unsigned random_llr_addr();
    longint unsigned page;
    longint unsigned back;
    page = 64'({$urandom_range(32'h3FFF), 12'h000}) + 64'h10_0000_0000;
    back = $urandom_range(40) * BEAT_BYTES;
    return (page - back) & ADDR_MASK;
  endfunction

  function automatic longint unsigned random_cpl_addr();
    return CPL_REGION + 64'({$urandom_range(32'hFFFF), 4'h0});
  endfunction

  task automatic set_bus(int aw_bp, int w_bp, int lat_min, int lat_max, int err_pct);
    aw_bp_pct = aw_bp;
    w_bp_pct = w_bp;
    b_lat_min = lat_min;
    b_lat_max = lat_max;
    llr_err_pct = err_pct;
  endtask

  // A full job: stream, end, completion
  task automatic full_job(longint unsigned addr, int nbytes, int stall_pct, int max_chunk,
                          bit cpl_bad);
    // The count of bytes fed is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    int sent;
    /* verilator lint_on UNUSEDSIGNAL */
    start_job(addr, nbytes);
    feed(stall_pct, max_chunk, -1, sent);
    end_stream_and_check($urandom_range(6));
    send_cpl(random_cpl_addr(), {$urandom, $urandom, $urandom, $urandom}, cpl_bad);
    wait_cpl_rsp();
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  int sent;
  /* verilator lint_on UNUSEDSIGNAL */
  int jobs_done = 0;
  initial begin
    idle_inputs();
    cfg_llr_addr = '0;
    llr_data = '0;
    llr_bytes = 4'd1;
    cpl_req_addr = '0;
    cpl_req_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset state: nothing accepted or outstanding
    if (!wr_idle || m_axi_awvalid || m_axi_wvalid) fail("not idle after reset");

    // Directed lengths around beat and burst edges
    set_bus(0, 0, 0, 4, 0);
    full_job(64'h10_0000_0F80, 0, 0, 8, 1'b0);
    full_job(64'h10_0000_0F80, 1, 0, 8, 1'b0);
    full_job(64'h10_0000_0F80, 127, 0, 8, 1'b0);
    full_job(64'h10_0000_0F80, 128, 0, 8, 1'b0);
    full_job(64'h10_0000_0F80, 129, 0, 8, 1'b0);
    full_job(64'h10_0000_0E00, 517, 20, 8, 1'b0);
    full_job(64'h10_0000_0080, 4096 + 300, 10, 8, 1'b0);
    jobs_done += 7;

    // Address wrap at the top of the address space
    full_job(ADDR_MASK - 255, 700, 10, 8, 1'b0);
    jobs_done++;

    // Random jobs with backpressure, latency and errors
    for (int j = 0; j < 40; j++) begin
      set_bus($urandom_range(50), $urandom_range(50), $urandom_range(10), $urandom_range(60, 10),
              ($urandom_range(3) == 0) ? 10 : 0);
      full_job(random_llr_addr(), $urandom_range(4000), $urandom_range(40), $urandom_range(8, 1),
               ($urandom_range(4) == 0));
      jobs_done++;
    end

    // Heavy backpressure and long responses keep the beat FIFO full
    for (int j = 0; j < 12; j++) begin
      set_bus($urandom_range(90, 70), $urandom_range(90, 60), 100, 250, 0);
      full_job(random_llr_addr(), $urandom_range(6000, 2000), $urandom_range(10), 8, 1'b0);
      jobs_done++;
    end

    // Slow responses hold eight bursts outstanding, so the packers stall
    // with the head full and the skid entry takes the next transfer
    for (int j = 0; j < 4; j++) begin
      set_bus(0, 0, 500, 800, 0);
      full_job(random_llr_addr(), $urandom_range(12000, 6000), 0, (j % 2 == 0) ? 8 : 7, 1'b0);
      jobs_done++;
    end

    // W held until the last transfer waits in the input stage behind a full
    // beat buffer, so llr_end must wait for the stage to drain
    set_bus(0, 100, 5, 20, 0);
    start_job(64'h30_0000_2000, BUFFER_BEATS * BEAT_BYTES);
    feed(0, 8, -1, sent);
    fork
      end_stream_and_check(0);
      begin
        repeat (3) @(negedge clk);
        if (!dut.ending_reg || !dut.head_valid_reg)
          fail("directed end-over-stage setup not reached");
        repeat (20) @(negedge clk);
        set_bus(0, 0, 5, 20, 0);
      end
    join
    send_cpl(random_cpl_addr(), {$urandom, $urandom, $urandom, $urandom}, 1'b0);
    wait_cpl_rsp();
    jobs_done++;

    // Completion response routed correctly while the next job's bursts are in flight
    for (int j = 0; j < 6; j++) begin
      set_bus(20, 20, 20, 60, (j % 2 == 0) ? 50 : 0);
      start_job(random_llr_addr(), 1500);
      feed(0, 8, -1, sent);
      end_stream_and_check(0);
      fork
        send_cpl(random_cpl_addr(), {$urandom, $urandom, $urandom, $urandom}, (j % 2 == 1));
        begin
          start_job(random_llr_addr(), 2000);
          feed(0, 8, -1, sent);
        end
      join
      end_stream_and_check(2);
      wait_cpl_rsp();
      jobs_done += 2;
    end

    // Sustained rate: 8 bytes every cycle, 20% AW and W backpressure, 100-cycle B
    set_bus(20, 20, 100, 100, 0);
    start_job(64'h20_0000_0F00, 65536);
    count_stalls = 1'b1;
    feed(0, 8, -1, sent);
    count_stalls = 1'b0;
    end_stream_and_check(0);
    $display("tb_wr: throughput run %0d transfers, %0d stall cycles", stream_cycles, stall_cycles);
    if (stall_cycles != 0) fail($sformatf("%0d stall cycles at 8 bytes per cycle", stall_cycles));
    jobs_done++;

    // Flush rises just as a stalled AW is taken while the next burst waits
    set_bus(100, 0, 5, 20, 0);
    start_job(64'h30_0000_0000, 3000);
    feed(0, 8, (BURST_BEATS + BUFFER_BEATS - 1) * BEAT_BYTES / 8, sent);
    repeat (4) @(negedge clk);
    if (!m_axi_awvalid || dut.pend_reg != 3'(BUFFER_BEATS - 1))
      fail("directed flush setup not reached");
    aw_ready_at = cycle + 1;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    set_bus(0, 0, 5, 20, 0);
    wait_idle();
    repeat (2) @(negedge clk);
    flush = 1'b0;
    full_job(random_llr_addr(), 900, 10, 8, 1'b0);
    jobs_done += 2;

    // Flush while an accepted burst still owes all of its W beats
    set_bus(0, 100, 5, 20, 0);
    start_job(64'h30_0000_1000, 3000);
    feed(0, 8, 64, sent);
    repeat (4) @(negedge clk);
    if (aw_q.size() != 1 || w_q.size() != 0) fail("directed owed-W setup not reached");
    flush = 1'b1;
    repeat (20) @(negedge clk);
    set_bus(0, 0, 5, 20, 0);
    wait_idle();
    repeat (2) @(negedge clk);
    flush = 1'b0;
    if (job_written.num() != BURST_BEATS * BEAT_BYTES)
      fail($sformatf(
           "%0d owed bytes written, expected %0d", job_written.num(), BURST_BEATS * BEAT_BYTES));
    full_job(random_llr_addr(), 900, 10, 8, 1'b0);
    jobs_done += 2;

    // Flush in mid-stream, then a clean job
    for (int j = 0; j < 40; j++) begin
      longint t0;
      if (j < 20) set_bus($urandom_range(60), $urandom_range(60), 5, 80, 0);
      else set_bus($urandom_range(95, 80), $urandom_range(40), 5, 80, 0);
      start_job(random_llr_addr(), 3000);
      feed(0, 8, $urandom_range(300, 20), sent);
      // Every other time a completion write is in flight when flush rises
      if (j % 2 == 1) send_cpl(random_cpl_addr(), {$urandom, $urandom, $urandom, $urandom}, 1'b0);
      flush = 1'b1;
      @(negedge clk);
      if (llr_ready || cpl_req_ready) fail("input accepted during flush");
      t0 = cycle;
      while (!(wr_idle && aw_q.size() == 0 && b_q.size() == 0 && w_q.size() == 0)) begin
        @(negedge clk);
        if (llr_ready || cpl_req_ready) fail("input accepted during flush");
        if (cycle - t0 > 20000) fail("flush never drained");
      end
      repeat (2) @(negedge clk);
      flush = 1'b0;
      wait_cpl_rsp();
      // Written bytes were all checked by the memory model; now a clean job
      set_bus(10, 10, 0, 20, 0);
      full_job(random_llr_addr(), 900, 10, 8, 1'b0);
      jobs_done++;
    end

    // Reset in mid-traffic, then a job in the first cycle after reset
    set_bus(30, 30, 30, 60, 0);
    start_job(random_llr_addr(), 4000);
    feed(0, 8, 200, sent);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bready || llr_ready || cpl_req_ready)
      fail("port active during reset");
    last_b_due = 0;
    rst_n = 1'b1;
    set_bus(10, 10, 0, 20, 0);
    exp_stream.delete();
    for (int i = 0; i < 2000; i++) exp_stream.push_back(byte'($urandom));
    job_llr_addr = random_llr_addr();
    job_bytes = 2000;
    job_written.delete();
    job_expect_err = 1'b0;
    job_llr_b_pending = 0;
    cfg_llr_addr = AXI_ADDR_W'(job_llr_addr);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    feed(10, 8, -1, sent);
    end_stream_and_check(1);
    send_cpl(random_cpl_addr(), {$urandom, $urandom, $urandom, $urandom}, 1'b0);
    wait_cpl_rsp();
    jobs_done++;

    wait_idle();
    if (cpl_addr_q.size() != 0) fail("completion request never written");
    $display("tb_wr: skid entry full in %0d cycles, job end waiting on the input stage in %0d",
             skid_full_cycles, end_over_stage);
    if (skid_full_cycles == 0) fail("skid entry never filled");
    if (end_over_stage == 0) fail("the job end never waited on a transfer in the input stage");
    $display("tb_wr: %0d jobs, %0d bursts, %0d completions", jobs_done, bursts_seen, cpl_rsp_seen);
    $display("PASS tb_wr");
    $finish;
  end

endmodule
