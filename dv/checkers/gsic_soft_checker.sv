// Bound assertions on the internal state of gsic_soft: queue and FIFO
// counts, the use of the two slot-sum sets, and no unpack or take at or
// past the read cut.
module gsic_soft_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        job_start,
    input logic [ 4:0] cfg_layers,
    input logic [ 8:0] cfg_prb_count,
    input logic        rd_cut_valid,
    input logic [15:0] rd_cut_re,
    // unpacker
    input logic        unpack_issue,
    input logic [15:0] unpack_re,
    input logic [ 8:0] unpack_prb,
    input logic        unpack_cur_valid,
    input logic        unpack_nxt_valid,
    // xbar queue
    input logic [ 3:0] queue_count,
    input logic        queue_push,
    input logic        queue_full,
    input logic        xb_valid,
    input logic        take,
    input logic        take_first,
    input logic [ 1:0] free_count,
    input logic [ 1:0] free_next,
    input logic        set_free,
    input logic        next_set,
    input logic        add_valid,
    input logic        add_set,
    // group scales
    input logic        u_load,
    input logic        sum_set,
    input logic        handoff_soft,
    input logic        pend_ready,
    input logic [ 1:0] pend_count,
    input logic        d_push,
    input logic        d_in_ready,
    input logic [ 2:0] d_count,
    input logic [ 2:0] d_reserve,
    input logic        req_valid,
    input logic        req_accept,
    input logic        tag_in_ready,
    input logic        tag_valid,
    input logic [ 4:0] tag_count,
    input logic        rsp_take,
    input logic [ 4:0] outstanding,
    input logic [ 4:0] stale,
    input logic        r1_valid,
    input logic        r2_valid,
    input logic        hold_in_ready,
    input logic [ 4:0] hold_count,
    input logic [ 4:0] hold_reserve
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // RE of each take, counted here from the takes themselves
  logic [15:0] take_re;
  logic [ 4:0] take_layer;
  int          groups_open;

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
  // whose first entry was taken and whose u has not yet been formed
  a_free_count :
  assert property (free_count <= 2'd2 && free_next <= 2'd2);
  a_sets_held :
  assert property (!job_start |-> int'(free_count) + groups_open == 2);
  a_free_only_held :
  assert property (set_free |-> groups_open > 0);

  // Each group waiting for its u holds a set, and u is formed from the set
  // that the oldest open group took, with every add of that group done
  a_pend_holds_set :
  assert property (int'(pend_count) <= groups_open);
  a_u_oldest_set :
  assert property (u_load |-> sum_set == ((groups_open == 2) ? next_set : !next_set));
  a_u_after_adds :
  assert property (u_load |-> !(add_valid && add_set == sum_set));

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
  assert property (r2_valid |-> hold_in_ready);
  a_answer_has_tag :
  assert property (rsp_take |-> tag_valid);

  // Reciprocals: each outstanding one has a tag or is a stale one of a
  // cleared job, and each reserved holding entry is somewhere on its way
  a_outstanding :
  assert property (outstanding == tag_count + stale);
  a_hold_reserve :
  assert property (hold_reserve <= 5'd16 &&
                   hold_reserve == hold_count + tag_count + 5'(req_valid) + 5'(r1_valid) +
                       5'(r2_valid));

endmodule

bind gsic_soft gsic_soft_checker u_soft_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .job_start       (job_start),
    .cfg_layers      (cfg_layers),
    .cfg_prb_count   (cfg_prb_count),
    .rd_cut_valid    (rd_cut_valid),
    .rd_cut_re       (rd_cut_re),
    .unpack_issue    (u_unpack.issue),
    .unpack_re       (u_unpack.re_reg),
    .unpack_prb      (u_unpack.prb_reg),
    .unpack_cur_valid(u_unpack.cur_valid_reg),
    .unpack_nxt_valid(u_unpack.nxt_valid_reg),
    .queue_count     (u_queue.count_reg),
    .queue_push      (u_queue.push),
    .queue_full      (u_queue.full),
    .xb_valid        (xb_valid),
    .take            (u_queue.take),
    .take_first      (u_queue.take_first),
    .free_count      (u_queue.free_reg),
    .free_next       (u_queue.free_next),
    .set_free        (u_queue.set_free),
    .next_set        (u_queue.next_set_reg),
    .add_valid       (u_queue.add_valid_reg),
    .add_set         (u_queue.add_set_reg),
    .u_load          (u_scale.u_load),
    .sum_set         (u_scale.sum_set_reg),
    .handoff_soft    (u_scale.handoff && u_scale.cfg_soft),
    .pend_ready      (u_scale.pend_ready),
    .pend_count      (u_scale.pend_count),
    .d_push          (u_scale.e4_done_reg),
    .d_in_ready      (u_scale.d_in_ready),
    .d_count         (u_scale.d_count),
    .d_reserve       (u_scale.d_reserve_reg),
    .req_valid       (u_scale.req_valid_reg),
    .req_accept      (u_scale.req_accept),
    .tag_in_ready    (u_scale.tag_in_ready),
    .tag_valid       (u_scale.tag_valid),
    .tag_count       (u_scale.tag_count),
    .rsp_take        (u_scale.rsp_take),
    .outstanding     (u_scale.outstanding_reg),
    .stale           (u_scale.stale_reg),
    .r1_valid        (u_scale.r1_valid_reg),
    .r2_valid        (u_scale.r2_valid_reg),
    .hold_in_ready   (u_scale.hold_in_ready),
    .hold_count      (u_scale.hold_count),
    .hold_reserve    (u_scale.hold_reserve_reg)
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
  logic [4:0] layers_last;
  always_ff @(posedge clk) layers_last <= cfg_layers;
  wire layers_in_range = (cfg_layers >= 5'd1) && (cfg_layers <= 5'(MAX_LAYERS));

  a_fv_layers_fixed :
  assert property ((cfg_layers == layers_last) && (layers_in_range || !(push || take)))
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
