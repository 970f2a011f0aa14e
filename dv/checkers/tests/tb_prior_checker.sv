// Drives gsic_prior_checker with the port traffic of a short queue: a SIC
// job and two SOFT jobs, read as the interface specification orders them,
// with the estimate read and the LLR writes of each SOFT job. +trace=NAME
// breaks one rule in the first SOFT job.
module tb_prior_checker;
  import gsic_tb_pkg::*;

  localparam int AXI_ADDR_W = 40;
  localparam longint unsigned BEAT = 128;
  localparam longint unsigned DESC_BASE = 64'h8040;
  localparam longint unsigned CPL_BASE = 64'h10000;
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
  logic [           3:0] m_axi_arid = 0;
  logic [AXI_ADDR_W-1:0] m_axi_araddr = 0;
  logic [           7:0] m_axi_arlen = 0;
  logic                  m_axi_rvalid = 0;
  logic                  m_axi_rready = 0;
  logic [           3:0] m_axi_rid = 0;
  logic [        1023:0] m_axi_rdata = 0;
  logic [           1:0] m_axi_rresp = 0;
  logic                  m_axi_awvalid = 0;
  logic                  m_axi_awready = 0;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr = 0;
  logic [           7:0] m_axi_awlen = 0;

  gsic_prior_checker #(.AXI_ADDR_W(AXI_ADDR_W)) prior_checker (.*);

  typedef struct {
    int unsigned     op;
    int unsigned     ant;
    int unsigned     layers;
    int unsigned     nsym;
    int unsigned     prb_first;
    int unsigned     prb_count;
    logic [31:0]     qam;
    longint unsigned y;
    longint unsigned y_stride;
    longint unsigned h;
    longint unsigned h_stride;
    longint unsigned llr;
    longint unsigned prior;
    logic [31:0]     tag;
  } job_t;

  string trace = "legal";
  int unsigned y_waits = 0;
  int unsigned prior_bursts = 0;
  bit faulted = 0;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic reg_write(logic [11:0] offset, logic [31:0] data);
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
    s_axil_bvalid  = 1;
    s_axil_bready  = 1;
    tick();
    s_axil_bvalid = 0;
    s_axil_bready = 0;
  endtask

  task automatic reg_read(logic [11:0] offset, logic [31:0] data);
    s_axil_arvalid = 1;
    s_axil_arready = 1;
    s_axil_araddr  = offset;
    tick();
    s_axil_arvalid = 0;
    s_axil_arready = 0;
    s_axil_rvalid  = 1;
    s_axil_rready  = 1;
    s_axil_rdata   = data;
    tick();
    s_axil_rvalid = 0;
    s_axil_rready = 0;
  endtask

  // One burst, its R beats right behind it; error_beat gets SLVERR, and
  // held_beat waits one cycle with RREADY low
  task automatic read(longint unsigned address, int unsigned beats, beat_t data = '0,
                      int error_beat = -1, logic [3:0] id = 0, int held_beat = -1);
    m_axi_arvalid = 1;
    m_axi_arready = 1;
    m_axi_araddr = AXI_ADDR_W'(address);
    m_axi_arlen = 8'(beats - 1);
    m_axi_arid = id;
    tick();
    m_axi_arvalid = 0;
    m_axi_arready = 0;
    m_axi_arid = 0;
    for (int b = 0; b < int'(beats); b++) begin
      m_axi_rvalid = 1;
      m_axi_rready = 1;
      m_axi_rdata  = data;
      m_axi_rresp  = (b == error_beat) ? 2'b10 : 2'b00;
      if (b == held_beat) begin
        m_axi_rready = 0;
        tick();
        m_axi_rready = 1;
      end
      tick();
    end
    m_axi_rvalid = 0;
    m_axi_rready = 0;
    m_axi_rresp  = 0;
    tick();
  endtask

  // One LLR write burst, address only
  task automatic llr_write(longint unsigned address, int unsigned beats);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awaddr  = AXI_ADDR_W'(address);
    m_axi_awlen   = 8'(beats - 1);
    tick();
    m_axi_awvalid = 0;
    m_axi_awready = 0;
  endtask

  task automatic completion(int unsigned index);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awaddr  = AXI_ADDR_W'(CPL_BASE + 16 * index);
    m_axi_awlen   = 0;
    tick();
    m_axi_awvalid = 0;
    m_axi_awready = 0;
  endtask

  function automatic logic [511:0] pack(job_t job);
    logic [511:0] desc = '0;
    desc[3:0] = 4'(job.op);
    desc[15:8] = 8'(job.ant);
    desc[23:16] = 8'(job.layers);
    desc[31:24] = 8'(job.nsym);
    desc[40:32] = 9'(job.prb_first);
    desc[56:48] = 9'(job.prb_count);
    desc[95:64] = job.qam;
    desc[127:96] = 32'd10737418;
    desc[191:128] = job.y;
    desc[223:192] = 32'(job.y_stride);
    desc[287:224] = job.h;
    desc[319:288] = 32'(job.h_stride);
    desc[383:320] = job.llr;
    desc[415:384] = job.tag;
    desc[479:416] = job.prior;
    return desc;
  endfunction

  task automatic fetch(int unsigned index, job_t job);
    longint unsigned address = DESC_BASE + 64 * index;
    beat_t data = {8{128'hA5A5_5A5A_A5A5_5A5A_A5A5_5A5A_A5A5_5A5A}};
    data[8*(address%BEAT)+:512] = pack(job);
    read(address - address % BEAT, 1, data);
  endtask

  function automatic int unsigned page_left(longint unsigned address);
    return 32 - int'((address / BEAT) % 32);
  endfunction

  function automatic int unsigned least(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  // Cursors of the SOFT job being read
  int unsigned re_bytes;
  int unsigned prior_beats;
  int unsigned prior_next;
  int unsigned cut;
  int unsigned llr_next;
  bit estimates_on;

  function automatic int unsigned sample_runs(job_t job);
    return least(job.nsym, 4);
  endfunction

  function automatic int unsigned run_first_re(job_t job, int unsigned prb, int unsigned run);
    int unsigned runs = sample_runs(job);
    return 12 * job.nsym * prb + 12 * (run * job.nsym / runs) + run * (12 / runs);
  endfunction

  // The estimate read of PRB p, run by run, each run cut at 4 beats and at
  // 4 KB. An error beat cuts at the PRB's first RE and ends the PRB's reads.
  task automatic issue_estimate(job_t job, int unsigned prb, bit faulty, int error_beat);
    int unsigned runs = sample_runs(job);
    for (int unsigned step = 0; step < runs; step++) begin
      int unsigned run = step;
      int unsigned first_re;
      int unsigned beat;
      int unsigned last;
      if (faulty && trace == "est_run_order" && prb == 1 && runs > 1) run = step ^ 1;
      first_re = run_first_re(job, prb, run);
      beat = first_re * re_bytes / 128;
      last = ((first_re + 12 / runs) * re_bytes - 1) / 128;
      while (beat <= last) begin
        longint unsigned address = job.prior + beat * BEAT;
        int unsigned beats = least(least(4, last + 1 - beat), page_left(address));
        int error = -1;
        if (faulty && trace == "est_4k" && !faulted && beats < least(4, last + 1 - beat)) begin
          faulted = 1;
          beats   = least(4, last + 1 - beat);
        end
        if (error_beat >= int'(beat) && error_beat < int'(beat + beats))
          error = error_beat - int'(beat);
        read(address, beats, '0, error, 0, (faulty && trace == "est_rready" && prb == 1) ? 0 : -1);
        if (error >= 0) begin
          if (12 * job.nsym * prb < cut) cut = 12 * job.nsym * prb;
          return;
        end
        beat += beats;
      end
    end
  endtask

  // LLR beats, one burst each, that hold only bytes below a byte count
  task automatic write_llrs(job_t job, int unsigned bytes, bit last);
    int unsigned stop = last ? (bytes + 127) / 128 : bytes / 128;
    while (llr_next < stop) begin
      llr_write(job.llr + llr_next * BEAT, 1);
      llr_next++;
    end
  endtask

  // A job's reads in the order of the interface specification: the
  // estimates of PRBs 0 and 1, then H of each PRB and the estimate of the
  // PRB two ahead, then its y chunks in job order, each y burst after the
  // prior bursts that hold its REs' bytes, and the LLR beats of the PRB;
  // then the rest of the stream
  task automatic run_job(job_t job, bit faulty, int error_prior_beat = -1, int error_est_beat = -1);
    int unsigned res = 12 * job.nsym * job.prb_count;
    int unsigned chunk_beats = 12 * job.ant * 4 / 128;
    int unsigned h_beats = (job.layers * job.ant * 4 + 127) / 128;
    int unsigned per_prb = 12 * job.nsym;
    bit soft_op = job.op == 2;
    bit y_skipped = 0;
    bit estimates = soft_op && estimates_on;
    re_bytes = 0;
    for (int l = 0; l < int'(job.layers); l++) re_bytes += 2 * (int'(job.qam[2*l+:2]) + 1);
    prior_beats = soft_op ? (res * re_bytes + 127) / 128 : 0;
    prior_next = 0;
    cut = res;
    llr_next = 0;

    if (faulty && trace == "est_after_llr")
      llr_write(job.llr + (per_prb * re_bytes / 128) * BEAT, 1);
    if (estimates) begin
      if (faulty && (trace == "legal_interleave" || trace == "est_4k"))
        issue_prior(job, faulty, error_prior_beat);
      // legal_h_cut leaves the estimate of PRB 1 for later, and the H
      // error of PRB 1 then cuts before it
      for (int unsigned p = 0; p < 2 && p < job.prb_count; p++)
      if (!(faulty && trace == "legal_h_cut" && p == 1))
        issue_estimate(job, p, faulty, error_est_beat);
      if (faulty && trace == "est_early") issue_estimate(job, 2, faulty, error_est_beat);
    end

    for (int unsigned q = 0; q < job.prb_count && q * per_prb < cut; q++) begin
      longint unsigned address = job.h + (job.prb_first + q) * job.h_stride;
      int unsigned left = h_beats;
      while (left != 0) begin
        int unsigned beats = least(least(4, left), page_left(address));
        bit h_error = faulty && trace == "legal_h_cut" && q == 1 && left == h_beats;
        read(address, beats, '0, h_error ? 0 : -1);
        if (h_error && q * per_prb < cut) cut = q * per_prb;
        address += beats * BEAT;
        left -= beats;
      end
      if (faulty && trace == "sic_outside" && !faulted) begin
        faulted = 1;
        read(job.llr, 1);
      end
      if (estimates && q + 2 < job.prb_count && (q + 2) * per_prb < cut &&
          !(faulty && (trace == "est_early" || trace == "est_missing" || trace == "est_past_cut" ||
                       trace == "est_after_y" || trace == "legal_h_cut") &&
            q == 0))
        issue_estimate(job, q + 2, faulty, error_est_beat);

      for (
          int unsigned t = 0; t < job.nsym && !(faulty && trace == "est_missing" && q == 2); t++
      ) begin
        int unsigned beat = 0;
        address = job.y + t * job.y_stride + 12 * (job.prb_first + q) * job.ant * 4;
        while (beat < chunk_beats) begin
          int unsigned beats = least(least(4, chunk_beats - beat), page_left(address));
          int unsigned first_sub = job.ant == 16 ? 2 * beat : job.ant == 32 ? beat : beat / 2;
          int unsigned last_beat = beat + beats - 1;
          int unsigned last_sub =
              job.ant == 16 ? 2 * last_beat + 1 : job.ant == 32 ? last_beat : last_beat / 2;
          int unsigned first_re = (q * job.nsym + t) * 12 + first_sub;
          int unsigned last_re = (q * job.nsym + t) * 12 + last_sub;
          int unsigned need;
          if (first_re >= cut) break;
          if (last_re >= cut) last_re = cut - 1;
          need = soft_op ? ((last_re + 1) * re_bytes + 127) / 128 : 0;
          if (need > prior_next) y_waits++;
          while (prior_next < need) begin
            if (faulty && trace == "y_early" && y_waits == 3 && !faulted && prior_next + least(
                    4, page_left(job.prior + prior_next * BEAT)
                ) >= need) begin
              faulted = 1;
              break;
            end
            issue_prior(job, faulty, error_prior_beat);
          end
          if (faulty && trace == "y_order" && !y_skipped && q == 1) begin
            y_skipped = 1;
          end else begin
            read(address, beats, '0, -1, 0, (faulty && trace == "legal_y_hold" && q == 1) ? 1 : -1);
          end
          address += beats * BEAT;
          beat += beats;
        end
      end
      if (faulty && trace == "est_after_y" && q == 2)
        issue_estimate(job, 2, faulty, error_est_beat);
      if (estimates && !(faulty && trace == "est_missing"))
        write_llrs(job, least((q + 1) * per_prb, cut) * re_bytes, 0);
    end

    // The rest of the stream, or the beats up to the cut
    if (soft_op) begin
      int unsigned needed = cut < res ? (cut * re_bytes + 127) / 128 : prior_beats;
      while (prior_next < needed) issue_prior(job, faulty, error_prior_beat);
      if (faulty && trace == "prior_outside") read(job.prior + prior_beats * BEAT, 1);
      if (faulty && trace == "prior_past_cut") begin
        repeat (5) tick();
        issue_prior(job, faulty, error_prior_beat);
      end
      if (faulty && trace == "est_past_cut") begin
        repeat (5) tick();
        issue_estimate(job, cut / per_prb + 1, faulty, -1);
      end
    end
    if (estimates && !(faulty && trace == "est_missing")) write_llrs(job, cut * re_bytes, 1);
  endtask

  task automatic issue_prior(job_t job, bit faulty, int error_prior_beat);
    longint unsigned address = job.prior + prior_next * BEAT;
    int unsigned beats = least(least(4, prior_beats - prior_next), page_left(address));
    int error_beat = -1;
    logic [3:0] id = 0;
    int unsigned dropped = 0;
    prior_bursts++;
    if (faulty && trace == "prior_4k" && !faulted && beats < 4 && prior_beats - prior_next >= 4) begin
      faulted = 1;
      beats   = 4;
    end
    if (faulty && trace == "prior_skip" && prior_bursts == 3) begin
      prior_next++;
      address += BEAT;
      beats = least(least(4, prior_beats - prior_next), page_left(address));
    end
    if (faulty && trace == "prior_arid" && prior_bursts == 2) id = 4'd1;
    if (faulty && trace == "prior_last_missing" && beats > 1 && prior_next + beats + 1 >= prior_beats)
      dropped = 1;
    if (error_prior_beat >= int'(prior_next) && error_prior_beat < int'(prior_next + beats))
      error_beat = error_prior_beat - int'(prior_next);
    if (beats > dropped)
      read(address, beats - dropped, '0, error_beat, id,
           (faulty && trace == "prior_rready" && prior_bursts == 2) ? beats - 1 - dropped : -1);
    if (error_beat >= 0 && error_prior_beat * 128 / int'(re_bytes) < int'(cut))
      cut = error_prior_beat * 128 / re_bytes;
    prior_next += beats;

    // A burst chosen before the error beat was taken still goes out
    if (trace == "legal_late" && error_beat == int'(beats) - 1 && prior_next < prior_beats) begin
      address = job.prior + prior_next * BEAT;
      beats   = least(least(4, prior_beats - prior_next), page_left(address));
      read(address, beats);
      prior_next += beats;
    end
    if (faulty && trace == "prior_twice" && prior_bursts == 2)
      read(address + (beats - 1) * BEAT, 1);
  endtask

  job_t jobs[3];

  initial begin
    int error_prior_beat = -1;
    int error_est_beat = -1;
    void'($value$plusargs("trace=%s", trace));
    case_name = trace;
    if (trace == "legal_cut" || trace == "prior_past_cut" || trace == "est_past_cut")
      error_prior_beat = 7;
    if (trace == "legal_late") error_prior_beat = 9;
    if (trace == "legal_est_error") error_est_beat = 7;
    estimates_on = trace != "release_101" && trace != "release_11";

    // SIC 64x4 on a slot, then SOFT in place on it with B = 24, the y rows
    // one beat into their 4 KB page so that a page boundary cuts an RE, the
    // priors one beat below a page boundary, so that the first sample run
    // crosses it and the first prior and estimate bursts are the same; then
    // SOFT with one QPSK layer at 16 antennas, B = 2 and 64 REs a beat, so
    // that the sample runs of up to six PRBs share a beat
    jobs[0] = '{
        op: 0,
        ant: 64,
        layers: 4,
        nsym: 2,
        prb_first: 10,
        prb_count: 3,
        qam: 32'h0000_002F,
        y: 64'h20_0080,
        y_stride: 64'h4000,
        h: 64'h30_0000,
        h_stride: 64'h400,
        llr: 64'h40_0000,
        prior: 0,
        tag: 32'h11
    };
    jobs[1] = jobs[0];
    jobs[1].op = 2;
    jobs[1].prior = 64'h50_0F80;
    jobs[1].llr = 64'h50_0F80;
    jobs[1].tag = 32'h12;
    jobs[2] = '{
        op: 2,
        ant: 16,
        layers: 1,
        nsym: 1,
        prb_first: 100,
        prb_count: 8,
        qam: 32'h0,
        y: 64'h60_0000,
        y_stride: 64'h0,
        h: 64'h61_0000,
        h_stride: 64'h80,
        llr: 64'h62_0000,
        prior: 64'h63_0000,
        tag: 32'h13
    };

    repeat (3) tick();
    rst_n = 1;
    tick();
    reg_write(12'h020, 32'(DESC_BASE));
    reg_write(12'h024, 32'(DESC_BASE >> 32));
    reg_write(12'h028, RING_SIZE);
    reg_write(12'h040, 32'(CPL_BASE));
    reg_write(12'h044, 32'(CPL_BASE >> 32));
    reg_write(12'h048, RING_SIZE);
    reg_read(12'h01C, trace == "release_101" ? 32'h0000_1040 : 32'h0001_1040);
    reg_read(12'h004,
             trace == "release_101" ? 32'h0001_0001 :
                      trace == "release_11" ? 32'h0001_0100 : 32'h0001_0200);

    fetch(0, jobs[0]);
    fetch(1, jobs[1]);
    run_job(jobs[0], trace == "sic_outside");
    completion(0);
    fetch(2, jobs[2]);
    if (trace == "soft_passed_over") begin
      run_job(jobs[2], 0);
      completion(1);
    end else begin
      if (trace != "soft_no_reads" && trace != "release_101")
        run_job(jobs[1], 1, error_prior_beat, error_est_beat);
      completion(1);
      if (trace != "release_101") run_job(jobs[2], 0);
    end
    completion(2);
    repeat (4) tick();
    $display(
        "PASS %s: no rule broken, %0d y bursts waited for priors, %0d estimate bursts, %0d that could be either",
        trace, y_waits, cover_hits.exists("estimate_burst") ? cover_hits["estimate_burst"] : 0,
        cover_hits.exists("estimate_or_prior") ? cover_hits["estimate_or_prior"] : 0);
    $finish;
  end

endmodule
