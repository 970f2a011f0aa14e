// Max-log demapper, one (RE, layer) per cycle. The scale c = 4 SINR / N comes
// from a shift-add multiplier per normalization, c times each part of the
// estimate uses the unit's two general multipliers, and every bit is then a
// shift-add combination of those products and c. The pipeline never stalls,
// because est_ready is a credit check against the output queue, which holds
// every transfer the pipeline can have in flight.
module gsic_llr (
    clk,
    rst_n,
    flush,
    est_valid,
    est_ready,
    est_re,
    est_im,
    est_qam,
    est_sinr,
    est_zero,
    est_last,
    llr_valid,
    llr_ready,
    llr_data,
    llr_bytes,
    llr_re_done
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AXES = 2;
  localparam SLOTS = LLR_MAX_BYTES / AXES;
  localparam BYTES_W = 4;
  localparam DATA_W = LLR_MAX_BYTES * LLR_W;

  // Scale: LSINR times LLR_K, rounded by 13 bits and clamped to 18 bits
  localparam SCALE_PROD_W = SINR_W + LLR_K_FRAC + 2;
  localparam SCALE_SHIFT = 13;
  localparam [SCALE_PROD_W-1:0] SCALE_HALF = 1 << (SCALE_SHIFT - 1);
  localparam [LLR_SCALE_W-1:0] SCALE_MAX = {LLR_SCALE_W{1'b1}};
  localparam PROD_W = LLR_SCALE_W + EST_W;

  // Pipeline: stages 1 to 7 hold a transfer, the queue takes the rest
  localparam PIPE = 7;
  localparam OUT_DEPTH = PIPE + 2;
  localparam OCC_W = 4;
  localparam OUT_W = DATA_W + BYTES_W + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire est_valid;
  output wire est_ready;
  input wire [EST_W-1:0] est_re;
  input wire [EST_W-1:0] est_im;
  input wire [QAM_W-1:0] est_qam;
  input wire [SINR_W-1:0] est_sinr;
  input wire est_zero;
  input wire est_last;

  output wire llr_valid;
  input wire llr_ready;
  output wire [DATA_W-1:0] llr_data;
  output wire [BYTES_W-1:0] llr_bytes;
  output wire llr_re_done;

  reg [PIPE:1] valid_reg;
  reg [OCC_W-1:0] occ_reg;

  wire accept = est_valid && est_ready;
  wire out_valid;
  wire out_pop = llr_valid && llr_ready;
  wire [OUT_W-1:0] out_data;

  assign est_ready = rst_n && !flush && (occ_reg < OUT_DEPTH);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {PIPE{1'b0}};
      occ_reg   <= {OCC_W{1'b0}};
    end else begin
      valid_reg <= {valid_reg[PIPE-1:1], accept};
      occ_reg   <= occ_reg + {{(OCC_W - 1) {1'b0}}, accept} - {{(OCC_W - 1) {1'b0}}, out_pop};
    end
  end

  // Stage 1: the accepted estimate, with c forced to zero for a flagged stage
  reg [EST_W-1:0] x_re_reg[1:4];
  reg [EST_W-1:0] x_im_reg[1:4];
  reg [QAM_W-1:0] qam_reg[1:PIPE];
  reg last_reg[1:PIPE];
  reg [SINR_W-1:0] sinr_s1_reg;

  integer stage;
  always @(posedge clk) begin
    x_re_reg[1] <= est_re;
    x_im_reg[1] <= est_im;
    qam_reg[1]  <= est_qam;
    last_reg[1] <= est_last;
    sinr_s1_reg <= est_zero ? {SINR_W{1'b0}} : est_sinr;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      x_re_reg[stage] <= x_re_reg[stage-1];
      x_im_reg[stage] <= x_im_reg[stage-1];
    end
    for (stage = 2; stage <= PIPE; stage = stage + 1) begin
      qam_reg[stage]  <= qam_reg[stage-1];
      last_reg[stage] <= last_reg[stage-1];
    end
  end

  // Scale products from the CSD digits of 4/N, paired so that each pair is
  // nonnegative
  //   16-QAM  26214 = 2^15 - 2^13 + 2^11 - 2^9 + 2^7 - 2^5 + 2^3 - 2^1
  //   64-QAM   6242 = 2^13 - 2^11 + 2^7 - 2^5 + 2^1
  //   256-QAM  1542 = 2^11 - 2^9 + 2^3 - 2^1
  wire [SCALE_PROD_W-1:0] sinr = {{(SCALE_PROD_W - SINR_W) {1'b0}}, sinr_s1_reg};
  reg  [SCALE_PROD_W-1:0] k16_high_reg;
  reg  [SCALE_PROD_W-1:0] k16_low_reg;
  reg  [SCALE_PROD_W-1:0] k64_high_reg;
  reg  [SCALE_PROD_W-1:0] k64_low_reg;
  reg  [SCALE_PROD_W-1:0] k256_reg;
  reg  [SCALE_PROD_W-1:0] kqpsk_reg;

  always @(posedge clk) begin
    k16_high_reg <= ((sinr << 15) - (sinr << 13)) + ((sinr << 11) - (sinr << 9));
    k16_low_reg  <= ((sinr << 7) - (sinr << 5)) + ((sinr << 3) - (sinr << 1));
    k64_high_reg <= ((sinr << 13) - (sinr << 11)) + ((sinr << 7) - (sinr << 5));
    k64_low_reg  <= sinr << 1;
    k256_reg     <= ((sinr << 11) - (sinr << 9)) + ((sinr << 3) - (sinr << 1));
    kqpsk_reg    <= sinr << 17;
  end

  // Stage 2: the product for the layer's modulation
  reg [SCALE_PROD_W-1:0] scale_prod_reg;

  always @(posedge clk) begin
    case (qam_reg[2])
      QAM_QPSK: scale_prod_reg <= kqpsk_reg;
      QAM_16:   scale_prod_reg <= k16_high_reg + k16_low_reg;
      QAM_64:   scale_prod_reg <= k64_high_reg + k64_low_reg;
      default:  scale_prod_reg <= k256_reg;
    endcase
  end

  // Stage 3: c = satu(rnd(prod, 13), 0, 2^18 - 1)
  // The bits below the rounding point only feed the round-half-up
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALE_PROD_W-1:0] scale_round = scale_prod_reg + SCALE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SCALE_PROD_W-SCALE_SHIFT-1:0] scale_full = scale_round[SCALE_PROD_W-1:SCALE_SHIFT];
  reg [LLR_SCALE_W-1:0] scale_reg;

  always @(posedge clk) begin
    if (scale_full > {{(SCALE_PROD_W - SCALE_SHIFT - LLR_SCALE_W) {1'b0}}, SCALE_MAX}) begin
      scale_reg <= SCALE_MAX;
    end else begin
      scale_reg <= scale_full[LLR_SCALE_W-1:0];
    end
  end

  // Stage 4: the two general multipliers, c times each part of the estimate
  wire signed [PROD_W-1:0] scale_signed = {{EST_W{1'b0}}, scale_reg};
  wire signed [PROD_W-1:0] x_re_signed = {{LLR_SCALE_W{x_re_reg[4][EST_W-1]}}, x_re_reg[4]};
  wire signed [PROD_W-1:0] x_im_signed = {{LLR_SCALE_W{x_im_reg[4][EST_W-1]}}, x_im_reg[4]};
  reg signed  [PROD_W-1:0] prod_re_reg;
  reg signed  [PROD_W-1:0] prod_im_reg;

  always @(posedge clk) begin
    prod_re_reg <= scale_signed * x_re_signed;
    prod_im_reg <= scale_signed * x_im_signed;
  end

  // Bytes: b0, b2, b4, b6 on the in-phase axis and b1, b3, b5, b7 on the
  // quadrature axis, byte b at bits 8b+7:8b
  wire [DATA_W-1:0] llr_bits;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      gsic_llr_bit #(
          .BIT_SLOT(slot)
      ) u_re (
          .clk     (clk),
          .x_s1    (x_re_reg[1]),
          .qam_s1  (qam_reg[1]),
          .scale_s4(scale_reg),
          .prod_s5 (prod_re_reg),
          .llr_s7  (llr_bits[(2*slot)*LLR_W+:LLR_W])
      );

      gsic_llr_bit #(
          .BIT_SLOT(slot)
      ) u_im (
          .clk     (clk),
          .x_s1    (x_im_reg[1]),
          .qam_s1  (qam_reg[1]),
          .scale_s4(scale_reg),
          .prod_s5 (prod_im_reg),
          .llr_s7  (llr_bits[(2*slot+1)*LLR_W+:LLR_W])
      );
    end
  endgenerate

  // Bytes past Qm are zero
  wire [QAM_W-1:0] qam_out = qam_reg[PIPE];
  wire [BYTES_W-1:0] bytes_out = {1'b0, qam_out, 1'b0} + 4'd2;
  reg [DATA_W-1:0] llr_masked;
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < LLR_MAX_BYTES; byte_index = byte_index + 1) begin
      if (byte_index < bytes_out) begin
        llr_masked[byte_index*LLR_W+:LLR_W] = llr_bits[byte_index*LLR_W+:LLR_W];
      end else begin
        llr_masked[byte_index*LLR_W+:LLR_W] = {LLR_W{1'b0}};
      end
    end
  end

  // Output queue
  wire out_in_ready;
  wire [OCC_W-1:0] out_count;

  gsic_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OCC_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (valid_reg[PIPE]),
      .in_ready (out_in_ready),
      .in_data  ({last_reg[PIPE], bytes_out, llr_masked}),
      .out_valid(out_valid),
      .out_ready(llr_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  // Credits keep the queue from overflowing, so in_ready is never low here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_out = out_in_ready ^ (|out_count);
  /* verilator lint_on UNUSEDSIGNAL */

  assign llr_valid = out_valid && rst_n && !flush;
  assign llr_data  = out_data[DATA_W-1:0];
  assign llr_bytes = out_data[DATA_W+:BYTES_W];

  // An RE is done when the transfer of its last layer has been taken
  reg re_done_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      re_done_reg <= 1'b0;
    end else begin
      re_done_reg <= out_pop && out_data[OUT_W-1];
    end
  end

  assign llr_re_done = re_done_reg && rst_n && !flush;

endmodule
