// Reorder buffer between the stage loop and the demapper. The loop writes each
// estimate at (half, RE slot, layer). The output side reads a slot in layer
// order as soon as the slot's last stage is written, and hands a half back
// once its last entry has been read. The per-layer scalar bank sits beside
// each half, so the demapper keeps its scalars after the set is released. In
// SOFT the SINR of the bank comes from the scale port, and a half is read only
// once every layer's scale of its group has arrived.
module gsic_sic_reorder #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_soft,
    last_layer,
    launch_valid,
    launch_half,
    launch_count,
    half_busy,
    bank_wr_en,
    bank_wr_half,
    bank_wr_layer,
    bank_wr_qam,
    bank_wr_sinr,
    bank_wr_zero,
    sc_valid,
    sc_ready,
    sc_layer,
    sc_sinr,
    est_wr_en,
    est_wr_half,
    est_wr_slot,
    est_wr_layer,
    est_wr_last,
    est_wr_data,
    est_valid,
    est_ready,
    est_re,
    est_im,
    est_qam,
    est_sinr,
    est_zero,
    est_last
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALVES = 2;
  localparam CPX_EST_W = 2 * EST_W;
  localparam LAYER_SEL_W = $clog2(MAX_LAYERS);
  localparam RAM_ADDR_W = 1 + SLOT_W + LAYER_SEL_W;
  localparam RAM_DEPTH = HALVES * GROUP_RES * MAX_LAYERS;
  localparam BANK_DEPTH = HALVES * MAX_LAYERS;
  localparam BANK_ADDR_W = 1 + LAYER_SEL_W;

  // Output queue: RAM read latency plus one word in hand
  localparam OUT_DEPTH = 3;
  localparam OUT_COUNT_W = 2;
  localparam OUT_W = CPX_EST_W + QAM_W + SINR_W + 2;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire cfg_soft;
  input wire [LAYER_IDX_W-1:0] last_layer;

  input wire launch_valid;
  input wire launch_half;
  input wire [SLOT_W:0] launch_count;
  output wire [HALVES-1:0] half_busy;

  input wire bank_wr_en;
  input wire bank_wr_half;
  input wire [LAYER_IDX_W-1:0] bank_wr_layer;
  input wire [QAM_W-1:0] bank_wr_qam;
  input wire [SINR_W-1:0] bank_wr_sinr;
  input wire bank_wr_zero;

  input wire sc_valid;
  output wire sc_ready;
  input wire [LAYER_IDX_W-1:0] sc_layer;
  input wire [SINR_W-1:0] sc_sinr;

  input wire est_wr_en;
  input wire est_wr_half;
  input wire [SLOT_W-1:0] est_wr_slot;
  input wire [LAYER_IDX_W-1:0] est_wr_layer;
  input wire est_wr_last;
  input wire [CPX_EST_W-1:0] est_wr_data;

  output wire est_valid;
  input wire est_ready;
  output wire [EST_W-1:0] est_re;
  output wire [EST_W-1:0] est_im;
  output wire [QAM_W-1:0] est_qam;
  output wire [SINR_W-1:0] est_sinr;
  output wire est_zero;
  output wire est_last;

  // Half state
  reg [HALVES-1:0] busy_reg;
  reg [SLOT_W:0] count_reg[0:HALVES-1];
  reg [SLOT_W:0] ready_reg[0:HALVES-1];
  reg [HALVES-1:0] scaled_reg;

  // Output walk
  reg out_half_reg;
  reg [SLOT_W-1:0] out_slot_reg;
  reg [LAYER_IDX_W-1:0] out_layer_reg;
  reg [OUT_COUNT_W-1:0] occ_reg;
  reg rd_pend_reg;

  // Scalar bank
  reg [QAM_W-1:0] bank_qam_reg[0:BANK_DEPTH-1];
  reg [SINR_W-1:0] bank_sinr_reg[0:BANK_DEPTH-1];
  reg bank_zero_reg[0:BANK_DEPTH-1];
  reg [QAM_W-1:0] rd_qam_reg;
  reg [SINR_W-1:0] rd_sinr_reg;
  reg rd_zero_reg;
  reg rd_last_reg;

  // A slot is readable once its last stage has been written
  wire [SLOT_W:0] out_ready = ready_reg[out_half_reg];
  wire [SLOT_W:0] out_count = count_reg[out_half_reg];
  wire out_scaled = !cfg_soft || scaled_reg[out_half_reg];
  wire out_slot_ready = busy_reg[out_half_reg] && out_scaled && ({1'b0, out_slot_reg} < out_ready);
  wire out_pop = est_valid && est_ready;
  wire rd_issue = out_slot_ready && (occ_reg < OUT_DEPTH) && !flush;
  wire layer_end = (out_layer_reg == last_layer);
  wire half_end = layer_end && ({1'b0, out_slot_reg} == out_count - 1'b1);

  assign half_busy = busy_reg;

  // Scales go to the oldest launched half still waiting for them. The output
  // walk reads the halves in launch order, so that is the walk's half or the
  // one after it.
  wire [HALVES-1:0] sc_open = busy_reg & ~scaled_reg;
  wire sc_half = sc_open[out_half_reg] ? out_half_reg : !out_half_reg;
  wire sc_take = sc_valid && sc_ready;
  wire sc_done = sc_take && (sc_layer == last_layer);

  assign sc_ready = cfg_soft && (|sc_open) && rst_n && !flush;

  // Layer bits above the layer count stay unused in reduced builds
  generate
    if (LAYER_SEL_W < LAYER_IDX_W) begin : g_unused_layer
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_layer = |{
        bank_wr_layer[LAYER_IDX_W-1:LAYER_SEL_W], est_wr_layer[LAYER_IDX_W-1:LAYER_SEL_W], sc_layer[LAYER_IDX_W-1:LAYER_SEL_W]
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg      <= {HALVES{1'b0}};
      out_half_reg  <= 1'b0;
      out_slot_reg  <= {SLOT_W{1'b0}};
      out_layer_reg <= {LAYER_IDX_W{1'b0}};
      occ_reg       <= {OUT_COUNT_W{1'b0}};
      rd_pend_reg   <= 1'b0;
    end else begin
      rd_pend_reg <= rd_issue;
      occ_reg     <= occ_reg + {{(OUT_COUNT_W - 1) {1'b0}}, rd_issue} - {{(OUT_COUNT_W - 1) {1'b0}}, out_pop};

      if (rd_issue) begin
        if (!layer_end) begin
          out_layer_reg <= out_layer_reg + 1'b1;
        end else begin
          out_layer_reg <= {LAYER_IDX_W{1'b0}};
          if (half_end) begin
            out_slot_reg <= {SLOT_W{1'b0}};
            out_half_reg <= !out_half_reg;
          end else begin
            out_slot_reg <= out_slot_reg + 1'b1;
          end
        end
      end

      // The half is free as soon as its last word has been read
      if (rd_issue && half_end) begin
        busy_reg[out_half_reg] <= 1'b0;
      end
      if (launch_valid) begin
        busy_reg[launch_half] <= 1'b1;
      end
    end
  end

  // Scale flags, cleared at launch and set by the scale of the last layer
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      scaled_reg <= {HALVES{1'b0}};
    end else begin
      if (sc_done) begin
        scaled_reg[sc_half] <= 1'b1;
      end
      if (launch_valid) begin
        scaled_reg[launch_half] <= 1'b0;
      end
    end
  end

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam INDEX = half;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          count_reg[half] <= {(SLOT_W + 1) {1'b0}};
          ready_reg[half] <= {(SLOT_W + 1) {1'b0}};
        end else if (launch_valid && (launch_half == INDEX[0])) begin
          count_reg[half] <= launch_count;
          ready_reg[half] <= {(SLOT_W + 1) {1'b0}};
        end else if (est_wr_en && est_wr_last && (est_wr_half == INDEX[0])) begin
          ready_reg[half] <= ready_reg[half] + 1'b1;
        end
      end
    end
  endgenerate

  // Scalar bank: written at each pass start, read beside the estimate. In SOFT
  // the SINR comes from the scale port instead.
  wire [BANK_ADDR_W-1:0] bank_wr_addr = {bank_wr_half, bank_wr_layer[LAYER_SEL_W-1:0]};
  wire [BANK_ADDR_W-1:0] sc_addr = {sc_half, sc_layer[LAYER_SEL_W-1:0]};

  always @(posedge clk) begin
    if (bank_wr_en) begin
      bank_qam_reg[bank_wr_addr]  <= bank_wr_qam;
      bank_zero_reg[bank_wr_addr] <= bank_wr_zero;
    end
    if (bank_wr_en && !cfg_soft) begin
      bank_sinr_reg[bank_wr_addr] <= bank_wr_sinr;
    end else if (sc_take) begin
      bank_sinr_reg[sc_addr] <= sc_sinr;
    end
  end

  wire [BANK_ADDR_W-1:0] bank_rd_addr = {out_half_reg, out_layer_reg[LAYER_SEL_W-1:0]};

  always @(posedge clk) begin
    if (rd_issue) begin
      rd_qam_reg  <= bank_qam_reg[bank_rd_addr];
      rd_sinr_reg <= bank_sinr_reg[bank_rd_addr];
      rd_zero_reg <= bank_zero_reg[bank_rd_addr];
      rd_last_reg <= layer_end;
    end
  end

  // Estimates
  wire [CPX_EST_W-1:0] ram_rd_data;

  gsic_ram_1r1w #(
      .WIDTH (CPX_EST_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (est_wr_en),
      .wr_addr({est_wr_half, est_wr_slot, est_wr_layer[LAYER_SEL_W-1:0]}),
      .wr_data(est_wr_data),
      .rd_en  (rd_issue),
      .rd_addr({out_half_reg, out_slot_reg, out_layer_reg[LAYER_SEL_W-1:0]}),
      .rd_data(ram_rd_data)
  );

  wire fifo_out_valid;
  wire [OUT_W-1:0] fifo_out_data;
  wire fifo_in_ready;
  wire [OUT_COUNT_W-1:0] fifo_count;

  gsic_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rd_pend_reg),
      .in_ready (fifo_in_ready),
      .in_data  ({rd_last_reg, rd_zero_reg, rd_sinr_reg, rd_qam_reg, ram_rd_data}),
      .out_valid(fifo_out_valid),
      .out_ready(est_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // Credits keep the queue from overflowing, so in_ready is never low here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fifo = fifo_in_ready ^ (|fifo_count);
  /* verilator lint_on UNUSEDSIGNAL */

  assign est_valid = fifo_out_valid && rst_n && !flush;
  assign est_re = fifo_out_data[0+:EST_W];
  assign est_im = fifo_out_data[EST_W+:EST_W];
  assign est_qam = fifo_out_data[CPX_EST_W+:QAM_W];
  assign est_sinr = fifo_out_data[CPX_EST_W+QAM_W+:SINR_W];
  assign est_zero = fifo_out_data[CPX_EST_W+QAM_W+SINR_W];
  assign est_last = fifo_out_data[CPX_EST_W+QAM_W+SINR_W+1];

endmodule
