// AXI4 memory slave with latency, backpressure and error injection
module gsic_axi_mem #(
    parameter ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    input  wire              s_axi_arvalid,
    output wire              s_axi_arready,
    input  wire [       3:0] s_axi_arid,
    input  wire [ADDR_W-1:0] s_axi_araddr,
    input  wire [       7:0] s_axi_arlen,
    input  wire [       2:0] s_axi_arsize,
    input  wire [       1:0] s_axi_arburst,
    input  wire [       3:0] s_axi_arcache,
    input  wire [       2:0] s_axi_arprot,

    output wire           s_axi_rvalid,
    input  wire           s_axi_rready,
    output logic [   3:0] s_axi_rid,
    output logic [1023:0] s_axi_rdata,
    output logic [   1:0] s_axi_rresp,
    output logic          s_axi_rlast,

    input  wire              s_axi_awvalid,
    output wire              s_axi_awready,
    input  wire [       3:0] s_axi_awid,
    input  wire [ADDR_W-1:0] s_axi_awaddr,
    input  wire [       7:0] s_axi_awlen,
    input  wire [       2:0] s_axi_awsize,
    input  wire [       1:0] s_axi_awburst,
    input  wire [       3:0] s_axi_awcache,
    input  wire [       2:0] s_axi_awprot,

    input  wire          s_axi_wvalid,
    output wire          s_axi_wready,
    input  wire [1023:0] s_axi_wdata,
    input  wire [ 127:0] s_axi_wstrb,
    input  wire          s_axi_wlast,

    output wire        s_axi_bvalid,
    input  wire        s_axi_bready,
    output logic [3:0] s_axi_bid,
    output logic [1:0] s_axi_bresp
);
  import gsic_tb_pkg::*;

  // The slave takes more than the block may issue, so the checkers see
  // any excess rather than this model hiding it.
  localparam int READ_LIMIT = 32;
  localparam int WRITE_LIMIT = 32;
  localparam int WDATA_LIMIT = 64;
  localparam int MAX_BEATS = 4;
  localparam logic [2:0] BEAT_SIZE = 3'd7;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [3:0] CACHE = 4'b0011;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  typedef struct {
    logic [3:0]      id;
    longint unsigned address;
    longint unsigned start;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  typedef struct {
    beat_t   data;
    strobe_t strobe;
    bit      last;
  } write_beat_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned address;
    int unsigned     beats;
    beat_t           data[MAX_BEATS];
    strobe_t         strobe[MAX_BEATS];
    bit              land[MAX_BEATS];
    bit              held;
  } response_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  write_beat_t wdata_queue[$];
  response_t response_queue[$];
  int unsigned read_beat;

  logic arready_reg;
  logic rvalid_reg;
  logic awready_reg;
  logic wready_reg;
  logic bvalid_reg;
  logic aw_wait_reg;

  gsic_random ar_random;
  gsic_random r_random;
  gsic_random aw_random;
  gsic_random w_random;
  gsic_random b_random;
  gsic_random latency_random;
  int unsigned rd_latency;
  int unsigned wr_latency;
  int unsigned backpressure;
  bit trace;

  initial trace = $test$plusargs("trace_axi");

  // Outputs are gated by reset, so nothing is offered or accepted while
  // rst_n is low, not even in its first cycle.
  assign s_axi_arready = arready_reg & rst_n;
  assign s_axi_rvalid  = rvalid_reg & rst_n;
  assign s_axi_awready = awready_reg & rst_n;
  assign s_axi_wready  = wready_reg & rst_n;
  assign s_axi_bvalid  = bvalid_reg & rst_n;

  function automatic string burst_text(string kind, longint unsigned address, logic [7:0] length,
                                       logic [2:0] size, logic [1:0] burst);
    return $sformatf("%s address %h ARLEN/AWLEN %0d size code %0d burst %0d", kind, address, length,
                     size, burst);
  endfunction

  // Rules common to both address channels
  function automatic void check_burst(string kind, longint unsigned address, logic [7:0] length,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot);
    int unsigned page_offset = int'(address % 64'(PAGE_BYTES)) - lane_of(address);
    int unsigned beats = int'(length) + 1;
    string text = burst_text(kind, address, length, size, burst);
    if (beats > MAX_BEATS) fail({text, ": burst longer than 4 beats"});
    if (size != BEAT_SIZE) fail({text, ": size is not 128 bytes"});
    if (burst != INCR) fail({text, ": not an INCR burst"});
    if (cache != CACHE || prot != '0)
      fail($sformatf("%s: cache %04b and prot %03b, expected 0011 and 000", text, cache, prot));
    if (page_offset + beats * BEAT_BYTES > PAGE_BYTES)
      fail({text, ": burst crosses a 4 KB boundary"});
  endfunction

  // Drawn per burst when setup.txt gives a range. Data still returns in
  // order, so a short burst behind a long one waits for it.
  function automatic int unsigned read_latency();
    if (setup.rd_latency_max <= rd_latency) return rd_latency;
    return rd_latency + latency_random.below(setup.rd_latency_max - rd_latency + 1);
  endfunction

  function automatic void accept_read();
    burst_t          burst;
    longint unsigned address = longint'(s_axi_araddr);
    check_burst("read", address, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arcache,
                s_axi_arprot);
    burst.id      = s_axi_arid;
    burst.address = address;
    burst.start   = beat_of(address);
    burst.beats   = int'(s_axi_arlen) + 1;
    burst.due     = cycle + 64'(read_latency()) - 1;
    if (!memory.covered(burst.start, burst.beats * BEAT_BYTES, 0))
      fail($sformatf(
           "read of %h..%h lies outside the declared regions",
           burst.start,
           burst.start + burst.beats * BEAT_BYTES - 1
           ));
    for (int unsigned b = 0; b < burst.beats; b++) begin
      memory.count_read(burst.start + 64'(b * BEAT_BYTES));
      memory.open_read(burst.start + 64'(b * BEAT_BYTES), address);
    end
    read_queue.push_back(burst);
    if (in_open_window(burst)) begin
      reads_open_issued++;
      if (reads_open_armed) hit("reads_open_issued");
    end
    if (trace) note($sformatf("AR %h beats %0d", address, burst.beats));
  endfunction

  function automatic void accept_write_address();
    burst_t          burst;
    longint unsigned address = longint'(s_axi_awaddr);
    check_burst("write", address, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awcache,
                s_axi_awprot);
    burst.id      = s_axi_awid;
    burst.address = address;
    burst.start   = beat_of(address);
    burst.beats   = int'(s_axi_awlen) + 1;
    burst.due     = 0;
    for (int unsigned b = 0; b < burst.beats; b++) begin
      if (!memory.touches_writable(burst.start + 64'(b * BEAT_BYTES), 64'(BEAT_BYTES)))
        fail($sformatf(
             "write burst at %h: beat %0d at %h lies outside the rw regions",
             address,
             b,
             burst.start + b * BEAT_BYTES
             ));
    end
    write_queue.push_back(burst);
    if (watch_write_address) write_addresses.push_back(address);
    if (trace) note($sformatf("AW %h beats %0d", address, burst.beats));
  endfunction

  // In-place rule when AWVALID rises, before an R beat of the same cycle
  // counts. Checked here and not at the handshake, so that AW backpressure
  // cannot hide an AW issued too early.
  function automatic void issue_write_address();
    longint unsigned address = longint'(s_axi_awaddr);
    for (int unsigned b = 0; b <= int'(s_axi_awlen); b++)
    memory.check_in_place_write(beat_of(address) + 64'(b * BEAT_BYTES), address);
  endfunction

  function automatic bit in_open_window(burst_t burst);
    return burst.start < reads_open_base + reads_open_size &&
        reads_open_base < burst.start + 64'(burst.beats * BEAT_BYTES) &&
        burst.beats <= reads_open_beats;
  endfunction

  // At a queue reset or rst_n armed by reads_open_at_reset, some burst into
  // the window has had its AR handshake and not yet its last R beat
  function automatic void check_reads_open(string when);
    int unsigned open = 0;
    string last;
    foreach (read_queue[i]) if (in_open_window(read_queue[i])) open++;
    last = (reads_open_issued == 0) ? string'("none returned") :
        $sformatf("the last R beat of one at cycle %0d", reads_open_returned);
    if (open == 0)
      fail($sformatf(
           "%s with no read burst of at most %0d beats into %h..%h open (%0d issued into it since reads_open_at_reset, %s)",
           when,
           reads_open_beats,
           reads_open_base,
           reads_open_base + reads_open_size - 1,
           reads_open_issued,
           last
           ));
    note($sformatf(
         "%s with %0d of %0d read bursts of at most %0d beats into %h..%h open",
         when,
         open,
         reads_open_issued,
         reads_open_beats,
         reads_open_base,
         reads_open_base + reads_open_size - 1
         ));
    reads_open_armed = 0;
  endfunction

  // A queue reset stops the issue of reads two cycles after its CTRL write
  // is taken (interface specification, section Queue reset)
  function automatic void queue_reset_stops();
    qreset_stop_pending = 0;
    if (reads_open_armed) check_reads_open("queue reset");
  endfunction

  // One region check for the usual run of strobes, byte by byte otherwise
  function automatic bit strobes_writable(longint unsigned address, strobe_t strobe);
    int unsigned low;
    strobe_t     run;
    if (strobe == '0) return 1;
    low = $countones(strobe ^ (strobe - 1)) - 1;
    run = strobe >> low;
    if ((run & (run + 1)) != '0) return 0;
    return memory.covered(address + 64'(low), 64'($countones(strobe)), 1);
  endfunction

  // Pairs the oldest write address with its data. Beats inside an error
  // window are answered with the error and not written.
  function automatic void complete_write();
    burst_t burst = write_queue.pop_front();
    response_t response;
    write_beat_t beat;
    longint unsigned address;
    logic [1:0] beat_resp;
    response.id      = burst.id;
    response.resp    = RESP_OKAY;
    response.due     = cycle + 64'(wr_latency) - 1;
    response.address = burst.address;
    response.beats   = burst.beats;
    response.held    = 0;
    for (int unsigned b = 0; b < burst.beats; b++) begin
      beat    = wdata_queue.pop_front();
      address = burst.start + b * BEAT_BYTES;
      if (beat.last != (b == burst.beats - 1))
        fail($sformatf(
             "write burst at %h: WLAST is %0d on beat %0d of %0d",
             burst.address,
             beat.last,
             b,
             burst.beats
             ));
      if (b == 0 && (beat.strobe & ((strobe_t'(1) << lane_of(burst.address)) - 1)) != 0)
        fail($sformatf(
             "write burst at %h: WSTRB %h enables bytes below the start address",
             burst.address,
             beat.strobe
             ));
      if (!strobes_writable(address, beat.strobe)) begin
        for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
          if (beat.strobe[i] && !memory.covered(address + 64'(i), 1, 1))
            fail($sformatf(
                 "write burst at %h: beat %0d writes byte %h outside the rw regions",
                 burst.address,
                 b,
                 address + 64'(i)
                 ));
        end
      end
      beat_resp = window_resp(setup.wr_errors, address);
      if (beat_resp == RESP_OKAY) beat_resp = window_resp(setup.exokay, address);
      if (response.resp == RESP_OKAY || (response.resp == RESP_EXOKAY && beat_resp[1]))
        response.resp = beat_resp;
      memory.log_write(address, beat.strobe, 0);
      response.data[b]   = beat.data;
      response.strobe[b] = beat.strobe;
      response.land[b]   = (beat_resp == RESP_OKAY || beat_resp == RESP_EXOKAY);
      foreach (setup.wr_slow[w]) begin
        if (address >= setup.wr_slow[w].base &&
            address < setup.wr_slow[w].base + setup.wr_slow[w].size) begin
          response.held = 1;
          response.due  = cycle + 64'(setup.wr_slow[w].latency) - 1;
        end
      end
    end
    if (response.held) begin
      held_writes_open++;
      note($sformatf(
           "write response of %h held for %0d cycles", response.address, response.due + 1 - cycle));
    end
    response_queue.push_back(response);
  endfunction

  // Data becomes visible when its B response is taken, so a reader who
  // looks before then still sees the old contents.
  function automatic void land_write(response_t response);
    if (response.held) begin
      held_writes_open--;
      held_writes_answered++;
      note($sformatf("held write response of %h taken", response.address));
    end
    for (int unsigned b = 0; b < response.beats; b++) begin
      if (response.land[b] && response.strobe[b] != '0)
        memory.block_write(beat_of(response.address) + 64'(b * BEAT_BYTES), response.data[b],
                           response.strobe[b]);
    end
  endfunction

  function automatic void drop_outstanding();
    if (read_queue.size() + write_queue.size() + response_queue.size() != 0)
      note($sformatf(
           "reset drops %0d read and %0d write bursts in flight",
           read_queue.size(),
           write_queue.size() + response_queue.size()
           ));
    if (memory != null) memory.forget_reads_in_flight();
    read_queue.delete();
    write_queue.delete();
    wdata_queue.delete();
    response_queue.delete();
    read_beat           = 0;
    reads_open          = 0;
    writes_open         = 0;
    held_writes_open    = 0;

    qreset_stop_pending = 0;
  endfunction

  function automatic bit read_due();
    return read_queue.size() != 0 && read_queue[0].due <= cycle;
  endfunction

  function automatic bit response_due();
    return response_queue.size() != 0 && response_queue[0].due <= cycle;
  endfunction

  // The oldest write address has all its data
  function automatic bit write_data_in();
    return write_queue.size() != 0 && wdata_queue.size() >= write_queue[0].beats;
  endfunction

  function automatic int unsigned writes_held();
    return write_queue.size() + response_queue.size();
  endfunction

  // The streams start once the case is loaded, which is before reset ends
  function automatic void start_streams();
    if (ar_random != null || setup == null) return;
    ar_random      = new(run_seed, 1);
    r_random       = new(run_seed, 2);
    aw_random      = new(run_seed, 3);
    w_random       = new(run_seed, 4);
    b_random       = new(run_seed, 5);
    latency_random = new(run_seed, 7);
    rd_latency     = (setup.rd_latency == 0) ? 1 : setup.rd_latency;
    wr_latency     = (setup.wr_latency == 0) ? 1 : setup.wr_latency;
    backpressure   = setup.backpressure;
    if (setup.rd_latency_max > rd_latency) begin
      int unsigned highest = setup.rd_latency_max;
      note($sformatf("read latency drawn per burst from %0d to %0d cycles", rd_latency, highest));
    end
  endfunction

  function automatic void retire_read_beat();
    longint unsigned address = read_queue[0].start + 64'(read_beat * BEAT_BYTES);
    string last = s_axi_rlast ? string'(" last") : string'("");
    if (trace) note($sformatf("R %h resp %0d%s", address, s_axi_rresp, last));
    memory.take_read(address);
    read_beat++;
    if (read_beat == read_queue[0].beats) begin
      if (in_open_window(read_queue[0])) reads_open_returned = cycle;
      void'(read_queue.pop_front());
      read_beat = 0;
    end
    last_read_cycle = cycle;
  endfunction

  function automatic void take_write_beat();
    write_beat_t beat;
    write_beats_taken++;
    last_write_cycle = cycle;
    beat.data        = s_axi_wdata;
    beat.strobe      = s_axi_wstrb;
    beat.last        = s_axi_wlast;
    wdata_queue.push_back(beat);
  endfunction

  // For the report of a hung run
  function automatic void publish_traffic();
    reads_open   = read_queue.size();
    writes_open  = write_queue.size() + response_queue.size();
    read_offered = s_axi_rvalid;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reads_open_armed) check_reads_open("rst_n asserted");
      drop_outstanding();
      start_streams();
      arready_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      awready_reg <= 1'b0;
      wready_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      aw_wait_reg <= 1'b0;
      s_axi_rid   <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
      s_axi_bid   <= '0;
      s_axi_bresp <= '0;
    end else begin
      if (ar_random == null) fail("memory model left reset before the case was loaded");

      if (s_axi_awvalid && !aw_wait_reg) issue_write_address();

      // read address
      if (s_axi_arvalid && s_axi_arready) accept_read();

      // read data
      if (s_axi_rvalid && s_axi_rready) retire_read_beat();
      if (!rvalid_reg || s_axi_rready) begin
        if (read_due() && !r_random.chance(backpressure)) begin
          longint unsigned address;
          logic [1:0] resp;
          beat_t data;
          address = read_queue[0].start + 64'(read_beat * BEAT_BYTES);
          resp = window_resp(setup.rd_errors, address);
          if (resp == RESP_OKAY) resp = window_resp(setup.exokay, address);
          data = memory.read_beat(address);
          rvalid_reg  <= 1'b1;
          s_axi_rid   <= read_queue[0].id;
          s_axi_rresp <= resp;
          s_axi_rlast <= (read_beat == read_queue[0].beats - 1);
          // An error beat carries inverted data, so using it shows.
          s_axi_rdata <= (resp == RESP_OKAY || resp == RESP_EXOKAY) ? data : ~data;
        end else begin
          rvalid_reg <= 1'b0;
        end
      end

      // write address and data
      if (s_axi_awvalid && s_axi_awready) accept_write_address();
      if (s_axi_wvalid && s_axi_wready) take_write_beat();
      while (write_data_in()) complete_write();

      // write response
      if (s_axi_bvalid && s_axi_bready) begin
        if (trace)
          note($sformatf("B %h resp %0d", response_queue[0].address, response_queue[0].resp));
        land_write(response_queue.pop_front());
      end
      if (!bvalid_reg || s_axi_bready) begin
        if (response_due() && !b_random.chance(backpressure)) begin
          bvalid_reg  <= 1'b1;
          s_axi_bid   <= response_queue[0].id;
          s_axi_bresp <= response_queue[0].resp;
        end else begin
          bvalid_reg <= 1'b0;
        end
      end

      if (qreset_stop_pending && cycle >= qreset_stop_cycle) queue_reset_stops();

      publish_traffic();

      // ready for the next cycle
      aw_wait_reg <= s_axi_awvalid && !s_axi_awready;
      arready_reg <= (read_queue.size() < READ_LIMIT) && !ar_random.chance(backpressure);
      awready_reg <= (writes_held() < WRITE_LIMIT) && !aw_random.chance(backpressure);
      wready_reg  <= (wdata_queue.size() < WDATA_LIMIT) && !w_random.chance(backpressure);
    end
  end

endmodule
