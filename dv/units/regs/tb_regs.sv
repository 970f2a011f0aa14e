// gsic_regs unit testbench: registers, descriptor queue and completions.
module tb_regs #(
    parameter int NUM_ANT = 64,
    parameter int MAX_LAYERS = 16,
    parameter string NAME = "tb_regs"
);

  localparam AXI_ADDR_W = 40;
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  // Register offsets as the interface specification lists them
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_RD_LEAD = 12'h018;
  localparam logic [11:0] A_CAPS = 12'h01C;
  localparam logic [11:0] A_DESC_BASE_LO = 12'h020;
  localparam logic [11:0] A_DESC_BASE_HI = 12'h024;
  localparam logic [11:0] A_DESC_SIZE = 12'h028;
  localparam logic [11:0] A_DESC_TAIL = 12'h02C;
  localparam logic [11:0] A_DESC_HEAD = 12'h030;
  localparam logic [11:0] A_CPL_BASE_LO = 12'h040;
  localparam logic [11:0] A_CPL_BASE_HI = 12'h044;
  localparam logic [11:0] A_CPL_SIZE = 12'h048;
  localparam logic [11:0] A_CPL_HEAD = 12'h04C;
  localparam logic [11:0] A_CPL_TAIL = 12'h050;
  localparam logic [11:0] A_FAULT_INFO = 12'h060;
  localparam logic [11:0] A_FAULT_ADDR_LO = 12'h064;
  localparam logic [11:0] A_FAULT_ADDR_HI = 12'h068;
  localparam logic [11:0] A_JOB_COUNT = 12'h070;
  localparam logic [11:0] A_BUSY_CYCLES = 12'h074;

  // CAPS of release 1.1 and the current VERSION, read from the model's case file
  logic [31:0] caps_expected;
  logic [31:0] version_expected;

  localparam int ST_OK = 0;
  localparam int ST_ERR_DESC = 1;
  localparam int ST_ERR_FETCH = 2;
  localparam int ST_ERR_RD = 3;
  localparam int ST_ERR_WR = 4;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [          11:0] s_axil_awaddr;
  logic [           2:0] s_axil_awprot;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [          31:0] s_axil_wdata;
  logic [           3:0] s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [          11:0] s_axil_araddr;
  logic [           2:0] s_axil_arprot;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  irq;
  logic                  desc_req_valid;
  logic                  desc_req_ready;
  logic [AXI_ADDR_W-1:0] desc_req_addr;
  logic                  desc_rsp_valid;
  logic                  desc_rsp_err;
  logic [         511:0] desc_rsp_data;
  logic                  job_start;
  logic                  flush;
  logic [           3:0] cfg_op;
  logic [           1:0] cfg_ant;
  logic [           4:0] cfg_layers;
  logic [           8:0] cfg_prb_first;
  logic [           8:0] cfg_prb_count;
  logic [           3:0] cfg_nsym;
  logic [          31:0] cfg_qam;
  logic [          31:0] cfg_sigma2;
  logic [AXI_ADDR_W-1:0] cfg_y_addr;
  logic [          31:0] cfg_y_stride;
  logic [AXI_ADDR_W-1:0] cfg_h_addr;
  logic [          31:0] cfg_h_stride;
  logic [AXI_ADDR_W-1:0] cfg_llr_addr;
  logic [AXI_ADDR_W-1:0] cfg_prior_addr;
  logic [           2:0] cfg_prior_exp;
  logic [          15:0] cfg_rd_lead;
  logic                  job_done;
  logic [           3:0] job_status;
  logic [          15:0] job_re_count;
  logic [           8:0] job_fail_prb;
  logic                  cpl_req_valid;
  logic                  cpl_req_ready;
  logic [AXI_ADDR_W-1:0] cpl_req_addr;
  logic [         127:0] cpl_req_data;
  logic                  cpl_rsp_valid;
  logic                  cpl_rsp_err;
  logic [           1:0] cpl_rsp_resp;
  logic                  rd_idle;
  logic                  wr_idle;

  gsic_regs #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_err  (desc_rsp_err),
      .desc_rsp_data (desc_rsp_data),
      .job_start     (job_start),
      .flush         (flush),
      .cfg_op        (cfg_op),
      .cfg_ant       (cfg_ant),
      .cfg_layers    (cfg_layers),
      .cfg_prb_first (cfg_prb_first),
      .cfg_prb_count (cfg_prb_count),
      .cfg_nsym      (cfg_nsym),
      .cfg_qam       (cfg_qam),
      .cfg_sigma2    (cfg_sigma2),
      .cfg_y_addr    (cfg_y_addr),
      .cfg_y_stride  (cfg_y_stride),
      .cfg_h_addr    (cfg_h_addr),
      .cfg_h_stride  (cfg_h_stride),
      .cfg_llr_addr  (cfg_llr_addr),
      .cfg_prior_addr(cfg_prior_addr),
      .cfg_prior_exp (cfg_prior_exp),
      .cfg_rd_lead   (cfg_rd_lead),
      .job_done      (job_done),
      .job_status    (job_status),
      .job_re_count  (job_re_count),
      .job_fail_prb  (job_fail_prb),
      .cpl_req_valid (cpl_req_valid),
      .cpl_req_ready (cpl_req_ready),
      .cpl_req_addr  (cpl_req_addr),
      .cpl_req_data  (cpl_req_data),
      .cpl_rsp_valid (cpl_rsp_valid),
      .cpl_rsp_err   (cpl_rsp_err),
      .cpl_rsp_resp  (cpl_rsp_resp),
      .rd_idle       (rd_idle),
      .wr_idle       (wr_idle)
  );

  longint cycle = 0;
  task automatic fail(string msg);
    $display("FAIL %s: %s (cycle %0d)", NAME, msg, cycle);
    $fatal(1, "FAIL %s: %s", NAME, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Descriptors, written from the interface specification's table

  typedef struct {
    bit [3:0]  op;
    bit [3:0]  rsv0;
    bit [7:0]  ant;
    bit [7:0]  layers;
    bit [7:0]  nsym;
    bit [8:0]  prb_first;
    bit [6:0]  rsv1;
    bit [8:0]  prb_count;
    bit [6:0]  rsv2;
    bit [31:0] qam;
    bit [31:0] sigma2;
    bit [63:0] y;
    bit [31:0] y_stride;
    bit [63:0] h;
    bit [31:0] h_stride;
    bit [63:0] llr;
    bit [31:0] tag;
    bit [95:0] rsv3;
  } desc_t;

  function automatic bit [511:0] pack_desc(desc_t d);
    bit [511:0] image;
    image = '0;
    image[3:0] = d.op;
    image[7:4] = d.rsv0;
    image[15:8] = d.ant;
    image[23:16] = d.layers;
    image[31:24] = d.nsym;
    image[40:32] = d.prb_first;
    image[47:41] = d.rsv1;
    image[56:48] = d.prb_count;
    image[63:57] = d.rsv2;
    image[95:64] = d.qam;
    image[127:96] = d.sigma2;
    image[191:128] = d.y;
    image[223:192] = d.y_stride;
    image[287:224] = d.h;
    image[319:288] = d.h_stride;
    image[383:320] = d.llr;
    image[415:384] = d.tag;
    image[511:416] = d.rsv3;
    return image;
  endfunction

  function automatic bit addr_ok(bit [63:0] a);
    return (a[6:0] == 0) && ((a >> AXI_ADDR_W) == 0);
  endfunction

  // Release 1.1 fields in bits 511:416: prior, prior_exp and reserved
  function automatic bit [63:0] prior_of(desc_t d);
    return d.rsv3[63:0];
  endfunction

  function automatic bit [2:0] prior_exp_of(desc_t d);
    return d.rsv3[66:64];
  endfunction

  function automatic desc_t with_prior(desc_t d, bit [63:0] prior, bit [2:0] prior_exp);
    d.rsv3[63:0]  = prior;
    d.rsv3[66:64] = prior_exp;
    return d;
  endfunction

  function automatic desc_t as_soft(desc_t d, bit [63:0] prior);
    d.op = 4'd2;
    return with_prior(d, prior, 3'($urandom));
  endfunction

  function automatic bit [63:0] random_prior();
    bit [63:0] prior;
    do prior = {24'd0, 8'($urandom), $urandom} & ~64'h7F; while (prior == 0);
    return prior;
  endfunction

  // The validation rules of release 1.1, checked independently of the RTL
  function automatic bit desc_valid(desc_t d);
    if (d.op > 2) return 0;
    if (d.rsv0 != 0 || d.rsv1 != 0 || d.rsv2 != 0 || d.rsv3[95:67] != 0) return 0;
    if (d.op == 2) begin
      if (prior_of(d) == 0 || !addr_ok(prior_of(d))) return 0;
    end else if (d.rsv3[66:0] != 0) begin
      return 0;
    end
    if (!(d.ant == 16 || d.ant == 32 || d.ant == 64)) return 0;
    if (d.layers < 1 || d.layers > 16 || d.layers > d.ant) return 0;
    if (int'(d.ant) > NUM_ANT || int'(d.layers) > MAX_LAYERS) return 0;
    if (d.nsym < 1 || d.nsym > 14) return 0;
    if (d.prb_count < 1 || d.prb_count > 273) return 0;
    if (int'(d.prb_first) + int'(d.prb_count) > 273) return 0;
    for (int l = 0; l < 16; l++) begin
      if (l >= d.layers && d.qam[2*l+:2] != 0) return 0;
    end
    if (d.sigma2 == 0) return 0;
    if (!addr_ok(d.y) || !addr_ok(d.h) || !addr_ok(d.llr)) return 0;
    if (d.y_stride[6:0] != 0 || d.h_stride[6:0] != 0) return 0;
    return 1;
  endfunction

  function automatic desc_t random_valid_desc();
    desc_t d;
    int ants[3] = '{16, 32, 64};
    d = '{default: 0};
    d.op = 4'($urandom_range(2));
    d.ant = 8'(ants[$urandom_range(ANT_CHOICES-1)]);
    d.layers = 8'($urandom_range(MAX_LAYERS, 1));
    d.nsym = 8'($urandom_range(14, 1));
    d.prb_count = 9'($urandom_range(273, 1));
    d.prb_first = 9'($urandom_range(273 - d.prb_count));
    for (int l = 0; l < d.layers; l++) d.qam[2*l+:2] = 2'($urandom);
    d.sigma2 = $urandom_range(32'hFFFF_FFFF, 1);
    d.y = {25'd0, $urandom_range(32'h1FF_FFFF), 7'd0} & ADDR_MASK;
    d.h = {24'd0, 8'($urandom), $urandom} & ~64'h7F;
    d.llr = {24'd0, 8'($urandom), $urandom} & ~64'h7F;
    d.y_stride = {$urandom} & ~32'h7F;
    d.h_stride = {$urandom} & ~32'h7F;
    d.tag = $urandom;
    if (d.op == 2) d = with_prior(d, random_prior(), 3'($urandom));
    return d;
  endfunction

  localparam int NUM_RULES = 29;
  localparam int ANT_CHOICES = (NUM_ANT >= 64) ? 3 : (NUM_ANT >= 32) ? 2 : 1;
  // The first ant code above the build, a supported count where one exists
  localparam int ANT_ABOVE = (NUM_ANT < 64) ? 2 * NUM_ANT : NUM_ANT + 1;

  // One of the requirements' firmware calls at 64 antennas and 12 symbols
  function automatic desc_t call_desc(bit [3:0] op, bit [7:0] layers, bit [8:0] prb_count,
                                      bit [31:0] qam, bit [31:0] tag);
    desc_t d = random_valid_desc();
    d.op        = op;
    d.ant       = 64;
    d.layers    = layers;
    d.prb_first = 0;
    d.prb_count = prb_count;
    d.nsym      = 12;
    d.qam       = qam;
    d.tag       = tag;
    d.rsv3      = '0;
    return d;
  endfunction

  // A copy of d that breaks exactly one rule, at its limit or at random
  function automatic desc_t break_rule(desc_t d, int rule, bit at_limit = 1'b0);
    int bad_ants[5] = '{0, 8, 48, 128, 255};
    if (at_limit) begin
      case (rule)
        0:  d.op = 4'd3;
        1:  d.rsv0 = 4'd8;
        2:  d.ant = 8'(($urandom_range(1) == 0) ? 63 : 65);
        3: begin
          d.layers = 0;
          d.qam = 0;
        end
        4: begin
          d.layers = 17;
          d.ant = 64;
        end
        5:  d.nsym = 0;
        6:  d.nsym = 15;
        7:  d.prb_count = 0;
        8: begin
          d.prb_first = 0;
          d.prb_count = 274;
        end
        9: begin
          d.prb_count = 9'($urandom_range(273, 1));
          d.prb_first = 9'(274 - d.prb_count);
        end
        10: d.rsv1 = 7'h40;
        11: d.rsv2 = 7'h40;
        12: begin
          if (d.layers == 16) d.layers = 15;
          d.qam[2*d.layers+:2] = 2'd1;
        end
        13: d.sigma2 = 0;
        14: d.y[6] = 1'b1;
        15: d.y[AXI_ADDR_W] = 1'b1;
        16: d.y_stride[6] = 1'b1;
        17: d.h[0] = 1'b1;
        18: d.h[AXI_ADDR_W] = 1'b1;
        19: d.h_stride[0] = 1'b1;
        20: d.llr[0] = 1'b1;
        21: d.llr[63] = 1'b1;
        22: d.rsv3[($urandom_range(1)==0)?67 : 95] = 1'b1;
        23: d.ant = 8'(ANT_ABOVE);
        24: d.layers = 8'(MAX_LAYERS + 1);
        25: d = as_soft(d, 64'd0);
        26: d = as_soft(d, random_prior() | 64'h40);
        27: d = as_soft(d, random_prior() | (64'd1 << AXI_ADDR_W));
        default: begin
          d.op = 4'($urandom_range(1));
          d.rsv3 = '0;
          d.rsv3[($urandom_range(1)==0)?0 : 66] = 1'b1;
        end
      endcase
      return d;
    end
    case (rule)
      0:  d.op = 4'($urandom_range(15, 3));
      1:  d.rsv0 = 4'($urandom_range(15, 1));
      2:  d.ant = 8'(bad_ants[$urandom_range(4)]);
      3: begin
        d.layers = 0;
        d.qam = 0;
      end
      4:  d.layers = 8'($urandom_range(255, 17));
      5:  d.nsym = 0;
      6:  d.nsym = 8'($urandom_range(255, 15));
      7:  d.prb_count = 0;
      8: begin
        d.prb_first = 0;
        d.prb_count = 9'($urandom_range(511, 274));
      end
      9: begin
        d.prb_count = 9'($urandom_range(273, 1));
        d.prb_first = 9'($urandom_range(273, 274 - d.prb_count));
      end
      10: d.rsv1 = 7'($urandom_range(127, 1));
      11: d.rsv2 = 7'($urandom_range(127, 1));
      12: begin
        if (d.layers == 16) d.layers = 8'($urandom_range(15, 1));
        d.qam[2*$urandom_range(15, 32'(d.layers))+:2] = 2'($urandom_range(3, 1));
      end
      13: d.sigma2 = 0;
      14: d.y[6:0] = 7'($urandom_range(127, 1));
      15: d.y[63:AXI_ADDR_W] = 24'($urandom_range(32'hFF_FFFF, 1));
      16: d.y_stride[6:0] = 7'($urandom_range(127, 1));
      17: d.h[6:0] = 7'($urandom_range(127, 1));
      18: d.h[63] = 1'b1;
      19: d.h_stride[6:0] = 7'($urandom_range(127, 1));
      20: d.llr[6:0] = 7'(1 << $urandom_range(6));
      21: d.llr[AXI_ADDR_W] = 1'b1;
      22: d.rsv3[$urandom_range(95, 67)] = 1'b1;
      23: begin
        if (NUM_ANT == 16) d.ant = ($urandom_range(1) == 0) ? 8'd32 : 8'd64;
        else if (NUM_ANT == 32) d.ant = 8'd64;
        else d.ant = 8'($urandom_range(255, NUM_ANT + 1));
      end
      24: d.layers = 8'($urandom_range(255, MAX_LAYERS + 1));
      25: d = as_soft(d, 64'd0);
      26: d = as_soft(d, random_prior() | 64'(7'($urandom_range(127, 1))));
      27: begin
        bit [63:0] high;
        high = 64'(24'($urandom_range(32'hFF_FFFF, 1))) << AXI_ADDR_W;
        d = as_soft(d, random_prior() | high);
      end
      default: begin
        d.op = 4'($urandom_range(1));
        d.rsv3[$urandom_range(66)] = 1'b1;
      end
    endcase
    return d;
  endfunction

  // A copy of d that keeps the rule, with its field just inside the limit
  function automatic desc_t edge_of_rule(desc_t d, int rule);
    case (rule)
      0, 1: begin
        d.op   = 4'd1;
        d.rsv3 = '0;
      end
      2, 23: begin
        d.ant = 8'(NUM_ANT);
        d.layers = 8'(MAX_LAYERS);
        for (int l = 0; l < MAX_LAYERS; l++) d.qam[2*l+:2] = 2'($urandom);
      end
      3: begin
        d.layers = 1;
        d.qam = {30'd0, 2'($urandom)};
      end
      4, 24: begin
        d.layers = 8'(MAX_LAYERS);
        for (int l = 0; l < MAX_LAYERS; l++) d.qam[2*l+:2] = 2'($urandom);
      end
      5: d.nsym = 1;
      6: d.nsym = 14;
      7: d.prb_count = 1;
      8: begin
        d.prb_first = 0;
        d.prb_count = 273;
      end
      9: begin
        d.prb_count = 9'($urandom_range(273, 1));
        d.prb_first = 9'(273 - d.prb_count);
      end
      10: begin
        d.prb_first = 272;
        d.prb_count = 1;
      end
      11: begin
        d.prb_first = 0;
        d.prb_count = 273;
      end
      12: d.qam[2*(d.layers-1)+:2] = 2'd3;
      13: d.sigma2 = 1;
      14: d.y = 64'h80;
      15: d.y = ADDR_MASK & ~64'h7F;
      16: d.y_stride = 32'hFFFF_FF80;
      17: d.h = 64'h80;
      18: d.h = ADDR_MASK & ~64'h7F;
      19: d.h_stride = 32'hFFFF_FF80;
      20: d.llr = 64'h80;
      21: d.llr = ADDR_MASK & ~64'h7F;
      25, 26: d = as_soft(d, (rule == 25) ? 64'h80 : random_prior());
      27: begin
        d.op = 4'd2;
        d = with_prior(d, ADDR_MASK & ~64'h7F, 3'd3);
      end
      28: begin
        d.op   = 4'($urandom_range(1));
        d.rsv3 = '0;
      end
      default: d.tag = 32'hFFFF_FFFF;
    endcase
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the queue

  typedef struct {
    desc_t d;
    bit fetch_err;
    int index;
    longint unsigned addr;
    bit valid;
    bit done;
    int status;
    int re_count;
    int fail_prb;
    longint cycles;
  } posted_t;

  posted_t posted[$];
  int fetch_ptr = 0;
  int start_ptr = 0;
  int cpl_ptr = 0;
  int posted_ok = 0;

  // Model of the registers the block owns
  longint unsigned m_desc_base = 0;
  int m_desc_size = 256;
  int m_desc_tail = 0;
  longint unsigned m_cpl_base = 0;
  int m_cpl_size = 256;
  int m_cpl_head = 0;
  int m_cpl_tail = 0;
  bit m_phase = 1'b1;
  bit m_halted = 1'b0;
  bit m_enable = 1'b0;
  int m_job_count = 0;
  bit [2:0] m_irq_status = 3'b000;
  bit [2:0] m_irq_enable = 3'b000;
  int m_rd_lead = 160;
  // The fault slot is an int compared through its low byte
  /* verilator lint_off UNUSEDSIGNAL */
  int m_fault_slot = 0;
  /* verilator lint_on UNUSEDSIGNAL */
  bit [1:0] m_fault_resp = 2'b00;
  longint unsigned m_fault_addr = 0;
  int flush_count = 0;
  int cpl_rsp_count = 0;

  int rung_count = 0;
  longint m_irq_event_cycle = -100;
  longint m_enable_cycle = 0;
  longint m_qreset_cycle = -100;
  longint m_irq_write_cycle = -100;
  longint m_halted_cycle = 0;
  bit [127:0] cpl_req_data_seen[$];
  longint unsigned cpl_addr_seen[$];
  logic [11:0] unmapped[13] = '{
      12'h034,
      12'h038,
      12'h03C,
      12'h054,
      12'h058,
      12'h05C,
      12'h06C,
      12'h078,
      12'h07C,
      12'h080,
      12'h100,
      12'h800,
      12'hFFC
  };
  logic [31:0] bad_sizes[5] = '{32'd0, 32'd1, 32'd257, 32'd511, 32'hFFFF_FFFF};

  // Descriptor memory and injected fetch errors
  bit [511:0] desc_mem[longint unsigned];
  bit fetch_err_at[longint unsigned];

  // Completion memory, as landed
  bit [127:0] cpl_mem[longint unsigned];

  // Stand-in behaviour, changed by the sequence
  int rd_ready_pct = 70;
  int rd_lat_max = 30;
  int wr_ready_pct = 70;
  int wr_lat_min = 1;
  int wr_lat_max = 30;
  int sched_lat_max = 200;
  int cpl_err_pct = 0;
  bit rd_hold_busy = 1'b0;
  bit wr_hold_busy = 1'b0;

  // ---------------------------------------------------------------------------
  // gsic_rd stand-in: descriptor reads with random latency and errors

  typedef struct {
    longint due;
    bit err;
    bit [511:0] data;
  } desc_rsp_t;
  desc_rsp_t rd_q[$];

  // The memory, scheduler and firmware models below keep their queues,
  // counters and register model in blocking updates, read back within the
  // same edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
    end else if (desc_req_valid && desc_req_ready) begin
      desc_rsp_t r;
      longint unsigned a;
      a = 64'(desc_req_addr);
      if (fetch_ptr >= rung_count) fail($sformatf("descriptor fetch at %h beyond the tail", a));
      if (a != posted[fetch_ptr].addr)
        fail($sformatf("descriptor fetch at %h, expected %h", a, posted[fetch_ptr].addr));
      fetch_ptr++;
      r.due = cycle + longint'($urandom_range(rd_lat_max, 1));
      if (rd_q.size() > 0 && r.due < rd_q[$].due) r.due = rd_q[$].due;
      r.err  = fetch_err_at.exists(a) && fetch_err_at[a];
      r.data = r.err ? {16{$urandom}} : desc_mem[a];
      rd_q.push_back(r);
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
      desc_rsp_err   <= 1'b0;
      desc_rsp_data  <= '0;
    end else begin
      desc_req_ready <= ($urandom_range(99) < rd_ready_pct);
      if (rd_q.size() > 0 && rd_q[0].due <= cycle) begin
        desc_rsp_t r;
        r = rd_q.pop_front();
        desc_rsp_valid <= 1'b1;
        desc_rsp_err   <= r.err;
        desc_rsp_data  <= r.data;
      end else begin
        desc_rsp_valid <= 1'b0;
        desc_rsp_err   <= 1'bx;
        desc_rsp_data  <= 'x;
      end
    end
  end
  assign rd_idle = (rd_q.size() == 0) && !desc_rsp_valid && !rd_hold_busy;

  // A fetch is requested only while ENABLE is 1. A write of ENABLE 0 takes
  // effect in the cycle after its later handshake (the model's cycle), and a
  // request gsic_rd has not taken by then is withdrawn, so none is taken in
  // or after the cycle of the write's B response.
  always @(posedge clk) begin
    if (rst_n && desc_req_valid && !m_enable && cycle > m_enable_cycle)
      fail("descriptor fetch requested after the write of ENABLE 0 took effect");
  end

  // ---------------------------------------------------------------------------
  // gsic_sched stand-in: job_done after a random time with a chosen result

  bit sched_busy = 1'b0;
  int sched_job = -1;
  // Every cfg_* port the job holds, op first
  localparam int CFG_W = 4 + 2 + 5 + 9 + 9 + 4 + 32 + 32 + 4 * AXI_ADDR_W + 3;

  longint sched_start_cycle;
  longint sched_due;
  bit [CFG_W-1:0] sched_cfg;

  function automatic bit [CFG_W-1:0] cfg_snapshot();
    return {
      cfg_op,
      cfg_ant,
      cfg_layers,
      cfg_prb_first,
      cfg_prb_count,
      cfg_nsym,
      cfg_qam,
      cfg_sigma2,
      cfg_y_addr,
      cfg_h_addr,
      cfg_llr_addr,
      cfg_prior_addr,
      cfg_prior_exp
    };
  endfunction

  function automatic int ant_code(bit [7:0] ant);
    return (ant == 16) ? 0 : (ant == 32) ? 1 : 2;
  endfunction

  // Checks the configuration against the next valid descriptor in ring order
  task automatic check_job_start();
    int k;
    int reserved;
    desc_t d;
    k = start_ptr;
    while (k < posted.size() && !(posted[k].valid && !posted[k].fetch_err)) k++;
    if (k >= posted.size()) fail("job_start without a valid descriptor");
    if (k >= fetch_ptr)
      fail($sformatf("job_start with descriptor %0d not yet fetched: a rejected one was started", k
           ));
    d = posted[k].d;
    if (cfg_op != d.op || int'(cfg_ant) != ant_code(
            d.ant
        ) || cfg_layers != d.layers[4:0] || cfg_prb_first != d.prb_first || cfg_prb_count !=
            d.prb_count || cfg_nsym != d.nsym[3:0] || cfg_qam != d.qam || cfg_sigma2 != d.sigma2 ||
            cfg_y_addr != d.y[AXI_ADDR_W-1:0] || cfg_y_stride != d.y_stride || cfg_h_addr != d.h[
            AXI_ADDR_W-1:0] || cfg_h_stride != d.h_stride || cfg_llr_addr != d.llr[AXI_ADDR_W-1:0])
      fail($sformatf("cfg of job %0d does not match descriptor", k));
    if (64'(cfg_prior_addr) != prior_of(d) || cfg_prior_exp != prior_exp_of(d))
      fail($sformatf(
           "cfg_prior_addr %h, cfg_prior_exp %0d of job %0d, expected %h, %0d",
           cfg_prior_addr,
           cfg_prior_exp,
           k,
           prior_of(
               d
           ),
           prior_exp_of(
               d
           )
           ));
    if (d.op != 2 && (cfg_prior_addr != 0 || cfg_prior_exp != 0))
      fail($sformatf("prior fields nonzero in SIC or MMSE job %0d", k));
    if (cfg_rd_lead != m_rd_lead[15:0]) fail("cfg_rd_lead differs from RD_LEAD");
    if (!m_enable && cycle > m_enable_cycle + 1) fail("job started while ENABLE is 0");
    if (m_halted && cycle >= m_halted_cycle + 2) fail("job started while halted");
    // Every earlier job holds its completion slot until posted
    reserved = k - posted_ok;
    if ((m_cpl_head + reserved + 1) % m_cpl_size == m_cpl_tail)
      fail($sformatf("job %0d started without a free completion slot", k));
    start_ptr = k + 1;
    sched_job = k;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_busy = 1'b0;
    end else begin
      if (job_start) begin
        if (sched_busy) fail("job_start while a job runs");
        if (flush) fail("job_start during flush");
        check_job_start();
        sched_busy = 1'b1;
        sched_start_cycle = cycle;
        sched_due = cycle + longint'($urandom_range(sched_lat_max, 1));
        sched_cfg = cfg_snapshot();
      end else if (sched_busy) begin
        if (cfg_snapshot() != sched_cfg) fail("cfg changed while the job runs");
      end
      if (job_done) begin
        posted[sched_job].done = 1'b1;
        posted[sched_job].status = int'(job_status);
        posted[sched_job].re_count = int'(job_re_count);
        posted[sched_job].fail_prb = (int'(job_status) == ST_ERR_RD) ? int'(job_fail_prb) : 0;
        posted[sched_job].cycles = cycle - sched_start_cycle;
        sched_busy = 1'b0;
      end
      if (flush) sched_busy = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      job_done     <= 1'b0;
      job_status   <= '0;
      job_re_count <= '0;
      job_fail_prb <= '0;
    end else if (sched_busy && !flush && cycle >= sched_due && !job_done) begin
      int pick;
      // A full job's RE count fits the 16-bit port
      /* verilator lint_off UNUSEDSIGNAL */
      int full;
      /* verilator lint_on UNUSEDSIGNAL */
      desc_t d;
      d = posted[sched_job].d;
      full = 12 * d.nsym * d.prb_count;
      pick = $urandom_range(9);
      job_done <= 1'b1;
      if (pick < 6) begin
        job_status   <= 4'(ST_OK);
        job_re_count <= 16'(full);
        job_fail_prb <= 9'($urandom);
      end else if (pick < 8) begin
        int prb;
        prb = $urandom_range(d.prb_count - 1);
        job_status   <= 4'(ST_ERR_RD);
        job_re_count <= 16'(prb * 12 * d.nsym + $urandom_range(12 * d.nsym - 1));
        job_fail_prb <= 9'(d.prb_first + prb);
      end else begin
        job_status   <= 4'(ST_ERR_WR);
        job_re_count <= 16'(full);
        job_fail_prb <= 9'($urandom);
      end
    end else begin
      job_done <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // gsic_wr stand-in: completion writes with random latency and errors

  typedef struct {
    longint due;
    bit err;
    longint unsigned addr;
    bit [127:0] data;
  } cpl_rsp_t;
  cpl_rsp_t wr_q[$];
  bit cpl_err_plan[$];

  // The entry the specification requires for the next completion
  task automatic check_cpl_request(longint unsigned addr, bit [127:0] data);
    posted_t p;
    bit [127:0] exp;
    int unread;
    if (cpl_ptr >= posted.size()) fail("completion without a descriptor");
    p = posted[cpl_ptr];
    exp = '0;
    exp[47:40] = 8'(p.index);
    exp[48] = m_phase;
    if (p.fetch_err) begin
      exp[35:32] = 4'(ST_ERR_FETCH);
    end else if (!p.valid) begin
      exp[31:0]  = p.d.tag;
      exp[35:32] = 4'(ST_ERR_DESC);
    end else begin
      if (!p.done) fail($sformatf("completion of job %0d before job_done", cpl_ptr));
      exp[31:0]   = p.d.tag;
      exp[35:32]  = 4'(p.status);
      exp[79:64]  = 16'(p.re_count);
      exp[88:80]  = 9'(p.fail_prb);
      exp[127:96] = 32'(p.cycles);
    end
    if (data !== exp) fail($sformatf("completion %0d is %h, expected %h", cpl_ptr, data, exp));
    if (addr != ((m_cpl_base + m_cpl_head * 16) & ADDR_MASK))
      fail($sformatf("completion written at %h, expected slot %0d", addr, m_cpl_head));
    unread = (m_cpl_head - m_cpl_tail + m_cpl_size) % m_cpl_size;
    if (unread > m_cpl_size - 2) fail("completion overwrites an unread entry");
    if (m_halted) fail("completion written while halted");
    cpl_ptr++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_q.delete();
    end else begin
      if (cpl_req_valid && cpl_req_ready) begin
        cpl_rsp_t r;
        if (flush) fail("completion request during flush");
        check_cpl_request(64'(cpl_req_addr), cpl_req_data);
        r.due = cycle + longint'($urandom_range(wr_lat_max, wr_lat_min));
        r.err = (cpl_err_plan.size() > 0) ?
            cpl_err_plan.pop_front() : ($urandom_range(99) < cpl_err_pct);
        r.addr = 64'(cpl_req_addr);
        r.data = cpl_req_data;
        wr_q.push_back(r);
      end
      if (cpl_rsp_valid) begin
        cpl_rsp_count++;
        if (flush) begin
          // Drained by a queue reset: the entry is not posted
        end else if (!cpl_rsp_err) begin
          cpl_mem[64'(m_cpl_head)] = cpl_req_data_seen[0];
          m_cpl_head = (m_cpl_head + 1) % m_cpl_size;
          if (m_cpl_head == 0) m_phase = !m_phase;
          posted_ok++;
          m_job_count++;
          m_irq_status[0]   = 1'b1;
          m_irq_event_cycle = cycle;
        end else begin
          m_halted = 1'b1;
          m_halted_cycle = cycle;
          m_fault_slot = m_cpl_head;
          m_fault_resp = cpl_rsp_resp;
          m_fault_addr = cpl_addr_seen[0];
          m_irq_status[1] = 1'b1;
          m_irq_event_cycle = cycle;
        end
        void'(cpl_req_data_seen.pop_front());
        void'(cpl_addr_seen.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      cpl_req_ready <= 1'b0;
      cpl_rsp_valid <= 1'b0;
      cpl_rsp_err   <= 1'b0;
      cpl_rsp_resp  <= 2'b00;
      cpl_req_data_seen.delete();
      cpl_addr_seen.delete();
    end else begin
      cpl_req_ready <= (wr_q.size() == 0) && ($urandom_range(99) < wr_ready_pct);
      if (wr_q.size() > 0 && wr_q[0].due <= cycle && !cpl_rsp_valid) begin
        cpl_rsp_t r;
        r = wr_q.pop_front();
        cpl_rsp_valid <= 1'b1;
        cpl_rsp_err   <= r.err;
        // An error answer is SLVERR or DECERR at random, success OKAY or EXOKAY
        cpl_rsp_resp  <= {r.err, 1'($urandom_range(1))};
        cpl_req_data_seen.push_back(r.data);
        cpl_addr_seen.push_back(r.addr);
      end else begin
        cpl_rsp_valid <= 1'b0;
        cpl_rsp_err   <= 1'bx;
        cpl_rsp_resp  <= 2'bxx;
      end
    end
  end
  assign wr_idle = (wr_q.size() == 0) && !cpl_rsp_valid && !wr_hold_busy;

  // ---------------------------------------------------------------------------
  // Flush and reset monitor: the drain ends only with both masters idle

  bit flush_prev = 1'b0;
  bit idle_prev = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_prev <= 1'b0;
    end else begin
      if (flush && !flush_prev) flush_count++;
      if (flush_prev && !flush) begin
        if (!idle_prev) fail("flush fell before both masters were idle");
        if (rd_q.size() != 0 || wr_q.size() != 0) fail("flush fell with a request outstanding");
        queue_reset_model();
      end
      flush_prev <= flush;
      idle_prev  <= rd_idle && wr_idle;
    end
  end

  function automatic void queue_reset_model();
    posted.delete();
    fetch_ptr = 0;
    start_ptr = 0;
    cpl_ptr = 0;
    posted_ok = 0;
    rung_count = 0;
    m_desc_tail = 0;
    m_cpl_head = 0;
    m_cpl_tail = 0;
    m_phase = 1'b1;
    m_halted = 1'b0;
    m_job_count = 0;
    m_irq_status[2] = 1'b1;
    m_irq_event_cycle = cycle;
  endfunction

  // Writes with a timed rule, one cycle after they took effect: the queue
  // reset runs, and irq is low unless the model holds a cause. The model sets
  // IDLE one cycle after the reset ends, so that cycle is left out.
  always @(negedge clk) begin
    if (rst_n) begin
      if (cycle == m_qreset_cycle + 1 && !flush)
        fail("queue reset not running two cycles after the CTRL write's handshakes");
      if (cycle == m_irq_write_cycle + 1 && irq && !(|(m_irq_status & m_irq_enable)) &&
          !(flush_prev && !flush))
        fail("irq high two cycles after the write that cleared its cause");
    end
  end

  // Every port stays quiet in reset
  always @(posedge clk) begin
    if (!rst_n && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
                   s_axil_rvalid || desc_req_valid || cpl_req_valid || job_start))
      fail("port active during reset");
  end

  // The interrupt rises only on an event of the model: a posted completion
  // (after its OKAY), a fault, a finished queue reset, or an enable write
  bit irq_prev = 1'b0;
  bit irq_prev2 = 1'b0;
  // Checked one cycle after the rise, when every block has seen the event
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_prev  <= 1'b0;
      irq_prev2 <= 1'b0;
    end else begin
      if (irq_prev && !irq_prev2) begin
        if (cycle - m_irq_event_cycle > 7)
          fail($sformatf("irq rose without an event (last event at cycle %0d)", m_irq_event_cycle));
        if (!(|(m_irq_status & m_irq_enable))) fail("irq rose with nothing pending in the model");
        if (m_irq_status[0] && posted_ok > 0 && !cpl_mem.exists(
                longint'(int'((m_cpl_head + m_cpl_size - 1) % m_cpl_size))
            ))
          fail("irq rose before the entry landed");
      end
      irq_prev  <= irq;
      irq_prev2 <= irq_prev;
    end
  end

  // Colliding requests that the specification names; the run fails if one is
  // never reached
  int hit_tail_fetch = 0;
  int hit_tail_post = 0;
  int hit_qreset_cpl = 0;
  int hit_qreset_fetch = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_desc_ring.wr_tail && dut.fetch_go) hit_tail_fetch++;
      if (dut.u_cpl.u_ring.wr_tail && dut.u_cpl.cpl_posted) hit_tail_post++;
      if (dut.qreset_request && dut.u_cpl.cpl_state_reg == 2'd2) hit_qreset_cpl++;
      if (dut.qreset_request && dut.fetch_wait_reg) hit_qreset_fetch++;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // AXI4-Lite master with random delays on every channel

  int axil_max_delay = 3;

  // AW and W of one write, each after its own random delay
  task automatic axil_send(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int aw_delay;
    int w_delay;
    aw_delay = $urandom_range(axil_max_delay);
    w_delay  = $urandom_range(axil_max_delay);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = addr;
        s_axil_awprot  = 3'($urandom);
        do @(posedge clk); while (!s_axil_awready);
        @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 'x;
      end
      begin
        repeat (w_delay) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        do @(posedge clk); while (!s_axil_wready);
        @(negedge clk);
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = 'x;
        s_axil_wstrb  = 'x;
      end
    join
    // The write takes effect in this cycle, the one after its later handshake
    model_write(addr, data, strb);
  endtask

  task automatic axil_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    axil_send(addr, data, strb);
    repeat ($urandom_range(axil_max_delay)) @(negedge clk);
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    if (s_axil_bresp != 2'b00) fail("BRESP not OKAY");
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // A second write sent while the first one's B is held low for hold cycles.
  // AXI4-Lite lets the master do this, and the slave may take the second
  // write before that B or after it.
  int b_seen = 0;
  int taken_behind = 0;
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n && s_axil_bvalid && s_axil_bready) b_seen++;
  end
  /* verilator lint_on BLKSEQ */

  task automatic axil_write_behind(logic [11:0] first_addr, logic [31:0] first_data,
                                   logic [11:0] addr, logic [31:0] data, int hold);
    int b_before;
    b_before = b_seen;
    axil_send(first_addr, first_data);
    fork
      begin
        repeat (hold) @(negedge clk);
        s_axil_bready = 1'b1;
      end
      begin
        axil_send(addr, data);
        if (b_seen == b_before) taken_behind++;
      end
    join
    s_axil_bready = 1'b1;
    while (b_seen < b_before + 2) begin
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bresp != 2'b00) fail("BRESP not OKAY");
      @(negedge clk);
    end
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data);
    int ar_delay;
    int r_delay;
    ar_delay = $urandom_range(axil_max_delay);
    r_delay  = $urandom_range(axil_max_delay);
    repeat (ar_delay) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_arprot  = 3'($urandom);
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    repeat (r_delay) @(negedge clk);
    s_axil_rready = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail("RRESP not OKAY");
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] exp, logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] got;
    axil_read(addr, got);
    if ((got & mask) !== (exp & mask))
      fail($sformatf("register %03h reads %08h, expected %08h", addr, got & mask, exp & mask));
  endtask

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] r;
    for (int b = 0; b < 4; b++) r[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
    return r;
  endfunction

  // The model's view of each firmware write
  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    // Each register uses only its own field of the merged word
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    case (addr)
      A_CTRL: begin
        v = merge({31'd0, m_enable}, data, strb);
        if (m_enable != v[0]) m_enable_cycle = cycle;
        m_enable = v[0];
        if (v[1] && !flush) m_qreset_cycle = cycle;
      end
      A_IRQ_STATUS: begin
        m_irq_status &= ~3'(merge(32'd0, data, strb));
        m_irq_write_cycle = cycle;
      end
      A_IRQ_ENABLE: begin
        m_irq_enable = 3'(merge({29'd0, m_irq_enable}, data, strb));
        m_irq_event_cycle = cycle;
        m_irq_write_cycle = cycle;
      end
      A_RD_LEAD: m_rd_lead = int'(merge(32'(m_rd_lead), data, strb) & 32'hFFFF);
      A_DESC_BASE_LO:
      m_desc_base = 64'({m_desc_base[39:32], merge(m_desc_base[31:0], data, strb) & ~32'h3F});
      A_DESC_BASE_HI:
      m_desc_base = 64'({8'(merge({24'd0, m_desc_base[39:32]}, data, strb)), m_desc_base[31:0]});
      A_DESC_SIZE: begin
        v = merge(32'(m_desc_size), data, strb);
        if (v[8:0] >= 2 && v[8:0] <= 256) m_desc_size = int'(v[8:0]);
      end
      A_CPL_BASE_LO:
      m_cpl_base = 64'({m_cpl_base[39:32], merge(m_cpl_base[31:0], data, strb) & ~32'hF});
      A_CPL_BASE_HI:
      m_cpl_base = 64'({8'(merge({24'd0, m_cpl_base[39:32]}, data, strb)), m_cpl_base[31:0]});
      A_CPL_SIZE: begin
        v = merge(32'(m_cpl_size), data, strb);
        if (v[8:0] >= 2 && v[8:0] <= 256) m_cpl_size = int'(v[8:0]);
      end
      A_DESC_TAIL:
      if (!flush) begin
        v = merge(32'(m_desc_tail), data, strb);
        rung_count += (int'(v[7:0]) - m_desc_tail + m_desc_size) % m_desc_size;
        m_desc_tail = int'(v[7:0]);
      end
      A_CPL_TAIL: if (!flush) m_cpl_tail = int'(merge(32'(m_cpl_tail), data, strb) & 32'hFF);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Firmware model

  // Places a descriptor in the next ring slot; the doorbell is separate
  function automatic void post_desc(desc_t d, bit fetch_err);
    posted_t p;
    int index;
    index = (m_desc_tail + posted_pending()) % m_desc_size;
    p = '{default: 0};
    p.d = d;
    p.fetch_err = fetch_err;
    p.index = index;
    p.addr = (m_desc_base + index * 64) & ADDR_MASK;
    p.valid = desc_valid(d);
    desc_mem[p.addr] = pack_desc(d);
    fetch_err_at[p.addr] = fetch_err;
    posted.push_back(p);
  endfunction

  // As post_desc, with the verdict of the model, which must agree with ours
  task automatic post_model_desc(desc_t d, bit valid);
    if (desc_valid(d) != valid)
      fail($sformatf("testbench rules say %0d, model %0d for %h", desc_valid(d), valid, pack_desc(d)
           ));
    post_desc(d, 1'b0);
    posted[$].valid = valid;
  endtask

  function automatic desc_t unpack_desc(bit [511:0] image);
    desc_t d;
    d.op        = image[3:0];
    d.rsv0      = image[7:4];
    d.ant       = image[15:8];
    d.layers    = image[23:16];
    d.nsym      = image[31:24];
    d.prb_first = image[40:32];
    d.rsv1      = image[47:41];
    d.prb_count = image[56:48];
    d.rsv2      = image[63:57];
    d.qam       = image[95:64];
    d.sigma2    = image[127:96];
    d.y         = image[191:128];
    d.y_stride  = image[223:192];
    d.h         = image[287:224];
    d.h_stride  = image[319:288];
    d.llr       = image[383:320];
    d.tag       = image[415:384];
    d.rsv3      = image[511:416];
    return d;
  endfunction

  // The model's release 1.1 cases from gen.py
  desc_t model_desc[$];
  bit model_valid[$];
  task automatic load_model_cases();
    string build;
    int fd;
    bit [511:0] image;
    int valid;
    if (!$value$plusargs("build=%s", build))
      build = {"build/unit/", NAME.substr(3, NAME.len() - 1)};
    fd = $fopen({build, "/soft_desc.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", build, "/soft_desc.txt"});
      return;
    end
    if ($fscanf(fd, " %h %h", caps_expected, version_expected) != 2) fail("bad case file header");
    while ($fscanf(
        fd, " %h %d", image, valid
    ) == 2) begin
      model_desc.push_back(unpack_desc(image));
      model_valid.push_back(valid != 0);
    end
    $fclose(fd);
    if (model_desc.size() < 100) fail($sformatf("only %0d model cases", model_desc.size()));
  endtask

  function automatic int posted_pending();
    return posted.size() - rung_count;
  endfunction

  task automatic doorbell();
    axil_write(A_DESC_TAIL, (m_desc_tail + posted_pending()) % m_desc_size);
  endtask

  // Free ring entries, counting a descriptor as busy until its completion posts
  function automatic int desc_room();
    return m_desc_size - 1 - (posted.size() - posted_ok);
  endfunction

  task automatic wait_posted(int count, longint limit = 200000);
    longint t0;
    t0 = cycle;
    while (posted_ok < count) begin
      @(negedge clk);
      if (cycle - t0 > limit)
        fail($sformatf("only %0d of %0d completions posted", posted_ok, count));
    end
  endtask

  task automatic wait_quiet();
    longint t0;
    t0 = cycle;
    while (!(!sched_busy && rd_q.size() == 0 && wr_q.size() == 0 && !desc_rsp_valid && !cpl_rsp_valid &&
             !job_done)) begin
      @(negedge clk);
      if (cycle - t0 > 200000) fail("never quiet");
    end
    repeat (4) @(negedge clk);
  endtask

  // Firmware consumes every landed entry, checking its phase
  task automatic consume_all();
    int slot;
    slot = m_cpl_tail;
    while (slot != m_cpl_head) begin
      if (!cpl_mem.exists(64'(slot))) fail("posted entry not in memory");
      slot = (slot + 1) % m_cpl_size;
    end
    axil_write(A_CPL_TAIL, m_cpl_head);
  endtask

  task automatic check_status_regs();
    logic [31:0] v;
    expect_reg(A_DESC_HEAD, (m_desc_tail) % m_desc_size);
    expect_reg(A_CPL_HEAD, m_cpl_head);
    expect_reg(A_JOB_COUNT, m_job_count);
    expect_reg(A_IRQ_STATUS, {29'd0, m_irq_status});
    axil_read(A_STATUS, v);
    if (v[2] != m_halted || v[3] != m_halted) fail($sformatf("STATUS %h, halted %0d", v, m_halted));
    if (v[1:0] != 2'b10) fail($sformatf("STATUS %h while quiet", v));
    if (irq != |(m_irq_status & m_irq_enable)) fail("irq level wrong");
  endtask

  task automatic queue_reset();
    // Only CTRL.QRESET is polled
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    longint t0;
    int flushes;
    flushes = flush_count;
    axil_write(A_CTRL, {30'd0, 1'b1, m_enable});
    t0 = cycle;
    do begin
      axil_read(A_CTRL, v);
      if (cycle - t0 > 100000) fail("queue reset never finished");
    end while (v[1]);
    if (flush_count != flushes + 1) fail("queue reset without one flush");
    cpl_mem.delete();
  endtask

  // Waits until the block requests a descriptor fetch
  task automatic wait_fetch_request();
    longint t0;
    t0 = cycle;
    while (!desc_req_valid) begin
      @(negedge clk);
      if (cycle - t0 > 1000) fail("no descriptor fetch requested");
    end
  endtask

  // A tail write behind a held B during a queue reset that ends before the B
  task automatic tail_behind_held_b(logic [11:0] addr, logic [31:0] data);
    rd_hold_busy = 1'b1;
    axil_write(A_CTRL, {30'd0, 1'b1, m_enable});
    fork
      axil_write_behind(A_IRQ_ENABLE, {29'd0, m_irq_enable}, addr, data, 400);
      begin
        repeat (100) @(negedge clk);
        rd_hold_busy = 1'b0;
      end
    join
    if (flush) fail("queue reset still running after the held B");
  endtask

  // DESC_TAIL written in the first cycle after reset, AW and W together
  task automatic doorbell_at_reset_exit(int tail);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = A_DESC_TAIL;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'(tail);
    s_axil_wstrb   = 4'hF;
    rst_n          = 1'b1;
    @(posedge clk);
    if (!s_axil_awready || !s_axil_wready)
      fail("write not accepted in the first cycle after reset");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    @(negedge clk);
    s_axil_bready = 1'b0;
    m_desc_tail   = tail;
  endtask

  // ---------------------------------------------------------------------------
  // Sequences

  task automatic init_ring(longint unsigned dbase, int dsize, longint unsigned cbase, int csize);
    axil_write(A_DESC_BASE_LO, dbase[31:0]);
    axil_write(A_DESC_BASE_HI, 32'(dbase >> 32));
    axil_write(A_DESC_SIZE, dsize);
    axil_write(A_CPL_BASE_LO, cbase[31:0]);
    axil_write(A_CPL_BASE_HI, 32'(cbase >> 32));
    axil_write(A_CPL_SIZE, csize);
  endtask

  // Posts n random descriptors as room allows and runs them to completion
  task automatic run_random_jobs(int n, int valid_pct, int fetch_err_pct, bit consume);
    int target;
    target = posted_ok + n;
    for (int i = 0; i < n; i++) begin
      desc_t d;
      int pick;
      while (desc_room() <= 0) begin
        if (posted_pending() > 0) doorbell();
        @(negedge clk);
        if (consume && m_cpl_head != m_cpl_tail && $urandom_range(3) == 0) consume_all();
      end
      d = random_valid_desc();
      pick = $urandom_range(99);
      if (pick >= valid_pct) d = break_rule(d, $urandom_range(NUM_RULES - 1));
      post_desc(d, ($urandom_range(99) < fetch_err_pct));
      if ($urandom_range(2) == 0) doorbell();
      if (consume && m_cpl_head != m_cpl_tail && $urandom_range(2) == 0) consume_all();
    end
    if (posted_pending() > 0) doorbell();
    while (posted_ok < target) begin
      @(negedge clk);
      if (consume && m_cpl_head != m_cpl_tail) consume_all();
      if (cycle > WATCHDOG_CYCLES - 10) fail("random jobs stalled");
    end
  endtask

  // Read data of accesses that check only one field
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] rv;
  /* verilator lint_on UNUSEDSIGNAL */
  int expected_ok;
  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_araddr  = '0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_awprot  = '0;
    s_axil_arprot  = '0;
    load_model_cases();
    repeat (4) @(negedge clk);

    // Doorbell in the first cycle after reset, AW and W together
    doorbell_at_reset_exit(2);

    // Reset values; the doorbell has landed but ENABLE is 0
    expect_reg(A_ID, 32'h4753_4943);
    expect_reg(A_VERSION, version_expected);
    expect_reg(A_CAPS, caps_expected);
    expect_reg(A_CTRL, 32'd0);
    expect_reg(A_STATUS, 32'h2);
    expect_reg(A_IRQ_STATUS, 32'd0);
    expect_reg(A_IRQ_ENABLE, 32'd0);
    expect_reg(A_RD_LEAD, 32'd160);
    expect_reg(A_DESC_BASE_LO, 32'd0);
    expect_reg(A_DESC_BASE_HI, 32'd0);
    expect_reg(A_DESC_SIZE, 32'd256);
    expect_reg(A_DESC_TAIL, 32'd2);
    expect_reg(A_DESC_HEAD, 32'd0);
    expect_reg(A_CPL_BASE_LO, 32'd0);
    expect_reg(A_CPL_BASE_HI, 32'd0);
    expect_reg(A_CPL_SIZE, 32'd256);
    expect_reg(A_CPL_HEAD, 32'd0);
    expect_reg(A_CPL_TAIL, 32'd0);
    expect_reg(A_FAULT_INFO, 32'd0);
    expect_reg(A_FAULT_ADDR_LO, 32'd0);
    expect_reg(A_FAULT_ADDR_HI, 32'd0);
    expect_reg(A_JOB_COUNT, 32'd0);
    expect_reg(A_BUSY_CYCLES, 32'd0);
    if (irq) fail("irq after reset");

    // The two descriptors of the first doorbell
    begin
      desc_t d;
      d = random_valid_desc();
      d.tag = 32'h1001;
      desc_mem[0] = pack_desc(d);
      posted.push_back('{d: d, fetch_err: 0, index: 0, addr: 0, valid: 1, default: 0});
      d = random_valid_desc();
      d.tag = 32'h1002;
      desc_mem[64] = pack_desc(d);
      posted.push_back('{d: d, fetch_err: 0, index: 1, addr: 64, valid: 1, default: 0});
      rung_count = 2;
    end
    repeat (50) @(negedge clk);
    if (fetch_ptr != 0) fail("descriptor fetched while ENABLE is 0");
    axil_write(A_IRQ_ENABLE, 32'h7);
    axil_write(A_CTRL, 32'h1);
    wait_posted(2);
    wait_quiet();
    if (!irq) fail("irq not raised by a completion");
    check_status_regs();
    axil_write(A_IRQ_STATUS, 32'h1);
    if (irq) fail("irq still high after W1C");
    expect_reg(A_IRQ_STATUS, 32'd0);
    consume_all();

    // Access types: write ones everywhere, then zeros
    axil_write(A_CTRL, 32'd0);
    wait_quiet();
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] pat;
      pat = pass == 0 ? 32'hFFFF_FFFF : 32'h0000_0000;
      foreach (unmapped[i]) axil_write(unmapped[i], pat);
      axil_write(A_ID, pat);
      axil_write(A_VERSION, pat);
      axil_write(A_CAPS, pat);
      axil_write(A_STATUS, pat);
      axil_write(A_IRQ_ENABLE, pat);
      axil_write(A_RD_LEAD, pat);
      axil_write(A_DESC_BASE_LO, pat);
      axil_write(A_DESC_BASE_HI, pat);
      axil_write(A_CPL_BASE_LO, pat);
      axil_write(A_CPL_BASE_HI, pat);
      axil_write(A_DESC_HEAD, pat);
      axil_write(A_CPL_HEAD, pat);
      axil_write(A_FAULT_INFO, pat);
      axil_write(A_FAULT_ADDR_LO, pat);
      axil_write(A_FAULT_ADDR_HI, pat);
      axil_write(A_JOB_COUNT, pat);
      axil_write(A_BUSY_CYCLES, pat);
      axil_write(A_DESC_SIZE, pat);
      axil_write(A_CPL_SIZE, pat);
      expect_reg(A_ID, 32'h4753_4943);
      expect_reg(A_VERSION, version_expected);
      expect_reg(A_CAPS, caps_expected);
      expect_reg(A_IRQ_ENABLE, pat & 32'h7);
      expect_reg(A_RD_LEAD, pat & 32'hFFFF);
      expect_reg(A_DESC_BASE_LO, pat & 32'hFFFF_FFC0);
      expect_reg(A_DESC_BASE_HI, pat & 32'hFF);
      expect_reg(A_CPL_BASE_LO, pat & 32'hFFFF_FFF0);
      expect_reg(A_CPL_BASE_HI, pat & 32'hFF);
      expect_reg(A_DESC_SIZE, 32'd256);
      expect_reg(A_CPL_SIZE, 32'd256);
      expect_reg(A_DESC_HEAD, 32'd2);
      expect_reg(A_CPL_HEAD, 32'd2);
      expect_reg(A_FAULT_INFO, 32'd0);
      expect_reg(A_FAULT_ADDR_LO, 32'd0);
      expect_reg(A_FAULT_ADDR_HI, 32'd0);
      expect_reg(A_JOB_COUNT, 32'd2);
      foreach (unmapped[i]) expect_reg(unmapped[i], 32'd0);
    end

    // Ring sizes: only 2..256 are taken
    foreach (bad_sizes[i]) begin
      axil_write(A_DESC_SIZE, bad_sizes[i]);
      axil_write(A_CPL_SIZE, bad_sizes[i]);
    end
    expect_reg(A_DESC_SIZE, 32'd256);
    expect_reg(A_CPL_SIZE, 32'd256);
    axil_write(A_DESC_SIZE, 32'd2);
    axil_write(A_CPL_SIZE, 32'd255);
    expect_reg(A_DESC_SIZE, 32'd2);
    expect_reg(A_CPL_SIZE, 32'd255);

    // Byte strobes
    axil_write(A_RD_LEAD, 32'h0000_1234);
    axil_write(A_RD_LEAD, 32'hFFFF_AB00, 4'b0010);
    expect_reg(A_RD_LEAD, 32'h0000_AB34);
    axil_write(A_RD_LEAD, 32'h0000_00CD, 4'b0001);
    expect_reg(A_RD_LEAD, 32'h0000_ABCD);
    axil_write(A_DESC_BASE_LO, 32'h1234_5680);
    axil_write(A_DESC_BASE_LO, 32'hAA00_0000, 4'b1000);
    expect_reg(A_DESC_BASE_LO, 32'hAA34_5680);
    axil_write(A_DESC_BASE_LO, 32'h0000_00FF, 4'b0001);
    expect_reg(A_DESC_BASE_LO, 32'hAA34_56C0);
    axil_write(A_DESC_SIZE, 32'h0000_0100, 4'b0010);
    expect_reg(A_DESC_SIZE, 32'd2);
    axil_write(A_DESC_SIZE, 32'h0000_0010, 4'b0001);
    expect_reg(A_DESC_SIZE, 32'd16);
    axil_write(A_DESC_SIZE, 32'h0000_0101, 4'b0011);
    expect_reg(A_DESC_SIZE, 32'd16);
    axil_write(A_IRQ_ENABLE, 32'h0000_0005, 4'b0000);
    expect_reg(A_IRQ_ENABLE, 32'd0);
    axil_write(A_RD_LEAD, 32'd160);

    // A write and a read in flight together
    fork
      axil_write(A_RD_LEAD, 32'd77);
      expect_reg(A_ID, 32'h4753_4943);
    join
    expect_reg(A_RD_LEAD, 32'd77);
    axil_write(A_RD_LEAD, 32'd160);

    // The ring restarts from a queue reset before the job tests
    queue_reset();
    if (!m_irq_status[2]) fail("model missed the queue reset");
    expect_reg(A_IRQ_STATUS, 32'h4);
    expect_reg(A_CTRL, 32'd0);
    axil_write(A_IRQ_STATUS, 32'h4);
    axil_write(A_IRQ_ENABLE, 32'h7);

    // Validation, one descriptor per rule between valid ones, with both fetch errors
    init_ring(64'h12_3456_7000, 256, 64'h0A_0000_1000, 256);
    axil_write(A_CTRL, 32'h1);
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      desc_t d;
      d = random_valid_desc();
      post_desc(d, 1'b0);
      post_desc(break_rule(random_valid_desc(), rule, 1'b1), 1'b0);
      if (posted[$].valid)
        fail($sformatf("rule %0d at its limit did not break the descriptor", rule));
      post_desc(break_rule(random_valid_desc(), rule), 1'b0);
      if (posted[$].valid) fail($sformatf("rule %0d did not break the descriptor", rule));
      post_desc(edge_of_rule(random_valid_desc(), rule), 1'b0);
      if (!posted[$].valid)
        fail($sformatf("rule %0d just inside its limit broke the descriptor", rule));
    end
    begin
      desc_t d;
      // Valid limits
      d = random_valid_desc();
      d.layers = 8'(MAX_LAYERS);
      d.qam = 32'(64'hE4E4_E4E4 & ((64'd1 << (2 * MAX_LAYERS)) - 1));
      d.prb_first = 272;
      d.prb_count = 1;
      d.nsym = 14;
      post_desc(d, 1'b0);
      d = random_valid_desc();
      d.ant = 16;
      d.layers = 1;
      d.qam = 32'h3;
      d.prb_first = 0;
      d.prb_count = 273;
      d.y = ADDR_MASK & ~64'h7F;
      d.h = ADDR_MASK & ~64'h7F;
      d.llr = ADDR_MASK & ~64'h7F;
      post_desc(d, 1'b0);
      d = random_valid_desc();
      d.ant = 8'((NUM_ANT >= 32) ? 32 : NUM_ANT);
      d.layers = 8'(MAX_LAYERS);
      d.nsym = 1;
      d.prb_count = 1;
      d.prb_first = 0;
      d.sigma2 = 1;
      post_desc(d, 1'b0);
      post_desc(random_valid_desc(), 1'b1);
      post_desc(break_rule(random_valid_desc(), 13), 1'b1);
      post_desc(random_valid_desc(), 1'b0);
    end
    doorbell();
    expected_ok = posted.size();
    wait_posted(expected_ok);
    wait_quiet();
    check_status_regs();
    consume_all();

    // Release 1.1 cases of the model, as room allows
    begin
      int model_ok;
      int model_jobs;
      model_ok   = posted_ok + model_desc.size();
      model_jobs = 0;
      foreach (model_desc[i]) begin
        while (desc_room() <= 0) begin
          if (posted_pending() > 0) doorbell();
          @(negedge clk);
          if (m_cpl_head != m_cpl_tail) consume_all();
        end
        post_model_desc(model_desc[i], model_valid[i]);
        model_jobs += int'(model_valid[i]);
      end
      doorbell();
      wait_posted(model_ok);
      wait_quiet();
      check_status_regs();
      consume_all();
      $display("%s: %0d release 1.1 descriptors of the model, %0d of them jobs", NAME,
               model_desc.size(), model_jobs);
    end

    // The requirements' three calls with one free completion slot
    axil_write(A_CTRL, 32'h0);
    wait_quiet();
    queue_reset();
    axil_write(A_IRQ_STATUS, 32'h7);
    init_ring(64'h00_0010_0000, 8, 64'h00_0020_0000, 4);
    axil_write(A_CTRL, 32'h1);
    post_desc(random_valid_desc(), 1'b0);
    post_desc(random_valid_desc(), 1'b0);
    doorbell();
    wait_posted(2);
    // Two entries unread, one slot free
    begin
      desc_t d;
      post_desc(call_desc(4'd0, 8'd16, 9'd51, 32'h5555_5555, 32'd7), 1'b0);
      post_desc(call_desc(4'd1, 8'd4, 9'd273, 32'h0000_002F, 32'd8), 1'b0);
      d = random_valid_desc();
      d.ant = 48;
      d.tag = 9;
      post_desc(d, 1'b0);
    end
    doorbell();
    wait_posted(3);
    repeat (600) @(negedge clk);
    if (posted_ok != 3 || start_ptr > 3 || cpl_ptr != 3)
      fail("job ran with a full completion ring");
    expect_reg(A_DESC_HEAD, 32'd3);
    axil_write(A_CPL_TAIL, 32'd1);
    wait_posted(4);
    repeat (400) @(negedge clk);
    if (posted_ok != 4 || cpl_ptr != 4) fail("ERR_DESC took a slot that was not free");
    axil_write(A_CPL_TAIL, 32'd2);
    wait_posted(5);
    wait_quiet();
    if (cpl_mem[3][31:0] != 8 || cpl_mem[0][31:0] != 9) fail("three-call completions out of order");
    consume_all();
    check_status_regs();

    // Ring wrap and phase on small rings, random results and latencies
    axil_write(A_CTRL, 32'h0);
    wait_quiet();
    queue_reset();
    init_ring(64'h55_0000_0040, 5, 64'h66_0000_0030, 3);
    axil_write(A_CTRL, 32'h1);
    wr_lat_max = 400;
    run_random_jobs(40, 60, 10, 1'b1);
    wait_quiet();
    wr_lat_max = 30;
    check_status_regs();
    consume_all();

    // Long random run on full-size rings with busy masters and fast stand-ins
    axil_write(A_CTRL, 32'h0);
    wait_quiet();
    queue_reset();
    init_ring(64'hFF_FFFF_0000, 256, 64'hFF_FFFF_F000, 256);
    axil_write(A_RD_LEAD, 32'd321);
    axil_write(A_CTRL, 32'h1);
    rd_lat_max = 4;
    wr_lat_max = 4;
    sched_lat_max = 20;
    rd_ready_pct = 90;
    wr_ready_pct = 90;
    run_random_jobs(600, 60, 5, 1'b1);
    wait_quiet();
    check_status_regs();
    consume_all();
    rd_lat_max = 30;
    wr_lat_max = 30;
    sched_lat_max = 200;
    rd_ready_pct = 70;
    wr_ready_pct = 70;

    // Completion-write error halts the queue until a queue reset
    axil_write(A_CTRL, 32'h0);
    wait_quiet();
    queue_reset();
    axil_write(A_IRQ_STATUS, 32'h7);
    // With four slots the fourth job waits on the ring while the third entry
    // is written, so it is prefetched and idle when the fault comes
    init_ring(64'h01_0000_0000, 16, 64'h02_0000_0100, 4);
    axil_write(A_CTRL, 32'h1);
    cpl_err_plan = '{0, 0, 1};
    for (int i = 0; i < 4; i++) post_desc(random_valid_desc(), 1'b0);
    doorbell();
    begin
      longint t0;
      t0 = cycle;
      while (!m_halted) begin
        @(negedge clk);
        if (cycle - t0 > 100000) fail("completion error never seen");
      end
    end
    // Free the ring; a halted queue must still start nothing
    axil_write(A_CPL_TAIL, 32'd2);
    repeat (800) @(negedge clk);
    if (posted_ok != 2) fail("completion posted after the fault");
    if (start_ptr != 3) fail($sformatf("%0d jobs started, expected 3 before the fault", start_ptr));
    expect_reg(A_DESC_HEAD, 32'd3);
    if (!irq) fail("irq not raised by the fault");
    expect_reg(A_STATUS, 32'h0E);
    expect_reg(A_FAULT_INFO, {14'd0, m_fault_resp, 8'(m_fault_slot), 4'd0, 4'd1});
    expect_reg(A_FAULT_ADDR_LO, m_fault_addr[31:0]);
    expect_reg(A_FAULT_ADDR_HI, 32'(m_fault_addr >> 32));
    expect_reg(A_CPL_HEAD, 32'd2);
    expect_reg(A_IRQ_STATUS, 32'h3);
    queue_reset();
    axil_write(A_CTRL, 32'h0);
    axil_write(A_CPL_SIZE, 32'd16);
    axil_write(A_CTRL, 32'h1);
    expect_reg(A_STATUS, 32'h2);
    expect_reg(A_DESC_HEAD, 32'd0);
    expect_reg(A_DESC_TAIL, 32'd0);
    expect_reg(A_CPL_HEAD, 32'd0);
    expect_reg(A_CPL_TAIL, 32'd0);
    expect_reg(A_JOB_COUNT, 32'd0);
    expect_reg(A_FAULT_INFO, 32'd0);
    expect_reg(A_IRQ_STATUS, 32'h7);
    axil_write(A_IRQ_STATUS, 32'h7);
    if (irq) fail("irq still high after clearing");
    // The next entry after the reset has phase 1 and lands in slot 0
    for (int i = 0; i < 3; i++) post_desc(random_valid_desc(), 1'b0);
    doorbell();
    wait_posted(3);
    wait_quiet();
    if (!cpl_mem[0][48]) fail("phase after queue reset is not 1");
    check_status_regs();
    consume_all();

    // The job after the failing entry starts while its write is outstanding,
    // ends and is never posted, and one more descriptor waits prefetched.
    // Nothing can start while halted, so IDLE must rise once the job is done.
    axil_write(A_CTRL, 32'h0);
    wait_quiet();
    queue_reset();
    axil_write(A_IRQ_STATUS, 32'h7);
    axil_write(A_CTRL, 32'h1);
    wr_lat_min = 300;
    wr_lat_max = 400;
    sched_lat_max = 20;
    cpl_err_plan = '{0, 1};
    for (int i = 0; i < 4; i++) post_desc(random_valid_desc(), 1'b0);
    doorbell();
    begin
      longint t0;
      t0 = cycle;
      while (!m_halted) begin
        @(negedge clk);
        if (cycle - t0 > 100000) fail("completion error never seen");
      end
    end
    wait_quiet();
    repeat (100) @(negedge clk);
    if (start_ptr != 3 || !posted[2].done)
      fail($sformatf("%0d jobs started, expected 3 with the last one done", start_ptr));
    if (posted_ok != 1 || cpl_ptr != 2) fail("completions differ from one posted, one failed");
    expect_reg(A_STATUS, 32'h0E);
    expect_reg(A_DESC_HEAD, 32'd3);
    expect_reg(A_CPL_HEAD, 32'd1);
    expect_reg(A_JOB_COUNT, 32'd1);
    expect_reg(A_FAULT_INFO, {14'd0, m_fault_resp, 8'd1, 4'd0, 4'd1});
    axil_write(A_CPL_TAIL, 32'd1);
    repeat (100) @(negedge clk);
    if (start_ptr != 3) fail("job started while halted");
    expect_reg(A_STATUS, 32'h0E);
    wr_lat_min = 1;
    wr_lat_max = 30;
    sched_lat_max = 200;
    queue_reset();
    expect_reg(A_STATUS, 32'h2);
    axil_write(A_IRQ_STATUS, 32'h7);

    // Queue reset in mid-job, with busy masters and completions in flight
    for (int trial = 0; trial < 30; trial++) begin
      int delay;
      for (int i = 0; i < 8; i++) post_desc(random_valid_desc(), ($urandom_range(9) == 0));
      doorbell();
      delay = $urandom_range(400, 1);
      repeat (delay) @(negedge clk);
      rd_hold_busy = ($urandom_range(1) == 0);
      wr_hold_busy = ($urandom_range(1) == 0);
      fork
        queue_reset();
        begin
          repeat ($urandom_range(60, 5)) @(negedge clk);
          rd_hold_busy = 1'b0;
          wr_hold_busy = 1'b0;
        end
      join
      // A write to DESC_TAIL during the drain would have been ignored
      expect_reg(A_DESC_TAIL, 32'd0);
      expect_reg(A_CPL_HEAD, 32'd0);
      expect_reg(A_JOB_COUNT, 32'd0);
      expect_reg(A_IRQ_STATUS, {29'd0, m_irq_status});
      axil_write(A_IRQ_STATUS, 32'h7);
      // A clean job after each reset
      post_desc(random_valid_desc(), 1'b0);
      doorbell();
      wait_posted(1);
      wait_quiet();
      if (!cpl_mem[0][48]) fail("phase after queue reset is not 1");
      check_status_regs();
      consume_all();
      axil_write(A_CTRL, 32'h0);
      wait_quiet();
      queue_reset();
      axil_write(A_IRQ_STATUS, 32'h7);
      axil_write(A_CTRL, 32'h1);
    end

    // Tail writes during the drain are ignored
    begin
      rd_hold_busy = 1'b1;
      axil_write(A_CTRL, 32'h3);
      axil_write(A_DESC_TAIL, 32'd5);
      axil_write(A_CPL_TAIL, 32'd6);
      axil_write(A_RD_LEAD, 32'd99);
      expect_reg(A_DESC_TAIL, 32'd0);
      expect_reg(A_CPL_TAIL, 32'd0);
      expect_reg(A_RD_LEAD, 32'd99);
      expect_reg(A_CTRL, 32'h3);
      rd_hold_busy = 1'b0;
      do axil_read(A_CTRL, rv); while (rv[1]);
      axil_write(A_RD_LEAD, 32'd160);
      axil_write(A_IRQ_STATUS, 32'h7);
    end

    // Writes behind a held B response. Each must take effect in the cycle
    // after its later handshake, which the monitors of the queue reset, irq
    // and the fetch request check, so a write that waits for the earlier B
    // fails there.
    begin
      int flushes;

      // CTRL.QRESET behind a held B while a fetch request waits
      rd_ready_pct = 0;
      post_desc(random_valid_desc(), 1'b0);
      doorbell();
      wait_fetch_request();
      rd_hold_busy = 1'b1;
      flushes = flush_count;
      axil_write_behind(A_IRQ_ENABLE, {29'd0, m_irq_enable}, A_CTRL, 32'h3, 40);
      rd_hold_busy = 1'b0;
      rd_ready_pct = 70;
      do axil_read(A_CTRL, rv); while (rv[1]);
      if (flush_count != flushes + 1) fail("queue reset behind a held B without one flush");
      axil_write(A_IRQ_STATUS, 32'h7);

      // DESC_TAIL and CPL_TAIL behind a held B while QRESET reads 1, the
      // reset ending before that B. Nothing may be fetched afterwards.
      tail_behind_held_b(A_DESC_TAIL, 32'd3);
      repeat (200) @(negedge clk);
      if (fetch_ptr != 0) fail("descriptor fetched after a tail write during the queue reset");
      expect_reg(A_DESC_TAIL, 32'd0);
      expect_reg(A_DESC_HEAD, 32'd0);
      tail_behind_held_b(A_CPL_TAIL, 32'd2);
      expect_reg(A_CPL_TAIL, 32'd0);

      // irq falls one cycle after a W1C, and after an IRQ_ENABLE clear, each
      // behind a held B; IDLE of the last queue reset is the cause
      if (!irq) fail("irq low with IDLE set and enabled");
      axil_write_behind(A_RD_LEAD, m_rd_lead, A_IRQ_STATUS, 32'h4, 30);
      if (irq) fail("irq high after the W1C of its cause");
      queue_reset();
      if (!irq) fail("irq low with IDLE set and enabled");
      axil_write_behind(A_RD_LEAD, m_rd_lead, A_IRQ_ENABLE, 32'h3, 30);
      if (irq) fail("irq high after its enable was cleared");
      axil_write(A_IRQ_ENABLE, 32'h7);
      axil_write(A_IRQ_STATUS, 32'h7);

      // A fetch request that gsic_rd has not taken is withdrawn by ENABLE 0
      // before the B response of that write, taken here at the earliest
      rd_ready_pct = 0;
      post_desc(random_valid_desc(), 1'b0);
      doorbell();
      wait_fetch_request();
      s_axil_bready = 1'b1;
      axil_send(A_CTRL, 32'h0);
      while (!s_axil_bvalid) @(posedge clk);
      if (desc_req_valid) fail("fetch request raised in the cycle of the ENABLE 0 write's B");
      @(negedge clk);
      s_axil_bready = 1'b0;
      rd_ready_pct  = 100;
      repeat (300) @(negedge clk);
      if (fetch_ptr != 0) fail("descriptor fetched while ENABLE is 0");
      rd_ready_pct = 70;
      axil_write(A_CTRL, 32'h1);
      wait_posted(1);
      wait_quiet();
      check_status_regs();
      consume_all();
      if (taken_behind < 5) fail($sformatf("only %0d writes taken behind a held B", taken_behind));
      axil_write(A_CTRL, 32'h0);
      wait_quiet();
      queue_reset();
      axil_write(A_IRQ_STATUS, 32'h7);
      axil_write(A_CTRL, 32'h1);
    end

    // BUSY_CYCLES counts only while busy
    begin
      logic [31:0] b0;
      logic [31:0] b1;
      logic [31:0] busy;
      wait_quiet();
      axil_read(A_BUSY_CYCLES, b0);
      repeat (200) @(negedge clk);
      axil_read(A_BUSY_CYCLES, b1);
      if (b1 != b0) fail("BUSY_CYCLES counted while idle");
      sched_lat_max = 300;
      post_desc(random_valid_desc(), 1'b0);
      doorbell();
      wait_posted(1);
      wait_quiet();
      axil_read(A_BUSY_CYCLES, b1);
      busy = b1 - b0;
      if (longint'(busy) < posted[0].cycles) fail("BUSY_CYCLES below the job's cycle count");
      if (longint'(busy) > cycle - sched_start_cycle + 2000)
        fail("BUSY_CYCLES above the elapsed time");
      consume_all();
    end

    // Reset in mid-traffic, then a doorbell in the first cycle after it
    for (int i = 0; i < 8; i++) post_desc(random_valid_desc(), 1'b0);
    doorbell();
    repeat ($urandom_range(300, 50)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    posted.delete();
    fetch_ptr = 0;
    start_ptr = 0;
    cpl_ptr = 0;
    posted_ok = 0;
    rung_count = 0;
    m_desc_base = 0;
    m_desc_size = 256;
    m_desc_tail = 0;
    m_cpl_base = 0;
    m_cpl_size = 256;
    m_cpl_head = 0;
    m_cpl_tail = 0;
    m_phase = 1;
    m_halted = 0;
    m_enable = 0;
    m_job_count = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_rd_lead = 160;
    cpl_err_plan.delete();
    cpl_mem.delete();
    for (int i = 0; i < 3; i++) post_desc(random_valid_desc(), 1'b0);
    doorbell_at_reset_exit(3);
    rung_count = 3;
    axil_write(A_CTRL, 32'h1);
    wait_posted(3);
    wait_quiet();
    check_status_regs();

    $display("%s: %0d completions checked, %0d queue resets", NAME, cpl_rsp_count, flush_count);
    $display(
        "%s: collisions tail/fetch %0d, tail/post %0d, qreset/completion %0d, qreset/fetch %0d",
        NAME, hit_tail_fetch, hit_tail_post, hit_qreset_cpl, hit_qreset_fetch);
    if (hit_tail_fetch == 0 || hit_tail_post == 0 || hit_qreset_cpl == 0 || hit_qreset_fetch == 0)
      fail("a colliding-request case was never reached");
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
