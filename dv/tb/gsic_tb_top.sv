// Top-level testbench: runs one case folder given by +case=DIR
module gsic_tb_top #(
    parameter int NUM_ANT = 64,
    parameter int MAX_LAYERS = 16
);
  import gsic_tb_pkg::*;

  localparam AXI_ADDR_W = 40;
  localparam POWER_ON_RESET_CYCLES = 16;

  // Clock and reset
  logic clk;
  logic power_on_reset = 1'b1;
  logic fw_reset;
  wire  rst_n = !(power_on_reset || fw_reset);

  // The cycle count for reports and timeouts moves at the falling edge, so
  // every process sees the same value at a rising edge.
  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      cycle <= cycle + 1;
    end
  end

  // AXI4-Lite
  wire                   s_axil_awvalid;
  wire                   s_axil_awready;
  wire  [          11:0] s_axil_awaddr;
  wire  [           2:0] s_axil_awprot;
  wire                   s_axil_wvalid;
  wire                   s_axil_wready;
  wire  [          31:0] s_axil_wdata;
  wire  [           3:0] s_axil_wstrb;
  wire                   s_axil_bvalid;
  wire                   s_axil_bready;
  wire  [           1:0] s_axil_bresp;
  wire                   s_axil_arvalid;
  wire                   s_axil_arready;
  wire  [          11:0] s_axil_araddr;
  wire  [           2:0] s_axil_arprot;
  wire                   s_axil_rvalid;
  wire                   s_axil_rready;
  wire  [          31:0] s_axil_rdata;
  wire  [           1:0] s_axil_rresp;

  // AXI4 memory
  wire                   m_axi_arvalid;
  wire                   m_axi_arready;
  wire  [           3:0] m_axi_arid;
  wire  [AXI_ADDR_W-1:0] m_axi_araddr;
  wire  [           7:0] m_axi_arlen;
  wire  [           2:0] m_axi_arsize;
  wire  [           1:0] m_axi_arburst;
  wire  [           3:0] m_axi_arcache;
  wire  [           2:0] m_axi_arprot;
  wire                   m_axi_rvalid;
  wire                   m_axi_rready;
  wire  [           3:0] m_axi_rid;
  wire  [        1023:0] m_axi_rdata;
  wire  [           1:0] m_axi_rresp;
  wire                   m_axi_rlast;
  wire                   m_axi_awvalid;
  wire                   m_axi_awready;
  wire  [           3:0] m_axi_awid;
  wire  [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire  [           7:0] m_axi_awlen;
  wire  [           2:0] m_axi_awsize;
  wire  [           1:0] m_axi_awburst;
  wire  [           3:0] m_axi_awcache;
  wire  [           2:0] m_axi_awprot;
  wire                   m_axi_wvalid;
  wire                   m_axi_wready;
  wire  [        1023:0] m_axi_wdata;
  wire  [         127:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_bvalid;
  wire                   m_axi_bready;
  wire  [           3:0] m_axi_bid;
  wire  [           1:0] m_axi_bresp;

  wire                   irq;

  // Testbench control
  logic                  load_request = 1'b0;
  wire                   loaded;
  logic                  program_start = 1'b0;
  wire                   program_done;
  logic                  final_check = 1'b0;
  wire                   final_done;
  wire                   cpl_valid;
  wire  [           7:0] cpl_slot;
  wire  [         127:0] cpl_entry;
  wire  [          63:0] ring_base;
  wire  [           8:0] ring_size;
  wire  [           7:0] ring_tail;
  wire                   ring_reset_pending;
  wire                   ring_restart;

  gsic_top #(
      .NUM_ANT(NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) dut (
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

  gsic_axi_mem #(
      .ADDR_W(AXI_ADDR_W)
  ) memory_slave (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid(m_axi_arid),
      .s_axi_araddr(m_axi_araddr),
      .s_axi_arlen(m_axi_arlen),
      .s_axi_arsize(m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot(m_axi_arprot),
      .s_axi_rvalid(m_axi_rvalid),
      .s_axi_rready(m_axi_rready),
      .s_axi_rid(m_axi_rid),
      .s_axi_rdata(m_axi_rdata),
      .s_axi_rresp(m_axi_rresp),
      .s_axi_rlast(m_axi_rlast),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_awid(m_axi_awid),
      .s_axi_awaddr(m_axi_awaddr),
      .s_axi_awlen(m_axi_awlen),
      .s_axi_awsize(m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot(m_axi_awprot),
      .s_axi_wvalid(m_axi_wvalid),
      .s_axi_wready(m_axi_wready),
      .s_axi_wdata(m_axi_wdata),
      .s_axi_wstrb(m_axi_wstrb),
      .s_axi_wlast(m_axi_wlast),
      .s_axi_bvalid(m_axi_bvalid),
      .s_axi_bready(m_axi_bready),
      .s_axi_bid(m_axi_bid),
      .s_axi_bresp(m_axi_bresp)
  );

  gsic_fw_model #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) firmware (
      .clk(clk),
      .rst_n(rst_n),
      .reset_request(fw_reset),
      .program_start(program_start),
      .program_done(program_done),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_awaddr(s_axil_awaddr),
      .m_axil_awprot(s_axil_awprot),
      .m_axil_wvalid(s_axil_wvalid),
      .m_axil_wready(s_axil_wready),
      .m_axil_wdata(s_axil_wdata),
      .m_axil_wstrb(s_axil_wstrb),
      .m_axil_bvalid(s_axil_bvalid),
      .m_axil_bready(s_axil_bready),
      .m_axil_bresp(s_axil_bresp),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_araddr(s_axil_araddr),
      .m_axil_arprot(s_axil_arprot),
      .m_axil_rvalid(s_axil_rvalid),
      .m_axil_rready(s_axil_rready),
      .m_axil_rdata(s_axil_rdata),
      .m_axil_rresp(s_axil_rresp),
      .irq(irq),
      .cpl_valid(cpl_valid),
      .cpl_slot(cpl_slot),
      .cpl_entry(cpl_entry),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_tail(ring_tail),
      .ring_reset_pending(ring_reset_pending),
      .ring_restart(ring_restart)
  );

  gsic_slot_producer slot_producer (
      .load_request(load_request),
      .loaded(loaded)
  );

  gsic_scoreboard #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_valid(cpl_valid),
      .cpl_slot(cpl_slot),
      .cpl_entry(cpl_entry),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_tail(ring_tail),
      .ring_reset_pending(ring_reset_pending),
      .ring_restart(ring_restart),
      .final_check(final_check),
      .final_done(final_done)
  );

  // Watchdog
  always @(posedge clk) begin
    if (setup != null && setup.watchdog != 0 && cycle > setup.watchdog) begin
      string traffic;
      traffic = traffic_text();
      fail($sformatf(
           "watchdog: the program did not end within %0d cycles (%s)", setup.watchdog, traffic));
    end
  end

  // Run
  initial begin
    int unsigned seed_override;
    string mode;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL <none>: no +case=DIR given");
      $fatal(1, "no case");
    end
    while (case_dir.len() > 1 && case_dir[case_dir.len()-1] == "/") begin
      case_dir = case_dir.substr(0, case_dir.len() - 2);
    end
    case_name = case_dir;
    for (int i = case_dir.len() - 1; i >= 0; i--) begin
      if (case_dir[i] == "/") begin
        case_name = case_dir.substr(i + 1, case_dir.len() - 1);
        break;
      end
    end

    setup = new;
    setup.parse({case_dir, "/setup.txt"});
    if (setup.num_ant != NUM_ANT || setup.max_layers != MAX_LAYERS)
      fail($sformatf(
           "the case is for the %0dx%0d build, this testbench runs gsic_top at %0dx%0d",
           setup.num_ant,
           setup.max_layers,
           NUM_ANT,
           MAX_LAYERS
           ));
    expected = new;
    expected.parse({case_dir, "/expect.txt"});
    memory   = new;
    run_seed = setup.seed;
    if ($value$plusargs("seed=%d", seed_override)) run_seed = seed_override;
    mode = setup.irq_mode ? string'("interrupt") : string'("polling");
    note($sformatf(
         "case %s seed %0d, build %0dx%0d, release %s: read latency %0d, write latency %0d, backpressure %0d%%, watchdog %0d, %s",
         case_name,
         run_seed,
         NUM_ANT,
         MAX_LAYERS,
         setup.spec_release,
         setup.rd_latency,
         setup.wr_latency,
         setup.backpressure,
         setup.watchdog,
         mode
         ));

    load_request = 1'b1;
    wait (loaded);

    repeat (POWER_ON_RESET_CYCLES) @(posedge clk);
    power_on_reset <= 1'b0;
    program_start  <= 1'b1;

    wait (program_done);
    @(posedge clk);
    final_check <= 1'b1;
    wait (final_done);
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
