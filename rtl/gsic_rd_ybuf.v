// y landing FIFO of gsic_rd and the one-RE-per-transfer output.
// Beats land in a 24-beat 1R1W RAM and are read ahead into four beat
// registers, from which one RE leaves per transfer: two beats at 64 antennas,
// one at 32 and half a beat at 16, with the words above ant zero. Once the
// output reaches the cut, the beats left (a half RE at most) are dropped and
// y_cut tells the array that the stream ends there. y_valid and y_cut come
// from flops that are loaded with next cycle's counts and cut. room tells
// gsic_rd_land whether a y beat taken from R now will find a free slot.
module gsic_rd_ybuf #(
    parameter NUM_ANT = 64
) (
    clk,
    rst_n,
    clear,
    stop,
    ant16,
    ant32,
    landing,
    wr_en,
    wr_data,
    room,
    cut_valid_next,
    cut_re_next,
    y_valid,
    y_cut,
    y_ready,
    y_data,
    y_pop
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAND_DEPTH = 24;
  localparam LAND_ADDR_W = 5;
  localparam LAND_COUNT_W = 5;
  localparam OUT_DEPTH = 4;
  localparam OUT_PTR_W = 2;
  localparam OUT_COUNT_W = 3;
  localparam HALF_W = AXI_DATA_W / 2;
  localparam RE_DATA_W = 2 * AXI_DATA_W;
  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam [LAND_ADDR_W-1:0] LAND_LAST = LAND_DEPTH - 1;
  localparam [LAND_COUNT_W-1:0] LAND_FULL = LAND_DEPTH;
  localparam [LAND_COUNT_W-1:0] LAND_LAST_FREE = LAND_DEPTH - 1;
  localparam [OUT_COUNT_W-1:0] OUT_FULL = OUT_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire stop;
  input wire ant16;
  input wire ant32;
  input wire landing;
  input wire wr_en;
  input wire [AXI_DATA_W-1:0] wr_data;
  output reg room;
  input wire cut_valid_next;
  input wire [RE_W-1:0] cut_re_next;
  output wire y_valid;
  output wire y_cut;
  input wire y_ready;
  output wire [LANE_DATA_W-1:0] y_data;
  output wire y_pop;

  reg [LAND_ADDR_W-1:0] wr_ptr_reg;
  reg [LAND_ADDR_W-1:0] wr_ptr_next;
  reg [LAND_ADDR_W-1:0] rd_ptr_reg;
  reg [LAND_ADDR_W-1:0] rd_ptr_next;
  reg [LAND_COUNT_W-1:0] land_count_reg;
  reg [LAND_COUNT_W-1:0] land_count_next;
  reg read_pending_reg;
  reg read_pending_next;
  reg [OUT_PTR_W-1:0] out_wr_ptr_reg;
  reg [OUT_PTR_W-1:0] out_wr_ptr_next;
  reg [OUT_PTR_W-1:0] out_rd_ptr_reg;
  reg [OUT_PTR_W-1:0] out_rd_ptr_next;
  reg [OUT_COUNT_W-1:0] out_count_reg;
  reg [OUT_COUNT_W-1:0] out_count_next;
  reg half_reg;
  reg half_next;
  reg [RE_W-1:0] out_re_reg;
  reg [RE_W-1:0] out_re_next;
  reg have_re_reg;
  reg have_re_next;
  reg at_cut_reg;
  reg at_cut_next;

  reg [AXI_DATA_W-1:0] out_beat[0:OUT_DEPTH-1];
  wire [AXI_DATA_W-1:0] ram_data;
  wire full;

  // Read ahead while the beat registers have room, counting the read in flight
  wire [OUT_COUNT_W-1:0] out_claimed = out_count_reg + {{(OUT_COUNT_W - 1) {1'b0}}, read_pending_reg};
  wire ram_read = (land_count_reg != {LAND_COUNT_W{1'b0}}) && (out_claimed < OUT_FULL);

  gsic_ram_1r1w #(
      .WIDTH (AXI_DATA_W),
      .DEPTH (LAND_DEPTH),
      .ADDR_W(LAND_ADDR_W)
  ) u_land_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(wr_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  // RE assembly
  wire [AXI_DATA_W-1:0] beat_low = out_beat[out_rd_ptr_reg];
  wire [AXI_DATA_W-1:0] beat_high = out_beat[out_rd_ptr_reg+1'b1];
  // A build with fewer than 64 antenna lanes passes on only the low lanes
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ RE_DATA_W-1:0] re_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    if (ant16) begin
      re_data = {
        {(RE_DATA_W - HALF_W) {1'b0}},
        half_reg ? beat_low[AXI_DATA_W-1:HALF_W] : beat_low[HALF_W-1:0]
      };
    end else if (ant32) begin
      re_data = {{AXI_DATA_W{1'b0}}, beat_low};
    end else begin
      re_data = {beat_high, beat_low};
    end
  end

  assign y_valid = have_re_reg && !at_cut_reg && !stop;
  assign y_cut   = at_cut_reg && !stop;
  assign y_pop   = y_valid && y_ready;
  assign y_data  = re_data[LANE_DATA_W-1:0];
  assign full    = (land_count_reg == LAND_FULL);

  // Room for a beat taken from R now. It lands in the next cycle, behind the
  // beat that may land now (landing), and this cycle's RAM read frees a slot.
  // The array's pop is left out, so that y_ready stays off the RREADY path.
  always @* begin
    if (landing && !ram_read) begin
      room = (land_count_reg < LAND_LAST_FREE);
    end else if (!landing && ram_read) begin
      room = 1'b1;
    end else begin
      room = !full;
    end
  end

  // Lanes above NUM_ANT are dropped in reduced builds
  generate
    if (LANE_DATA_W < RE_DATA_W) begin : g_unused_lanes
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_lanes = |re_data[RE_DATA_W-1:LANE_DATA_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Beats leaving the registers this cycle
  reg [OUT_COUNT_W-1:0] out_take;

  always @* begin
    out_take  = {OUT_COUNT_W{1'b0}};
    half_next = half_reg;
    if (at_cut_reg) begin
      half_next = 1'b0;
      if (out_count_reg != {OUT_COUNT_W{1'b0}}) begin
        out_take = {{(OUT_COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end else if (y_pop) begin
      if (ant16) begin
        half_next = !half_reg;
        out_take  = {{(OUT_COUNT_W - 1) {1'b0}}, half_reg};
      end else if (ant32) begin
        out_take = {{(OUT_COUNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        out_take = {{(OUT_COUNT_W - 2) {1'b0}}, 2'b10};
      end
    end
    if (clear) begin
      half_next = 1'b0;
    end
  end

  // Pointers and counts
  always @* begin
    wr_ptr_next       = wr_ptr_reg;
    rd_ptr_next       = rd_ptr_reg;
    land_count_next   = land_count_reg;
    read_pending_next = ram_read;
    out_wr_ptr_next   = out_wr_ptr_reg;
    out_rd_ptr_next   = out_rd_ptr_reg + out_take[OUT_PTR_W-1:0];
    out_count_next    = out_count_reg - out_take;
    out_re_next       = out_re_reg + {{(RE_W - 1) {1'b0}}, y_pop};

    if (wr_en) begin
      wr_ptr_next = (wr_ptr_reg == LAND_LAST) ? {LAND_ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (ram_read) begin
      rd_ptr_next = (rd_ptr_reg == LAND_LAST) ? {LAND_ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (wr_en && !ram_read) begin
      land_count_next = land_count_reg + 1'b1;
    end else if (!wr_en && ram_read) begin
      land_count_next = land_count_reg - 1'b1;
    end
    if (read_pending_reg) begin
      out_wr_ptr_next = out_wr_ptr_reg + 1'b1;
      out_count_next  = out_count_next + 1'b1;
    end

    if (clear) begin
      wr_ptr_next       = {LAND_ADDR_W{1'b0}};
      rd_ptr_next       = {LAND_ADDR_W{1'b0}};
      land_count_next   = {LAND_COUNT_W{1'b0}};
      read_pending_next = 1'b0;
      out_wr_ptr_next   = {OUT_PTR_W{1'b0}};
      out_rd_ptr_next   = {OUT_PTR_W{1'b0}};
      out_count_next    = {OUT_COUNT_W{1'b0}};
      out_re_next       = {RE_W{1'b0}};
    end
  end

  // Output flags of the next cycle. Both RE candidates are compared with the
  // next cut, so that y_ready from the array only drives the final select.
  wire [RE_W-1:0] out_re_inc = out_re_reg + 1'b1;
  wire past_cut_held = (out_re_reg >= cut_re_next);
  wire past_cut_inc = (out_re_inc >= cut_re_next);

  always @* begin
    if (ant16 || ant32) begin
      have_re_next = (out_count_next != {OUT_COUNT_W{1'b0}});
    end else begin
      have_re_next = (out_count_next > {{(OUT_COUNT_W - 1) {1'b0}}, 1'b1});
    end
    at_cut_next = cut_valid_next && (y_pop ? past_cut_inc : past_cut_held);
    if (clear) begin
      have_re_next = 1'b0;
      at_cut_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg       <= {LAND_ADDR_W{1'b0}};
      rd_ptr_reg       <= {LAND_ADDR_W{1'b0}};
      land_count_reg   <= {LAND_COUNT_W{1'b0}};
      read_pending_reg <= 1'b0;
      out_wr_ptr_reg   <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_reg   <= {OUT_PTR_W{1'b0}};
      out_count_reg    <= {OUT_COUNT_W{1'b0}};
      half_reg         <= 1'b0;
      out_re_reg       <= {RE_W{1'b0}};
      have_re_reg      <= 1'b0;
      at_cut_reg       <= 1'b0;
    end else begin
      wr_ptr_reg       <= wr_ptr_next;
      rd_ptr_reg       <= rd_ptr_next;
      land_count_reg   <= land_count_next;
      read_pending_reg <= read_pending_next;
      out_wr_ptr_reg   <= out_wr_ptr_next;
      out_rd_ptr_reg   <= out_rd_ptr_next;
      out_count_reg    <= out_count_next;
      half_reg         <= half_next;
      out_re_reg       <= out_re_next;
      have_re_reg      <= have_re_next;
      at_cut_reg       <= at_cut_next;
    end
  end

  always @(posedge clk) begin
    if (read_pending_reg) begin
      out_beat[out_wr_ptr_reg] <= ram_data;
    end
  end

endmodule
