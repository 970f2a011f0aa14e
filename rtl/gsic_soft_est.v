// Estimator of gsic_soft. The estimate beats of each PRB hold its n_s sample
// runs of 12 / n_s REs, each run starting at the beat's byte offset. We
// unpack one (RE, layer) a cycle from a current and a next beat register,
// run the codes through a copy of the soft-symbol pipeline for v, and sum v
// per layer. When all 12 L values of a PRB are summed, the clamped sums go
// to the PRB's vbar set, whose loads leave out a PRB past the read cut.
module gsic_soft_est #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_soft,
    cfg_layers,
    cfg_qam,
    cfg_nsym,
    cfg_prior_exp,
    est_valid,
    est_ready,
    est_data,
    est_first,
    est_offset,
    rd_cut_valid,
    rd_cut_re,
    done_valid,
    done_set,
    done_first_re,
    done_vc,
    est_idle
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTES_MAX = 8;
  localparam BYTES_W = 4;
  localparam CODES_W = BYTES_MAX * PRIOR_W;
  localparam BEAT_BYTES = AXI_DATA_W / PRIOR_W;
  localparam OFFSET_W = EST_OFFSET_W;
  localparam RUN_IDX_W = 2;
  localparam RUN_RE_W = 4;
  localparam RE_PRB_W = 8;
  localparam SAMPLE_RES = 12;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire cfg_soft;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [DESC_QAM_W-1:0] cfg_qam;
  input wire [NSYM_W-1:0] cfg_nsym;
  input wire [PRIOR_EXP_W-1:0] cfg_prior_exp;
  input wire est_valid;
  output wire est_ready;
  input wire [AXI_DATA_W-1:0] est_data;
  input wire est_first;
  input wire [EST_OFFSET_W-1:0] est_offset;
  input wire rd_cut_valid;
  input wire [RE_W-1:0] rd_cut_re;
  output wire done_valid;
  output wire done_set;
  output wire [RE_W-1:0] done_first_re;
  output wire [MAX_LAYERS*VBAR_SUM_W-1:0] done_vc;
  output wire est_idle;

  wire clear = !rst_n || flush || job_start;

  // Sample runs of the job: n_s = min(nsym, 4) runs of 12 / n_s REs
  reg [RUN_IDX_W-1:0] run_last_reg;
  reg [RUN_RE_W-1:0] run_re_last_reg;
  reg [RE_PRB_W-1:0] prb_res_reg;

  always @(posedge clk) begin
    case (cfg_nsym)
      4'd1: begin
        run_last_reg    <= 2'd0;
        run_re_last_reg <= 4'd11;
      end
      4'd2: begin
        run_last_reg    <= 2'd1;
        run_re_last_reg <= 4'd5;
      end
      4'd3: begin
        run_last_reg    <= 2'd2;
        run_re_last_reg <= 4'd3;
      end
      default: begin
        run_last_reg    <= 2'd3;
        run_re_last_reg <= 4'd2;
      end
    endcase
    prb_res_reg <= {1'b0, cfg_nsym, 3'b000} + {2'b00, cfg_nsym, 2'b00};
  end

  // Beat registers
  reg [AXI_DATA_W-1:0] cur_reg;
  reg [AXI_DATA_W-1:0] nxt_reg;
  reg cur_valid_reg;
  reg nxt_valid_reg;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg nxt_first_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [OFFSET_W-1:0] nxt_offset_reg;
  reg [OFFSET_W-1:0] offset_reg;

  // Position of the next (RE, layer) and the first RE of its PRB
  reg job_reg;
  reg [LAYER_IDX_W-1:0] layer_reg;
  reg [RUN_RE_W-1:0] re_reg;
  reg [RUN_IDX_W-1:0] run_reg;
  reg [RE_W-1:0] first_re_reg;

  // Bytes of the layer, Qm = 2 (code + 1)
  wire [QAM_W-1:0] layer_qam = cfg_qam[layer_reg*QAM_W+:QAM_W];
  wire [BYTES_W-1:0] layer_bytes = {1'b0, layer_qam, 1'b0} + 4'd2;
  wire [OFFSET_W:0] offset_sum = {1'b0, offset_reg} + {{(OFFSET_W + 1 - BYTES_W) {1'b0}}, layer_bytes};
  wire need_next = offset_sum > BEAT_BYTES[OFFSET_W:0];
  wire beat_used = offset_sum[OFFSET_W];
  wire bytes_ready = cur_valid_reg && (!need_next || nxt_valid_reg);

  wire issue = job_reg && !job_start && bytes_ready;
  wire layer_last = ({1'b0, layer_reg} == cfg_layers - 1'b1);
  wire re_last = (re_reg == run_re_last_reg);
  wire run_last = (run_reg == run_last_reg);
  wire run_end = issue && layer_last && re_last;

  assign est_ready = job_reg && !nxt_valid_reg;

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

  // Beats in and out. The last (RE, layer) of a run frees both registers
  // when it straddles them, and otherwise hands the next run's first beat,
  // with its own offset, to the current register.
  wire est_take = est_valid && est_ready;
  wire move_next = issue && (run_end ? !need_next : beat_used);
  wire drop_next = issue && run_end && need_next;
  wire cur_valid_after = move_next ? nxt_valid_reg : (issue && run_end) ? 1'b0 : cur_valid_reg;
  wire [OFFSET_W-1:0] offset_after = run_end ? nxt_offset_reg : offset_sum[OFFSET_W-1:0];
  wire [OFFSET_W-1:0] take_offset = est_first ? est_offset : {OFFSET_W{1'b0}};

  always @(posedge clk) begin
    if (clear) begin
      cur_valid_reg <= 1'b0;
      nxt_valid_reg <= 1'b0;
    end else begin
      if (est_take && !cur_valid_after) begin
        cur_valid_reg <= 1'b1;
        nxt_valid_reg <= 1'b0;
      end else if (est_take) begin
        cur_valid_reg <= 1'b1;
        nxt_valid_reg <= 1'b1;
      end else begin
        cur_valid_reg <= cur_valid_after;
        nxt_valid_reg <= nxt_valid_reg && !move_next && !drop_next;
      end
    end
  end

  always @(posedge clk) begin
    if (est_take && !cur_valid_after) begin
      cur_reg    <= est_data;
      offset_reg <= take_offset;
    end else if (move_next) begin
      cur_reg    <= nxt_reg;
      offset_reg <= offset_after;
    end else if (issue) begin
      offset_reg <= offset_sum[OFFSET_W-1:0];
    end
    if (est_take && cur_valid_after) begin
      nxt_reg        <= est_data;
      nxt_first_reg  <= est_first;
      nxt_offset_reg <= take_offset;
    end
  end

  // Position
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      job_reg <= 1'b0;
    end else if (job_start) begin
      job_reg <= cfg_soft;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      layer_reg    <= {LAYER_IDX_W{1'b0}};
      re_reg       <= {RUN_RE_W{1'b0}};
      run_reg      <= {RUN_IDX_W{1'b0}};
      first_re_reg <= {RE_W{1'b0}};
    end else begin
      if (issue) begin
        if (layer_last) begin
          layer_reg <= {LAYER_IDX_W{1'b0}};
          if (re_last) begin
            re_reg <= {RUN_RE_W{1'b0}};
            if (run_last) begin
              run_reg      <= {RUN_IDX_W{1'b0}};
              first_re_reg <= first_re_reg + {{(RE_W - RE_PRB_W) {1'b0}}, prb_res_reg};
            end else begin
              run_reg <= run_reg + 1'b1;
            end
          end else begin
            re_reg <= re_reg + 1'b1;
          end
        end else begin
          layer_reg <= layer_reg + 1'b1;
        end
      end
    end
  end

  // Unpacked codes
  reg unpack_valid_reg;
  reg [CODES_W-1:0] unpack_codes_reg;
  reg [QAM_W-1:0] unpack_qam_reg;
  reg unpack_first_reg;

  always @(posedge clk) begin
    if (clear) begin
      unpack_valid_reg <= 1'b0;
    end else begin
      unpack_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      unpack_codes_reg <= codes;
      unpack_qam_reg <= layer_qam;
      unpack_first_reg <= (layer_reg == {LAYER_IDX_W{1'b0}}) && (re_reg == {RUN_RE_W{1'b0}}) &&
          (run_reg == {RUN_IDX_W{1'b0}});
    end
  end

  // v of each (RE, layer); the estimator never stalls
  wire symbol_valid;
  // Only v is summed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPX_XBAR_W-1:0] symbol_x6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [V_W-1:0] symbol_v;
  wire symbol_first;

  gsic_soft_symbol u_symbol (
      .clk          (clk),
      .clear        (clear),
      .enable       (1'b1),
      .cfg_prior_exp(cfg_prior_exp),
      .in_valid     (unpack_valid_reg),
      .in_codes     (unpack_codes_reg),
      .in_qam       (unpack_qam_reg),
      .in_first     (unpack_first_reg),
      .out_valid    (symbol_valid),
      .out_x6       (symbol_x6),
      .out_v        (symbol_v),
      .out_first    (symbol_first)
  );

  // Sums per layer over the PRB's 12 sample REs
  reg [VBAR_SUM_W-1:0] sum_reg[0:MAX_LAYERS-1];
  reg [LAYER_IDX_W-1:0] sum_layer_reg;
  reg [RUN_RE_W-1:0] sum_re_reg;
  reg sum_set_reg;
  reg [RE_W-1:0] sum_first_re_reg;
  wire sum_layer_last = ({1'b0, sum_layer_reg} == cfg_layers - 1'b1);
  wire sum_last = symbol_valid && sum_layer_last && (sum_re_reg == SAMPLE_RES[RUN_RE_W-1:0] - 1'b1);
  wire [VBAR_SUM_W-1:0] v_wide = {{(VBAR_SUM_W - V_W) {1'b0}}, symbol_v};
  integer layer;

  always @(posedge clk) begin
    if (clear) begin
      sum_layer_reg    <= {LAYER_IDX_W{1'b0}};
      sum_re_reg       <= {RUN_RE_W{1'b0}};
      sum_set_reg      <= 1'b0;
      sum_first_re_reg <= {RE_W{1'b0}};
      for (layer = 0; layer < MAX_LAYERS; layer = layer + 1) begin
        sum_reg[layer] <= {VBAR_SUM_W{1'b0}};
      end
    end else if (symbol_valid) begin
      for (layer = 0; layer < MAX_LAYERS; layer = layer + 1) begin
        if (symbol_first) begin
          sum_reg[layer] <= (layer == 0) ? v_wide : {VBAR_SUM_W{1'b0}};
        end else if (sum_layer_reg == layer[LAYER_IDX_W-1:0]) begin
          sum_reg[layer] <= sum_reg[layer] + v_wide;
        end
      end
      if (sum_layer_last) begin
        sum_layer_reg <= {LAYER_IDX_W{1'b0}};
        if (sum_last) begin
          sum_re_reg       <= {RUN_RE_W{1'b0}};
          sum_set_reg      <= !sum_set_reg;
          sum_first_re_reg <= sum_first_re_reg + {{(RE_W - RE_PRB_W) {1'b0}}, prb_res_reg};
        end else begin
          sum_re_reg <= sum_re_reg + 1'b1;
        end
      end else begin
        sum_layer_reg <= sum_layer_reg + 1'b1;
      end
    end
  end

  // vc_j = max(VC_MIN, vsum_j), the last layer's v included as it is added
  reg [VBAR_SUM_W-1:0] vsum;
  reg [MAX_LAYERS*VBAR_SUM_W-1:0] vc;
  integer vc_layer;

  always @* begin
    for (vc_layer = 0; vc_layer < MAX_LAYERS; vc_layer = vc_layer + 1) begin
      if (sum_layer_reg == vc_layer[LAYER_IDX_W-1:0]) vsum = sum_reg[vc_layer] + v_wide;
      else vsum = sum_reg[vc_layer];
      vc[vc_layer*VBAR_SUM_W+:VBAR_SUM_W] = (vsum < VC_MIN) ? VC_MIN : vsum;
    end
  end

  assign done_valid    = sum_last;
  assign done_set      = sum_set_reg;
  assign done_first_re = sum_first_re_reg;
  assign done_vc       = vc;

  // Idle once every PRB begun below the cut has been summed. gsic_rd sends
  // nothing of a PRB at or past the cut once it has the cut, so such a PRB
  // may stay unfinished, and so may every later one, because the cut only
  // falls and the PRBs come in order.
  wire dead = rd_cut_valid && (first_re_reg >= rd_cut_re);
  wire at_prb_start = (layer_reg == {LAYER_IDX_W{1'b0}}) && (re_reg == {RUN_RE_W{1'b0}}) &&
      (run_reg == {RUN_IDX_W{1'b0}}) && !cur_valid_reg && !nxt_valid_reg;

  assign est_idle = (sum_first_re_reg == first_re_reg) && (dead || at_prb_start);

endmodule
