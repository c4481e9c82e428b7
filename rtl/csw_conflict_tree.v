// Carry-save reduction of a row of operands to a sum and a carry word by levels of 3:2 compressors.
module csw_conflict_tree #(
    parameter OPERANDS = 16,
    parameter WIDTH = 32
) (
    input  wire [OPERANDS*WIDTH-1:0] operands,
    output wire [         WIDTH-1:0] sum,
    output wire [         WIDTH-1:0] carry
);

  // Each level turns every full group of three rows into two and passes the rest on.
  function integer level_rows;
    input integer row_count;
    begin
      level_rows = 2 * (row_count / 3) + row_count % 3;
    end
  endfunction

  function integer tree_levels;
    input integer row_count;
    integer left;
    begin
      tree_levels = 0;
      left = row_count;
      while (left > 2) begin
        left = level_rows(left);
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  // first row of a level in the flat row store
  function integer level_offset;
    input integer row_count;
    input integer level_index;
    integer step;
    integer left;
    begin
      level_offset = 0;
      left = row_count;
      for (step = 0; step < level_index; step = step + 1) begin
        level_offset = level_offset + left;
        left = level_rows(left);
      end
    end
  endfunction

  function integer rows_at;
    input integer row_count;
    input integer level_index;
    integer step;
    begin
      rows_at = row_count;
      for (step = 0; step < level_index; step = step + 1) begin
        rows_at = level_rows(rows_at);
      end
    end
  endfunction

  localparam INPUT_ROWS = (OPERANDS < 2) ? 2 : OPERANDS;
  localparam LEVELS = tree_levels(INPUT_ROWS);
  localparam TOTAL_ROWS = level_offset(INPUT_ROWS, LEVELS) + 2;

  wire [TOTAL_ROWS*WIDTH-1:0] rows;

  generate
    if (OPERANDS < 2) begin : g_pad
      assign rows[0+:WIDTH] = operands[0+:WIDTH];
      assign rows[WIDTH+:WIDTH] = {WIDTH{1'b0}};
    end else begin : g_input
      assign rows[0+:OPERANDS*WIDTH] = operands;
    end
  endgenerate

  // LEVELS
  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam IN_ROWS = rows_at(INPUT_ROWS, level);
      localparam IN_BASE = level_offset(INPUT_ROWS, level);
      localparam OUT_BASE = level_offset(INPUT_ROWS, level + 1);
      localparam GROUPS = IN_ROWS / 3;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] a = rows[(IN_BASE+3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = rows[(IN_BASE+3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = rows[(IN_BASE+3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
            (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);

        // the carry out of the top bit falls off, sums are modulo 2^WIDTH
        assign rows[(OUT_BASE+2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
        assign rows[(OUT_BASE+2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      if (IN_ROWS % 3 != 0) begin : g_pass
        assign rows[(OUT_BASE+2*GROUPS)*WIDTH+:(IN_ROWS%3)*WIDTH] =
            rows[(IN_BASE+3*GROUPS)*WIDTH+:(IN_ROWS%3)*WIDTH];
      end
    end
  endgenerate

  assign sum   = rows[(TOTAL_ROWS-2)*WIDTH+:WIDTH];
  assign carry = rows[(TOTAL_ROWS-1)*WIDTH+:WIDTH];

endmodule
