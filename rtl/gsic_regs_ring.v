// Base, size and tail registers of one ring in memory.
// Firmware writes reach us with their byte strobes, and each register takes
// the strobed bytes over its old value. A size outside 2 to 256 is ignored,
// and the tail ignores writes during a queue reset and clears when it ends.
module gsic_regs_ring #(
    parameter AXI_ADDR_W = 40,
    parameter ENTRY_SHIFT = 6,
    parameter [11:0] BASE_LO_ADDR = 12'h020,
    parameter [11:0] BASE_HI_ADDR = 12'h024,
    parameter [11:0] SIZE_ADDR = 12'h028,
    parameter [11:0] TAIL_ADDR = 12'h02C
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

    output wire [AXI_ADDR_W-ENTRY_SHIFT-1:0] base,
    output wire [                       8:0] size,
    output wire [                       7:0] tail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_HI_W = AXI_ADDR_W - 32;
  localparam BASE_W = AXI_ADDR_W - ENTRY_SHIFT;
  localparam BASE_LO_W = 32 - ENTRY_SHIFT;
  localparam [RING_SIZE_W-1:0] RING_SIZE_MIN = 2;
  localparam [RING_SIZE_W-1:0] RING_SIZE_MAX = RING_MAX;
  localparam REG_WORD_LSB = 2;

  reg [     BASE_W-1:0] base_reg;
  reg [     BASE_W-1:0] base_next;
  reg [RING_SIZE_W-1:0] size_reg;
  reg [RING_SIZE_W-1:0] size_next;
  reg [ RING_IDX_W-1:0] tail_reg;
  reg [ RING_IDX_W-1:0] tail_next;

  // Byte strobes merged into the old value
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

  // Register words as read
  wire [31:0] base_lo_word = {base_reg[BASE_LO_W-1:0], {ENTRY_SHIFT{1'b0}}};
  wire [31:0] base_hi_word = {{(64 - AXI_ADDR_W) {1'b0}}, base_reg[BASE_W-1:BASE_LO_W]};
  wire [31:0] size_word = {{(32 - RING_SIZE_W) {1'b0}}, size_reg};
  wire [31:0] tail_word = {{(32 - RING_IDX_W) {1'b0}}, tail_reg};

  wire wr_base_lo = reg_wr_valid && (reg_wr_addr == BASE_LO_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_base_hi = reg_wr_valid && (reg_wr_addr == BASE_HI_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_size = reg_wr_valid && (reg_wr_addr == SIZE_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]);
  wire wr_tail = reg_wr_valid && (reg_wr_addr == TAIL_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]);

  // Each register keeps only its own field of the merged word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] base_lo_merged = merge_bytes(base_lo_word, reg_wr_data, reg_wr_strb);
  wire [31:0] base_hi_merged = merge_bytes(base_hi_word, reg_wr_data, reg_wr_strb);
  wire [31:0] size_merged = merge_bytes(size_word, reg_wr_data, reg_wr_strb);
  wire [31:0] tail_merged = merge_bytes(tail_word, reg_wr_data, reg_wr_strb);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [RING_SIZE_W-1:0] size_value = size_merged[RING_SIZE_W-1:0];
  wire size_ok = (size_value >= RING_SIZE_MIN) && (size_value <= RING_SIZE_MAX);

  always @* begin
    base_next = base_reg;
    size_next = size_reg;
    tail_next = tail_reg;
    if (wr_base_lo) begin
      base_next[BASE_LO_W-1:0] = base_lo_merged[31:ENTRY_SHIFT];
    end
    if (wr_base_hi) begin
      base_next[BASE_W-1:BASE_LO_W] = base_hi_merged[ADDR_HI_W-1:0];
    end
    if (wr_size && size_ok) begin
      size_next = size_value;
    end
    if (wr_tail && !flush) begin
      tail_next = tail_merged[RING_IDX_W-1:0];
    end
    if (flush_done) begin
      tail_next = {RING_IDX_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= {BASE_W{1'b0}};
      size_reg <= RING_SIZE_MAX;
      tail_reg <= {RING_IDX_W{1'b0}};
    end else begin
      base_reg <= base_next;
      size_reg <= size_next;
      tail_reg <= tail_next;
    end
  end

  // Register reads, zero outside this ring's addresses
  always @* begin
    reg_rd_data = 32'd0;
    case (reg_rd_addr)
      BASE_LO_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = base_lo_word;
      BASE_HI_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = base_hi_word;
      SIZE_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = size_word;
      TAIL_ADDR[AXIL_ADDR_W-1:REG_WORD_LSB]: reg_rd_data = tail_word;
      default: reg_rd_data = 32'd0;
    endcase
  end

  assign base = base_reg;
  assign size = size_reg;
  assign tail = tail_reg;

endmodule
