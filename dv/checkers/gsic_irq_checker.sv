// Interrupt and queue-reset edge rules, seen at the ports of gsic_regs
// Ports take whole buses as gsic_regs names them, and the checks read only some bits
/* verilator lint_off UNUSEDSIGNAL */
module gsic_irq_checker (
    input wire clk,
    input wire rst_n,

    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire        irq,

    input wire cpl_rsp_valid,
    input wire cpl_rsp_err,
    input wire flush,

    input wire        reg_wr_valid,
    input wire [11:2] reg_wr_addr,
    input wire [31:0] reg_wr_data,
    input wire [ 3:0] reg_wr_strb
);
  import gsic_tb_pkg::axil_write_t;
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::gsic_axil_writes;
  import gsic_tb_pkg::hit;

  localparam logic [11:0] CTRL_OFFSET = 12'h008;
  localparam logic [11:0] STATUS_OFFSET = 12'h00C;
  localparam logic [11:0] IRQ_STATUS_OFFSET = 12'h010;
  localparam logic [11:0] IRQ_ENABLE_OFFSET = 12'h014;
  localparam logic [11:0] JOB_COUNT_OFFSET = 12'h070;
  localparam int CTRL_QRESET_BIT = 1;
  localparam int STATUS_IDLE_BIT = 1;
  localparam int STATUS_HALTED_BIT = 2;
  localparam int IRQ_BITS = 3;
  localparam logic [1:0] CPL_BIT = 2'd0;
  localparam logic [1:0] FAULT_BIT = 2'd1;
  localparam logic [1:0] IDLE_BIT = 2'd2;

  // An event sets its bit some cycles after gsic_regs takes it. The
  // specification bounds only the step from the bit to irq, so we allow
  // EVENT_SLACK cycles for the set and raise irq within EVENT_LIMIT.
  localparam longint EVENT_SLACK = 8;
  localparam longint EVENT_LIMIT = 64;
  localparam longint W1C_OFFSET_MAX = 3;

  typedef struct {
    logic [11:0] offset;
    bit disturbed;
    bit flushed;
    longint unsigned taken;
  } read_t;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  wire post = cpl_rsp_valid && !cpl_rsp_err && !flush;
  wire fault = cpl_rsp_valid && cpl_rsp_err && !flush;

  longint unsigned now;
  gsic_axil_writes axil_writes = new();
  read_t reads[$];
  bit r_shown;
  bit flush_before;
  logic [IRQ_BITS-1:0] enable;
  longint unsigned enable_changed;
  longint unsigned last_event;
  longint unsigned owed_since[IRQ_BITS];
  bit [IRQ_BITS-1:0] owed;
  bit low_due;
  longint unsigned low_due_at;
  bit low_due_enable;
  bit low_due_was_high;
  longint unsigned low_due_taken;
  bit high_due;
  longint unsigned last_w1c_handoff;
  longint unsigned last_post;
  bit flush_ended;
  bit irq_before;
  int unsigned credits[IRQ_BITS];
  longint unsigned posts;
  longint unsigned owed_post;
  longint unsigned event_time[IRQ_BITS];
  bit bound_due;
  logic [1:0] bound_bit;
  string bound_reason;

  // A write to either register that is not yet answered
  function automatic bit irq_write_open();
    return axil_writes.pending(IRQ_STATUS_OFFSET) || axil_writes.pending(IRQ_ENABLE_OFFSET);
  endfunction

  // An IRQ_ENABLE write not yet answered; with but_newest, the write paired
  // in this cycle does not count
  function automatic bit enable_write_open(bit but_newest = 0);
    foreach (axil_writes.addresses[i]) if (axil_writes.addresses[i] == IRQ_ENABLE_OFFSET) return 1;
    foreach (axil_writes.open[i]) begin
      if (axil_writes.open[i].offset == IRQ_ENABLE_OFFSET &&
          !(but_newest && i == axil_writes.open.size() - 1))
        return 1;
    end
    return 0;
  endfunction

  task automatic note_event(logic [1:0] bit_index);
    last_event = now;
    event_time[bit_index] = now;
    if (enable[bit_index] || enable_write_open()) credits[bit_index]++;
    if (enable[bit_index] && !enable_write_open() && !owed[bit_index]) begin
      owed[bit_index] = 1;
      owed_since[bit_index] = now;
      if (bit_index == CPL_BIT) owed_post = posts;
    end
  endtask

  // A rise takes the credit of one event of an enabled bit, or follows a
  // write of IRQ_ENABLE
  function automatic bit take_credit();
    for (int b = 0; b < IRQ_BITS; b++) begin
      if (credits[b] != 0) begin
        credits[b]--;
        return 1;
      end
    end
    return 0;
  endfunction

  // A read whose value shows that the owed event has set its bit, so irq
  // must be up by the cycle after the read data. A read taken within
  // EVENT_SLACK cycles of the latest event is counted as a close bound.
  task automatic bound_by_read(logic [1:0] bit_index, string reason, bit shows_owed, bit close);
    if (!enable[bit_index] || enable_write_open()) return;
    if (close) hit($sformatf("irq_bound_%s", reason));
    if (shows_owed && owed[bit_index] && !irq) begin
      bound_due = 1;
      bound_bit = bit_index;
      bound_reason = reason;
    end
  endtask

  // The model below updates its queues and flags in order within one edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    axil_write_t write;
    read_t read;
    logic [IRQ_BITS-1:0] cleared;
    bit written;
    if (!rst_n) begin
      now = 0;
      axil_writes.clear();
      reads.delete();
      r_shown = 0;
      flush_before = 0;
      enable = '0;
      enable_changed = 0;
      last_event = 0;
      owed = '0;
      low_due = 0;
      low_due_at = 0;
      low_due_enable = 0;
      low_due_was_high = 0;
      low_due_taken = 0;
      high_due = 0;
      last_w1c_handoff = 0;
      last_post = 0;
      flush_ended = 0;
      irq_before = 0;
      credits = '{default: 0};
      event_time = '{default: 0};
      posts = 0;
      owed_post = 0;
      bound_due = 0;
      bound_bit = '0;
      bound_reason = "";
    end else begin
      now++;

      // Checks owed from earlier edges
      if (low_due && now == low_due_at) begin
        if (!low_due_enable && last_event + EVENT_SLACK >= low_due_taken) low_due = 0;
        if (low_due && low_due_was_high) hit("irq_fall_checked");
        if (low_due && irq)
          fail($sformatf(
               "%s: irq still high %0d cycles after the later of the write's AW and W handshakes, one cycle after the cycle in which the write took effect",
               low_due_enable ? "IRQ_ENABLE written 0" : "W1C of every enabled IRQ_STATUS bit",
               now - low_due_taken
               ));
        low_due = 0;
      end
      if (high_due && !irq)
        fail("IRQ_STATUS read an enabled bit set while irq stayed low for more than a cycle");
      high_due = 0;
      if (bound_due && !irq)
        fail($sformatf(
             "IRQ_STATUS bit %0d: a read (%s) showed the bit set, and irq has not risen since its event one cycle after the read data",
             bound_bit,
             bound_reason
             ));
      bound_due = 0;
      if (irq && owed != '0) hit("irq_event_raised");
      if (irq) owed = '0;
      for (int b = 0; b < IRQ_BITS; b++) begin
        if (owed[b] && now - owed_since[b] > EVENT_LIMIT)
          fail($sformatf(
               "IRQ_STATUS bit %0d: its event came %0d cycles ago with the bit enabled, and irq never rose",
               b,
               now - owed_since[b]
               ));
      end
      if (enable == '0 && !enable_write_open() && now > enable_changed + 1 && irq)
        fail("irq high with IRQ_ENABLE 0");

      // The end of a queue reset can set IDLE in the cycle flush falls. A
      // completion response sets its bit one edge later at the earliest.
      if (flush_before && !flush) begin
        note_event(IDLE_BIT);
        posts = 0;
      end
      if (irq && !irq_before) begin
        if (take_credit()) hit("irq_rise_after_event");
        else if (enable_write_open() || now <= enable_changed + 1) hit("irq_rise_at_enable");
        else fail("irq rose with no event of an enabled IRQ_STATUS bit before it");
      end
      irq_before = irq;

      // Events that set a bit
      if (post) begin
        posts++;
        note_event(CPL_BIT);
        last_post = now;
      end
      if (fault) note_event(FAULT_BIT);

      // Requests as they are taken, paired in order
      if (aw_fire) axil_writes.take_address(s_axil_awaddr);
      if (w_fire) axil_writes.take_beat(s_axil_wdata, s_axil_wstrb);
      written = axil_writes.pair(now, irq);
      if (written) begin
        if (flush_before && !flush) hit("qreset_end_write");
        if (flush_ended) hit("qreset_end_write_next");
      end
      if (ar_fire) begin
        read.offset = {s_axil_araddr[11:2], 2'b00};
        read.disturbed = irq_write_open();
        read.flushed = flush;
        read.taken = now;
        reads.push_back(read);
        if (flush_before && !flush) hit("qreset_end_read");
        if (flush_ended) hit("qreset_end_read_next");
      end
      foreach (reads[i]) begin
        if (irq_write_open()) reads[i].disturbed = 1;
        if (flush || flush_before) reads[i].flushed = 1;
      end

      // A write takes effect in the cycle after the later of its AW and W
      // handshakes, so irq must be low one cycle after that
      if (written) begin
        write   = axil_writes.newest();
        cleared = write.strobe[0] ? write.data[IRQ_BITS-1:0] : '0;
        if (write.offset == IRQ_ENABLE_OFFSET) begin
          for (int b = 0; b < IRQ_BITS; b++) if (write.strobe[0]) enable[b] = write.data[b];
          enable_changed = now;
          owed = '0;
          low_due = enable == '0;
          low_due_at = now + 2;
          low_due_enable = 1;
          low_due_taken = now;
          low_due_was_high = write.irq_high;
        end else if (write.offset == IRQ_STATUS_OFFSET) begin
          if ((enable & ~cleared) == '0 && !enable_write_open(
                  1
              ) && last_event + EVENT_SLACK < write.taken) begin
            low_due = 1;
            low_due_at = now + 2;
            low_due_enable = 0;
            low_due_taken = write.taken;
            low_due_was_high = write.irq_high;
          end
        end
      end
      if (b_fire) void'(axil_writes.answer(write));

      // An enabled bit that a read shows set must have raised irq by now or
      // by the next edge
      if (s_axil_rvalid && !r_shown && reads.size() != 0) begin
        read = reads[0];
        if (read.offset == IRQ_STATUS_OFFSET && !read.disturbed &&
            (s_axil_rdata[IRQ_BITS-1:0] & enable) != '0 && now > enable_changed + 1 && !irq)
          high_due = 1;
        if (read.offset == IRQ_STATUS_OFFSET && !read.disturbed && s_axil_rdata[0] &&
            enable[CPL_BIT])
          hit("irq_read_set");

        // JOB_COUNT counts posts, HALTED rises with the fault, and QRESET and
        // IDLE show the end of a queue reset, so each bounds when its bit was set
        if (read.offset == JOB_COUNT_OFFSET && !read.flushed && posts != 0)
          bound_by_read(
              CPL_BIT, "job_count", longint'(s_axil_rdata) >= owed_post,
              longint'(s_axil_rdata) >= posts && read.taken <= event_time[CPL_BIT] + EVENT_SLACK);
        if (read.offset == STATUS_OFFSET && s_axil_rdata[STATUS_HALTED_BIT])
          bound_by_read(FAULT_BIT, "halted", read.taken > owed_since[FAULT_BIT],
                        read.taken > event_time[FAULT_BIT] &&
                        read.taken <= event_time[FAULT_BIT] + EVENT_SLACK);
        if (read.offset == STATUS_OFFSET && s_axil_rdata[STATUS_IDLE_BIT])
          bound_by_read(IDLE_BIT, "status_idle", read.taken > owed_since[IDLE_BIT],
                        read.taken > event_time[IDLE_BIT] &&
                        read.taken <= event_time[IDLE_BIT] + EVENT_SLACK);
        if (read.offset == CTRL_OFFSET && !s_axil_rdata[CTRL_QRESET_BIT])
          bound_by_read(IDLE_BIT, "qreset", read.taken > owed_since[IDLE_BIT],
                        read.taken > event_time[IDLE_BIT] &&
                        read.taken <= event_time[IDLE_BIT] + EVENT_SLACK);
      end
      r_shown = s_axil_rvalid && !r_fire;
      if (r_fire && reads.size() != 0) void'(reads.pop_front());

      // W1C of CPL against a post, by the cycle the write reaches the
      // registers. The set follows the response by some cycles inside
      // gsic_regs, so we count offsets from one before to three after.
      if (post && last_w1c_handoff + 1 == now) hit("w1c_at_cpl_minus1");
      if (reg_wr_valid && reg_wr_addr == IRQ_STATUS_OFFSET[11:2] && reg_wr_strb[0] &&
          reg_wr_data[0]) begin
        last_w1c_handoff = now;
        if (last_post != 0 && now - last_post <= W1C_OFFSET_MAX)
          hit($sformatf("w1c_at_cpl_plus%0d", now - last_post));
      end

      flush_ended  = flush_before && !flush;
      flush_before = flush;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind gsic_regs gsic_irq_checker irq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .irq           (irq),
    .cpl_rsp_valid (cpl_rsp_valid),
    .cpl_rsp_err   (cpl_rsp_err),
    .flush         (flush),
    .reg_wr_valid  (reg_wr_valid),
    .reg_wr_addr   (reg_wr_addr),
    .reg_wr_data   (reg_wr_data),
    .reg_wr_strb   (reg_wr_strb)
);
