// Exact two-stage adder tree over one private bin of every lane.
module csw_private_tree #(
    parameter LANES = 16,
    parameter IN_WIDTH = 24,
    parameter OUT_WIDTH = IN_WIDTH + $clog2(LANES)
) (
    input  wire                      clk,
    input  wire [LANES*IN_WIDTH-1:0] in_values,
    output wire [     OUT_WIDTH-1:0] sum
);

  localparam GROUP_SIZE = 4;
  localparam GROUPS = (LANES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam PADDED_LANES = GROUPS * GROUP_SIZE;
  localparam PARTIAL_WIDTH = IN_WIDTH + 2;

  // LANE VALUES, PADDED TO WHOLE GROUPS
  wire [PARTIAL_WIDTH-1:0] lane_value[0:PADDED_LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < PADDED_LANES; lane = lane + 1) begin : g_lane
      if (lane < LANES) begin : g_used
        assign lane_value[lane] = {
          {(PARTIAL_WIDTH - IN_WIDTH) {in_values[lane*IN_WIDTH+IN_WIDTH-1]}},
          in_values[lane*IN_WIDTH+:IN_WIDTH]
        };
      end else begin : g_pad
        assign lane_value[lane] = {PARTIAL_WIDTH{1'b0}};
      end
    end
  endgenerate

  // STAGE 1: SUMS OF FOUR LANES
  reg [PARTIAL_WIDTH-1:0] partial_reg[0:GROUPS-1];
  integer group;

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      partial_reg[group] <= lane_value[group*GROUP_SIZE] + lane_value[group*GROUP_SIZE+1] +
          lane_value[group*GROUP_SIZE+2] + lane_value[group*GROUP_SIZE+3];
    end
  end

  // STAGE 2: SUM OF THE GROUPS
  wire [OUT_WIDTH-1:0] partial_wide[0:GROUPS-1];

  genvar extend;
  generate
    for (extend = 0; extend < GROUPS; extend = extend + 1) begin : g_extend
      if (OUT_WIDTH > PARTIAL_WIDTH) begin : g_wide
        assign partial_wide[extend] = {
          {(OUT_WIDTH - PARTIAL_WIDTH) {partial_reg[extend][PARTIAL_WIDTH-1]}}, partial_reg[extend]
        };
      end else begin : g_same
        assign partial_wide[extend] = partial_reg[extend][OUT_WIDTH-1:0];
      end
    end
  endgenerate

  reg [OUT_WIDTH-1:0] sum_reg;
  reg [OUT_WIDTH-1:0] sum_next;
  integer index;

  always @(*) begin
    sum_next = {OUT_WIDTH{1'b0}};
    for (index = 0; index < GROUPS; index = index + 1) begin
      sum_next = sum_next + partial_wide[index];
    end
  end

  always @(posedge clk) begin
    sum_reg <= sum_next;
  end

  assign sum = sum_reg;

endmodule
