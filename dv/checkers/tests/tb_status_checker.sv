// Drives gsic_status_checker with the port traffic of a short queue: a job,
// ENABLE cleared and set around a doorbell, and queue resets with reads in
// flight. +trace=NAME breaks one rule of ENABLE or the queue reset.
module tb_status_checker;
  import gsic_tb_pkg::*;

  localparam int AXI_ADDR_W = 40;
  localparam longint unsigned DESC_BASE = 64'h8000;
  localparam longint unsigned CPL_BASE = 64'h10000;
  localparam longint unsigned Y_BASE = 64'h20000;
  localparam longint unsigned LLR_BASE = 64'h30000;
  localparam int RING_SIZE = 16;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  logic                  s_axil_awvalid = 0;
  logic                  s_axil_awready = 0;
  logic [          11:0] s_axil_awaddr = 0;
  logic                  s_axil_wvalid = 0;
  logic                  s_axil_wready = 0;
  logic [          31:0] s_axil_wdata = 0;
  logic [           3:0] s_axil_wstrb = 0;
  logic                  s_axil_bvalid = 0;
  logic                  s_axil_bready = 0;
  logic                  s_axil_arvalid = 0;
  logic                  s_axil_arready = 0;
  logic [          11:0] s_axil_araddr = 0;
  logic                  s_axil_rvalid = 0;
  logic                  s_axil_rready = 0;
  logic [          31:0] s_axil_rdata = 0;
  logic                  m_axi_arvalid = 0;
  logic                  m_axi_arready = 0;
  logic [AXI_ADDR_W-1:0] m_axi_araddr = 0;
  logic [           7:0] m_axi_arlen = 0;
  logic                  m_axi_rvalid = 0;
  logic                  m_axi_rready = 0;
  logic                  m_axi_awvalid = 0;
  logic                  m_axi_awready = 0;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr = 0;
  logic                  m_axi_bvalid = 0;
  logic                  m_axi_bready = 0;
  logic [           1:0] m_axi_bresp = 0;
  logic                  irq = 0;

  gsic_status_checker #(.AXI_ADDR_W(AXI_ADDR_W)) status_checker (.*);

  string trace = "legal";

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // AW and W taken together, then B after `hold` cycles
  task automatic reg_write(logic [11:0] offset, logic [31:0] data, int unsigned hold = 0);
    s_axil_awvalid = 1;
    s_axil_awready = 1;
    s_axil_awaddr  = offset;
    s_axil_wvalid  = 1;
    s_axil_wready  = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    tick();
    s_axil_awvalid = 0;
    s_axil_awready = 0;
    s_axil_wvalid  = 0;
    s_axil_wready  = 0;
    repeat (hold) tick();
    s_axil_bvalid = 1;
    s_axil_bready = 1;
    tick();
    s_axil_bvalid = 0;
    s_axil_bready = 0;
  endtask

  // AR taken at once, and its R beats after `latency` cycles
  task automatic read_address(longint unsigned address, int unsigned beats);
    m_axi_arvalid = 1;
    m_axi_arready = 1;
    m_axi_araddr  = AXI_ADDR_W'(address);
    m_axi_arlen   = 8'(beats - 1);
    tick();
    m_axi_arvalid = 0;
    m_axi_arready = 0;
  endtask

  task automatic read_data(int unsigned beats);
    repeat (beats) begin
      m_axi_rvalid = 1;
      m_axi_rready = 1;
      tick();
    end
    m_axi_rvalid = 0;
    m_axi_rready = 0;
  endtask

  task automatic read(longint unsigned address, int unsigned beats);
    read_address(address, beats);
    repeat (3) tick();
    read_data(beats);
  endtask

  task automatic write(longint unsigned address);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awaddr  = AXI_ADDR_W'(address);
    tick();
    m_axi_awvalid = 0;
    m_axi_awready = 0;
    repeat (3) tick();
    m_axi_bvalid = 1;
    m_axi_bready = 1;
    tick();
    m_axi_bvalid = 0;
    m_axi_bready = 0;
  endtask

  // A queue reset written with one read in flight; the trace may issue a
  // read or a write three cycles after the CTRL write, one past the limit
  task automatic queue_reset_in_flight(longint unsigned fetch);
    read_address(Y_BASE, 2);
    reg_write(12'h008, 32'h3);
    tick();
    if (trace == "qreset_read") read_address(Y_BASE + 256, 1);
    else if (trace == "qreset_write") write(LLR_BASE);
    if (trace == "qreset_tail") reg_write(12'h02C, 32'h1);
    repeat (4) tick();
    read_data(2);
    repeat (4) tick();
    if (trace != "qreset_tail") reg_write(12'h02C, 32'h1);
    read(fetch, 1);
  endtask

  initial begin
    void'($value$plusargs("trace=%s", trace));
    case_name = trace;
    repeat (3) tick();
    rst_n = 1;
    tick();
    reg_write(12'h020, 32'(DESC_BASE));
    reg_write(12'h028, RING_SIZE);
    reg_write(12'h040, 32'(CPL_BASE));
    reg_write(12'h048, RING_SIZE);
    reg_write(12'h008, 32'h1);

    // One job: fetch, y, LLRs, completion
    reg_write(12'h02C, 32'h1);
    read(DESC_BASE, 1);
    read(Y_BASE, 4);
    write(LLR_BASE);
    write(CPL_BASE);

    // ENABLE cleared, a doorbell, and the fetch only once ENABLE is 1 again.
    // A fetch already issued before the B response of the write completes.
    read_address(DESC_BASE, 1);
    reg_write(12'h008, 32'h0, 2);
    read_data(1);
    reg_write(12'h02C, 32'h3);
    repeat (5) tick();
    if (trace == "fetch_disabled") read(DESC_BASE + 128, 1);
    reg_write(12'h008, 32'h1);
    read(DESC_BASE + 128, 1);

    // Queue resets with a read in flight, then a doorbell once nothing is
    // outstanding
    queue_reset_in_flight(DESC_BASE);
    queue_reset_in_flight(DESC_BASE);
    repeat (4) tick();
    $display(
        "PASS %s: no rule broken, ENABLE cleared %0d times just after a fetch, %0d DESC_TAIL writes in a queue reset",
        trace, cover_hits.exists("enable_off_after_fetch"
        ) ? cover_hits["enable_off_after_fetch"] : 0, cover_hits.exists("desc_tail_in_qreset"
        ) ? cover_hits["desc_tail_in_qreset"] : 0);
    $finish;
  end

endmodule
