// Bound assertions for gsic_sic and its fetch and reorder parts.

module gsic_sic_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic [ 4:0] cfg_layers,
    input logic        grp_valid,
    input logic        grp_ready,
    input logic [ 4:0] grp_count,
    input logic        grp_set,
    input logic        grp_prb_last,
    input logic        zf_rd_en,
    input logic [ 3:0] zf_rd_slot,
    input logic        zf_take_valid,
    input logic [ 3:0] zf_take_slot,
    input logic        set_release,
    input logic        est_valid,
    input logic        est_ready,
    input logic [11:0] est_re,
    input logic [11:0] est_im,
    input logic [ 1:0] est_qam,
    input logic [15:0] est_sinr,
    input logic        est_zero,
    input logic        est_last,
    input logic        run_reg,
    input logic [ 3:0] slot_reg,
    input logic [ 3:0] stage_reg,
    input logic        half_reg,
    input logic        next_pass,
    input logic        launch,
    input logic        launch_half,
    input logic [ 1:0] half_busy,
    input logic        load,
    input logic        load_half,
    input logic [ 3:0] head_stage,
    input logic        est_wr_en,
    input logic        est_wr_half
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Reset and flush quiet the handshakes
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !grp_ready && !est_valid && !zf_take_valid && !set_release);
  a_flush_quiet :
  assert property (disable iff (1'b0) rst_n && flush |-> !grp_ready && !est_valid && !zf_take_valid && !set_release);

  // Groups from gsic_sched hold until taken and are 1 to 16 REs
  a_grp_hold :
  assert property (grp_valid && !grp_ready |=> grp_valid && $stable(
      grp_count
  ) && $stable(
      grp_set
  ) && $stable(
      grp_prb_last
  ));
  a_grp_count :
  assert property (grp_valid |-> grp_count >= 5'd1 && grp_count <= 5'd16);

  // Estimates hold until taken
  a_est_hold :
  assert property (est_valid && !est_ready |=> est_valid && $stable(
      est_re
  ) && $stable(
      est_im
  ) && $stable(
      est_qam
  ) && $stable(
      est_sinr
  ) && $stable(
      est_zero
  ) && $stable(
      est_last
  ));

  // Every RE carries exactly L estimates in layer order
  logic [4:0] out_layer;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_layer <= '0;
    else if (est_valid && est_ready) out_layer <= est_last ? 5'd0 : out_layer + 5'd1;
  end
  a_est_last :
  assert property (est_valid |-> est_last == (out_layer == cfg_layers - 5'd1));

  // A pass never stalls: 16 consecutive slots, then the next pass or a stop
  a_pass_cadence :
  assert property (run_reg && slot_reg != 4'd15 |=> run_reg && slot_reg == $past(slot_reg) + 4'd1);
  a_next_pass_stage :
  assert property (next_pass |-> head_stage == stage_reg + 4'd1);
  a_launch_stage :
  assert property (launch |-> head_stage == 4'd0);

  // The first pass reads the fill group slot by slot and hands each slot back
  a_zf_order :
  assert property (zf_rd_en && zf_rd_slot != 4'd0 |-> $past(
      zf_rd_en
  ) && zf_rd_slot == $past(
      zf_rd_slot
  ) + 4'd1);
  a_zf_take :
  assert property (zf_take_valid |-> $past(zf_rd_en) && zf_take_slot == $past(zf_rd_slot));

  // Reorder halves and the scalar bank: a group starts only in a free half,
  // and its scalars land only in the half it owns
  a_launch_free :
  assert property (launch |-> !half_busy[launch_half]);
  a_bank_owner :
  assert property (load |-> (launch ? !half_busy[load_half] : (half_busy[load_half] && load_half == half_reg)));
  a_est_wr_owner :
  assert property (est_wr_en |-> half_busy[est_wr_half]);

endmodule

// The part checkers bind to the parts of gsic_sic and share this file
/* verilator lint_off DECLFILENAME */
module gsic_sic_fetch_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [4:0] cfg_layers,
    input logic       coef_rd_en,
    input logic [3:0] coef_rd_row,
    input logic       start,
    input logic       wr_ptr_reg,
    input logic       frow_ptr_reg,
    input logic       gcol_ptr_reg,
    input logic [1:0] ent_alloc_reg,
    input logic [1:0] ent_spec_reg,
    input logic [1:0] ent_frow_ok_reg,
    input logic       issue,
    input logic       last_read,
    input logic       sel_valid_reg,
    input logic       sel_idx_reg,
    input logic       frow_pop,
    input logic       gcol_pop,
    input logic       grp_ready,
    input logic       fg_valid_reg,
    input logic       fg_spec_reg,
    input logic       fg_set_reg,
    input logic       grp_valid,
    input logic       grp_set
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Entries whose last row has landed, two cycles after the row is read
  logic last_rd;
  logic last_sel;
  logic [1:0] landed;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_rd  <= 1'b0;
      last_sel <= 1'b0;
      landed   <= '0;
    end else begin
      last_rd  <= issue && last_read;
      last_sel <= last_rd;
      if (start) landed[wr_ptr_reg] <= 1'b0;
      if (sel_valid_reg && last_sel) landed[sel_idx_reg] <= 1'b1;
    end
  end

  // The coefficient queue neither overflows nor hands out a partial entry
  a_alloc_free :
  assert property (start |-> !ent_alloc_reg[wr_ptr_reg]);
  a_frow_ready :
  assert property (frow_pop |-> ent_alloc_reg[frow_ptr_reg] && ent_frow_ok_reg[frow_ptr_reg] &&
                   !ent_spec_reg[frow_ptr_reg]);
  a_gcol_ready :
  assert property (gcol_pop |-> ent_alloc_reg[gcol_ptr_reg] && landed[gcol_ptr_reg] &&
                   !ent_spec_reg[gcol_ptr_reg]);
  a_row_range :
  assert property (coef_rd_en |-> {1'b0, coef_rd_row} < cfg_layers);
  a_one_group :
  assert property (grp_ready |-> !fg_valid_reg);

  // Stage 0 is read ahead from the set of the group before, which is right
  // only if the group that follows a PRB's non-last group uses the same set
  a_spec_same_set :
  assert property (grp_valid && grp_ready && fg_spec_reg |-> grp_set == fg_set_reg);

endmodule

module gsic_sic_reorder_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       rd_issue,
    input logic       rd_pend_reg,
    input logic       fifo_in_ready,
    input logic [1:0] busy_reg,
    input logic       out_half_reg,
    input logic [1:0] occ_reg,
    input logic [1:0] fifo_count,
    input logic       cfg_soft,
    input logic [1:0] scaled_reg,
    input logic       sc_valid,
    input logic       sc_ready,
    input logic       sc_take,
    input logic       sc_half,
    input logic [3:0] sc_layer,
    input logic [3:0] last_layer,
    input logic       launch_valid,
    input logic       launch_half
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Output queue: credits cover every word in flight
  a_fifo_room :
  assert property (rd_pend_reg |-> fifo_in_ready);
  a_credit :
  assert property (occ_reg == fifo_count + {1'b0, rd_pend_reg});
  a_read_owned :
  assert property (rd_issue |-> busy_reg[out_half_reg]);

  // Scales: held until taken, layers in order, only for a launched half that
  // still waits for them, and a SOFT half is read only once they are in
  logic [3:0] sc_next;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) sc_next <= '0;
    else if (sc_take) sc_next <= (sc_layer == last_layer) ? 4'd0 : sc_layer + 4'd1;
  end

  a_sc_hold :
  assert property (sc_valid && !sc_ready |=> sc_valid && $stable(sc_layer));
  a_sc_layer_order :
  assert property (sc_take |-> sc_layer == sc_next);
  a_sc_soft_only :
  assert property (sc_ready |-> cfg_soft);
  a_sc_open_half :
  assert property (sc_take |-> busy_reg[sc_half] && !scaled_reg[sc_half]);
  a_sc_oldest :
  assert property (sc_take && (sc_half != out_half_reg) |-> scaled_reg[out_half_reg] || !busy_reg[out_half_reg]);
  a_read_scaled :
  assert property (rd_issue && cfg_soft |-> scaled_reg[out_half_reg]);
  a_launch_unscaled :
  assert property (launch_valid |=> !scaled_reg[$past(launch_half)]);

endmodule

bind gsic_sic gsic_sic_checker u_sic_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .cfg_layers   (cfg_layers),
    .grp_valid    (grp_valid),
    .grp_ready    (grp_ready),
    .grp_count    (grp_count),
    .grp_set      (grp_set),
    .grp_prb_last (grp_prb_last),
    .zf_rd_en     (zf_rd_en),
    .zf_rd_slot   (zf_rd_slot),
    .zf_take_valid(zf_take_valid),
    .zf_take_slot (zf_take_slot),
    .set_release  (set_release),
    .est_valid    (est_valid),
    .est_ready    (est_ready),
    .est_re       (est_re),
    .est_im       (est_im),
    .est_qam      (est_qam),
    .est_sinr     (est_sinr),
    .est_zero     (est_zero),
    .est_last     (est_last),
    .run_reg      (run_reg),
    .slot_reg     (slot_reg),
    .stage_reg    (stage_reg),
    .half_reg     (half_reg),
    .next_pass    (next_pass),
    .launch       (launch),
    .launch_half  (launch_half),
    .half_busy    (half_busy),
    .load         (load),
    .load_half    (load_half),
    .head_stage   (head_stage),
    .est_wr_en    (est_wr_en),
    .est_wr_half  (est_wr_half)
);

bind gsic_sic_fetch gsic_sic_fetch_checker u_fetch_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .cfg_layers     (cfg_layers),
    .coef_rd_en     (coef_rd_en),
    .coef_rd_row    (coef_rd_row),
    .start          (start),
    .wr_ptr_reg     (wr_ptr_reg),
    .frow_ptr_reg   (frow_ptr_reg),
    .gcol_ptr_reg   (gcol_ptr_reg),
    .ent_alloc_reg  (ent_alloc_reg),
    .ent_spec_reg   (ent_spec_reg),
    .ent_frow_ok_reg(ent_frow_ok_reg),
    .issue          (issue),
    .last_read      (last_read),
    .sel_valid_reg  (sel_valid_reg),
    .sel_idx_reg    (sel_idx_reg),
    .frow_pop       (frow_pop),
    .gcol_pop       (gcol_pop),
    .grp_ready      (grp_ready),
    .fg_valid_reg   (fg_valid_reg),
    .fg_spec_reg    (fg_spec_reg),
    .fg_set_reg     (fg_set_reg),
    .grp_valid      (grp_valid),
    .grp_set        (grp_set)
);

bind gsic_sic_reorder gsic_sic_reorder_checker u_reorder_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .rd_issue     (rd_issue),
    .rd_pend_reg  (rd_pend_reg),
    .fifo_in_ready(fifo_in_ready),
    .busy_reg     (busy_reg),
    .out_half_reg (out_half_reg),
    .occ_reg      (occ_reg),
    .fifo_count   (fifo_count),
    .cfg_soft     (cfg_soft),
    .scaled_reg   (scaled_reg),
    .sc_valid     (sc_valid),
    .sc_ready     (sc_ready),
    .sc_take      (sc_take),
    .sc_half      (sc_half),
    .sc_layer     (sc_layer),
    .last_layer   (last_layer),
    .launch_valid (launch_valid),
    .launch_half  (launch_half)
);

// ---------------------------------------------------------------------------
// Concurrent twins of the interleaver proof (dv/formal/sic_reorder.sby). One
// (RE, layer) is picked at random when its group is launched and followed to
// the output, where the word at its position must be its own estimate. In
// SOFT its SINR is the one the scale port wrote for its half and layer.
module gsic_sic_reorder_formal_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        cfg_soft,
    input logic [ 3:0] last_layer,
    input logic        launch_valid,
    input logic        launch_half,
    input logic [ 4:0] launch_count,
    input logic [ 1:0] half_busy,
    input logic        bank_wr_en,
    input logic        bank_wr_half,
    input logic [ 3:0] bank_wr_layer,
    input logic [ 1:0] bank_wr_qam,
    input logic [15:0] bank_wr_sinr,
    input logic        bank_wr_zero,
    input logic        sc_take,
    input logic        sc_half,
    input logic [ 3:0] sc_layer,
    input logic [15:0] sc_sinr,
    input logic        est_wr_en,
    input logic        est_wr_half,
    input logic [ 3:0] est_wr_slot,
    input logic [ 3:0] est_wr_layer,
    input logic [23:0] est_wr_data,
    input logic        est_valid,
    input logic        est_ready,
    input logic [11:0] est_re,
    input logic [11:0] est_im,
    input logic [ 1:0] est_qam,
    input logic [15:0] est_sinr,
    input logic        est_zero,
    input logic        est_last,
    input logic        rd_issue,
    input logic        out_half_reg,
    input logic [ 3:0] out_slot_reg,
    input logic [ 3:0] out_layer_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  wire active = rst_n && !flush;
  wire pop = est_valid && est_ready;
  wire [4:0] layers = {1'b0, last_layer} + 5'd1;

  // Private LFSR for the pick, so the testbench's random stream is untouched
  logic [15:0] lfsr;
  always_ff @(posedge clk) begin
    if (!rst_n) lfsr <= 16'h1D2C;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  // Words launched and not yet popped
  logic [9:0] pending;
  always_ff @(posedge clk) begin
    if (!active) pending <= '0;
    else pending <= pending + (launch_valid ? 10'(launch_count) * 10'(layers) : 10'd0) - 10'(pop);
  end

  // The tracked estimate
  logic armed;
  logic written;
  logic read;
  logic bank_seen;
  logic scale_seen;
  logic half;
  logic [3:0] slot;
  logic [3:0] layer;
  logic [9:0] ahead;
  logic [23:0] data;
  logic [1:0] exp_qam;
  logic [15:0] exp_sinr;
  logic exp_zero;

  wire [3:0] pick_slot = 4'(lfsr[7:4] % launch_count);
  wire [3:0] pick_layer = 4'(lfsr[11:8] % layers);
  wire pick_ok = launch_valid && !armed && (lfsr[1:0] == 2'd0);
  wire tracked_bank = armed && !read && bank_wr_en && (bank_wr_half == half) && (bank_wr_layer == layer);
  wire new_bank = pick_ok && bank_wr_en && (bank_wr_half == launch_half) && (bank_wr_layer == pick_layer);
  wire tracked_scale = armed && !read && sc_take && (sc_half == half) && (sc_layer == layer);
  wire tracked_write = armed && !read && est_wr_en && (est_wr_half == half) && (est_wr_slot == slot) &&
                       (est_wr_layer == layer);
  wire tracked_read = armed && !read && rd_issue && (out_half_reg == half) && (out_slot_reg == slot) &&
                      (out_layer_reg == layer);
  wire tracked_pop = armed && pop && (ahead == 10'd0);

  always_ff @(posedge clk) begin
    if (!active) begin
      armed <= 1'b0;
    end else if (pick_ok) begin
      armed      <= 1'b1;
      written    <= 1'b0;
      read       <= 1'b0;
      bank_seen  <= new_bank;
      scale_seen <= 1'b0;
      half       <= launch_half;
      slot       <= pick_slot;
      layer      <= pick_layer;
      ahead      <= pending - 10'(pop) + 10'(pick_slot) * 10'(layers) + 10'(pick_layer);
      exp_qam    <= bank_wr_qam;
      exp_sinr   <= bank_wr_sinr;
      exp_zero   <= bank_wr_zero;
    end else if (armed) begin
      if (tracked_bank) begin
        bank_seen <= 1'b1;
        exp_qam   <= bank_wr_qam;
        if (!cfg_soft) exp_sinr <= bank_wr_sinr;
        exp_zero <= bank_wr_zero;
      end
      if (tracked_scale) begin
        scale_seen <= 1'b1;
        exp_sinr   <= sc_sinr;
      end
      if (tracked_write) begin
        written <= 1'b1;
        data    <= est_wr_data;
      end
      if (tracked_read) read <= 1'b1;
      if (pop) ahead <= ahead - 10'd1;
      if (tracked_pop) armed <= 1'b0;
    end
  end

  // No word without a launch, and the stage loop only meets a half the
  // reorder still holds
  a_fv_pop_owed :
  assert property (pop |-> pending != 10'd0)
  else $error("gsic_sic: estimate popped that no group launched");
  a_fv_est_wr_held :
  assert property (est_wr_en |-> half_busy[est_wr_half])
  else $error("gsic_sic: estimate written into a half the reorder let go");
  a_fv_bank_wr_held :
  assert property (bank_wr_en |-> half_busy[bank_wr_half] || (launch_valid && (bank_wr_half == launch_half)))
  else $error("gsic_sic: scalar bank written in a half the reorder let go");

  // The tracked cell is read only after its write and not written again first
  a_fv_read_after_write :
  assert property (tracked_read |-> written && bank_seen && (scale_seen || !cfg_soft))
  else $error("gsic_sic: reorder cell read before its estimate or scalars were written");
  a_fv_no_rewrite :
  assert property (armed && !read |-> !(tracked_write && written) && !(tracked_bank && bank_seen) &&
                   !(tracked_scale && scale_seen))
  else $error("gsic_sic: reorder cell or scalar entry written twice before it was read");

  // At its position the stream carries exactly the tracked estimate
  a_fv_in_order :
  assert property (tracked_pop |-> read && ({est_im, est_re} == data) && (est_last == (layer == last_layer)) &&
                   (est_qam == exp_qam) && (est_sinr == exp_sinr) && (est_zero == exp_zero))
  else $error("gsic_sic: word at slot %0d layer %0d is not its estimate", slot, layer);

endmodule

bind gsic_sic_reorder gsic_sic_reorder_formal_checker u_reorder_formal_checker (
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
    .bank_wr_qam  (bank_wr_qam),
    .bank_wr_sinr (bank_wr_sinr),
    .bank_wr_zero (bank_wr_zero),
    .sc_take      (sc_take),
    .sc_half      (sc_half),
    .sc_layer     (sc_layer),
    .sc_sinr      (sc_sinr),
    .est_wr_en    (est_wr_en),
    .est_wr_half  (est_wr_half),
    .est_wr_slot  (est_wr_slot),
    .est_wr_layer (est_wr_layer),
    .est_wr_data  (est_wr_data),
    .est_valid    (est_valid),
    .est_ready    (est_ready),
    .est_re       (est_re),
    .est_im       (est_im),
    .est_qam      (est_qam),
    .est_sinr     (est_sinr),
    .est_zero     (est_zero),
    .est_last     (est_last),
    .rd_issue     (rd_issue),
    .out_half_reg (out_half_reg),
    .out_slot_reg (out_slot_reg),
    .out_layer_reg(out_layer_reg)
);
