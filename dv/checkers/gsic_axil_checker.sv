// AXI4-Lite rules on the register port of gsic_top, both directions, and irq
module gsic_axil_checker (
    input wire clk,
    input wire rst_n,

    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,

    input wire irq
);
  import gsic_tb_pkg::fail;

  localparam COUNT_W = 32;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  wire [9:0] handshakes = {
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rready
  };
  wire [33:0] r_payload = {s_axil_rdata, s_axil_rresp};

  // Accesses taken and answered since reset
  logic [COUNT_W-1:0] aw_count_reg;
  logic [COUNT_W-1:0] w_count_reg;
  logic [COUNT_W-1:0] b_count_reg;
  logic [COUNT_W-1:0] ar_count_reg;
  logic [COUNT_W-1:0] r_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count_reg <= '0;
      w_count_reg  <= '0;
      b_count_reg  <= '0;
      ar_count_reg <= '0;
      r_count_reg  <= '0;
    end else begin
      if (aw_fire) aw_count_reg <= aw_count_reg + 1;
      if (w_fire) w_count_reg <= w_count_reg + 1;
      if (b_fire) b_count_reg <= b_count_reg + 1;
      if (ar_fire) ar_count_reg <= ar_count_reg + 1;
      if (r_fire) r_count_reg <= r_count_reg + 1;
    end
  end

  // Nothing offered or accepted in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid && !irq)
  else
    fail($sformatf(
         "AXI4-Lite: gsic_top drives awready %0d wready %0d bvalid %0d arready %0d rvalid %0d irq %0d while rst_n is low",
         s_axil_awready,
         s_axil_wready,
         s_axil_bvalid,
         s_axil_arready,
         s_axil_rvalid,
         irq
         ));
  assert property (@(posedge clk) !rst_n |-> !s_axil_awvalid && !s_axil_wvalid &&
                   !s_axil_bready && !s_axil_arvalid && !s_axil_rready)
  else fail("AXI4-Lite: the firmware model drives a valid or ready high while rst_n is low");

  // Known handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(handshakes))
  else fail("AXI4-Lite: X on a valid or ready");
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !$isunknown(r_payload))
  else fail("AXI4-Lite: X on read data");

  // Valid held until ready, payload stable meanwhile
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (held_until_ready(s_axil_awvalid, s_axil_awready, {s_axil_awaddr, s_axil_awprot}))
  else fail("AXI4-Lite: AW dropped or changed before AWREADY");
  assert property (held_until_ready(s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb}))
  else fail("AXI4-Lite: W dropped or changed before WREADY");
  assert property (held_until_ready(s_axil_arvalid, s_axil_arready, {s_axil_araddr, s_axil_arprot}))
  else fail("AXI4-Lite: AR dropped or changed before ARREADY");
  assert property (held_until_ready(s_axil_bvalid, s_axil_bready, s_axil_bresp))
  else fail("AXI4-Lite: B dropped or changed before BREADY");
  assert property (held_until_ready(s_axil_rvalid, s_axil_rready, r_payload))
  else fail("AXI4-Lite: R dropped or changed before RREADY");

  // Responses only for accesses taken: a write needs both its address and
  // its data
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |->
                   aw_count_reg != b_count_reg && w_count_reg != b_count_reg)
  else fail("AXI4-Lite: BVALID with no write whose address and data were taken");
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count_reg != r_count_reg)
  else fail("AXI4-Lite: RVALID with no read taken");

  cover property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && s_axil_wvalid && aw_fire && w_fire);
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

endmodule
