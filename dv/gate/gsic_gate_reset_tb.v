// Four-state reset check of gsic_top in Icarus, on the RTL or the netlist.
//
// Control outputs are the valid and ready of every AXI4 and AXI4-Lite
// channel and irq, which are sampled in every cycle, and the AXI4-Lite
// response codes. They must be 0 or 1 at every edge after reset. Addresses,
// IDs, lengths, data, strobes and WLAST are payloads that AXI defines only
// while their valid is high, so they may stay X while it is low and are only
// counted then.
`timescale 1ns / 1ps
module gsic_gate_reset_tb #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16
);

  localparam AXI_ADDR_W = 40;
  localparam RESET_CYCLES = 8;
  localparam IDLE_CYCLES = 32;
  localparam READ_TIMEOUT = 64;
  localparam NUM_REGS = 23;
  localparam RESP_OKAY = 2'b00;

  reg clk;
  reg rst_n;

  // AXI4-Lite, driven by the harness
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [11:0] s_axil_awaddr;
  reg [2:0] s_axil_awprot;
  reg s_axil_wvalid;
  wire s_axil_wready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  reg s_axil_bready;
  wire [1:0] s_axil_bresp;
  reg s_axil_arvalid;
  wire s_axil_arready;
  reg [11:0] s_axil_araddr;
  reg [2:0] s_axil_arprot;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  // AXI4 memory side, held idle
  wire m_axi_arvalid;
  reg m_axi_arready;
  wire [3:0] m_axi_arid;
  wire [AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg [3:0] m_axi_rid;
  reg [1023:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [3:0] m_axi_awid;
  wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  reg m_axi_wready;
  wire [1023:0] m_axi_wdata;
  wire [127:0] m_axi_wstrb;
  wire m_axi_wlast;
  reg m_axi_bvalid;
  wire m_axi_bready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;

  wire irq;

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

  // Register map offsets and reset values, from the interface specification
  reg [11:0] reg_offset[0:NUM_REGS-1];
  reg [31:0] reg_reset[0:NUM_REGS-1];

  initial begin
    reg_offset[0] = 12'h000;
    reg_reset[0] = 32'h4753_4943;
    reg_offset[1] = 12'h004;
    reg_reset[1] = 32'h0001_0200;
    reg_offset[2] = 12'h008;
    reg_reset[2] = 32'h0;
    reg_offset[3] = 12'h00c;
    reg_reset[3] = 32'h2;
    reg_offset[4] = 12'h010;
    reg_reset[4] = 32'h0;
    reg_offset[5] = 12'h014;
    reg_reset[5] = 32'h0;
    reg_offset[6] = 12'h018;
    reg_reset[6] = 32'd160;
    reg_offset[7] = 12'h020;
    reg_reset[7] = 32'h0;
    reg_offset[8] = 12'h024;
    reg_reset[8] = 32'h0;
    reg_offset[9] = 12'h028;
    reg_reset[9] = 32'd256;
    reg_offset[10] = 12'h02c;
    reg_reset[10] = 32'h0;
    reg_offset[11] = 12'h030;
    reg_reset[11] = 32'h0;
    reg_offset[12] = 12'h040;
    reg_reset[12] = 32'h0;
    reg_offset[13] = 12'h044;
    reg_reset[13] = 32'h0;
    reg_offset[14] = 12'h048;
    reg_reset[14] = 32'd256;
    reg_offset[15] = 12'h04c;
    reg_reset[15] = 32'h0;
    reg_offset[16] = 12'h050;
    reg_reset[16] = 32'h0;
    reg_offset[17] = 12'h060;
    reg_reset[17] = 32'h0;
    reg_offset[18] = 12'h064;
    reg_reset[18] = 32'h0;
    reg_offset[19] = 12'h068;
    reg_reset[19] = 32'h0;
    reg_offset[20] = 12'h070;
    reg_reset[20] = 32'h0;
    reg_offset[21] = 12'h074;
    reg_reset[21] = 32'h0;
    reg_offset[22] = 12'h01c;
    reg_reset[22] = (1 << 16) | (MAX_LAYERS << 8) | NUM_ANT;
  end

  integer errors;
  integer checks;
  integer payload_x_cycles;
  reg payload_x;
  reg [8*16-1:0] run_name;

  always #5 clk = !clk;

  task fail;
    input [8*96-1:0] text;
    begin
      $display("ERROR %0t: %0s", $time, text);
      errors = errors + 1;
    end
  endtask

  task check_known;
    input [8*16-1:0] name;
    input value_xor;
    begin
      if (value_xor !== 1'b0 && value_xor !== 1'b1) begin
        $display("ERROR %0t: control output %0s is X or Z", $time, name);
        errors = errors + 1;
      end
    end
  endtask

  task check_payload;
    input [8*16-1:0] name;
    input valid;
    input payload_xor;
    begin
      if (payload_xor !== 1'b0 && payload_xor !== 1'b1) begin
        if (valid === 1'b1) begin
          $display("ERROR %0t: %0s payload is X or Z while its valid is high", $time, name);
          errors = errors + 1;
        end else begin
          payload_x = 1'b1;
        end
      end
    end
  endtask

  // Control outputs
  task check_control;
    begin
      checks = checks + 1;
      payload_x = 1'b0;
      check_known("s_axil_awready", ^s_axil_awready);
      check_known("s_axil_wready", ^s_axil_wready);
      check_known("s_axil_bvalid", ^s_axil_bvalid);
      check_known("s_axil_bresp", ^s_axil_bresp);
      check_known("s_axil_arready", ^s_axil_arready);
      check_known("s_axil_rvalid", ^s_axil_rvalid);
      check_known("s_axil_rresp", ^s_axil_rresp);
      check_known("m_axi_arvalid", ^m_axi_arvalid);
      check_known("m_axi_rready", ^m_axi_rready);
      check_known("m_axi_awvalid", ^m_axi_awvalid);
      check_known("m_axi_wvalid", ^m_axi_wvalid);
      check_known("m_axi_bready", ^m_axi_bready);
      check_known("irq", ^irq);

      // Payloads behind a high valid must be known, behind a low one are counted
      check_payload("m_axi_ar", m_axi_arvalid, ^{m_axi_arid, m_axi_araddr, m_axi_arlen,
                                                 m_axi_arsize, m_axi_arburst, m_axi_arcache,
                                                 m_axi_arprot});
      check_payload("m_axi_aw", m_axi_awvalid, ^{m_axi_awid, m_axi_awaddr, m_axi_awlen,
                                                 m_axi_awsize, m_axi_awburst, m_axi_awcache,
                                                 m_axi_awprot});
      check_payload("m_axi_w", m_axi_wvalid, ^{m_axi_wdata, m_axi_wstrb, m_axi_wlast});
      check_payload("s_axil_r", s_axil_rvalid, ^s_axil_rdata);
      if (payload_x) begin
        payload_x_cycles = payload_x_cycles + 1;
      end
    end
  endtask

  // While rst_n is low every valid and ready output must be low and irq low
  task check_reset_outputs;
    begin
      if ({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
           m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq}
          !== 11'b0) begin
        fail("a valid, ready or irq output is not 0 while rst_n is low");
      end
    end
  endtask

  // Idle cycles with the control outputs checked at every falling edge
  task idle;
    input integer cycles;
    integer cycle;
    begin
      for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
        @(negedge clk);
        check_control;
      end
    end
  endtask

  // One register read, the address held until taken and the data checked.
  // Inputs change and outputs are sampled at the falling edge.
  task read_register;
    input [11:0] offset;
    input [31:0] expected;
    integer wait_cycles;
    reg taken;
    begin
      s_axil_araddr = offset;
      s_axil_arvalid = 1'b1;
      taken = 1'b0;
      wait_cycles = 0;
      while (!taken && wait_cycles < READ_TIMEOUT) begin
        taken = (s_axil_arready === 1'b1);
        @(negedge clk);
        check_control;
        wait_cycles = wait_cycles + 1;
      end
      s_axil_arvalid = 1'b0;
      while (s_axil_rvalid !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
        @(negedge clk);
        check_control;
        wait_cycles = wait_cycles + 1;
      end
      if (s_axil_rvalid !== 1'b1) begin
        $display("ERROR %0t: read of 0x%03h got no response", $time, offset);
        errors = errors + 1;
      end else begin
        if (s_axil_rresp !== RESP_OKAY) begin
          $display("ERROR %0t: read of 0x%03h returned RRESP %b", $time, offset, s_axil_rresp);
          errors = errors + 1;
        end
        if (s_axil_rdata !== expected) begin
          $display("ERROR %0t: read of 0x%03h returned %h, reset value %h", $time, offset,
                   s_axil_rdata, expected);
          errors = errors + 1;
        end
        @(negedge clk);
        check_control;
      end
    end
  endtask

  integer index;

  initial begin
    if (!$value$plusargs("name=%s", run_name)) run_name = "rtl";
    errors = 0;
    checks = 0;
    payload_x_cycles = 0;

    // Inputs known from time 0, all idle
    clk = 1'b0;
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = 12'h0;
    s_axil_awprot = 3'b0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = 32'h0;
    s_axil_wstrb = 4'h0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = 12'h0;
    s_axil_arprot = 3'b0;
    s_axil_rready = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = 4'h0;
    m_axi_rdata = 1024'h0;
    m_axi_rresp = 2'b0;
    m_axi_rlast = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = 4'h0;
    m_axi_bresp = 2'b0;

    // Reset
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_reset_outputs;
    end
    check_control;
    @(negedge clk);
    rst_n = 1'b1;

    // Out of reset, idle
    idle(IDLE_CYCLES);

    // Register map at its reset values
    s_axil_rready = 1'b1;
    for (index = 0; index < NUM_REGS; index = index + 1) begin
      read_register(reg_offset[index], reg_reset[index]);
    end
    s_axil_rready = 1'b0;
    idle(IDLE_CYCLES);

    $display("gate-reset %0s: %0d cycles checked, %0d with an X payload behind a low valid",
             run_name, checks, payload_x_cycles);
    if (errors == 0) begin
      $display("PASS gate-reset %0s", run_name);
    end else begin
      $display("FAIL gate-reset %0s: %0d errors", run_name, errors);
    end
    $finish;
  end

endmodule
