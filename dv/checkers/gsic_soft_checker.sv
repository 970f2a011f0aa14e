// Bound assertions on the internal state of gsic_soft: queue and FIFO
// counts, the use of the two slot-sum sets, no unpack or take at or past the
// read cut, the estimator's beats and sums, the use of the vbar sets and
// copies, and the reciprocals and products on the shared port.
module gsic_soft_checker #(
    parameter int MAX_LAYERS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     job_start,
    input logic [              4:0] cfg_layers,
    input logic [              8:0] cfg_prb_count,
    input logic                     rd_cut_valid,
    input logic [             15:0] rd_cut_re,
    // unpacker
    input logic                     unpack_issue,
    input logic [             15:0] unpack_re,
    input logic [              8:0] unpack_prb,
    input logic                     unpack_cur_valid,
    input logic                     unpack_nxt_valid,
    // xbar queue
    input logic [              3:0] queue_count,
    input logic                     queue_push,
    input logic                     queue_full,
    input logic                     xb_valid,
    input logic                     take,
    input logic                     take_first,
    input logic [              1:0] free_count,
    input logic [              1:0] free_next,
    input logic                     set_free,
    input logic                     next_set,
    input logic                     add_valid,
    input logic                     add_set,
    // estimator
    input logic                     est_issue,
    input logic                     est_cur_valid,
    input logic                     est_nxt_valid,
    input logic                     est_nxt_first,
    input logic                     est_move_next,
    input logic                     est_run_end,
    input logic                     est_need_next,
    input logic [             15:0] est_first_re,
    input logic                     est_symbol_valid,
    input logic                     est_symbol_first,
    input logic [              3:0] est_sum_layer,
    input logic [              3:0] est_sum_re,
    input logic [             15:0] est_sum_first_re,
    input logic                     est_done,
    input logic                     est_done_set,
    input logic [MAX_LAYERS*11-1:0] est_done_vc,
    // loads
    input logic [              1:0] load_pending,
    input logic                     load_busy,
    input logic                     load_set,
    input logic [              4:0] load_issued,
    input logic [              4:0] load_written,
    input logic                     ib_write,
    input logic                     ib_write_set,
    input logic [             16:0] ib_write_value,
    input logic                     lam_write,
    input logic                     lam_write_set,
    input logic                     lam_top,
    input logic                     vbar_release,
    input logic                     vbar_release_set,
    // group scales
    input logic                     group_load,
    input logic                     sum_set,
    input logic                     handoff_soft,
    input logic                     pend_ready,
    input logic [              1:0] pend_count,
    input logic                     dev_busy,
    input logic [              4:0] group_count,
    input logic [             12:0] dev_scale,
    input logic                     group_set,
    input logic                     d_push,
    input logic                     d_in_ready,
    input logic [              2:0] d_count,
    input logic [              2:0] d_reserve,
    input logic                     d_write,
    input logic [              8:0] d_round_top,
    input logic [              7:0] d_write_magnitude,
    // reciprocal port and multiplier
    input logic                     req_valid,
    input logic                     req_load,
    input logic                     req_accept,
    input logic                     d_pop,
    input logic                     load_pop,
    input logic                     tag_in_ready,
    input logic                     tag_valid,
    input logic                     tag_load,
    input logic [              4:0] tag_count,
    input logic                     rsp_take,
    input logic                     dev_take,
    input logic [              4:0] outstanding,
    input logic [              4:0] stale,
    input logic                     r1_sinr,
    input logic                     r2_sinr,
    input logic                     hold_push,
    input logic                     hold_in_ready,
    input logic [              4:0] hold_count,
    input logic [              4:0] hold_reserve
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  function automatic logic vc_within_one(input logic [MAX_LAYERS*11-1:0] vc);
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (vc[layer*11+:11] > 11'd1536) return 1'b0;
    end
    return 1'b1;
  endfunction

  // RE of each take, counted here from the takes themselves
  logic [15:0] take_re;
  logic [ 4:0] take_layer;
  int          groups_open;
  int          d_flight;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start) begin
      take_re     <= '0;
      take_layer  <= '0;
      groups_open <= 0;
    end else begin
      if (take) begin
        if (take_layer == cfg_layers - 1'b1) begin
          take_layer <= '0;
          take_re    <= take_re + 1'b1;
        end else begin
          take_layer <= take_layer + 1'b1;
        end
      end
      groups_open <= groups_open + int'(take_first) - int'(set_free);
    end
  end

  // D requests in gsic_recip, counted from the tags that go in and come out
  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start) d_flight <= 0;
    else d_flight <= d_flight + int'(req_accept && !req_load) - int'(rsp_take && !tag_load);
  end

  // No unpack or take at or past the cut, and none past the job's last PRB
  a_unpack_before_cut :
  assert property (unpack_issue && rd_cut_valid |-> unpack_re < rd_cut_re);
  a_unpack_in_job :
  assert property (unpack_issue |-> unpack_prb < cfg_prb_count);
  a_take_before_cut :
  assert property (take && rd_cut_valid |-> take_re < rd_cut_re);
  a_next_beat_behind_current :
  assert property (unpack_nxt_valid |-> unpack_cur_valid);

  // Queue
  a_queue_count :
  assert property (queue_count <= 4'd8);
  a_queue_no_overflow :
  assert property (queue_push |-> !queue_full);
  a_xb_valid_has_entry :
  assert property (xb_valid |-> queue_count != 4'd0);
  a_first_take_needs_set :
  assert property (take_first |-> free_count != 2'd0);

  // Slot-sum sets: every set is either free or held by exactly one group
  // whose first entry was taken and whose Vsum has not yet been taken
  a_free_count :
  assert property (free_count <= 2'd2 && free_next <= 2'd2);
  a_sets_held :
  assert property (!job_start |-> int'(free_count) + groups_open == 2);
  a_free_only_held :
  assert property (set_free |-> groups_open > 0);

  // Each group waiting for the unit holds a set, and Vsum is taken from the
  // set that the oldest open group took, with every add of that group done
  a_pend_holds_set :
  assert property (int'(pend_count) <= groups_open);
  a_group_oldest_set :
  assert property (group_load |-> sum_set == ((groups_open == 2) ? next_set : !next_set));
  a_group_after_adds :
  assert property (group_load |-> !(add_valid && add_set == sum_set));

  // Estimator: the next beat only behind the current one, a run's last
  // (RE, layer) hands over the next run's first beat and a beat used up
  // mid-run hands over the run's next one. The sums stay within 12 v of 1.
  a_est_next_behind_current :
  assert property (est_nxt_valid |-> est_cur_valid);
  a_est_run_boundary :
  assert property (est_move_next && est_nxt_valid |-> est_nxt_first == est_run_end);
  a_est_straddle_in_run :
  assert property (est_issue && est_need_next |-> !est_nxt_first);
  a_est_sum_range :
  assert property (est_done |-> vc_within_one(est_done_vc));
  a_est_sum_aligned :
  assert property (est_symbol_valid && est_symbol_first |->
                   est_sum_layer == 4'd0 && est_sum_re == 4'd0);
  a_est_sum_behind :
  assert property (est_sum_first_re <= est_first_re);

  // vbar sets: a set is written by the estimator only while the loads have
  // nothing of it, and copied only once its loads are done
  a_vbar_write_free :
  assert property (est_done |-> !load_pending[est_done_set] &&
                   !(load_busy && load_set == est_done_set));
  a_vbar_release_done :
  assert property (vbar_release |-> !load_pending[vbar_release_set] &&
                   !(load_busy && load_set == vbar_release_set) &&
                   !(est_done && est_done_set == vbar_release_set));
  a_copy_stable_in_dev :
  assert property (vbar_release && dev_busy |-> vbar_release_set != group_set);

  // Loads: answers only for the set in work, IB at least 1 and lam in 38 bits
  a_load_counts :
  assert property (!job_start |-> load_written <= load_issued && load_issued <= cfg_layers);
  a_ib_for_set :
  assert property (ib_write |-> load_busy && ib_write_set == load_set);
  a_ib_at_least_one :
  assert property (ib_write |-> ib_write_value >= 17'd1024);
  a_lam_for_set :
  assert property (lam_write |-> load_busy && lam_write_set == load_set);
  a_lam_width :
  assert property (lam_write |-> !lam_top);

  // d_j = rndm(dev_j TN[n], 16) is at most 128 in magnitude
  a_d_bound :
  assert property (d_write |-> d_round_top == 9'd0 && d_write_magnitude <= 8'd128);

  // TN[n] = rnd(2^16 / (12 n)), worked out here from its definition
  a_tn_value :
  assert property (dev_take |-> int'(dev_scale) == (65536 + 6 * int'(group_count)) /
                   (12 * int'(group_count)));

  // Group scales: every FIFO is pushed only with room
  a_pend_room :
  assert property (handoff_soft |-> pend_ready);
  a_pend_count :
  assert property (pend_count <= 2'd2);
  a_d_room :
  assert property (d_push |-> d_in_ready);
  a_d_reserve :
  assert property (d_reserve <= 3'd4 && d_count <= d_reserve);
  a_tag_room :
  assert property (req_accept |-> tag_in_ready);
  a_hold_room :
  assert property (hold_push |-> hold_in_ready);
  a_answer_has_tag :
  assert property (rsp_take |-> tag_valid);
  a_one_request :
  assert property (!(d_pop && load_pop));
  a_multiplier_one_user :
  assert property (!(dev_take && rsp_take));

  // Reciprocals: each outstanding one has a tag or is a stale one of a
  // cleared job, and each reserved holding entry is somewhere on its way
  a_outstanding :
  assert property (outstanding == tag_count + stale);
  a_hold_reserve :
  assert property (hold_reserve <= 5'd16 &&
                   int'(hold_reserve) == int'(hold_count) + d_flight + int'(req_valid && !req_load) +
                       int'(r1_sinr) + int'(r2_sinr));

endmodule

bind gsic_soft gsic_soft_checker #(
    .MAX_LAYERS(MAX_LAYERS)
) u_soft_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .job_start        (job_start),
    .cfg_layers       (cfg_layers),
    .cfg_prb_count    (cfg_prb_count),
    .rd_cut_valid     (rd_cut_valid),
    .rd_cut_re        (rd_cut_re),
    .unpack_issue     (u_unpack.issue),
    .unpack_re        (u_unpack.re_reg),
    .unpack_prb       (u_unpack.prb_reg),
    .unpack_cur_valid (u_unpack.cur_valid_reg),
    .unpack_nxt_valid (u_unpack.nxt_valid_reg),
    .queue_count      (u_queue.count_reg),
    .queue_push       (u_queue.push),
    .queue_full       (u_queue.full),
    .xb_valid         (xb_valid),
    .take             (u_queue.take),
    .take_first       (u_queue.take_first),
    .free_count       (u_queue.free_reg),
    .free_next        (u_queue.free_next),
    .set_free         (u_queue.set_free),
    .next_set         (u_queue.next_set_reg),
    .add_valid        (u_queue.add_valid_reg),
    .add_set          (u_queue.add_set_reg),
    .est_issue        (u_est.issue),
    .est_cur_valid    (u_est.cur_valid_reg),
    .est_nxt_valid    (u_est.nxt_valid_reg),
    .est_nxt_first    (u_est.nxt_first_reg),
    .est_move_next    (u_est.move_next),
    .est_run_end      (u_est.run_end),
    .est_need_next    (u_est.need_next),
    .est_first_re     (u_est.first_re_reg),
    .est_symbol_valid (u_est.symbol_valid),
    .est_symbol_first (u_est.symbol_first),
    .est_sum_layer    (u_est.sum_layer_reg),
    .est_sum_re       (u_est.sum_re_reg),
    .est_sum_first_re (u_est.sum_first_re_reg),
    .est_done         (u_est.done_valid),
    .est_done_set     (u_est.done_set),
    .est_done_vc      (u_est.done_vc),
    .load_pending     (u_load.pending_reg),
    .load_busy        (u_load.busy_reg),
    .load_set         (u_load.set_reg),
    .load_issued      (u_load.issued_reg),
    .load_written     (u_load.written_reg),
    .ib_write         (u_load.ib_valid),
    .ib_write_set     (u_load.ib_set),
    .ib_write_value   (u_load.ib_value),
    .lam_write        (u_load.lam_write),
    .lam_write_set    (u_load.lam_set_reg),
    .lam_top          (u_load.lam_value[39]),
    .vbar_release     (vbar_release),
    .vbar_release_set (vbar_release_set),
    .group_load       (u_scale.group_load),
    .sum_set          (u_scale.sum_set_reg),
    .handoff_soft     (u_scale.handoff && u_scale.cfg_soft),
    .pend_ready       (u_scale.pend_ready),
    .pend_count       (u_scale.pend_count),
    .dev_busy         (u_scale.dev_busy_reg),
    .group_count      (u_scale.count_reg),
    .dev_scale        (u_scale.dev_scale),
    .group_set        (u_scale.group_set_reg),
    .d_push           (u_scale.e4_done_reg),
    .d_in_ready       (u_scale.d_in_ready),
    .d_count          (u_scale.d_count),
    .d_reserve        (u_scale.d_reserve_reg),
    .d_write          (u_sinr.d_write_valid),
    .d_round_top      (u_sinr.d_round[32:24]),
    .d_write_magnitude(u_sinr.d_write_magnitude),
    .req_valid        (u_sinr.req_valid_reg),
    .req_load         (u_sinr.req_tag_reg[6]),
    .req_accept       (u_sinr.req_accept),
    .d_pop            (u_sinr.d_pop),
    .load_pop         (u_sinr.load_pop),
    .tag_in_ready     (u_sinr.tag_in_ready),
    .tag_valid        (u_sinr.tag_valid),
    .tag_load         (u_sinr.tag_load),
    .tag_count        (u_sinr.tag_count),
    .rsp_take         (u_sinr.rsp_take),
    .dev_take         (u_sinr.dev_take),
    .outstanding      (u_sinr.outstanding_reg),
    .stale            (u_sinr.stale_reg),
    .r1_sinr          (u_sinr.r1_valid_reg && u_sinr.r1_kind_reg == 2'd0),
    .r2_sinr          (u_sinr.hold_push),
    .hold_push        (u_sinr.hold_push),
    .hold_in_ready    (u_sinr.hold_in_ready),
    .hold_count       (u_sinr.hold_count),
    .hold_reserve     (u_sinr.hold_reserve_reg)
);

// ---------------------------------------------------------------------------
// Concurrent twins of the xbar queue proof (dv/formal/soft_queue.sby). We
// keep the harness's reference queue of v, first flags and layers, count the
// held sets, and follow one entry, picked by a private LFSR at its push, to
// its take. The slot sums are checked against the same shadow as in the
// proof. A first take only while a set is free, at most two free sets and a
// set freed only while one is held are a_first_take_needs_set,
// a_sets_held, a_free_count and a_free_only_held above. The last two
// properties here are the proof's assumptions about the rest of gsic_soft.
// The formal twins bind beside gsic_soft_checker and share this file
/* verilator lint_off DECLFILENAME */
module gsic_soft_queue_formal_checker #(
    parameter int MAX_LAYERS = 16
) (
    input logic                       clk,
    input logic                       clear,
    input logic [                4:0] cfg_layers,
    input logic                       in_valid,
    input logic [               11:0] in_x6,
    input logic [                7:0] in_v,
    input logic                       in_first,
    input logic                       full,
    input logic                       xb_valid,
    input logic                       xb_ready,
    input logic [               11:0] xb_data,
    input logic                       set_free,
    input logic [2*MAX_LAYERS*12-1:0] sums
);

  localparam int DEPTH = 8;
  localparam int SETS = 2;
  localparam int SUM_W = 12;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (clear);

  wire active = !clear;
  wire [3:0] last_layer = 4'(cfg_layers - 5'd1);
  wire push = active && in_valid && !full;
  wire take = active && xb_valid && xb_ready;

  // Reference queue, held sets and slot-sum shadow, as in the proof
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] ref_count;
  wire [3:0] ref_left;
  wire [3:0] push_layer;
  wire [DEPTH*8-1:0] entry_v;
  wire [DEPTH-1:0] entry_first;
  wire [DEPTH*4-1:0] entry_layer;
  wire [1:0] held;
  wire next_set;
  wire group_set;
  wire take_first;
  wire add_valid;
  wire add_first;
  wire add_set;
  wire [3:0] add_layer;
  wire [7:0] add_v;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SETS*MAX_LAYERS*SUM_W-1:0] shadow;

  gsic_fv_soft_ref #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_ref (
      .clk        (clk),
      .active     (active),
      .last_layer (last_layer),
      .push       (push),
      .in_v       (in_v),
      .in_first   (in_first),
      .take       (take),
      .set_free   (set_free),
      .count      (ref_count),
      .left       (ref_left),
      .push_layer (push_layer),
      .entry_v    (entry_v),
      .entry_first(entry_first),
      .entry_layer(entry_layer),
      .held       (held),
      .next_set   (next_set),
      .group_set  (group_set),
      .take_first (take_first),
      .add_valid  (add_valid),
      .add_first  (add_first),
      .add_set    (add_set),
      .add_layer  (add_layer),
      .add_v      (add_v),
      .shadow     (shadow)
  );

  // The tracked entry, picked with a private LFSR so that the testbench's
  // random stream is the same with and without this checker
  logic [15:0] lfsr;
  always_ff @(posedge clk) begin
    if (!active) lfsr <= 16'h5A3C;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire tracked_armed;
  wire [3:0] tracked_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] tracked_x6;
  wire tracked_take;

  gsic_fv_track #(
      .WIDTH  (12),
      .COUNT_W(4)
  ) u_track (
      .clk    (clk),
      .active (active),
      .push   (push),
      .pick   (lfsr[1:0] == 2'd0),
      .left   (ref_left),
      .data_in(in_x6),
      .take   (take),
      .armed  (tracked_armed),
      .ahead  (tracked_ahead),
      .data   (tracked_x6),
      .hit    (tracked_take)
  );

  // Every entry is taken at its own position with its own x6
  a_fv_x6_in_order :
  assert property (tracked_take |-> xb_data == tracked_x6)
  else $error("gsic_soft_queue: x6 %0h taken where %0h was pushed", xb_data, tracked_x6);

  // xb_valid only with an entry, and full exactly at eight entries
  a_fv_xb_valid_entry :
  assert property (xb_valid |-> ref_count != 4'd0)
  else $error("gsic_soft_queue: xb_valid with no entry pushed and not taken");
  a_fv_queue_count :
  assert property ((ref_count <= 4'(DEPTH)) && (full == (ref_count == 4'(DEPTH))))
  else $error("gsic_soft_queue: full is %0b with %0d entries", full, ref_count);

  // Every slot sum is the sum of the v taken into its set and layer since
  // its group's first entry
  a_fv_slot_sums :
  assert property (sums == shadow)
  else $error("gsic_soft_queue: a slot sum differs from the v taken into it");

  // The proof's assumptions: a fixed layer count in range while entries
  // move, and a group's first entry on layer 0
  // rst_n clears the unit and the job's configuration together, so the
  // count may change in the cycle after a clear
  logic [4:0] layers_last;
  logic clear_last;
  always_ff @(posedge clk) begin
    layers_last <= cfg_layers;
    clear_last  <= clear;
  end
  wire layers_in_range = (cfg_layers >= 5'd1) && (cfg_layers <= 5'(MAX_LAYERS));

  a_fv_layers_fixed :
  assert property ((clear_last || (cfg_layers == layers_last)) && (layers_in_range || !(push || take)))
  else $error("gsic_soft_queue: layer count %0d changed or out of range in a job", cfg_layers);
  a_fv_first_on_layer0 :
  assert property (push && in_first |-> push_layer == 4'd0)
  else $error("gsic_soft_queue: a group's first entry pushed on layer %0d", push_layer);

endmodule

bind gsic_soft_queue gsic_soft_queue_formal_checker #(
    .MAX_LAYERS(MAX_LAYERS)
) u_queue_formal_checker (
    .clk       (clk),
    .clear     (clear),
    .cfg_layers(cfg_layers),
    .in_valid  (in_valid),
    .in_x6     (in_x6),
    .in_v      (in_v),
    .in_first  (in_first),
    .full      (full),
    .xb_valid  (xb_valid),
    .xb_ready  (xb_ready),
    .xb_data   (xb_data),
    .set_free  (set_free),
    .sums      (sums)
);
