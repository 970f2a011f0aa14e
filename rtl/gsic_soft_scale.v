// Group scales of gsic_soft. Each group handed over by gsic_sched forms u
// from its slot sums, and then per layer k the sum over the weights w_kj
// with four 8 x 8 products a cycle, D_k, a reciprocal request and
// SSINR_k = LSINR_k RD / 2^nD. The L results wait in a 16-entry holding
// FIFO for gsic_sic. Requests are issued only with room for their answers,
// because gsic_recip's answers cannot be held back.
module gsic_soft_scale #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    job_start,
    cfg_soft,
    cfg_layers,
    grp_valid,
    grp_ready,
    grp_count,
    grp_set,
    grp_prb_last,
    sums,
    set_free,
    w_rd_set,
    w_rd_row,
    w_rd_data,
    soft_rd_set,
    soft_rd_sinr,
    recip_req_valid,
    recip_req_ready,
    recip_req_data,
    recip_rsp_valid,
    recip_rsp_data,
    recip_rsp_exp,
    sc_valid,
    sc_ready,
    sc_layer,
    sc_sinr,
    soft_set_release,
    soft_idle
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 2;
  localparam GROUP_W = SLOT_W + 1;
  localparam LANES = 4;
  localparam LANE_IDX_W = 2;
  localparam ENTRIES = MAX_LAYERS - 1;
  localparam ENTRIES_PAD = 16;
  localparam CHUNK_W = 2;
  localparam ENTRY_IDX_W = 4;
  localparam PRODUCT_W = WGT_W + V_W;
  localparam TERM_W = PRODUCT_W + 7;
  localparam PART_W = TERM_W + 2;
  localparam ROUND_W = WSUM_W - 6;
  localparam D_DEPTH = 4;
  localparam D_COUNT_W = 3;
  localparam D_ENTRY_W = D_W + LAYER_IDX_W + 2;
  localparam REQ_TAG_W = LAYER_IDX_W + 2;
  localparam HOLD_DEPTH = 16;
  localparam HOLD_COUNT_W = 5;
  localparam HOLD_W = SINR_W + 1;
  localparam PEND_W = GROUP_W + 2;
  localparam PEND_DEPTH = 2;
  localparam PEND_COUNT_W = 2;
  localparam SSINR_PRODUCT_W = SINR_W + RECIP_OUT_W;
  localparam OUTSTANDING_W = 5;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire cfg_soft;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire grp_valid;
  input wire grp_ready;
  input wire [GROUP_W-1:0] grp_count;
  input wire grp_set;
  input wire grp_prb_last;
  input wire [SETS*MAX_LAYERS*VSUM_W-1:0] sums;
  output wire set_free;
  output wire w_rd_set;
  output wire [LAYER_IDX_W-1:0] w_rd_row;
  input wire [(MAX_LAYERS-1)*WGT_ENTRY_W-1:0] w_rd_data;
  output wire soft_rd_set;
  input wire [MAX_LAYERS*SINR_W-1:0] soft_rd_sinr;
  output wire recip_req_valid;
  input wire recip_req_ready;
  output wire [RECIP_IN_W-1:0] recip_req_data;
  input wire recip_rsp_valid;
  input wire [RECIP_OUT_W-1:0] recip_rsp_data;
  input wire [RECIP_EXP_W-1:0] recip_rsp_exp;
  output wire sc_valid;
  input wire sc_ready;
  output wire [LAYER_IDX_W-1:0] sc_layer;
  output wire [SINR_W-1:0] sc_sinr;
  output wire soft_set_release;
  output wire soft_idle;

  wire clear = !rst_n || flush || job_start;
  wire fifo_flush = flush || job_start;
  wire handoff = grp_valid && grp_ready;
  wire [LAYER_W-1:0] layer_last = cfg_layers - 1'b1;

  // FIFO status that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire pend_ready;
  wire [PEND_COUNT_W-1:0] pend_count;
  wire d_in_ready;
  wire [D_COUNT_W-1:0] d_count;
  wire tag_valid;
  wire tag_in_ready;
  wire [HOLD_COUNT_W-1:0] tag_count;
  wire hold_in_ready;
  wire [HOLD_COUNT_W-1:0] hold_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Groups handed over, waiting for their u
  wire pend_valid;
  wire [PEND_W-1:0] pend_data;
  reg seq_busy_reg;
  wire u_load = pend_valid && !seq_busy_reg;
  wire [GROUP_W-1:0] pend_group_count = pend_data[GROUP_W-1:0];
  wire pend_set = pend_data[GROUP_W];
  wire pend_prb_last = pend_data[GROUP_W+1];

  gsic_fifo #(
      .WIDTH  (PEND_W),
      .DEPTH  (PEND_DEPTH),
      .COUNT_W(PEND_COUNT_W)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (handoff && cfg_soft),
      .in_ready (pend_ready),
      .in_data  ({grp_prb_last, grp_set, grp_count}),
      .out_valid(pend_valid),
      .out_ready(u_load),
      .out_data (pend_data),
      .count    (pend_count)
  );

  // u_j = 128 - rnd(Vsum_j, 4), each missing slot counted as v = 128. The
  // groups use the two slot-sum sets in turn, whatever their coefficient set.
  reg sum_set_reg;
  reg [V_W-1:0] u_reg[0:ENTRIES_PAD-1];

  always @(posedge clk) begin
    if (clear) begin
      sum_set_reg <= 1'b0;
    end else if (u_load) begin
      sum_set_reg <= !sum_set_reg;
    end
  end

  wire [VSUM_W-1:0] missing = {
    {(VSUM_W - GROUP_W - 7) {1'b0}}, GROUP_RES[GROUP_W-1:0] - pend_group_count, 7'd0
  };
  integer layer;

  always @(posedge clk) begin
    if (u_load) begin
      for (layer = 0; layer < ENTRIES_PAD; layer = layer + 1) begin
        if (layer < MAX_LAYERS) begin
          u_reg[layer] <= group_u((sum_set_reg ? sums[(MAX_LAYERS+layer)*VSUM_W+:VSUM_W] :
                                                 sums[layer*VSUM_W+:VSUM_W]) + missing);
        end else begin
          u_reg[layer] <= {V_W{1'b0}};
        end
      end
    end
  end

  // rnd(Vsum, 4) is at most 128
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [V_W-1:0] group_u;
    input [VSUM_W-1:0] vsum;
    reg [VSUM_W-1:0] rounded;
    begin
      rounded = (vsum + 12'd8) >> 4;
      group_u = 8'd128 - rounded[V_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The set is free again once u has been taken from it
  assign set_free = u_load;

  // Weight sums, one row per layer k and four entries a cycle
  reg [LAYER_IDX_W-1:0] seq_row_reg;
  reg [CHUNK_W-1:0] seq_chunk_reg;
  reg seq_set_reg;
  reg seq_prb_last_reg;
  reg [D_COUNT_W-1:0] d_reserve_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LAYER_W-1:0] layers_less_two = cfg_layers - 5'd2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHUNK_W-1:0] chunk_last = (cfg_layers <= 5'd1) ? {CHUNK_W{1'b0}} : layers_less_two[CHUNK_W+1:2];
  wire seq_chunk_last = (seq_chunk_reg == chunk_last);
  wire seq_row_last = ({1'b0, seq_row_reg} == layer_last);
  wire row_room = (d_reserve_reg != D_DEPTH[D_COUNT_W-1:0]);
  wire seq_issue = seq_busy_reg && ((seq_chunk_reg != {CHUNK_W{1'b0}}) || row_room);
  wire row_start = seq_issue && (seq_chunk_reg == {CHUNK_W{1'b0}});
  wire d_pop;

  assign w_rd_set = seq_set_reg;
  assign w_rd_row = seq_row_reg;

  always @(posedge clk) begin
    if (clear) begin
      seq_busy_reg  <= 1'b0;
      seq_row_reg   <= {LAYER_IDX_W{1'b0}};
      seq_chunk_reg <= {CHUNK_W{1'b0}};
    end else if (u_load) begin
      seq_busy_reg  <= 1'b1;
      seq_row_reg   <= {LAYER_IDX_W{1'b0}};
      seq_chunk_reg <= {CHUNK_W{1'b0}};
    end else if (seq_issue) begin
      if (seq_chunk_last) begin
        seq_chunk_reg <= {CHUNK_W{1'b0}};
        seq_row_reg   <= seq_row_reg + 1'b1;
        if (seq_row_last) begin
          seq_busy_reg <= 1'b0;
        end
      end else begin
        seq_chunk_reg <= seq_chunk_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (u_load) begin
      seq_set_reg      <= pend_set;
      seq_prb_last_reg <= pend_prb_last;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      d_reserve_reg <= {D_COUNT_W{1'b0}};
    end else if (row_start && !d_pop) begin
      d_reserve_reg <= d_reserve_reg + 1'b1;
    end else if (d_pop && !row_start) begin
      d_reserve_reg <= d_reserve_reg - 1'b1;
    end
  end

  // Entry e of row k is layer e below k and layer e + 1 from k on
  wire [ENTRIES_PAD*WGT_ENTRY_W-1:0] row_pad = {
    {((ENTRIES_PAD - ENTRIES) * WGT_ENTRY_W) {1'b0}}, w_rd_data
  };
  reg [ENTRY_IDX_W-1:0] entry;
  reg [LAYER_IDX_W-1:0] entry_layer;
  reg [LANES*WGT_W-1:0] lane_wm;
  reg [LANES*WGT_EXP_W-1:0] lane_we;
  reg [LANES*V_W-1:0] lane_u;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      entry = {seq_chunk_reg, lane[LANE_IDX_W-1:0]};
      if (entry < seq_row_reg) entry_layer = entry;
      else entry_layer = entry + 1'b1;
      if ({1'b0, entry} < layer_last) begin
        lane_wm[lane*WGT_W+:WGT_W] = row_pad[entry*WGT_ENTRY_W+:WGT_W];
        lane_we[lane*WGT_EXP_W+:WGT_EXP_W] = row_pad[entry*WGT_ENTRY_W+WGT_W+:WGT_EXP_W];
        lane_u[lane*V_W+:V_W] = u_reg[entry_layer];
      end else begin
        lane_wm[lane*WGT_W+:WGT_W] = {WGT_W{1'b0}};
        lane_we[lane*WGT_EXP_W+:WGT_EXP_W] = {WGT_EXP_W{1'b0}};
        lane_u[lane*V_W+:V_W] = {V_W{1'b0}};
      end
    end
  end

  // Stage 1: the entries of the chunk
  reg e1_valid_reg;
  reg e1_first_reg;
  reg e1_last_reg;
  reg [LAYER_IDX_W-1:0] e1_row_reg;
  reg e1_set_reg;
  reg e1_release_reg;
  reg [LANES*WGT_W-1:0] e1_wm_reg;
  reg [LANES*WGT_EXP_W-1:0] e1_we_reg;
  reg [LANES*V_W-1:0] e1_u_reg;

  always @(posedge clk) begin
    if (clear) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= seq_issue;
    end
  end

  always @(posedge clk) begin
    if (seq_issue) begin
      e1_first_reg   <= (seq_chunk_reg == {CHUNK_W{1'b0}});
      e1_last_reg    <= seq_chunk_last;
      e1_row_reg     <= seq_row_reg;
      e1_set_reg     <= seq_set_reg;
      e1_release_reg <= seq_prb_last_reg && seq_row_last;
      e1_wm_reg      <= lane_wm;
      e1_we_reg      <= lane_we;
      e1_u_reg       <= lane_u;
    end
  end

  // Stage 2: wm u, four 8 x 8 products
  reg e2_valid_reg;
  reg e2_first_reg;
  reg e2_last_reg;
  reg [LAYER_IDX_W-1:0] e2_row_reg;
  reg e2_set_reg;
  reg e2_release_reg;
  reg [LANES*PRODUCT_W-1:0] e2_product_reg;
  reg [LANES*WGT_EXP_W-1:0] e2_we_reg;

  always @(posedge clk) begin
    if (clear) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e2_first_reg   <= e1_first_reg;
    e2_last_reg    <= e1_last_reg;
    e2_row_reg     <= e1_row_reg;
    e2_set_reg     <= e1_set_reg;
    e2_release_reg <= e1_release_reg;
    e2_we_reg      <= e1_we_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      e2_product_reg[lane*PRODUCT_W+:PRODUCT_W] <= e1_wm_reg[lane*WGT_W+:WGT_W] *
          e1_u_reg[lane*V_W+:V_W];
    end
  end

  // Stage 3: each product shifted by 7 - we, and the four added
  reg [PART_W-1:0] part;
  reg [TERM_W-1:0] term;

  always @* begin
    part = {PART_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      term = {{(TERM_W - PRODUCT_W) {1'b0}}, e2_product_reg[lane*PRODUCT_W+:PRODUCT_W]} <<
          (3'd7 - e2_we_reg[lane*WGT_EXP_W+:WGT_EXP_W]);
      part = part + {2'b00, term};
    end
  end

  reg e3_valid_reg;
  reg e3_first_reg;
  reg e3_last_reg;
  reg [LAYER_IDX_W-1:0] e3_row_reg;
  reg e3_set_reg;
  reg e3_release_reg;
  reg [PART_W-1:0] e3_part_reg;

  always @(posedge clk) begin
    if (clear) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
    end
  end

  always @(posedge clk) begin
    e3_first_reg   <= e2_first_reg;
    e3_last_reg    <= e2_last_reg;
    e3_row_reg     <= e2_row_reg;
    e3_set_reg     <= e2_set_reg;
    e3_release_reg <= e2_release_reg;
    e3_part_reg    <= part;
  end

  // Stage 4: Sum_k over the chunks of the row
  reg [WSUM_W-1:0] acc_reg;
  reg e4_done_reg;
  reg [LAYER_IDX_W-1:0] e4_row_reg;
  reg e4_set_reg;
  reg e4_release_reg;
  wire [WSUM_W-1:0] acc_base = e3_first_reg ? {WSUM_W{1'b0}} : acc_reg;

  always @(posedge clk) begin
    if (clear) begin
      e4_done_reg <= 1'b0;
    end else begin
      e4_done_reg <= e3_valid_reg && e3_last_reg;
    end
  end

  always @(posedge clk) begin
    if (e3_valid_reg) begin
      acc_reg <= acc_base + {{(WSUM_W - PART_W) {1'b0}}, e3_part_reg};
    end
    e4_row_reg     <= e3_row_reg;
    e4_set_reg     <= e3_set_reg;
    e4_release_reg <= e3_release_reg;
  end

  // D_k = max(D_MIN, 2^16 - rnd(Sum_k, 6)) into the request FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WSUM_W-1:0] acc_round = acc_reg + 26'd32;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUND_W-1:0] sum_rounded = acc_round[WSUM_W-1:6];
  wire [D_W-1:0] d_value = (sum_rounded > 20'd57344) ? D_MIN : (17'd65536 - sum_rounded[D_W-1:0]);
  wire d_valid;
  wire [D_ENTRY_W-1:0] d_entry;

  gsic_fifo #(
      .WIDTH  (D_ENTRY_W),
      .DEPTH  (D_DEPTH),
      .COUNT_W(D_COUNT_W)
  ) u_d_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (e4_done_reg),
      .in_ready (d_in_ready),
      .in_data  ({e4_release_reg, e4_set_reg, e4_row_reg, d_value}),
      .out_valid(d_valid),
      .out_ready(d_pop),
      .out_data (d_entry),
      .count    (d_count)
  );

  // Request register, loaded only with room for the answer
  reg [HOLD_COUNT_W-1:0] hold_reserve_reg;
  reg req_valid_reg;
  reg [D_W-1:0] req_d_reg;
  reg [REQ_TAG_W-1:0] req_tag_reg;
  wire hold_room = (hold_reserve_reg != HOLD_DEPTH[HOLD_COUNT_W-1:0]);
  wire req_accept = req_valid_reg && recip_req_ready;
  wire send;

  assign d_pop = d_valid && (!req_valid_reg || recip_req_ready) && hold_room;
  assign recip_req_valid = req_valid_reg;
  assign recip_req_data = {{(RECIP_IN_W - D_W) {1'b0}}, req_d_reg};

  always @(posedge clk) begin
    if (clear) begin
      req_valid_reg <= 1'b0;
    end else if (d_pop) begin
      req_valid_reg <= 1'b1;
    end else if (recip_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (d_pop) begin
      req_d_reg   <= d_entry[D_W-1:0];
      req_tag_reg <= d_entry[D_ENTRY_W-1:D_W];
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      hold_reserve_reg <= {HOLD_COUNT_W{1'b0}};
    end else if (d_pop && !send) begin
      hold_reserve_reg <= hold_reserve_reg + 1'b1;
    end else if (send && !d_pop) begin
      hold_reserve_reg <= hold_reserve_reg - 1'b1;
    end
  end

  // Answers of requests made before a job_start are dropped
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg [OUTSTANDING_W-1:0] stale_reg;
  wire [OUTSTANDING_W-1:0] outstanding_next = outstanding_reg +
      {{(OUTSTANDING_W - 1) {1'b0}}, req_accept} - {{(OUTSTANDING_W - 1) {1'b0}}, recip_rsp_valid};
  wire rsp_take = recip_rsp_valid && (stale_reg == {OUTSTANDING_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      stale_reg       <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;
      if (job_start) begin
        stale_reg <= outstanding_next;
      end else if (recip_rsp_valid && !rsp_take) begin
        stale_reg <= stale_reg - 1'b1;
      end
    end
  end

  // Tags of the requests in gsic_recip
  wire [  REQ_TAG_W-1:0] tag;
  wire [LAYER_IDX_W-1:0] tag_row = tag[LAYER_IDX_W-1:0];

  gsic_fifo #(
      .WIDTH  (REQ_TAG_W),
      .DEPTH  (HOLD_DEPTH),
      .COUNT_W(HOLD_COUNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (req_accept),
      .in_ready (tag_in_ready),
      .in_data  (req_tag_reg),
      .out_valid(tag_valid),
      .out_ready(rsp_take),
      .out_data (tag),
      .count    (tag_count)
  );

  assign soft_rd_set = tag[LAYER_IDX_W];

  // SSINR_k = min(2^16 - 1, rnd(LSINR_k RD, nD))
  reg r1_valid_reg;
  reg r1_release_reg;
  reg [RECIP_OUT_W-1:0] r1_rd_reg;
  reg [RECIP_EXP_W-1:0] r1_nd_reg;
  reg [SINR_W-1:0] r1_lsinr_reg;

  always @(posedge clk) begin
    if (clear) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= rsp_take;
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      r1_release_reg <= tag[REQ_TAG_W-1];
      r1_rd_reg      <= recip_rsp_data;
      r1_nd_reg      <= recip_rsp_exp;
      r1_lsinr_reg   <= soft_rd_sinr[tag_row*SINR_W+:SINR_W];
    end
  end

  reg r2_valid_reg;
  reg r2_release_reg;
  reg [RECIP_EXP_W-1:0] r2_nd_reg;
  reg [SSINR_PRODUCT_W-1:0] r2_product_reg;

  always @(posedge clk) begin
    if (clear) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r2_release_reg <= r1_release_reg;
    r2_nd_reg      <= r1_nd_reg;
    r2_product_reg <= r1_lsinr_reg * r1_rd_reg;
  end

  wire [SSINR_PRODUCT_W:0] ssinr_round = {1'b0, r2_product_reg} +
      ({{SSINR_PRODUCT_W{1'b0}}, 1'b1} << (r2_nd_reg - 1'b1));
  wire [SSINR_PRODUCT_W:0] ssinr_wide = ssinr_round >> r2_nd_reg;
  wire [SINR_W-1:0] ssinr = (ssinr_wide > {{(SSINR_PRODUCT_W + 1 - SINR_W) {1'b0}}, {SINR_W{1'b1}}}) ?
      {SINR_W{1'b1}} : ssinr_wide[SINR_W-1:0];

  // Holding FIFO toward gsic_sic
  wire [HOLD_W-1:0] hold_entry;
  reg [LAYER_IDX_W-1:0] send_layer_reg;
  reg release_reg;

  gsic_fifo #(
      .WIDTH  (HOLD_W),
      .DEPTH  (HOLD_DEPTH),
      .COUNT_W(HOLD_COUNT_W)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (r2_valid_reg),
      .in_ready (hold_in_ready),
      .in_data  ({r2_release_reg, ssinr}),
      .out_valid(sc_valid),
      .out_ready(sc_ready),
      .out_data (hold_entry),
      .count    (hold_count)
  );

  assign send     = sc_valid && sc_ready;
  assign sc_sinr  = hold_entry[SINR_W-1:0];
  assign sc_layer = send_layer_reg;

  always @(posedge clk) begin
    if (clear) begin
      send_layer_reg <= {LAYER_IDX_W{1'b0}};
    end else if (send) begin
      if ({1'b0, send_layer_reg} == layer_last) begin
        send_layer_reg <= {LAYER_IDX_W{1'b0}};
      end else begin
        send_layer_reg <= send_layer_reg + 1'b1;
      end
    end
  end

  // Set release: after the last scale of a PRB's last group in SOFT, one
  // cycle after the handoff of that group otherwise
  always @(posedge clk) begin
    if (clear) begin
      release_reg <= 1'b0;
    end else if (cfg_soft) begin
      release_reg <= send && hold_entry[HOLD_W-1];
    end else begin
      release_reg <= handoff && grp_prb_last;
    end
  end

  assign soft_set_release = release_reg;

  assign soft_idle = !pend_valid && !seq_busy_reg && (d_reserve_reg == {D_COUNT_W{1'b0}}) &&
      (hold_reserve_reg == {HOLD_COUNT_W{1'b0}}) && (stale_reg == {OUTSTANDING_W{1'b0}}) &&
      !release_reg;

endmodule
