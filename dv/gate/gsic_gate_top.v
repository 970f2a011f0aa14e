// gsic_top around the synthesized netlist, for the gate-level runs.
// The netlist is built at one size, given by the GSIC_NETLIST_ macros when it
// is not the full size, and any other parameter value stops the run.
`ifndef GSIC_NETLIST_NUM_ANT
`define GSIC_NETLIST_NUM_ANT 64
`endif
`ifndef GSIC_NETLIST_MAX_LAYERS
`define GSIC_NETLIST_MAX_LAYERS 16
`endif

module gsic_top #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16,
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite register slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // AXI4 memory master, read channels
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [           3:0] m_axi_arid,
    output wire [AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,
    input  wire [           3:0] m_axi_rid,
    input  wire [        1023:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,

    // AXI4 memory master, write channels
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [        1023:0] m_axi_wdata,
    output wire [         127:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    input  wire [           3:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,

    output wire irq
);

  localparam NETLIST_NUM_ANT = `GSIC_NETLIST_NUM_ANT;
  localparam NETLIST_MAX_LAYERS = `GSIC_NETLIST_MAX_LAYERS;
  localparam NETLIST_AXI_ADDR_W = 40;

  initial begin
    if (NUM_ANT != NETLIST_NUM_ANT || MAX_LAYERS != NETLIST_MAX_LAYERS ||
        AXI_ADDR_W != NETLIST_AXI_ADDR_W) begin
      $display("FAIL gate: gsic_top parameters differ from the synthesized netlist");
      $finish;
    end
  end

  gsic_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

endmodule
