// Prior buffer of gsic_rd: 12 beat slots in a 1R1W RAM.
// A slot is free, reserved (burst issued, beat not landed) or held (landed,
// not yet taken). Beats land in stream order into the next reserved slot, and
// a beat dropped at landing frees its reservation instead. The head beat is
// read ahead into the RAM's output register and leaves on pb_ready, which
// frees its slot.
module gsic_rd_pbuf (
    clk,
    rst_n,
    clear,
    stop,
    reserve,
    reserve_beats,
    wr_en,
    wr_data,
    drop,
    free_slots,
    reserved,
    held,
    pb_valid,
    pb_ready,
    pb_data
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BURST_W = 3;
  localparam SLOT_ADDR_W = 4;
  localparam SLOT_COUNT_W = 4;
  localparam [SLOT_ADDR_W-1:0] SLOT_LAST = PBUF_BEATS - 1;
  localparam [SLOT_COUNT_W-1:0] SLOTS_ALL = PBUF_BEATS;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire stop;
  input wire reserve;
  input wire [BURST_W-1:0] reserve_beats;
  input wire wr_en;
  input wire [AXI_DATA_W-1:0] wr_data;
  input wire drop;
  output wire [SLOT_COUNT_W-1:0] free_slots;
  output wire [SLOT_COUNT_W-1:0] reserved;
  output wire [SLOT_COUNT_W-1:0] held;
  output wire pb_valid;
  input wire pb_ready;
  output wire [AXI_DATA_W-1:0] pb_data;

  reg [SLOT_COUNT_W-1:0] free_reg;
  reg [SLOT_COUNT_W-1:0] free_next;
  reg [SLOT_COUNT_W-1:0] reserved_reg;
  reg [SLOT_COUNT_W-1:0] reserved_next;
  reg [SLOT_COUNT_W-1:0] stored_reg;
  reg [SLOT_COUNT_W-1:0] stored_next;
  reg [SLOT_ADDR_W-1:0] wr_ptr_reg;
  reg [SLOT_ADDR_W-1:0] wr_ptr_next;
  reg [SLOT_ADDR_W-1:0] rd_ptr_reg;
  reg [SLOT_ADDR_W-1:0] rd_ptr_next;
  reg out_valid_reg;
  reg out_valid_next;

  // The head moves into the output register when it is empty or being taken
  wire pop = out_valid_reg && pb_ready && !stop;
  wire ram_read = (stored_reg != {SLOT_COUNT_W{1'b0}}) && (!out_valid_reg || pop) && !clear;

  gsic_ram_1r1w #(
      .WIDTH (AXI_DATA_W),
      .DEPTH (PBUF_BEATS),
      .ADDR_W(SLOT_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(wr_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(pb_data)
  );

  // Slot counts and pointers
  always @* begin
    free_next      = free_reg;
    reserved_next  = reserved_reg;
    stored_next    = stored_reg;
    wr_ptr_next    = wr_ptr_reg;
    rd_ptr_next    = rd_ptr_reg;
    out_valid_next = out_valid_reg;

    if (reserve) begin
      free_next     = free_next - {{(SLOT_COUNT_W - BURST_W) {1'b0}}, reserve_beats};
      reserved_next = reserved_next + {{(SLOT_COUNT_W - BURST_W) {1'b0}}, reserve_beats};
    end
    if (wr_en || drop) begin
      reserved_next = reserved_next - 1'b1;
    end
    if (drop) begin
      free_next = free_next + 1'b1;
    end
    if (pop) begin
      free_next = free_next + 1'b1;
    end

    if (wr_en) begin
      wr_ptr_next = (wr_ptr_reg == SLOT_LAST) ? {SLOT_ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (ram_read) begin
      rd_ptr_next = (rd_ptr_reg == SLOT_LAST) ? {SLOT_ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (wr_en && !ram_read) begin
      stored_next = stored_reg + 1'b1;
    end else if (!wr_en && ram_read) begin
      stored_next = stored_reg - 1'b1;
    end
    if (ram_read) begin
      out_valid_next = 1'b1;
    end else if (pop) begin
      out_valid_next = 1'b0;
    end

    if (clear) begin
      free_next      = SLOTS_ALL;
      reserved_next  = {SLOT_COUNT_W{1'b0}};
      stored_next    = {SLOT_COUNT_W{1'b0}};
      wr_ptr_next    = {SLOT_ADDR_W{1'b0}};
      rd_ptr_next    = {SLOT_ADDR_W{1'b0}};
      out_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg      <= SLOTS_ALL;
      reserved_reg  <= {SLOT_COUNT_W{1'b0}};
      stored_reg    <= {SLOT_COUNT_W{1'b0}};
      wr_ptr_reg    <= {SLOT_ADDR_W{1'b0}};
      rd_ptr_reg    <= {SLOT_ADDR_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      free_reg      <= free_next;
      reserved_reg  <= reserved_next;
      stored_reg    <= stored_next;
      wr_ptr_reg    <= wr_ptr_next;
      rd_ptr_reg    <= rd_ptr_next;
      out_valid_reg <= out_valid_next;
    end
  end

  assign free_slots = free_reg;
  assign reserved   = reserved_reg;
  assign held       = stored_reg + {{(SLOT_COUNT_W - 1) {1'b0}}, out_valid_reg};
  assign pb_valid   = out_valid_reg && !stop;

endmodule
