// First-word-fall-through FIFO in flops, emptied in one cycle by flush.
module gsic_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [  WIDTH-1:0] store                        [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push = in_valid && in_ready;
  wire               pop = out_valid && out_ready;

  assign in_ready  = (count_reg != DEPTH[COUNT_W-1:0]);
  assign out_valid = (count_reg != {COUNT_W{1'b0}});
  assign out_data  = store[rd_ptr_reg];
  assign count     = count_reg;

  // Pointers wrap at DEPTH, which need not be a power of two
  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_W-1:0] - 1'b1) next_ptr = {PTR_W{1'b0}};
      else next_ptr = ptr + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (pop) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      store[wr_ptr_reg] <= in_data;
    end
  end

endmodule
