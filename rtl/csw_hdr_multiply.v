// Carry-save multiply of Coswig-HDR: a times b left as two words whose sum is the product.
module csw_hdr_multiply #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16,
    parameter WIDTH = 32,
    parameter SIGNED_A = 0
) (
    input  wire [A_WIDTH-1:0] a,
    input  wire [B_WIDTH-1:0] b,
    output wire [  WIDTH-1:0] sum,
    output wire [  WIDTH-1:0] carry
);

  // Rows left after some levels of 3:2 compressors
  function integer rows_after;
    input integer rows;
    input integer levels;
    integer step;
    begin
      rows_after = rows;
      for (step = 0; step < levels; step = step + 1) begin
        if (rows_after > 2) begin
          rows_after = 2 * (rows_after / 3) + rows_after % 3;
        end
      end
    end
  endfunction

  function integer level_count;
    input integer rows;
    integer step;
    begin
      level_count = 0;
      for (step = 0; step < rows; step = step + 1) begin
        if (rows_after(rows, step) > 2) begin
          level_count = step + 1;
        end
      end
    end
  endfunction

  localparam LEVELS = level_count(B_WIDTH);

  wire sign = (SIGNED_A != 0) && a[A_WIDTH-1];
  wire [WIDTH-1:0] extended = {{(WIDTH - A_WIDTH) {sign}}, a};

  // Rows are taken modulo 2^WIDTH, which keeps a signed a exact in WIDTH bits.
  genvar level;
  genvar row;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam ROWS = rows_after(B_WIDTH, level);
      wire [ROWS*WIDTH-1:0] rows;

      if (level == 0) begin : g_partial
        for (row = 0; row < B_WIDTH; row = row + 1) begin : g_row
          assign rows[row*WIDTH+:WIDTH] = b[row] ? extended << row : {WIDTH{1'b0}};
        end
      end else begin : g_compress
        localparam INPUTS = rows_after(B_WIDTH, level - 1);
        localparam GROUPS = INPUTS / 3;

        for (row = 0; row < GROUPS; row = row + 1) begin : g_group
          wire [WIDTH-1:0] x = g_level[level-1].rows[3*row*WIDTH+:WIDTH];
          wire [WIDTH-1:0] y = g_level[level-1].rows[(3*row+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] z = g_level[level-1].rows[(3*row+2)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] majority = (x & y) | (x & z) | (y & z);

          assign rows[2*row*WIDTH+:WIDTH] = x ^ y ^ z;
          assign rows[(2*row+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};

          // verilator lint_off UNUSEDSIGNAL
          wire unused_majority = majority[WIDTH-1];
          // verilator lint_on UNUSEDSIGNAL
        end

        for (row = 3 * GROUPS; row < INPUTS; row = row + 1) begin : g_pass
          assign rows[(row-GROUPS)*WIDTH+:WIDTH] = g_level[level-1].rows[row*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  assign sum   = g_level[LEVELS].rows[0+:WIDTH];
  assign carry = g_level[LEVELS].rows[WIDTH+:WIDTH];

endmodule
