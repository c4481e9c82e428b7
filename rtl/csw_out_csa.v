// Carry-save tree of 3:2 compressors, summing ROWS words modulo 2^WIDTH into two.
module csw_out_csa #(
    parameter WIDTH = 53,
    parameter ROWS  = 3
) (
    input  wire [ROWS*WIDTH-1:0] rows,
    output wire [     WIDTH-1:0] save,
    output wire [     WIDTH-1:0] carry
);

  // rows left after a level: every group of three becomes two
  function integer rows_after;
    input integer levels;
    integer step;
    begin
      rows_after = ROWS;
      for (step = 0; step < levels; step = step + 1) begin
        rows_after = 2 * (rows_after / 3) + rows_after % 3;
      end
    end
  endfunction

  function integer level_count;
    input integer count;
    integer left;
    begin
      level_count = 0;
      left = count;
      while (left > 2) begin
        left = 2 * (left / 3) + left % 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam LEVELS = level_count(ROWS);

  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam COUNT = rows_after(level);
      localparam GROUPS = COUNT / 3;
      localparam LEFT = COUNT % 3;
      wire [COUNT*WIDTH-1:0] in_rows;
      wire [(2*GROUPS+LEFT)*WIDTH-1:0] out_rows;

      if (level == 0) begin : g_first
        assign in_rows = rows;
      end else begin : g_next
        assign in_rows = g_level[level-1].out_rows;
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] first = in_rows[3*group*WIDTH+:WIDTH];
        wire [WIDTH-1:0] second = in_rows[(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] third = in_rows[(3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] majority = (first[WIDTH-2:0] & second[WIDTH-2:0]) |
            (first[WIDTH-2:0] & third[WIDTH-2:0]) | (second[WIDTH-2:0] & third[WIDTH-2:0]);

        assign out_rows[2*group*WIDTH+:WIDTH] = first ^ second ^ third;
        assign out_rows[(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      if (LEFT > 0) begin : g_pass
        assign out_rows[2*GROUPS*WIDTH+:LEFT*WIDTH] = in_rows[3*GROUPS*WIDTH+:LEFT*WIDTH];
      end
    end

    if (LEVELS > 0) begin : g_tree
      assign save  = g_level[LEVELS-1].out_rows[0+:WIDTH];
      assign carry = g_level[LEVELS-1].out_rows[WIDTH+:WIDTH];
    end else if (ROWS > 1) begin : g_pair
      assign save  = rows[0+:WIDTH];
      assign carry = rows[WIDTH+:WIDTH];
    end else begin : g_single
      assign save  = rows[0+:WIDTH];
      assign carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
