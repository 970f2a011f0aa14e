// Completion ring, fault record, job counter and interrupt of gsic_regs.
// A finished job's entry is taken into the slot at CPL_HEAD and handed to
// gsic_wr, and CPL_HEAD advances only on its OKAY. An error response halts the
// queue and records the fault. slot_free tells the job queue whether a job may
// start, counting the slot that an entry in flight still holds.
module gsic_regs_cpl #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire flush_done,

    input  wire        reg_wr_valid,
    input  wire [11:2] reg_wr_addr,
    input  wire [31:0] reg_wr_data,
    input  wire [ 3:0] reg_wr_strb,
    input  wire [11:2] reg_rd_addr,
    output reg  [31:0] reg_rd_data,

    input  wire        job_end,
    input  wire [31:0] job_tag,
    input  wire [ 7:0] job_index,
    input  wire [ 3:0] job_result,
    input  wire [15:0] job_re_count,
    input  wire [ 8:0] job_fail_prb,
    input  wire [31:0] job_cycles,
    output wire        entry_take,
    output wire        slot_free,
    output wire        ring_idle,
    output wire        rsp_wait,
    output wire        halted,
    output wire        fault,
    output wire        irq,

    output wire                  cpl_req_valid,
    input  wire                  cpl_req_ready,
    output wire [AXI_ADDR_W-1:0] cpl_req_addr,
    output wire [         127:0] cpl_req_data,
    input  wire                  cpl_rsp_valid,
    input  wire                  cpl_rsp_err,
    input  wire [           1:0] cpl_rsp_resp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_HI_W = AXI_ADDR_W - 32;
  localparam CPL_SHIFT = 4;
  localparam CPL_BASE_W = AXI_ADDR_W - CPL_SHIFT;
  localparam REG_WORD_LSB = 2;

  // Completion write states
  localparam [1:0] CPL_IDLE = 2'd0;
  localparam [1:0] CPL_REQ = 2'd1;
  localparam [1:0] CPL_WAIT = 2'd2;

  // Interrupt, fault and counter
  reg  [      IRQ_W-1:0] irq_status_reg;
  reg  [      IRQ_W-1:0] irq_status_next;
  reg  [      IRQ_W-1:0] irq_enable_reg;
  reg  [      IRQ_W-1:0] irq_enable_next;
  reg                    halted_reg;
  reg                    halted_next;
  reg                    fault_reg;
  reg                    fault_next;
  reg  [            3:0] fault_cause_reg;
  reg  [            3:0] fault_cause_next;
  reg  [ RING_IDX_W-1:0] fault_slot_reg;
  reg  [ RING_IDX_W-1:0] fault_slot_next;
  reg  [            1:0] fault_resp_reg;
  reg  [            1:0] fault_resp_next;
  reg  [ AXI_ADDR_W-1:0] fault_addr_reg;
  reg  [ AXI_ADDR_W-1:0] fault_addr_next;
  reg  [           31:0] job_count_reg;
  reg  [           31:0] job_count_next;

  // Ring
  wire [ CPL_BASE_W-1:0] cpl_base;
  wire [RING_SIZE_W-1:0] cpl_size;
  wire [ RING_IDX_W-1:0] cpl_tail;
  wire [AXIL_DATA_W-1:0] ring_rd_data;
  reg  [ RING_IDX_W-1:0] cpl_head_reg;
  reg  [ RING_IDX_W-1:0] cpl_head_next;
  reg                    phase_reg;
  reg                    phase_next;

  // Completion write
  reg  [            1:0] cpl_state_reg;
  reg  [            1:0] cpl_state_next;
  reg  [ AXI_ADDR_W-1:0] cpl_addr_reg;
  reg  [ AXI_ADDR_W-1:0] cpl_addr_next;
  reg  [      CPL_W-1:0] cpl_entry_reg;
  reg  [      CPL_W-1:0] cpl_entry_next;

  gsic_regs_ring #(
      .AXI_ADDR_W  (AXI_ADDR_W),
      .ENTRY_SHIFT (CPL_SHIFT),
      .BASE_LO_ADDR(REG_CPL_BASE_LO),
      .BASE_HI_ADDR(REG_CPL_BASE_HI),
      .SIZE_ADDR   (REG_CPL_SIZE),
      .TAIL_ADDR   (REG_CPL_TAIL)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .flush_done  (flush_done),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr_addr (reg_wr_addr),
      .reg_wr_data (reg_wr_data),
      .reg_wr_strb (reg_wr_strb),
      .reg_rd_addr (reg_rd_addr),
      .reg_rd_data (ring_rd_data),
      .base        (cpl_base),
      .size        (cpl_size),
      .tail        (cpl_tail)
  );

  wire [AXIL_ADDR_W-1:REG_WORD_LSB] wr_word = reg_wr_addr;
  wire wr_irq_status = reg_wr_valid && (wr_word == REG_IRQ_STATUS[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_irq_enable = reg_wr_valid && (wr_word == REG_IRQ_ENABLE[AXIL_ADDR_W-1:REG_WORD_LSB]);
  // The enable and W1C bits all sit in byte 0
  wire [IRQ_W-1:0] irq_enable_written = reg_wr_strb[0] ? reg_wr_data[IRQ_W-1:0] : irq_enable_reg;
  wire [IRQ_W-1:0] irq_clear = reg_wr_strb[0] ? reg_wr_data[IRQ_W-1:0] : {IRQ_W{1'b0}};

  // A free slot must remain after the ones already reserved
  wire cpl_reserved = (cpl_state_reg != CPL_IDLE);
  wire [RING_SIZE_W:0] cpl_probe = {2'b00, cpl_head_reg} + {{RING_SIZE_W{1'b0}}, cpl_reserved} +
      1'b1;
  wire [RING_IDX_W-1:0] cpl_probe_wrap = cpl_probe[RING_IDX_W-1:0] - cpl_size[RING_IDX_W-1:0];
  wire cpl_probe_over = (cpl_probe >= {1'b0, cpl_size});
  wire [RING_IDX_W-1:0] cpl_probe_index = cpl_probe_over ? cpl_probe_wrap :
      cpl_probe[RING_IDX_W-1:0];

  // Completion decisions
  wire cpl_build = job_end && (cpl_state_reg == CPL_IDLE) && !halted_reg && !flush;
  wire cpl_take = cpl_req_valid && cpl_req_ready;
  wire cpl_back = cpl_rsp_valid && (cpl_state_reg == CPL_WAIT);
  wire cpl_posted = cpl_back && !cpl_rsp_err && !flush;
  wire cpl_failed = cpl_back && cpl_rsp_err && !flush;

  // Ring step modulo the ring size
  wire cpl_head_last = ({1'b0, cpl_head_reg} == cpl_size - 1'b1);
  wire [RING_IDX_W-1:0] cpl_head_step = cpl_head_last ? {RING_IDX_W{1'b0}} : cpl_head_reg + 1'b1;

  always @* begin
    irq_status_next  = irq_status_reg;
    irq_enable_next  = irq_enable_reg;
    halted_next      = halted_reg;
    fault_next       = fault_reg;
    fault_cause_next = fault_cause_reg;
    fault_slot_next  = fault_slot_reg;
    fault_resp_next  = fault_resp_reg;
    fault_addr_next  = fault_addr_reg;
    job_count_next   = job_count_reg;
    cpl_head_next    = cpl_head_reg;
    phase_next       = phase_reg;
    cpl_state_next   = cpl_state_reg;
    cpl_addr_next    = cpl_addr_reg;
    cpl_entry_next   = cpl_entry_reg;

    // Firmware writes
    if (wr_irq_status) begin
      irq_status_next = irq_status_reg & ~irq_clear;
    end
    if (wr_irq_enable) begin
      irq_enable_next = irq_enable_written;
    end

    // Completion entry into the ring slot at CPL_HEAD
    if (cpl_build) begin
      cpl_state_next = CPL_REQ;
      cpl_addr_next = {
        cpl_base + {{(CPL_BASE_W - RING_IDX_W) {1'b0}}, cpl_head_reg}, {CPL_SHIFT{1'b0}}
      };
      cpl_entry_next = {CPL_W{1'b0}};
      cpl_entry_next[CPL_TAG_LSB+:TAG_W] = job_tag;
      cpl_entry_next[CPL_STATUS_LSB+:STATUS_W] = job_result;
      cpl_entry_next[CPL_INDEX_LSB+:RING_IDX_W] = job_index;
      cpl_entry_next[CPL_PHASE_LSB] = phase_reg;
      cpl_entry_next[CPL_RE_COUNT_LSB+:RE_W] = job_re_count;
      cpl_entry_next[CPL_FAIL_PRB_LSB+:PRB_W] = job_fail_prb;
      cpl_entry_next[CPL_CYCLES_LSB+:CYCLE_W] = job_cycles;
    end
    if (cpl_take) begin
      cpl_state_next = CPL_WAIT;
    end
    if (cpl_back) begin
      cpl_state_next = CPL_IDLE;
    end
    if (cpl_posted) begin
      cpl_head_next = cpl_head_step;
      if (cpl_head_step == {RING_IDX_W{1'b0}}) begin
        phase_next = !phase_reg;
      end
      job_count_next = job_count_reg + 1'b1;
      irq_status_next[IRQ_CPL_BIT] = 1'b1;
    end
    if (cpl_failed) begin
      halted_next = 1'b1;
      fault_next = 1'b1;
      fault_cause_next = FAULT_CPL_WRITE;
      fault_slot_next = cpl_head_reg;
      fault_resp_next = cpl_rsp_resp;
      fault_addr_next = cpl_addr_reg;
      irq_status_next[IRQ_FAULT_BIT] = 1'b1;
    end

    // Queue reset: a request not yet taken is dropped, a write in flight is
    // waited for, and the ring restarts once the drain is done
    if (flush && (cpl_state_reg == CPL_REQ)) begin
      cpl_state_next = CPL_IDLE;
    end
    if (flush_done) begin
      cpl_head_next                 = {RING_IDX_W{1'b0}};
      phase_next                    = 1'b1;
      halted_next                   = 1'b0;
      fault_next                    = 1'b0;
      fault_cause_next              = 4'd0;
      fault_slot_next               = {RING_IDX_W{1'b0}};
      fault_resp_next               = RESP_OKAY;
      fault_addr_next               = {AXI_ADDR_W{1'b0}};
      job_count_next                = 32'd0;
      cpl_state_next                = CPL_IDLE;
      irq_status_next[IRQ_IDLE_BIT] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg  <= {IRQ_W{1'b0}};
      irq_enable_reg  <= {IRQ_W{1'b0}};
      halted_reg      <= 1'b0;
      fault_reg       <= 1'b0;
      fault_cause_reg <= 4'd0;
      fault_slot_reg  <= {RING_IDX_W{1'b0}};
      fault_resp_reg  <= RESP_OKAY;
      fault_addr_reg  <= {AXI_ADDR_W{1'b0}};
      job_count_reg   <= 32'd0;
      cpl_head_reg    <= {RING_IDX_W{1'b0}};
      phase_reg       <= 1'b1;
      cpl_state_reg   <= CPL_IDLE;
      cpl_addr_reg    <= {AXI_ADDR_W{1'b0}};
      cpl_entry_reg   <= {CPL_W{1'b0}};
    end else begin
      irq_status_reg  <= irq_status_next;
      irq_enable_reg  <= irq_enable_next;
      halted_reg      <= halted_next;
      fault_reg       <= fault_next;
      fault_cause_reg <= fault_cause_next;
      fault_slot_reg  <= fault_slot_next;
      fault_resp_reg  <= fault_resp_next;
      fault_addr_reg  <= fault_addr_next;
      job_count_reg   <= job_count_next;
      cpl_head_reg    <= cpl_head_next;
      phase_reg       <= phase_next;
      cpl_state_reg   <= cpl_state_next;
      cpl_addr_reg    <= cpl_addr_next;
      cpl_entry_reg   <= cpl_entry_next;
    end
  end

  // Register reads, zero outside this block's addresses
  wire [AXIL_ADDR_W-1:REG_WORD_LSB] rd_word = reg_rd_addr;
  always @* begin
    reg_rd_data = 32'd0;
    case (rd_word)
      REG_IRQ_STATUS[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[IRQ_W-1:0] = irq_status_reg;
      REG_IRQ_ENABLE[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[IRQ_W-1:0] = irq_enable_reg;
      REG_CPL_HEAD[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[RING_IDX_W-1:0] = cpl_head_reg;
      REG_FAULT_INFO[AXIL_ADDR_W-1:REG_WORD_LSB]: begin
        reg_rd_data[3:0]   = fault_cause_reg;
        reg_rd_data[15:8]  = fault_slot_reg;
        reg_rd_data[17:16] = fault_resp_reg;
      end
      REG_FAULT_ADDR_LO[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = fault_addr_reg[31:0];
      REG_FAULT_ADDR_HI[AXIL_ADDR_W-1:REG_WORD_LSB]:
      reg_rd_data[ADDR_HI_W-1:0] = fault_addr_reg[AXI_ADDR_W-1:32];
      REG_JOB_COUNT[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = job_count_reg;
      default: reg_rd_data = ring_rd_data;
    endcase
  end

  // Outputs
  assign entry_take    = cpl_build;
  assign slot_free     = (cpl_probe_index != cpl_tail);
  assign ring_idle     = (cpl_state_reg == CPL_IDLE);
  assign rsp_wait      = (cpl_state_reg == CPL_WAIT);
  assign halted        = halted_reg;
  assign fault         = fault_reg;
  assign irq           = rst_n && |(irq_status_reg & irq_enable_reg);
  assign cpl_req_valid = rst_n && (cpl_state_reg == CPL_REQ) && !flush;
  assign cpl_req_addr  = cpl_addr_reg;
  assign cpl_req_data  = cpl_entry_reg;

endmodule
