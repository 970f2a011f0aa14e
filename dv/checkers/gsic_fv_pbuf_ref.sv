// Beat counts of the prior buffer of gsic_rd, shared by the rd_pbuf proof
// and its concurrent twin: beats reserved and not yet landed, and beats
// landed and not yet taken.
module gsic_fv_pbuf_ref (
    input  logic       clk,
    input  logic       active,
    input  logic       reserve,
    input  logic [2:0] reserve_beats,
    input  logic       wr_en,
    input  logic       drop,
    input  logic       take,
    output logic [3:0] reserved,
    output logic [3:0] held,
    output logic [3:0] held_left
);

  assign held_left = held - 4'(take);

  always_ff @(posedge clk) begin
    if (!active) begin
      reserved <= '0;
      held     <= '0;
    end else begin
      reserved <= reserved + (reserve ? 4'(reserve_beats) : 4'd0) - 4'(wr_en || drop);
      held     <= held_left + 4'(wr_en);
    end
  end

endmodule
