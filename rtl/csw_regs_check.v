// Descriptor check with a serial saturating bin-count product.
`include "csw_defs.vh"

module csw_regs_check #(
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096,
    parameter PRIV_BINS = 256
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR, HELD FROM START TO DONE
    input wire                                   start,
    input wire                                   mode,
    input wire [          `CSW_FORMAT_WIDTH-1:0] format,
    input wire [                            2:0] pairs_m1,
    input wire                                   src_lsb,
    input wire                                   stride_lsb,
    input wire [   $clog2(AXI_DATA_WIDTH/8)-1:0] dst_offset,
    input wire [             `CSW_DIM_WIDTH-1:0] width,
    input wire [             `CSW_DIM_WIDTH-1:0] height,
    input wire [           `CSW_COUNT_WIDTH-1:0] tile_bins,
    input wire [           `CSW_COUNT_WIDTH-1:0] tiles_x,
    input wire [           `CSW_COUNT_WIDTH-1:0] tiles_y,
    input wire [             `CSW_DIM_WIDTH-1:0] tile_width,
    input wire [             `CSW_DIM_WIDTH-1:0] tile_height,
    input wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] k1,
    input wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] k2,

    // RESULT
    output wire                        done,
    output wire                        bad,
    output wire                        private_path,
    output wire [`CSW_COUNT_WIDTH-1:0] value_bins
);

  localparam COUNT_WIDTH = `CSW_COUNT_WIDTH;
  localparam NIBBLES = (COUNT_WIDTH + 3) / 4;
  localparam OPERAND_WIDTH = NIBBLES * 4;
  localparam [1:0] NIBBLE_FIRST = NIBBLES[1:0] - 2'd1;
  localparam SUM_WIDTH = COUNT_WIDTH + 5;
  localparam [COUNT_WIDTH-1:0] SATURATED = {COUNT_WIDTH{1'b1}};
  localparam [COUNT_WIDTH-1:0] SHARED_LIMIT = SHARED_BINS[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] PRIV_LIMIT = PRIV_BINS[COUNT_WIDTH-1:0];
  localparam [`CSW_DIM_WIDTH-1:0] SPECTRAL_MIN = 16'd4;
  localparam [`CSW_DIM_WIDTH-1:0] SPECTRAL_MAX = 16'd64;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PRODUCT = 2'd1;
  localparam [1:0] STATE_FINISH = 2'd2;
  localparam [1:0] STATE_DONE = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [1:0] nibble_reg;
  reg pass_reg;
  reg [COUNT_WIDTH-1:0] accumulator_reg;
  reg [COUNT_WIDTH-1:0] tiles_reg;
  reg [COUNT_WIDTH-1:0] product_reg;
  reg rule_bad_reg;
  reg bad_reg;
  reg private_reg;
  reg [COUNT_WIDTH-1:0] value_bins_reg;

  // FIELD RULES
  wire wide_pixel = (format != `CSW_FORMAT_8);
  wire align_bad = wide_pixel && (src_lsb || stride_lsb);
  wire dst_bad = |dst_offset;
  wire size_bad = (width == 0) || (height == 0);
  wire histogram_bad = (tile_bins == 0) || (tiles_x == 0) || (tiles_y == 0) || (tile_width == 0) ||
      (tile_height == 0);

  reg [`CSW_MAX_PAIRS-1:0] pair_bad;
  integer pair;
  always @(*) begin
    for (pair = 0; pair < `CSW_MAX_PAIRS; pair = pair + 1) begin
      pair_bad[pair] = (pair <= pairs_m1) &&
          (({10'd0, k1[pair*`CSW_K_WIDTH+:`CSW_K_WIDTH]} >= width) ||
           ({10'd0, k2[pair*`CSW_K_WIDTH+:`CSW_K_WIDTH]} >= width));
    end
  end

  wire spectral_bad = (width != height) || width[0] || (width < SPECTRAL_MIN) ||
      (width > SPECTRAL_MAX) || (|pair_bad);
  wire rule_bad = align_bad || dst_bad || size_bad || (mode ? spectral_bad : histogram_bad);

  // PRODUCT OPERANDS
  // Pass 0 forms TILES_X * TILES_Y (histogram) or M * P (spectral), pass 1
  // multiplies that by BINS or by 1. Bits of M above the legal range only
  // matter for descriptors that the rules reject anyway.
  wire [COUNT_WIDTH-1:0] half_width = width[COUNT_WIDTH:1];
  wire [COUNT_WIDTH-1:0] pair_count = {{(COUNT_WIDTH - 3) {1'b0}}, pairs_m1} + 1'b1;
  wire [COUNT_WIDTH-1:0] operand_a = pass_reg ? tiles_reg : (mode ? half_width : tiles_x);
  wire [COUNT_WIDTH-1:0] operand_b = pass_reg ? (mode ? {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1} : tile_bins) :
      (mode ? pair_count : tiles_y);
  wire [OPERAND_WIDTH-1:0] operand_b_padded = {{(OPERAND_WIDTH - COUNT_WIDTH) {1'b0}}, operand_b};
  wire [3:0] digit = operand_b_padded[nibble_reg*4+:4];

  // SHIFT AND ADD, MOST SIGNIFICANT DIGIT FIRST
  // The accumulator saturates at all ones. Every term is non-negative, so a
  // saturated partial product stays above any limit that is compared later.
  wire [SUM_WIDTH-1:0] term0 = digit[0] ? {5'd0, operand_a} : {SUM_WIDTH{1'b0}};
  wire [SUM_WIDTH-1:0] term1 = digit[1] ? {4'd0, operand_a, 1'b0} : {SUM_WIDTH{1'b0}};
  wire [SUM_WIDTH-1:0] term2 = digit[2] ? {3'd0, operand_a, 2'b0} : {SUM_WIDTH{1'b0}};
  wire [SUM_WIDTH-1:0] term3 = digit[3] ? {2'd0, operand_a, 3'b0} : {SUM_WIDTH{1'b0}};
  wire [SUM_WIDTH-1:0] shifted = {1'b0, accumulator_reg, 4'd0};
  wire [SUM_WIDTH-1:0] sum = shifted + term0 + term1 + term2 + term3;
  wire [COUNT_WIDTH-1:0] sum_saturated = (|sum[SUM_WIDTH-1:COUNT_WIDTH]) ? SATURATED :
      sum[COUNT_WIDTH-1:0];
  wire last_digit = (nibble_reg == 2'd0);

  // SEQUENCE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next = STATE_PRODUCT;
        end
      end
      STATE_PRODUCT: begin
        if (last_digit && pass_reg) begin
          state_next = STATE_FINISH;
        end
      end
      STATE_FINISH: begin
        state_next = STATE_DONE;
      end
      default: begin
        state_next = STATE_DONE;
      end
    endcase
    if (start) begin
      state_next = STATE_PRODUCT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // PRODUCT DATA
  always @(posedge clk) begin
    if (start) begin
      nibble_reg <= NIBBLE_FIRST;
      pass_reg <= 1'b0;
      accumulator_reg <= {COUNT_WIDTH{1'b0}};
      rule_bad_reg <= rule_bad;
    end else if (state_reg == STATE_PRODUCT) begin
      nibble_reg <= nibble_reg - 2'd1;
      if (last_digit) begin
        pass_reg <= 1'b1;
        accumulator_reg <= {COUNT_WIDTH{1'b0}};
        if (pass_reg) begin
          product_reg <= sum_saturated;
        end else begin
          tiles_reg <= sum_saturated;
        end
      end else begin
        accumulator_reg <= sum_saturated;
      end
    end
  end

  // VERDICT
  wire final_bad = rule_bad_reg || (!mode && (product_reg > SHARED_LIMIT));
  wire histogram_private = (tiles_x == 1) && (tiles_y == 1) && (tile_bins <= PRIV_LIMIT);
  wire spectral_private = (product_reg <= PRIV_LIMIT);

  always @(posedge clk) begin
    if (state_reg == STATE_FINISH) begin
      bad_reg <= final_bad;
      private_reg <= !final_bad && (mode ? spectral_private : histogram_private);
      value_bins_reg <= final_bad ? {COUNT_WIDTH{1'b0}} : product_reg;
    end
  end

  assign done = (state_reg == STATE_DONE);
  assign bad = bad_reg;
  assign private_path = private_reg;
  assign value_bins = value_bins_reg;

endmodule
