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
