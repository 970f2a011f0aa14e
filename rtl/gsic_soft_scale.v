// Group scales of gsic_soft. Each group handed over by gsic_sched takes the
// slot sums Vsum of its n REs, and per layer j forms dev_j = n vc_j -
// 12 Vsum_j against the vc copy of its coefficient set, which goes through
// the shared multiplier to d_j = rndm(dev_j TN[n], 16). Then for each layer
// k the signed sum over the weights w_kj d_j takes four 8 x 8 products a
// cycle, and D_k goes into a 4-entry FIFO toward the reciprocal port.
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
    copy_rd_set,
    copy_rd_data,
    w_rd_set,
    w_rd_row,
    w_rd_data,
    dev_valid,
    dev_ready,
    dev_magnitude,
    dev_negative,
    dev_scale,
    dev_layer,
    d_write_valid,
    d_write_layer,
    d_write_negative,
    d_write_magnitude,
    d_valid,
    d_ready,
    d_value,
    d_release,
    d_set,
    d_row,
    scale_idle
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
  localparam SCALED_W = DEV_W - 1;
  localparam PRODUCT_W = WGT_W + V_W;
  localparam SHIFT_TOP = 15;
  localparam TERM_W = PRODUCT_W + SHIFT_TOP + 1;
  localparam PART_W = TERM_W + 2;
  localparam DIFF_W = WSUM_W - D_FRAC + 1;
  localparam D_DEPTH = 4;
  localparam D_COUNT_W = 3;
  localparam D_ENTRY_W = D_W + LAYER_IDX_W + 2;
  localparam PEND_W = GROUP_W + 2;
  localparam PEND_DEPTH = 2;
  localparam PEND_COUNT_W = 2;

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
  output wire copy_rd_set;
  input wire [MAX_LAYERS*VBAR_SUM_W-1:0] copy_rd_data;
  output wire w_rd_set;
  output wire [LAYER_IDX_W-1:0] w_rd_row;
  input wire [(MAX_LAYERS-1)*WGT_ENTRY_W-1:0] w_rd_data;
  output wire dev_valid;
  input wire dev_ready;
  output wire [DEV_W-1:0] dev_magnitude;
  output wire dev_negative;
  output wire [TN_W-1:0] dev_scale;
  output wire [LAYER_IDX_W-1:0] dev_layer;
  input wire d_write_valid;
  input wire [LAYER_IDX_W-1:0] d_write_layer;
  input wire d_write_negative;
  input wire [V_W-1:0] d_write_magnitude;
  output wire d_valid;
  input wire d_ready;
  output wire [D_W-1:0] d_value;
  output wire d_release;
  output wire d_set;
  output wire [LAYER_IDX_W-1:0] d_row;
  output wire scale_idle;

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
  /* verilator lint_on UNUSEDSIGNAL */

  // TN[n] = rnd(2^16 / (12 n))
  function automatic [TN_W-1:0] group_scale;
    input [GROUP_W-1:0] count;
    begin
      case (count)
        5'd1: group_scale = 13'd5461;
        5'd2: group_scale = 13'd2731;
        5'd3: group_scale = 13'd1820;
        5'd4: group_scale = 13'd1365;
        5'd5: group_scale = 13'd1092;
        5'd6: group_scale = 13'd910;
        5'd7: group_scale = 13'd780;
        5'd8: group_scale = 13'd683;
        5'd9: group_scale = 13'd607;
        5'd10: group_scale = 13'd546;
        5'd11: group_scale = 13'd496;
        5'd12: group_scale = 13'd455;
        5'd13: group_scale = 13'd420;
        5'd14: group_scale = 13'd390;
        5'd15: group_scale = 13'd364;
        default: group_scale = 13'd341;
      endcase
    end
  endfunction

  // n vc for n of 1 to 16, at most 16 x 1536. At n = 16 the low bits are
  // zero, so two levels of adds and a select are enough.
  function automatic [SCALED_W-1:0] count_times;
    input [GROUP_W-1:0] count;
    input [VBAR_SUM_W-1:0] vc;
    reg [SCALED_W-1:0] vc_wide;
    reg [SCALED_W-1:0] low;
    begin
      vc_wide = {{(SCALED_W - VBAR_SUM_W) {1'b0}}, vc};
      low = ((count[0] ? vc_wide : {SCALED_W{1'b0}}) + (count[1] ? vc_wide << 1 : {SCALED_W{1'b0}})) +
          ((count[2] ? vc_wide << 2 : {SCALED_W{1'b0}}) + (count[3] ? vc_wide << 3 : {SCALED_W{1'b0}}));
      count_times = count[4] ? vc_wide << 4 : low;
    end
  endfunction

  // Groups handed over, waiting for the unit
  wire pend_valid;
  wire [PEND_W-1:0] pend_data;
  reg dev_busy_reg;
  reg seq_busy_reg;
  wire group_load = pend_valid && !dev_busy_reg && !seq_busy_reg;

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
      .out_ready(group_load),
      .out_data (pend_data),
      .count    (pend_count)
  );

  // The group's Vsum are kept, so its slot-sum set is free at once. The
  // groups use the two slot-sum sets in turn, whatever their coefficient set.
  reg sum_set_reg;
  reg [VSUM_W-1:0] vsum_reg[0:ENTRIES_PAD-1];
  reg [GROUP_W-1:0] count_reg;
  reg group_set_reg;
  reg prb_last_reg;
  integer layer;

  always @(posedge clk) begin
    if (clear) begin
      sum_set_reg <= 1'b0;
    end else if (group_load) begin
      sum_set_reg <= !sum_set_reg;
    end
  end

  always @(posedge clk) begin
    if (group_load) begin
      for (layer = 0; layer < ENTRIES_PAD; layer = layer + 1) begin
        if (layer < MAX_LAYERS) begin
          vsum_reg[layer] <= sum_set_reg ? sums[(MAX_LAYERS+layer)*VSUM_W+:VSUM_W] :
              sums[layer*VSUM_W+:VSUM_W];
        end else begin
          vsum_reg[layer] <= {VSUM_W{1'b0}};
        end
      end
      count_reg     <= pend_data[GROUP_W-1:0];
      group_set_reg <= pend_data[GROUP_W];
      prb_last_reg  <= pend_data[GROUP_W+1];
    end
  end

  assign set_free = group_load;
  assign copy_rd_set = group_set_reg;

  // dev_j, one layer a cycle in three stages toward the multiplier: the
  // layer's vc and Vsum, then n vc and 12 Vsum, then dev as a sign and a
  // magnitude. The stages move together while the multiplier takes dev.
  reg [LAYER_W-1:0] dev_next_reg;
  reg [LAYER_W-1:0] d_written_reg;
  reg x_valid_reg;
  reg [LAYER_IDX_W-1:0] x_layer_reg;
  reg [VBAR_SUM_W-1:0] x_vc_reg;
  reg [VSUM_W-1:0] x_vsum_reg;
  reg w_valid_reg;
  reg [LAYER_IDX_W-1:0] w_layer_reg;
  reg [SCALED_W-1:0] w_scaled_vc_reg;
  reg [SCALED_W-1:0] w_scaled_vsum_reg;
  reg y_valid_reg;
  reg [LAYER_IDX_W-1:0] y_layer_reg;
  reg [DEV_W-1:0] y_magnitude_reg;
  reg y_negative_reg;
  wire advance = !y_valid_reg || dev_ready;
  wire x_load = dev_busy_reg && (dev_next_reg != cfg_layers) && advance;
  wire [LAYER_IDX_W-1:0] dev_next = dev_next_reg[LAYER_IDX_W-1:0];
  wire [LAYER_W-1:0] d_written_next = d_written_reg + {{(LAYER_W - 1) {1'b0}}, d_write_valid};
  wire dev_done = dev_busy_reg && (d_written_next == cfg_layers);
  wire signed [DEV_W-1:0] dev = $signed(
      {1'b0, w_scaled_vc_reg}
  ) - $signed(
      {1'b0, w_scaled_vsum_reg}
  );

  always @(posedge clk) begin
    if (clear) begin
      dev_busy_reg  <= 1'b0;
      dev_next_reg  <= {LAYER_W{1'b0}};
      d_written_reg <= {LAYER_W{1'b0}};
      x_valid_reg   <= 1'b0;
      w_valid_reg   <= 1'b0;
      y_valid_reg   <= 1'b0;
    end else begin
      if (group_load) begin
        dev_busy_reg  <= 1'b1;
        dev_next_reg  <= {LAYER_W{1'b0}};
        d_written_reg <= {LAYER_W{1'b0}};
      end else begin
        if (x_load) begin
          dev_next_reg <= dev_next_reg + 1'b1;
        end
        d_written_reg <= d_written_next;
        if (dev_done) begin
          dev_busy_reg <= 1'b0;
        end
      end
      if (advance) begin
        x_valid_reg <= x_load;
        w_valid_reg <= x_valid_reg;
        y_valid_reg <= w_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      x_layer_reg       <= dev_next;
      x_vc_reg          <= copy_rd_data[dev_next*VBAR_SUM_W+:VBAR_SUM_W];
      x_vsum_reg        <= vsum_reg[dev_next];
      w_layer_reg       <= x_layer_reg;
      w_scaled_vc_reg   <= count_times(count_reg, x_vc_reg);
      w_scaled_vsum_reg <= {x_vsum_reg, 3'b000} + {1'b0, x_vsum_reg, 2'b00};
      y_layer_reg       <= w_layer_reg;
      y_negative_reg    <= dev[DEV_W-1];
      y_magnitude_reg   <= dev[DEV_W-1] ? -dev : dev;
    end
  end

  assign dev_valid = y_valid_reg;
  assign dev_magnitude = y_magnitude_reg;
  assign dev_negative = y_negative_reg;
  assign dev_scale = group_scale(count_reg);
  assign dev_layer = y_layer_reg;

  // d_j as a sign and a magnitude of at most 128
  reg [V_W-1:0] d_magnitude_reg[0:ENTRIES_PAD-1];
  reg [ENTRIES_PAD-1:0] d_negative_reg;

  always @(posedge clk) begin
    if (d_write_valid) begin
      d_magnitude_reg[d_write_layer] <= d_write_magnitude;
      d_negative_reg[d_write_layer]  <= d_write_negative;
    end
  end

  // Weight sums, one row per layer k and four entries a cycle
  reg [LAYER_IDX_W-1:0] seq_row_reg;
  reg [CHUNK_W-1:0] seq_chunk_reg;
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
  wire d_pop = d_valid && d_ready;

  assign w_rd_set = group_set_reg;
  assign w_rd_row = seq_row_reg;

  always @(posedge clk) begin
    if (clear) begin
      seq_busy_reg  <= 1'b0;
      seq_row_reg   <= {LAYER_IDX_W{1'b0}};
      seq_chunk_reg <= {CHUNK_W{1'b0}};
    end else if (dev_done) begin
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
  reg [LANES*V_W-1:0] lane_d;
  reg [LANES-1:0] lane_negative;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      entry = {seq_chunk_reg, lane[LANE_IDX_W-1:0]};
      if (entry < seq_row_reg) entry_layer = entry;
      else entry_layer = entry + 1'b1;
      if ({1'b0, entry} < layer_last) begin
        lane_wm[lane*WGT_W+:WGT_W] = row_pad[entry*WGT_ENTRY_W+:WGT_W];
        lane_we[lane*WGT_EXP_W+:WGT_EXP_W] = row_pad[entry*WGT_ENTRY_W+WGT_W+:WGT_EXP_W];
        lane_d[lane*V_W+:V_W] = d_magnitude_reg[entry_layer];
        lane_negative[lane] = d_negative_reg[entry_layer];
      end else begin
        lane_wm[lane*WGT_W+:WGT_W] = {WGT_W{1'b0}};
        lane_we[lane*WGT_EXP_W+:WGT_EXP_W] = {WGT_EXP_W{1'b0}};
        lane_d[lane*V_W+:V_W] = {V_W{1'b0}};
        lane_negative[lane] = 1'b0;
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
  reg [LANES*V_W-1:0] e1_d_reg;
  reg [LANES-1:0] e1_negative_reg;

  always @(posedge clk) begin
    if (clear) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= seq_issue;
    end
  end

  always @(posedge clk) begin
    if (seq_issue) begin
      e1_first_reg    <= (seq_chunk_reg == {CHUNK_W{1'b0}});
      e1_last_reg     <= seq_chunk_last;
      e1_row_reg      <= seq_row_reg;
      e1_set_reg      <= group_set_reg;
      e1_release_reg  <= prb_last_reg && seq_row_last;
      e1_wm_reg       <= lane_wm;
      e1_we_reg       <= lane_we;
      e1_d_reg        <= lane_d;
      e1_negative_reg <= lane_negative;
    end
  end

  // Stage 2: wm |d|, four 8 x 8 products
  reg e2_valid_reg;
  reg e2_first_reg;
  reg e2_last_reg;
  reg [LAYER_IDX_W-1:0] e2_row_reg;
  reg e2_set_reg;
  reg e2_release_reg;
  reg [LANES*PRODUCT_W-1:0] e2_product_reg;
  reg [LANES*WGT_EXP_W-1:0] e2_we_reg;
  reg [LANES-1:0] e2_negative_reg;

  always @(posedge clk) begin
    if (clear) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e2_first_reg    <= e1_first_reg;
    e2_last_reg     <= e1_last_reg;
    e2_row_reg      <= e1_row_reg;
    e2_set_reg      <= e1_set_reg;
    e2_release_reg  <= e1_release_reg;
    e2_we_reg       <= e1_we_reg;
    e2_negative_reg <= e1_negative_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      e2_product_reg[lane*PRODUCT_W+:PRODUCT_W] <= e1_wm_reg[lane*WGT_W+:WGT_W] *
          e1_d_reg[lane*V_W+:V_W];
    end
  end

  // Stage 3: each product shifted by 15 - we, signed, and the four added
  reg signed [PART_W-1:0] part;
  reg [TERM_W-1:0] term;

  always @* begin
    part = {PART_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      term = {{(TERM_W - PRODUCT_W) {1'b0}}, e2_product_reg[lane*PRODUCT_W+:PRODUCT_W]} <<
          (4'd15 - e2_we_reg[lane*WGT_EXP_W+:WGT_EXP_W]);
      if (e2_negative_reg[lane]) part = part - $signed({2'b00, term});
      else part = part + $signed({2'b00, term});
    end
  end

  reg e3_valid_reg;
  reg e3_first_reg;
  reg e3_last_reg;
  reg [LAYER_IDX_W-1:0] e3_row_reg;
  reg e3_set_reg;
  reg e3_release_reg;
  reg signed [PART_W-1:0] e3_part_reg;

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
  reg signed [WSUM_W-1:0] acc_reg;
  reg e4_done_reg;
  reg [LAYER_IDX_W-1:0] e4_row_reg;
  reg e4_set_reg;
  reg e4_release_reg;
  wire signed [WSUM_W-1:0] acc_base = e3_first_reg ? {WSUM_W{1'b0}} : acc_reg;

  always @(posedge clk) begin
    if (clear) begin
      e4_done_reg <= 1'b0;
    end else begin
      e4_done_reg <= e3_valid_reg && e3_last_reg;
    end
  end

  always @(posedge clk) begin
    if (e3_valid_reg) begin
      acc_reg <= acc_base + {{(WSUM_W - PART_W) {e3_part_reg[PART_W-1]}}, e3_part_reg};
    end
    e4_row_reg     <= e3_row_reg;
    e4_set_reg     <= e3_set_reg;
    e4_release_reg <= e3_release_reg;
  end

  // D_k = satu(4096 - rnd(Sum_k, 12), D_MIN, D_MAX) into the request FIFO,
  // formed as (2^24 + 2047 - Sum_k) >> 12 with one subtraction
  localparam signed [WSUM_W-1:0] D_BIAS = 35'sd16779263;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WSUM_W-1:0] d_wide = (D_BIAS - acc_reg) >>> D_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] d_diff = d_wide[DIFF_W-1:0];
  wire [D_W-1:0] d_new = (d_diff < $signed(
      {{(DIFF_W - D_W) {1'b0}}, D_MIN}
  )) ? D_MIN : (d_diff > $signed(
      {{(DIFF_W - D_W) {1'b0}}, D_MAX}
  )) ? D_MAX : d_diff[D_W-1:0];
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
      .in_data  ({e4_release_reg, e4_set_reg, e4_row_reg, d_new}),
      .out_valid(d_valid),
      .out_ready(d_ready),
      .out_data (d_entry),
      .count    (d_count)
  );

  assign d_value = d_entry[D_W-1:0];
  assign d_row = d_entry[D_W+:LAYER_IDX_W];
  assign d_set = d_entry[D_W+LAYER_IDX_W];
  assign d_release = d_entry[D_ENTRY_W-1];

  assign scale_idle = !pend_valid && !dev_busy_reg && !seq_busy_reg &&
      (d_reserve_reg == {D_COUNT_W{1'b0}});

endmodule
