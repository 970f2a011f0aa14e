// Unit testbench for gsic_rd, checked against its own model of the read interface
module tb_rd;
  import gsic_tb_pkg::*;

  localparam int NUM_ANT = 64;
  localparam int MAX_LAYERS = 16;
  localparam int AXI_ADDR_W = 40;
  localparam longint unsigned ADDR_SPAN = 64'd1 << AXI_ADDR_W;
  localparam longint unsigned ADDR_MASK = ADDR_SPAN - 1;
  localparam int RE_PER_PRB = 12;
  localparam int MAX_OUTSTANDING = 16;
  localparam int WINDOW_CAP_UNITS = 128;
  localparam int BURST_UNITS = 8;

  // An error beat on R at cycle c may still be ignored by an AR that rose by
  // c + CUT_SLACK (it was chosen before the cut reached the issue logic)
  localparam longint CUT_SLACK = 2;
  localparam int RATE_CYCLES = 16;
  localparam int RATE_STALL = 8;
  localparam int H_EAGER_LIMIT = 6;
  localparam longint unsigned JOB_LIMIT = 400000;
  localparam longint unsigned RUN_LIMIT = 3000000;

  localparam longint unsigned DESC_AREA = 64'h00_0F00_0000;
  localparam int DESC_SLOTS = 64;
  localparam int DESC_SLVERR_SLOT = 5;
  localparam int DESC_DECERR_SLOT = 9;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam int KIND_DESC = 0;
  localparam int KIND_H = 1;
  localparam int KIND_Y = 2;
  localparam int KIND_P = 3;
  localparam int KIND_E = 4;

  localparam int PRIOR_SLOTS = 12;
  localparam int Y_LANDING_BEATS = 24;
  localparam int EST_SLOTS = 4;
  localparam int EST_RUNS_MAX = 4;
  localparam logic [3:0] OP_SOFT = 4'd2;

  typedef struct {
    string           name;
    int              ant;
    int              layers;
    int              prb_first;
    int              prb_count;
    int              nsym;
    int              lead;
    longint unsigned y;
    longint unsigned y_stride;
    longint unsigned h;
    longint unsigned h_stride;
    int              latency;
    int              jitter;
    int              backpressure;
    int              stall;
    int              desc_rate;
    int              h_err_prb;
    int              h_err_beat;
    int              y_err_re;
    int              y_err_half;
    int              flush_at;
    int              reset_at;
    bit              rate_check;
    bit              window_check;
    bit              rate_limit_check;
    bit              cut_short_check;
    // A y burst that a prior cut shortened to its beats before the cut
    bit              y_short_check;
    bit              lowered_check;
    bit              allowance_check;
    // Op SOFT: modulation codes per layer, the prior stream, one prior error
    // beat, and gsic_soft's stand-in (greedy, or paced by the REs taken)
    bit              is_soft;
    int              qam[16];
    longint unsigned prior;
    int              prior_err_beat;
    bit              pb_greedy;
    int              pb_stall;
    int              expect_cut_re;
    int              expect_cut_prb;
    // 1: a flush with prior beats outstanding, 2: with prior beats landed
    int              flush_prior_check;
    // Estimate read: gsic_soft's stand-in for the estimator (its stall rate,
    // taking PRB 0 only, or taking nothing from the issue of the error beat
    // to the cut), sched's release of a vbar set (the cycles after the PRB's
    // estimate is in and its H has landed), one error beat given by PRB, run
    // and beat within the run, and what the case must contain
    int              est_stall;
    bit              est_park;
    bit              est_hold_error;
    int              vbar_delay_min;
    int              vbar_delay_max;
    int              est_err_prb;
    int              est_err_run;
    int              est_err_beat;
    // 1: a flush with estimate beats outstanding, 2: with estimate beats held
    int              flush_est_check;
    bit              est_left_check;
    int              expect_run_beats;
    bit              est_page_check;
    bit              est_shared_check;
    bit              vbar_wait_check;
    bit              est_discard_check;
    // The case must show a prior or estimate beat on R behind a full landing
    // FIFO, or right after a 16-antenna H beat whose second column is used
    bit              behind_full_check;
    bit              after_split_check;
  } job_t;

  typedef struct {
    longint unsigned addr;
    int              beats;
    int              kind;
    int              prb;
    int              first_beat;
    int              first_re;
    bit              first_of_prb;
    bit              run_start;
    int              offset;
  } rd_burst_t;

  // An estimate beat as it must reach gsic_soft
  typedef struct {
    int beat;
    int prb;
    int prb_re;
    bit first;
    int offset;
  } est_beat_t;

  typedef struct {
    longint unsigned addr;
    bit              err;
  } desc_rsp_t;

  // Clock, reset and the cycle count shared with the memory model
  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;
  always @(negedge clk) cycle <= cycle + 1;

  // DUT ports
  logic                  flush = 1'b0;
  wire                   rd_idle;
  logic                  desc_req_valid;
  wire                   desc_req_ready;
  logic [AXI_ADDR_W-1:0] desc_req_addr;
  wire                   desc_rsp_valid;
  wire                   desc_rsp_err;
  wire  [         511:0] desc_rsp_data;
  logic                  job_start = 1'b0;
  logic [           1:0] cfg_ant = '0;
  logic [           4:0] cfg_layers = 5'd1;
  logic [           8:0] cfg_prb_first = '0;
  logic [           8:0] cfg_prb_count = 9'd1;
  logic [           3:0] cfg_nsym = 4'd1;
  logic [AXI_ADDR_W-1:0] cfg_y_addr = '0;
  logic [          31:0] cfg_y_stride = '0;
  logic [AXI_ADDR_W-1:0] cfg_h_addr = '0;
  logic [          31:0] cfg_h_stride = '0;
  logic [          15:0] cfg_rd_lead = 16'd160;
  logic [           3:0] cfg_op = '0;
  logic [          31:0] cfg_qam = '0;
  logic [AXI_ADDR_W-1:0] cfg_prior_addr = '0;
  wire                   pb_valid;
  logic                  pb_ready = 1'b0;
  wire  [        1023:0] pb_data;
  wire                   est_valid;
  logic                  est_ready = 1'b0;
  wire  [        1023:0] est_data;
  wire                   est_first;
  wire  [           6:0] est_offset;
  logic [           1:0] vbar_free = 2'b00;
  wire                   est_fill_start;
  wire                   est_fill_set;
  logic [           1:0] h_bank_free;
  wire                   h_fill_start;
  wire                   h_fill_bank;
  wire                   h_wr_valid;
  wire                   h_wr_bank;
  wire  [           3:0] h_wr_col;
  wire                   h_wr_seg;
  wire  [        1023:0] h_wr_data;
  wire                   h_land_valid;
  wire                   h_land_bank;
  wire                   h_land_err;
  wire                   y_valid;
  wire                   y_cut;
  logic                  y_ready;
  wire  [NUM_ANT*32-1:0] y_data;
  wire                   rd_cut_valid;
  wire  [          15:0] rd_cut_re;
  wire  [           8:0] rd_cut_prb;
  wire                   rd_done;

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

  // The write channels of the memory model stay idle
  wire                   unused_awready;
  wire                   unused_wready;
  wire                   unused_bvalid;
  wire  [           3:0] unused_bid;
  wire  [           1:0] unused_bresp;

  gsic_rd #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .flush         (flush),
      .rd_idle       (rd_idle),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_err  (desc_rsp_err),
      .desc_rsp_data (desc_rsp_data),
      .job_start     (job_start),
      .cfg_op        (cfg_op),
      .cfg_ant       (cfg_ant),
      .cfg_layers    (cfg_layers),
      .cfg_qam       (cfg_qam),
      .cfg_prb_first (cfg_prb_first),
      .cfg_prb_count (cfg_prb_count),
      .cfg_nsym      (cfg_nsym),
      .cfg_y_addr    (cfg_y_addr),
      .cfg_y_stride  (cfg_y_stride),
      .cfg_h_addr    (cfg_h_addr),
      .cfg_h_stride  (cfg_h_stride),
      .cfg_rd_lead   (cfg_rd_lead),
      .cfg_prior_addr(cfg_prior_addr),
      .h_bank_free   (h_bank_free),
      .h_fill_start  (h_fill_start),
      .h_fill_bank   (h_fill_bank),
      .h_wr_valid    (h_wr_valid),
      .h_wr_bank     (h_wr_bank),
      .h_wr_col      (h_wr_col),
      .h_wr_seg      (h_wr_seg),
      .h_wr_data     (h_wr_data),
      .h_land_valid  (h_land_valid),
      .h_land_bank   (h_land_bank),
      .h_land_err    (h_land_err),
      .y_valid       (y_valid),
      .y_cut         (y_cut),
      .y_ready       (y_ready),
      .y_data        (y_data),
      .pb_valid      (pb_valid),
      .pb_ready      (pb_ready),
      .pb_data       (pb_data),
      .est_valid     (est_valid),
      .est_ready     (est_ready),
      .est_data      (est_data),
      .est_first     (est_first),
      .est_offset    (est_offset),
      .vbar_free     (vbar_free),
      .est_fill_start(est_fill_start),
      .est_fill_set  (est_fill_set),
      .rd_cut_valid  (rd_cut_valid),
      .rd_cut_re     (rd_cut_re),
      .rd_cut_prb    (rd_cut_prb),
      .rd_done       (rd_done)
  );

  gsic_axi_mem #(
      .ADDR_W(AXI_ADDR_W)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(unused_awready),
      .s_axi_awid   (4'd0),
      .s_axi_awaddr ('0),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd7),
      .s_axi_awburst(2'b01),
      .s_axi_awcache(4'b0011),
      .s_axi_awprot (3'd0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (unused_wready),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_wlast  (1'b0),
      .s_axi_bvalid (unused_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_bid    (unused_bid),
      .s_axi_bresp  (unused_bresp)
  );

  // ---------------------------------------------------------------------------
  // Reference: addresses, bursts and data patterns, from the interface specification alone

  function automatic longint unsigned wrap(longint unsigned address);
    return address & ADDR_MASK;
  endfunction

  function automatic logic [31:0] pattern_word(longint unsigned address);
    logic [63:0] mixed;
    mixed = (wrap(address) + 64'h51) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:32] ^ mixed[31:0];
  endfunction

  function automatic beat_t pattern_beat(longint unsigned address);
    beat_t beat;
    for (int w = 0; w < 32; w++) beat[32*w+:32] = pattern_word(address + 4 * w);
    return beat;
  endfunction

  function automatic int re_units(int ant);
    return ant / 16;
  endfunction

  function automatic int y_chunk_bytes(job_t j);
    return RE_PER_PRB * j.ant * 4;
  endfunction

  function automatic int h_beats(job_t j);
    return (j.layers * j.ant * 4 + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int prb_res(job_t j);
    return RE_PER_PRB * j.nsym;
  endfunction

  function automatic longint unsigned h_address(job_t j, int prb);
    return wrap(j.h + (longint'(j.prb_first) + longint'(prb)) * j.h_stride);
  endfunction

  function automatic longint unsigned y_chunk_address(job_t j, int prb, int sym);
    longint unsigned chunk = longint'(y_chunk_bytes(j));
    longint unsigned prb_index = longint'(j.prb_first) + longint'(prb);
    return wrap(j.y + longint'(sym) * j.y_stride + prb_index * chunk);
  endfunction

  function automatic longint unsigned re_address(job_t j, int re);
    int prb = re / prb_res(j);
    int sym = (re / RE_PER_PRB) % j.nsym;
    int sub = re % RE_PER_PRB;
    int subcarrier = RE_PER_PRB * (j.prb_first + prb) + sub;
    return wrap(j.y + longint'(sym) * j.y_stride + longint'(subcarrier) * j.ant * 4);
  endfunction

  function automatic int beat_first_re(job_t j, int beat);
    if (j.ant == 16) return 2 * beat;
    if (j.ant == 32) return beat;
    return beat / 2;
  endfunction

  // Prior stream (interface specification, Prior stream): B bytes per RE,
  // whole beats from prior to the beat of the last byte, beat i first holding
  // RE floor(128 i / B)
  function automatic int prior_re_bytes(job_t j);
    int bytes = 0;
    for (int l = 0; l < j.layers; l++) bytes += 2 * (j.qam[l] + 1);
    return bytes;
  endfunction

  function automatic int prior_beats(job_t j);
    longint bytes = longint'(prb_res(j)) * longint'(j.prb_count) * longint'(prior_re_bytes(j));
    return int'((bytes + longint'(BEAT_BYTES) - 1) / longint'(BEAT_BYTES));
  endfunction

  function automatic int prior_first_re(job_t j, int beat);
    return int'(longint'(beat) * longint'(BEAT_BYTES) / longint'(prior_re_bytes(j)));
  endfunction

  function automatic longint unsigned prior_address(job_t j, int beat);
    return wrap(j.prior + longint'(beat) * BEAT_BYTES);
  endfunction

  // Beats gsic_soft must have before it can unpack every byte of RE re
  function automatic int prior_beats_for(job_t j, int re);
    return int'(((longint'(re) + 1) * longint'(prior_re_bytes(j)) - 1) / longint'(BEAT_BYTES)) + 1;
  endfunction

  // Estimate read (release 1.2 contract, section 1): n_s = min(nsym, 4) runs
  // of 12 / n_s REs per PRB, run i from symbol floor(i nsym / n_s) at
  // subcarrier i 12 / n_s, read in the whole beats that hold its bytes
  function automatic int est_runs(job_t j);
    return (j.nsym < EST_RUNS_MAX) ? j.nsym : EST_RUNS_MAX;
  endfunction

  function automatic int est_run_res(job_t j);
    return RE_PER_PRB / est_runs(j);
  endfunction

  function automatic int est_run_re(job_t j, int prb, int run);
    int symbol = (run * j.nsym) / est_runs(j);
    return prb_res(j) * prb + RE_PER_PRB * symbol + run * est_run_res(j);
  endfunction

  function automatic int est_run_first_beat(job_t j, int prb, int run);
    longint first_byte = longint'(est_run_re(j, prb, run)) * longint'(prior_re_bytes(j));
    return int'(first_byte / longint'(BEAT_BYTES));
  endfunction

  function automatic int est_run_last_beat(job_t j, int prb, int run);
    int     end_re = est_run_re(j, prb, run) + est_run_res(j);
    longint end_byte = longint'(end_re) * longint'(prior_re_bytes(j));
    return int'((end_byte - 1) / longint'(BEAT_BYTES));
  endfunction

  function automatic int est_run_offset(job_t j, int prb, int run);
    longint first_byte = longint'(est_run_re(j, prb, run)) * longint'(prior_re_bytes(j));
    return int'(first_byte % longint'(BEAT_BYTES));
  endfunction

  // The first RE of the lowest PRB whose estimate reads stream beat b, or -1
  function automatic int est_beat_cut(job_t j, int beat);
    for (int p = 0; p < j.prb_count; p++) begin
      for (int i = 0; i < est_runs(j); i++) begin
        if (beat >= est_run_first_beat(j, p, i) && beat <= est_run_last_beat(j, p, i))
          return p * prb_res(j);
      end
    end
    return -1;
  endfunction

  // Stream beat of the error beat given by PRB, run and beat within the run
  function automatic int est_error_beat(job_t j);
    return est_run_first_beat(j, j.est_err_prb, j.est_err_run) + j.est_err_beat;
  endfunction

  // Whether an estimate burst reads the job's estimate error beat
  function automatic bit holds_est_error(rd_burst_t burst);
    int offset;
    if (job.est_err_prb != burst.prb) return 0;
    offset = est_error_beat(job) - burst.first_beat;
    return offset >= 0 && offset < burst.beats;
  endfunction

  // Last RE read by a y burst
  function automatic int burst_last_re(job_t j, rd_burst_t burst);
    int last = burst.first_beat + burst.beats - 1;
    if (j.ant == 16) return 2 * last + 1;
    if (j.ant == 32) return last;
    return last / 2;
  endfunction

  // Beats of a y burst, from its first, that hold an RE before the cut
  function automatic int y_beats_before(job_t j, rd_burst_t burst, int cut);
    int beats = 0;
    while (beats < burst.beats && beat_first_re(j, burst.first_beat + beats) < cut) beats++;
    return beats;
  endfunction

  // Bursts of one chunk: at most 4 beats, ending at the chunk end and at
  // every 4 KB page end
  function automatic void cut_chunk(ref rd_burst_t list[$], input job_t j, input int kind,
                                    input longint unsigned start, input int beats, input int prb,
                                    input int first_beat);
    int done = 0;
    while (done < beats) begin
      rd_burst_t       burst;
      longint unsigned address = wrap(start + longint'(done) * BEAT_BYTES);
      int              to_page = int'(PAGE_BYTES - 32'(address % 64'(PAGE_BYTES))) / BEAT_BYTES;
      int              length = beats - done;
      if (length > 4) length = 4;
      if (length > to_page) length = to_page;
      burst.addr = address;
      burst.beats = length;
      burst.kind = kind;
      burst.prb = prb;
      burst.first_beat = first_beat + done;
      if (kind == KIND_H || kind == KIND_E) burst.first_re = prb * prb_res(j);
      else if (kind == KIND_P) burst.first_re = prior_first_re(j, first_beat + done);
      else burst.first_re = beat_first_re(j, first_beat + done);
      burst.first_of_prb = (kind == KIND_H) && (done == 0);
      burst.run_start = 0;
      burst.offset = 0;
      list.push_back(burst);
      done += length;
    end
  endfunction

  // The cut the job must end with: the lowest of the injected errors
  function automatic void expected_cut(job_t j, output bit valid, output int re, output int prb);
    valid = 0;
    re    = 0;
    prb   = 0;
    if (j.h_err_prb >= 0) begin
      valid = 1;
      re    = j.h_err_prb * prb_res(j);
      prb   = j.prb_first + j.h_err_prb;
    end
    if (j.y_err_re >= 0) begin
      int first = (j.ant == 16) ? (j.y_err_re & ~1) : j.y_err_re;
      if (!valid || first < re) begin
        valid = 1;
        re    = first;
        prb   = j.prb_first + j.y_err_re / prb_res(j);
      end
    end
    // An error beat of the prior stream fails both of its readers: the
    // stream cuts at the first RE of the beat, and an estimate run that holds
    // the beat cuts at the first RE of the run's PRB
    for (int e = 0; e < 2; e++) begin
      int beat = (e == 0) ? j.prior_err_beat : ((j.est_err_prb >= 0) ? est_error_beat(j) : -1);
      if (j.is_soft && beat >= 0) begin
        int first = prior_first_re(j, beat);
        int est_first_re = est_beat_cut(j, beat);
        if (est_first_re >= 0 && est_first_re < first) first = est_first_re;
        if (!valid || first < re) begin
          valid = 1;
          re    = first;
          prb   = j.prb_first + first / prb_res(j);
        end
      end
    end
  endfunction

  function automatic int window_units(job_t j);
    int window = re_units(j.ant) * (j.lead / j.layers);
    return (window > WINDOW_CAP_UNITS) ? WINDOW_CAP_UNITS : window;
  endfunction

  // A burst may go past the window while less than one RE waits, which at 64
  // antennas can be the first beat of an RE that a 4 KB cut split
  function automatic int window_bound(job_t j);
    int window = window_units(j);
    int allowance = BURST_UNITS + ((re_units(j.ant) > 2) ? re_units(j.ant) - 2 : 0);
    return (window > allowance) ? window : allowance;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory contents and regions

  region_t desc_regions[$];
  region_t job_regions [$];

  function automatic void add_region(longint unsigned base, longint unsigned size);
    region_t region;
    region.writable = 0;
    region.base     = wrap(base);
    if (region.base + size > ADDR_SPAN) begin
      region.size = ADDR_SPAN - region.base;
      job_regions.push_back(region);
      region.base = 0;
      region.size = size - (ADDR_SPAN - wrap(base));
    end else begin
      region.size = size;
    end
    // Neighbouring regions merge, which keeps the region check fast on long jobs
    if (job_regions.size() != 0 && job_regions[$].base + job_regions[$].size == region.base) begin
      job_regions[$].size += region.size;
    end else begin
      job_regions.push_back(region);
    end
  endfunction

  function automatic void fill_beats(longint unsigned base, int beats);
    for (int b = 0; b < beats; b++) begin
      longint unsigned address = wrap(base + longint'(b) * BEAT_BYTES);
      memory.beats[address>>BEAT_SHIFT] = pattern_beat(address);
    end
  endfunction

  function automatic void add_error(longint unsigned address, logic [1:0] resp);
    error_window_t window;
    window.base = wrap(address) & ~(64'(BEAT_BYTES) - 1);
    window.size = 64'(BEAT_BYTES);
    window.resp = resp;
    setup.rd_errors.push_back(window);
  endfunction

  function automatic void init_memory();
    region_t region;
    setup              = new;
    memory             = new;
    setup.rd_latency   = 100;
    setup.wr_latency   = 100;
    setup.backpressure = 20;
    setup.watchdog     = RUN_LIMIT;
    fill_beats(DESC_AREA, DESC_SLOTS * 64 / BEAT_BYTES);
    region.base     = DESC_AREA;
    region.size     = DESC_SLOTS * 64;
    region.writable = 0;
    desc_regions.push_back(region);
    memory.regions = desc_regions;
  endfunction

  function automatic void desc_errors();
    setup.rd_errors.delete();
    add_error(DESC_AREA + DESC_SLVERR_SLOT * 64, RESP_SLVERR);
    add_error(DESC_AREA + DESC_DECERR_SLOT * 64, RESP_DECERR);
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench state

  job_t                  job;
  bit                    job_running = 0;
  longint unsigned       job_start_cycle = 0;
  rd_burst_t             h_expect               [ $];
  rd_burst_t             y_expect               [ $];
  rd_burst_t             in_flight              [ $];
  int                    r_beat = 0;
  int                    out_all = 0;
  int                    out_job = 0;

  int                    h_bursts_total         [];
  int                    h_bursts_issued        [];
  int                    h_beats_issued         [];
  int                    h_beats_back           [];
  bit                    h_err_sent             [];
  bit                    landed                 [];
  int                    popped_in_prb          [];
  bit                    written                [];
  int                    fills = 0;
  int                    lands = 0;
  int                    bank_prb               [ 2];
  bit                    bank_busy              [ 2];
  longint unsigned       free_at                [ 2];
  bit                    free_pending           [ 2];
  logic            [1:0] free_prev = 2'b11;

  bit                    tb_cut_valid = 0;
  int                    tb_cut_re = 0;
  longint unsigned       tb_cut_cycle = 0;
  bit                    want_cut_valid;
  int                    want_cut_re;
  int                    want_cut_prb;
  int                    want_res;

  int                    re_popped = 0;
  longint                units_issued = 0;
  longint                units_popped = 0;
  longint                window_max = 0;
  int                    pace = 0;
  int                    rate_state = 0;
  int                    rate_pops = 0;
  int                    rate_count = 0;
  int                    r_stall_run = 0;
  bit                    rd_done_seen = 0;
  int                    h_idle_run = 0;
  longint                starved = 0;
  longint                wanted = 0;
  int                    cut_short = 0;
  int                    job_cut_short = 0;
  int                    y_short = 0;
  int                    job_y_short = 0;
  int                    cut_lowered = 0;
  int                    desc_errors_seen = 0;

  bit                    desc_enable = 1;
  int                    desc_rate = 2;
  longint unsigned       desc_ar_expect         [ $];
  desc_rsp_t             desc_rsp_expect        [ $];
  int                    desc_requests = 0;
  int                    desc_responses = 0;

  bit                    desc_in_reset = 0;
  bit                    passed = 0;
  longint unsigned       flush_first = 0;
  longint unsigned       ar_rise = 0;
  logic                  ar_valid_prev = 1'b0;
  logic                  ar_ready_prev = 1'b0;
  bit                    release_pending = 0;

  // Prior stream state: beats issued on AR, kept at landing (in stream
  // order), dropped at landing, and taken on the pb port
  rd_burst_t             p_expect               [ $];
  int                    p_kept                 [ $];
  int                    p_issued = 0;
  int                    p_dropped = 0;
  int                    p_delivered = 0;
  int                    p_max_held = 0;
  longint                total_prior_beats = 0;
  longint                total_order_checks = 0;
  int                    soft_jobs = 0;

  // Estimate read state: bursts expected in order, beats kept at landing
  // and not yet taken, the vbar sets as sched keeps them, and per PRB the
  // beats expected and taken, whether the estimate is in and whether its
  // set was released (the placement pass of that PRB has run)
  rd_burst_t             e_expect               [ $];
  est_beat_t             e_kept                 [ $];
  int                    e_beats_of_prb         [];
  int                    e_taken_of_prb         [];
  bit                    e_released             [];
  longint unsigned       e_release_cycle        [];
  int                    e_issued = 0;
  int                    e_bursts = 0;
  int                    e_landed = 0;
  int                    e_dropped = 0;
  int                    e_delivered = 0;
  int                    e_skipped = 0;
  int                    e_fills = 0;
  int                    e_max_held = 0;
  int                    e_run_beats_max = 0;
  int                    e_waited = 0;
  bit                    e_error_out = 0;
  bit                    e_page_cut = 0;
  bit                    e_shared = 0;
  bit                    set_owned              [ 2];
  int                    set_owner              [ 2];
  bit                    set_release_pending    [ 2];
  longint unsigned       set_release_at         [ 2];
  logic            [1:0] vbar_prev = 2'b00;
  longint unsigned       est_offered_since = 0;
  logic                  est_valid_prev = 1'b0;
  logic                  est_ready_prev = 1'b0;
  longint                total_est_beats = 0;
  // Whether each burst chosen for AR is an estimate burst, from gsic_rd's tag,
  // only to tell an estimate burst from a prior burst of the same beats
  bit                    ar_is_est              [ $];
  longint                total_est_bursts = 0;

  // RREADY for the beats whose room is reserved at issue: y half-beats taken
  // and not yet popped, whether the last beat taken was a 16-antenna H beat
  // with its second column used, and the prior and estimate beats on R in
  // either state
  longint                y_units_taken = 0;
  bit                    split_taken = 0;
  int                    reserved_full = 0;
  int                    reserved_split = 0;
  longint                all_reserved_full = 0;
  longint                all_reserved_split = 0;

  // Totals for the summary
  int                    jobs_done = 0;
  longint                total_res = 0;
  longint                total_bursts = 0;

  function automatic void check(bit ok, string reason);
    if (!ok) fail($sformatf("job %s: %s", job.name, reason));
  endfunction

  // Builds every expectation of a job and the memory it reads
  function automatic void prepare(job_t j);
    bit cut_valid;
    int cut_re;
    int cut_prb;
    job = j;
    h_expect.delete();
    y_expect.delete();
    p_expect.delete();
    p_kept.delete();
    p_issued    = 0;
    p_dropped   = 0;
    p_delivered = 0;
    p_max_held  = 0;
    e_expect.delete();
    e_kept.delete();
    e_issued        = 0;
    e_bursts        = 0;
    e_landed        = 0;
    e_dropped       = 0;
    e_delivered     = 0;
    e_skipped       = 0;
    e_fills         = 0;
    e_max_held      = 0;
    e_run_beats_max = 0;
    e_waited        = 0;
    e_error_out     = 0;
    e_page_cut      = 0;
    e_shared        = 0;
    for (int s = 0; s < 2; s++) begin
      set_owned[s]           = 0;
      set_owner[s]           = -1;
      set_release_pending[s] = 0;
    end
    job_regions.delete();
    memory.beats.delete();
    fill_beats(DESC_AREA, DESC_SLOTS * 64 / BEAT_BYTES);
    desc_errors();

    h_bursts_total  = new[j.prb_count];
    h_bursts_issued = new[j.prb_count];
    h_beats_issued  = new[j.prb_count];
    h_beats_back    = new[j.prb_count];
    h_err_sent      = new[j.prb_count];
    landed          = new[j.prb_count];
    popped_in_prb   = new[j.prb_count];
    written         = new[j.prb_count * 32];

    for (int p = 0; p < j.prb_count; p++) begin
      int issued_before = h_expect.size();
      cut_chunk(h_expect, j, KIND_H, h_address(j, p), h_beats(j), p, 0);
      h_bursts_total[p] = h_expect.size() - issued_before;
      for (int t = 0; t < j.nsym; t++)
      cut_chunk(y_expect, j, KIND_Y, y_chunk_address(j, p, t), y_chunk_bytes(j) / BEAT_BYTES, p,
                (p * j.nsym + t) * (y_chunk_bytes(j) / BEAT_BYTES));
    end
    for (int p = 0; p < j.prb_count; p++) begin
      fill_beats(h_address(j, p), h_beats(j));
      add_region(h_address(j, p), h_beats(j) * BEAT_BYTES);
    end
    for (int t = 0; t < j.nsym; t++) begin
      for (int p = 0; p < j.prb_count; p++) begin
        fill_beats(y_chunk_address(j, p, t), y_chunk_bytes(j) / BEAT_BYTES);
        add_region(y_chunk_address(j, p, t), 64'(y_chunk_bytes(j)));
      end
    end
    e_beats_of_prb  = new[j.prb_count];
    e_taken_of_prb  = new[j.prb_count];
    e_released      = new[j.prb_count];
    e_release_cycle = new[j.prb_count];
    if (j.is_soft) begin
      int last_beat = -1;
      cut_chunk(p_expect, j, KIND_P, j.prior, prior_beats(j), 0, 0);
      fill_beats(j.prior, prior_beats(j));
      add_region(j.prior, longint'(prior_beats(j)) * BEAT_BYTES);
      // Estimate bursts, run by run and PRB by PRB, each run cut into bursts
      // of min(4, beats left in the run, beats to the next 4 KB boundary)
      for (int p = 0; p < j.prb_count; p++) begin
        for (int i = 0; i < est_runs(j); i++) begin
          int first_beat = est_run_first_beat(j, p, i);
          int beats = est_run_last_beat(j, p, i) - first_beat + 1;
          int first_burst = e_expect.size();
          check(first_beat >= 0 && first_beat + beats <= prior_beats(j), $sformatf(
                "reference estimate run %0d of PRB %0d outside the prior stream", i, p));
          cut_chunk(e_expect, j, KIND_E, prior_address(j, first_beat), beats, p, first_beat);
          e_expect[first_burst].run_start = 1;
          e_expect[first_burst].offset = est_run_offset(j, p, i);
          e_expect[first_burst].first_of_prb = (i == 0);
          if (e_expect.size() - first_burst > (beats + 3) / 4) e_page_cut = 1;
          if (first_beat == last_beat) e_shared = 1;
          last_beat = first_beat + beats - 1;
          e_beats_of_prb[p] += beats;
          if (beats > e_run_beats_max) e_run_beats_max = beats;
        end
      end
      if (j.expect_run_beats >= 0)
        check(e_run_beats_max == j.expect_run_beats, $sformatf(
              "longest estimate run %0d beats, the case is built for %0d",
              e_run_beats_max,
              j.expect_run_beats
              ));
      if (j.est_page_check) check(e_page_cut, "no estimate run is cut at a 4 KB boundary");
      if (j.est_shared_check) check(e_shared, "no two estimate runs share a beat");
    end
    memory.regions = desc_regions;
    foreach (job_regions[r]) memory.regions.push_back(job_regions[r]);

    if (j.h_err_prb >= 0)
      add_error(h_address(j, j.h_err_prb) + j.h_err_beat * BEAT_BYTES, RESP_SLVERR);
    if (j.y_err_re >= 0)
      add_error(re_address(j, j.y_err_re) + ((j.ant == 64) ? j.y_err_half * BEAT_BYTES : 0),
                RESP_DECERR);
    if (j.is_soft && j.prior_err_beat >= 0)
      add_error(prior_address(j, j.prior_err_beat), RESP_SLVERR);
    if (j.is_soft && j.est_err_prb >= 0)
      add_error(prior_address(j, est_error_beat(j)), RESP_SLVERR);
    expected_cut(j, cut_valid, cut_re, cut_prb);
    // The worked examples of the interface specification
    if (j.expect_cut_re >= 0)
      check(cut_valid && cut_re == j.expect_cut_re && cut_prb == j.expect_cut_prb, $sformatf(
            "reference cut %0d at PRB %0d, the specification's example has %0d at PRB %0d",
            cut_re,
            cut_prb,
            j.expect_cut_re,
            j.expect_cut_prb
            ));
    want_cut_valid     = cut_valid;
    want_cut_re        = cut_re;
    want_cut_prb       = cut_prb;
    want_res           = cut_valid ? cut_re : j.prb_count * prb_res(j);

    fills              = 0;
    lands              = 0;
    bank_busy[0]       = 0;
    bank_busy[1]       = 0;
    free_pending[0]    = 0;
    free_pending[1]    = 0;
    tb_cut_valid       = 0;
    re_popped          = 0;
    units_issued       = 0;
    units_popped       = 0;
    y_units_taken      = 0;
    reserved_full      = 0;
    reserved_split     = 0;
    window_max         = 0;
    pace               = 0;
    rate_state         = j.rate_check ? 1 : 0;
    rate_pops          = 0;
    rate_count         = 0;
    rd_done_seen       = 0;
    h_idle_run         = 0;
    starved            = 0;
    wanted             = 0;
    job_cut_short      = 0;
    job_y_short        = 0;
    cut_lowered        = 0;
    desc_rate          = j.desc_rate;
    u_mem.rd_latency   = j.latency;
    u_mem.backpressure = j.backpressure;

    cfg_ant        <= (j.ant == 16) ? 2'd0 : (j.ant == 32) ? 2'd1 : 2'd2;
    cfg_layers     <= 5'(j.layers);
    cfg_prb_first  <= 9'(j.prb_first);
    cfg_prb_count  <= 9'(j.prb_count);
    cfg_nsym       <= 4'(j.nsym);
    cfg_y_addr     <= AXI_ADDR_W'(j.y);
    cfg_y_stride   <= 32'(j.y_stride);
    cfg_h_addr     <= AXI_ADDR_W'(j.h);
    cfg_h_stride   <= 32'(j.h_stride);
    cfg_rd_lead    <= 16'(j.lead);
    cfg_op         <= j.is_soft ? OP_SOFT : 4'(j.prb_first % 2);
    cfg_prior_addr <= j.is_soft ? AXI_ADDR_W'(j.prior) : '0;
    for (int l = 0; l < 16; l++) cfg_qam[2*l+:2] <= 2'(j.qam[l]);
    if (j.is_soft) soft_jobs++;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors and stand-ins, all sampled at the clock edge

  function automatic bit burst_matches(rd_burst_t burst);
    return m_axi_araddr == AXI_ADDR_W'(burst.addr) && m_axi_arlen == 8'(burst.beats - 1);
  endfunction

  // The start of a y burst with fewer beats, once a cut is set
  function automatic bit short_of(rd_burst_t burst);
    return tb_cut_valid && m_axi_araddr == AXI_ADDR_W'(burst.addr) &&
        int'(m_axi_arlen) + 1 < burst.beats;
  endfunction

  function automatic void on_ar();
    rd_burst_t burst;
    longint    waiting;
    bit        fits;
    bit        labeled_est;
    bit        as_prior;
    bit        as_est;
    bit        as_y;
    int        last_re;
    check(ar_is_est.size() != 0, "AR with no burst chosen");
    labeled_est = (ar_is_est.size() != 0) ? ar_is_est.pop_front() : 1'b0;
    as_prior = p_expect.size() != 0 && burst_matches(p_expect[0]);
    as_est = e_expect.size() != 0 && burst_matches(e_expect[0]);
    as_y = y_expect.size() != 0 && (burst_matches(y_expect[0]) || short_of(y_expect[0]));
    check(out_all < MAX_OUTSTANDING, "a 17th burst was issued");
    check(m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000, $sformatf(
          "AR at %h with ARCACHE %b ARPROT %b", m_axi_araddr, m_axi_arcache, m_axi_arprot));
    if (desc_ar_expect.size() != 0 && m_axi_arlen == 0 &&
        m_axi_araddr == AXI_ADDR_W'(desc_ar_expect[0] & ~(64'(BEAT_BYTES) - 1))) begin
      check(!labeled_est, "descriptor fetch tagged as an estimate burst");
      burst.kind  = KIND_DESC;
      burst.addr  = desc_ar_expect.pop_front();
      burst.beats = 1;
      in_flight.push_back(burst);
      out_all++;
      return;
    end
    check(job_running, $sformatf("AR at %h outside a job", m_axi_araddr));
    check(!rd_done_seen, $sformatf("AR at %h after rd_done", m_axi_araddr));
    if (h_expect.size() != 0 && burst_matches(h_expect[0])) begin
      burst = h_expect.pop_front();
      if (burst.first_of_prb)
        check(fills == burst.prb + 1, $sformatf(
              "first H burst of PRB %0d without its fill start", burst.prb));
      h_bursts_issued[burst.prb]++;
      h_beats_issued[burst.prb] += burst.beats;
    end else if (as_y) begin
      burst = y_expect.pop_front();
      if (!burst_matches(burst)) begin
        // Shortened at the cut: it may leave out only beats wholly past it,
        // and the rest of the burst is never read
        rd_burst_t rest = burst;
        int        kept = y_beats_before(job, burst, tb_cut_re);
        burst.beats = int'(m_axi_arlen) + 1;
        check(burst.beats >= kept, $sformatf(
              "y at %h cut to %0d beats, %0d of its beats hold REs before the cut at RE %0d",
              burst.addr,
              burst.beats,
              kept,
              tb_cut_re
              ));
        rest.addr = wrap(burst.addr + longint'(burst.beats) * BEAT_BYTES);
        rest.beats = rest.beats - burst.beats;
        rest.first_beat = burst.first_beat + burst.beats;
        rest.first_re = beat_first_re(job, rest.first_beat);
        y_expect.push_front(rest);
        if (ar_rise > tb_cut_cycle + CUT_SLACK) begin
          y_short++;
          job_y_short++;
        end
      end
      // No beat at or past the cut once the error beat has had its slack
      last_re = beat_first_re(job, burst.first_beat + burst.beats - 1);
      if (tb_cut_valid && ar_rise > tb_cut_cycle + CUT_SLACK)
        check(last_re < tb_cut_re, $sformatf(
              "y at %h of %0d beats issued %0d cycles after the cut at RE %0d, its last beat starts at RE %0d",
              burst.addr,
              burst.beats,
              ar_rise - tb_cut_cycle,
              tb_cut_re,
              last_re
              ));
      check(h_bursts_issued[burst.prb] == h_bursts_total[burst.prb], $sformatf(
            "y of PRB %0d issued before all of its H", burst.prb));
      waiting = units_issued - units_popped;
      fits = waiting + 2 * burst.beats <= longint'(window_units(job));
      check(fits || waiting < longint'(re_units(job.ant)), $sformatf(
            "y at %h issued past the window with %0d half-beats waiting", burst.addr, waiting));
      units_issued += 2 * burst.beats;
      if (job.is_soft) begin
        // Order rule: every prior beat of the burst's last RE is issued, or the
        // prior stream has reached the cut
        int f = prior_first_re(job, p_issued);
        check(f > burst_last_re(job, burst) || (tb_cut_valid && f >= tb_cut_re), $sformatf(
              "y at %h (last RE %0d) issued with %0d prior beats issued (F %0d)",
              burst.addr,
              burst_last_re(
                  job, burst
              ),
              p_issued,
              f
              ));
        total_order_checks++;
      end
    end else if (as_est && (labeled_est || !as_prior)) begin
      // Estimate bursts go in run order, PRB by PRB, each PRB in the vbar set
      // it took, and only into free room of the 4-beat buffer
      burst = e_expect.pop_front();
      if (burst.first_of_prb)
        check(e_fills == burst.prb + 1, $sformatf(
              "first estimate burst of PRB %0d without its vbar set taken", burst.prb));
      check(set_owned[burst.prb%2] && set_owner[burst.prb%2] == burst.prb, $sformatf(
            "estimate burst of PRB %0d while its vbar set %0d is not taken for it",
            burst.prb,
            burst.prb % 2
            ));
      check(e_issued - e_delivered - e_dropped + burst.beats <= EST_SLOTS, $sformatf(
            "estimate burst at %h of %0d beats issued with %0d beats reserved or held",
            burst.addr,
            burst.beats,
            e_issued - e_delivered - e_dropped
            ));
      if (holds_est_error(burst)) e_error_out = 1;
      e_issued += burst.beats;
      e_bursts++;
      total_est_bursts++;
    end else if (p_expect.size() != 0 && burst_matches(p_expect[0])) begin
      burst = p_expect.pop_front();
      check(p_issued - p_delivered - p_dropped + burst.beats <= PRIOR_SLOTS, $sformatf(
            "prior burst at %h issued with %0d beats reserved or held",
            burst.addr,
            p_issued - p_delivered - p_dropped
            ));
      p_issued += burst.beats;
    end else begin
      fail($sformatf(
           "job %s: unexpected AR address %h ARLEN %0d (next H %h, next y %h, next prior %h, next estimate %h)",
           job.name,
           m_axi_araddr,
           m_axi_arlen,
           h_expect.size() != 0 ? h_expect[0].addr : 0,
           y_expect.size() != 0 ? y_expect[0].addr : 0,
           p_expect.size() != 0 ? p_expect[0].addr : 0,
           e_expect.size() != 0 ? e_expect[0].addr : 0
           ));
    end
    check(labeled_est == (burst.kind == KIND_E), $sformatf(
          "AR at %h taken as kind %0d, tagged %0s an estimate burst",
          m_axi_araddr,
          burst.kind,
          labeled_est ? "as" : "not as"
          ));
    if (tb_cut_valid && burst.first_re >= tb_cut_re)
      check(
          ar_rise <= tb_cut_cycle + CUT_SLACK, $sformatf(
          "AR at %h (RE %0d) issued past the cut at RE %0d", m_axi_araddr, burst.first_re, tb_cut_re
          ));
    in_flight.push_back(burst);
    out_all++;
    out_job++;
    total_bursts++;
  endfunction

  function automatic void on_r();
    rd_burst_t burst;
    bit        err;
    int        candidate = -1;
    check(in_flight.size() != 0, "R beat with no burst outstanding");
    burst = in_flight[0];
    err   = (m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR);
    check(m_axi_rlast == (r_beat == burst.beats - 1), "RLAST out of place");
    case (burst.kind)
      KIND_DESC: begin
        desc_rsp_t rsp;
        rsp.addr = burst.addr;
        rsp.err  = err;
        desc_rsp_expect.push_back(rsp);
      end
      KIND_H: begin
        h_beats_back[burst.prb]++;
        if (err) begin
          h_err_sent[burst.prb] = 1;
          candidate = burst.prb * prb_res(job);
        end
      end
      KIND_P: begin
        if (err) candidate = prior_first_re(job, burst.first_beat + r_beat);
      end
      KIND_E: begin
        if (err) candidate = burst.first_re;
      end
      default: begin
        if (err) candidate = beat_first_re(job, burst.first_beat + r_beat);
      end
    endcase
    if (candidate >= 0 && !flush && (!tb_cut_valid || candidate < tb_cut_re)) begin
      if (tb_cut_valid) cut_lowered++;
      tb_cut_valid = 1;
      tb_cut_re    = candidate;
      tb_cut_cycle = cycle;
    end
    // An estimate beat is kept unless it is an error beat or its PRB starts at
    // or past the cut
    if (burst.kind == KIND_E) begin
      if (!flush && !err && !(tb_cut_valid && burst.first_re >= tb_cut_re)) begin
        est_beat_t beat;
        beat.beat   = burst.first_beat + r_beat;
        beat.prb    = burst.prb;
        beat.prb_re = burst.first_re;
        beat.first  = burst.run_start && r_beat == 0;
        beat.offset = beat.first ? burst.offset : 0;
        e_kept.push_back(beat);
      end else begin
        e_dropped++;
      end
      e_landed++;
      total_est_beats++;
    end
    // A prior beat is kept unless it is an error beat or starts at or past the cut
    if (burst.kind == KIND_P) begin
      int index = burst.first_beat + r_beat;
      if (!flush && !err && !(tb_cut_valid && prior_first_re(job, index) >= tb_cut_re))
        p_kept.push_back(index);
      else p_dropped++;
      total_prior_beats++;
    end
    if (burst.kind == KIND_Y) y_units_taken += 2;
    split_taken = burst.kind == KIND_H && job.ant == 16 &&
        2 * (burst.first_beat + r_beat) + 1 < job.layers;
    r_beat++;
    if (r_beat == burst.beats) begin
      void'(in_flight.pop_front());
      r_beat = 0;
      out_all--;
      if (burst.kind != KIND_DESC) out_job--;
    end
  endfunction

  function automatic void on_desc_rsp();
    desc_rsp_t rsp;
    check(desc_rsp_expect.size() != 0, "descriptor response without a request");
    rsp = desc_rsp_expect.pop_front();
    desc_responses++;
    if (rsp.err) desc_errors_seen++;
    check(desc_rsp_err == rsp.err, $sformatf(
          "descriptor at %h: error flag %0d, expected %0d", rsp.addr, desc_rsp_err, rsp.err));
    if (!rsp.err) begin
      for (int w = 0; w < 16; w++)
      check(desc_rsp_data[32*w+:32] == pattern_word(rsp.addr + 4 * w), $sformatf(
            "descriptor at %h: word %0d wrong", rsp.addr, w));
    end
  endfunction

  function automatic void on_pb();
    int              index;
    longint unsigned address;
    check(job.is_soft && !flush, "prior beat delivered outside a SOFT job");
    check(p_kept.size() != 0, "prior beat delivered that was never kept");
    if (p_kept.size() == 0) return;
    index   = p_kept.pop_front();
    address = prior_address(job, index);
    for (int w = 0; w < 32; w++)
    check(pb_data[32*w+:32] == pattern_word(address + 4 * w), $sformatf(
          "prior beat %0d word %0d: %h, expected %h",
          index,
          w,
          pb_data[32*w+:32],
          pattern_word(
              address + 4 * w
          )
          ));
    p_delivered++;
  endfunction

  function automatic bit est_past_cut(est_beat_t beat);
    return tb_cut_valid && beat.prb_re >= tb_cut_re;
  endfunction

  // A beat of a PRB at or past the cut may leave the buffer without being
  // offered, so such beats are skipped. One may still be taken if it was on
  // offer before the cut reached the buffer.
  function automatic bit est_on_port(est_beat_t beat);
    bit same_data = est_data == pattern_beat(prior_address(job, beat.beat));
    return same_data && est_first == beat.first && int'(est_offset) == beat.offset;
  endfunction

  function automatic void on_est();
    est_beat_t       beat;
    longint unsigned address;
    bit              skip;
    check(job.is_soft && !flush, "estimate beat delivered outside a SOFT job");
    skip = e_kept.size() > 1 && est_past_cut(e_kept[0]) && !est_on_port(e_kept[0]);
    while (skip) begin
      void'(e_kept.pop_front());
      e_skipped++;
      skip = e_kept.size() > 1 && est_past_cut(e_kept[0]) && !est_on_port(e_kept[0]);
    end
    check(e_kept.size() != 0, "estimate beat delivered that was never kept");
    if (e_kept.size() == 0) return;
    beat    = e_kept.pop_front();
    address = prior_address(job, beat.beat);
    if (est_past_cut(beat))
      check(est_offered_since <= tb_cut_cycle + CUT_SLACK, $sformatf(
            "estimate beat %0d of PRB %0d first offered %0d cycles after the cut at RE %0d",
            beat.beat,
            beat.prb,
            est_offered_since - tb_cut_cycle,
            tb_cut_re
            ));
    for (int w = 0; w < 32; w++)
    check(est_data[32*w+:32] == pattern_word(address + 4 * w), $sformatf(
          "estimate beat %0d of PRB %0d word %0d: %h, expected %h",
          beat.beat,
          beat.prb,
          w,
          est_data[32*w+:32],
          pattern_word(
              address + 4 * w
          )
          ));
    check(est_first == beat.first && int'(est_offset) == beat.offset, $sformatf(
          "estimate beat %0d of PRB %0d: first %0d offset %0d, expected %0d and %0d",
          beat.beat,
          beat.prb,
          est_first,
          est_offset,
          beat.first,
          beat.offset
          ));
    e_delivered++;
    e_taken_of_prb[beat.prb]++;
  endfunction

  // gsic_rd takes vbar set p mod 2 for PRB p, only while sched shows it free
  function automatic void on_est_fill();
    int prb = e_fills;
    check(prb < job.prb_count, "vbar set taken past the last PRB");
    check(est_fill_set == prb[0], $sformatf("PRB %0d took vbar set %0d", prb, est_fill_set));
    check(vbar_prev[est_fill_set], $sformatf("vbar set %0d taken while not free", est_fill_set));
    check(!set_owned[est_fill_set], $sformatf(
          "vbar set %0d taken for PRB %0d before PRB %0d released it",
          est_fill_set,
          prb,
          set_owner[est_fill_set]
          ));
    if (tb_cut_valid && prb * prb_res(job) >= tb_cut_re)
      check(cycle <= tb_cut_cycle + CUT_SLACK, $sformatf(
            "estimate of PRB %0d started past the cut", prb));
    if (prb >= 2 && cycle <= e_release_cycle[prb-2] + 8) e_waited++;
    set_owned[est_fill_set] = 1;
    set_owner[est_fill_set] = prb;
    e_fills++;
  endfunction

  // Estimate beats that gsic_soft still needs: those of PRBs before the cut
  function automatic bit est_owed();
    foreach (e_kept[i]) if (!est_past_cut(e_kept[i])) return 1;
    return 0;
  endfunction

  function automatic void on_fill_start();
    int prb = fills;
    check(prb < job.prb_count, "fill start past the last PRB");
    check(h_fill_bank == prb[0], $sformatf("PRB %0d filled into bank %0d", prb, h_fill_bank));
    check(free_prev[h_fill_bank], $sformatf("bank %0d filled while not free", h_fill_bank));
    check(!bank_busy[h_fill_bank], $sformatf("bank %0d filled before it landed", h_fill_bank));
    if (tb_cut_valid && prb * prb_res(job) >= tb_cut_re)
      check(cycle <= tb_cut_cycle + CUT_SLACK, $sformatf("H of PRB %0d started past the cut", prb));
    bank_prb[h_fill_bank]  = prb;
    bank_busy[h_fill_bank] = 1;
    fills++;
  endfunction

  function automatic void on_h_write();
    int              prb = bank_prb[h_wr_bank];
    int              words = (job.ant == 16) ? 16 : 32;
    longint unsigned address;
    check(bank_busy[h_wr_bank], $sformatf("H write to bank %0d with no fill", h_wr_bank));
    check(int'(h_wr_col) < job.layers, $sformatf(
          "H write to column %0d of %0d", h_wr_col, job.layers));
    check(job.ant == 64 || !h_wr_seg, "H write to segment 1 below 64 antennas");
    if (tb_cut_valid && prb * prb_res(job) >= tb_cut_re)
      check(cycle <= tb_cut_cycle + CUT_SLACK, $sformatf("H of PRB %0d written past the cut", prb));
    address = h_address(job, prb) + longint'(h_wr_col) * job.ant * 4 +
        (h_wr_seg ? 64'(BEAT_BYTES) : 64'd0);
    for (int w = 0; w < 32; w++) begin
      logic [31:0] want = (w < words) ? pattern_word(address + 4 * w) : 32'd0;
      check(h_wr_data[32*w+:32] == want, $sformatf(
            "H of PRB %0d column %0d segment %0d word %0d: %h, expected %h",
            prb,
            h_wr_col,
            h_wr_seg,
            w,
            h_wr_data[32*w+:32],
            want
            ));
    end
    check(!written[prb*32+h_wr_col*2+h_wr_seg], $sformatf(
          "H of PRB %0d column %0d segment %0d written twice", prb, h_wr_col, h_wr_seg));
    written[prb*32+h_wr_col*2+h_wr_seg] = 1;
  endfunction

  function automatic void on_h_land();
    int prb = bank_prb[h_land_bank];
    check(bank_busy[h_land_bank], $sformatf("land of bank %0d with no fill", h_land_bank));
    check(prb == lands, $sformatf("PRB %0d landed out of order", prb));
    check(h_beats_back[prb] == h_beats_issued[prb], $sformatf(
          "PRB %0d landed with %0d of %0d beats back", prb, h_beats_back[prb], h_beats_issued[prb]
          ));
    check(h_land_err == h_err_sent[prb], $sformatf(
          "PRB %0d landed with error flag %0d, expected %0d", prb, h_land_err, h_err_sent[prb]));
    if (!h_err_sent[prb] && prb * prb_res(job) < want_res) begin
      for (int c = 0; c < job.layers; c++) begin
        check(written[prb*32+c*2], $sformatf("PRB %0d landed without column %0d", prb, c));
        if (job.ant == 64)
          check(written[prb*32+c*2+1], $sformatf(
                "PRB %0d landed without column %0d segment 1", prb, c));
      end
    end
    if (h_bursts_issued[prb] < h_bursts_total[prb]) begin
      cut_short++;
      job_cut_short++;
    end
    landed[prb]            = 1;
    bank_busy[h_land_bank] = 0;
    lands++;
  endfunction

  function automatic void on_y_pop();
    int              re = re_popped;
    int              prb = re / prb_res(job);
    longint unsigned address = re_address(job, re);
    check(re < want_res, $sformatf("RE %0d delivered, only %0d expected", re, want_res));
    check(landed[prb], $sformatf("RE %0d taken before H of PRB %0d landed", re, prb));
    for (int w = 0; w < NUM_ANT; w++) begin
      logic [31:0] want = (w < job.ant) ? pattern_word(address + 4 * w) : 32'd0;
      check(y_data[32*w+:32] == want, $sformatf(
            "RE %0d antenna %0d: %h, expected %h", re, w, y_data[32*w+:32], want));
    end
    re_popped++;
    total_res++;
    popped_in_prb[prb]++;
    units_popped += longint'(re_units(job.ant));
    pace = job.layers - 1;
    // The array is done with a bank once every RE of its PRB has gone by
    if (popped_in_prb[prb] == prb_res(job)) begin
      free_pending[prb%2] = 1;
      free_at[prb%2]      = cycle + longint'($urandom_range(0, 12));
    end
  endfunction

  // Cycles in which H of the next PRB could go but the AR channel sits idle
  function automatic void watch_h_eager();
    int next_prb;
    bit eligible = 0;
    if (job_running && !flush && h_expect.size() != 0) begin
      next_prb = h_expect[0].prb;
      eligible = h_expect[0].first_of_prb && free_prev[next_prb%2] && !bank_busy[next_prb%2] &&
          cycle > job_start_cycle + 24 && !(tb_cut_valid && h_expect[0].first_re >= tb_cut_re) &&
          (next_prb == 0 || h_bursts_issued[next_prb-1] == h_bursts_total[next_prb-1]) &&
          !desc_req_valid && !m_axi_arvalid && out_all < MAX_OUTSTANDING - 1;
    end
    h_idle_run = eligible ? h_idle_run + 1 : 0;
    check(h_idle_run <= H_EAGER_LIMIT, $sformatf(
          "H of PRB %0d held back while its bank was free", next_prb));
  endfunction

  // The memory and array models keep their state in blocking updates, read
  // back within the same edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    logic  [1:0] bank_free_next;
    logic  [1:0] vbar_free_next;
    string       kind_name;
    string       after;
    bank_free_next = h_bank_free;
    vbar_free_next = vbar_free;
    if (!rst_n) begin
      check(
          !m_axi_arvalid && !m_axi_rready && !desc_req_ready && !desc_rsp_valid &&
            !h_fill_start && !h_wr_valid && !h_land_valid && !y_valid && !est_valid &&
            !est_fill_start,
          "a valid or ready output is high in reset");
      vbar_free_next = 2'b00;
      est_ready <= 1'b0;
      est_valid_prev = 1'b0;
      ar_valid_prev <= 1'b0;
      ar_ready_prev <= 1'b0;
      y_ready       <= 1'b0;
      r_stall_run = 0;
      // A request may wait through reset and must be taken in the first cycle after it
      desc_req_valid <= desc_in_reset;
      desc_req_addr  <= AXI_ADDR_W'(DESC_AREA + 2 * 64);
      bank_free_next = 2'b11;
    end else begin
      if (m_axi_arvalid && (!ar_valid_prev || ar_ready_prev)) begin
        ar_rise = cycle;
        check(!(flush && cycle > flush_first), $sformatf("AR at %h rose during flush", m_axi_araddr
              ));
      end

      // H banks, with sched's bank-free handshake
      if (flush) check(!y_valid && !y_cut, "y offered or ended during flush");
      // The y stream ends exactly where the REs before the cut are gone
      if (job_running && cycle > job_start_cycle && !flush)
        check(
            y_cut == (rd_cut_valid && re_popped >= int'(rd_cut_re)), $sformatf(
            "y_cut %0d after %0d REs, cut %0d at RE %0d", y_cut, re_popped, rd_cut_valid, rd_cut_re
            ));
      // sched frees both vbar sets when a SOFT job starts, and shows none free
      // in other jobs
      if (job_start) vbar_free_next = job.is_soft ? 2'b11 : 2'b00;
      if (flush && cycle > flush_first) begin
        // Only outputs chosen in the cycle before flush rose may still show
        check(!h_fill_start && !h_wr_valid && !h_land_valid, "H traffic during flush");
        check(!est_fill_start, "vbar set taken during flush");
      end else if (job_running) begin
        if (h_fill_start) begin
          on_fill_start();
          bank_free_next[h_fill_bank] = 1'b0;
        end
        if (est_fill_start) begin
          check(job.is_soft, "vbar set taken in a SIC or MMSE job");
          on_est_fill();
          vbar_free_next[est_fill_set] = 1'b0;
        end
        if (h_wr_valid) on_h_write();
        if (h_land_valid) on_h_land();
        watch_h_eager();
      end else begin
        check(!h_fill_start && !h_land_valid && !h_wr_valid && !y_valid && !est_fill_start,
              "traffic outside a job");
        bank_free_next = 2'b11;
      end

      // Address and data channels. A descriptor, prior or estimate beat had
      // its room reserved at issue and must be taken in the first cycle it is
      // on R, whatever the beats before it are waiting for.
      if (m_axi_rvalid && in_flight.size() != 0 && in_flight[0].kind != KIND_Y &&
          in_flight[0].kind != KIND_H) begin
        kind_name = "descriptor";
        after = "";
        if (split_taken) after = ", right after a two-column H beat";
        if (in_flight[0].kind != KIND_DESC) begin
          kind_name = "estimate";
          if (in_flight[0].kind == KIND_P) kind_name = "prior";
          if (y_units_taken - units_popped >= 2 * Y_LANDING_BEATS) reserved_full++;
          if (split_taken) reserved_split++;
        end
        check(m_axi_rready, $sformatf(
              "RREADY low for beat %0d of the %s burst at %h, with %0d y beats held%s",
              r_beat,
              kind_name,
              in_flight[0].addr,
              (y_units_taken - units_popped) / 2,
              after
              ));
      end
      if (m_axi_arvalid && m_axi_arready) on_ar();
      if (m_axi_rvalid && m_axi_rready) on_r();
      else split_taken = 0;
      r_stall_run = (m_axi_rvalid && !m_axi_rready) ? r_stall_run + 1 : 0;

      // Descriptor requests, held until taken
      check(!(flush && desc_req_ready), "descriptor request accepted during flush");
      if (desc_req_valid && desc_req_ready) begin
        desc_ar_expect.push_back(64'(desc_req_addr));
        desc_requests++;
        desc_req_valid <= 1'b0;
      end else if (!desc_req_valid && desc_enable &&
                   desc_ar_expect.size() + desc_rsp_expect.size() < 2 &&
                   $urandom_range(
              0, 99
          ) < desc_rate) begin
        desc_req_valid <= 1'b1;
        desc_req_addr  <= AXI_ADDR_W'(DESC_AREA + longint'($urandom_range(0, DESC_SLOTS - 1)) * 64);
      end
      if (desc_rsp_valid) on_desc_rsp();

      // Prior beats: taken on pb, never more than the buffer reserved or held,
      // and nothing at all outside a SOFT job
      if (pb_valid && pb_ready) on_pb();
      if (flush) check(!pb_valid, "prior beat offered during flush");
      if (job_running && !job.is_soft && cycle > job_start_cycle)
        check(!pb_valid, "prior beat offered in a SIC or MMSE job");
      if (job.is_soft) begin
        int held;
        held = p_issued - p_delivered - p_dropped;
        check(held <= PRIOR_SLOTS, $sformatf("%0d prior beats reserved or held", held));
        if (held > p_max_held) p_max_held = held;
      end

      // Estimate beats: taken on est in order, with the buffer's 4 slots as
      // the bound on beats issued and not yet taken or dropped
      if (est_valid && !(est_valid_prev && !est_ready_prev)) est_offered_since = cycle;
      if (est_valid && est_ready) on_est();
      est_valid_prev = est_valid;
      est_ready_prev = est_ready;
      if (flush) check(!est_valid, "estimate beat offered during flush");
      if (job_running && !job.is_soft && cycle > job_start_cycle)
        check(!est_valid, "estimate beat offered in a SIC or MMSE job");
      if (job.is_soft) begin
        int held;
        held = e_issued - e_delivered - e_dropped;
        check(held <= EST_SLOTS, $sformatf("%0d estimate beats reserved or held", held));
        if (held > e_max_held) e_max_held = held;
      end
      if (job_running && !flush && job.is_soft) begin
        // sched releases a vbar set after the placement pass of its PRB,
        // which needs the PRB's estimate and its H
        for (int b = 0; b < 2; b++) begin
          if (set_owned[b] && !set_release_pending[b]) begin
            int owner;
            owner = set_owner[b];
            if (e_taken_of_prb[owner] == e_beats_of_prb[owner] && landed[owner]) begin
              set_release_pending[b] = 1;
              set_release_at[b] = cycle +
                  longint'($urandom_range(job.vbar_delay_min, job.vbar_delay_max));
            end
          end
          if (set_release_pending[b] && cycle >= set_release_at[b]) begin
            set_release_pending[b] = 0;
            set_owned[b] = 0;
            e_released[set_owner[b]] = 1;
            e_release_cycle[set_owner[b]] = cycle;
            vbar_free_next[b] = 1'b1;
          end
        end
        if (job.est_park) est_ready <= e_kept.size() != 0 && e_kept[0].prb == 0;
        else if (job.est_hold_error && e_error_out && !tb_cut_valid) est_ready <= 1'b0;
        else est_ready <= $urandom_range(0, 99) >= job.est_stall;
      end else begin
        est_ready <= !job.is_soft && $urandom_range(0, 1) == 1;
      end
      if (job_running && !flush && job.is_soft) begin
        // gsic_soft holds the beat in use and the next one
        int used;
        bit room;
        used = int'(longint'(re_popped) * longint'(prior_re_bytes(job)) / longint'(BEAT_BYTES));
        room = job.pb_greedy || (p_delivered - used < 2);
        pb_ready <= room && ($urandom_range(0, 99) >= job.pb_stall);
      end else begin
        pb_ready <= !job.is_soft && $urandom_range(0, 1) == 1;
      end

      // y consumer: one RE per `layers` cycles, random stalls, never before H landed
      if (job_running && !flush && y_ready && re_popped > 0 && re_popped < want_res) begin
        wanted++;
        if (!y_valid) starved++;
      end
      if (y_valid && y_ready) begin
        check(job_running && !flush, "y taken outside a job");
        on_y_pop();
        if (rate_state == 2) rate_pops++;
      end
      if (units_issued - units_popped > window_max) window_max = units_issued - units_popped;
      if (job_running && !flush) begin
        int next_prb;
        bit h_ok;
        next_prb = re_popped / prb_res(job);
        h_ok     = next_prb < job.prb_count && landed[next_prb];
        // The array takes an RE only with the soft symbols of its layers, and
        // only once its PRB's filter, built from the estimate, is placed
        if (job.is_soft)
          h_ok = h_ok && p_delivered >= prior_beats_for(job, re_popped) && e_released[next_prb];
        for (int b = 0; b < 2; b++) begin
          if (free_pending[b] && cycle >= free_at[b]) begin
            free_pending[b]   = 0;
            bank_free_next[b] = 1'b1;
          end
        end
        case (rate_state)
          1: begin
            // Hold off until R has stalled on a full landing FIFO, then take every cycle
            if (r_stall_run >= RATE_STALL) rate_state = 2;
            y_ready <= (rate_state == 2) && h_ok;
          end
          2: begin
            y_ready <= h_ok;
            rate_count++;
            if (rate_count == RATE_CYCLES) begin
              check(rate_pops >= ((job.ant == 64) ? RATE_CYCLES / 2 : RATE_CYCLES), $sformatf(
                    "only %0d REs left the full FIFO in %0d cycles", rate_pops, RATE_CYCLES));
              $display("[%0d] job %s: %0d REs in %0d cycles from a full landing FIFO", cycle,
                       job.name, rate_pops, RATE_CYCLES);
              rate_state = 0;
            end
          end
          default: begin
            if (pace > 0) begin
              pace--;
              y_ready <= 1'b0;
            end else begin
              y_ready <= h_ok && ($urandom_range(0, 99) >= job.stall);
            end
          end
        endcase
        if ($urandom_range(0, 99) < 2)
          u_mem.rd_latency = job.latency + $urandom_range(0, 2 * job.jitter) - job.jitter;
      end else begin
        y_ready <= 1'b0;
      end

      if (rd_done && job_running && !flush && !rd_done_seen && cycle > job_start_cycle) begin
        rd_done_seen = 1;
        check(out_job == 0, $sformatf("rd_done with %0d bursts of the job outstanding", out_job));
        check(lands == fills, "rd_done before every H landed");
        foreach (h_expect[i])
        check(tb_cut_valid && h_expect[i].first_re >= tb_cut_re, $sformatf(
              "rd_done with H of PRB %0d never read", h_expect[i].prb));
        foreach (p_expect[i])
        check(tb_cut_valid && p_expect[i].first_re >= tb_cut_re, $sformatf(
              "rd_done with prior at %h never read", p_expect[i].addr));
        foreach (y_expect[i])
        check(tb_cut_valid && y_expect[i].first_re >= tb_cut_re, $sformatf(
              "rd_done with y at %h never read", y_expect[i].addr));
        foreach (e_expect[i])
        check(tb_cut_valid && e_expect[i].first_re >= tb_cut_re, $sformatf(
              "rd_done with the estimate of PRB %0d at %h never read",
              e_expect[i].prb,
              e_expect[i].addr
              ));
      end
      if (rd_idle) begin
        check(out_all == 0 && !m_axi_arvalid, "rd_idle with a burst outstanding");
      end

      ar_valid_prev <= m_axi_arvalid;
      ar_ready_prev <= m_axi_arready;
    end
    if (!rst_n) ar_is_est.delete();
    else if (dut.tag_push) ar_is_est.push_back(dut.tag_push_e);
    free_prev = h_bank_free;
    h_bank_free <= bank_free_next;
    vbar_prev = vbar_free;
    vbar_free <= vbar_free_next;
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Job sequencing

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_job(job_t j);
    prepare(j);
    job_start <= 1'b1;
    job_running     = 1;
    job_start_cycle = cycle + 1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  task automatic finish_job();
    longint unsigned limit = cycle + JOB_LIMIT;
    int window = window_units(job);
    int window_limit = window_bound(job);
    while (!(rd_done_seen && re_popped == want_res && lands == fills && out_job == 0 &&
             !(job.is_soft && job.pb_greedy && p_kept.size() != 0) &&
             !(job.is_soft && est_owed()))) begin
      @(posedge clk);
      check(cycle < limit, $sformatf(
            "no end after %0d cycles (rd_done %0d, %0d of %0d REs, %0d of %0d lands)",
            JOB_LIMIT,
            rd_done_seen,
            re_popped,
            want_res,
            lands,
            fills
            ));
    end
    // Nothing more may come out
    repeat (40) begin
      @(posedge clk);
      check(!y_valid, "y offered after the last RE");
      check(y_cut == want_cut_valid, $sformatf(
            "y_cut %0d after the last RE, expected %0d", y_cut, want_cut_valid));
    end
    check(rd_done, "rd_done fell before the next job");
    check(rd_cut_valid == want_cut_valid, $sformatf(
          "rd_cut_valid %0d, expected %0d", rd_cut_valid, want_cut_valid));
    if (want_cut_valid) begin
      check(int'(rd_cut_re) == want_cut_re, $sformatf(
            "rd_cut_re %0d, expected %0d", rd_cut_re, want_cut_re));
      check(int'(rd_cut_prb) == want_cut_prb, $sformatf(
            "rd_cut_prb %0d, expected %0d", rd_cut_prb, want_cut_prb));
    end
    check(window_max <= longint'(window_limit), $sformatf(
          "y window reached %0d half-beats, limit %0d", window_max, window_limit));
    if (job.window_check)
      check(window_max + 6 >= longint'(window), $sformatf(
            "y window only reached %0d half-beats of %0d", window_max, window));
    if (job.cut_short_check) check(job_cut_short > 0, "no H fill was cut short by the cut");
    if (job.y_short_check) check(job_y_short > 0, "no y burst was shortened at the cut");
    if (job.is_soft) begin
      int before_cut = 0;
      for (int b = 0; b < prior_beats(job); b++)
      if (!want_cut_valid || prior_first_re(job, b) < want_cut_re) before_cut++;
      if (!want_cut_valid) begin
        check(p_expect.size() == 0 && p_issued == prior_beats(job), $sformatf(
              "%0d of %0d prior beats read", p_issued, prior_beats(job)));
      end
      if (job.pb_greedy)
        check(p_delivered >= before_cut, $sformatf(
              "%0d prior beats delivered, %0d lie before the cut", p_delivered, before_cut));
      $display(
          "[%0d] job %s: B %0d, %0d of %0d prior beats read, %0d delivered, %0d dropped, %0d held at most, %0d left",
          cycle, job.name, prior_re_bytes(job), p_issued, prior_beats(job), p_delivered, p_dropped,
          p_max_held, p_kept.size());

      $display(
          "[%0d] job %s: estimate of %0d runs, %0d of %0d bursts read, %0d beats landed, %0d taken, %0d dropped, %0d skipped, %0d held at most, longest run %0d beats, %0d waited for their set",
          cycle, job.name, est_runs(job), e_bursts, e_bursts + e_expect.size(), e_landed,
          e_delivered, e_dropped, e_skipped, e_max_held, e_run_beats_max, e_waited);

      // Every PRB before the cut has its whole estimate taken, and with no
      // cut every estimate burst was read
      for (int p = 0; p < job.prb_count; p++) begin
        if (!want_cut_valid || p * prb_res(job) < want_cut_re)
          check(e_taken_of_prb[p] == e_beats_of_prb[p], $sformatf(
                "%0d of the %0d estimate beats of PRB %0d taken",
                e_taken_of_prb[p],
                e_beats_of_prb[p],
                p
                ));
      end
      if (!want_cut_valid)
        check(e_expect.size() == 0 && e_fills == job.prb_count, $sformatf(
              "%0d estimate bursts never read, %0d vbar sets taken for %0d PRBs",
              e_expect.size(),
              e_fills,
              job.prb_count
              ));
      if (job.est_left_check) check(est_valid, "no estimate beat left on offer at the job's end");
      if (job.vbar_wait_check) check(e_waited > 0, "no estimate waited for its vbar set");
      // Kept beats past the cut that never reached gsic_soft left the buffer
      // unoffered (the one on offer, if any, stays until job_start)
      if (job.est_discard_check)
        check(e_skipped + e_kept.size() > (est_valid ? 1 : 0),
              "no estimate beat past the cut left the buffer unoffered");
    end
    if (job.lowered_check) check(cut_lowered > 0, "the later y error did not lower the cut");
    if (job.behind_full_check)
      check(reserved_full > 0, "no prior or estimate beat came on R behind a full landing FIFO");
    if (job.after_split_check)
      check(reserved_split > 0,
            "no prior or estimate beat came on R right after a two-column H beat");
    if (job.is_soft)
      $display(
          "[%0d] job %s: %0d prior or estimate beats on R behind a full landing FIFO, %0d right after a two-column H beat",
          cycle,
          job.name,
          reserved_full,
          reserved_split
      );
    all_reserved_full += longint'(reserved_full);
    all_reserved_split += longint'(reserved_split);
    if (job.allowance_check)
      check(window_max == longint'(window_limit), $sformatf(
            "y window reached %0d half-beats, allowance %0d", window_max, window_limit));
    if (job.rate_limit_check) begin
      $display("[%0d] job %s: y missing in %0d of %0d cycles the consumer was ready", cycle,
               job.name, starved, wanted);
      check(starved * 100 <= wanted, "y fell behind the consumer in more than 1% of cycles");
    end
    $display("[%0d] job %s done: %0d REs, %0d fills, cut %0s, window max %0d beats (limit %0d)",
             cycle, job.name, re_popped, fills, want_cut_valid ? $sformatf("%0d", want_cut_re)
             : "none", window_max / 2, window_units(job) / 2);
    job_running = 0;
    jobs_done++;
  endtask

  task automatic drain_flush();
    longint unsigned limit = cycle + JOB_LIMIT;
    int in_flight_prior = p_issued - p_kept.size() - p_delivered - p_dropped;
    int in_flight_est = e_issued - e_landed;
    if (job.is_soft) begin
      $display("[%0d] job %s: flush with %0d prior beats outstanding and %0d landed", cycle,
               job.name, in_flight_prior, p_kept.size());
      $display("[%0d] job %s: flush with %0d estimate beats outstanding and %0d held", cycle,
               job.name, in_flight_est, e_kept.size());
      if (job.flush_prior_check == 1)
        check(in_flight_prior > 0, "flush with no prior beat outstanding");
      if (job.flush_prior_check == 2) check(p_kept.size() > 0, "flush with no prior beat landed");
      if (job.flush_est_check == 1)
        check(in_flight_est > 0, "flush with no estimate beat outstanding");
      if (job.flush_est_check == 2) check(e_kept.size() > 0, "flush with no estimate beat held");
    end
    flush <= 1'b1;
    flush_first = cycle + 1;
    @(posedge clk);
    @(posedge clk);
    while (!(rd_idle && out_all == 0)) begin
      @(posedge clk);
      check(cycle < limit, "rd_idle never rose during flush");
    end
    wait_cycles($urandom_range(1, 6));
    flush <= 1'b0;
    @(posedge clk);
    job_running = 0;
    $display("[%0d] job %s flushed after %0d REs", cycle, job.name, re_popped);
    repeat (20) begin
      @(posedge clk);
      check(!y_valid, "y offered after flush");
      check(!pb_valid, "prior beat offered after flush");
      check(!est_valid, "estimate beat offered after flush");
    end
    jobs_done++;
  endtask

  task automatic run_job(job_t j);
    if (release_pending) begin
      // Job start in the first cycle out of reset, next to a descriptor request
      prepare(j);
      job_start <= 1'b1;
      job_running     = 1;
      job_start_cycle = cycle + 1;
      release_pending = 0;
      @(posedge clk);
      check(desc_req_valid && desc_req_ready,
            "descriptor request not taken in the first cycle after reset");
      desc_in_reset = 0;
      job_start <= 1'b0;
    end else begin
      if (j.desc_rate == 0) begin
        // Jobs that time the bus start with no descriptor fetch in flight
        desc_rate = 0;
        while (desc_req_valid || out_all != 0) @(posedge clk);
      end
      start_job(j);
    end
    if (j.flush_at >= 0) begin
      wait_cycles(j.flush_at);
      drain_flush();
    end else if (j.reset_at >= 0) begin
      wait_cycles(j.reset_at);
      desc_in_reset = 1;
      rst_n <= 1'b0;
      @(posedge clk);
      // Requests lost to the reset will never be answered
      desc_requests = desc_responses;
      in_flight.delete();
      desc_ar_expect.delete();
      desc_rsp_expect.delete();
      r_beat      = 0;
      out_all     = 0;
      out_job     = 0;
      job_running = 0;
      wait_cycles(4);
      $display("[%0d] job %s reset after %0d REs", cycle, j.name, re_popped);
      rst_n <= 1'b1;
      release_pending = 1;
      jobs_done++;
    end else begin
      finish_job();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Jobs

  // Strides and bases are int sums widened into 64-bit addresses
  /* verilator lint_off WIDTHEXPAND */
  function automatic job_t base_job(string name, int ant, int layers, int prb_first, int prb_count,
                                    int nsym);
    job_t j;
    j.name             = name;
    j.ant              = ant;
    j.layers           = layers;
    j.prb_first        = prb_first;
    j.prb_count        = prb_count;
    j.nsym             = nsym;
    j.lead             = 160;
    j.y                = 64'h00_2000_0000;
    j.y_stride         = ((prb_first + prb_count) * RE_PER_PRB * ant * 4 + 8 * BEAT_BYTES);
    j.h                = 64'h00_6000_0000;
    j.h_stride         = h_beats(j) * BEAT_BYTES;
    j.latency          = 100;
    j.jitter           = 20;
    j.backpressure     = 20;
    j.stall            = 20;
    j.desc_rate        = 2;
    j.h_err_prb        = -1;
    j.h_err_beat       = 0;
    j.y_err_re         = -1;
    j.y_err_half       = 0;
    j.flush_at         = -1;
    j.reset_at         = -1;
    j.rate_check       = 0;
    j.window_check     = 0;
    j.rate_limit_check = 0;
    j.cut_short_check  = 0;
    j.y_short_check    = 0;
    j.lowered_check    = 0;
    j.allowance_check  = 0;
    j.is_soft          = 0;
    foreach (j.qam[l]) j.qam[l] = 0;
    j.prior             = 0;
    j.prior_err_beat    = -1;
    j.pb_greedy         = 1;
    j.pb_stall          = 0;
    j.expect_cut_re     = -1;
    j.expect_cut_prb    = -1;
    j.flush_prior_check = 0;
    j.est_stall         = 10;
    j.est_park          = 0;
    j.est_hold_error    = 0;
    j.vbar_delay_min    = 0;
    j.vbar_delay_max    = 40;
    j.est_err_prb       = -1;
    j.est_err_run       = 0;
    j.est_err_beat      = 0;
    j.flush_est_check   = 0;
    j.est_left_check    = 0;
    j.expect_run_beats  = -1;
    j.est_page_check    = 0;
    j.est_shared_check  = 0;
    j.vbar_wait_check   = 0;
    j.est_discard_check = 0;
    j.behind_full_check = 0;
    j.after_split_check = 0;
    return j;
  endfunction

  // A base just below a 4 KB page end, so the first bursts are cut there
  function automatic longint unsigned near_page(longint unsigned page, int beats_below);
    return page * PAGE_BYTES - longint'(beats_below) * BEAT_BYTES;
  endfunction

  function automatic job_t with_h_error(job_t j, int prb, int beat);
    j.h_err_prb  = prb;
    j.h_err_beat = beat;
    return j;
  endfunction

  function automatic job_t with_y_error(job_t j, int re, int half);
    j.y_err_re   = re;
    j.y_err_half = half;
    return j;
  endfunction

  // No latency spread and no descriptor traffic
  function automatic job_t quiet(job_t j);
    j.jitter    = 0;
    j.desc_rate = 0;
    return j;
  endfunction

  function automatic job_t window_job(string name, int ant, int layers, int prb_first,
                                      int prb_count, int nsym);
    job_t j = base_job(name, ant, layers, prb_first, prb_count, nsym);
    j.window_check = 1;
    return j;
  endfunction

  function automatic job_t rate_job(string name, int ant, int layers);
    job_t j = base_job(name, ant, layers, 0, 3, 6);
    j.rate_check = 1;
    return j;
  endfunction

  // A rated mode in full at the stated latency and backpressure, with an
  // array that takes one RE every `layers` cycles
  function automatic job_t rated_job(string name, int layers, int prb_count);
    job_t j = quiet(base_job(name, 64, layers, 0, prb_count, 12));
    j.stall = 0;
    j.rate_limit_check = 1;
    return j;
  endfunction

  function automatic job_t random_job(int index);
    job_t j;
    int   ants [3] = '{16, 32, 64};
    int   leads[4] = '{160, 50, 300, 1000};
    j = base_job(
        $sformatf(
            "random%0d", index
        ),
        ants[$urandom_range(
            0, 2
        )],
        $urandom_range(
            1, 16
        ),
        0,
        $urandom_range(
            1, 6
        ),
        $urandom_range(
            1, 4)
    );
    j.prb_first = $urandom_range(0, 273 - j.prb_count);
    j.y = near_page(64'h0002_0000 + $urandom_range(0, 4095), $urandom_range(0, 8));
    j.y_stride = ((j.prb_first + j.prb_count) * RE_PER_PRB * j.ant * 4) +
        longint'($urandom_range(0, 40)) * BEAT_BYTES;
    j.h = near_page(64'h0008_0000 + $urandom_range(0, 4095), $urandom_range(0, 8));
    j.h_stride = (h_beats(j) + $urandom_range(0, 3)) * BEAT_BYTES;
    j.lead = leads[$urandom_range(0, 3)];
    j.latency = $urandom_range(20, 200);
    j.jitter = $urandom_range(0, 20);
    j.backpressure = $urandom_range(0, 30);
    j.stall = $urandom_range(0, 40);
    j.desc_rate = $urandom_range(0, 5);
    if ($urandom_range(0, 99) < 30) begin
      j.h_err_prb  = $urandom_range(0, j.prb_count - 1);
      j.h_err_beat = $urandom_range(0, h_beats(j) - 1);
    end
    if ($urandom_range(0, 99) < 30) begin
      j.y_err_re   = $urandom_range(0, j.prb_count * prb_res(j) - 1);
      j.y_err_half = $urandom_range(0, 1);
    end
    if ($urandom_range(0, 99) < 10) j.flush_at = $urandom_range(20, 1500);
    return j;
  endfunction

  job_t jobs[$];

  // Op SOFT. Layers above the job's count get other codes, which must not
  // count towards B.
  function automatic job_t soft_job(string name, int ant, int layers, int prb_first, int prb_count,
                                    int nsym, int code);
    job_t j = base_job(name, ant, layers, prb_first, prb_count, nsym);
    j.is_soft = 1;
    foreach (j.qam[l]) j.qam[l] = (l < layers) ? code : 3 - code;
    j.prior = 64'h00_4000_0000;
    return j;
  endfunction

  function automatic job_t with_prior_error(job_t j, int beat);
    j.prior_err_beat = beat;
    return j;
  endfunction

  // gsic_soft's stand-in takes a beat only while it holds fewer than two
  function automatic job_t paced(job_t j, int stall);
    j.pb_greedy = 0;
    j.pb_stall  = stall;
    return j;
  endfunction

  function automatic job_t with_est_error(job_t j, int prb, int run, int beat);
    j.est_err_prb  = prb;
    j.est_err_run  = run;
    j.est_err_beat = beat;
    return j;
  endfunction

  function automatic job_t random_soft_job(int index);
    job_t j = random_job(index);
    j.name = $sformatf("random_soft%0d", index - 100);
    j.is_soft = 1;
    foreach (j.qam[l]) j.qam[l] = $urandom_range(0, 3);
    j.prior = near_page(64'h0004_0000 + $urandom_range(0, 4095), $urandom_range(0, 8));
    if ($urandom_range(0, 99) < 50) j = paced(j, $urandom_range(0, 60));
    else j.pb_stall = $urandom_range(0, 80);
    if ($urandom_range(0, 99) < 30) j.prior_err_beat = $urandom_range(0, prior_beats(j) - 1);
    j.est_stall = $urandom_range(0, 60);
    j.vbar_delay_min = $urandom_range(0, 50);
    j.vbar_delay_max = j.vbar_delay_min + $urandom_range(0, 200);
    if ($urandom_range(0, 99) < 20) begin
      j.est_err_prb = $urandom_range(0, j.prb_count - 1);
      j.est_err_run = $urandom_range(0, est_runs(j) - 1);
      j.est_err_beat = $urandom_range(
          0,
          est_run_last_beat(
              j, j.est_err_prb, j.est_err_run
          ) - est_run_first_beat(
              j, j.est_err_prb, j.est_err_run
          )
      );
    end
    return j;
  endfunction

  // Estimate read of release 1.2
  function automatic void build_est_jobs();
    job_t j;
    int b24[4] = '{3, 3, 2, 0};
    int b126[16] = '{3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 2};
    int contract_res[4][4] = '{
        '{0, 18, 0, 0},
        '{0, 16, 32, 0},
        '{0, 39, 78, 117},
        '{0, 39, 90, 129}
    };
    int contract_nsym[4] = '{2, 3, 12, 14};

    // The reference runs against the contract's worked examples: nsym 2, 3,
    // 12 and 14
    foreach (contract_nsym[n]) begin
      j = soft_job("est_reference", 32, 1, 0, 1, contract_nsym[n], 0);
      for (int i = 0; i < est_runs(j); i++)
      check(est_run_re(j, 0, i) == contract_res[n][i], $sformatf(
            "reference run %0d at nsym %0d starts at RE %0d, the contract has %0d",
            i,
            contract_nsym[n],
            est_run_re(
                j, 0, i
            ),
            contract_res[n][i]
            ));
    end

    // Every nsym, with B from 2 to 128 and the stream placed next to a page end
    for (int nsym = 1; nsym <= 14; nsym++) begin
      int layers = 1 + (nsym * 5) % 16;
      j = soft_job($sformatf("est_nsym%0d", nsym), 16 << (nsym % 3), layers, nsym, 3, nsym,
                   nsym % 4);
      j.prior = near_page(64'h0005_0000 + 64'(16 * nsym), 1 + nsym % 5);
      j.est_stall = 7 * (nsym % 5);
      jobs.push_back(j);
    end

    // Runs cut at 4 KB: three beats from a page end at B = 128 and nsym 4,
    // and 12-beat runs at nsym 1 two beats below a page end
    j = soft_job("est_page_nsym4_b128", 16, 16, 0, 3, 4, 3);
    j.prior = near_page(64'h0005_1000, 1);
    j.est_page_check = 1;
    jobs.push_back(j);
    j = soft_job("est_page_nsym1_b128", 32, 16, 5, 3, 1, 3);
    j.prior = near_page(64'h0005_1100, 2);
    j.est_page_check = 1;
    j.expect_run_beats = 12;
    jobs.push_back(j);

    // Runs that share a beat, within a PRB and across PRBs (B = 2)
    j = soft_job("est_shared_nsym2_b2", 32, 1, 0, 4, 2, 0);
    j.est_shared_check = 1;
    jobs.push_back(j);
    j = soft_job("est_shared_nsym14_b2", 64, 1, 100, 3, 14, 0);
    j.est_shared_check = 1;
    j.prior = near_page(64'h0005_1200, 1);
    jobs.push_back(j);

    // 13 beats in one run: nsym 1 with B = 126, whose runs start inside a beat
    j = soft_job("est_13_beats_b126", 16, 16, 0, 4, 1, 3);
    foreach (b126[l]) j.qam[l] = b126[l];
    j.expect_run_beats = 13;
    j.prior = near_page(64'h0005_1300, 5);
    jobs.push_back(j);

    // An error on an estimate beat of PRB 1 that the prior stream reads at
    // RE 218: the cut is RE 144, the first RE of PRB 1
    j = with_est_error(soft_job("est_err_prb1", 32, 4, 10, 3, 12, 0), 1, 2, 0);
    foreach (b24[l]) j.qam[l] = b24[l];
    j.expect_cut_re  = 144;
    j.expect_cut_prb = 11;
    jobs.push_back(j);
    // The estimate cut of PRB 2 falls to a y error in PRB 1, an H error on
    // PRB 3 loses to both
    j = with_est_error(soft_job("est_err_y_lower", 64, 2, 0, 4, 2, 2), 2, 1, 0);
    j = with_h_error(with_y_error(j, 30, 1), 3, 0);
    j.expect_cut_re = 30;
    j.expect_cut_prb = 1;
    jobs.push_back(j);
    // An error on the last beat of PRB 0's estimate while the stand-in takes
    // beats slowly: the beats of PRB 0 held behind the head leave unoffered.
    // The stand-in takes none while the error burst is out, or it could take
    // the two beats ahead of the error beat before the cut reaches the buffer.
    j = with_est_error(soft_job("est_err_prb0_slow", 32, 16, 0, 3, 4, 3), 0, 3, 2);
    j.est_stall = 85;
    j.est_hold_error = 1;
    j.expect_cut_re = 0;
    j.expect_cut_prb = 0;
    j.est_discard_check = 1;
    jobs.push_back(j);

    // Queue resets with estimate bursts outstanding and with beats held, and
    // a reset in mid-job
    j = soft_job("est_flush_outstanding", 64, 8, 0, 4, 12, 3);
    j.flush_at = 60;
    j.flush_est_check = 1;
    jobs.push_back(j);
    jobs.push_back(soft_job("est_after_flush", 32, 4, 2, 2, 3, 1));
    j = soft_job("est_flush_held", 32, 8, 0, 4, 12, 2);
    j.est_stall = 100;
    j.flush_at = 600;
    j.flush_est_check = 2;
    jobs.push_back(j);
    j = soft_job("est_after_flush_held", 16, 3, 7, 2, 5, 3);
    j.prior = 64'h00_4400_0000;
    jobs.push_back(j);
    j = soft_job("est_reset_mid", 32, 8, 0, 4, 6, 2);
    j.reset_at = 80;
    jobs.push_back(j);
    jobs.push_back(soft_job("est_after_reset", 64, 4, 0, 2, 4, 1));

    // A beat of PRB 1 left on offer when a y error cuts late in PRB 0, then a
    // job_start: the next jobs must not see it. The short lead and the slow
    // release keep the y burst of the error behind the estimate of PRB 1.
    j = with_y_error(soft_job("est_left_on_offer", 32, 4, 0, 2, 4, 1), 40, 0);
    j.lead = 40;
    j.vbar_delay_min = 40;
    j.vbar_delay_max = 60;
    j.est_park = 1;
    j.est_left_check = 1;
    jobs.push_back(j);
    j = soft_job("est_after_left", 32, 4, 0, 2, 4, 1);
    j.prior = 64'h00_4500_0000;
    jobs.push_back(j);
    j = soft_job("est_left_again", 32, 4, 0, 2, 4, 1);
    j = with_y_error(j, 45, 0);
    j.lead = 40;
    j.vbar_delay_min = 40;
    j.vbar_delay_max = 60;
    j.est_park = 1;
    j.est_left_check = 1;
    jobs.push_back(j);
    jobs.push_back(base_job("mmse_after_left", 32, 4, 1, 2, 2));

    // Slow vbar releases: the estimate of PRB p + 2 waits for PRB p's set
    j = soft_job("est_vbar_wait", 16, 2, 0, 8, 1, 1);
    j.vbar_delay_min = 200;
    j.vbar_delay_max = 400;
    j.vbar_wait_check = 1;
    jobs.push_back(j);
  endfunction
  /* verilator lint_on WIDTHEXPAND */

  // RREADY for prior and estimate beats. Back-to-back jobs of 2 PRBs at
  // nsym 12 with the widest lead, a memory of 10 to 90 cycles without
  // backpressure, and an array slow enough to keep the landing FIFO full, so
  // that prior and estimate beats come on R behind a full FIFO. y starts a
  // beat below a page end and the symbol stride is 3 beats off, so y bursts
  // of every length put a prior or estimate beat right behind any y beat.
  // Then 16 antennas with H bursts right before estimate and prior bursts,
  // so that such a beat follows a two-column H beat on R.
  function automatic void build_rready_jobs();
    job_t j;
    int   ants  [3] = '{64, 64, 16};
    int   layers[3] = '{4, 10, 4};
    int   codes [3] = '{3, 2, 3};
    foreach (ants[i]) begin
      string name = $sformatf("rready_full_%0dx%0d", ants[i], layers[i]);
      j = soft_job(name, ants[i], layers[i], 0, 2, 12, codes[i]);
      j.lead = 65535;
      j.y = near_page(64'h0002_0700, 1);
      j.y_stride = j.y_stride + 3 * BEAT_BYTES;
      j.latency = 50;
      j.jitter = 40;
      j.backpressure = 0;
      j.stall = 85;
      j.behind_full_check = 1;
      jobs.push_back(j);
    end
    j = quiet(soft_job("rready_split_16x4", 16, 4, 0, 2, 2, 1));
    j.latency = 30;
    j.backpressure = 0;
    j.after_split_check = 1;
    jobs.push_back(j);
  endfunction

  function automatic void build_soft_jobs();
    job_t j;
    int   b24 [4] = '{3, 3, 2, 0};
    int   ants[3] = '{16, 32, 64};

    // The interface specification's examples: one QPSK layer at nsym 1 (B = 2,
    // 64 REs a beat) with an error on beat 1, and B = 24 with an error on
    // beat 7 and an H error on the second PRB that loses to it. Each error
    // beat also holds a sample run, so the estimate read lowers the release
    // 1.1 cuts (RE 64 and RE 37) to the first RE of that run's PRB: PRB 5
    // (REs 60 to 71, bytes 120 to 143) and PRB 0 (run 1, REs 39 to 41,
    // bytes 936 to 1007).
    j = with_prior_error(soft_job("soft_ex_qpsk_nsym1", 32, 1, 3, 8, 1, 0), 1);
    j.expect_cut_re = 60;
    j.expect_cut_prb = 8;
    jobs.push_back(j);
    j = with_h_error(soft_job("soft_ex_b24", 64, 4, 20, 2, 12, 0), 1, 0);
    foreach (b24[l]) j.qam[l] = b24[l];
    j = paced(with_prior_error(j, 7), 10);
    j.expect_cut_re = 0;
    j.expect_cut_prb = 20;
    jobs.push_back(j);

    // B = 24 next to 4 KB boundaries, greedy with heavy backpressure on pb
    j = soft_job("soft_b24_page", 32, 4, 7, 3, 4, 0);
    foreach (b24[l]) j.qam[l] = b24[l];
    j.prior = near_page(64'h0004_0100, 2);
    j.y = near_page(64'h0002_0100, 1);
    j.pb_stall = 70;
    jobs.push_back(j);
    j = paced(soft_job("soft_qpsk1_nsym1_page", 16, 1, 0, 40, 1, 0), 30);
    j.prior = near_page(64'h0004_0200, 1);
    jobs.push_back(j);

    // 16 layers of 256-QAM (B = 128, one RE a beat) and of 64-QAM (a 12-RE
    // chunk over 10 beats), paced by the REs taken
    j = paced(soft_job("soft_16x256_ant16", 16, 16, 0, 2, 6, 3), 10);
    j.prior = near_page(64'h0004_0300, 1);
    jobs.push_back(j);
    j = paced(soft_job("soft_16x256_ant64", 64, 16, 50, 2, 3, 3), 20);
    j.prior = near_page(64'h0004_0400, 3);
    jobs.push_back(j);
    j = paced(soft_job("soft_16x64_ant16_lead1000", 16, 16, 9, 2, 4, 2), 0);
    j.lead = 1000;
    j.prior = near_page(64'h0004_0500, 2);
    jobs.push_back(j);
    j = paced(soft_job("soft_16x256_ant32_lead1000", 32, 16, 0, 1, 12, 3), 0);
    j.lead = 1000;
    jobs.push_back(j);
    j = paced(soft_job("soft_8x256_ant64_lead0", 64, 8, 0, 2, 2, 3), 5);
    j.lead = 0;
    jobs.push_back(j);

    // A prior cut inside a y burst at 16 antennas: the burst straddles the
    // cut and must go without the priors past it
    jobs.push_back(paced(
                   with_prior_error(soft_job("soft_cut_ant16_b128", 16, 16, 2, 2, 2, 3), 37), 0));
    // The y burst of REs 120 to 127 waits for the prior burst of REs 124 to
    // 127 when prior beat 121 fails. The cut lets it go, and it must read only
    // its beat of REs 120 and 121. A lead of 64 REs keeps y behind the priors,
    // and the short latency lands the error before room frees for the next
    // prior burst.
    j = quiet(with_prior_error(soft_job("soft_cut_y_held", 16, 16, 60, 2, 12, 3), 121));
    j.lead = 1024;
    j.latency = 20;
    j.backpressure = 0;
    j.expect_cut_re = 121;
    j.expect_cut_prb = 60;
    j.y_short_check = 1;
    jobs.push_back(paced(j, 0));
    // A y error below the prior error, and a prior error below a y error. The
    // first leaves kept beats past the cut in the buffer at the next job_start,
    // and the next job reads other addresses, so a stale beat shows.
    j = with_prior_error(with_y_error(soft_job("soft_y_below_prior", 32, 4, 0, 3, 6, 1), 30, 0),
                         20);
    j.prior = 64'h00_4300_0000;
    jobs.push_back(paced(j, 0));
    jobs.push_back(with_prior_error(
                   with_y_error(soft_job("soft_prior_below_y", 64, 2, 0, 3, 2, 2), 60, 1), 3));

    // A stream of one beat that is never used up, left in the buffer
    jobs.push_back(paced(soft_job("soft_one_beat_72", 16, 3, 30, 1, 1, 0), 0));
    jobs.push_back(soft_job("soft_after_one_beat", 32, 2, 0, 2, 2, 1));

    // A cut with beats buffered past it, then a job_start: the next SOFT job
    // must see only its own beats, and an MMSE job none
    jobs.push_back(paced(with_prior_error(soft_job("soft_cut_buffered", 32, 4, 0, 3, 6, 3), 20), 0
                   ));
    j = soft_job("soft_after_cut", 32, 4, 0, 2, 2, 3);
    j.prior = 64'h00_4100_0000;
    jobs.push_back(j);
    jobs.push_back(base_job("mmse_after_soft", 32, 4, 1, 2, 2));

    // A queue reset with prior bursts outstanding, and one with the buffer full
    j = soft_job("soft_flush_early", 64, 8, 0, 4, 12, 3);
    j.flush_at = 150;
    j.flush_prior_check = 1;
    jobs.push_back(j);
    j = paced(soft_job("soft_after_flush", 64, 8, 0, 2, 2, 3), 0);
    j.prior = 64'h00_4200_0000;
    jobs.push_back(j);
    j = paced(soft_job("soft_flush_full", 32, 16, 0, 4, 12, 3), 95);
    j.flush_at = 900;
    j.flush_prior_check = 2;
    jobs.push_back(j);
    jobs.push_back(soft_job("soft_after_flush_full", 16, 5, 3, 3, 3, 2));

    // Every modulation on 16 layers at every antenna count, with the widest
    // y window, so that y bursts wait on the priors at every chunk size
    foreach (ants[a]) begin
      for (int code = 0; code < 4; code++) begin
        j = paced(
            soft_job(
                $sformatf("soft_sweep_%0dx16_q%0d", ants[a], code), ants[a], 16, 1, 1, 3, code
            ),
            25 * (code % 2)
        );
        j.lead = 1000;
        j.prior = near_page(64'h0004_0600 + 64'(4 * code), 1 + code);
        jobs.push_back(j);
      end
    end

    build_est_jobs();
    for (int i = 0; i < 24; i++) jobs.push_back(random_soft_job(100 + i));
  endfunction

  function automatic void build_jobs();
    job_t j;

    // Window at 4, 8 and 16 layers, 64 antennas, lead 160
    jobs.push_back(window_job("window_64x4", 64, 4, 0, 3, 12));
    jobs.push_back(window_job("window_64x8", 64, 8, 0, 3, 12));
    jobs.push_back(window_job("window_64x16", 64, 16, 0, 2, 12));
    j = window_job("window_64x7_lead37", 64, 7, 17, 3, 4);
    j.lead = 37;
    jobs.push_back(j);

    // 4 KB cuts: y and H just below page ends, every antenna count, layers 3
    j = base_job("page_16x3", 16, 3, 0, 8, 2);
    j.y = 64'h00_0020_0000;
    j.y_stride = 64'h3_3300;
    j.h = 64'h00_0060_0F80;
    j.h_stride = 768;
    jobs.push_back(j);
    j = base_job("page_32x1_top_prbs", 32, 1, 270, 3, 14);
    j.y = near_page(64'h300, 1);
    j.h = near_page(64'h400, 2);
    j.h_stride = 128;
    jobs.push_back(j);
    j = base_job("page_64x3", 64, 3, 5, 7, 3);
    j.y = near_page(64'h500, 3);
    j.y_stride = 64'hC_D080;
    j.h = near_page(64'h700, 2);
    j.h_stride = 768;
    jobs.push_back(j);
    j   = base_job("page_16x16", 16, 16, 40, 4, 3);
    j.y = near_page(64'h900, 5);
    j.h = near_page(64'hA00, 3);
    jobs.push_back(j);
    j = base_job("page_32x16", 32, 16, 100, 3, 2);
    j.y = near_page(64'hB00, 7);
    j.h = near_page(64'hC00, 1);
    j.h_stride = 64'h900;
    jobs.push_back(j);
    j   = base_job("page_64x16", 64, 16, 200, 3, 2);
    j.y = near_page(64'hD00, 2);
    j.h = near_page(64'hE00, 1);
    jobs.push_back(j);

    // Short leads with a y chunk cut at 4 KB after 3 beats, which leaves the
    // first beat of an RE waiting for a burst the window would not allow
    j = base_job("lead0_page_64x1", 64, 1, 116, 3, 11);
    j.lead = 0;
    j.y = near_page(64'h1000, 3) - 64'(116 * 3072);
    jobs.push_back(j);
    // The same page cut with an error on the second beat of RE 1, the first
    // beat of the burst let out past W. The cut leaves 5 beats that are never
    // consumed until the next job starts, and that job has 16 antennas.
    j = with_y_error(base_job("lead0_page_cut_64x1", 64, 1, 116, 3, 11), 1, 1);
    j.lead = 0;
    j.y = near_page(64'h1200, 3) - 64'(116 * 3072);
    j.allowance_check = 1;
    jobs.push_back(j);
    jobs.push_back(base_job("after_lead0_cut_16x2", 16, 2, 0, 2, 2));
    j = window_job("lead23_page_64x10", 64, 10, 4, 3, 4);
    j.lead = 23;
    j.y = near_page(64'h1100, 3) - 64'(4 * 3072);
    j.y_stride = 64'h2B80;
    jobs.push_back(j);

    // Addresses that wrap at the top of the address space
    j = base_job("wrap_y_32x2", 32, 2, 10, 4, 2);
    j.y = ADDR_SPAN - 512 - 10 * 1536;
    j.y_stride = 64'h2_0000;
    jobs.push_back(j);
    j = base_job("wrap_h_64x3", 64, 3, 10, 3, 2);
    j.h = ADDR_SPAN - 384 - 10 * 768;
    j.h_stride = 768;
    jobs.push_back(j);

    // Errors: H, y (partial RE at 64 antennas), and an H error then a lower y error
    jobs.push_back(with_h_error(base_job("err_h_prb2", 32, 4, 3, 5, 2), 2, 1));
    jobs.push_back(with_y_error(base_job("err_y_half_64", 64, 2, 0, 4, 3), 50, 1));
    j = with_y_error(with_h_error(base_job("err_dr11", 64, 4, 0, 4, 2), 1, 0), 20, 0);
    j.lowered_check = 1;
    jobs.push_back(j);
    jobs.push_back(with_y_error(base_job("err_y_16", 16, 5, 60, 3, 4), 61, 0));
    jobs.push_back(with_h_error(base_job("err_h_first", 64, 8, 0, 3, 2), 0, 15));
    // The error of the first H burst returns while H(0) is still being issued
    j = with_h_error(quiet(base_job("err_h_cut_short", 64, 16, 0, 3, 1)), 0, 0);
    j.latency = 1;
    j.backpressure = 0;
    j.cut_short_check = 1;
    jobs.push_back(j);
    jobs.push_back(with_y_error(base_job("err_y_first", 32, 3, 0, 2, 2), 0, 0));
    j = with_h_error(base_job("err_h_last_y_lower", 64, 3, 8, 5, 1), 4, 0);
    jobs.push_back(with_y_error(j, 30, 0));
    // H error on PRB 13, then a y error on the second beat of subcarrier 7,
    // symbol 9 of PRB 12: the cut falls from RE 432 to RE 403
    j = with_y_error(with_h_error(base_job("err_h13_then_y403", 64, 4, 10, 5, 12), 3, 2), 403, 1);
    j.lowered_check = 1;
    jobs.push_back(j);
    j = base_job("clean_after_errors", 64, 4, 0, 2, 3);
    jobs.push_back(j);

    // Flush and reset mid-job, each followed by clean jobs
    j = base_job("flush_mid", 64, 4, 0, 10, 12);
    j.flush_at = 3000;
    jobs.push_back(j);
    jobs.push_back(base_job("after_flush", 32, 6, 20, 3, 3));
    j = base_job("flush_early", 16, 9, 0, 4, 4);
    j.flush_at = 30;
    jobs.push_back(j);
    jobs.push_back(base_job("after_flush_early", 64, 5, 100, 2, 2));
    j = base_job("reset_mid", 32, 8, 0, 6, 6);
    j.reset_at = 2000;
    jobs.push_back(j);
    jobs.push_back(base_job("after_reset", 64, 4, 0, 3, 2));

    // Output rate from a full landing FIFO
    jobs.push_back(rate_job("rate_16x1", 16, 1));
    jobs.push_back(rate_job("rate_32x2", 32, 2));
    jobs.push_back(rate_job("rate_64x4", 64, 4));

    // Random configurations
    for (int i = 0; i < 40; i++) jobs.push_back(random_job(i));

    build_soft_jobs();

    // The three rated modes
    jobs.push_back(rated_job("rated_64x16", 16, 51));
    jobs.push_back(rated_job("rated_64x8", 8, 106));
    jobs.push_back(rated_job("rated_64x4", 4, 273));

    build_rready_jobs();
  endfunction

  // +job=PREFIX runs only the jobs whose names start with PREFIX
  string job_filter = "";

  initial begin
    job_t all_jobs[$];
    case_name = "tb_rd";
    run_seed  = $urandom;
    init_memory();
    desc_errors();
    build_jobs();
    if ($value$plusargs("job=%s", job_filter)) begin
      all_jobs = jobs;
      jobs.delete();
      foreach (all_jobs[i])
      if (all_jobs[i].name.substr(0, job_filter.len() - 1) == job_filter)
        jobs.push_back(all_jobs[i]);
      check(jobs.size() != 0, $sformatf("no job named %s*", job_filter));
    end
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    foreach (jobs[i]) begin
      run_job(jobs[i]);
      if (!release_pending) wait_cycles($urandom_range(3, 20));
    end
    // Let the descriptor traffic drain, then check that nothing was lost
    desc_enable = 0;
    while (desc_req_valid || desc_ar_expect.size() != 0 || desc_rsp_expect.size() != 0 || out_all != 0)
    @(posedge clk);
    wait_cycles(4);
    check(rd_idle, "rd_idle low at the end");
    $display(
        "%0d jobs, %0d REs, %0d job bursts, %0d descriptor fetches (%0d with errors), %0d H cut short",
        jobs_done, total_res, total_bursts, desc_responses, desc_errors_seen, cut_short);
    $display("%0d SOFT jobs, %0d prior beats landed, %0d y bursts checked against the order rule",
             soft_jobs, total_prior_beats, total_order_checks);
    $display("%0d y bursts shortened at a prior cut", y_short);
    $display("%0d estimate bursts, %0d estimate beats landed", total_est_bursts, total_est_beats);
    $display(
        "%0d prior or estimate beats on R behind a full landing FIFO, %0d right after a two-column H beat",
        all_reserved_full, all_reserved_split);
    check(job_filter != "" || total_order_checks > 0, "no y burst of a SOFT job was checked");
    check(job_filter != "" || total_est_bursts > 0, "no estimate burst was read");
    check(desc_requests == desc_responses, $sformatf(
          "%0d descriptor requests taken, %0d answered", desc_requests, desc_responses));
    check(job_filter != "" || desc_errors_seen > 0, "no descriptor fetch met an error");
    check(jobs_done == jobs.size(), "not every job ran");
    passed = 1;
    $display("PASS tb_rd");
    $finish;
  end

  // Global watchdog
  always @(posedge clk) begin
    if (cycle > RUN_LIMIT) fail($sformatf("watchdog: run passed %0d cycles", RUN_LIMIT));
  end

  final begin
    if (!passed)
      $display("FAIL tb_rd: simulation ended after %0d of %0d jobs", jobs_done, jobs.size());
  end

endmodule
