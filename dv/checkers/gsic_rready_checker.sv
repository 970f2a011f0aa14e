// RREADY low only while the array stalls, from the read ports of gsic_top
// and the y stream that gsic_rd hands the array
/* verilator lint_off UNUSEDSIGNAL */
module gsic_rready_checker #(
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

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
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::hit;

  // The y landing FIFO holds 24 beats, counted here in half-beats (one RE
  // at 16 antennas)
  localparam int LANDING_HALVES = 2 * 24;
  localparam int BEAT = 128;
  localparam int SUBCARRIERS = 12;
  localparam logic [1:0] ANT_CODE_16 = 2'd0;
  localparam logic [1:0] ANT_CODE_32 = 2'd1;
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;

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

  burst_t      bursts[$];
  int unsigned beat_in_burst;
  int          y_held;
  int          held_cycles;
  bit          split_taken;
  int          antennas;
  int          re_halves;

  always_comb begin
    case (cfg_ant)
      ANT_CODE_16: antennas = 16;
      ANT_CODE_32: antennas = 32;
      default: antennas = 64;
    endcase
    re_halves = antennas / 16;
  end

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

  always @(posedge clk) begin
    bit held_allowed;
    if (!rst_n) begin
      bursts.delete();
      beat_in_burst <= 0;
      y_held <= 0;
      held_cycles <= 0;
      split_taken <= 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) bursts.push_back(classify(longint'(m_axi_araddr)));

      if (m_axi_rvalid && !m_axi_rready && bursts.size() != 0) begin
        held_allowed = (y_held >= LANDING_HALVES && !flush) || (split_taken && held_cycles == 0);
        if (!held_allowed)
          fail($sformatf("RREADY low on beat %0d of the %s burst at %h with %0d y half-beats held, below the %0d of a full landing FIFO (%0d antennas, %0d layers)",
                         beat_in_burst,
                         bursts[0].kind == BURST_Y ? "y" : bursts[0].kind == BURST_H ? "H" : "descriptor",
                         bursts[0].address, y_held, LANDING_HALVES, antennas, cfg_layers));
        if (y_held >= LANDING_HALVES) hit("rready_low_stalled");
        else hit("rready_low_h_split");
      end
      held_cycles <= (m_axi_rvalid && !m_axi_rready) ? held_cycles + 1 : 0;
      split_taken <= m_axi_rvalid && m_axi_rready && bursts.size() != 0 &&
          split_beat(bursts[0], beat_in_burst);

      if (job_start || flush) y_held <= 0;
      else
        y_held <= y_held +
            (m_axi_rvalid && m_axi_rready && bursts.size() != 0 && bursts[0].kind == BURST_Y ? 2 : 0) -
            (y_valid && y_ready ? re_halves : 0);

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

endmodule
/* verilator lint_on UNUSEDSIGNAL */
