// One lane of private bins: RAM, read-modify-write with forwarding, threshold flush.
`include "csw_defs.vh"

module csw_private_lane #(
    parameter PRIV_BINS = 256,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    parameter PRIV_THRESHOLD_LOG2 = `CSW_PRIV_THRESHOLD_LOG2,
    parameter WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH,
    parameter WORD_INDEX_WIDTH = $clog2(PRIV_BINS / 2)
) (
    input wire clk,
    input wire rst_n,

    // CLEAR AFTER RESET
    input wire                        init_valid,
    input wire [WORD_INDEX_WIDTH-1:0] init_word,

    // OP AT ISSUE
    input wire                        issue_pixel,
    input wire                        issue_flush,
    input wire [WORD_INDEX_WIDTH-1:0] issue_word,
    input wire                        issue_half,
    input wire [    WEIGHT_WIDTH-1:0] issue_weight,

    // WORD FLUSH VALUES AT STAGE 3
    output wire [PRIV_WIDTH-1:0] flush_low,
    output wire [PRIV_WIDTH-1:0] flush_high,

    // THRESHOLD FLUSH AT STAGE 5
    output wire                  out_crossed,
    output wire [PRIV_WIDTH-1:0] out_value
);

  localparam VALUE_WIDTH = PRIV_WIDTH;
  localparam WORDS = PRIV_BINS / 2;
  localparam RAM_WIDTH = 2 * VALUE_WIDTH;
  localparam THRESHOLD_BIT = PRIV_THRESHOLD_LOG2;
  localparam [VALUE_WIDTH-1:0] NEGATIVE_LIMIT = {VALUE_WIDTH{1'b1}} << THRESHOLD_BIT;  // -2^T

  // FORWARDING SOURCES, ONE-HOT
  localparam SOURCES = 4;
  localparam SOURCE_STAGE3 = 0;
  localparam SOURCE_STAGE4 = 1;
  localparam SOURCE_STAGE5 = 2;
  localparam SOURCE_RAM = 3;
  localparam [SOURCES-1:0] SELECT_ZERO = {SOURCES{1'b0}};
  localparam [SOURCES-1:0] SELECT_STAGE3 = 1 << SOURCE_STAGE3;
  localparam [SOURCES-1:0] SELECT_STAGE4 = 1 << SOURCE_STAGE4;
  localparam [SOURCES-1:0] SELECT_STAGE5 = 1 << SOURCE_STAGE5;
  localparam [SOURCES-1:0] SELECT_RAM = 1 << SOURCE_RAM;

  // STAGE REGISTERS
  reg                         pixel1_reg;
  reg                         flush1_reg;
  reg  [WORD_INDEX_WIDTH-1:0] word1_reg;
  reg                         half1_reg;
  reg  [    WEIGHT_WIDTH-1:0] weight1_reg;

  reg                         pixel2_reg;
  reg                         flush2_reg;
  reg  [WORD_INDEX_WIDTH-1:0] word2_reg;
  reg                         half2_reg;
  reg  [    WEIGHT_WIDTH-1:0] weight2_reg;

  reg                         pixel3_reg;
  reg                         flush3_reg;
  reg  [WORD_INDEX_WIDTH-1:0] word3_reg;
  reg                         half3_reg;
  reg  [     VALUE_WIDTH-1:0] value3_reg;  // value written
  reg                         crossed3_reg;
  reg  [     VALUE_WIDTH-1:0] crossed_value3_reg;
  reg  [     VALUE_WIDTH-1:0] flush_low3_reg;
  reg  [     VALUE_WIDTH-1:0] flush_high3_reg;

  reg                         pixel4_reg;
  reg                         flush4_reg;
  reg  [WORD_INDEX_WIDTH-1:0] word4_reg;
  reg                         half4_reg;
  reg  [     VALUE_WIDTH-1:0] value4_reg;
  reg                         crossed4_reg;
  reg  [     VALUE_WIDTH-1:0] crossed_value4_reg;

  reg  [     VALUE_WIDTH-1:0] value5_reg;
  reg                         crossed5_reg;
  reg  [     VALUE_WIDTH-1:0] crossed_value5_reg;

  // RAM
  wire [       RAM_WIDTH-1:0] read_data;
  wire                        write_enable;
  wire [WORD_INDEX_WIDTH-1:0] write_word;
  wire [       RAM_WIDTH-1:0] write_data;
  wire [       RAM_WIDTH-1:0] write_mask;

  // A pixel op writes only its own half, so a sibling op in flight on the
  // other half of the word keeps its count.
  assign write_enable = init_valid || pixel3_reg || flush3_reg;
  assign write_word = init_valid ? init_word : word3_reg;
  assign write_data = pixel3_reg ? {value3_reg, value3_reg} : {RAM_WIDTH{1'b0}};
  assign write_mask = (init_valid || flush3_reg) ? {RAM_WIDTH{1'b1}} :
      half3_reg ? {{VALUE_WIDTH{1'b1}}, {VALUE_WIDTH{1'b0}}} :
      {{VALUE_WIDTH{1'b0}}, {VALUE_WIDTH{1'b1}}};

  csw_ram_1r1w #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(WORDS)
  ) u_ram (
      .clk(clk),
      .rd_en(issue_pixel || issue_flush),
      .rd_addr(issue_word),
      .rd_data(read_data),
      .wr_en(write_enable),
      .wr_addr(write_word),
      .wr_data(write_data),
      .wr_mask(write_mask)
  );

  // FORWARDING SELECTS
  // Stages 3 to 5 hold every write that the RAM read of stage 2 missed. The
  // youngest write of a half wins, and a word flush wrote 0 to both halves.
  // The word compares are made a cycle early, against the ops at stages 2 to 4
  // that will stand at stages 3 to 5 beside it, so only registered selects sit
  // in front of the add.
  wire               word3_hit = word2_reg == word1_reg;
  wire               word4_hit = word3_reg == word1_reg;
  wire               word5_hit = word4_reg == word1_reg;
  reg  [SOURCES-1:0] low_select_next;
  reg  [SOURCES-1:0] high_select_next;
  reg  [SOURCES-1:0] low_select_reg;
  reg  [SOURCES-1:0] high_select_reg;

  always @(*) begin
    if (flush2_reg && word3_hit) begin
      low_select_next = SELECT_ZERO;
    end else if (pixel2_reg && word3_hit && !half2_reg) begin
      low_select_next = SELECT_STAGE3;
    end else if (flush3_reg && word4_hit) begin
      low_select_next = SELECT_ZERO;
    end else if (pixel3_reg && word4_hit && !half3_reg) begin
      low_select_next = SELECT_STAGE4;
    end else if (flush4_reg && word5_hit) begin
      low_select_next = SELECT_ZERO;
    end else if (pixel4_reg && word5_hit && !half4_reg) begin
      low_select_next = SELECT_STAGE5;
    end else begin
      low_select_next = SELECT_RAM;
    end
  end

  always @(*) begin
    if (flush2_reg && word3_hit) begin
      high_select_next = SELECT_ZERO;
    end else if (pixel2_reg && word3_hit && half2_reg) begin
      high_select_next = SELECT_STAGE3;
    end else if (flush3_reg && word4_hit) begin
      high_select_next = SELECT_ZERO;
    end else if (pixel3_reg && word4_hit && half3_reg) begin
      high_select_next = SELECT_STAGE4;
    end else if (flush4_reg && word5_hit) begin
      high_select_next = SELECT_ZERO;
    end else if (pixel4_reg && word5_hit && half4_reg) begin
      high_select_next = SELECT_STAGE5;
    end else begin
      high_select_next = SELECT_RAM;
    end
  end

  // FORWARDING AT STAGE 2
  wire [VALUE_WIDTH-1:0] current_low =
      ({VALUE_WIDTH{low_select_reg[SOURCE_STAGE3]}} & value3_reg) |
      ({VALUE_WIDTH{low_select_reg[SOURCE_STAGE4]}} & value4_reg) |
      ({VALUE_WIDTH{low_select_reg[SOURCE_STAGE5]}} & value5_reg) |
      ({VALUE_WIDTH{low_select_reg[SOURCE_RAM]}} & read_data[VALUE_WIDTH-1:0]);
  wire [VALUE_WIDTH-1:0] current_high =
      ({VALUE_WIDTH{high_select_reg[SOURCE_STAGE3]}} & value3_reg) |
      ({VALUE_WIDTH{high_select_reg[SOURCE_STAGE4]}} & value4_reg) |
      ({VALUE_WIDTH{high_select_reg[SOURCE_STAGE5]}} & value5_reg) |
      ({VALUE_WIDTH{high_select_reg[SOURCE_RAM]}} & read_data[RAM_WIDTH-1:VALUE_WIDTH]);

  wire [VALUE_WIDTH-1:0] current = half2_reg ? current_high : current_low;

  // ADD AND THRESHOLD
  // A stored value lies in (-2^T, 2^T) for T = PRIV_THRESHOLD_LOG2 and a weight
  // in [-2^T, 2^T), so the sum needs only T + 2 bits. It has reached 2^T in
  // magnitude when its top bit and bit T differ, or when it is exactly -2^T.
  // This holds for T <= PRIV_WIDTH - 2 and WEIGHT_WIDTH <= T + 1 (24, 22 and 17
  // at the defaults).
  wire [VALUE_WIDTH-1:0] weight = {
    {(VALUE_WIDTH - WEIGHT_WIDTH) {weight2_reg[WEIGHT_WIDTH-1]}}, weight2_reg
  };
  wire [VALUE_WIDTH-1:0] sum = current + weight;

  // The test for exactly -2^T reads the operands and not the sum, to keep it off the
  // add's carry chain. Two operands add up to a constant exactly when their XOR with the
  // constant equals the carries that the constant needs, shifted up by one.
  wire [VALUE_WIDTH-2:0] limit_carries = (current[VALUE_WIDTH-2:0] & weight[VALUE_WIDTH-2:0]) |
      ((current[VALUE_WIDTH-2:0] | weight[VALUE_WIDTH-2:0]) & ~NEGATIVE_LIMIT[VALUE_WIDTH-2:0]);
  wire at_negative_limit = (current ^ weight ^ NEGATIVE_LIMIT) == {limit_carries, 1'b0};
  wire crossed = (sum[VALUE_WIDTH-1] ^ sum[THRESHOLD_BIT]) || at_negative_limit;

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      pixel1_reg <= 1'b0;
      flush1_reg <= 1'b0;
      pixel2_reg <= 1'b0;
      flush2_reg <= 1'b0;
      pixel3_reg <= 1'b0;
      flush3_reg <= 1'b0;
      crossed3_reg <= 1'b0;
      pixel4_reg <= 1'b0;
      flush4_reg <= 1'b0;
      crossed4_reg <= 1'b0;
      crossed5_reg <= 1'b0;
      low_select_reg <= SELECT_RAM;
      high_select_reg <= SELECT_RAM;
    end else begin
      pixel1_reg <= issue_pixel;
      flush1_reg <= issue_flush;
      pixel2_reg <= pixel1_reg;
      flush2_reg <= flush1_reg;
      pixel3_reg <= pixel2_reg;
      flush3_reg <= flush2_reg;
      crossed3_reg <= pixel2_reg && crossed;
      pixel4_reg <= pixel3_reg;
      flush4_reg <= flush3_reg;
      crossed4_reg <= crossed3_reg;
      crossed5_reg <= crossed4_reg;
      low_select_reg <= low_select_next;
      high_select_reg <= high_select_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    word1_reg <= issue_word;
    half1_reg <= issue_half;
    weight1_reg <= issue_weight;
    word2_reg <= word1_reg;
    half2_reg <= half1_reg;
    weight2_reg <= weight1_reg;
    word3_reg <= word2_reg;
    half3_reg <= half2_reg;
    value3_reg <= crossed ? {VALUE_WIDTH{1'b0}} : sum;
    crossed_value3_reg <= sum;
    flush_low3_reg <= current_low;
    flush_high3_reg <= current_high;
    word4_reg <= word3_reg;
    half4_reg <= half3_reg;
    value4_reg <= value3_reg;
    crossed_value4_reg <= crossed_value3_reg;
    value5_reg <= value4_reg;
    crossed_value5_reg <= crossed_value4_reg;
  end

  assign flush_low   = flush_low3_reg;
  assign flush_high  = flush_high3_reg;
  assign out_crossed = crossed5_reg;
  assign out_value   = crossed_value5_reg;

endmodule
