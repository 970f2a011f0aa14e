// Bound assertions for gsic_core: the handoffs between its units that no
// unit checker sees whole. gsic_order fills a coefficient set only during
// the inverse that gsic_sched started for it, sigma2' and the loads lambda'
// stay put during that inverse, gsic_sic reads a set only between that
// inverse's end and the set's release, and the stage loop reads a z slot
// only while the array's RE in it is complete and its last write has left
// the array's add stages. When the program asks (inverse_at_reset), a
// queue reset must land while an inverse is in flight.
module gsic_core_checker #(
    parameter int MAX_LAYERS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     inv_start,
    input logic                     inv_set,
    input logic                     inv_done,
    input logic                     coef_wr_en,
    input logic                     coef_wr_set,
    input logic                     stage_wr_en,
    input logic                     stage_wr_set,
    input logic                     coef_rd_en,
    input logic                     coef_rd_set,
    input logic                     set_release,
    input logic                     set_release_set,
    input logic                     z_re_done,
    input logic [              3:0] z_re_slot,
    input logic [              4:0] cfg_layers,
    input logic                     zf_wr_en,
    input logic [              3:0] zf_wr_slot,
    input logic [              3:0] zf_wr_pos,
    input logic                     zf_rd_en,
    input logic [              3:0] zf_rd_slot,
    input logic                     zf_take_valid,
    input logic [              3:0] zf_take_slot,
    input logic [             17:0] gram_sigma2,
    input logic [MAX_LAYERS*18-1:0] gram_load
);
  import gsic_tb_pkg::cycle;
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::inverse_at_reset_armed;
  import gsic_tb_pkg::note;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Coefficient sets: filled by one inverse, then in use until released
  logic       filling;
  logic       fill_set;
  logic [1:0] set_full;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filling  <= 1'b0;
      fill_set <= 1'b0;
      set_full <= 2'b00;
    end else begin
      if (inv_start) begin
        filling  <= 1'b1;
        fill_set <= inv_set;
      end else if (inv_done) begin
        filling <= 1'b0;
      end

      // gsic_core does not see job ends, and a cut job can leave a set
      // unreleased, so a new inverse empties its set here. gsic_sched's
      // checker holds the rule that an inverse starts on a released set.
      if (inv_done) set_full[fill_set] <= 1'b1;
      if (inv_start) set_full[inv_set] <= 1'b0;
      if (set_release) set_full[set_release_set] <= 1'b0;
    end
  end

  a_coef_write_owner :
  assert property (coef_wr_en |-> filling && (coef_wr_set == fill_set))
  else $error("gsic_core: coefficient row written into set %0d outside its inverse", coef_wr_set);

  a_stage_write_owner :
  assert property (stage_wr_en |-> filling && (stage_wr_set == fill_set))
  else $error("gsic_core: stage scalars written into set %0d outside its inverse", stage_wr_set);

  a_done_owed :
  assert property (inv_done |-> filling)
  else $error("gsic_core: inv_done without an inverse in flight");

  // gsic_ldl and gsic_order take sigma2' and lambda' from the array while
  // the inverse runs, and the next Gram may not replace them before it ends
  a_loads_held :
  assert property (filling |-> $stable({gram_sigma2, gram_load}))
  else $error("gsic_core: sigma2' or a load changed during the inverse of set %0d", fill_set);

  a_coef_read_full :
  assert property (coef_rd_en |-> set_full[coef_rd_set])
  else $error("gsic_core: coefficient set %0d read while not complete", coef_rd_set);

  // z fill group: a slot is complete from the array's last write of its RE
  // until the stage loop takes it
  logic [15:0] slot_full;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_full <= '0;
    end else begin
      slot_full <= (slot_full | (16'(z_re_done) << z_re_slot)) & ~(16'(zf_take_valid) << zf_take_slot);
    end
  end

  a_z_read_full :
  assert property (zf_rd_en |-> slot_full[zf_rd_slot])
  else $error("gsic_core: z slot %0d read before the array completed it", zf_rd_slot);

  // z_re_done leads the write of the RE's last position, which is still in
  // the add stages until it lands. A read in the cycle of the write returns
  // the old word.
  logic [15:0] slot_landing;
  wire  [ 3:0] last_pos = 4'(cfg_layers - 5'd1);
  wire         last_write = zf_wr_en && (zf_wr_pos == last_pos);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_landing <= '0;
    end else begin
      slot_landing <= (slot_landing | (16'(z_re_done) << z_re_slot)) &
          ~(16'(last_write) << zf_wr_slot);
    end
  end

  a_z_read_landed :
  assert property (zf_rd_en |-> !slot_landing[zf_rd_slot])
  else $error("gsic_core: z slot %0d read while its write is in the add stages", zf_rd_slot);

  cover property (zf_rd_en && $past(last_write) && ($past(zf_wr_slot) == zf_rd_slot));

  a_z_take_full :
  assert property (zf_take_valid |-> slot_full[zf_take_slot])
  else $error("gsic_core: z slot %0d taken while empty", zf_take_slot);

  // Where a queue reset meets the inverse chain. Inverses are counted from
  // rst_n or the last queue reset, and the flush's first cycle is where
  // the reset lands. inverse_at_reset makes that place a check.
  logic            flush_seen;
  int unsigned     inverse_count;
  longint unsigned inverse_start_cycle;
  longint unsigned inverse_end_cycle;

  function automatic void check_inverse_at_reset();
    string place;
    if (filling && !inv_done) begin
      note($sformatf(
           "inverse_at_reset: queue reset reached gsic_core %0d cycles into inverse %0d (set %0d), started at cycle %0d",
           cycle - inverse_start_cycle,
           inverse_count,
           fill_set,
           inverse_start_cycle
           ));
    end else begin
      if (inv_done) place = $sformatf("in the cycle of inverse %0d's inv_done", inverse_count);
      else if (inv_start)
        place = $sformatf("in the cycle of inverse %0d's inv_start", inverse_count + 1);
      else if (inverse_count == 0)
        place = "before the first inverse since rst_n or the last queue reset";
      else
        place = $sformatf(
            "%0d cycles after inverse %0d ended at cycle %0d",
            cycle - inverse_end_cycle,
            inverse_count,
            inverse_end_cycle
        );
      fail($sformatf(
           "inverse_at_reset: the case expects its queue reset in the middle of an inverse, and it reached gsic_core %s, with no inverse in flight",
           place
           ));
    end
    inverse_at_reset_armed = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_seen          <= 1'b0;
      inverse_count       <= 0;
      inverse_start_cycle <= 0;
      inverse_end_cycle   <= 0;
    end else begin
      flush_seen <= flush;
      if (flush && !flush_seen && inverse_at_reset_armed) check_inverse_at_reset();
      if (flush) begin
        inverse_count <= 0;
      end else begin
        if (inv_start) begin
          inverse_count       <= inverse_count + 1;
          inverse_start_cycle <= cycle;
        end
        if (inv_done) inverse_end_cycle <= cycle;
      end
    end
  end

endmodule

bind gsic_core gsic_core_checker #(
    .MAX_LAYERS(MAX_LAYERS)
) u_gsic_core_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .inv_start      (inv_start),
    .inv_set        (inv_set),
    .inv_done       (inv_done),
    .coef_wr_en     (coef_wr_en),
    .coef_wr_set    (coef_wr_set),
    .stage_wr_en    (stage_wr_en),
    .stage_wr_set   (stage_wr_set),
    .coef_rd_en     (coef_rd_en),
    .coef_rd_set    (coef_rd_set),
    .set_release    (set_release),
    .set_release_set(set_release_set),
    .z_re_done      (arr_z_re_done),
    .z_re_slot      (arr_z_re_slot),
    .cfg_layers     (cfg_layers),
    .zf_wr_en       (zf_wr_en),
    .zf_wr_slot     (zf_wr_slot),
    .zf_wr_pos      (zf_wr_pos),
    .zf_rd_en       (zf_rd_en),
    .zf_rd_slot     (zf_rd_slot),
    .zf_take_valid  (zf_take_valid),
    .zf_take_slot   (zf_take_slot),
    .gram_sigma2    (gram_sigma2),
    .gram_load      (gram_load)
);
