// Formal harness for the xbar queue and slot sums of gsic_soft
// (rtl/gsic_soft_queue.v) at four layers.
//
// The symbol side pushes entries at free times with free x6 and v, in RE
// order and layers 0 to L-1, a group's first entry always on layer 0. The
// array takes at free times, gsic_soft's scale side frees a set at free
// times while one is held, and clear comes at will. We keep a reference
// queue of v and the first flags, count the held sets ourselves, and follow
// one entry picked by the solver at its push to check the x6 taken at its
// position. The slot sums are checked against a shadow that adds each
// taken v, one cycle after the take, to its layer in its group's set, the
// groups taking the two sets in turn.
module gsic_fv_soft #(
    parameter MAX_LAYERS = 4
) (
    input logic        clk,
    input logic        clear_in,
    input logic [ 4:0] cfg_layers,
    input logic        in_valid,
    input logic [11:0] in_x6,
    input logic [ 7:0] in_v,
    input logic        in_first,
    input logic        xb_ready,
    input logic        set_free_in,
    input logic        pick
);

  localparam DEPTH = 8;
  localparam SETS = 2;
  localparam SUM_W = 12;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire clear = !started || clear_in;
  wire active = !clear;
  wire [3:0] last_layer = 4'(cfg_layers - 5'd1);

  function automatic logic [3:0] layer_after(input logic [3:0] layer, input logic [3:0] last);
    layer_after = (layer == last) ? 4'd0 : layer + 4'd1;
  endfunction

  wire full;
  wire xb_valid;
  wire [11:0] xb_data;
  wire [SETS*MAX_LAYERS*SUM_W-1:0] sums;
  wire set_free = set_free_in;

  gsic_soft_queue #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_queue (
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

  wire push = active && in_valid && !full;
  wire take = active && xb_valid && xb_ready;

  // Reference queue, held sets and slot-sum shadow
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

  // The tracked entry
  wire armed;
  wire [3:0] ahead;
  wire [11:0] t_x6;
  wire tracked_take;

  gsic_fv_track #(
      .WIDTH  (12),
      .COUNT_W(4)
  ) u_track (
      .clk    (clk),
      .active (active),
      .push   (push),
      .pick   (pick),
      .left   (ref_left),
      .data_in(in_x6),
      .take   (take),
      .armed  (armed),
      .ahead  (ahead),
      .data   (t_x6),
      .hit    (tracked_take)
  );

`ifdef FORMAL
  // Environment
  always_comb begin
    assume ((cfg_layers >= 5'd1) && (cfg_layers <= 5'(MAX_LAYERS)));
    if (in_valid && in_first) assume (push_layer == 4'd0);
    if (active && set_free) assume (held != 2'd0);
  end

  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_ff @(posedge clk) if (past_valid) assume (cfg_layers == $past(cfg_layers));

`ifndef FV_PROPERTIES_ONLY
  // Induction invariants: the reference queue, the set records and the
  // shadow's pending add against the registers of the queue
  wire [2:0] rd_ptr = u_queue.rd_ptr_reg;
  wire [1:0] free_count = u_queue.free_reg;
  wire [2:0] t_at = rd_ptr + ahead[2:0];

  always_comb begin
    if (active) begin
      assert (u_queue.count_reg == ref_count);
      assert (u_queue.wr_ptr_reg == rd_ptr + ref_count[2:0]);
      assert (held <= 2'd2);
      assert (free_count == 2'd2 - held);
      assert (u_queue.next_set_reg == next_set);
      assert (u_queue.group_set_reg == group_set);
      assert (u_queue.layer_reg == ((ref_count == 4'd0) ? push_layer : entry_layer[3:0]));
      assert (push_layer <= last_layer);
      assert (u_queue.xb_valid_reg == ((ref_count != 4'd0) && (!entry_first[0] || (free_count != 2'd0))));
      for (int e = 0; e < DEPTH; e++) begin
        if (e < ref_count) begin
          assert (u_queue.v_mem[rd_ptr+3'(e)] == entry_v[e*8+:8]);
          assert (u_queue.first_mem[rd_ptr+3'(e)] == entry_first[e]);
          assert (entry_layer[e*4+:4] <= last_layer);
          if (entry_first[e]) assert (entry_layer[e*4+:4] == 4'd0);
          if (e + 1 < ref_count) assert (entry_layer[(e+1)*4+:4] == layer_after(entry_layer[e*4+:4], last_layer));
          if (e + 1 == ref_count) assert (push_layer == layer_after(entry_layer[e*4+:4], last_layer));
        end
      end
      assert (u_queue.add_valid_reg == add_valid);
      if (add_valid) begin
        assert (u_queue.add_first_reg == add_first);
        assert (u_queue.add_set_reg == add_set);
        assert (u_queue.add_layer_reg == add_layer);
        assert (u_queue.add_v_reg == add_v);
        assert (add_layer <= last_layer);
        if (add_first) assert (add_layer == 4'd0);
      end
      if (armed) begin
        assert (ahead < ref_count);
        assert (u_queue.x6_mem[t_at] == t_x6);
      end
    end
  end
`endif

  // Properties
  always_comb begin
    if (active) begin
      // The tracked entry is taken at its own position with its own x6
      if (tracked_take) assert (xb_data == t_x6);

      // xb_valid only with an entry, and nothing pushed into a full queue
      if (xb_valid) assert (ref_count != 4'd0);
      assert (ref_count <= 4'(DEPTH));
      if (ref_count == 4'(DEPTH)) assert (full);
      if (full) assert (ref_count == 4'(DEPTH));

      // A group's first entry only while a set is free, and at most two free
      if (take_first) assert (held < 2'd2);
      assert (u_queue.free_reg <= 2'd2);

      // Every slot sum is the sum of the v taken into its set and layer
      // since its group's first entry
      for (int s = 0; s < SETS; s++) begin
        for (int k = 0; k < MAX_LAYERS; k++) begin
          assert (sums[(s*MAX_LAYERS+k)*SUM_W+:SUM_W] == shadow[(s*MAX_LAYERS+k)*SUM_W+:SUM_W]);
        end
      end
    end
  end
`endif

endmodule
