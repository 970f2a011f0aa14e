// Formal harness for the prior buffer of gsic_rd (rtl/gsic_rd_pbuf.v).
//
// The cursor reserves bursts of 1 to 4 beats at free times, only when the
// buffer reports that many free slots. The landing side writes or drops one
// beat per reservation, at free times, and gsic_soft takes beats at free
// times. stop and clear are free. We count reserved and landed beats
// ourselves and follow one written beat picked by the solver, whose data
// must be the beat taken at its position.
module gsic_fv_pbuf (
    input logic           clk,
    input logic           clear_in,
    input logic           stop_in,
    input logic           reserve,
    input logic [    2:0] reserve_beats,
    input logic           wr_en,
    input logic [1023:0]  wr_data,
    input logic           drop,
    input logic           pb_ready,
    input logic           pick
);

  localparam SLOTS = 12;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;
  wire clear = clear_in;
  wire stop = stop_in;
  wire active = rst_n && !clear;

  wire [3:0] free_slots;
  wire [3:0] reserved;
  wire [3:0] held;
  wire pb_valid;
  wire [1023:0] pb_data;

  gsic_rd_pbuf u_pbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .stop         (stop),
      .reserve      (reserve),
      .reserve_beats(reserve_beats),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .drop         (drop),
      .free_slots   (free_slots),
      .reserved     (reserved),
      .held         (held),
      .pb_valid     (pb_valid),
      .pb_ready     (pb_ready),
      .pb_data      (pb_data)
  );

  // Reserved beats and landed beats not yet taken
  wire [3:0] h_reserved;
  wire [3:0] h_held;
  wire [3:0] held_left;
  wire take = active && pb_valid && pb_ready;
  wire write = active && wr_en;

  gsic_fv_pbuf_ref u_ref (
      .clk          (clk),
      .active       (active),
      .reserve      (reserve),
      .reserve_beats(reserve_beats),
      .wr_en        (wr_en),
      .drop         (drop),
      .take         (take),
      .reserved     (h_reserved),
      .held         (h_held),
      .held_left    (held_left)
  );

  // The tracked beat
  wire armed;
  wire [3:0] ahead;
  wire [1023:0] t_data;
  wire tracked_take;

  gsic_fv_track #(
      .WIDTH  (1024),
      .COUNT_W(4)
  ) u_track (
      .clk    (clk),
      .active (active),
      .push   (write),
      .pick   (pick),
      .left   (held_left),
      .data_in(wr_data),
      .take   (take),
      .armed  (armed),
      .ahead  (ahead),
      .data   (t_data),
      .hit    (tracked_take)
  );

`ifdef FORMAL
  // Environment
  always_comb begin
    if (reserve) assume ((reserve_beats >= 3'd1) && (reserve_beats <= 3'd4) &&
                         ({1'b0, reserve_beats} <= free_slots));
    assume (!(wr_en && drop));
    if (active && (wr_en || drop)) assume (h_reserved != 4'd0);
  end

`ifndef FV_PROPERTIES_ONLY
  // Induction invariants: our counts against the buffer's registers, and
  // the tracked beat in the output register or in its RAM slot
  function automatic logic [3:0] slot_at(input logic [3:0] base, input logic [3:0] step);
    logic [4:0] sum;
    sum = 5'(base) + 5'(step);
    slot_at = (sum >= 5'(SLOTS)) ? 4'(sum - 5'(SLOTS)) : sum[3:0];
  endfunction

  wire out_valid = u_pbuf.out_valid_reg;
  wire [3:0] stored = u_pbuf.stored_reg;
  wire [3:0] rd_ptr = u_pbuf.rd_ptr_reg;
  wire [3:0] t_slot = slot_at(rd_ptr, ahead - 4'(out_valid));

  always_comb begin
    if (active) begin
      assert (u_pbuf.reserved_reg == h_reserved);
      assert (5'(stored) + 5'(out_valid) == 5'(h_held));
      assert ((rd_ptr < 4'(SLOTS)) && (u_pbuf.wr_ptr_reg < 4'(SLOTS)));
      assert (u_pbuf.wr_ptr_reg == slot_at(rd_ptr, stored));
      if (armed) begin
        assert (ahead < h_held);
        if (out_valid && (ahead == 4'd0)) assert (pb_data == t_data);
        else assert (u_pbuf.u_ram.g_model.mem[t_slot] == t_data);
      end
    end
  end
`endif

  // Properties
  always_comb begin
    if (active) begin
      // Every slot is free, reserved or held, and the counts at the ports
      // are the buffer's own
      assert (5'(free_slots) + 5'(h_reserved) + 5'(h_held) == 5'(SLOTS));
      assert ((reserved == h_reserved) && (held == h_held));
      assert (h_held <= 4'(SLOTS));

      // A beat only while one has landed and is not yet taken, none while
      // stopped, and the tracked beat with its own data at its position
      if (pb_valid) assert ((h_held != 4'd0) && !stop);
      if (tracked_take) assert (pb_data == t_data);
    end
  end
`endif

endmodule
