// STATUS reads, the irq rise, CTRL.ENABLE and the queue reset against the
// transfers on the AXI4 master of gsic_top
// Ports take whole buses as gsic_top names them, and the checks read only some bits
/* verilator lint_off UNUSEDSIGNAL */
module gsic_status_checker #(
    parameter AXI_ADDR_W = 40
) (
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

    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire                  m_axi_bvalid,
    input wire                  m_axi_bready,
    input wire [           1:0] m_axi_bresp,

    input wire irq
);
  import gsic_tb_pkg::axil_write_t;
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::gsic_axil_writes;
  import gsic_tb_pkg::hit;
  import gsic_tb_pkg::merge_strobes;

  localparam logic [11:0] CTRL_OFFSET = 12'h008;
  localparam logic [11:0] STATUS_OFFSET = 12'h00C;
  localparam logic [11:0] IRQ_ENABLE_OFFSET = 12'h014;
  localparam logic [11:0] DESC_BASE_LO_OFFSET = 12'h020;
  localparam logic [11:0] DESC_TAIL_OFFSET = 12'h02C;
  localparam logic [11:0] CPL_BASE_LO_OFFSET = 12'h040;
  localparam int BASE_LO_FIELD = 0;
  localparam int BASE_HI_FIELD = 1;
  localparam int SIZE_FIELD = 2;
  localparam int DESC_RING = 0;
  localparam int CPL_RING = 1;
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_QRESET_BIT = 1;
  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_IDLE_BIT = 1;
  localparam int CPL_BIT = 0;
  localparam int FAULT_BIT = 1;
  localparam longint unsigned ENTRY_BYTES[2] = '{64, 16};
  localparam longint unsigned BEAT_BYTES = 128;
  localparam longint unsigned ADDRESS_MASK = (64'd1 << AXI_ADDR_W) - 1;
  localparam longint unsigned SIZE_RESET = 256;

  // A queue reset stops the issue of reads and writes two cycles after the
  // later of the AW and W handshakes of its CTRL write
  localparam longint unsigned QRESET_REACH = 2;
  // A write that clears ENABLE this soon after a fetch rose met the fetch
  // logic in the middle of its work
  localparam longint unsigned FETCH_NEAR_CYCLES = 4;

  // The block's own view of a transfer may trail the port, and the
  // specification gives no figure for it, so a transfer counts against a
  // STATUS read only if its handshake came this many cycles before the AR.
  localparam longint unsigned FOLLOW_CYCLES = 2;

  // A burst of the master, and whether it touches a ring: a descriptor
  // fetch on the read side, a completion write on the write side
  typedef struct {
    longint unsigned serial;
    longint unsigned start;
    int unsigned beats_left;
    bit ring;
  } burst_t;

  // One register read, with the youngest transfers of each kind that
  // were already in flight when it was taken
  typedef struct {
    logic [11:0] offset;
    longint unsigned taken;
    bit any_read;
    longint unsigned read_serial;
    bit any_write;
    longint unsigned write_serial;
    bit fetch;
    longint unsigned fetch_serial;
    bit completion;
    longint unsigned completion_serial;
    bit queue_reset;
    bit after_doorbell;
    longint unsigned doorbell;
  } read_t;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;
  wire master_ar_fire = m_axi_arvalid && m_axi_arready;
  wire master_r_fire = m_axi_rvalid && m_axi_rready;
  wire master_aw_fire = m_axi_awvalid && m_axi_awready;
  wire master_b_fire = m_axi_bvalid && m_axi_bready;

  longint unsigned now;
  gsic_axil_writes axil_writes = new();
  read_t reads[$];
  burst_t read_bursts[$];
  burst_t write_bursts[$];
  longint unsigned read_serial;
  longint unsigned write_serial;
  bit r_shown;

  // Ring registers as firmware wrote them
  logic [63:0] ring_base[2];
  longint unsigned ring_size[2];

  // A queue reset may run from its CTRL write until a later read shows it over
  bit queue_reset;
  longint unsigned queue_reset_answered;
  bit queue_reset_open;

  // Completion responses with their interrupt enabled that no rise has used
  logic [2:0] irq_enable;
  longint unsigned irq_enable_answered;
  longint unsigned queue_reset_ended;
  int unsigned rise_credits;
  bit irq_before;

  // A doorbell whose fetch has not yet been issued
  bit fetch_owed;
  longint unsigned doorbells;
  longint unsigned doorbell_answered;

  // ENABLE 0 from rst_n, or from the B handshake of the newest CTRL write
  // when that write cleared it, until a CTRL write sets it again
  bit enable_off;
  longint unsigned enable_off_since;
  longint unsigned ctrl_paired;
  longint unsigned ctrl_answered;

  // Issue stopped by a queue reset from stop_at until a DESC_TAIL write that
  // the reset may no longer ignore, that is one taken with nothing of the
  // block outstanding. A DESC_TAIL write taken while something is
  // outstanding lies inside the reset.
  bit stopped;
  longint unsigned stop_at;
  longint unsigned stop_written;
  int unsigned tails_ignored;
  longint unsigned tail_ignored_at;
  bit ar_waiting;
  bit aw_waiting;
  bit fetch_rise_seen;
  longint unsigned fetch_rise;

  // Base and size of one ring. A size outside 2 to 256 is ignored, and the
  // base's low bits read 0 below the entry size.
  task automatic ring_write(int ring, int field, axil_write_t write);
    logic [31:0] merged;
    case (field)
      BASE_LO_FIELD: begin
        merged = merge_strobes(ring_base[ring][31:0], write.data, write.strobe);
        ring_base[ring][31:0] = merged & ~32'(ENTRY_BYTES[ring] - 1);
      end
      BASE_HI_FIELD:
      ring_base[ring][63:32] = merge_strobes(ring_base[ring][63:32], write.data, write.strobe);
      SIZE_FIELD: begin
        merged = merge_strobes(32'(ring_size[ring]), write.data, write.strobe);
        if (merged[8:0] >= 9'd2 && merged[8:0] <= 9'd256) ring_size[ring] = longint'(merged[8:0]);
      end
      default: ;
    endcase
  endtask

  // Beats of a ring, from the beat that holds its first entry
  function automatic bit in_ring(logic [AXI_ADDR_W-1:0] address, int ring);
    longint unsigned first = ring_base[ring] & ADDRESS_MASK & ~(BEAT_BYTES - 1);
    longint unsigned span = (ring_base[ring] & (BEAT_BYTES - 1)) + ring_size[ring] * ENTRY_BYTES[ring];
    return ((longint'(address) - first) & ADDRESS_MASK) < span;
  endfunction

  function automatic bit enable_write_open();
    return axil_writes.pending(IRQ_ENABLE_OFFSET);
  endfunction

  // The youngest bursts that were in flight FOLLOW_CYCLES before now, of
  // any kind and of the ring
  function automatic void youngest(input burst_t bursts[$], output bit any,
                                   output longint unsigned serial, output bit ring,
                                   output longint unsigned ring_serial);
    any = 0;
    serial = 0;
    ring = 0;
    ring_serial = 0;
    foreach (bursts[i]) begin
      if (bursts[i].start + FOLLOW_CYCLES <= now) begin
        any = 1;
        serial = bursts[i].serial;
        if (bursts[i].ring) begin
          ring = 1;
          ring_serial = bursts[i].serial;
        end
      end
    end
  endfunction

  // Bursts end in order, so one is still in flight unless an older one is left
  function automatic bit in_flight(input burst_t bursts[$], longint unsigned serial);
    return bursts.size() != 0 && bursts[0].serial <= serial;
  endfunction

  task automatic apply_write(axil_write_t write);
    if (write.offset[11:4] == DESC_BASE_LO_OFFSET[11:4])
      ring_write(DESC_RING, int'(write.offset[3:2]), write);
    if (write.offset[11:4] == CPL_BASE_LO_OFFSET[11:4])
      ring_write(CPL_RING, int'(write.offset[3:2]), write);
    case (write.offset)
      IRQ_ENABLE_OFFSET: if (write.strobe[0]) irq_enable = write.data[2:0];
      CTRL_OFFSET: begin
        ctrl_paired++;
        if (write.strobe[0] && write.data[CTRL_QRESET_BIT]) begin
          queue_reset = 1;
          queue_reset_open = 1;
          if (!stopped) begin
            stopped = 1;
            stop_at = now + QRESET_REACH;
            stop_written = now;
            tails_ignored = 0;
          end
        end
        if (write.strobe[0] && write.data[CTRL_ENABLE_BIT]) enable_off = 0;
      end
      DESC_TAIL_OFFSET:
      if (stopped && outstanding() != 0) begin
        tails_ignored++;
        tail_ignored_at = now;
        hit("desc_tail_in_qreset");
      end else begin
        stopped = 0;
      end
      default: ;
    endcase
  endtask

  // Bursts of the block between their valid and their last beat or response
  function automatic int unsigned outstanding();
    return read_bursts.size() + write_bursts.size() + (m_axi_arvalid ? 1 : 0) +
        (m_axi_awvalid ? 1 : 0);
  endfunction

  // A read or write burst whose valid rises once a queue reset has stopped
  // the issue, and a descriptor fetch whose ARVALID rises after the B
  // handshake of the write that cleared ENABLE
  task automatic check_issue();
    if (m_axi_arvalid && !ar_waiting && stopped && now > stop_at)
      fail($sformatf(
           "queue reset: read burst at %h issued (ARVALID rose) %0d cycles after the later of the AW and W handshakes of the CTRL.QRESET write, above %0d, %s",
           m_axi_araddr,
           now - stop_written,
           QRESET_REACH,
           tails_ignored == 0 ? "with no DESC_TAIL write since" : $sformatf(
               "with %0d DESC_TAIL write(s) since, each taken while a burst of the block was outstanding and so during the reset, which ignores it, the last %0d cycles before",
               tails_ignored,
               now - tail_ignored_at
           )
           ));
    if (m_axi_awvalid && !aw_waiting && stopped && now > stop_at)
      fail($sformatf(
           "queue reset: write burst at %h issued (AWVALID rose) %0d cycles after the later of the AW and W handshakes of the CTRL.QRESET write, above %0d",
           m_axi_awaddr,
           now - stop_written,
           QRESET_REACH
           ));
    if (m_axi_arvalid && !ar_waiting && in_ring(m_axi_araddr, DESC_RING)) begin
      fetch_rise_seen = 1;
      fetch_rise = now;
      if (enable_off && now > enable_off_since)
        fail($sformatf(
             "CTRL.ENABLE 0: descriptor fetch at %h issued (ARVALID rose) %0d cycles after the B handshake of the CTRL write that cleared ENABLE, with no CTRL write setting it since",
             m_axi_araddr,
             now - enable_off_since
             ));
    end
    ar_waiting = m_axi_arvalid && !m_axi_arready;
    aw_waiting = m_axi_awvalid && !m_axi_awready;
  endtask

  // The model below updates its queues and flags in order within one edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    axil_write_t write;
    read_t read;
    burst_t burst;
    if (!rst_n) begin
      now = 0;
      axil_writes.clear();
      reads.delete();
      read_bursts.delete();
      write_bursts.delete();
      read_serial = 0;
      write_serial = 0;
      r_shown = 0;
      ring_base = '{default: '0};
      ring_size = '{default: SIZE_RESET};
      queue_reset = 0;
      queue_reset_answered = 0;
      queue_reset_open = 0;
      fetch_owed = 0;
      doorbells = 0;
      doorbell_answered = 0;
      irq_enable = '0;
      irq_enable_answered = 0;
      queue_reset_ended = 0;
      rise_credits = 0;
      irq_before = 0;
      enable_off = 1;
      enable_off_since = 0;
      ctrl_paired = 0;
      ctrl_answered = 0;
      stopped = 0;
      stop_at = 0;
      stop_written = 0;
      tails_ignored = 0;
      tail_ignored_at = 0;
      ar_waiting = 0;
      aw_waiting = 0;
      fetch_rise_seen = 0;
      fetch_rise = 0;
    end else begin
      now++;
      check_issue();

      // Register writes as they are taken, paired in order
      if (aw_fire) axil_writes.take_address(s_axil_awaddr);
      if (w_fire) axil_writes.take_beat(s_axil_wdata, s_axil_wstrb);
      if (axil_writes.pair()) apply_write(axil_writes.newest());
      if (b_fire && axil_writes.answer(write)) begin
        if (write.offset == DESC_TAIL_OFFSET) begin
          doorbells++;
          doorbell_answered = now;
          fetch_owed = 1;
        end
        if (write.offset == CTRL_OFFSET && write.strobe[0] && write.data[CTRL_QRESET_BIT]) begin
          queue_reset_answered = now;
          queue_reset_open = 0;
        end
        if (write.offset == IRQ_ENABLE_OFFSET) irq_enable_answered = now;
        if (write.offset == CTRL_OFFSET) begin
          ctrl_answered++;
          if (ctrl_answered == ctrl_paired && write.strobe[0] && !write.data[CTRL_ENABLE_BIT]) begin
            enable_off = 1;
            enable_off_since = now;
            if (fetch_owed) hit("enable_off_fetch_owed");
            if (fetch_rise_seen && now <= fetch_rise + FETCH_NEAR_CYCLES)
              hit("enable_off_after_fetch");
          end
        end
      end

      // irq rises only after a completion response with its bit enabled, at
      // a write of IRQ_ENABLE, or at the end of a queue reset
      if (irq && !irq_before) begin
        if (rise_credits != 0) begin
          rise_credits--;
          hit("irq_rise_after_cpl_response");
        end else if (!(enable_write_open() || now <= irq_enable_answered + 1 || queue_reset ||
                       now <= queue_reset_ended + 1))
          fail(
              "irq rose with no completion write response, IRQ_ENABLE write or queue reset before it");
      end
      irq_before = irq;

      // Each read sees what was in flight before the transfers of this cycle
      if (ar_fire) begin
        read = '{offset: {s_axil_araddr[11:2], 2'b00}, taken: now, default: 0};
        youngest(read_bursts, read.any_read, read.read_serial, read.fetch, read.fetch_serial);
        youngest(write_bursts, read.any_write, read.write_serial, read.completion,
                 read.completion_serial);
        read.queue_reset = queue_reset;
        read.after_doorbell = fetch_owed && doorbell_answered < now;
        read.doorbell = doorbells;
        reads.push_back(read);
      end
      foreach (reads[i]) if (queue_reset) reads[i].queue_reset = 1;

      // A STATUS read served while a transfer was in flight throughout
      if (s_axil_rvalid && !r_shown && reads.size() != 0) begin
        read = reads[0];
        if (read.offset == STATUS_OFFSET) begin
          if ((read.any_read && in_flight(
                  read_bursts, read.read_serial
              )) || (read.any_write && in_flight(
                  write_bursts, read.write_serial
              ))) begin
            hit("status_idle_in_transfer");
            if (s_axil_rdata[STATUS_IDLE_BIT])
              fail(
                  "STATUS.IDLE read 1 while an AXI4 transfer of the block was outstanding for the whole read");
          end
          if (!read.queue_reset && read.fetch && in_flight(read_bursts, read.fetch_serial)) begin
            hit("status_busy_in_fetch");
            if (!s_axil_rdata[STATUS_BUSY_BIT])
              fail(
                  "STATUS.BUSY read 0 while a descriptor fetch was outstanding for the whole read");
          end
          if (!read.queue_reset && read.completion && in_flight(
                  write_bursts, read.completion_serial
              )) begin
            hit("status_busy_in_cpl_write");
            if (!s_axil_rdata[STATUS_BUSY_BIT])
              fail(
                  "STATUS.BUSY read 0 while a completion write was outstanding for the whole read");
          end
          if (read.after_doorbell && fetch_owed && read.doorbell == doorbells)
            hit("status_read_before_fetch");
        end

        // A later read that shows the queue reset over ends it
        if (!queue_reset_open && read.taken > queue_reset_answered &&
            ((read.offset == CTRL_OFFSET && !s_axil_rdata[CTRL_QRESET_BIT]) ||
             (read.offset == STATUS_OFFSET && s_axil_rdata[STATUS_IDLE_BIT])))
        begin
          queue_reset = 0;
          queue_reset_ended = now;
        end
      end
      r_shown = s_axil_rvalid && !r_fire;
      if (r_fire && reads.size() != 0) void'(reads.pop_front());

      // Transfers of the AXI4 master, from handshake to last beat or response
      if (master_ar_fire) begin
        read_serial++;
        burst.serial = read_serial;
        burst.start = now;
        burst.beats_left = int'(m_axi_arlen) + 1;
        burst.ring = in_ring(m_axi_araddr, DESC_RING);
        read_bursts.push_back(burst);
        if (burst.ring) fetch_owed = 0;
      end
      if (master_r_fire && read_bursts.size() != 0) begin
        read_bursts[0].beats_left--;
        if (read_bursts[0].beats_left == 0) void'(read_bursts.pop_front());
      end
      if (master_aw_fire) begin
        write_serial++;
        burst.serial = write_serial;
        burst.start = now;
        burst.beats_left = 0;
        burst.ring = in_ring(m_axi_awaddr, CPL_RING);
        write_bursts.push_back(burst);
      end
      if (master_b_fire && write_bursts.size() != 0) begin
        burst = write_bursts.pop_front();
        if (burst.ring && (enable_write_open() || irq_enable[m_axi_bresp[1]?FAULT_BIT : CPL_BIT]))
          rise_credits++;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind gsic_top gsic_status_checker #(.AXI_ADDR_W(AXI_ADDR_W)) status_checker (.*);
