// Levels of a segmented prefix sum over the lanes of a group.
module csw_ccl_runs_scan #(
    parameter LANES = 16,
    parameter WIDTH = 20,
    parameter FIRST_LEVEL = 0,
    parameter LAST_LEVEL = 4
) (
    input  wire [      LANES-1:0] in_head,
    input  wire [LANES*WIDTH-1:0] in_sum,
    output wire [      LANES-1:0] out_head,
    output wire [LANES*WIDTH-1:0] out_sum
);

  localparam LEVELS = LAST_LEVEL - FIRST_LEVEL;

  // A lane's sum restarts at a head lane, so after every level each lane
  // holds the sum from the nearest head at or below it, within its reach.
  wire [      (LEVELS+1)*LANES-1:0] head_level;
  wire [(LEVELS+1)*LANES*WIDTH-1:0] sum_level;

  assign head_level[LANES-1:0] = in_head;
  assign sum_level[LANES*WIDTH-1:0] = in_sum;

  genvar level;
  genvar lane;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << (FIRST_LEVEL + level);
      localparam HEAD_BASE = level * LANES;
      localparam SUM_BASE = level * LANES * WIDTH;
      localparam HEAD_NEXT = (level + 1) * LANES;
      localparam SUM_NEXT = (level + 1) * LANES * WIDTH;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire             head = head_level[HEAD_BASE+lane];
        wire [WIDTH-1:0] sum = sum_level[SUM_BASE+lane*WIDTH+:WIDTH];
        if (lane >= DISTANCE) begin : g_combine
          wire             lower_head = head_level[HEAD_BASE+lane-DISTANCE];
          wire [WIDTH-1:0] lower_sum = sum_level[SUM_BASE+(lane-DISTANCE)*WIDTH+:WIDTH];
          assign head_level[HEAD_NEXT+lane] = head || lower_head;
          assign sum_level[SUM_NEXT+lane*WIDTH+:WIDTH] = head ? sum : lower_sum + sum;
        end else begin : g_pass
          assign head_level[HEAD_NEXT+lane] = head;
          assign sum_level[SUM_NEXT+lane*WIDTH+:WIDTH] = sum;
        end
      end
    end
  endgenerate

  assign out_head = head_level[LEVELS*LANES+:LANES];
  assign out_sum  = sum_level[LEVELS*LANES*WIDTH+:LANES*WIDTH];

endmodule
