// Read rules of op SOFT on the ports of gsic_top: the prior stream of each
// job, the y bursts that wait for it, and the areas a SIC or MMSE job reads
module gsic_prior_checker #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16,
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    // Reads are told apart by word offset
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [11:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,

    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [           3:0] m_axi_arid,
    input wire [AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire [           3:0] m_axi_rid,
    input wire [        1023:0] m_axi_rdata,
    input wire [           1:0] m_axi_rresp,
    input wire                  m_axi_awvalid,
    input wire                  m_axi_awready,
    input wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [           7:0] m_axi_awlen
);
  import gsic_tb_pkg::axil_write_t;
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::gsic_axil_writes;
  import gsic_tb_pkg::hit;
  import gsic_tb_pkg::merge_strobes;
  import gsic_tb_pkg::note;
  `include "gsic_defs.vh"

  localparam longint unsigned BEAT = 128;
  localparam longint unsigned PAGE_BEATS = 32;
  localparam longint unsigned ADDRESS_MASK = (64'd1 << AXI_ADDR_W) - 1;
  localparam longint unsigned DESC_ENTRY = 64;
  localparam longint unsigned CPL_ENTRY = 16;
  localparam int unsigned SUBCARRIERS = 12;

  // Bursts already chosen for issue when an error beat is taken still go
  // out: at most two, whose ARVALID rises within two cycles of that beat
  localparam longint unsigned LATE_CYCLES = 2;
  localparam int unsigned LATE_BURSTS = 2;

  localparam logic [11:0] CTRL_OFFSET = 12'h008;
  // A queue reset stops the issue of reads two cycles after the W handshake
  // of its CTRL write (interface specification, section Queue reset)
  localparam longint unsigned QRESET_REACH = 2;
  localparam logic [11:0] DESC_BASE_LO_OFFSET = 12'h020;
  localparam logic [11:0] DESC_BASE_HI_OFFSET = 12'h024;
  localparam logic [11:0] DESC_SIZE_OFFSET = 12'h028;
  localparam logic [11:0] CPL_BASE_LO_OFFSET = 12'h040;
  localparam logic [11:0] CPL_BASE_HI_OFFSET = 12'h044;
  localparam logic [11:0] CPL_SIZE_OFFSET = 12'h048;
  localparam int QRESET_BIT = 1;
  localparam logic [11:0] VERSION_OFFSET = 12'h004;
  localparam logic [11:0] CAPS_OFFSET = 12'h01C;
  localparam logic [31:0] VERSION_1_0_1 = 32'h0001_0001;
  localparam int CAPS_SOFT_FLAG = 16;
  localparam longint unsigned SIZE_RESET = 256;

  // Descriptor fields with the address rule and with the stride rule
  localparam int ADDRESS_FIELDS[3] = '{DESC_Y_LSB, DESC_H_LSB, DESC_LLR_LSB};
  localparam int STRIDE_FIELDS[2] = '{DESC_Y_STRIDE_LSB, DESC_H_STRIDE_LSB};

  typedef enum logic [2:0] {
    BURST_STALE,
    BURST_FETCH,
    BURST_H,
    BURST_Y,
    BURST_PRIOR
  } kind_t;

  // One descriptor as fetched, and the progress of its job's reads. The
  // linter counts no use of a member through a handle.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class job_c;
    int unsigned index;
    bit runs;
    logic [3:0] op;
    int unsigned ant;
    int unsigned layers;
    int unsigned nsym;
    int unsigned prb_first;
    int unsigned prb_count;
    longint unsigned y;
    longint unsigned y_stride;
    longint unsigned h;
    longint unsigned h_stride;
    longint unsigned prior;
    logic [31:0] tag;

    int unsigned re_bytes;
    int unsigned res;
    int unsigned prior_beats;
    int unsigned y_chunk_beats;
    int unsigned h_chunk_beats;

    bit started;
    bit passed_over;
    bit ended;
    int unsigned open_bursts;
    int unsigned prior_next;
    int unsigned y_prb;
    int unsigned y_symbol;
    int unsigned y_beat;
    bit y_done;
    int unsigned h_taken[];
    int unsigned h_low;
    bit cut_set;
    bit prior_cut;
    int unsigned cut;
    longint unsigned cut_cycle;
    int unsigned late_bursts;
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct {
    kind_t           kind;
    job_c            job;
    int unsigned     beats;
    longint unsigned address;
    int unsigned     first;
    int unsigned     prb;
    int unsigned     symbol;
    int unsigned     index;
  } burst_t;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;

  gsic_axil_writes axil_writes = new();
  logic [63:0] desc_base;
  longint unsigned desc_size;
  logic [63:0] cpl_base;
  longint unsigned cpl_size;
  int unsigned fetch_index;
  bit resetting;
  // Cycle of the last queue reset write, and no AR offered by then is new
  longint unsigned reset_start;
  longint unsigned last_rise;
  bit soft_build;
  logic [11:0] register_reads[$];

  job_c fetched[$];
  job_c current;
  burst_t bursts[$];
  int unsigned beat_in_burst;
  longint unsigned now;
  longint unsigned offered;
  bit ar_waiting;
  int unsigned jobs_followed;
  int unsigned soft_jobs_followed;
  int unsigned prior_bursts_seen;

  function automatic longint unsigned masked(longint unsigned address);
    return address & ADDRESS_MASK;
  endfunction

  // Whole burst inside [base, base + size), addresses wrapping
  function automatic bit inside_area(longint unsigned address, int unsigned beats,
                                     longint unsigned base, longint unsigned size);
    longint unsigned offset = masked(address - base);
    return offset < size && offset + longint'(beats) * BEAT <= size;
  endfunction

  function automatic int unsigned page_left(longint unsigned address);
    return int'(PAGE_BEATS - ((address >> AXI_BEAT_SHIFT) % PAGE_BEATS));
  endfunction

  function automatic int unsigned smallest(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  function automatic string job_text(job_c job);
    return $sformatf("job tag %h (ring index %0d)", job.tag, job.index);
  endfunction

  // Descriptor rules of release 1.1
  function automatic bit desc_runs(logic [DESC_W-1:0] desc);
    logic [3:0] op = desc[DESC_OP_LSB+:DESC_OP_W];
    int unsigned ant = int'(desc[DESC_ANT_LSB+:DESC_ANT_W]);
    int unsigned layers = int'(desc[DESC_LAYERS_LSB+:DESC_LAYERS_W]);
    int unsigned nsym = int'(desc[DESC_NSYM_LSB+:DESC_NSYM_W]);
    int unsigned prb_first = int'(desc[DESC_PRB_FIRST_LSB+:PRB_W]);
    int unsigned prb_count = int'(desc[DESC_PRB_COUNT_LSB+:PRB_W]);
    logic [63:0] prior = desc[DESC_PRIOR_LSB+:DESC_ADDR_FIELD_W];
    bit ok = 1;
    if (op != OP_SIC && op != OP_MMSE && op != OP_SOFT) ok = 0;
    if (desc[DESC_RSV0_LSB+:DESC_RSV0_W] != '0) ok = 0;
    if (!(ant == 16 || ant == 32 || ant == 64) || ant > NUM_ANT) ok = 0;
    if (layers < 1 || layers > 16 || layers > MAX_LAYERS) ok = 0;
    if (nsym < 1 || nsym > MAX_NSYM) ok = 0;
    if (prb_count < 1 || prb_count > MAX_PRB || prb_first + prb_count > MAX_PRB) ok = 0;
    if (desc[DESC_RSV1_LSB+:DESC_RSV1_W] != '0 || desc[DESC_RSV2_LSB+:DESC_RSV2_W] != '0) ok = 0;
    for (int l = 0; l < 16; l++) begin
      if (l >= int'(layers) && desc[DESC_QAM_LSB+2*l+:2] != 2'd0) ok = 0;
    end
    if (desc[DESC_SIGMA2_LSB+:DESC_SIGMA2_W] == '0) ok = 0;
    foreach (ADDRESS_FIELDS[f]) begin
      logic [63:0] address = desc[ADDRESS_FIELDS[f]+:DESC_ADDR_FIELD_W];
      if (address[AXI_BEAT_SHIFT-1:0] != '0 || (address >> AXI_ADDR_W) != 0) ok = 0;
    end
    foreach (STRIDE_FIELDS[f]) begin
      if (desc[STRIDE_FIELDS[f]+:AXI_BEAT_SHIFT] != '0) ok = 0;
    end
    if (op == OP_SOFT) begin
      if (prior == '0 || prior[AXI_BEAT_SHIFT-1:0] != '0 || (prior >> AXI_ADDR_W) != 0) ok = 0;
    end else if (prior != '0 || desc[DESC_PRIOR_EXP_LSB+:DESC_PRIOR_EXP_W] != '0) begin
      ok = 0;
    end
    if (desc[DESC_RSV4_LSB+:DESC_RSV4_W] != '0) ok = 0;
    return ok;
  endfunction

  function automatic job_c new_job(logic [DESC_W-1:0] desc, int unsigned index, bit fetch_ok);
    job_c job = new();
    logic [31:0] qam = desc[DESC_QAM_LSB+:DESC_QAM_W];
    job.index = index;
    job.runs = fetch_ok && desc_runs(desc) &&
        (soft_build || desc[DESC_OP_LSB+:DESC_OP_W] != OP_SOFT);
    job.op = desc[DESC_OP_LSB+:DESC_OP_W];
    job.ant = int'(desc[DESC_ANT_LSB+:DESC_ANT_W]);
    job.layers = int'(desc[DESC_LAYERS_LSB+:DESC_LAYERS_W]);
    job.nsym = int'(desc[DESC_NSYM_LSB+:DESC_NSYM_W]);
    job.prb_first = int'(desc[DESC_PRB_FIRST_LSB+:PRB_W]);
    job.prb_count = int'(desc[DESC_PRB_COUNT_LSB+:PRB_W]);
    job.y = desc[DESC_Y_LSB+:DESC_ADDR_FIELD_W];
    job.y_stride = longint'(desc[DESC_Y_STRIDE_LSB+:DESC_STRIDE_W]);
    job.h = desc[DESC_H_LSB+:DESC_ADDR_FIELD_W];
    job.h_stride = longint'(desc[DESC_H_STRIDE_LSB+:DESC_STRIDE_W]);
    job.prior = desc[DESC_PRIOR_LSB+:DESC_ADDR_FIELD_W];
    job.tag = desc[DESC_TAG_LSB+:TAG_W];
    if (!job.runs) return job;

    job.re_bytes = 0;
    for (int l = 0; l < int'(job.layers); l++) job.re_bytes += 2 * (int'(qam[2*l+:2]) + 1);
    job.res = SUBCARRIERS * job.nsym * job.prb_count;
    job.prior_beats = (job.op == OP_SOFT) ? int'((longint'(job.res) * job.re_bytes + BEAT - 1) / BEAT) : 0;
    job.y_chunk_beats = SUBCARRIERS * job.ant * 4 / int'(BEAT);
    job.h_chunk_beats = (job.layers * job.ant * 4 + int'(BEAT) - 1) / int'(BEAT);
    job.h_taken = new[job.prb_count];
    foreach (job.h_taken[p]) job.h_taken[p] = 0;
    job.cut = job.res;
    return job;
  endfunction

  // y of the job: chunk (PRB p, symbol t) and the REs of its beats
  function automatic longint unsigned y_chunk(job_c job, int unsigned prb, int unsigned symbol);
    return masked(job.y + longint'(symbol) * job.y_stride +
                  longint'(SUBCARRIERS) * (longint'(job.prb_first) + longint'(prb)) * longint'(job.ant) * 4
        );
  endfunction

  function automatic int unsigned first_subcarrier(job_c job, int unsigned beat);
    if (job.ant == 16) return 2 * beat;
    if (job.ant == 32) return beat;
    return beat / 2;
  endfunction

  function automatic int unsigned last_subcarrier(job_c job, int unsigned beat);
    return (job.ant == 16) ? 2 * beat + 1 : first_subcarrier(job, beat);
  endfunction

  function automatic int unsigned re_of(job_c job, int unsigned prb, int unsigned symbol,
                                        int unsigned subcarrier);
    return (prb * job.nsym + symbol) * SUBCARRIERS + subcarrier;
  endfunction

  function automatic longint unsigned y_next_address(job_c job);
    return masked(y_chunk(job, job.y_prb, job.y_symbol) + longint'(job.y_beat) * BEAT);
  endfunction

  function automatic int unsigned y_next_beats(job_c job);
    return smallest(
        smallest(
            AXI_BURST_MAX_BEATS, job.y_chunk_beats - job.y_beat
        ),
        page_left(
            y_next_address(job))
    );
  endfunction

  function automatic int unsigned y_next_re(job_c job);
    if (job.y_done) return job.res;
    return re_of(job, job.y_prb, job.y_symbol, first_subcarrier(job, job.y_beat));
  endfunction

  function automatic bit in_y_area(job_c job, longint unsigned address, int unsigned beats);
    for (int unsigned t = 0; t < job.nsym; t++) begin
      if (inside_area(
              address, beats, y_chunk(job, 0, t), longint'(job.prb_count * job.y_chunk_beats) * BEAT
          ))
        return 1;
    end
    return 0;
  endfunction

  // The PRB whose H chunk holds the burst, searched from the lowest PRB whose
  // H is not yet read in full, so that overlapping strides stay in order
  function automatic int h_prb(job_c job, longint unsigned address, int unsigned beats);
    for (int unsigned step = 0; step < job.prb_count; step++) begin
      int unsigned prb = (job.h_low + step) % job.prb_count;
      if (inside_area(
              address,
              beats,
              masked(
                  job.h + (longint'(job.prb_first) + longint'(prb)) * job.h_stride
              ),
              longint'(job.h_chunk_beats) * BEAT
          ))
        return int'(prb);
    end
    return -1;
  endfunction

  // First RE with a byte in prior beat i, and the beats that hold every byte
  // of the REs below a count
  function automatic int unsigned prior_first_re(job_c job, int unsigned beat);
    return int'((longint'(beat) * BEAT) / longint'(job.re_bytes));
  endfunction

  function automatic int unsigned prior_beats_below(job_c job, int unsigned res);
    return int'((longint'(res) * job.re_bytes + BEAT - 1) / BEAT);
  endfunction

  function automatic int unsigned prior_needed(job_c job);
    if (job.op != OP_SOFT) return 0;
    return prior_beats_below(job, smallest(job.cut, job.res));
  endfunction

  function automatic string cut_text(job_c job);
    return job.cut_set ? $sformatf("read cut at RE %0d", job.cut) : "no read cut";
  endfunction

  // Every read the job still owes has been issued and has returned, and no
  // burst chosen before its last error beat can still come
  function automatic bit reads_over(job_c job, longint unsigned rise);
    return job.open_bursts == 0 && y_next_re(job) >= smallest(job.cut, job.res) && job.prior_next >=
        prior_needed(job) && !(job.cut_set && rise <= job.cut_cycle + LATE_CYCLES);
  endfunction

  function automatic void lower_cut(job_c job, int unsigned re);
    if (re >= job.cut) return;
    job.cut = re;
    job.cut_set = 1;
    job.cut_cycle = now;
    job.late_bursts = 0;
  endfunction

  // At the job's end the stream is read in full, or up to the read cut
  function automatic void check_stream_done(job_c job, string when);
    if (!job.runs || job.op != OP_SOFT || job.passed_over) return;
    a_prior_complete :
    assert (job.prior_next >= prior_needed(job))
    else
      fail($sformatf(
           "prior stream complete: %s ended (%s) with %0d of the %0d beats needed from %h requested (stream of %0d beats, %s)",
           job_text(
               job
           ),
           when,
           job.prior_next,
           prior_needed(
               job
           ),
           job.prior,
           job.prior_beats,
           cut_text(
               job
           )
           ));
  endfunction

  // A burst in the job's areas, or in the few beats past its prior stream
  // where an overrun would land
  function automatic bit job_area(job_c job, longint unsigned address, int unsigned beats);
    if (job.op == OP_SOFT && inside_area(
            address, beats, job.prior, (longint'(job.prior_beats) + AXI_BURST_MAX_BEATS) * BEAT
        ))
      return 1;
    return in_y_area(job, address, beats) || h_prb(job, address, beats) >= 0;
  endfunction

  // The job a read starts: the oldest that can run and whose areas hold
  // the read, or the oldest that can run
  function automatic job_c next_job(longint unsigned address, int unsigned beats);
    job_c oldest = null;
    foreach (fetched[i]) begin
      if (fetched[i].runs && !fetched[i].started && !fetched[i].passed_over) begin
        if (oldest == null) oldest = fetched[i];
        if (job_area(fetched[i], address, beats)) return fetched[i];
      end
    end
    return oldest;
  endfunction

  // A job passed over by a later one never read, as release 1.0.1 does
  // with a SOFT descriptor, and is followed no further
  task automatic start_job(longint unsigned address, int unsigned beats);
    current = next_job(address, beats);
    a_read_has_job :
    assert (current != null)
    else
      fail($sformatf(
           "job areas: read burst at %h with no job left to run (descriptors fetched and not completed %0d, ARVALID from cycle %0d, last queue reset written in cycle %0d)",
           address,
           fetched.size(),
           last_rise,
           reset_start
           ));
    if (current == null) return;
    foreach (fetched[i]) begin
      if (fetched[i] == current) break;
      if (fetched[i].runs && !fetched[i].started) fetched[i].passed_over = 1;
    end
    current.started = 1;
    jobs_followed++;
    if (current.op == OP_SOFT) begin
      soft_jobs_followed++;
      hit("prior_job");
    end
  endtask

  task automatic take_prior(job_c job, longint unsigned address, int unsigned beats,
                            longint unsigned rise, ref burst_t burst);
    int unsigned first = int'(masked(address - job.prior) / BEAT);
    int unsigned left = job.prior_beats - job.prior_next;
    int unsigned expected;
    a_prior_inside :
    assert (inside_area(address, beats, job.prior, longint'(job.prior_beats) * BEAT))
    else
      fail($sformatf(
           "prior burst inside the stream: %s burst at %h of %0d beats lies outside beats %h to %h",
           job_text(
               job
           ),
           address,
           beats,
           job.prior,
           masked(
               job.prior + (longint'(job.prior_beats) - 1) * BEAT
           )
           ));
    a_prior_once :
    assert (first >= job.prior_next)
    else
      fail($sformatf(
           "prior beats once each: %s burst at %h requests beat %0d again, beats 0 to %0d were already requested",
           job_text(
               job
           ),
           address,
           first,
           job.prior_next - 1
           ));
    a_prior_address_order :
    assert (first == job.prior_next)
    else
      fail($sformatf(
           "prior bursts in address order: %s burst at %h starts at beat %0d, so beats %0d to %0d are skipped",
           job_text(
               job
           ),
           address,
           first,
           job.prior_next,
           first - 1
           ));
    expected = smallest(smallest(AXI_BURST_MAX_BEATS, left), page_left(address));
    a_prior_burst_cut :
    assert (beats == expected)
    else
      fail($sformatf(
           "prior burst cut: %s burst at %h has %0d beats, min(4, %0d beats left, %0d to the next 4 KB boundary) is %0d",
           job_text(
               job
           ),
           address,
           beats,
           left,
           page_left(
               address
           ),
           expected
           ));
    a_prior_arid :
    assert (m_axi_arid == '0)
    else
      fail($sformatf(
           "read IDs: %s prior burst at %h has ARID %0d, every read uses ARID 0",
           job_text(
               job
           ),
           address,
           m_axi_arid
           ));

    // Past the cut only the bursts already chosen for issue
    if (job.cut_set && prior_first_re(job, first) >= job.cut) begin
      a_prior_stop_at_cut :
      assert (rise <= job.cut_cycle + LATE_CYCLES && job.late_bursts < LATE_BURSTS)
      else
        fail($sformatf(
             "prior stop at the cut: %s burst at %h (beat %0d, first RE %0d) issued at or past the read cut at RE %0d, its ARVALID %0d cycles after the error beat, %0d such bursts before it",
             job_text(
                 job
             ),
             address,
             first,
             prior_first_re(
                 job, first
             ),
             job.cut,
             longint'(rise - job.cut_cycle),
             job.late_bursts
             ));
      job.late_bursts++;
      hit("prior_late_burst");
    end
    if (beats < AXI_BURST_MAX_BEATS && beats < left) hit("prior_page_cut");

    job.prior_next = first + beats;
    prior_bursts_seen++;
    burst.kind  = BURST_PRIOR;
    burst.first = first;
  endtask

  // Every prior beat that holds a byte of an RE of the y burst has had its
  // AR handshake. Once a prior error has set a cut, only the REs before it
  // count, because no prior burst past it is issued.
  task automatic take_y(job_c job, longint unsigned address, int unsigned beats, ref burst_t burst);
    int unsigned expected = y_next_beats(job);
    int unsigned first_re = y_next_re(job);
    int unsigned last_re = re_of(
        job, job.y_prb, job.y_symbol, last_subcarrier(job, job.y_beat + beats - 1)
    );
    int unsigned used_re = last_re;
    // The burst's last RE at its full length, which the order rule waits for
    // unless the cut clause lets it go
    int unsigned whole_last_re = re_of(
        job, job.y_prb, job.y_symbol, last_subcarrier(job, job.y_beat + expected - 1)
    );
    int unsigned whole_beats;
    a_y_burst_cut :
    assert (beats == expected || (job.cut_set && beats < expected))
    else
      fail($sformatf(
           "y burst cut: %s y burst at %h has %0d beats, min(4, beats left in the chunk, beats to 4 KB) is %0d",
           job_text(
               job
           ),
           address,
           beats,
           expected
           ));
    if (job.prior_cut && last_re >= job.cut) used_re = job.cut - 1;
    if (job.op == OP_SOFT && used_re >= first_re && used_re < job.res) begin
      a_y_after_prior :
      assert (longint'(job.prior_next) * BEAT >= (longint'(used_re) + 1) * longint'(job.re_bytes))
      else
        fail($sformatf(
             "y after its priors: %s y burst at %h reads REs %0d to %0d, whose prior bytes end in beat %0d at %h, but prior beats are requested only up to beat %0d",
             job_text(
                 job
             ),
             address,
             first_re,
             last_re,
             prior_beats_below(
                 job, used_re + 1
             ) - 1,
             masked(
                 job.prior + (longint'(prior_beats_below(job, used_re + 1)) - 1) * BEAT
             ),
             int'(job.prior_next) - 1
             ));
      if (prior_beats_below(job, used_re + 1) == job.prior_next) hit("prior_y_waited");
      whole_beats = prior_beats_below(job, whole_last_re + 1);
      if (job.prior_cut && first_re < job.cut && whole_beats > job.prior_next)
        hit("prior_y_freed_by_cut");
    end

    burst.kind = BURST_Y;
    burst.prb = job.y_prb;
    burst.symbol = job.y_symbol;
    burst.first = job.y_beat;
    job.y_beat += beats;
    if (job.y_beat >= job.y_chunk_beats) begin
      job.y_beat = 0;
      job.y_symbol++;
      if (job.y_symbol == job.nsym) begin
        job.y_symbol = 0;
        job.y_prb++;
        if (job.y_prb == job.prb_count) job.y_done = 1;
      end
    end
  endtask

  // A read of the running job, sorted into prior, y and H
  task automatic take_read(longint unsigned address, int unsigned beats, longint unsigned rise,
                           ref burst_t burst);
    job_c job;
    job_c following;
    bit   stays;
    bit   at_prior_cursor;
    int   prb;

    // Once the running job owes no read, a burst starts the next job unless
    // it lies only in the running job's areas
    if (current != null && reads_over(current, rise)) begin
      following = next_job(address, beats);
      stays = following == null ||
          (job_area(current, address, beats) && !job_area(following, address, beats));
      if (!stays) begin
        current.ended = 1;
        current = null;
      end
    end
    if (current == null) start_job(address, beats);
    if (current == null) return;
    job = current;
    burst.job = job;
    job.open_bursts++;

    at_prior_cursor = job.op == OP_SOFT && job.prior_next < job.prior_beats &&
        address == masked(job.prior + longint'(job.prior_next) * BEAT);
    prb = h_prb(job, address, beats);
    if (at_prior_cursor) begin
      take_prior(job, address, beats, rise, burst);
    end else if (!job.y_done && address == y_next_address(job)) begin
      take_y(job, address, beats, burst);
    end else if (prb >= 0) begin
      burst.kind = BURST_H;
      burst.prb  = prb;
      job.h_taken[prb] += beats;
      while (job.h_low < job.prb_count && job.h_taken[job.h_low] >= job.h_chunk_beats) job.h_low++;
    end else begin
      a_y_job_order :
      assert (!in_y_area(job, address, beats))
      else
        fail($sformatf(
             "y reads in job order: %s y burst at %h of %0d beats, the next y burst in job order is at %h (PRB %0d, symbol %0d)",
             job_text(
                 job
             ),
             address,
             beats,
             y_next_address(
                 job
             ),
             job.prb_first + job.y_prb,
             job.y_symbol
             ));

      // Anything else a SOFT job reads is judged as a prior burst
      a_job_areas :
      assert (job.op == OP_SOFT)
      else
        fail($sformatf(
             "job areas: %s (op %0d) reads %0d beats at %h, outside its H, y and descriptor areas",
             job_text(
                 job
             ),
             job.op,
             beats,
             address
             ));
      take_prior(job, address, beats, rise, burst);
    end
  endtask

  // R beats in issue order, one ID
  task automatic take_beat();
    burst_t burst;
    job_c job;
    int unsigned lane;
    if (bursts.size() == 0) return;
    burst = bursts[0];
    job   = burst.job;
    if (burst.kind == BURST_FETCH) begin
      lane = int'(masked(desc_base + longint'(burst.index) * DESC_ENTRY) % BEAT);
      fetched.push_back(new_job(m_axi_rdata[8*lane+:DESC_W], burst.index, m_axi_rresp < RESP_SLVERR
                        ));
    end
    if (burst.kind == BURST_PRIOR) begin
      a_prior_rid :
      assert (m_axi_rid == '0)
      else
        fail($sformatf(
             "read IDs: %s prior beat %0d returned with RID %0d, the block reads with ARID 0",
             job_text(
                 job
             ),
             burst.first + beat_in_burst,
             m_axi_rid
             ));
    end

    // Error beats set the cut of their job
    if (m_axi_rresp >= RESP_SLVERR && job != null && !job.ended) begin
      case (burst.kind)
        BURST_H: lower_cut(job, burst.prb * job.nsym * SUBCARRIERS);
        BURST_Y:
        lower_cut(job, re_of(
                  job, burst.prb, burst.symbol, first_subcarrier(job, burst.first + beat_in_burst)
                  ));
        BURST_PRIOR: begin
          lower_cut(job, prior_first_re(job, burst.first + beat_in_burst));
          job.prior_cut = 1;
          hit("prior_error_beat");
        end
        default: ;
      endcase
    end

    beat_in_burst++;
    if (beat_in_burst == burst.beats) begin
      beat_in_burst = 0;
      if (job != null && job.open_bursts != 0) job.open_bursts--;
      void'(bursts.pop_front());
    end
  endtask

  task automatic take_address(longint unsigned address, int unsigned beats, longint unsigned rise);
    burst_t burst;
    burst.kind = BURST_STALE;
    burst.job = null;
    burst.beats = beats;
    burst.address = address;
    last_rise = rise;
    if (resetting || rise <= reset_start + QRESET_REACH) begin
      // Reads issued while a queue reset takes effect, or offered before it
      // stopped the issue and taken after, belong to no job
    end else if (beats == 1 && address == masked(
            (desc_base + longint'(fetch_index) * DESC_ENTRY) & ~(BEAT - 1)
        )) begin
      burst.kind  = BURST_FETCH;
      burst.index = fetch_index;
      fetch_index = int'((longint'(fetch_index) + 1) % desc_size);
    end else begin
      take_read(address, beats, rise, burst);
    end
    bursts.push_back(burst);
  endtask

  // A completion write ends the oldest descriptor fetched
  task automatic take_completion();
    job_c job;
    if (fetched.size() == 0) return;
    job = fetched.pop_front();
    check_stream_done(job, "at its completion write");
    job.ended = 1;
    if (current == job) current = null;
  endtask

  function automatic bit in_cpl_ring(longint unsigned address);
    return masked(address - cpl_base) < cpl_size * CPL_ENTRY;
  endfunction

  task automatic take_register(axil_write_t write);
    logic [8:0] size;
    case (write.offset)
      DESC_BASE_LO_OFFSET:
      desc_base[31:0] =
          merge_strobes(desc_base[31:0], write.data, write.strobe) & ~32'(DESC_ENTRY - 1);
      DESC_BASE_HI_OFFSET:
      desc_base[63:32] = merge_strobes(desc_base[63:32], write.data, write.strobe);
      CPL_BASE_LO_OFFSET:
      cpl_base[31:0] =
          merge_strobes(cpl_base[31:0], write.data, write.strobe) & ~32'(CPL_ENTRY - 1);
      CPL_BASE_HI_OFFSET:
      cpl_base[63:32] = merge_strobes(cpl_base[63:32], write.data, write.strobe);
      DESC_SIZE_OFFSET: begin
        size = 9'(merge_strobes(32'(desc_size), write.data, write.strobe));
        if (size >= 9'd2 && size <= 9'd256) desc_size = longint'(size);
      end
      CPL_SIZE_OFFSET: begin
        size = 9'(merge_strobes(32'(cpl_size), write.data, write.strobe));
        if (size >= 9'd2 && size <= 9'd256) cpl_size = longint'(size);
      end
      CTRL_OFFSET:
      if (write.strobe[0] && write.data[QRESET_BIT]) begin
        resetting   = 1;
        reset_start = now;
      end
      default: ;
    endcase
  endtask

  // The queue reset has taken effect by its B response: every job and
  // prefetched descriptor is dropped and the ring starts again at index 0
  task automatic queue_reset();
    resetting   = 0;
    fetch_index = 0;
    fetched.delete();
    current = null;
    foreach (bursts[i]) begin
      bursts[i].kind = BURST_STALE;
      bursts[i].job  = null;
    end
  endtask

  // The bookkeeping below updates in order within one edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    axil_write_t write;
    longint unsigned rise;
    if (!rst_n) begin
      axil_writes.clear();
      soft_build = 1;
      register_reads.delete();
      desc_base = '0;
      desc_size = SIZE_RESET;
      cpl_base = '0;
      cpl_size = SIZE_RESET;
      fetch_index = 0;
      resetting = 0;
      reset_start = 0;
      fetched.delete();
      current = null;
      bursts.delete();
      beat_in_burst = 0;
      now = 0;
      offered = 0;
      ar_waiting = 0;
      jobs_followed = 0;
      soft_jobs_followed = 0;
      prior_bursts_seen = 0;
    end else begin
      now++;
      rise = ar_waiting ? offered : now;
      if (m_axi_arvalid && !ar_waiting) offered = now;
      ar_waiting = m_axi_arvalid && !m_axi_arready;

      if (s_axil_awvalid && s_axil_awready) axil_writes.take_address(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) axil_writes.take_beat(s_axil_wdata, s_axil_wstrb);
      if (axil_writes.pair()) take_register(axil_writes.newest());
      if (s_axil_bvalid && s_axil_bready && axil_writes.answer(
              write
          ) && write.offset == CTRL_OFFSET && write.strobe[0] && write.data[QRESET_BIT])
        queue_reset();

      // A build that reads CAPS.SOFT 0 or VERSION 1.0.1 refuses op SOFT
      if (s_axil_rvalid && s_axil_rready && register_reads.size() != 0) begin
        case (register_reads.pop_front())
          CAPS_OFFSET: soft_build = s_axil_rdata[CAPS_SOFT_FLAG];
          VERSION_OFFSET: soft_build = s_axil_rdata != VERSION_1_0_1;
          default: ;
        endcase
      end
      if (s_axil_arvalid && s_axil_arready) register_reads.push_back({s_axil_araddr[11:2], 2'b00});

      if (r_fire) take_beat();
      if (ar_fire) take_address(masked(longint'(m_axi_araddr)), int'(m_axi_arlen) + 1, rise);
      if (aw_fire && m_axi_awlen == 8'd0 && in_cpl_ring(longint'(m_axi_awaddr))) take_completion();
    end
  end
  /* verilator lint_on BLKSEQ */

  final
    note($sformatf(
         "prior checker: %0d jobs followed from their reads, %0d of them SOFT with %0d prior bursts",
         jobs_followed,
         soft_jobs_followed,
         prior_bursts_seen
         ));

endmodule
