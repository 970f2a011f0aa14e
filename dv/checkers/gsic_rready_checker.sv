// RREADY low only while the array stalls, and then with at most the y window
// less the landing FIFO waiting in memory, from the ports of gsic_top and the
// y stream that gsic_rd hands the array
/* verilator lint_off UNUSEDSIGNAL */
module gsic_rready_checker #(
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

    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire [AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire                  m_axi_rlast,

    input wire                  job_start,
    input wire                  flush,
    input wire [           1:0] cfg_ant,
    input wire [           4:0] cfg_layers,
    input wire [           8:0] cfg_prb_first,
    input wire [           8:0] cfg_prb_count,
    input wire [           3:0] cfg_nsym,
    input wire [AXI_ADDR_W-1:0] cfg_y_addr,
    input wire [          31:0] cfg_y_stride,
    input wire [AXI_ADDR_W-1:0] cfg_h_addr,
    input wire [          31:0] cfg_h_stride,
    input wire                  y_valid,
    input wire                  y_ready
);
  import gsic_tb_pkg::axil_write_t;
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::gsic_axil_writes;
  import gsic_tb_pkg::hit;
  import gsic_tb_pkg::merge_strobes;

  // The y landing FIFO holds 24 beats, counted here in half-beats (one RE
  // at 16 antennas)
  localparam int LANDING_HALVES = 2 * 24;
  localparam int BEAT = 128;
  localparam int SUBCARRIERS = 12;
  localparam logic [1:0] ANT_CODE_16 = 2'd0;
  localparam logic [1:0] ANT_CODE_32 = 2'd1;
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;

  // RD_LEAD and the y window, in half-beats as above
  localparam logic [11:2] RD_LEAD_WORD = 10'h006;
  localparam int RD_LEAD_RESET = 160;
  localparam int WINDOW_CAP_HALVES = 2 * 64;
  localparam int BURST_HALVES = 2 * 4;

  typedef enum logic [1:0] {
    BURST_OTHER,
    BURST_Y,
    BURST_H
  } kind_t;

  typedef struct {
    kind_t           kind;
    int unsigned     first_beat;
    longint unsigned address;
  } burst_t;

  burst_t             bursts           [$];
  int unsigned        beat_in_burst;
  int                 y_held;
  int                 held_cycles;
  bit                 split_taken;
  int                 antennas;
  int                 re_halves;

  // RD_LEAD as firmware writes it, and the window of the running job
  bit          [15:0] lead_latest;
  bit          [15:0] lead_answered;
  int                 window_halves;
  int                 window_allowance;
  int                 y_waiting;
  int                 held_count;
  int                 held_y_most;
  int                 held_bound_least;
  int                 held_total_most;
  int                 beats_waiting;

  always_comb begin
    case (cfg_ant)
      ANT_CODE_16: antennas = 16;
      ANT_CODE_32: antennas = 32;
      default: antennas = 64;
    endcase
    re_halves = antennas / 16;
  end

  // The window is taken when the job starts. A write of RD_LEAD whose
  // response is still open may or may not have landed, so we take the
  // larger lead.
  function automatic int job_window(int lead, int layers);
    int window = (layers == 0) ? 0 : re_halves * (lead / layers);
    return (window > WINDOW_CAP_HALVES) ? WINDOW_CAP_HALVES : window;
  endfunction

  // Which chunk of the running job a burst reads, from its address
  function automatic burst_t classify(longint unsigned address);
    burst_t          burst;
    longint unsigned re_bytes = longint'(antennas) * 4;
    longint unsigned y_base;
    longint unsigned h_base;
    longint unsigned offset;
    burst.kind = BURST_OTHER;
    burst.first_beat = 0;
    burst.address = address;
    for (int t = 0; t < int'(cfg_nsym); t++) begin
      y_base = (longint'(cfg_y_addr) + longint'(t) * longint'(cfg_y_stride) +
                SUBCARRIERS * longint'(cfg_prb_first) * re_bytes) & ADDR_MASK;
      offset = (address - y_base) & ADDR_MASK;
      if (offset < SUBCARRIERS * longint'(cfg_prb_count) * re_bytes) begin
        burst.kind = BURST_Y;
        return burst;
      end
    end
    for (int p = int'(cfg_prb_first); p < int'(cfg_prb_first) + int'(cfg_prb_count); p++) begin
      h_base = (longint'(cfg_h_addr) + longint'(p) * longint'(cfg_h_stride)) & ADDR_MASK;
      offset = (address - h_base) & ADDR_MASK;
      if (offset < longint'(cfg_layers) * re_bytes) begin
        burst.kind = BURST_H;
        burst.first_beat = int'(offset / longint'(BEAT));
        return burst;
      end
    end
    return burst;
  endfunction

  // A 16-antenna H beat carries columns 2k and 2k+1. When the second one is
  // used, the block writes it in the cycle after it takes the beat and may
  // hold R low for that one cycle.
  function automatic bit split_beat(burst_t burst, int unsigned beat);
    return burst.kind == BURST_H && antennas == 16 &&
        2 * int'(burst.first_beat + beat) + 1 < int'(cfg_layers);
  endfunction

  // RD_LEAD from the register port. A write lands between its W and AW
  // handshakes and its B response.
  gsic_axil_writes axil_writes = new();

  always @(posedge clk) begin
    axil_write_t write;
    if (!rst_n) begin
      axil_writes.clear();
      lead_latest   <= 16'(RD_LEAD_RESET);
      lead_answered <= 16'(RD_LEAD_RESET);
    end else begin
      if (s_axil_awvalid && s_axil_awready) axil_writes.take_address(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) axil_writes.take_beat(s_axil_wdata, s_axil_wstrb);
      if (axil_writes.pair()) begin
        write = axil_writes.newest();
        if (write.offset[11:2] == RD_LEAD_WORD)
          lead_latest <= 16'(merge_strobes({16'b0, lead_latest}, write.data, write.strobe));
      end

      // Writes are answered in order, so every earlier RD_LEAD write has been
      // answered by now and the answered lead merges as the latest one did.
      if (s_axil_bvalid && s_axil_bready && axil_writes.answer(write)) begin
        if (write.offset[11:2] == RD_LEAD_WORD)
          lead_answered <= 16'(merge_strobes({16'b0, lead_answered}, write.data, write.strobe));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_halves    <= 0;
      window_allowance <= BURST_HALVES;
    end else if (job_start) begin
      window_halves <= job_window(
          (lead_latest > lead_answered) ? int'(lead_latest) : int'(lead_answered), int'(cfg_layers)
      );
      window_allowance <= BURST_HALVES + ((re_halves > 2) ? re_halves - 2 : 0);
    end
  end

  always @(posedge clk) begin
    bit held_allowed;
    bit stalled;
    burst_t burst;
    if (!rst_n) begin
      bursts.delete();
      beat_in_burst <= 0;
      y_held <= 0;
      y_waiting <= 0;
      beats_waiting <= 0;
      held_cycles <= 0;
      split_taken <= 0;
      held_count <= 0;
      held_y_most <= 0;
      held_bound_least <= WINDOW_CAP_HALVES;
      held_total_most <= 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst = classify(longint'(m_axi_araddr));
        bursts.push_back(burst);
      end

      // A descriptor, prior or estimate beat counts as other here. Prior and
      // estimate beats are never held, which gsic_prior_checker checks
      // because it tells them apart.
      if (m_axi_rvalid && !m_axi_rready && bursts.size() != 0) begin
        stalled = y_held >= LANDING_HALVES && !flush;
        held_allowed = stalled || (split_taken && held_cycles == 0);
        if (!held_allowed)
          fail($sformatf(
               "RREADY low on beat %0d of the %s burst at %h with %0d y half-beats held, below the %0d of a full landing FIFO (%0d antennas, %0d layers)",
               beat_in_burst,
               bursts[0].kind == BURST_Y ? "y" : bursts[0].kind == BURST_H ? "H" :
                   "descriptor, prior or estimate",
               bursts[0].address,
               y_held,
               LANDING_HALVES,
               antennas,
               cfg_layers
               ));
        if (stalled && y_waiting > window_halves - LANDING_HALVES)
          fail($sformatf(
               "RREADY low with %0d y beats waiting in memory, above the %0d of a %0d-beat window less the %0d-beat landing FIFO (%0d antennas, %0d layers)",
               y_waiting / 2,
               (window_halves - LANDING_HALVES) / 2,
               window_halves / 2,
               LANDING_HALVES / 2,
               antennas,
               cfg_layers
               ));
        if (stalled && y_waiting + 2 > window_halves - LANDING_HALVES)
          hit("rready_low_window_full");
        if (stalled) begin
          hit("rready_low_stalled");
          held_count <= held_count + 1;
          if (y_waiting > held_y_most) held_y_most <= y_waiting;
          if (window_halves < held_bound_least) held_bound_least <= window_halves;
          if (beats_waiting > held_total_most) held_total_most <= beats_waiting;
        end else begin
          hit("rready_low_h_split");
        end
      end
      held_cycles <= (m_axi_rvalid && !m_axi_rready) ? held_cycles + 1 : 0;
      split_taken <= m_axi_rvalid && m_axi_rready && bursts.size() != 0 && split_beat(
          bursts[0], beat_in_burst
      );

      // y the block has asked for and not yet taken never passes the window
      if (y_waiting > ((window_halves > window_allowance) ? window_halves : window_allowance))
        fail($sformatf(
             "%0d y half-beats requested and not yet taken, above the %0d of the job's window (%0d antennas, %0d layers)",
             y_waiting,
             (window_halves > window_allowance) ? window_halves : window_allowance,
             antennas,
             cfg_layers
             ));

      if (job_start || flush) y_held <= 0;
      else
        y_held <= y_held +
            (m_axi_rvalid && m_axi_rready && bursts.size() != 0 && bursts[0].kind == BURST_Y ? 2 : 0) -
            (y_valid && y_ready ? re_halves : 0);

      y_waiting <= y_waiting +
          (m_axi_arvalid && m_axi_arready && burst.kind == BURST_Y ? 2 * (int'(m_axi_arlen) + 1) : 0) -
          (m_axi_rvalid && m_axi_rready && bursts.size() != 0 && bursts[0].kind == BURST_Y ? 2 : 0);
      beats_waiting <= beats_waiting + (m_axi_arvalid && m_axi_arready ? int'(m_axi_arlen) + 1 : 0) -
          (m_axi_rvalid && m_axi_rready ? 1 : 0);

      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          beat_in_burst <= 0;
          if (bursts.size() != 0) void'(bursts.pop_front());
        end else begin
          beat_in_burst <= beat_in_burst + 1;
        end
      end
    end
  end

  final
    if (held_count != 0)
      gsic_tb_pkg::note($sformatf(
                        "rready: since the last reset R was held by a stall in %0d cycles, with at most %0d y beats and %0d beats in all waiting in memory, against a bound of %0d y beats at the least",
                        held_count,
                        held_y_most / 2,
                        held_total_most,
                        (held_bound_least - LANDING_HALVES) / 2
                        ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
