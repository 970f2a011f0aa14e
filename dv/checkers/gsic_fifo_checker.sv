// Bound assertions for every gsic_fifo: occupancy, pointers and word order.
module gsic_fifo_checker #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3,
    parameter int PTR_W   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [  PTR_W-1:0] wr_ptr_reg,
    input logic [  PTR_W-1:0] rd_ptr_reg,
    input logic [COUNT_W-1:0] count_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Words in flight, oldest first
  logic [WIDTH-1:0] words[$];
  int word_count;
  logic [WIDTH-1:0] oldest_word;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      words.delete();
    end else begin
      if (pop && (words.size() != 0)) void'(words.pop_front());
      if (push) words.push_back(in_data);
    end
  end

  always_comb begin
    word_count  = words.size();
    oldest_word = (word_count != 0) ? words[0] : '0;
  end

  // Occupancy and pointers
  a_count_bound :
  assert property (int'(count_reg) <= DEPTH)
  else $error("gsic_fifo: count %0d over the depth %0d", count_reg, DEPTH);

  a_pointer_range :
  assert property ((int'(wr_ptr_reg) < DEPTH) && (int'(rd_ptr_reg) < DEPTH))
  else $error("gsic_fifo: pointer past the depth");

  a_count_pointers :
  assert property ((int'(count_reg) % DEPTH) == ((int'(wr_ptr_reg) + DEPTH - int'(rd_ptr_reg)) % DEPTH))
  else $error("gsic_fifo: count %0d out of step with the pointers", count_reg);

  // Nothing lost, duplicated or reordered
  a_count_words :
  assert property (int'(count_reg) == word_count)
  else $error("gsic_fifo: holds %0d words, %0d were pushed and not popped", count_reg, word_count);

  a_oldest_out :
  assert property (out_valid |-> (word_count != 0) && (out_data == oldest_word))
  else $error("gsic_fifo: head word is not the oldest word pushed");

endmodule

bind gsic_fifo gsic_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_gsic_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .wr_ptr_reg(wr_ptr_reg),
    .rd_ptr_reg(rd_ptr_reg),
    .count_reg (count_reg)
);
