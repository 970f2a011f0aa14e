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
  localparam [RING_SIZE_W-1:0] RING_SIZE_MIN = 2;
  localparam [RING_SIZE_W-1:0] RING_SIZE_MAX = RING_MAX;
  localparam REG_WORD_LSB = 2;

  // Completion write states
  localparam [1:0] CPL_IDLE = 2'd0;
  localparam [1:0] CPL_REQ = 2'd1;
  localparam [1:0] CPL_WAIT = 2'd2;

  // Interrupt, fault and counter
  reg [      IRQ_W-1:0] irq_status_reg;
  reg [      IRQ_W-1:0] irq_status_next;
  reg [      IRQ_W-1:0] irq_enable_reg;
  reg [      IRQ_W-1:0] irq_enable_next;
  reg                   halted_reg;
  reg                   halted_next;
  reg                   fault_reg;
  reg                   fault_next;
  reg [            3:0] fault_cause_reg;
  reg [            3:0] fault_cause_next;
  reg [ RING_IDX_W-1:0] fault_slot_reg;
  reg [ RING_IDX_W-1:0] fault_slot_next;
  reg [            1:0] fault_resp_reg;
  reg [            1:0] fault_resp_next;
  reg [ AXI_ADDR_W-1:0] fault_addr_reg;
  reg [ AXI_ADDR_W-1:0] fault_addr_next;
  reg [           31:0] job_count_reg;
  reg [           31:0] job_count_next;

  // Ring
  reg [ CPL_BASE_W-1:0] cpl_base_reg;
  reg [ CPL_BASE_W-1:0] cpl_base_next;
  reg [RING_SIZE_W-1:0] cpl_size_reg;
  reg [RING_SIZE_W-1:0] cpl_size_next;
  reg [ RING_IDX_W-1:0] cpl_tail_reg;
  reg [ RING_IDX_W-1:0] cpl_tail_next;
  reg [ RING_IDX_W-1:0] cpl_head_reg;
  reg [ RING_IDX_W-1:0] cpl_head_next;
  reg                   phase_reg;
  reg                   phase_next;

  // Completion write
  reg [            1:0] cpl_state_reg;
  reg [            1:0] cpl_state_next;
  reg [ AXI_ADDR_W-1:0] cpl_addr_reg;
  reg [ AXI_ADDR_W-1:0] cpl_addr_next;
  reg [      CPL_W-1:0] cpl_entry_reg;
  reg [      CPL_W-1:0] cpl_entry_next;

  // Register writes, byte strobes merged into the old value
  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge_bytes[byte_index*8+:8] = strb[byte_index] ? new_value[byte_index*8+:8] :
            old_value[byte_index*8+:8];
      end
    end
  endfunction

  wire [AXIL_ADDR_W-1:REG_WORD_LSB] wr_word = reg_wr_addr;
  wire wr_irq_status = reg_wr_valid && (wr_word == REG_IRQ_STATUS[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_irq_enable = reg_wr_valid && (wr_word == REG_IRQ_ENABLE[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_cpl_base_lo = reg_wr_valid && (wr_word == REG_CPL_BASE_LO[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_cpl_base_hi = reg_wr_valid && (wr_word == REG_CPL_BASE_HI[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_cpl_size = reg_wr_valid && (wr_word == REG_CPL_SIZE[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_cpl_tail = reg_wr_valid && (wr_word == REG_CPL_TAIL[AXIL_ADDR_W-1:REG_WORD_LSB]);

  // Merged write values. Each register keeps only its own field.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] irq_enable_merged = merge_bytes(
      {{(32 - IRQ_W) {1'b0}}, irq_enable_reg}, reg_wr_data, reg_wr_strb
  );
  wire [31:0] irq_clear = reg_wr_data & {{8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}},
      {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}};
  wire [31:0] cpl_base_lo_merged = merge_bytes(
      {cpl_base_reg[31-CPL_SHIFT:0], {CPL_SHIFT{1'b0}}}, reg_wr_data, reg_wr_strb
  );
  wire [31:0] cpl_base_hi_merged = merge_bytes(
      {
        {(64 - AXI_ADDR_W) {1'b0}}, cpl_base_reg[CPL_BASE_W-1:32-CPL_SHIFT]
      },
      reg_wr_data,
      reg_wr_strb
  );
  wire [31:0] cpl_size_merged = merge_bytes(
      {{(32 - RING_SIZE_W) {1'b0}}, cpl_size_reg}, reg_wr_data, reg_wr_strb
  );
  wire [31:0] cpl_tail_merged = merge_bytes(
      {{(32 - RING_IDX_W) {1'b0}}, cpl_tail_reg}, reg_wr_data, reg_wr_strb
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [RING_SIZE_W-1:0] cpl_size_value = cpl_size_merged[RING_SIZE_W-1:0];
  wire cpl_size_ok = (cpl_size_value >= RING_SIZE_MIN) && (cpl_size_value <= RING_SIZE_MAX);

  // A free slot must remain after the ones already reserved
  wire cpl_reserved = (cpl_state_reg != CPL_IDLE);
  wire [RING_SIZE_W:0] cpl_probe = {2'b00, cpl_head_reg} + {{RING_SIZE_W{1'b0}}, cpl_reserved} +
      1'b1;
  wire [RING_IDX_W-1:0] cpl_probe_wrap = cpl_probe[RING_IDX_W-1:0] - cpl_size_reg[RING_IDX_W-1:0];
  wire cpl_probe_over = (cpl_probe >= {1'b0, cpl_size_reg});
  wire [RING_IDX_W-1:0] cpl_probe_index = cpl_probe_over ? cpl_probe_wrap :
      cpl_probe[RING_IDX_W-1:0];

  // Completion decisions
  wire cpl_build = job_end && (cpl_state_reg == CPL_IDLE) && !halted_reg && !flush;
  wire cpl_take = cpl_req_valid && cpl_req_ready;
  wire cpl_back = cpl_rsp_valid && (cpl_state_reg == CPL_WAIT);
  wire cpl_posted = cpl_back && !cpl_rsp_err && !flush;
  wire cpl_failed = cpl_back && cpl_rsp_err && !flush;

  // Ring step modulo the ring size
  wire cpl_head_last = ({1'b0, cpl_head_reg} == cpl_size_reg - 1'b1);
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
    cpl_base_next    = cpl_base_reg;
    cpl_size_next    = cpl_size_reg;
    cpl_tail_next    = cpl_tail_reg;
    cpl_head_next    = cpl_head_reg;
    phase_next       = phase_reg;
    cpl_state_next   = cpl_state_reg;
    cpl_addr_next    = cpl_addr_reg;
    cpl_entry_next   = cpl_entry_reg;

    // Firmware writes
    if (wr_irq_status) begin
      irq_status_next = irq_status_reg & ~irq_clear[IRQ_W-1:0];
    end
    if (wr_irq_enable) begin
      irq_enable_next = irq_enable_merged[IRQ_W-1:0];
    end
    if (wr_cpl_base_lo) begin
      cpl_base_next[31-CPL_SHIFT:0] = cpl_base_lo_merged[31:CPL_SHIFT];
    end
    if (wr_cpl_base_hi) begin
      cpl_base_next[CPL_BASE_W-1:32-CPL_SHIFT] = cpl_base_hi_merged[ADDR_HI_W-1:0];
    end
    if (wr_cpl_size && cpl_size_ok) begin
      cpl_size_next = cpl_size_value;
    end
    if (wr_cpl_tail && !flush) begin
      cpl_tail_next = cpl_tail_merged[RING_IDX_W-1:0];
    end

    // Completion entry into the ring slot at CPL_HEAD
    if (cpl_build) begin
      cpl_state_next = CPL_REQ;
      cpl_addr_next = {
        cpl_base_reg + {{(CPL_BASE_W - RING_IDX_W) {1'b0}}, cpl_head_reg}, {CPL_SHIFT{1'b0}}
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
      cpl_tail_next                 = {RING_IDX_W{1'b0}};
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
      cpl_base_reg    <= {CPL_BASE_W{1'b0}};
      cpl_size_reg    <= RING_SIZE_MAX;
      cpl_tail_reg    <= {RING_IDX_W{1'b0}};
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
      cpl_base_reg    <= cpl_base_next;
      cpl_size_reg    <= cpl_size_next;
      cpl_tail_reg    <= cpl_tail_next;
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
      REG_CPL_BASE_LO[AXIL_ADDR_W-1:REG_WORD_LSB]:
      reg_rd_data = {cpl_base_reg[31-CPL_SHIFT:0], {CPL_SHIFT{1'b0}}};
      REG_CPL_BASE_HI[AXIL_ADDR_W-1:REG_WORD_LSB]:
      reg_rd_data[ADDR_HI_W-1:0] = cpl_base_reg[CPL_BASE_W-1:32-CPL_SHIFT];
      REG_CPL_SIZE[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[RING_SIZE_W-1:0] = cpl_size_reg;
      REG_CPL_HEAD[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[RING_IDX_W-1:0] = cpl_head_reg;
      REG_CPL_TAIL[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data[RING_IDX_W-1:0] = cpl_tail_reg;
      REG_FAULT_INFO[AXIL_ADDR_W-1:REG_WORD_LSB]: begin
        reg_rd_data[3:0]   = fault_cause_reg;
        reg_rd_data[15:8]  = fault_slot_reg;
        reg_rd_data[17:16] = fault_resp_reg;
      end
      REG_FAULT_ADDR_LO[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = fault_addr_reg[31:0];
      REG_FAULT_ADDR_HI[AXIL_ADDR_W-1:REG_WORD_LSB]:
      reg_rd_data[ADDR_HI_W-1:0] = fault_addr_reg[AXI_ADDR_W-1:32];
      REG_JOB_COUNT[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = job_count_reg;
      default: reg_rd_data = 32'd0;
    endcase
  end

  // Outputs
  assign entry_take    = cpl_build;
  assign slot_free     = (cpl_probe_index != cpl_tail_reg);
  assign ring_idle     = (cpl_state_reg == CPL_IDLE);
  assign rsp_wait      = (cpl_state_reg == CPL_WAIT);
  assign halted        = halted_reg;
  assign fault         = fault_reg;
  assign irq           = rst_n && |(irq_status_reg & irq_enable_reg);
  assign cpl_req_valid = rst_n && (cpl_state_reg == CPL_REQ) && !flush;
  assign cpl_req_addr  = cpl_addr_reg;
  assign cpl_req_data  = cpl_entry_reg;

endmodule
