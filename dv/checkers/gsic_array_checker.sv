// Assertions on gsic_array: handshakes, the output FIFO credit, the
// per-slot z write rule, the block exponent, sigma2' and the loads, the
// xbar take, and the factorization order with its gram_done.
module gsic_array_checker #(
    parameter int LANE_W = 2048,
    parameter int MAX_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [4:0] cfg_layers,
    input logic [31:0] cfg_sigma2,
    input logic [3:0] cfg_op,
    input logic op_valid,
    input logic op_ready,
    input logic [1:0] op_kind,
    input logic op_bank,
    input logic [3:0] op_col,
    input logic [3:0] op_i,
    input logic [3:0] op_j,
    input logic op_pop,
    input logic op_par,
    input logic op_last,
    input logic y_valid,
    input logic y_cut,
    input logic y_ready,
    input logic [LANE_W-1:0] y_data,
    input logic hb_rd_en,
    input logic s1_valid,
    input logic gram_wr_en,
    input logic [3:0] gram_wr_row,
    input logic [3:0] gram_wr_col,
    input logic gram_done,
    input logic gram_last,
    input logic [17:0] gram_wr_re,
    input logic [MAX_LAYERS*4-1:0] gram_rank,
    input logic [MAX_LAYERS*4-1:0] gram_order,
    input logic zf_wr_en,
    input logic [3:0] zf_wr_slot,
    input logic zf_wr_last,
    input logic [11:0] zf_wr_x6,
    input logic z_re_done,
    input logic [3:0] z_re_slot,
    input logic zf_take_valid,
    input logic [3:0] zf_take_slot,
    input logic xb_valid,
    input logic xb_ready,
    input logic [1:0] k_ready,
    input logic [4:0] credit_reg,
    input logic fifo_in_valid,
    input logic fifo_in_ready,
    input logic gram_pop,
    input logic z_pop,
    input logic head_par,
    input logic [1:0] exp_valid_reg,
    input logic [3:0] diag_cnt_reg,
    input logic [17:0] gram_wr_im,
    input logic [17:0] gram_sigma2,
    input logic [MAX_LAYERS*18-1:0] gram_load,
    input logic lam_rd_set,
    input logic [MAX_LAYERS*39-1:0] lam_rd_data,
    input logic [MAX_LAYERS*17-1:0] lam_rd_ib,
    input logic diag_pop,
    input logic diag_held,
    input logic [3:0] head_i,
    input logic exp_flush,
    input logic exp_fix,
    input logic flush_end,
    input logic exp_par_reg,
    input logic [5:0] diag_len_reg,
    input logic out_sigma2,
    input logic out_load,
    input logic load_par,
    input logic [3:0] load_layer,
    input logic [17:0] load_max
);

  localparam int FIFO_DEPTH = 24;
  localparam logic [1:0] OPK_Z = 2'd3;
  localparam logic [3:0] OP_SOFT = 4'd2;
  localparam int ADD_STAGES = 3;
  localparam int SIGMA2_MIN = 16;
  localparam int IB_SHIFT = 6;

  wire active = rst_n && !flush;

  wire is_pop = (op_kind == OPK_Z) && op_pop;
  wire accept = op_valid && op_ready;
  wire pop_cut = accept && is_pop && y_cut;

  // Op handshake: an op stays up and unchanged until it is accepted
  a_op_valid_held :
  assert property (@(posedge clk) disable iff (!active) op_valid && !op_ready |=> op_valid)
  else $error("gsic_array: op_valid fell before the op was accepted");

  a_op_payload_held :
  assert property (@(posedge clk) disable iff (!active) op_valid && !op_ready |=> $stable(
      {op_kind, op_bank, op_col, op_i, op_j, op_pop, op_par, op_last}
  ))
  else $error("gsic_array: op changed before it was accepted");

  property y_held;
    @(posedge clk) disable iff (!active) y_valid && !y_ready |=> y_valid && $stable(
        y_data
    );
  endproperty
  assert property (y_held)
  else $error("gsic_array: y RE dropped or changed before it was accepted");

  // Nothing accepted in reset or flush
  assert property (@(posedge clk) !active |-> !op_ready && !y_ready)
  else $error("gsic_array: ready while in reset or flush");

  // A y RE moves only with a pop op, and every accepted op reads a column,
  // except a pop that meets the end of the y stream at the read cut
  assert property (@(posedge clk) disable iff (!active)
                   (y_valid && y_ready) == (accept && is_pop && !y_cut))
  else $error("gsic_array: y transfer without its pop op");
  assert property (@(posedge clk) disable iff (!active) hb_rd_en == (accept && !pop_cut))
  else $error("gsic_array: H bank read without an accepted op");

  // The y stream either offers an RE or has ended at the cut, and a pop
  // that meets the cut leaves nothing in the lanes
  a_y_cut_no_re :
  assert property (@(posedge clk) disable iff (!active) !(y_valid && y_cut))
  else $error("gsic_array: y RE offered after the end of the y stream");

  a_pop_cut_dropped :
  assert property (@(posedge clk) disable iff (!active) pop_cut |=> !s1_valid)
  else $error("gsic_array: a pop past the read cut entered the lanes");

  cover property (@(posedge clk) disable iff (!active) pop_cut);

  a_pop_cut_ready :
  assert property (@(posedge clk) disable iff (!active) op_valid && is_pop && y_cut && !op_ready |->
                   int'(credit_reg) == FIFO_DEPTH)
  else $error("gsic_array: a pop past the read cut held back with credit left");

  // Output FIFO
  assert property (@(posedge clk) disable iff (!active) int'(credit_reg) <= FIFO_DEPTH)
  else $error("gsic_array: credit over the FIFO depth");
  assert property (@(posedge clk) disable iff (!active) fifo_in_valid |-> fifo_in_ready)
  else $error("gsic_array: output FIFO overflow");

  // No Gram or z result leaves before the exponent of its PRB is fixed
  assert property (@(posedge clk) disable iff (!active) (gram_pop || z_pop) |-> exp_valid_reg[head_par])
  else $error("gsic_array: result normalized before its exponent was fixed");
  assert property (@(posedge clk) disable iff (!active) (diag_cnt_reg == 0) || ({1'b0, diag_cnt_reg} < cfg_layers))
  else $error("gsic_array: more diagonal results held than layers");

  // z_re_done leads the write of the RE's last position by the add stages
  logic [ADD_STAGES-1:0] done_pipe;
  logic [3:0] done_slot_pipe[ADD_STAGES];
  always_ff @(posedge clk) begin
    if (!active) begin
      done_pipe <= '0;
    end else begin
      done_pipe <= {done_pipe[ADD_STAGES-2:0], z_re_done};
    end
    done_slot_pipe[0] <= z_re_slot;
    for (int n = 1; n < ADD_STAGES; n++) done_slot_pipe[n] <= done_slot_pipe[n-1];
  end

  a_z_done_ahead :
  assert property (@(posedge clk) disable iff (!active)
                   (zf_wr_en && zf_wr_last) == done_pipe[ADD_STAGES-1])
  else $error("gsic_array: last z write not %0d cycles after its z_re_done", ADD_STAGES);

  a_z_done_slot :
  assert property (@(posedge clk) disable iff (!active) done_pipe[ADD_STAGES-1] |->
                   zf_wr_slot == done_slot_pipe[ADD_STAGES-1])
  else $error("gsic_array: last z write to slot %0d, z_re_done named another", zf_wr_slot);
  assert property (@(posedge clk) disable iff (!active) gram_wr_en |-> gram_wr_row <= gram_wr_col)
  else $error("gsic_array: Gram write below the diagonal");

  // Slot r is written only while the sic has taken its previous occupant:
  // full from the RE's last write until the take
  logic [15:0] held;
  always_ff @(posedge clk) begin
    if (!active) begin
      held <= '0;
    end else begin
      held <= (held | (16'(zf_wr_en && zf_wr_last) << zf_wr_slot)) &
          ~(16'(zf_take_valid) << zf_take_slot);
    end
  end

  assert property (@(posedge clk) disable iff (!active) zf_wr_en |-> !held[zf_wr_slot])
  else $error("gsic_array: z write to slot %0d before the sic took it", zf_wr_slot);

  // xbar entries: taken only in SOFT, one with each z result, and a SOFT z
  // result waits for the K of its PRB
  wire op_soft = (cfg_op == OP_SOFT);

  a_xb_take :
  assert property (@(posedge clk) disable iff (!active) xb_ready == (op_soft && z_pop))
  else $error("gsic_array: xbar entry taken without its z result");

  a_xb_ready_valid :
  assert property (@(posedge clk) disable iff (!active) xb_ready |-> xb_valid)
  else $error("gsic_array: xb_ready without xb_valid");

  a_soft_pop_k :
  assert property (@(posedge clk) disable iff (!active) z_pop && op_soft |-> k_ready[head_par])
  else $error("gsic_array: SOFT z result popped before K of its PRB");

  a_fill_x6_zero :
  assert property (@(posedge clk) disable iff (!active) zf_wr_en && !op_soft |-> zf_wr_x6 == '0)
  else $error("gsic_array: nonzero x6 in a fill word outside SOFT");

  cover property (@(posedge clk) disable iff (!active) xb_valid && !xb_ready && op_soft);

  // Exponent and loads. Diagonals pop in layer order, each with the load of
  // its layer from the Gram's set, and m < 2^37 + 2^38 keeps k at most 23.
  a_diag_order :
  assert property (@(posedge clk) disable iff (!active) diag_pop |-> head_i == diag_cnt_reg)
  else $error("gsic_array: diagonal %0d popped as number %0d", head_i, diag_cnt_reg);

  a_lam_set :
  assert property (@(posedge clk) disable iff (!active)
                   (diag_pop |-> lam_rd_set == head_par) and (exp_flush |-> lam_rd_set == exp_par_reg))
  else $error("gsic_array: loads read from set %0d, not the Gram's", lam_rd_set);

  cover property (@(posedge clk) disable iff (!active) op_soft && diag_held);

  a_exp_range :
  assert property (@(posedge clk) disable iff (!active) exp_fix |-> (diag_len_reg >= 6'd1) &&
                   (diag_len_reg <= 6'd39))
  else $error("gsic_array: bitlen(m) %0d gives k outside -15 to 23", diag_len_reg);

  // sigma2' = max(SIGMA2_MIN, rnd(sigma2, k)) in every op, k = bitlen(m) -
  // 16. The bit length holds from the PRB's EXP_LEN until the next PRB's.
  function automatic longint rnd(longint value, int shift);
    if (shift > 0) return (value + (longint'(1) <<< (shift - 1))) >>> shift;
    return value <<< -shift;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  wire [63:0] sigma2_round = rnd(longint'(cfg_sigma2), int'(diag_len_reg) - 16);
  wire [63:0] sigma2_floored = (sigma2_round < 64'(SIGMA2_MIN)) ? 64'(SIGMA2_MIN) : sigma2_round;

  logic sigma2_written;
  logic [63:0] sigma2_expected;
  logic floor_binds;
  int load_shift;
  always_ff @(posedge clk) begin
    if (!active) sigma2_written <= 1'b0;
    else if (out_sigma2) sigma2_written <= 1'b1;
    if (out_sigma2) begin
      sigma2_expected <= sigma2_floored;
      floor_binds <= sigma2_round < 64'(SIGMA2_MIN);
      load_shift <= int'(diag_len_reg) - 16;
    end
  end

  a_sigma2_value :
  assert property (@(posedge clk) disable iff (!active) sigma2_written |->
                   64'(gram_sigma2) == sigma2_expected)
  else $error("gsic_array: sigma2' %0d, expected %0d", gram_sigma2, sigma2_expected);

  a_sigma2_floor :
  assert property (@(posedge clk) disable iff (!active) sigma2_written |-> 64'(gram_sigma2) >= 64'(SIGMA2_MIN))
  else $error("gsic_array: sigma2' %0d below the floor of %0d", gram_sigma2, SIGMA2_MIN);

  c_sigma2_floor :
  cover property (@(posedge clk) disable iff (!active) out_sigma2 && !op_soft && (sigma2_round < 64'(SIGMA2_MIN)));

  c_sigma2_floor_soft :
  cover property (@(posedge clk) disable iff (!active) out_sigma2 && op_soft && (sigma2_round < 64'(SIGMA2_MIN)));

  // The loads and IB of each diagonal as the array took them, per parity
  // and 4-bit layer index
  longint lam_taken[2][16];
  longint ib_taken [2][16];
  always_ff @(posedge clk) begin
    if (diag_pop) begin
      lam_taken[head_par][head_i] <= longint'(lam_rd_data[head_i*39+:39]);
      ib_taken[head_par][head_i]  <= longint'(lam_rd_ib[head_i*17+:17]);
    end
  end

  // A SOFT load is max(sigma2', rnd(IB_i, 6)) where the floor binds, else
  // max(sigma2', rnd(lam_i, k))
  wire [63:0] ib_load = rnd(ib_taken[load_par][load_layer], IB_SHIFT);
  wire [63:0] lam_load = rnd(lam_taken[load_par][load_layer], load_shift);
  wire [63:0] load_expected = max2(sigma2_expected, floor_binds ? ib_load : lam_load);

  a_load_value :
  assert property (@(posedge clk) disable iff (!active) out_load && op_soft |-> 64'(load_max) == load_expected)
  else
    $error("gsic_array: SOFT load %0d of layer %0d, not %0d", load_max, load_layer, load_expected);

  c_load_from_ib :
  cover property (@(posedge clk) disable iff (!active) out_load && op_soft && floor_binds &&
                  (64'(load_max) > sigma2_expected));

  // gsic_soft holds the Gram's loads from the first diagonal to the last load
  logic loads_busy;
  always_ff @(posedge clk) begin
    if (!active) loads_busy <= 1'b0;
    else if (diag_pop && (diag_cnt_reg == 4'd0)) loads_busy <= 1'b1;
    else if (flush_end) loads_busy <= 1'b0;
  end

  // Lanes at or above the job's layers hold nothing used
  logic [MAX_LAYERS*39-1:0] lam_used;
  logic [MAX_LAYERS*17-1:0] ib_used;
  always_comb begin
    for (int j = 0; j < MAX_LAYERS; j++) begin
      lam_used[j*39+:39] = (j < int'(cfg_layers)) ? '1 : '0;
      ib_used[j*17+:17]  = (j < int'(cfg_layers)) ? '1 : '0;
    end
  end

  a_lam_stable :
  assert property (@(posedge clk) disable iff (!active) op_soft && (loads_busy || diag_pop) |->
                   $stable(
      {lam_rd_data & lam_used, lam_rd_ib & ib_used}
  ))
  else $error("gsic_array: the loads of set %0d changed while the Gram used them", lam_rd_set);

  // A diagonal is real, lambda' lies in [sigma2', 2^16], and in SIC and
  // MMSE every load lane is exactly sigma2'
  a_diag_real :
  assert property (@(posedge clk) disable iff (!active) gram_wr_en && (gram_wr_row == gram_wr_col) |->
                   gram_wr_im == '0)
  else $error("gsic_array: diagonal G'[%0d][%0d] with an imaginary part", gram_wr_row, gram_wr_col);

  a_load_sigma2 :
  assert property (@(posedge clk) disable iff (!active) out_load && !op_soft |-> load_max == gram_sigma2)
  else $error("gsic_array: load %0d differs from sigma2' %0d outside SOFT", load_max, gram_sigma2);

  logic loads_ok;
  logic loads_equal;
  always_comb begin
    loads_ok = 1'b1;
    loads_equal = 1'b1;
    for (int j = 0; j < MAX_LAYERS; j++) begin
      if ((gram_load[j*18+:18] < gram_sigma2) || (gram_load[j*18+:18] > 18'd65536)) loads_ok = 1'b0;
      if (gram_load[j*18+:18] != gram_sigma2) loads_equal = 1'b0;
    end
  end

  a_load_range :
  assert property (@(posedge clk) disable iff (!active) gram_done |=> loads_ok && (op_soft || loads_equal))
  else $error("gsic_array: a load lane outside [sigma2', 2^16], or not sigma2' outside SOFT");

  // Factorization order. Layers are ranked by their stored diagonal, the
  // larger first and the lower index on a tie, from the checker's own copy
  // of the diagonal writes. Lanes at or above the job's layers keep their
  // own index.
  localparam int IDX_W = 4;

  logic [MAX_LAYERS*IDX_W-1:0] identity;
  always_comb for (int i = 0; i < MAX_LAYERS; i++) identity[i*IDX_W+:IDX_W] = IDX_W'(i);

  logic [17:0] diag_copy[16];
  wire diag_write = gram_wr_en && (gram_wr_row == gram_wr_col);
  always_ff @(posedge clk) if (diag_write) diag_copy[gram_wr_row] <= gram_wr_re;

  logic [17:0] diag_view[16];
  logic [MAX_LAYERS*IDX_W-1:0] rank_expected;
  logic order_inverse;
  logic diag_tie;
  always_comb begin
    for (int i = 0; i < 16; i++)
    diag_view[i] = (diag_write && (int'(gram_wr_row) == i)) ? gram_wr_re : diag_copy[i];
    diag_tie = 1'b0;
    for (int i = 0; i < MAX_LAYERS; i++) begin
      int ahead;
      ahead = 0;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        if ((i < int'(cfg_layers)) && (j < int'(cfg_layers)) &&
            ((diag_view[j] > diag_view[i]) || ((diag_view[j] == diag_view[i]) && (j < i))))
          ahead++;
        if ((i < int'(cfg_layers)) && (j < i) && (diag_view[j] == diag_view[i])) diag_tie = 1'b1;
      end
      rank_expected[i*IDX_W+:IDX_W] = (i < int'(cfg_layers)) ? IDX_W'(ahead) : IDX_W'(i);
    end
    order_inverse = 1'b1;
    for (int t = 0; t < MAX_LAYERS; t++) begin
      int layer;
      layer = int'(gram_order[t*IDX_W+:IDX_W]);
      if ((layer >= MAX_LAYERS) || (int'(gram_rank[layer*IDX_W+:IDX_W]) != t)) order_inverse = 1'b0;
    end
  end

  a_diag_range :
  assert property (@(posedge clk) disable iff (!active) diag_write |-> gram_wr_re <= 18'd65536)
  else $error("gsic_array: diagonal G'[%0d][%0d] outside 0 to 2^16", gram_wr_row, gram_wr_col);

  a_rank_value :
  assert property (@(posedge clk) disable iff (!active) gram_done |-> gram_rank == rank_expected)
  else $error("gsic_array: gram_rank %h, expected %h from the diagonal", gram_rank, rank_expected);

  a_order_inverse :
  assert property (@(posedge clk) disable iff (!active) gram_done |-> order_inverse)
  else
    $error("gsic_array: gram_order %h is not the inverse of gram_rank %h", gram_order, gram_rank);

  // Both vectors hold from gram_done to the next flush, and are the
  // identity from rst_n or the queue reset to the first flush
  logic order_held;
  logic order_cleared;
  always_ff @(posedge clk) begin
    if (!active) begin
      order_held    <= 1'b0;
      order_cleared <= 1'b1;
    end else begin
      if (out_sigma2) order_held <= 1'b0;
      else if (gram_done) order_held <= 1'b1;
      if (out_sigma2) order_cleared <= 1'b0;
    end
  end

  a_order_held :
  assert property (@(posedge clk) disable iff (!active) order_held |-> $stable(
      {gram_rank, gram_order}
  ))
  else $error("gsic_array: gram_rank or gram_order changed before the next flush");

  a_order_identity :
  assert property (@(posedge clk) disable iff (!active) order_cleared |->
                   (gram_rank == identity) && (gram_order == identity))
  else $error("gsic_array: gram_rank or gram_order not the identity after a reset");

  // gram_done comes with the last Gram write, or after it by at most three
  // cycles at one layer and two at two layers, and from three layers up
  // never later
  logic done_owed;
  int   done_wait;
  always_ff @(posedge clk) begin
    if (!active) begin
      done_owed <= 1'b0;
      done_wait <= 0;
    end else if (gram_done) begin
      done_owed <= 1'b0;
      done_wait <= 0;
    end else if (gram_last || done_owed) begin
      done_owed <= 1'b1;
      done_wait <= done_wait + 1;
    end
  end

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!active) gram_done |-> gram_last || done_owed)
  else $error("gsic_array: gram_done before the last Gram write");

  a_done_wait :
  assert property (@(posedge clk) disable iff (!active) done_owed |->
                   done_wait <= ((cfg_layers == 5'd1) ? 3 : 2))
  else
    $error(
        "gsic_array: gram_done %0d cycles after the last Gram write of a %0d-layer Gram",
        done_wait,
        cfg_layers
    );

  a_done_no_wait :
  assert property (@(posedge clk) disable iff (!active) gram_last && (cfg_layers >= 5'd3) |-> gram_done)
  else $error("gsic_array: gram_done waited at %0d layers", cfg_layers);

  a_flush_after_done :
  assert property (@(posedge clk) disable iff (!active) out_sigma2 |-> !done_owed && !gram_last)
  else $error("gsic_array: a Gram flushed before the last gram_done");

  c_order_tie :
  cover property (@(posedge clk) disable iff (!active) gram_done && diag_tie && (cfg_layers > 5'd1));

  c_order_l1 :
  cover property (@(posedge clk) disable iff (!active) gram_done && (cfg_layers == 5'd1));

  c_order_l2 :
  cover property (@(posedge clk) disable iff (!active) gram_done && (cfg_layers == 5'd2));

  c_order_l3 :
  cover property (@(posedge clk) disable iff (!active) gram_done && (cfg_layers == 5'd3));

  c_done_wait :
  cover property (@(posedge clk) disable iff (!active) gram_done && !gram_last);

endmodule

bind gsic_array gsic_array_checker #(
    .LANE_W    (LANE_DATA_W),
    .MAX_LAYERS(MAX_LAYERS)
) u_gsic_array_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .cfg_layers   (cfg_layers),
    .cfg_sigma2   (cfg_sigma2),
    .cfg_op       (cfg_op),
    .op_valid     (op_valid),
    .op_ready     (op_ready),
    .op_kind      (op_kind),
    .op_bank      (op_bank),
    .op_col       (op_col),
    .op_i         (op_i),
    .op_j         (op_j),
    .op_pop       (op_pop),
    .op_par       (op_par),
    .op_last      (op_last),
    .y_valid      (y_valid),
    .y_cut        (y_cut),
    .y_ready      (y_ready),
    .y_data       (y_data),
    .hb_rd_en     (hb_rd_en),
    .s1_valid     (s1_valid_reg),
    .gram_wr_en   (gram_wr_en),
    .gram_wr_row  (gram_wr_row),
    .gram_wr_col  (gram_wr_col),
    .gram_done    (gram_done),
    .gram_last    (gram_last_write),
    .gram_wr_re   (gram_wr_data[GRAM_W-1:0]),
    .gram_rank    (gram_rank),
    .gram_order   (gram_order),
    .zf_wr_en     (zf_wr_en),
    .zf_wr_slot   (zf_wr_slot),
    .zf_wr_last   (zf_wr_last),
    .zf_wr_x6     (zf_wr_data[ZF_W-1-:CPX_XBAR_W]),
    .z_re_done    (z_re_done),
    .z_re_slot    (z_re_slot),
    .zf_take_valid(zf_take_valid),
    .zf_take_slot (zf_take_slot),
    .xb_valid     (xb_valid),
    .xb_ready     (xb_ready),
    .k_ready      (k_ready),
    .credit_reg   (credit_reg),
    .fifo_in_valid(tag_valid_reg[PIPE_LAT-1]),
    .fifo_in_ready(fifo_in_ready),
    .gram_pop     (gram_pop),
    .z_pop        (z_pop),
    .head_par     (head_par),
    .exp_valid_reg(exp_valid_reg),
    .diag_cnt_reg (diag_cnt_reg),
    .gram_wr_im   (gram_wr_data[2*GRAM_W-1:GRAM_W]),
    .gram_sigma2  (gram_sigma2),
    .gram_load    (gram_load),
    .lam_rd_set   (lam_rd_set),
    .lam_rd_data  (lam_rd_data),
    .lam_rd_ib    (lam_rd_ib),
    .diag_pop     (diag_pop),
    .diag_held    (head_valid && (head_kind == OPK_GRAM_DIAG) && exp_idle && !lam_ok),
    .head_i       (head_i),
    .exp_flush    (exp_flush),
    .exp_fix      (exp_state_reg == EXP_FIX),
    .flush_end    (flush_end),
    .exp_par_reg  (exp_par_reg),
    .diag_len_reg (diag_len_reg),
    .out_sigma2   (out_sigma2),
    .out_load     (out_load),
    .load_par     (n_par_reg[1]),
    .load_layer   (n_i_reg[1]),
    .load_max     (u_add.load_max)
);
