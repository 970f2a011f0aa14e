// Length of the next read burst: 1 to 4 beats, cut at the chunk end and at
// the 4 KB page end.
module gsic_rd_burst #(
    parameter PAGE_BEAT_W = 5,
    parameter CHUNK_W = 6,
    parameter BURST_W = 3
) (
    input  wire [PAGE_BEAT_W-1:0] page_beat,
    input  wire [    CHUNK_W-1:0] remaining,
    output reg  [    BURST_W-1:0] beats
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [BURST_W-1:0] BURST_MAX = AXI_BURST_MAX_BEATS;

  reg [BURST_W-1:0] page_cap;

  always @* begin
    if (&page_beat[PAGE_BEAT_W-1:2]) begin
      page_cap = BURST_MAX - {1'b0, page_beat[1:0]};
    end else begin
      page_cap = BURST_MAX;
    end
    if (remaining < {{(CHUNK_W - BURST_W) {1'b0}}, page_cap}) begin
      beats = remaining[BURST_W-1:0];
    end else begin
      beats = page_cap;
    end
  end

endmodule
