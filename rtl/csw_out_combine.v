// Spectral combine step: twiddle products of the phase bins, summed per pair.
`include "csw_defs.vh"

module csw_out_combine #(
    parameter WORDS_PER_BEAT = 4
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire [                   WORDS_PER_BEAT*10-1:0] rom_index,    // one cycle ahead
    input  wire                                            beat_valid,
    input  wire [       WORDS_PER_BEAT*`CSW_BIN_WIDTH-1:0] beat_data,
    input  wire [                      WORDS_PER_BEAT-1:0] word_valid,
    input  wire [                      WORDS_PER_BEAT-1:0] word_second,
    input  wire                                            first_ends,
    input  wire                                            second_ends,
    input  wire                                            fresh,
    input  wire [                                     2:0] pair,
    output wire [2*`CSW_MAX_PAIRS*`CSW_SPECTRUM_WIDTH-1:0] spectrum,
    output wire                                            busy
);

  localparam Y_WIDTH = `CSW_Y_WIDTH;
  localparam TWIDDLE_WIDTH = `CSW_TWIDDLE_WIDTH;
  localparam LOW_WIDTH = 15;
  localparam HIGH_WIDTH = Y_WIDTH - LOW_WIDTH;
  localparam HIGH_PRODUCT_WIDTH = HIGH_WIDTH + TWIDDLE_WIDTH;
  localparam LOW_PRODUCT_WIDTH = LOW_WIDTH + 1 + TWIDDLE_WIDTH;
  localparam PRODUCT_WIDTH = Y_WIDTH + TWIDDLE_WIDTH;
  localparam HALF_WIDTH = PRODUCT_WIDTH + 2;
  localparam TOTAL_WIDTH = HALF_WIDTH + 1;
  localparam ACC_WIDTH = PRODUCT_WIDTH + 5;
  localparam ROUND_SHIFT = `CSW_TWIDDLE_FRACTION - `CSW_SPECTRUM_FRACTION;
  localparam SPECTRUM_WIDTH = `CSW_SPECTRUM_WIDTH;
  localparam OUTPUTS = 2 * `CSW_MAX_PAIRS;
  localparam [ACC_WIDTH-1:0] ROUND = {
    {(ACC_WIDTH - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}
  };
  localparam HALF_SPLIT = (WORDS_PER_BEAT > 1) ? WORDS_PER_BEAT / 2 : 1;

  // STAGE CONTROL
  reg [5:1] stage_valid_reg;
  reg [WORDS_PER_BEAT-1:0] word_low_reg[1:3];  // word counts in the current pair
  reg [WORDS_PER_BEAT-1:0] word_high_reg[1:3];  // word counts in the next pair
  reg [5:1] first_ends_reg;
  reg [5:1] second_ends_reg;
  reg [5:1] fresh_reg;
  reg [2:0] pair_reg[1:5];

  // TWIDDLES
  wire [TWIDDLE_WIDTH-1:0] cosine[0:WORDS_PER_BEAT-1];
  wire [TWIDDLE_WIDTH-1:0] sine[0:WORDS_PER_BEAT-1];

  genvar word;
  generate
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin : g_rom
      csw_twiddle_rom u_rom (
          .clk(clk),
          .index(rom_index[word*10+:10]),
          .cosine(cosine[word]),
          .sine(sine[word])
      );
    end
  endgenerate

  // CONTROL PIPELINE
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 5'b0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[4:1], beat_valid};
    end
  end

  always @(posedge clk) begin
    word_low_reg[1] <= beat_valid ? (word_valid & ~word_second) : {WORDS_PER_BEAT{1'b0}};
    word_high_reg[1] <= beat_valid ? (word_valid & word_second) : {WORDS_PER_BEAT{1'b0}};
    first_ends_reg[1] <= first_ends;
    second_ends_reg[1] <= second_ends;
    fresh_reg[1] <= fresh;
    pair_reg[1] <= pair;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      first_ends_reg[stage] <= first_ends_reg[stage-1];
      second_ends_reg[stage] <= second_ends_reg[stage-1];
      fresh_reg[stage] <= fresh_reg[stage-1];
      pair_reg[stage] <= pair_reg[stage-1];
    end
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      word_low_reg[stage]  <= word_low_reg[stage-1];
      word_high_reg[stage] <= word_high_reg[stage-1];
    end
  end

  // STAGE 1, OPERANDS
  reg [Y_WIDTH-1:0] y_reg[0:WORDS_PER_BEAT-1];
  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      y_reg[lane] <= beat_data[lane*`CSW_BIN_WIDTH+:Y_WIDTH];
    end
  end

  // STAGES 2 AND 3, PRODUCTS
  // Each 29x19 multiply is split at bit 15 of Y into two partial products
  // that are added in the next stage, to fit the clock.
  reg signed [HIGH_PRODUCT_WIDTH-1:0] cosine_high_reg[0:WORDS_PER_BEAT-1];
  reg signed [ LOW_PRODUCT_WIDTH-1:0] cosine_low_reg [0:WORDS_PER_BEAT-1];
  reg signed [HIGH_PRODUCT_WIDTH-1:0] sine_high_reg  [0:WORDS_PER_BEAT-1];
  reg signed [ LOW_PRODUCT_WIDTH-1:0] sine_low_reg   [0:WORDS_PER_BEAT-1];
  reg signed [     PRODUCT_WIDTH-1:0] real_term_reg  [0:WORDS_PER_BEAT-1];
  reg signed [     PRODUCT_WIDTH-1:0] imag_term_reg  [0:WORDS_PER_BEAT-1];

  always @(posedge clk) begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      cosine_high_reg[lane] <= $signed(y_reg[lane][Y_WIDTH-1:LOW_WIDTH]) * $signed(cosine[lane]);
      cosine_low_reg[lane] <= $signed({1'b0, y_reg[lane][LOW_WIDTH-1:0]}) * $signed(cosine[lane]);
      sine_high_reg[lane] <= $signed(y_reg[lane][Y_WIDTH-1:LOW_WIDTH]) * $signed(sine[lane]);
      sine_low_reg[lane] <= $signed({1'b0, y_reg[lane][LOW_WIDTH-1:0]}) * $signed(sine[lane]);
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      real_term_reg[lane] <= {cosine_high_reg[lane], {LOW_WIDTH{1'b0}}} +
          {{(PRODUCT_WIDTH - LOW_PRODUCT_WIDTH) {cosine_low_reg[lane][LOW_PRODUCT_WIDTH-1]}},
           cosine_low_reg[lane]};
      imag_term_reg[lane] <= {sine_high_reg[lane], {LOW_WIDTH{1'b0}}} +
          {{(PRODUCT_WIDTH - LOW_PRODUCT_WIDTH) {sine_low_reg[lane][LOW_PRODUCT_WIDTH-1]}},
           sine_low_reg[lane]};
    end
  end

  // STAGE 4, HALF SUMS
  reg signed [HALF_WIDTH-1:0] real_low_next[0:1];
  reg signed [HALF_WIDTH-1:0] real_high_next[0:1];
  reg signed [HALF_WIDTH-1:0] imag_low_next[0:1];
  reg signed [HALF_WIDTH-1:0] imag_high_next[0:1];
  reg signed [HALF_WIDTH-1:0] real_low_reg[0:1];
  reg signed [HALF_WIDTH-1:0] real_high_reg[0:1];
  reg signed [HALF_WIDTH-1:0] imag_low_reg[0:1];
  reg signed [HALF_WIDTH-1:0] imag_high_reg[0:1];
  integer half;

  always @* begin
    for (half = 0; half < 2; half = half + 1) begin
      real_low_next[half]  = {HALF_WIDTH{1'b0}};
      real_high_next[half] = {HALF_WIDTH{1'b0}};
      imag_low_next[half]  = {HALF_WIDTH{1'b0}};
      imag_high_next[half] = {HALF_WIDTH{1'b0}};
    end
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      if (word_low_reg[3][lane] && lane < HALF_SPLIT) begin
        real_low_next[0] = real_low_next[0] + {{2{real_term_reg[lane][PRODUCT_WIDTH-1]}}, real_term_reg[lane]};
        imag_low_next[0] = imag_low_next[0] + {{2{imag_term_reg[lane][PRODUCT_WIDTH-1]}}, imag_term_reg[lane]};
      end
      if (word_low_reg[3][lane] && lane >= HALF_SPLIT) begin
        real_low_next[1] = real_low_next[1] + {{2{real_term_reg[lane][PRODUCT_WIDTH-1]}}, real_term_reg[lane]};
        imag_low_next[1] = imag_low_next[1] + {{2{imag_term_reg[lane][PRODUCT_WIDTH-1]}}, imag_term_reg[lane]};
      end
      if (word_high_reg[3][lane] && lane < HALF_SPLIT) begin
        real_high_next[0] = real_high_next[0] + {{2{real_term_reg[lane][PRODUCT_WIDTH-1]}}, real_term_reg[lane]};
        imag_high_next[0] = imag_high_next[0] + {{2{imag_term_reg[lane][PRODUCT_WIDTH-1]}}, imag_term_reg[lane]};
      end
      if (word_high_reg[3][lane] && lane >= HALF_SPLIT) begin
        real_high_next[1] = real_high_next[1] + {{2{real_term_reg[lane][PRODUCT_WIDTH-1]}}, real_term_reg[lane]};
        imag_high_next[1] = imag_high_next[1] + {{2{imag_term_reg[lane][PRODUCT_WIDTH-1]}}, imag_term_reg[lane]};
      end
    end
  end

  always @(posedge clk) begin
    for (half = 0; half < 2; half = half + 1) begin
      real_low_reg[half]  <= real_low_next[half];
      real_high_reg[half] <= real_high_next[half];
      imag_low_reg[half]  <= imag_low_next[half];
      imag_high_reg[half] <= imag_high_next[half];
    end
  end

  // STAGE 5, BEAT SUMS
  reg signed [TOTAL_WIDTH-1:0] real_low_sum_reg;
  reg signed [TOTAL_WIDTH-1:0] real_high_sum_reg;
  reg signed [TOTAL_WIDTH-1:0] imag_low_sum_reg;
  reg signed [TOTAL_WIDTH-1:0] imag_high_sum_reg;

  always @(posedge clk) begin
    real_low_sum_reg  <= {real_low_reg[0][HALF_WIDTH-1], real_low_reg[0]} +
        {real_low_reg[1][HALF_WIDTH-1], real_low_reg[1]};
    real_high_sum_reg <= {real_high_reg[0][HALF_WIDTH-1], real_high_reg[0]} +
        {real_high_reg[1][HALF_WIDTH-1], real_high_reg[1]};
    imag_low_sum_reg  <= {imag_low_reg[0][HALF_WIDTH-1], imag_low_reg[0]} +
        {imag_low_reg[1][HALF_WIDTH-1], imag_low_reg[1]};
    imag_high_sum_reg <= {imag_high_reg[0][HALF_WIDTH-1], imag_high_reg[0]} +
        {imag_high_reg[1][HALF_WIDTH-1], imag_high_reg[1]};
  end

  // STAGE 6, PAIR ACCUMULATE
  // The accumulators start at the rounding constant, so an output is a plain
  // arithmetic shift of the final sum. IM is accumulated negated.
  reg signed [ACC_WIDTH-1:0] real_acc_reg;
  reg signed [ACC_WIDTH-1:0] imag_acc_reg;
  reg signed [ACC_WIDTH-1:0] real_base;
  reg signed [ACC_WIDTH-1:0] imag_base;
  reg signed [ACC_WIDTH-1:0] real_first;
  reg signed [ACC_WIDTH-1:0] imag_first;
  reg signed [ACC_WIDTH-1:0] real_second;
  reg signed [ACC_WIDTH-1:0] imag_second;

  always @* begin
    real_base = fresh_reg[5] ? $signed(ROUND) : real_acc_reg;
    imag_base = fresh_reg[5] ? $signed(ROUND) : imag_acc_reg;
    real_first  = real_base + {{(ACC_WIDTH - TOTAL_WIDTH) {real_low_sum_reg[TOTAL_WIDTH-1]}}, real_low_sum_reg};
    imag_first  = imag_base - {{(ACC_WIDTH - TOTAL_WIDTH) {imag_low_sum_reg[TOTAL_WIDTH-1]}}, imag_low_sum_reg};
    real_second = $signed(ROUND) +
        {{(ACC_WIDTH - TOTAL_WIDTH) {real_high_sum_reg[TOTAL_WIDTH-1]}}, real_high_sum_reg};
    imag_second = $signed(ROUND) -
        {{(ACC_WIDTH - TOTAL_WIDTH) {imag_high_sum_reg[TOTAL_WIDTH-1]}}, imag_high_sum_reg};
  end

  always @(posedge clk) begin
    if (stage_valid_reg[5]) begin
      if (!first_ends_reg[5]) begin
        real_acc_reg <= real_first;
        imag_acc_reg <= imag_first;
      end else if (second_ends_reg[5]) begin
        real_acc_reg <= $signed(ROUND);
        imag_acc_reg <= $signed(ROUND);
      end else begin
        real_acc_reg <= real_second;
        imag_acc_reg <= imag_second;
      end
    end
  end

  // SPECTRUM WORDS
  reg [SPECTRUM_WIDTH-1:0] spectrum_reg[0:OUTPUTS-1];
  wire [2:0] next_pair = pair_reg[5] + 3'd1;

  always @(posedge clk) begin
    if (stage_valid_reg[5] && first_ends_reg[5]) begin
      spectrum_reg[{pair_reg[5], 1'b0}] <= real_first[ROUND_SHIFT+:SPECTRUM_WIDTH];
      spectrum_reg[{pair_reg[5], 1'b1}] <= imag_first[ROUND_SHIFT+:SPECTRUM_WIDTH];
    end
    if (stage_valid_reg[5] && first_ends_reg[5] && second_ends_reg[5]) begin
      spectrum_reg[{next_pair, 1'b0}] <= real_second[ROUND_SHIFT+:SPECTRUM_WIDTH];
      spectrum_reg[{next_pair, 1'b1}] <= imag_second[ROUND_SHIFT+:SPECTRUM_WIDTH];
    end
  end

  genvar output_index;
  generate
    for (
        output_index = 0; output_index < OUTPUTS; output_index = output_index + 1
    ) begin : g_spectrum
      assign spectrum[output_index*SPECTRUM_WIDTH+:SPECTRUM_WIDTH] = spectrum_reg[output_index];
    end
  endgenerate

  assign busy = |stage_valid_reg;

endmodule
