// One-write one-read RAM wrapper with a registered read port.
// A read of the address written in the same cycle returns the old word. With
// GSIC_SYNTH_MACROS defined, arrays over MODEL_MAX_BITS are tiled from the
// platform's register-file macros, and otherwise the body below is the model.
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
      localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
      localparam MACRO_ADDR_W = (MACRO_DEPTH == 32) ? 5 : (MACRO_DEPTH == 64) ? 6 : 7;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = COLS * MACRO_WIDTH;
      localparam ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      // The last column and the top address bits are padding
      /* verilator lint_off UNUSEDSIGNAL */

      wire [ADDR_W+MACRO_ADDR_W-1:0] wr_addr_pad = {{MACRO_ADDR_W{1'b0}}, wr_addr};
      wire [ADDR_W+MACRO_ADDR_W-1:0] rd_addr_pad = {{MACRO_ADDR_W{1'b0}}, rd_addr};
      wire [ROW_SEL_W-1:0] wr_row = wr_addr_pad[MACRO_ADDR_W+:ROW_SEL_W];
      wire [ROW_SEL_W-1:0] rd_row = rd_addr_pad[MACRO_ADDR_W+:ROW_SEL_W];
      wire [ROW_W+WIDTH-1:0] wr_pad = {{ROW_W{1'b0}}, wr_data};
      wire [ROW_W-1:0] row_data[0:ROWS-1];

      /* verilator lint_on UNUSEDSIGNAL */

      reg read_reg;
      reg [ROW_SEL_W-1:0] read_row_reg;
      reg [WIDTH-1:0] hold_reg;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr = wr_en && (wr_row == row);
        wire row_rd = rd_en && (rd_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // The macro output is not specified while no read is enabled, so we
      // hold the last read word to keep the model's behaviour.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_W-1:0] read_word = row_data[read_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        read_reg <= rd_en;
        if (rd_en) begin
          read_row_reg <= rd_row;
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
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
