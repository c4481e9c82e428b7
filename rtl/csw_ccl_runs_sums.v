// Sums of each run from its segments in the groups it spans.
`include "csw_ccl_defs.vh"

module csw_ccl_runs_sums #(
    parameter LANES = 16,
    parameter GROUP_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    // SERIALIZER STEPS
    input wire                                          in_valid,
    input wire                                          in_emit,
    input wire [           `CSW_CCL_RUN_KIND_WIDTH-1:0] in_kind,
    input wire                                          in_read_error,
    input wire [              `CSW_CCL_COORD_WIDTH-1:0] in_row,
    input wire [              `CSW_CCL_COORD_WIDTH-1:0] in_start,
    input wire [              `CSW_CCL_COORD_WIDTH-1:0] in_end,
    input wire                                          in_final_continued,
    input wire                                          in_final_empty,
    input wire [                     $clog2(LANES)-1:0] in_final_first,
    input wire [                     $clog2(LANES)-1:0] in_final_last,
    input wire [$clog2(LANES)+`CSW_CCL_VALUE_WIDTH-1:0] in_final_value,
    input wire                                          in_open_valid,
    input wire                                          in_open_continued,
    input wire [                     $clog2(LANES)-1:0] in_open_first,
    input wire [$clog2(LANES)+`CSW_CCL_VALUE_WIDTH-1:0] in_open_value,
    input wire [                       GROUP_WIDTH-1:0] in_group,
    input wire [                     2*GROUP_WIDTH-1:0] in_group_square,

    // RUNS
    output wire                                    out_valid,
    output wire [     `CSW_CCL_RUN_KIND_WIDTH-1:0] out_kind,
    output wire                                    out_read_error,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] out_row,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] out_start,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] out_end,
    output wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] out_area,
    output wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] out_sum_x,
    output wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] out_sum_x2,
    output wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] out_sum_value
);

  localparam LANE_WIDTH = $clog2(LANES);
  localparam INDEX_WIDTH = LANE_WIDTH + 1;  // 0 to LANES
  localparam VALUE_WIDTH = LANE_WIDTH + `CSW_CCL_VALUE_WIDTH;
  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam KIND_WIDTH = `CSW_CCL_RUN_KIND_WIDTH;
  localparam AREA_WIDTH = `CSW_CCL_ROW_AREA_WIDTH;
  localparam X_WIDTH = `CSW_CCL_ROW_SUM_X_WIDTH;
  localparam X2_WIDTH = `CSW_CCL_ROW_SUM_X2_WIDTH;
  localparam SUM_VALUE_WIDTH = `CSW_CCL_ROW_SUM_VALUE_WIDTH;
  localparam X2_LOW_WIDTH = 18;  // the accumulate is split at this bit
  localparam X2_HIGH_WIDTH = X2_WIDTH - X2_LOW_WIDTH;
  localparam S1_WIDTH = $clog2(LANES * (LANES - 1) / 2 + 1);
  localparam S2_WIDTH = $clog2((LANES - 1) * LANES * (2 * LANES - 1) / 6 + 1);
  localparam GROUP_SQUARE_WIDTH = 2 * GROUP_WIDTH;
  localparam [INDEX_WIDTH-1:0] LANES_INDEX = LANES[INDEX_WIDTH-1:0];

  // LANE SUM TABLES
  // Entry k holds the sum of the lane indices below k and of their squares.
  // Entries past LANES are never read and fill the table to a power of two.
  localparam TABLE_SIZE = 1 << INDEX_WIDTH;

  wire [S1_WIDTH-1:0] index_sum_table [0:TABLE_SIZE-1];
  wire [S2_WIDTH-1:0] square_sum_table[0:TABLE_SIZE-1];

  genvar k;
  generate
    for (k = 0; k < TABLE_SIZE; k = k + 1) begin : g_table
      localparam integer INDEX_SUM = (k <= LANES) ? k * (k - 1) / 2 : 0;
      localparam integer SQUARE_SUM = (k <= LANES) ? (k - 1) * k * (2 * k - 1) / 6 : 0;
      assign index_sum_table[k]  = INDEX_SUM[S1_WIDTH-1:0];
      assign square_sum_table[k] = SQUARE_SUM[S2_WIDTH-1:0];
    end
  endgenerate

  // STAGE 1: STEP REGISTER
  reg                          s1_valid_reg;
  reg                          s1_emit_reg;
  reg [        KIND_WIDTH-1:0] s1_kind_reg;
  reg                          s1_read_error_reg;
  reg [       COORD_WIDTH-1:0] s1_row_reg;
  reg [       COORD_WIDTH-1:0] s1_start_reg;
  reg [       COORD_WIDTH-1:0] s1_end_reg;
  reg                          s1_final_continued_reg;
  reg                          s1_final_empty_reg;
  reg [        LANE_WIDTH-1:0] s1_final_first_reg;
  reg [        LANE_WIDTH-1:0] s1_final_last_reg;
  reg [       VALUE_WIDTH-1:0] s1_final_value_reg;
  reg                          s1_open_valid_reg;
  reg                          s1_open_continued_reg;
  reg [        LANE_WIDTH-1:0] s1_open_first_reg;
  reg [       VALUE_WIDTH-1:0] s1_open_value_reg;
  reg [       GROUP_WIDTH-1:0] s1_group_reg;
  reg [GROUP_SQUARE_WIDTH-1:0] s1_group_square_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_emit_reg            <= in_emit;
      s1_kind_reg            <= in_kind;
      s1_read_error_reg      <= in_read_error;
      s1_row_reg             <= in_row;
      s1_start_reg           <= in_start;
      s1_end_reg             <= in_end;
      s1_final_continued_reg <= in_final_continued;
      s1_final_empty_reg     <= in_final_empty;
      s1_final_first_reg     <= in_final_first;
      s1_final_last_reg      <= in_final_last;
      s1_final_value_reg     <= in_final_value;
      s1_open_valid_reg      <= in_open_valid;
      s1_open_continued_reg  <= in_open_continued;
      s1_open_first_reg      <= in_open_first;
      s1_open_value_reg      <= in_open_value;
      s1_group_reg           <= in_group;
      s1_group_square_reg    <= in_group_square;
    end
  end

  // STAGE 2: LANE COUNTS AND INDEX SUMS
  wire [INDEX_WIDTH-1:0] final_first = {1'b0, s1_final_first_reg};
  wire [INDEX_WIDTH-1:0] final_after = {1'b0, s1_final_last_reg} + 1'b1;
  wire [INDEX_WIDTH-1:0] open_first = {1'b0, s1_open_first_reg};
  wire [INDEX_WIDTH-1:0] final_count = s1_final_empty_reg ? {INDEX_WIDTH{1'b0}} :
      final_after - final_first;
  wire [   S1_WIDTH-1:0] final_index_sum = s1_final_empty_reg ? {S1_WIDTH{1'b0}} :
      index_sum_table[final_after] - index_sum_table[final_first];
  wire [   S2_WIDTH-1:0] final_square_sum = s1_final_empty_reg ? {S2_WIDTH{1'b0}} :
      square_sum_table[final_after] - square_sum_table[final_first];
  wire [INDEX_WIDTH-1:0] open_count = LANES_INDEX - open_first;
  wire [S1_WIDTH-1:0] open_index_sum = index_sum_table[LANES] - index_sum_table[open_first];
  wire [S2_WIDTH-1:0] open_square_sum = square_sum_table[LANES] - square_sum_table[open_first];

  reg s2_valid_reg;
  reg s2_emit_reg;
  reg [KIND_WIDTH-1:0] s2_kind_reg;
  reg s2_read_error_reg;
  reg [COORD_WIDTH-1:0] s2_row_reg;
  reg [COORD_WIDTH-1:0] s2_start_reg;
  reg [COORD_WIDTH-1:0] s2_end_reg;
  reg s2_final_continued_reg;
  reg [INDEX_WIDTH-1:0] s2_final_count_reg;
  reg [S1_WIDTH-1:0] s2_final_index_sum_reg;
  reg [S2_WIDTH-1:0] s2_final_square_sum_reg;
  reg [VALUE_WIDTH-1:0] s2_final_value_reg;
  reg s2_open_valid_reg;
  reg s2_open_continued_reg;
  reg [INDEX_WIDTH-1:0] s2_open_count_reg;
  reg [S1_WIDTH-1:0] s2_open_index_sum_reg;
  reg [S2_WIDTH-1:0] s2_open_square_sum_reg;
  reg [VALUE_WIDTH-1:0] s2_open_value_reg;
  reg [GROUP_WIDTH-1:0] s2_group_reg;
  reg [GROUP_SQUARE_WIDTH-1:0] s2_group_square_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_emit_reg             <= s1_emit_reg;
      s2_kind_reg             <= s1_kind_reg;
      s2_read_error_reg       <= s1_read_error_reg;
      s2_row_reg              <= s1_row_reg;
      s2_start_reg            <= s1_start_reg;
      s2_end_reg              <= s1_end_reg;
      s2_final_continued_reg  <= s1_final_continued_reg;
      s2_final_count_reg      <= final_count;
      s2_final_index_sum_reg  <= final_index_sum;
      s2_final_square_sum_reg <= final_square_sum;
      s2_final_value_reg      <= s1_final_empty_reg ? {VALUE_WIDTH{1'b0}} : s1_final_value_reg;
      s2_open_valid_reg       <= s1_open_valid_reg;
      s2_open_continued_reg   <= s1_open_continued_reg;
      s2_open_count_reg       <= open_count;
      s2_open_index_sum_reg   <= open_index_sum;
      s2_open_square_sum_reg  <= open_square_sum;
      s2_open_value_reg       <= s1_open_value_reg;
      s2_group_reg            <= s1_group_reg;
      s2_group_square_reg     <= s1_group_square_reg;
    end
  end

  // STAGE 3: PRODUCTS WITH THE GROUP INDEX
  // With column c = g * LANES + i, a segment's sum of c is n * g * LANES + S1
  // and its sum of c * c is n * g^2 * LANES^2 + 2 * g * LANES * S1 + S2.
  localparam COUNT_GROUP_WIDTH = INDEX_WIDTH + GROUP_WIDTH;
  localparam COUNT_SQUARE_WIDTH = INDEX_WIDTH + GROUP_SQUARE_WIDTH;
  localparam INDEX_GROUP_WIDTH = S1_WIDTH + GROUP_WIDTH;

  wire [ COUNT_GROUP_WIDTH-1:0] final_count_group =
      {{GROUP_WIDTH{1'b0}}, s2_final_count_reg} * {{INDEX_WIDTH{1'b0}}, s2_group_reg};
  wire [COUNT_SQUARE_WIDTH-1:0] final_count_square =
      {{GROUP_SQUARE_WIDTH{1'b0}}, s2_final_count_reg} *
      {{INDEX_WIDTH{1'b0}}, s2_group_square_reg};
  wire [ INDEX_GROUP_WIDTH-1:0] final_index_group =
      {{GROUP_WIDTH{1'b0}}, s2_final_index_sum_reg} * {{S1_WIDTH{1'b0}}, s2_group_reg};
  wire [ COUNT_GROUP_WIDTH-1:0] open_count_group =
      {{GROUP_WIDTH{1'b0}}, s2_open_count_reg} * {{INDEX_WIDTH{1'b0}}, s2_group_reg};
  wire [COUNT_SQUARE_WIDTH-1:0] open_count_square =
      {{GROUP_SQUARE_WIDTH{1'b0}}, s2_open_count_reg} * {{INDEX_WIDTH{1'b0}}, s2_group_square_reg};
  wire [ INDEX_GROUP_WIDTH-1:0] open_index_group =
      {{GROUP_WIDTH{1'b0}}, s2_open_index_sum_reg} * {{S1_WIDTH{1'b0}}, s2_group_reg};

  reg s3_valid_reg;
  reg s3_emit_reg;
  reg [KIND_WIDTH-1:0] s3_kind_reg;
  reg s3_read_error_reg;
  reg [COORD_WIDTH-1:0] s3_row_reg;
  reg [COORD_WIDTH-1:0] s3_start_reg;
  reg [COORD_WIDTH-1:0] s3_end_reg;
  reg s3_final_continued_reg;
  reg [COUNT_GROUP_WIDTH-1:0] s3_final_count_group_reg;
  reg [COUNT_SQUARE_WIDTH-1:0] s3_final_count_square_reg;
  reg [INDEX_GROUP_WIDTH-1:0] s3_final_index_group_reg;
  reg [S1_WIDTH-1:0] s3_final_index_sum_reg;
  reg [S2_WIDTH-1:0] s3_final_square_sum_reg;
  reg [VALUE_WIDTH-1:0] s3_final_value_reg;
  reg s3_open_valid_reg;
  reg s3_open_continued_reg;
  reg [COUNT_GROUP_WIDTH-1:0] s3_open_count_group_reg;
  reg [COUNT_SQUARE_WIDTH-1:0] s3_open_count_square_reg;
  reg [INDEX_GROUP_WIDTH-1:0] s3_open_index_group_reg;
  reg [S1_WIDTH-1:0] s3_open_index_sum_reg;
  reg [S2_WIDTH-1:0] s3_open_square_sum_reg;
  reg [VALUE_WIDTH-1:0] s3_open_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_emit_reg               <= s2_emit_reg;
      s3_kind_reg               <= s2_kind_reg;
      s3_read_error_reg         <= s2_read_error_reg;
      s3_row_reg                <= s2_row_reg;
      s3_start_reg              <= s2_start_reg;
      s3_end_reg                <= s2_end_reg;
      s3_final_continued_reg    <= s2_final_continued_reg;
      s3_final_count_group_reg  <= final_count_group;
      s3_final_count_square_reg <= final_count_square;
      s3_final_index_group_reg  <= final_index_group;
      s3_final_index_sum_reg    <= s2_final_index_sum_reg;
      s3_final_square_sum_reg   <= s2_final_square_sum_reg;
      s3_final_value_reg        <= s2_final_value_reg;
      s3_open_valid_reg         <= s2_open_valid_reg;
      s3_open_continued_reg     <= s2_open_continued_reg;
      s3_open_count_group_reg   <= open_count_group;
      s3_open_count_square_reg  <= open_count_square;
      s3_open_index_group_reg   <= open_index_group;
      s3_open_index_sum_reg     <= s2_open_index_sum_reg;
      s3_open_square_sum_reg    <= s2_open_square_sum_reg;
      s3_open_value_reg         <= s2_open_value_reg;
    end
  end

  // STAGE 4: SEGMENT SUMS
  wire [X_WIDTH-1:0] final_segment_x =
      ({{(X_WIDTH - COUNT_GROUP_WIDTH) {1'b0}}, s3_final_count_group_reg} << LANE_WIDTH) +
      {{(X_WIDTH - S1_WIDTH) {1'b0}}, s3_final_index_sum_reg};
  wire [X2_WIDTH-1:0] final_segment_x2 =
      ({{(X2_WIDTH - COUNT_SQUARE_WIDTH) {1'b0}}, s3_final_count_square_reg} << (2 * LANE_WIDTH)) +
      ({{(X2_WIDTH - INDEX_GROUP_WIDTH) {1'b0}}, s3_final_index_group_reg} << (LANE_WIDTH + 1)) +
      {{(X2_WIDTH - S2_WIDTH) {1'b0}}, s3_final_square_sum_reg};
  wire [X_WIDTH-1:0] open_segment_x =
      ({{(X_WIDTH - COUNT_GROUP_WIDTH) {1'b0}}, s3_open_count_group_reg} << LANE_WIDTH) +
      {{(X_WIDTH - S1_WIDTH) {1'b0}}, s3_open_index_sum_reg};
  wire [X2_WIDTH-1:0] open_segment_x2 =
      ({{(X2_WIDTH - COUNT_SQUARE_WIDTH) {1'b0}}, s3_open_count_square_reg} << (2 * LANE_WIDTH)) +
      ({{(X2_WIDTH - INDEX_GROUP_WIDTH) {1'b0}}, s3_open_index_group_reg} << (LANE_WIDTH + 1)) +
      {{(X2_WIDTH - S2_WIDTH) {1'b0}}, s3_open_square_sum_reg};

  reg s4_valid_reg;
  reg s4_emit_reg;
  reg [KIND_WIDTH-1:0] s4_kind_reg;
  reg s4_read_error_reg;
  reg [COORD_WIDTH-1:0] s4_row_reg;
  reg [COORD_WIDTH-1:0] s4_start_reg;
  reg [COORD_WIDTH-1:0] s4_end_reg;
  reg s4_final_continued_reg;
  reg [X_WIDTH-1:0] s4_final_x_reg;
  reg [X2_WIDTH-1:0] s4_final_x2_reg;
  reg [VALUE_WIDTH-1:0] s4_final_value_reg;
  reg s4_open_valid_reg;
  reg s4_open_continued_reg;
  reg [X_WIDTH-1:0] s4_open_x_reg;
  reg [X2_WIDTH-1:0] s4_open_x2_reg;
  reg [VALUE_WIDTH-1:0] s4_open_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_emit_reg            <= s3_emit_reg;
      s4_kind_reg            <= s3_kind_reg;
      s4_read_error_reg      <= s3_read_error_reg;
      s4_row_reg             <= s3_row_reg;
      s4_start_reg           <= s3_start_reg;
      s4_end_reg             <= s3_end_reg;
      s4_final_continued_reg <= s3_final_continued_reg;
      s4_final_x_reg         <= final_segment_x;
      s4_final_x2_reg        <= final_segment_x2;
      s4_final_value_reg     <= s3_final_value_reg;
      s4_open_valid_reg      <= s3_open_valid_reg;
      s4_open_continued_reg  <= s3_open_continued_reg;
      s4_open_x_reg          <= open_segment_x;
      s4_open_x2_reg         <= open_segment_x2;
      s4_open_value_reg      <= s3_open_value_reg;
    end
  end

  // STAGE 5: ACCUMULATE, LOW HALF
  // The accumulator holds the sums of the run still open at the end of the
  // last group. A run's final segment adds it when the run began in an
  // earlier group, and the open segment of a group restarts or extends it.
  reg [X_WIDTH-1:0] acc_x_reg;
  reg [X2_LOW_WIDTH-1:0] acc_x2_low_reg;
  reg [X2_HIGH_WIDTH-1:0] acc_x2_high_reg;
  reg [SUM_VALUE_WIDTH-1:0] acc_value_reg;

  wire s4_final = s4_emit_reg && (s4_kind_reg == `CSW_CCL_RUN_RUN);
  wire s4_clear = s4_emit_reg && (s4_kind_reg == `CSW_CCL_RUN_MARKER);
  wire s4_keep = s4_open_valid_reg ? s4_open_continued_reg : !(s4_final || s4_clear);
  wire s4_use = s4_final_continued_reg;

  wire [X_WIDTH-1:0] base_x_out = s4_use ? acc_x_reg : {X_WIDTH{1'b0}};
  wire [X2_LOW_WIDTH-1:0] base_x2_low_out = s4_use ? acc_x2_low_reg : {X2_LOW_WIDTH{1'b0}};
  wire [SUM_VALUE_WIDTH-1:0] base_value_out = s4_use ? acc_value_reg : {SUM_VALUE_WIDTH{1'b0}};
  wire [X_WIDTH-1:0] base_x_keep = s4_keep ? acc_x_reg : {X_WIDTH{1'b0}};
  wire [X2_LOW_WIDTH-1:0] base_x2_low_keep = s4_keep ? acc_x2_low_reg : {X2_LOW_WIDTH{1'b0}};
  wire [SUM_VALUE_WIDTH-1:0] base_value_keep = s4_keep ? acc_value_reg : {SUM_VALUE_WIDTH{1'b0}};
  wire [X_WIDTH-1:0] open_x = s4_open_valid_reg ? s4_open_x_reg : {X_WIDTH{1'b0}};
  wire [X2_WIDTH-1:0] open_x2 = s4_open_valid_reg ? s4_open_x2_reg : {X2_WIDTH{1'b0}};
  wire [VALUE_WIDTH-1:0] open_value = s4_open_valid_reg ? s4_open_value_reg : {VALUE_WIDTH{1'b0}};

  wire [X_WIDTH-1:0] out_x = base_x_out + s4_final_x_reg;
  wire [X2_LOW_WIDTH:0] out_x2_low = {1'b0, base_x2_low_out} +
      {1'b0, s4_final_x2_reg[X2_LOW_WIDTH-1:0]};
  wire [SUM_VALUE_WIDTH-1:0] out_value = base_value_out +
      {{(SUM_VALUE_WIDTH - VALUE_WIDTH) {1'b0}}, s4_final_value_reg};
  wire [X_WIDTH-1:0] next_x = base_x_keep + open_x;
  wire [X2_LOW_WIDTH:0] next_x2_low = {1'b0, base_x2_low_keep} + {1'b0, open_x2[X2_LOW_WIDTH-1:0]};
  wire [SUM_VALUE_WIDTH-1:0] next_value = base_value_keep +
      {{(SUM_VALUE_WIDTH - VALUE_WIDTH) {1'b0}}, open_value};
  wire [AREA_WIDTH-1:0] area = {1'b0, s4_end_reg} - {1'b0, s4_start_reg} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_x_reg      <= {X_WIDTH{1'b0}};
      acc_x2_low_reg <= {X2_LOW_WIDTH{1'b0}};
      acc_value_reg  <= {SUM_VALUE_WIDTH{1'b0}};
    end else if (s4_valid_reg) begin
      acc_x_reg      <= next_x;
      acc_x2_low_reg <= next_x2_low[X2_LOW_WIDTH-1:0];
      acc_value_reg  <= next_value;
    end
  end

  reg                       s5_valid_reg;
  reg                       s5_emit_reg;
  reg [     KIND_WIDTH-1:0] s5_kind_reg;
  reg                       s5_read_error_reg;
  reg [    COORD_WIDTH-1:0] s5_row_reg;
  reg [    COORD_WIDTH-1:0] s5_start_reg;
  reg [    COORD_WIDTH-1:0] s5_end_reg;
  reg [     AREA_WIDTH-1:0] s5_area_reg;
  reg [        X_WIDTH-1:0] s5_x_reg;
  reg [   X2_LOW_WIDTH-1:0] s5_x2_low_reg;
  reg                       s5_out_carry_reg;
  reg [  X2_HIGH_WIDTH-1:0] s5_final_x2_high_reg;
  reg [SUM_VALUE_WIDTH-1:0] s5_value_reg;
  reg                       s5_use_reg;
  reg                       s5_keep_reg;
  reg                       s5_next_carry_reg;
  reg [  X2_HIGH_WIDTH-1:0] s5_open_x2_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_emit_reg          <= s4_emit_reg;
      s5_kind_reg          <= s4_kind_reg;
      s5_read_error_reg    <= s4_read_error_reg;
      s5_row_reg           <= s4_row_reg;
      s5_start_reg         <= s4_start_reg;
      s5_end_reg           <= s4_end_reg;
      s5_area_reg          <= area;
      s5_x_reg             <= out_x;
      s5_x2_low_reg        <= out_x2_low[X2_LOW_WIDTH-1:0];
      s5_out_carry_reg     <= out_x2_low[X2_LOW_WIDTH];
      s5_final_x2_high_reg <= s4_final_x2_reg[X2_WIDTH-1:X2_LOW_WIDTH];
      s5_value_reg         <= out_value;
      s5_use_reg           <= s4_use;
      s5_keep_reg          <= s4_keep;
      s5_next_carry_reg    <= next_x2_low[X2_LOW_WIDTH];
      s5_open_x2_high_reg  <= open_x2[X2_WIDTH-1:X2_LOW_WIDTH];
    end
  end

  // STAGE 6: ACCUMULATE, HIGH HALF
  // The high half of the sum of squares runs one step behind the low half and
  // takes its carries from the register above.
  wire [X2_HIGH_WIDTH-1:0] base_x2_high_out = s5_use_reg ? acc_x2_high_reg : {X2_HIGH_WIDTH{1'b0}};
  wire [X2_HIGH_WIDTH-1:0] base_x2_high_keep = s5_keep_reg ? acc_x2_high_reg :
      {X2_HIGH_WIDTH{1'b0}};
  wire [X2_HIGH_WIDTH-1:0] out_x2_high = base_x2_high_out + s5_final_x2_high_reg +
      {{(X2_HIGH_WIDTH - 1) {1'b0}}, s5_out_carry_reg};
  wire [X2_HIGH_WIDTH-1:0] next_x2_high = base_x2_high_keep + s5_open_x2_high_reg +
      {{(X2_HIGH_WIDTH - 1) {1'b0}}, s5_next_carry_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_x2_high_reg <= {X2_HIGH_WIDTH{1'b0}};
    end else if (s5_valid_reg) begin
      acc_x2_high_reg <= next_x2_high;
    end
  end

  assign out_valid      = s5_valid_reg && s5_emit_reg;
  assign out_kind       = s5_kind_reg;
  assign out_read_error = s5_read_error_reg;
  assign out_row        = s5_row_reg;
  assign out_start      = s5_start_reg;
  assign out_end        = s5_end_reg;
  assign out_area       = s5_area_reg;
  assign out_sum_x      = s5_x_reg;
  assign out_sum_x2     = {out_x2_high, s5_x2_low_reg};
  assign out_sum_value  = s5_value_reg;

endmodule
