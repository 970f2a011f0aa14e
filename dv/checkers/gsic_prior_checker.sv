// Read rules of op SOFT on the ports of gsic_top: the prior stream and the
// estimate read of each job, the y bursts that wait for the priors, and the
// areas a SIC or MMSE job reads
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
  localparam logic [31:0] VERSION_1_1 = 32'h0001_0100;
  localparam int CAPS_SOFT_FLAG = 16;
  localparam longint unsigned SIZE_RESET = 256;

  // Sample runs of the estimate read: min(nsym, 4) runs of 12 / runs REs
  localparam int unsigned SAMPLE_RUNS_MAX = 4;

  // The estimate and prior bursts can often be told apart only later, when
  // one interpretation of the bursts so far breaks a rule. More readings
  // than this at once stop the run, because the check can no longer follow.
  localparam int unsigned READINGS_MAX = 64;

  // Descriptor fields with the address rule and with the stride rule
  localparam int ADDRESS_FIELDS[3] = '{DESC_Y_LSB, DESC_H_LSB, DESC_LLR_LSB};
  localparam int STRIDE_FIELDS[2] = '{DESC_Y_STRIDE_LSB, DESC_H_STRIDE_LSB};

  typedef enum logic [2:0] {
    BURST_STALE,
    BURST_FETCH,
    BURST_H,
    BURST_Y,
    BURST_PRIOR_AREA
  } kind_t;

  // A burst into the prior stream as one reading sees it: a prior burst, an
  // estimate burst of PRB prb, or either of the two where readings that
  // differ only in which of two equal bursts was which have been merged
  typedef struct {
    bit          prior;
    bit          estimate;
    int unsigned first;
    int unsigned beats;
    int unsigned prb_low;
    int unsigned prb_high;
    bit          page_cut;
    bit          shared;
  } area_read_t;

  // One interpretation of the bursts a job has read in its prior stream,
  // with its cursors and its read cut. cut_low is the lowest cut that the
  // error beats so far allow and cut_high the highest, which differ only
  // after an error on a burst that either stream may have read. The linter
  // counts no write of a member through a handle.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */
  class reading_c;
    int unsigned prior_next;
    int unsigned est_prb;
    int unsigned est_run;
    int unsigned est_beat;
    bit prior_cut;
    int unsigned cut_low;
    int unsigned cut_high;
    longint unsigned cut_cycle;
    int unsigned late_bursts;
    area_read_t open[$];
    string broken;
    // A burst that fits a cursor but breaks a later rule says more than one
    // that fits no cursor, so its message wins when every reading breaks
    bit broken_fits;

    function reading_c copy();
      reading_c twin = new();
      twin.prior_next = prior_next;
      twin.est_prb = est_prb;
      twin.est_run = est_run;
      twin.est_beat = est_beat;
      twin.prior_cut = prior_cut;
      twin.cut_low = cut_low;
      twin.cut_high = cut_high;
      twin.cut_cycle = cut_cycle;
      twin.late_bursts = late_bursts;
      twin.open = open;
      twin.broken = broken;
      twin.broken_fits = broken_fits;
      return twin;
    endfunction

    function void lower(int unsigned low, int unsigned high, longint unsigned now);
      if (low < cut_low) cut_low = low;
      if (high < cut_high) begin
        cut_high = high;
        cut_cycle = now;
        late_bursts = 0;
      end
    endfunction

    // Same cursors and cut, and the same bursts open
    function bit same_state(reading_c other);
      if (prior_next != other.prior_next || est_prb != other.est_prb || est_run != other.est_run ||
          est_beat != other.est_beat || prior_cut != other.prior_cut || cut_low != other.cut_low ||
          cut_high != other.cut_high || cut_cycle != other.cut_cycle ||
          late_bursts != other.late_bursts || open.size() != other.open.size())
        return 0;
      foreach (open[i]) begin
        if (open[i].first != other.open[i].first || open[i].beats != other.open[i].beats) return 0;
      end
      return 1;
    endfunction

    // Folds in a reading of the same state: a burst either one read as prior
    // or estimate may then be either
    function void absorb(reading_c other);
      foreach (open[i]) begin
        open[i].prior = open[i].prior | other.open[i].prior;
        if (other.open[i].estimate) begin
          if (!open[i].estimate || other.open[i].prb_low < open[i].prb_low)
            open[i].prb_low = other.open[i].prb_low;
          if (!open[i].estimate || other.open[i].prb_high > open[i].prb_high)
            open[i].prb_high = other.open[i].prb_high;
          open[i].estimate = 1;
        end
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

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
    longint unsigned llr;
    logic [31:0] tag;

    int unsigned re_bytes;
    int unsigned res;
    int unsigned prior_beats;
    int unsigned y_chunk_beats;
    int unsigned h_chunk_beats;
    bit estimate;
    int unsigned sample_runs;
    int unsigned run_res;

    bit started;
    bit passed_over;
    bit ended;
    int unsigned open_bursts;
    int unsigned y_prb;
    int unsigned y_symbol;
    int unsigned y_beat;
    bit y_done;
    int unsigned h_taken[];
    int unsigned h_landed[];
    longint unsigned h_done_cycle[];
    int unsigned h_low;
    bit error_seen;
    reading_c readings[$];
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
  int unsigned estimate_bursts_seen;
  int unsigned readings_most;
  bit estimate_build;
  // The beat taken in the last cycle, its kind and whether RREADY had held it
  bit taken_before;
  kind_t taken_kind;
  bit taken_held;
  bit r_waiting;
  int unsigned area_beats_after_hold;
  longint unsigned offered_r;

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
    job.llr = desc[DESC_LLR_LSB+:DESC_ADDR_FIELD_W];
    job.estimate = job.op == OP_SOFT && estimate_build;
    job.sample_runs = smallest(job.nsym, SAMPLE_RUNS_MAX);
    job.run_res = SUBCARRIERS / job.sample_runs;
    job.h_taken = new[job.prb_count];
    job.h_landed = new[job.prb_count];
    job.h_done_cycle = new[job.prb_count];
    foreach (job.h_taken[p]) begin
      job.h_taken[p] = 0;
      job.h_landed[p] = 0;
      job.h_done_cycle[p] = 0;
    end
    begin
      reading_c first = new();
      first.prior_next = 0;
      first.est_prb = 0;
      first.est_run = 0;
      first.est_beat = 0;
      first.prior_cut = 0;
      first.cut_low = job.res;
      first.cut_high = job.res;
      first.cut_cycle = 0;
      first.late_bursts = 0;
      first.broken = "";
      first.broken_fits = 0;
      job.readings.push_back(first);
    end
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

  function automatic int unsigned prior_needed(job_c job, reading_c reading);
    if (job.op != OP_SOFT) return 0;
    return prior_beats_below(job, smallest(reading.cut_low, job.res));
  endfunction

  function automatic longint unsigned prior_address(job_c job, int unsigned beat);
    return masked(job.prior + longint'(beat) * BEAT);
  endfunction

  // Sample run r of PRB p: its first RE in the job and its first and last
  // beat in the prior stream
  function automatic int unsigned run_first_re(job_c job, int unsigned prb, int unsigned run);
    return SUBCARRIERS * job.nsym * prb + SUBCARRIERS * (run * job.nsym / job.sample_runs) + run * job.run_res;
  endfunction

  function automatic int unsigned run_first_beat(job_c job, int unsigned prb, int unsigned run);
    return int'(longint'(run_first_re(job, prb, run)) * job.re_bytes / BEAT);
  endfunction

  function automatic int unsigned run_last_beat(job_c job, int unsigned prb, int unsigned run);
    return int'(((longint'(run_first_re(job, prb, run)) + longint'(job.run_res)) * job.re_bytes -
                 1) / BEAT);
  endfunction

  function automatic int unsigned prb_first_re(job_c job, int unsigned prb);
    return SUBCARRIERS * job.nsym * prb;
  endfunction

  // PRBs whose estimate the job owes: those that start before the cut
  function automatic int unsigned estimates_needed(job_c job, reading_c reading);
    int unsigned per_prb = SUBCARRIERS * job.nsym;
    if (!job.estimate) return 0;
    return smallest((smallest(reading.cut_low, job.res) + per_prb - 1) / per_prb, job.prb_count);
  endfunction

  function automatic bit estimate_left(job_c job, reading_c reading);
    return job.estimate && reading.est_prb < job.prb_count;
  endfunction

  function automatic int unsigned estimate_next_beat(job_c job, reading_c reading);
    return run_first_beat(job, reading.est_prb, reading.est_run) + reading.est_beat;
  endfunction

  function automatic string cut_text(job_c job, reading_c reading);
    if (reading.cut_low == job.res) return "no read cut";
    if (reading.cut_low == reading.cut_high)
      return $sformatf("read cut at RE %0d", reading.cut_low);
    return $sformatf("read cut at RE %0d or %0d", reading.cut_low, reading.cut_high);
  endfunction

  function automatic string estimate_text(job_c job, reading_c reading);
    if (!estimate_left(job, reading)) return "an estimate burst, as none is left";
    return $sformatf(
        "the next estimate burst at beat %0d (PRB %0d, run %0d)",
        estimate_next_beat(
            job, reading
        ),
        reading.est_prb,
        reading.est_run
    );
  endfunction

  // Some reading has a cut, so a y burst may end early
  function automatic bit any_cut(job_c job);
    foreach (job.readings[i]) if (job.readings[i].cut_low < job.res) return 1;
    return 0;
  endfunction

  // Every read the job still owes has been issued and has returned, and no
  // burst chosen before its last error beat can still come, in some reading
  function automatic bit reads_over(job_c job, longint unsigned rise);
    reading_c reading;
    if (job.open_bursts != 0) return 0;
    foreach (job.readings[i]) begin
      reading = job.readings[i];
      if (y_next_re(
              job
          ) >= smallest(
              reading.cut_low, job.res
          ) && reading.prior_next >= prior_needed(
              job, reading
          ) && reading.est_prb >= estimates_needed(
              job, reading
          ) && !(reading.cut_high < job.res && rise <= reading.cut_cycle + LATE_CYCLES))
        return 1;
    end
    return 0;
  endfunction

  // Drops the readings that broke a rule. When none is left, the first
  // message names the rule.
  task automatic prune(job_c job);
    reading_c kept           [$];
    string    first = "";
    bit       first_fits = 0;
    foreach (job.readings[i]) begin
      if (job.readings[i].broken == "") kept.push_back(job.readings[i]);
      else if (first == "" || (job.readings[i].broken_fits && !first_fits)) begin
        first = job.readings[i].broken;
        first_fits = job.readings[i].broken_fits;
      end
    end
    a_prior_reading :
    assert (kept.size() != 0)
    else fail(first);
    job.readings = kept;
  endtask

  // Readings that reached one state are one reading
  task automatic merge(job_c job);
    reading_c kept   [$];
    bit       folded;
    foreach (job.readings[i]) begin
      folded = 0;
      foreach (kept[k]) begin
        if (!folded && kept[k].same_state(job.readings[i])) begin
          kept[k].absorb(job.readings[i]);
          folded = 1;
        end
      end
      if (!folded) kept.push_back(job.readings[i]);
    end
    job.readings = kept;
    if (kept.size() > readings_most) readings_most = kept.size();
    a_prior_readings_bound :
    assert (kept.size() <= READINGS_MAX)
    else
      fail($sformatf(
           "prior checker: %0d readings of the prior and estimate bursts of %s, more than the %0d it can follow",
           kept.size(),
           job_text(
               job
           ),
           READINGS_MAX
           ));
  endtask

  // An H or y error beat sets the same cut in every reading
  function automatic void lower_cut(job_c job, int unsigned re);
    job.error_seen = 1;
    foreach (job.readings[i]) job.readings[i].lower(re, re, now);
  endfunction

  // At the job's end the stream is read in full, or up to the read cut, and
  // so is the estimate of every PRB that starts before the cut
  task automatic check_stream_done(job_c job, string when);
    reading_c reading;
    if (!job.runs || job.op != OP_SOFT || job.passed_over) return;
    foreach (job.readings[i]) begin
      reading = job.readings[i];
      if (reading.prior_next < prior_needed(job, reading))
        reading.broken = $sformatf(
            "prior stream complete: %s ended (%s) with %0d of the %0d beats needed from %h requested (stream of %0d beats, %s)",
            job_text(
                job
            ),
            when,
            reading.prior_next,
            prior_needed(
                job, reading
            ),
            job.prior,
            job.prior_beats,
            cut_text(
                job, reading
            )
        );
      else if (reading.est_prb < estimates_needed(job, reading))
        reading.broken = $sformatf(
            "estimate read complete: %s ended (%s) with the estimate read issued for %0d of the %0d PRBs that start before the cut, %s (%s)",
            job_text(
                job
            ),
            when,
            reading.est_prb,
            estimates_needed(
                job, reading
            ),
            estimate_text(
                job, reading
            ),
            cut_text(
                job, reading
            )
        );
    end
    prune(job);
  endtask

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

  // A burst at the prior cursor of a reading, judged as the next prior burst
  function automatic void take_prior(job_c job, reading_c reading, longint unsigned address,
                                     int unsigned beats, longint unsigned rise);
    int unsigned first = reading.prior_next;
    int unsigned left = job.prior_beats - first;
    int unsigned expected = smallest(smallest(AXI_BURST_MAX_BEATS, left), page_left(address));
    area_read_t  read;
    if (!inside_area(address, beats, job.prior, longint'(job.prior_beats) * BEAT)) begin
      reading.broken = $sformatf(
          "prior burst inside the stream: %s burst at %h of %0d beats lies outside beats %h to %h",
          job_text(
              job
          ),
          address,
          beats,
          job.prior,
          prior_address(
              job, job.prior_beats - 1
          )
      );
      return;
    end
    if (beats != expected) begin
      reading.broken = $sformatf(
          "prior burst cut: %s burst at %h has %0d beats, min(4, %0d beats left, %0d to the next 4 KB boundary) is %0d, and it is not %s",
          job_text(
              job
          ),
          address,
          beats,
          left,
          page_left(
              address
          ),
          expected,
          estimate_text(
              job, reading
          )
      );
      return;
    end

    // Past the cut only the bursts already chosen for issue
    if (prior_first_re(job, first) >= reading.cut_high) begin
      if (rise > reading.cut_cycle + LATE_CYCLES || reading.late_bursts >= LATE_BURSTS) begin
        reading.broken_fits = 1;
        reading.broken = $sformatf(
            "prior stop at the cut: %s burst at %h (beat %0d, first RE %0d) issued at or past the read cut at RE %0d, its ARVALID %0d cycles after the error beat, %0d such bursts before it",
            job_text(
                job
            ),
            address,
            first,
            prior_first_re(
                job, first
            ),
            reading.cut_high,
            longint'(rise - reading.cut_cycle),
            reading.late_bursts
        );
        return;
      end
      reading.late_bursts++;
    end

    reading.prior_next = first + beats;
    read.prior = 1;
    read.estimate = 0;
    read.first = first;
    read.beats = beats;
    read.prb_low = 0;
    read.prb_high = 0;
    read.page_cut = 0;
    read.shared = 0;
    reading.open.push_back(read);
  endfunction

  // The run starts in the beat where the run before it, of its PRB or the
  // last of the PRB before, ends
  function automatic bit estimate_shares_beat(job_c job, int unsigned prb, int unsigned run);
    if (run != 0) return run_first_beat(job, prb, run) == run_last_beat(job, prb, run - 1);
    if (prb == 0) return 0;
    return run_first_beat(job, prb, 0) == run_last_beat(job, prb - 1, job.sample_runs - 1);
  endfunction

  // A burst at the estimate cursor of a reading, judged as the next burst of
  // the estimate read: min(4, beats left in the run, beats to 4 KB), issued
  // once the set of its PRB is free, which is after the whole H of PRB p - 2
  // has landed
  function automatic void take_estimate(job_c job, reading_c reading, longint unsigned address,
                                        int unsigned beats, longint unsigned rise);
    int unsigned prb = reading.est_prb;
    int unsigned first = estimate_next_beat(job, reading);
    int unsigned left = run_last_beat(job, prb, reading.est_run) + 1 - first;
    int unsigned expected = smallest(smallest(AXI_BURST_MAX_BEATS, left), page_left(address));
    area_read_t  read;
    if (beats != expected) begin
      reading.broken = $sformatf(
          "estimate burst cut: %s burst at %h (PRB %0d, run %0d, beat %0d) has %0d beats, min(4, %0d beats left in the run, %0d to the next 4 KB boundary) is %0d, and it is not the next prior burst at beat %0d",
          job_text(
              job
          ),
          address,
          prb,
          reading.est_run,
          first,
          beats,
          left,
          page_left(
              address
          ),
          expected,
          reading.prior_next
      );
      return;
    end
    if (prb >= 2 && !(job.h_landed[prb-2] >= job.h_chunk_beats && job.h_done_cycle[prb-2] < rise)) begin
      reading.broken_fits = 1;
      reading.broken = $sformatf(
          "estimate after the H of PRB p - 2: %s estimate burst at %h of PRB %0d, its ARVALID in cycle %0d, before the last H beat of PRB %0d landed (%0d of %0d beats)",
          job_text(
              job
          ),
          address,
          prb,
          rise,
          prb - 2,
          job.h_landed[prb-2],
          job.h_chunk_beats
      );
      return;
    end
    if (prb_first_re(job, prb) >= reading.cut_high) begin
      if (rise > reading.cut_cycle + LATE_CYCLES || reading.late_bursts >= LATE_BURSTS) begin
        reading.broken_fits = 1;
        reading.broken = $sformatf(
            "estimate stop at the cut: %s estimate burst at %h of PRB %0d (first RE %0d) issued at or past the read cut at RE %0d, its ARVALID %0d cycles after the error beat, %0d such bursts before it",
            job_text(
                job
            ),
            address,
            prb,
            prb_first_re(
                job, prb
            ),
            reading.cut_high,
            longint'(rise - reading.cut_cycle),
            reading.late_bursts
        );
        return;
      end
      reading.late_bursts++;
    end

    read.prior = 0;
    read.estimate = 1;
    read.first = first;
    read.beats = beats;
    read.prb_low = prb;
    read.prb_high = prb;
    read.page_cut = beats < smallest(AXI_BURST_MAX_BEATS, left);
    read.shared = reading.est_beat == 0 && estimate_shares_beat(job, prb, reading.est_run);
    reading.open.push_back(read);
    reading.est_beat += beats;
    if (first + beats > run_last_beat(job, prb, reading.est_run)) begin
      reading.est_beat = 0;
      reading.est_run++;
      if (reading.est_run == job.sample_runs) begin
        reading.est_run = 0;
        reading.est_prb++;
      end
    end
  endfunction

  // A burst in the prior stream that is neither the next prior burst nor the
  // next estimate burst of a reading
  function automatic string stray_text(job_c job, reading_c reading, longint unsigned address,
                                       int unsigned beats);
    int unsigned first = int'(masked(address - job.prior) / BEAT);
    int unsigned beat;
    int unsigned last;
    if (job.estimate) begin
      for (int unsigned prb = 0; prb < job.prb_count; prb++) begin
        for (int unsigned run = 0; run < job.sample_runs; run++) begin
          beat = run_first_beat(job, prb, run);
          last = run_last_beat(job, prb, run);
          while (beat <= last && beat < first)
          beat += smallest(
              smallest(AXI_BURST_MAX_BEATS, last + 1 - beat), page_left(prior_address(job, beat))
          );
          if (beat == first && beat <= last && beats == smallest(
                  smallest(AXI_BURST_MAX_BEATS, last + 1 - beat), page_left(address)
              ))
            return $sformatf(
                "estimate runs in order: %s burst at %h is a burst of PRB %0d, run %0d of the estimate read, but the reads so far expect %s and the next prior burst at beat %0d",
                job_text(
                    job
                ),
                address,
                prb,
                run,
                estimate_text(
                    job, reading
                ),
                reading.prior_next
            );
        end
      end
    end
    if (!inside_area(address, beats, job.prior, longint'(job.prior_beats) * BEAT))
      return $sformatf(
          "prior burst inside the stream: %s burst at %h of %0d beats lies outside beats %h to %h",
          job_text(
              job
          ),
          address,
          beats,
          job.prior,
          prior_address(
              job, job.prior_beats - 1
          )
      );
    if (first < reading.prior_next)
      return $sformatf(
          "prior beats once each: %s burst at %h requests beat %0d again, beats 0 to %0d were already requested, and it is not %s",
          job_text(
              job
          ),
          address,
          first,
          reading.prior_next - 1,
          estimate_text(
              job, reading
          )
      );
    return $sformatf(
        "prior bursts in address order: %s burst at %h starts at beat %0d, so beats %0d to %0d are skipped, and it is not %s",
        job_text(
            job
        ),
        address,
        first,
        reading.prior_next,
        first - 1,
        estimate_text(
            job, reading
        )
    );
  endfunction

  // Every reading goes on as the next prior burst, as the next estimate
  // burst, or both where the two would be the same burst
  task automatic take_area(job_c job, longint unsigned address, int unsigned beats,
                           longint unsigned rise, ref burst_t burst);
    reading_c next         [$];
    reading_c reading;
    reading_c twin;
    bit       as_prior;
    bit       as_estimate;
    int       kinds = 0;
    bit       page_cut = 1;
    bit       shared = 1;
    a_prior_arid :
    assert (m_axi_arid == '0)
    else
      fail($sformatf(
           "read IDs: %s burst at %h in the prior stream has ARID %0d, every read uses ARID 0",
           job_text(
               job
           ),
           address,
           m_axi_arid
           ));
    foreach (job.readings[i]) begin
      reading = job.readings[i];
      as_prior = reading.prior_next < job.prior_beats &&
          address == prior_address(job, reading.prior_next);
      as_estimate = estimate_left(job, reading) &&
          address == prior_address(job, estimate_next_beat(job, reading));
      if (as_prior && as_estimate) begin
        twin = reading.copy();
        take_prior(job, reading, address, beats, rise);
        take_estimate(job, twin, address, beats, rise);
        next.push_back(reading);
        next.push_back(twin);
      end else if (as_prior) begin
        take_prior(job, reading, address, beats, rise);
        next.push_back(reading);
      end else if (as_estimate) begin
        take_estimate(job, reading, address, beats, rise);
        next.push_back(reading);
      end else begin
        reading.broken = stray_text(job, reading, address, beats);
        next.push_back(reading);
      end
    end
    job.readings = next;
    prune(job);
    foreach (job.readings[i]) begin
      area_read_t read = job.readings[i].open[$];
      kinds |= read.estimate ? 2 : 1;
      page_cut &= read.page_cut;
      shared &= read.shared;
    end
    if (kinds == 3) hit("estimate_or_prior");
    if (kinds == 2) begin
      estimate_bursts_seen++;
      hit("estimate_burst");
      if (page_cut) hit("estimate_page_cut");
      if (shared) hit("estimate_shared_beat");
    end else begin
      prior_bursts_seen++;
    end
    merge(job);
    burst.kind = BURST_PRIOR_AREA;
  endtask

  // Every prior beat that holds a byte of an RE of the y burst has had its
  // AR handshake. Once a prior or estimate error has set a cut, only the REs
  // before it count, because no prior burst past it is issued. Every
  // estimate burst of the burst's PRB has had its AR handshake too.
  task automatic take_y(job_c job, longint unsigned address, int unsigned beats, ref burst_t burst);
    int unsigned expected = y_next_beats(job);
    int unsigned first_re = y_next_re(job);
    int unsigned last_re = re_of(
        job, job.y_prb, job.y_symbol, last_subcarrier(job, job.y_beat + beats - 1)
    );
    // The burst's last RE at its full length, which the order rule waits for
    // unless the cut clause lets it go
    int unsigned whole_last_re = re_of(
        job, job.y_prb, job.y_symbol, last_subcarrier(job, job.y_beat + expected - 1)
    );
    int unsigned used_re;
    bit waited = 0;
    bit freed = 0;
    reading_c reading;
    a_y_burst_cut :
    assert (beats == expected || (any_cut(job) && beats < expected))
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
    if (job.op == OP_SOFT) begin
      foreach (job.readings[i]) begin
        reading = job.readings[i];
        used_re = last_re;
        if (reading.prior_cut && last_re >= reading.cut_low) used_re = reading.cut_low - 1;
        if (used_re >= first_re && used_re < job.res) begin
          if (longint'(reading.prior_next) * BEAT < (longint'(used_re) + 1) * longint'(job.re_bytes))
            reading.broken = $sformatf(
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
                prior_address(
                    job, prior_beats_below(job, used_re + 1) - 1
                ),
                int'(reading.prior_next) - 1
            );
          else if (prior_beats_below(job, used_re + 1) == reading.prior_next) waited = 1;
          if (reading.prior_cut && first_re < reading.cut_low && prior_beats_below(
                  job, whole_last_re + 1
              ) > reading.prior_next)
            freed = 1;
        end
        if (job.estimate && reading.broken == "" && prb_first_re(
                job, job.y_prb
            ) < reading.cut_low && reading.est_prb <= job.y_prb)
          reading.broken = $sformatf(
              "y after its estimate: %s y burst at %h of PRB %0d before the last estimate burst of that PRB, %s",
              job_text(
                  job
              ),
              address,
              job.y_prb,
              estimate_text(
                  job, reading
              )
          );
      end
      prune(job);
      if (waited) hit("prior_y_waited");
      if (freed) hit("prior_y_freed_by_cut");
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

  // A burst that some reading takes as its next prior or estimate burst
  function automatic bit at_area_cursor(job_c job, longint unsigned address);
    reading_c reading;
    if (job.op != OP_SOFT) return 0;
    foreach (job.readings[i]) begin
      reading = job.readings[i];
      if (reading.prior_next < job.prior_beats && address == prior_address(job, reading.prior_next))
        return 1;
      if (estimate_left(
              job, reading
          ) && address == prior_address(
              job, estimate_next_beat(job, reading)
          ))
        return 1;
    end
    return 0;
  endfunction

  // A read of the running job, sorted into the prior stream, y and H
  task automatic take_read(longint unsigned address, int unsigned beats, longint unsigned rise,
                           ref burst_t burst);
    job_c job;
    job_c following;
    bit   stays;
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

    prb = h_prb(job, address, beats);
    if (at_area_cursor(job, address)) begin
      take_area(job, address, beats, rise, burst);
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

      // Anything else a SOFT job reads is judged as a burst of its prior stream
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
      take_area(job, address, beats, rise, burst);
    end
  endtask

  // An error beat of a burst in the prior stream cuts, in each reading, at
  // the first RE of the beat (prior) or of the PRB (estimate)
  function automatic void area_error(job_c job, reading_c reading, area_read_t read,
                                     int unsigned beat);
    int unsigned low = job.res;
    int unsigned high = 0;
    int unsigned candidate;
    if (read.prior) begin
      candidate = prior_first_re(job, read.first + beat);
      if (candidate < low) low = candidate;
      if (candidate > high) high = candidate;
    end
    if (read.estimate) begin
      candidate = prb_first_re(job, read.prb_low);
      if (candidate < low) low = candidate;
      candidate = prb_first_re(job, read.prb_high);
      if (candidate > high) high = candidate;
    end
    reading.prior_cut = 1;
    reading.lower(low, high, now);
  endfunction

  // R beats in issue order, one ID
  task automatic take_beat();
    burst_t burst;
    job_c job;
    int unsigned lane;
    bit error;
    if (bursts.size() == 0) return;
    burst = bursts[0];
    job   = burst.job;
    error = m_axi_rresp >= RESP_SLVERR;
    if (burst.kind == BURST_FETCH) begin
      lane = int'(masked(desc_base + longint'(burst.index) * DESC_ENTRY) % BEAT);
      fetched.push_back(new_job(m_axi_rdata[8*lane+:DESC_W], burst.index, m_axi_rresp < RESP_SLVERR
                        ));
    end
    if (burst.kind == BURST_PRIOR_AREA) begin
      a_prior_rid :
      assert (m_axi_rid == '0)
      else
        fail($sformatf(
             "read IDs: %s beat %0d of the burst at %h in the prior stream returned with RID %0d, the block reads with ARID 0",
             job_text(
                 job
             ),
             beat_in_burst,
             burst.address,
             m_axi_rid
             ));
    end
    if (burst.kind == BURST_H && job != null) begin
      job.h_landed[burst.prb]++;
      if (job.h_landed[burst.prb] == job.h_chunk_beats) job.h_done_cycle[burst.prb] = now;
    end

    // Error beats set the cut of their job
    if (error && job != null && !job.ended) begin
      case (burst.kind)
        BURST_H: lower_cut(job, burst.prb * job.nsym * SUBCARRIERS);
        BURST_Y:
        lower_cut(job, re_of(
                  job, burst.prb, burst.symbol, first_subcarrier(job, burst.first + beat_in_burst)
                  ));
        BURST_PRIOR_AREA: begin
          job.error_seen = 1;
          foreach (job.readings[i]) begin
            area_error(job, job.readings[i], job.readings[i].open[0], beat_in_burst);
            if (job.readings[i].open[0].estimate) hit("estimate_error_beat");
            if (job.readings[i].open[0].prior) hit("prior_error_beat");
          end
        end
        default: ;
      endcase
    end

    beat_in_burst++;
    if (beat_in_burst == burst.beats) begin
      beat_in_burst = 0;
      if (job != null && job.open_bursts != 0) job.open_bursts--;
      if (burst.kind == BURST_PRIOR_AREA && job != null) begin
        foreach (job.readings[i]) void'(job.readings[i].open.pop_front());
        merge(job);
      end
      void'(bursts.pop_front());
    end
  endtask

  // A prior or estimate burst is issued only with room for all its beats, so
  // RREADY is high in every cycle that presents one of its beats, also right
  // behind a y beat that waited or a two-column H beat
  task automatic check_area_ready();
    burst_t burst;
    string  previous;
    if (!m_axi_rvalid || bursts.size() == 0 || bursts[0].kind != BURST_PRIOR_AREA) return;
    burst = bursts[0];
    if (taken_before && (taken_kind == BURST_H || (taken_kind == BURST_Y && taken_held))) begin
      hit(taken_kind == BURST_H ? "prior_area_after_h_beat" : "prior_area_after_held_y");
      area_beats_after_hold++;
    end
    if (!taken_before) previous = "not in the cycle before";
    else if (taken_kind == BURST_Y)
      previous = taken_held ? "a y beat that RREADY had held" : "a y beat";
    else if (taken_kind == BURST_H) previous = "an H beat";
    else previous = "a prior, estimate or descriptor beat";
    a_prior_area_rready :
    assert (m_axi_rready)
    else
      fail($sformatf(
           "prior and estimate beats taken at once: RREADY low on beat %0d of the burst at %h in the prior stream of %s, presented for %0d cycles, the beat taken before it %s",
           beat_in_burst,
           burst.address,
           burst.job == null ? "a job ended by a queue reset" : job_text(
               burst.job
           ),
           r_waiting ? now - offered_r + 1 : 1,
           previous
           ));
  endtask

  // The first LLR of PRB p is written only after every estimate beat of PRB p
  // has landed. An estimate of a reading has landed once the cursor is past
  // its PRB and no burst of it is still open.
  function automatic int unsigned estimates_landed(reading_c reading);
    int unsigned landed = reading.est_prb;
    foreach (reading.open[i]) begin
      if (reading.open[i].estimate && !reading.open[i].prior && reading.open[i].prb_low < landed)
        landed = reading.open[i].prb_low;
    end
    return landed;
  endfunction

  // LLR bytes exist only below the cut, so a job's last, partial beat has
  // strobes only on the PRBs before it
  task automatic take_llr_write(longint unsigned address, int unsigned beats);
    job_c job = null;
    longint unsigned first;
    longint unsigned last;
    longint unsigned limit;
    longint unsigned stream;
    longint unsigned per_prb;
    reading_c reading;
    foreach (fetched[i]) begin
      if (job == null && fetched[i].estimate && !fetched[i].passed_over) begin
        stream = longint'(fetched[i].res) * fetched[i].re_bytes;
        if (masked(address - (fetched[i].llr & ~(BEAT - 1))) < stream) job = fetched[i];
      end
    end
    if (job == null) return;
    per_prb = longint'(SUBCARRIERS * job.nsym) * job.re_bytes;
    first   = masked(address - (job.llr & ~(BEAT - 1)));
    foreach (job.readings[i]) begin
      reading = job.readings[i];
      limit = longint'(smallest(reading.cut_high, job.res)) * job.re_bytes;
      last = first + longint'(beats) * BEAT - 1;
      if (last >= limit) last = limit - 1;
      if (first < limit && estimates_landed(reading) <= int'(last / per_prb))
        reading.broken = $sformatf(
            "estimate before the LLRs: %s writes the LLR burst at %h of %0d beats, which holds LLRs of PRB %0d, with the estimate read landed only for PRBs below %0d",
            job_text(
                job
            ),
            address,
            beats,
            last / per_prb,
            estimates_landed(
                reading
            )
        );
    end
    prune(job);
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
      estimate_build = 1;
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
      estimate_bursts_seen = 0;
      readings_most = 0;
      taken_before = 0;
      taken_kind = BURST_STALE;
      taken_held = 0;
      r_waiting = 0;
      offered_r = 0;
      area_beats_after_hold = 0;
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

      // A build that reads CAPS.SOFT 0 or VERSION 1.0.1 refuses op SOFT, and
      // one that reads VERSION 1.1 has no estimate read
      if (s_axil_rvalid && s_axil_rready && register_reads.size() != 0) begin
        case (register_reads.pop_front())
          CAPS_OFFSET: soft_build = s_axil_rdata[CAPS_SOFT_FLAG];
          VERSION_OFFSET: begin
            soft_build = s_axil_rdata != VERSION_1_0_1;
            estimate_build = s_axil_rdata != VERSION_1_0_1 && s_axil_rdata != VERSION_1_1;
          end
          default: ;
        endcase
      end
      if (s_axil_arvalid && s_axil_arready) register_reads.push_back({s_axil_araddr[11:2], 2'b00});

      check_area_ready();
      if (!r_waiting && m_axi_rvalid) offered_r = now;
      taken_before = r_fire && bursts.size() != 0;
      if (taken_before) begin
        taken_kind = bursts[0].kind;
        taken_held = r_waiting;
      end
      r_waiting = m_axi_rvalid && !m_axi_rready;
      if (r_fire) take_beat();
      if (ar_fire) take_address(masked(longint'(m_axi_araddr)), int'(m_axi_arlen) + 1, rise);
      if (aw_fire && m_axi_awlen == 8'd0 && in_cpl_ring(longint'(m_axi_awaddr))) take_completion();
      else if (aw_fire) take_llr_write(masked(longint'(m_axi_awaddr)), int'(m_axi_awlen) + 1);
    end
  end
  /* verilator lint_on BLKSEQ */

  final
    note($sformatf(
         "prior checker: %0d jobs followed from their reads, %0d of them SOFT with %0d prior and %0d estimate bursts, at most %0d readings at once, %0d prior or estimate beats right behind an H beat or a held y beat",
         jobs_followed,
         soft_jobs_followed,
         prior_bursts_seen,
         estimate_bursts_seen,
         readings_most,
         area_beats_after_hold
         ));

endmodule
