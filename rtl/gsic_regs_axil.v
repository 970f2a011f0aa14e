// AXI4-Lite slave front end of the register block.
// AW, W and AR are each captured in their own holding register, so every
// ready depends on local state only. A write is performed in the cycle after
// the later of its AW and W handshakes, whatever BREADY does, and its B
// response joins a count of owed responses. AW and W are taken only while that
// count has room for the write, and a read is answered one cycle after its
// address is captured.
module gsic_regs_axil (
    input wire clk,
    input wire rst_n,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    // Registers are word addressed, and WSTRB selects the bytes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire        reg_wr_valid,
    output wire [11:2] reg_wr_addr,
    output wire [31:0] reg_wr_data,
    output wire [ 3:0] reg_wr_strb,
    output wire [11:2] reg_rd_addr,
    input  wire [31:0] reg_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = AXIL_DATA_W / 8;
  localparam WORD_LSB = 2;
  localparam B_COUNT_W = 2;
  localparam [B_COUNT_W-1:0] B_OWED_MAX = 2'd3;

  // Write address and data holding registers
  reg                           aw_full_reg;
  reg                           aw_full_next;
  reg  [AXIL_ADDR_W-1:WORD_LSB] aw_addr_reg;
  reg                           w_full_reg;
  reg                           w_full_next;
  reg  [       AXIL_DATA_W-1:0] w_data_reg;
  reg  [            STRB_W-1:0] w_strb_reg;
  reg  [         B_COUNT_W-1:0] b_owed_reg;
  reg  [         B_COUNT_W-1:0] b_owed_next;

  // Read address and data
  reg                           ar_full_reg;
  reg                           ar_full_next;
  reg  [AXIL_ADDR_W-1:WORD_LSB] ar_addr_reg;
  reg                           rvalid_reg;
  reg                           rvalid_next;
  reg  [       AXIL_DATA_W-1:0] rdata_reg;

  wire                          aw_take = s_axil_awvalid && s_axil_awready;
  wire                          w_take = s_axil_wvalid && s_axil_wready;
  wire                          bvalid = (b_owed_reg != {B_COUNT_W{1'b0}});
  wire                          b_done = bvalid && s_axil_bready;
  wire                          ar_take = s_axil_arvalid && s_axil_arready;
  wire                          r_done = rvalid_reg && s_axil_rready;

  // The write is done as soon as both halves are held
  wire                          write_fire = aw_full_reg && w_full_reg;
  wire                          read_fire = ar_full_reg && !rvalid_reg;

  // A write taken now is performed next cycle, when the count may hold one
  // more response from the write firing now, so we leave room for both
  wire [         B_COUNT_W-1:0] b_room_limit = write_fire ? B_OWED_MAX - 1'b1 : B_OWED_MAX;
  wire                          b_room = (b_owed_reg < b_room_limit);

  assign s_axil_awready = rst_n && b_room && (!aw_full_reg || write_fire);
  assign s_axil_wready  = rst_n && b_room && (!w_full_reg || write_fire);
  assign s_axil_arready = rst_n && !ar_full_reg;

  always @* begin
    aw_full_next = aw_full_reg;
    w_full_next  = w_full_reg;
    b_owed_next  = b_owed_reg;
    ar_full_next = ar_full_reg;
    rvalid_next  = rvalid_reg;

    // Write side
    if (write_fire) begin
      aw_full_next = 1'b0;
      w_full_next  = 1'b0;
    end
    if (aw_take) begin
      aw_full_next = 1'b1;
    end
    if (w_take) begin
      w_full_next = 1'b1;
    end
    if (write_fire && !b_done) begin
      b_owed_next = b_owed_reg + 1'b1;
    end else if (!write_fire && b_done) begin
      b_owed_next = b_owed_reg - 1'b1;
    end

    // Read side
    if (ar_take) begin
      ar_full_next = 1'b1;
    end
    if (read_fire) begin
      ar_full_next = 1'b0;
      rvalid_next  = 1'b1;
    end
    if (r_done) begin
      rvalid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      b_owed_reg  <= {B_COUNT_W{1'b0}};
      ar_full_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      aw_full_reg <= aw_full_next;
      w_full_reg  <= w_full_next;
      b_owed_reg  <= b_owed_next;
      ar_full_reg <= ar_full_next;
      rvalid_reg  <= rvalid_next;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr[AXIL_ADDR_W-1:WORD_LSB];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr[AXIL_ADDR_W-1:WORD_LSB];
    end
    if (read_fire) begin
      rdata_reg <= reg_rd_data;
    end
  end

  assign reg_wr_valid  = write_fire;
  assign reg_wr_addr   = aw_addr_reg;
  assign reg_wr_data   = w_data_reg;
  assign reg_wr_strb   = w_strb_reg;
  assign reg_rd_addr   = ar_addr_reg;

  assign s_axil_bvalid = rst_n && bvalid;
  assign s_axil_bresp  = RESP_OKAY;
  assign s_axil_rvalid = rst_n && rvalid_reg;
  assign s_axil_rdata  = rdata_reg;
  assign s_axil_rresp  = RESP_OKAY;

endmodule
