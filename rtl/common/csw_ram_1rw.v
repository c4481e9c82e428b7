// One-port RAM wrapper with a two-cycle read and one access a cycle.
module csw_ram_1rw #(
    parameter WIDTH = 34,
    parameter DEPTH = 2048
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     wr,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wr_data,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
  localparam MACRO_DEPTH = 2048;
  localparam MACRO_WIDTH = 39;
  localparam MACRO_ADDR_WIDTH = 11;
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
      wire [        MACRO_ADDR_WIDTH-1:0] macro_addr;
      reg  [                   WIDTH-1:0] rd_data_reg;

      assign padded_wdata = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      // A depth below the macro's leaves the upper address bits at 0.
      if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_short_addr
        assign macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_full_addr
        assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_enable;
        if (ROWS > 1) begin : g_select
          assign row_enable = en && (addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == row);
        end else begin : g_single
          assign row_enable = en;
        end
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(wr),
              .addr_in(macro_addr),
              .wd_in(padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(tile_rdata[(row*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // OUTPUT REGISTER
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_SELECT_WIDTH-1:0] row_select_reg;

        always @(posedge clk) begin
          if (en && !wr) begin
            row_select_reg <= addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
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
      reg [WIDTH-1:0] storage     [0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en && !wr) begin
          read_reg <= storage[addr];
        end
        if (en && wr) begin
          storage[addr] <= wr_data;
        end
        rd_data_reg <= read_reg;
      end
      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
