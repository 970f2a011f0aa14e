// One queue entry followed by a formal harness or its concurrent twin: armed
// at a push picked by the solver or an LFSR, with the count of entries ahead
// of it, and hit at its take.
module gsic_fv_track #(
    parameter WIDTH   = 12,
    parameter COUNT_W = 4
) (
    input  logic               clk,
    input  logic               active,
    input  logic               push,
    input  logic               pick,
    input  logic [COUNT_W-1:0] left,
    input  logic [  WIDTH-1:0] data_in,
    input  logic               take,
    output logic               armed,
    output logic [COUNT_W-1:0] ahead,
    output logic [  WIDTH-1:0] data,
    output logic               hit
);

  assign hit = armed && take && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!active) begin
      armed <= 1'b0;
    end else if (push && pick && !armed) begin
      armed <= 1'b1;
      ahead <= left;
      data  <= data_in;
    end else if (armed) begin
      if (take) ahead <= ahead - 1'b1;
      if (hit) armed <= 1'b0;
    end
  end

endmodule
