// Formal harness for the RE interleaver of gsic_sic: the reorder buffer,
// its per-layer scalar bank and the output queue, at four layers.
//
// A writer model plays the stage loop. It launches groups of 1 to 16 REs
// into alternate halves, only into a half the reorder reports free, gives
// each group a permutation of the layers as its detection order, and then,
// pass by pass, writes one bank entry and the estimates of every slot in
// slot order, the last pass marked. Gaps between any two events are free.
// We follow one (RE, layer) picked by the solver at its group's launch and
// check the word popped at its position against what was written for it.
//
// With soft_in the harness runs op SOFT: a scale source sends the SINR of
// every layer of each group, layers in order and groups in launch order, at
// free times. The tracked word's SINR must then be the scale sent for its own
// group and layer, and no word may be read before that scale has arrived.
module gsic_fv_reorder #(
    parameter MAX_LAYERS = 4
) (
    input logic                        clk,
    input logic                        flush,
    input logic                        soft_in,
    input logic [                 4:0] cfg_layers,
    input logic                        launch_in,
    input logic [                 4:0] count_in,
    input logic [    MAX_LAYERS*4-1:0] perm_in,
    input logic                        bank_in,
    input logic                        bank_sel,
    input logic [                 1:0] qam_in,
    input logic [                15:0] sinr_in,
    input logic                        zero_in,
    input logic                        write_in,
    input logic [                23:0] data_in,
    input logic                        est_ready,
    input logic                        sc_in,
    input logic [                15:0] sc_sinr_in,
    input logic                        pick,
    input logic [                 3:0] pick_slot,
    input logic [                 3:0] pick_layer
);

  localparam SEL_W = $clog2(MAX_LAYERS);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;
  wire active = rst_n && !flush;
  wire [3:0] last_layer = 4'(cfg_layers - 5'd1);
  wire cfg_soft = soft_in;

  function automatic logic [3:0] layer_at(input logic [MAX_LAYERS*4-1:0] layers, input logic [3:0] pos);
    layer_at = 4'd0;
    for (int s = 0; s < MAX_LAYERS; s++) begin
      if (pos == 4'(s)) layer_at = layers[s*4+:4];
    end
  endfunction

  function automatic logic is_perm(input logic [MAX_LAYERS*4-1:0] layers, input logic [4:0] count);
    logic [MAX_LAYERS-1:0] seen;
    seen    = '0;
    is_perm = 1'b1;
    for (int s = 0; s < MAX_LAYERS; s++) begin
      if (s < count) begin
        if ({1'b0, layers[s*4+:4]} >= count) is_perm = 1'b0;
        else if (seen[layers[s*4+:SEL_W]]) is_perm = 1'b0;
        else seen[layers[s*4+:SEL_W]] = 1'b1;
      end
    end
  endfunction

  // Writer model: up to two launched groups still being written, oldest
  // first. bp is the next pass whose bank entry is due, wp and wr the pass
  // and slot of the next estimate.
  logic [1:0] wq_cnt;
  logic wq_half[0:1];
  logic [4:0] wq_count[0:1];
  logic [MAX_LAYERS*4-1:0] wq_perm[0:1];
  logic [2:0] wq_bp[0:1];
  logic [2:0] wq_wp[0:1];
  logic [3:0] wq_wr[0:1];
  logic next_half;

  wire [1:0] half_busy;
  wire launch_valid = active && launch_in && !half_busy[next_half] && (wq_cnt != 2'd2);
  wire launch_half = next_half;
  wire [4:0] launch_count = count_in;

  // Bank entry of the next pass of the first group that still owes one, or
  // of a group launched in this cycle
  wire bank_head = (wq_cnt != 2'd0) && (wq_bp[0] < 3'(cfg_layers)) && !bank_sel;
  wire bank_second = (wq_cnt == 2'd2) && (wq_bp[1] < 3'(cfg_layers)) && bank_sel;
  wire bank_new = launch_valid && (wq_cnt == 2'd0 || (wq_cnt == 2'd1 && bank_sel));
  wire bank_wr_en = active && bank_in && (bank_head || bank_second || bank_new);
  wire bank_wr_half = bank_new ? launch_half : (bank_head ? wq_half[0] : wq_half[1]);
  wire [3:0] bank_wr_layer = bank_new ? layer_at(perm_in, 4'd0) :
      (bank_head ? layer_at(wq_perm[0], 4'(wq_bp[0])) : layer_at(wq_perm[1], 4'(wq_bp[1])));
  wire bank_new_taken = bank_wr_en && bank_new;
  wire bank_second_taken = bank_wr_en && !bank_new && bank_second;
  wire bank_head_taken = bank_wr_en && !bank_new && bank_head;

  // Estimate of the head group, once its pass's bank entry is written
  wire est_wr_en = active && write_in && (wq_cnt != 2'd0) && (wq_bp[0] > wq_wp[0]);
  wire est_wr_half = wq_half[0];
  wire [3:0] est_wr_slot = wq_wr[0];
  wire [3:0] est_wr_layer = layer_at(wq_perm[0], 4'(wq_wp[0]));
  wire est_wr_last = (wq_wp[0] == 3'(last_layer));
  wire [23:0] est_wr_data = data_in;
  wire slot_end = ({1'b0, wq_wr[0]} == wq_count[0] - 5'd1);
  wire head_done = est_wr_en && est_wr_last && slot_end;

  // Scale source: the k-th complete run of layers is the scale of the k-th
  // launched group. seq_idx and launch_idx count both modulo 8.
  logic [3:0] sc_next;
  logic [2:0] seq_idx;
  logic [2:0] launch_idx;
  wire sc_ready;
  wire sc_valid = active && cfg_soft && sc_in;
  wire sc_take = sc_valid && sc_ready;
  wire sc_end = sc_take && (sc_next == last_layer);

  always_ff @(posedge clk) begin
    if (!active) begin
      sc_next    <= '0;
      seq_idx    <= '0;
      launch_idx <= '0;
    end else begin
      if (sc_take) sc_next <= sc_end ? 4'd0 : sc_next + 4'd1;
      if (sc_end) seq_idx <= seq_idx + 3'd1;
      if (launch_valid) launch_idx <= launch_idx + 3'd1;
    end
  end

  wire est_valid;
  wire [11:0] est_re;
  wire [11:0] est_im;
  wire [1:0] est_qam;
  wire [15:0] est_sinr;
  wire est_zero;
  wire est_last;

  gsic_sic_reorder #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_reorder (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_soft     (cfg_soft),
      .last_layer   (last_layer),
      .launch_valid (launch_valid),
      .launch_half  (launch_half),
      .launch_count (launch_count),
      .half_busy    (half_busy),
      .bank_wr_en   (bank_wr_en),
      .bank_wr_half (bank_wr_half),
      .bank_wr_layer(bank_wr_layer),
      .bank_wr_qam  (qam_in),
      .bank_wr_sinr (sinr_in),
      .bank_wr_zero (zero_in),
      .sc_valid     (sc_valid),
      .sc_ready     (sc_ready),
      .sc_layer     (sc_next),
      .sc_sinr      (sc_sinr_in),
      .est_wr_en    (est_wr_en),
      .est_wr_half  (est_wr_half),
      .est_wr_slot  (est_wr_slot),
      .est_wr_layer (est_wr_layer),
      .est_wr_last  (est_wr_last),
      .est_wr_data  (est_wr_data),
      .est_valid    (est_valid),
      .est_ready    (est_ready),
      .est_re       (est_re),
      .est_im       (est_im),
      .est_qam      (est_qam),
      .est_sinr     (est_sinr),
      .est_zero     (est_zero),
      .est_last     (est_last)
  );

  wire pop = est_valid && est_ready;
  wire [1:0] wq_at = wq_cnt - 2'(head_done);

  always_ff @(posedge clk) begin
    if (!active) begin
      wq_cnt    <= '0;
      next_half <= 1'b0;
    end else begin
      wq_cnt <= wq_at + 2'(launch_valid);
      if (launch_valid) next_half <= !next_half;

      // Head group
      if (bank_head_taken) wq_bp[0] <= wq_bp[0] + 3'd1;
      if (est_wr_en) begin
        if (slot_end) begin
          wq_wr[0] <= '0;
          wq_wp[0] <= wq_wp[0] + 3'd1;
        end else begin
          wq_wr[0] <= wq_wr[0] + 4'd1;
        end
      end
      if (bank_second_taken) wq_bp[1] <= wq_bp[1] + 3'd1;

      // The second group moves up when the head is written out
      if (head_done) begin
        wq_half[0]  <= wq_half[1];
        wq_count[0] <= wq_count[1];
        wq_perm[0]  <= wq_perm[1];
        wq_bp[0]    <= wq_bp[1] + 3'(bank_second_taken);
        wq_wp[0]    <= wq_wp[1];
        wq_wr[0]    <= wq_wr[1];
      end
      if (launch_valid) begin
        wq_half[wq_at]  <= launch_half;
        wq_count[wq_at] <= launch_count;
        wq_perm[wq_at]  <= perm_in;
        wq_bp[wq_at]    <= 3'(bank_new_taken);
        wq_wp[wq_at]    <= '0;
        wq_wr[wq_at]    <= '0;
      end
    end
  end

  // Words launched and not yet popped
  logic [7:0] pending;
  wire [7:0] launch_words = 8'(launch_count) * 8'(cfg_layers);
  always_ff @(posedge clk) begin
    if (!active) pending <= '0;
    else pending <= pending + (launch_valid ? launch_words : 8'd0) - 8'(pop);
  end

  // Read side of the reorder
  wire rd_issue = u_reorder.rd_issue;
  wire out_half = u_reorder.out_half_reg;
  wire [3:0] out_slot = u_reorder.out_slot_reg;
  wire [3:0] out_layer = u_reorder.out_layer_reg;

  // The tracked estimate
  logic armed;
  logic written;
  logic read;
  logic bank_seen;
  logic scale_seen;
  logic [2:0] t_idx;
  logic half;
  logic [3:0] slot;
  logic [3:0] layer;
  logic [2:0] stage;
  logic [7:0] ahead;
  logic [23:0] data;
  logic [1:0] exp_qam;
  logic [15:0] exp_sinr;
  logic exp_zero;

  wire [7:0] pick_pos = 8'(pick_slot) * 8'(cfg_layers) + 8'(pick_layer);
  wire pick_ok = launch_valid && pick && !armed && ({1'b0, pick_slot} < launch_count) &&
                 ({1'b0, pick_layer} < cfg_layers);
  logic [2:0] pick_stage;
  always_comb begin
    pick_stage = '0;
    for (int s = 0; s < MAX_LAYERS; s++) begin
      if ((s < cfg_layers) && (perm_in[s*4+:4] == pick_layer)) pick_stage = 3'(s);
    end
  end

  wire tracked_bank = armed && !read && bank_wr_en && (bank_wr_half == half) && (bank_wr_layer == layer);
  wire tracked_write = armed && !read && est_wr_en && (est_wr_half == half) && (est_wr_slot == slot) &&
                       (est_wr_layer == layer);
  wire tracked_read = armed && !read && rd_issue && (out_half == half) && (out_slot == slot) &&
                      (out_layer == layer);
  wire tracked_pop = armed && pop && (ahead == 8'd0);
  wire tracked_scale = armed && !read && sc_take && (seq_idx == t_idx) && (sc_next == layer);

  always_ff @(posedge clk) begin
    if (!active) begin
      armed <= 1'b0;
    end else if (pick_ok) begin
      armed     <= 1'b1;
      written   <= 1'b0;
      read      <= 1'b0;
      bank_seen <= 1'b0;
      scale_seen <= 1'b0;
      t_idx     <= launch_idx;
      half      <= launch_half;
      slot      <= pick_slot;
      layer     <= pick_layer;
      stage     <= pick_stage;
      ahead     <= pending - 8'(pop) + pick_pos;
      if (bank_new_taken && (pick_stage == 3'd0)) begin
        bank_seen <= 1'b1;
        exp_qam   <= qam_in;
        if (!cfg_soft) exp_sinr <= sinr_in;
        exp_zero <= zero_in;
      end
    end else if (armed) begin
      if (tracked_bank) begin
        bank_seen <= 1'b1;
        exp_qam   <= qam_in;
        if (!cfg_soft) exp_sinr <= sinr_in;
        exp_zero <= zero_in;
      end
      if (tracked_scale) begin
        scale_seen <= 1'b1;
        exp_sinr   <= sc_sinr_in;
      end
      if (tracked_write) begin
        written <= 1'b1;
        data    <= est_wr_data;
      end
      if (tracked_read) read <= 1'b1;
      if (pop) ahead <= ahead - 8'd1;
      if (tracked_pop) armed <= 1'b0;
    end
  end

`ifdef FORMAL
  // Environment
  always_comb begin
    assume ((cfg_layers >= 5'd1) && (cfg_layers <= 5'(MAX_LAYERS)));
    if (launch_in) assume ((count_in >= 5'd1) && (count_in <= 5'd16) && is_perm(perm_in, cfg_layers));
  end

  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_ff @(posedge clk) if (past_valid) assume ((cfg_layers == $past(cfg_layers)) && (cfg_soft == $past(cfg_soft)));

`ifndef FV_PROPERTIES_ONLY
  // Induction invariants: the writer model and the tracked estimate against
  // the state of the reorder
  wire [1:0] busy = u_reorder.busy_reg;
  wire oh = out_half;
  wire [4:0] cnt_oh = u_reorder.count_reg[oh];
  wire [4:0] cnt_other = u_reorder.count_reg[!oh];
  wire [4:0] rdy_oh = u_reorder.ready_reg[oh];
  wire [1:0] nbusy = 2'(busy[0]) + 2'(busy[1]);
  wire [7:0] read_pos = 8'(out_slot) * 8'(cfg_layers) + 8'(out_layer);
  wire [7:0] t_pos = 8'(slot) * 8'(cfg_layers) + 8'(layer);
  wire [7:0] rem_oh = busy[oh] ? 8'(cnt_oh) * 8'(cfg_layers) - read_pos : 8'd0;
  wire [7:0] rem_other = busy[!oh] ? 8'(cnt_other) * 8'(cfg_layers) : 8'd0;
  wire [1:0] fifo_count = u_reorder.u_out.count_reg;
  wire [1:0] fifo_rd = u_reorder.u_out.rd_ptr_reg;
  wire [1:0] fifo_wr = u_reorder.u_out.wr_ptr_reg;
  wire [2:0] fifo_sum = 3'(fifo_rd) + 3'(ahead[1:0]);
  wire [1:0] fifo_at = (fifo_sum >= 3'd3) ? 2'(fifo_sum - 3'd3) : fifo_sum[1:0];
  wire [2:0] fifo_end = 3'(fifo_rd) + 3'(fifo_count);
  wire [43:0] fifo_word = u_reorder.u_out.store[fifo_at];
  wire [43:0] expect_word = {(layer == last_layer), exp_zero, exp_sinr, exp_qam, data};
  wire [6:0] ram_cell = {half, slot, layer[SEL_W-1:0]};
  wire [2:0] bank_cell = {half, layer[SEL_W-1:0]};

  // Scale flags: the launched groups still waiting for scales are the newest
  wire [1:0] scaled = u_reorder.scaled_reg;
  wire [1:0] unscaled = busy & ~scaled;
  wire [1:0] n_unscaled = 2'(unscaled[0]) + 2'(unscaled[1]);
  wire [2:0] seq_gap = launch_idx - seq_idx;
  wire [2:0] t_gap = t_idx - seq_idx;
  wire [2:0] t_done = seq_idx - t_idx;
  wire [2:0] t_age = launch_idx - t_idx;
  wire t_newest = (nbusy == 2'd1) || (half != oh);

  // Where the tracked group stands in the writer model
  wire in_head = (wq_cnt != 2'd0) && (wq_half[0] == half);
  wire in_second = (wq_cnt == 2'd2) && (wq_half[1] == half);
  wire [1:0] t_e = in_head ? 2'd0 : 2'd1;

  always_comb begin
    if (active) begin
      // Halves: read in launch order, writer groups are the newest
      assert (next_half == (oh ^ busy[0] ^ busy[1]));
      if (busy[!oh]) assert (busy[oh]);
      assert (wq_cnt <= nbusy);
      if (wq_cnt != 2'd0) assert (wq_half[0] == ((nbusy == wq_cnt) ? oh : !oh));
      if (wq_cnt == 2'd2) assert (wq_half[1] == !wq_half[0]);
      for (int h = 0; h < 2; h++) begin
        if (busy[h]) begin
          assert ((u_reorder.count_reg[h] >= 5'd1) && (u_reorder.count_reg[h] <= 5'd16));
          if ((wq_cnt != 2'd0) && (wq_half[0] == 1'(h))) begin
            assert (u_reorder.ready_reg[h] == ((wq_wp[0] == 3'(last_layer)) ? 5'(wq_wr[0]) : 5'd0));
          end else if ((wq_cnt == 2'd2) && (wq_half[1] == 1'(h))) begin
            assert (u_reorder.ready_reg[h] == 5'd0);
          end else begin
            assert (u_reorder.ready_reg[h] == u_reorder.count_reg[h]);
          end
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (e < wq_cnt) begin
          assert (wq_count[e] == u_reorder.count_reg[wq_half[e]]);
          assert ((wq_wp[e] < 3'(cfg_layers)) && ({1'b0, wq_wr[e]} < wq_count[e]));
          assert ((wq_bp[e] <= 3'(cfg_layers)) && (wq_bp[e] >= wq_wp[e]));
          if (wq_wr[e] != 4'd0) assert (wq_bp[e] > wq_wp[e]);
          assert (is_perm(wq_perm[e], cfg_layers));
          if (e == 1) assert ((wq_wp[e] == 3'd0) && (wq_wr[e] == 4'd0));
        end
      end

      // Scale flags against the scale source
      if (cfg_soft) begin
        assert (seq_gap == 3'(n_unscaled));
        assert (sc_next <= last_layer);
        if (sc_next != 4'd0) assert (n_unscaled != 2'd0);
        if ((n_unscaled == 2'd1) && (nbusy == 2'd2)) assert (!unscaled[oh]);
        if (busy[oh] && ((out_slot != 4'd0) || (out_layer != 4'd0))) assert (scaled[oh]);
      end else begin
        assert (sc_next == 4'd0);
      end

      // Read pointer
      assert (out_layer <= last_layer);
      if (busy[oh]) begin
        assert ((5'(out_slot) < cnt_oh) && (5'(out_slot) <= rdy_oh));
        if (out_layer != 4'd0) assert (5'(out_slot) < rdy_oh);
      end else begin
        assert ((out_slot == 4'd0) && (out_layer == 4'd0));
      end

      // Output queue and the word count
      assert ((fifo_count <= 2'd3) && (fifo_rd <= 2'd2) && (fifo_wr <= 2'd2));
      assert (fifo_wr == ((fifo_end >= 3'd3) ? 2'(fifo_end - 3'd3) : fifo_end[1:0]));
      assert (u_reorder.occ_reg == fifo_count + 2'(u_reorder.rd_pend_reg));
      assert (pending == 8'(u_reorder.occ_reg) + rem_oh + rem_other);

      // The tracked estimate
      if (armed) begin
        assert ((layer <= last_layer) && (3'(stage) < 3'(cfg_layers)) && (5'(slot) < 5'd16));
        if (read) begin
          assert (written && bank_seen && (ahead < 8'(u_reorder.occ_reg)));
          if (ahead < 8'(fifo_count)) begin
            assert (fifo_word == expect_word);
          end else begin
            assert (u_reorder.rd_pend_reg && (u_reorder.ram_rd_data == data));
            assert ((u_reorder.rd_qam_reg == exp_qam) && (u_reorder.rd_sinr_reg == exp_sinr));
            assert ((u_reorder.rd_zero_reg == exp_zero) && (u_reorder.rd_last_reg == (layer == last_layer)));
          end
        end else begin
          assert (busy[half] && (5'(slot) < u_reorder.count_reg[half]));
          if (half == oh) assert ((t_pos >= read_pos) && (ahead == 8'(u_reorder.occ_reg) + t_pos - read_pos));
          else assert (ahead == 8'(u_reorder.occ_reg) + rem_oh + t_pos);
          if (in_head || in_second) begin
            assert (layer_at(wq_perm[t_e], 4'(stage)) == layer);
            assert (written == ((wq_wp[t_e] > stage) || ((wq_wp[t_e] == stage) && (wq_wr[t_e] > slot))));
            assert (bank_seen == (wq_bp[t_e] > stage));
          end else begin
            assert (written && bank_seen);
          end
          if (written) assert (u_reorder.u_ram.g_model.mem[ram_cell] == data);
          if (bank_seen) begin
            assert (u_reorder.bank_qam_reg[bank_cell] == exp_qam);
            assert (u_reorder.bank_zero_reg[bank_cell] == exp_zero);
            if (!cfg_soft) assert (u_reorder.bank_sinr_reg[bank_cell] == exp_sinr);
          end

          // Scales of the tracked group
          if (cfg_soft) begin
            assert (t_age == (t_newest ? 3'd1 : 3'd2));
            if (scaled[half]) begin
              assert (scale_seen);
              assert (t_done == ((half == oh) && busy[!oh] && scaled[!oh] ? 3'd2 : 3'd1));
            end else begin
              assert (t_gap == (((n_unscaled == 2'd2) && (half != oh)) ? 3'd1 : 3'd0));
              assert (scale_seen == ((t_gap == 3'd0) && (sc_next > layer)));
            end
            if (scale_seen) assert (u_reorder.bank_sinr_reg[bank_cell] == exp_sinr);
          end else begin
            assert (!scale_seen);
          end
        end
      end
    end
  end
`endif

  // Properties
  always_comb begin
    if (active) begin
      // No word without a launch, and the writer only ever meets a half the
      // reorder still holds
      if (pop) assert (pending != 8'd0);
      if (est_wr_en) assert (half_busy[est_wr_half]);
      if (bank_wr_en && !bank_new) assert (half_busy[bank_wr_half]);

      // The tracked cell is read only after its write, and its bank entry
      // and cell are not written again before that read
      if (tracked_read) assert (written && bank_seen && (scale_seen || !cfg_soft));
      if (armed && !read) begin
        assert (!(tracked_write && written));
        assert (!(tracked_bank && bank_seen));
        assert (!(tracked_scale && scale_seen));
      end

      // At its position the stream carries exactly the tracked estimate
      if (tracked_pop) begin
        assert (read);
        assert ({est_im, est_re} == data);
        assert (est_last == (layer == last_layer));
        assert ((est_qam == exp_qam) && (est_sinr == exp_sinr) && (est_zero == exp_zero));
      end
    end
  end
`endif

endmodule
