// Row terms of a chain commit from split multipliers, three cycles after their operands.
`include "csw_ccl_defs.vh"

module csw_ccl_stats_terms (
    input wire clk,

    input wire [    `CSW_CCL_COORD_WIDTH-1:0] row,
    input wire [ `CSW_CCL_ROW_AREA_WIDTH-1:0] area,
    input wire [`CSW_CCL_ROW_SUM_X_WIDTH-1:0] sum_x,

    output wire [  `CSW_CCL_COORD_WIDTH+`CSW_CCL_ROW_AREA_WIDTH-1:0] y_area,
    output wire [2*`CSW_CCL_COORD_WIDTH+`CSW_CCL_ROW_AREA_WIDTH-1:0] y2_area,
    output wire [ `CSW_CCL_COORD_WIDTH+`CSW_CCL_ROW_SUM_X_WIDTH-1:0] y_sum_x
);

  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam AREA_WIDTH = `CSW_CCL_ROW_AREA_WIDTH;
  localparam SUM_X_WIDTH = `CSW_CCL_ROW_SUM_X_WIDTH;
  localparam SPLIT = COORD_WIDTH;  // low half of each wide multiplicand
  localparam SUM_X_HIGH_WIDTH = SUM_X_WIDTH - SPLIT;
  localparam SQUARE_WIDTH = 2 * COORD_WIDTH;
  localparam Y_AREA_WIDTH = COORD_WIDTH + AREA_WIDTH;
  localparam Y2_AREA_WIDTH = SQUARE_WIDTH + AREA_WIDTH;
  localparam Y_SUM_X_WIDTH = COORD_WIDTH + SUM_X_WIDTH;
  localparam PART_X_LOW_WIDTH = COORD_WIDTH + SPLIT;
  localparam PART_X_HIGH_WIDTH = COORD_WIDTH + SUM_X_HIGH_WIDTH;
  localparam PART_SQUARE_WIDTH = SPLIT + AREA_WIDTH;

  // STAGE 1: SQUARE AND FIRST PRODUCTS
  reg [     SQUARE_WIDTH-1:0] square_1_reg;
  reg [     Y_AREA_WIDTH-1:0] y_area_1_reg;
  reg [ PART_X_LOW_WIDTH-1:0] y_sum_x_low_1_reg;
  reg [PART_X_HIGH_WIDTH-1:0] y_sum_x_high_1_reg;
  reg [       AREA_WIDTH-1:0] area_1_reg;

  always @(posedge clk) begin
    square_1_reg <= row * row;
    y_area_1_reg <= row * area;
    y_sum_x_low_1_reg <= row * sum_x[SPLIT-1:0];
    y_sum_x_high_1_reg <= row * sum_x[SUM_X_WIDTH-1:SPLIT];
    area_1_reg <= area;
  end

  // STAGE 2: Y SUM X AND SQUARE PRODUCTS
  reg [     Y_AREA_WIDTH-1:0] y_area_2_reg;
  reg [    Y_SUM_X_WIDTH-1:0] y_sum_x_2_reg;
  reg [PART_SQUARE_WIDTH-1:0] y2_area_low_2_reg;
  reg [PART_SQUARE_WIDTH-1:0] y2_area_high_2_reg;

  always @(posedge clk) begin
    y_area_2_reg <= y_area_1_reg;
    y_sum_x_2_reg <= {{(Y_SUM_X_WIDTH - PART_X_LOW_WIDTH) {1'b0}}, y_sum_x_low_1_reg} +
        {y_sum_x_high_1_reg, {SPLIT{1'b0}}};
    y2_area_low_2_reg <= square_1_reg[SPLIT-1:0] * area_1_reg;
    y2_area_high_2_reg <= square_1_reg[SQUARE_WIDTH-1:SPLIT] * area_1_reg;
  end

  // STAGE 3: Y SQUARE AREA
  reg [ Y_AREA_WIDTH-1:0] y_area_3_reg;
  reg [Y_SUM_X_WIDTH-1:0] y_sum_x_3_reg;
  reg [Y2_AREA_WIDTH-1:0] y2_area_3_reg;

  always @(posedge clk) begin
    y_area_3_reg <= y_area_2_reg;
    y_sum_x_3_reg <= y_sum_x_2_reg;
    y2_area_3_reg <= {{(Y2_AREA_WIDTH - PART_SQUARE_WIDTH) {1'b0}}, y2_area_low_2_reg} +
        {y2_area_high_2_reg, {SPLIT{1'b0}}};
  end

  assign y_area  = y_area_3_reg;
  assign y2_area = y2_area_3_reg;
  assign y_sum_x = y_sum_x_3_reg;

endmodule
