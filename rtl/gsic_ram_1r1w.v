// One-write one-read RAM wrapper with a registered read port.
// Synthesis maps large instances to the platform's register-file macros; this
// body is the simulation model. A read of the address written in the same
// cycle returns the old word.
module gsic_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 16,
    parameter ADDR_W = 4
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
