// Single-port RAM wrapper with a registered read, no write mask.
// Synthesis maps large instances to the platform's single-port macros; this
// body is the simulation model. A write cycle leaves rd_data unchanged.
module gsic_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 16,
    parameter ADDR_W = 4
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (wr) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
