// Single-port RAM wrapper with a registered read, no write mask.
// A write cycle leaves rd_data unchanged. With GSIC_SYNTH_MACROS defined,
// arrays over MODEL_MAX_BITS are tiled from the platform's single-port macros,
// and otherwise the body below is the model.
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
    output wire [ WIDTH-1:0] rd_data
);

`ifdef GSIC_SYNTH_MACROS
  localparam MODEL_MAX_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > MODEL_MAX_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef GSIC_SYNTH_MACROS
      // Macro shape and tiling
      localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
      localparam MACRO_WIDTH = (MACRO_DEPTH == 128) ? 64 : 256;
      localparam MACRO_ADDR_W = (MACRO_DEPTH == 64) ? 6 : (MACRO_DEPTH == 128) ? 7 : 8;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = COLS * MACRO_WIDTH;
      localparam ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      // The last column and the top address bits are padding
      /* verilator lint_off UNUSEDSIGNAL */

      wire [ADDR_W+MACRO_ADDR_W-1:0] addr_pad = {{MACRO_ADDR_W{1'b0}}, addr};
      wire [MACRO_ADDR_W-1:0] macro_addr = addr_pad[MACRO_ADDR_W-1:0];
      wire [ROW_SEL_W-1:0] addr_row = addr_pad[MACRO_ADDR_W+:ROW_SEL_W];
      wire [ROW_W+WIDTH-1:0] wr_pad = {{ROW_W{1'b0}}, wr_data};
      wire [ROW_W-1:0] row_data[0:ROWS-1];

      /* verilator lint_on UNUSEDSIGNAL */

      reg read_reg;
      reg [ROW_SEL_W-1:0] read_row_reg;
      reg [WIDTH-1:0] hold_reg;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (addr_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr),
                .addr_in(macro_addr),
                .wd_in  (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr),
                .addr_in(macro_addr),
                .wd_in  (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr),
                .addr_in(macro_addr),
                .wd_in  (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // The macro drives its output on every enabled cycle, writes included,
      // so we hold the last read word to keep the model's behaviour.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_W-1:0] read_word = row_data[read_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        read_reg <= en && !wr;
        if (en && !wr) begin
          read_row_reg <= addr_row;
        end
        if (read_reg) begin
          hold_reg <= read_word[WIDTH-1:0];
        end
      end

      assign rd_data = read_reg ? read_word[WIDTH-1:0] : hold_reg;
`endif
    end else begin : g_model
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en) begin
          if (wr) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data_reg <= mem[addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
