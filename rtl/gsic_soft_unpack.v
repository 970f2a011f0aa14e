// Prior unpacker of gsic_soft. Two beat registers (current and next) are
// loaded from gsic_rd's beat port, and each cycle the Qm bytes of the next
// (RE, layer) are taken from them, straddling the two when needed. REs are
// walked in job order with layers 0 to L-1, up to the job's last RE or the
// read cut, and the output register holds while the pipeline stalls.
module gsic_soft_unpack (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_soft,
    cfg_layers,
    cfg_qam,
    cfg_nsym,
    cfg_prb_count,
    pb_valid,
    pb_ready,
    pb_data,
    rd_cut_valid,
    rd_cut_re,
    enable,
    out_valid,
    out_codes,
    out_qam,
    out_first
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTES_MAX = 8;
  localparam BYTES_W = 4;
  localparam CODES_W = BYTES_MAX * PRIOR_W;
  localparam BEAT_BYTES = AXI_DATA_W / PRIOR_W;
  localparam OFFSET_W = $clog2(BEAT_BYTES);
  localparam RE_PRB_W = 8;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire cfg_soft;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [DESC_QAM_W-1:0] cfg_qam;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [PRB_W-1:0] cfg_prb_count;
  input wire pb_valid;
  output wire pb_ready;
  input wire [AXI_DATA_W-1:0] pb_data;
  input wire rd_cut_valid;
  input wire [RE_W-1:0] rd_cut_re;
  input wire enable;
  output wire out_valid;
  output wire [CODES_W-1:0] out_codes;
  output wire [QAM_W-1:0] out_qam;
  output wire out_first;

  wire                   clear = !rst_n || flush || job_start;

  // Beat registers
  reg  [ AXI_DATA_W-1:0] cur_reg;
  reg  [ AXI_DATA_W-1:0] nxt_reg;
  reg                    cur_valid_reg;
  reg                    nxt_valid_reg;
  reg  [   OFFSET_W-1:0] offset_reg;

  // Position of the next (RE, layer)
  reg                    run_reg;
  reg  [LAYER_IDX_W-1:0] layer_reg;
  reg  [       RE_W-1:0] re_reg;
  reg  [   RE_PRB_W-1:0] re_prb_reg;
  reg  [      PRB_W-1:0] prb_reg;
  reg  [   RE_PRB_W-1:0] re_prb_last_reg;

  // Output register
  reg                    out_valid_reg;
  reg  [    CODES_W-1:0] out_codes_reg;
  reg  [      QAM_W-1:0] out_qam_reg;
  reg                    out_first_reg;

  assign pb_ready  = run_reg && !nxt_valid_reg;
  assign out_valid = out_valid_reg;
  assign out_codes = out_codes_reg;
  assign out_qam   = out_qam_reg;
  assign out_first = out_first_reg;

  // Bytes of the layer, Qm = 2 (code + 1)
  wire [QAM_W-1:0] layer_qam = cfg_qam[layer_reg*QAM_W+:QAM_W];
  wire [BYTES_W-1:0] layer_bytes = {1'b0, layer_qam, 1'b0} + 4'd2;
  wire [OFFSET_W:0] offset_sum = {1'b0, offset_reg} + {{(OFFSET_W + 1 - BYTES_W) {1'b0}}, layer_bytes};
  wire need_next = offset_sum > BEAT_BYTES[OFFSET_W:0];
  wire beat_used = offset_sum[OFFSET_W];
  wire bytes_ready = cur_valid_reg && (!need_next || nxt_valid_reg);

  // Stop at the job's last RE or at the cut
  wire job_end = (prb_reg >= cfg_prb_count);
  wire cut_hit = rd_cut_valid && (re_reg >= rd_cut_re);
  wire issue = run_reg && !job_start && !job_end && !cut_hit && bytes_ready && enable;
  wire advance = issue && beat_used;
  wire layer_last = ({1'b0, layer_reg} == cfg_layers - 1'b1);
  wire re_prb_end = (re_prb_reg == re_prb_last_reg);

  // Byte window across the two beats
  wire [2*AXI_DATA_W-1:0] pair = {nxt_reg, cur_reg};
  wire [CODES_W-1:0] window = pair[offset_reg*PRIOR_W+:CODES_W];
  reg [CODES_W-1:0] codes;
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < BYTES_MAX; byte_index = byte_index + 1) begin
      if (byte_index < layer_bytes) begin
        codes[byte_index*PRIOR_W+:PRIOR_W] = window[byte_index*PRIOR_W+:PRIOR_W];
      end else begin
        codes[byte_index*PRIOR_W+:PRIOR_W] = {PRIOR_W{1'b0}};
      end
    end
  end

  // Beats in and out
  wire pb_take = pb_valid && pb_ready;
  wire cur_valid_after = advance ? nxt_valid_reg : cur_valid_reg;

  always @(posedge clk) begin
    if (clear) begin
      cur_valid_reg <= 1'b0;
      nxt_valid_reg <= 1'b0;
      offset_reg    <= {OFFSET_W{1'b0}};
    end else begin
      if (issue) begin
        offset_reg <= offset_sum[OFFSET_W-1:0];
      end
      if (pb_take && !cur_valid_after) begin
        cur_valid_reg <= 1'b1;
        nxt_valid_reg <= 1'b0;
      end else if (pb_take) begin
        cur_valid_reg <= 1'b1;
        nxt_valid_reg <= 1'b1;
      end else if (advance) begin
        cur_valid_reg <= nxt_valid_reg;
        nxt_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pb_take && !cur_valid_after) begin
      cur_reg <= pb_data;
    end else if (advance) begin
      cur_reg <= nxt_reg;
    end
    if (pb_take && cur_valid_after) begin
      nxt_reg <= pb_data;
    end
  end

  // Position
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      run_reg <= 1'b0;
    end else if (job_start) begin
      run_reg <= cfg_soft;
    end
  end

  // Last RE of a PRB, 12 nsym - 1
  always @(posedge clk) begin
    re_prb_last_reg <= {1'b0, cfg_nsym, 3'b000} + {2'b00, cfg_nsym, 2'b00} - 8'd1;
  end

  always @(posedge clk) begin
    if (clear) begin
      layer_reg  <= {LAYER_IDX_W{1'b0}};
      re_reg     <= {RE_W{1'b0}};
      re_prb_reg <= {RE_PRB_W{1'b0}};
      prb_reg    <= {PRB_W{1'b0}};
    end else if (issue) begin
      if (layer_last) begin
        layer_reg <= {LAYER_IDX_W{1'b0}};
        re_reg    <= re_reg + 1'b1;
        if (re_prb_end) begin
          re_prb_reg <= {RE_PRB_W{1'b0}};
          prb_reg    <= prb_reg + 1'b1;
        end else begin
          re_prb_reg <= re_prb_reg + 1'b1;
        end
      end else begin
        layer_reg <= layer_reg + 1'b1;
      end
    end
  end

  // Output register, held while the pipeline stalls
  always @(posedge clk) begin
    if (clear) begin
      out_valid_reg <= 1'b0;
    end else if (enable) begin
      out_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      out_codes_reg <= codes;
      out_qam_reg <= layer_qam;
      out_first_reg <= (layer_reg == {LAYER_IDX_W{1'b0}}) && (re_prb_reg[SLOT_W-1:0] == {SLOT_W{1'b0}});
    end
  end

endmodule
