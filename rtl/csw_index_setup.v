// Job-start tables of the index unit, built by repeated addition.
`include "csw_defs.vh"

module csw_index_setup #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             start,
    input  wire [                  $clog2(SHARED_BINS)-1:0] value_bins,
    input  wire [                     `CSW_COUNT_WIDTH-1:0] tiles_x,
    input  wire [                       `CSW_DIM_WIDTH-1:0] tile_width,
    input  wire [                                      6:0] size,
    input  wire [                                      5:0] half_size,
    input  wire [          `CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] k2,
    output wire                                             busy,
    output wire                                             done,
    output wire [        (LANES+1)*$clog2(SHARED_BINS)-1:0] bin_multiples,
    output wire [                                LANES-1:0] boundary_pattern,
    output wire [                      $clog2(LANES+1)-1:0] tile_quotient,
    output wire [                      $clog2(LANES+1)-1:0] tile_remainder,
    output wire [                       `CSW_DIM_WIDTH-1:0] tile_width_less_remainder,
    output wire [                  $clog2(SHARED_BINS)-1:0] row_stride,
    output wire [`CSW_MAX_PAIRS*(LANES+1)*`CSW_K_WIDTH-1:0] lane_offsets,
    output wire [                     `CSW_MAX_PAIRS*8-1:0] pair_bases
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam STEP_WIDTH = $clog2(LANES + 1);
  localparam LANE_BITS = $clog2(LANES);
  localparam SETUP_STEPS = (LANES + 2 > 9) ? LANES + 2 : 9;
  localparam COUNTER_WIDTH = $clog2(SETUP_STEPS);
  localparam K_WIDTH = `CSW_K_WIDTH;
  localparam PAIRS = `CSW_MAX_PAIRS;
  localparam DIGITS = (`CSW_COUNT_WIDTH + 1) / 2;
  localparam POSITION_WIDTH = `CSW_DIM_WIDTH + 1;

  reg busy_reg;
  reg [COUNTER_WIDTH-1:0] step_reg;

  // TILE CONSTANTS
  reg [BIN_INDEX_WIDTH-1:0] multiple_reg[0:LANES];
  reg [BIN_INDEX_WIDTH-1:0] multiple_sum_reg;
  reg [LANES-1:0] pattern_reg;
  reg [POSITION_WIDTH-1:0] position_reg;
  reg [STEP_WIDTH-1:0] quotient_reg;
  reg [STEP_WIDTH-1:0] remainder_reg;
  reg [`CSW_DIM_WIDTH-1:0] width_less_remainder_reg;
  reg [BIN_INDEX_WIDTH-1:0] triple_bins_reg;
  reg [BIN_INDEX_WIDTH-1:0] row_stride_reg;

  // PHASE CONSTANTS
  reg [K_WIDTH-1:0] offset_reg[0:PAIRS*(LANES+1)-1];
  reg [K_WIDTH-1:0] offset_sum_reg[0:PAIRS-1];
  reg [7:0] pair_base_reg[0:PAIRS-1];
  reg [7:0] pair_base_sum_reg;

  wire last_step = (step_reg == SETUP_STEPS[COUNTER_WIDTH-1:0] - 1'b1);

  assign busy = busy_reg;
  assign done = busy_reg && last_step;
  assign boundary_pattern = pattern_reg;
  assign tile_quotient = quotient_reg;
  assign tile_remainder = remainder_reg;
  assign tile_width_less_remainder = width_less_remainder_reg;
  assign row_stride = row_stride_reg;

  genvar g;
  generate
    for (g = 0; g <= LANES; g = g + 1) begin : g_multiple_out
      assign bin_multiples[g*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = multiple_reg[g];
    end
    for (g = 0; g < PAIRS * (LANES + 1); g = g + 1) begin : g_offset_out
      assign lane_offsets[g*K_WIDTH+:K_WIDTH] = offset_reg[g];
    end
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair_base_out
      assign pair_bases[g*8+:8] = pair_base_reg[g];
    end
  endgenerate

  // SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {COUNTER_WIDTH{1'b0}};
    end else begin
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= {COUNTER_WIDTH{1'b0}};
      end else if (busy_reg) begin
        busy_reg <= !last_step;
        step_reg <= step_reg + 1'b1;
      end
    end
  end

  // RADIX-4 DIGIT OF TILES_X
  wire [2*DIGITS-1:0] tiles_x_padded = {{(2 * DIGITS - `CSW_COUNT_WIDTH) {1'b0}}, tiles_x};
  reg [1:0] digit;
  reg [BIN_INDEX_WIDTH-1:0] digit_multiple;
  integer d;
  always @* begin
    digit = 2'd0;
    for (d = 0; d < DIGITS; d = d + 1) begin
      if (step_reg == DIGITS[COUNTER_WIDTH-1:0] - d[COUNTER_WIDTH-1:0]) begin
        digit = tiles_x_padded[2*d+:2];
      end
    end
    case (digit)
      2'd0: digit_multiple = {BIN_INDEX_WIDTH{1'b0}};
      2'd1: digit_multiple = value_bins;
      2'd2: digit_multiple = {value_bins[BIN_INDEX_WIDTH-2:0], 1'b0};
      default: digit_multiple = triple_bins_reg;
    endcase
  end

  // TILE TABLES
  integer l;
  always @(posedge clk) begin
    if (start) begin
      multiple_sum_reg <= {BIN_INDEX_WIDTH{1'b0}};
      pattern_reg <= {LANES{1'b0}};
      position_reg <= {POSITION_WIDTH{1'b0}};
      quotient_reg <= {STEP_WIDTH{1'b0}};
      remainder_reg <= LANES[STEP_WIDTH-1:0];
      row_stride_reg <= {BIN_INDEX_WIDTH{1'b0}};
    end else if (busy_reg) begin
      for (l = 0; l <= LANES; l = l + 1) begin
        if (step_reg == l[COUNTER_WIDTH-1:0]) begin
          multiple_reg[l] <= multiple_sum_reg;
        end
      end
      multiple_sum_reg <= multiple_sum_reg + value_bins;

      if (position_reg < LANES[POSITION_WIDTH-1:0]) begin
        pattern_reg[position_reg[LANE_BITS-1:0]] <= 1'b1;
        position_reg <= position_reg + {1'b0, tile_width};
      end

      // Quotient saturates at LANES so that a zero tile width cannot index past the table.
      if ({{(`CSW_DIM_WIDTH - STEP_WIDTH) {1'b0}}, remainder_reg} >= tile_width &&
          quotient_reg != LANES[STEP_WIDTH-1:0]) begin
        remainder_reg <= remainder_reg - tile_width[STEP_WIDTH-1:0];
        quotient_reg  <= quotient_reg + 1'b1;
      end

      if (step_reg == {COUNTER_WIDTH{1'b0}}) begin
        triple_bins_reg <= value_bins + {value_bins[BIN_INDEX_WIDTH-2:0], 1'b0};
      end else if (step_reg <= DIGITS[COUNTER_WIDTH-1:0]) begin
        row_stride_reg <= {row_stride_reg[BIN_INDEX_WIDTH-3:0], 2'b00} + digit_multiple;
      end

      if (last_step) begin
        width_less_remainder_reg <= tile_width -
            {{(`CSW_DIM_WIDTH - STEP_WIDTH) {1'b0}}, remainder_reg};
      end
    end
  end

  // PHASE TABLES
  integer p;
  reg [K_WIDTH:0] offset_next[0:PAIRS-1];
  always @* begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      offset_next[p] = {1'b0, offset_sum_reg[p]} + {1'b0, k2[p*K_WIDTH+:K_WIDTH]};
      if (offset_next[p] >= size) begin
        offset_next[p] = offset_next[p] - size;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      for (p = 0; p < PAIRS; p = p + 1) begin
        offset_sum_reg[p] <= {K_WIDTH{1'b0}};
      end
      pair_base_sum_reg <= 8'd0;
    end else if (busy_reg) begin
      for (p = 0; p < PAIRS; p = p + 1) begin
        for (l = 0; l <= LANES; l = l + 1) begin
          if (step_reg == l[COUNTER_WIDTH-1:0]) begin
            offset_reg[p*(LANES+1)+l] <= offset_sum_reg[p];
          end
        end
        offset_sum_reg[p] <= offset_next[p][K_WIDTH-1:0];
        if (step_reg == p[COUNTER_WIDTH-1:0]) begin
          pair_base_reg[p] <= pair_base_sum_reg;
        end
      end
      pair_base_sum_reg <= pair_base_sum_reg + {2'b00, half_size};
    end
  end

endmodule
