// One-read one-write RAM wrapper with a two-cycle read and a bit write mask.
module csw_ram_1r1w #(
    parameter WIDTH = 48,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [        WIDTH-1:0] wr_mask
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_WIDTH = 7;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_SELECT_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_MACRO) begin : g_macro
      // MACRO TILES
      // Macro bits above WIDTH are padding and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [     COLUMNS*MACRO_WIDTH-1:0] padded_wdata;
      wire [     COLUMNS*MACRO_WIDTH-1:0] padded_wmask;
      reg  [                   WIDTH-1:0] rd_data_reg;

      wire [        MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
      wire [        MACRO_ADDR_WIDTH-1:0] macro_wr_addr;

      assign padded_wdata = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      assign padded_wmask = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_mask};

      // A depth below the macro's leaves the upper address bits at 0.
      if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_short_addr
        assign macro_rd_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign macro_wr_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
      end else begin : g_full_addr
        assign macro_rd_addr = rd_addr[MACRO_ADDR_WIDTH-1:0];
        assign macro_wr_addr = wr_addr[MACRO_ADDR_WIDTH-1:0];
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_read;
        wire row_write;
        if (ROWS > 1) begin : g_select
          assign row_read  = rd_en && (rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == row);
          assign row_write = wr_en && (wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == row);
        end else begin : g_single
          assign row_read  = rd_en;
          assign row_write = wr_en;
        end
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_read),
              .wen_in(row_write),
              .raddr_in(macro_rd_addr),
              .waddr_in(macro_wr_addr),
              .wdata_in(padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(padded_wmask[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(tile_rdata[(row*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // OUTPUT REGISTER
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_SELECT_WIDTH-1:0] row_select_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            row_select_reg <= rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
          end
          rd_data_reg <= tile_rdata[row_select_reg*COLUMNS*MACRO_WIDTH+:WIDTH];
        end
      end else begin : g_row_single
        always @(posedge clk) begin
          rd_data_reg <= tile_rdata[WIDTH-1:0];
        end
      end
      assign rd_data = rd_data_reg;
    end else begin : g_flops
      // FLOP ARRAY
      reg     [WIDTH-1:0] storage     [0:DEPTH-1];
      reg     [WIDTH-1:0] read_reg;
      reg     [WIDTH-1:0] rd_data_reg;
      integer             bit_index;

      always @(posedge clk) begin
        if (rd_en) begin
          read_reg <= storage[rd_addr];
        end
        rd_data_reg <= read_reg;
        if (wr_en) begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            if (wr_mask[bit_index]) begin
              storage[wr_addr][bit_index] <= wr_data[bit_index];
            end
          end
        end
      end
      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
