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
  localparam PRODUCT_WIDTH = Y_WIDTH + TWIDDLE_WIDTH;
  localparam ACC_WIDTH = PRODUCT_WIDTH + 5;
  localparam ROUND_SHIFT = `CSW_TWIDDLE_FRACTION - `CSW_SPECTRUM_FRACTION;
  localparam SPECTRUM_WIDTH = `CSW_SPECTRUM_WIDTH;
  localparam OUTPUTS = 2 * `CSW_MAX_PAIRS;
  localparam [ACC_WIDTH-1:0] ROUND = {
    {(ACC_WIDTH - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}
  };
  localparam REAL_ROWS = TWIDDLE_WIDTH + 1;  // one row per twiddle bit, constant
  localparam IMAG_ROWS = TWIDDLE_WIDTH + 2;  // and Y itself
  localparam [ACC_WIDTH-1:0] ROW_SIGNS = {
    {(ACC_WIDTH - TWIDDLE_WIDTH - Y_WIDTH + 1) {1'b0}},
    {TWIDDLE_WIDTH{1'b1}},
    {(Y_WIDTH - 1) {1'b0}}
  };
  localparam [ACC_WIDTH-1:0] Y_SIGN = {
    {(ACC_WIDTH - Y_WIDTH) {1'b0}}, 1'b1, {(Y_WIDTH - 1) {1'b0}}
  };
  localparam [ACC_WIDTH-1:0] REAL_CONSTANT = -ROW_SIGNS;
  localparam [ACC_WIDTH-1:0] IMAG_CONSTANT = -(ROW_SIGNS + Y_SIGN);
  localparam GROUP_ROWS = 2 * WORDS_PER_BEAT;
  localparam LOW_WIDTH = 27;  // final add, low part
  localparam HIGH_WIDTH = ACC_WIDTH - LOW_WIDTH;

  // STAGE CONTROL
  reg [5:1] stage_valid_reg;
  reg [WORDS_PER_BEAT-1:0] word_low_reg[1:2];  // word counts in the current pair
  reg [WORDS_PER_BEAT-1:0] word_high_reg[1:2];  // word counts in the next pair
  reg [5:1] first_ends_reg;
  reg [5:1] second_ends_reg;
  reg [3:1] fresh_reg;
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
    word_low_reg[2] <= word_low_reg[1];
    word_high_reg[2] <= word_high_reg[1];
    first_ends_reg[1] <= first_ends;
    second_ends_reg[1] <= second_ends;
    fresh_reg[1] <= fresh;
    pair_reg[1] <= pair;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      first_ends_reg[stage] <= first_ends_reg[stage-1];
      second_ends_reg[stage] <= second_ends_reg[stage-1];
      pair_reg[stage] <= pair_reg[stage-1];
    end
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      fresh_reg[stage] <= fresh_reg[stage-1];
    end
  end

  // STAGE 1, OPERANDS
  // Y is held once per multiplier to halve the fan-out of its bits.
  reg [Y_WIDTH-1:0] y_cosine_reg[0:WORDS_PER_BEAT-1];
  reg [Y_WIDTH-1:0] y_sine_reg[0:WORDS_PER_BEAT-1];
  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      y_cosine_reg[lane] <= beat_data[lane*`CSW_BIN_WIDTH+:Y_WIDTH];
      y_sine_reg[lane]   <= beat_data[lane*`CSW_BIN_WIDTH+:Y_WIDTH];
    end
  end

  // STAGE 2, PRODUCTS IN CARRY-SAVE FORM
  // Synthesis builds a multiplier with a ripple adder at its end, so the
  // partial products are summed here by a compressor tree and the carry is
  // resolved only after the pair sums. Every sum is taken modulo
  // 2^ACC_WIDTH, which holds every true value. The imaginary part is formed
  // negated as Y * ~S + Y, so that the accumulators only ever add.
  //
  // A row is not sign-extended. Its sign bit is inverted and 2^28 of the
  // row's weight is taken off in one constant row, which keeps the fan-out
  // of the sign of Y to one gate a row. The twiddle sign bit weighs -2^18,
  // so its row is ~Y << 18 with a correction of 2^18, which fits in the
  // zero low bits of the constant.
  wire [ACC_WIDTH-1:0] real_save [0:WORDS_PER_BEAT-1];
  wire [ACC_WIDTH-1:0] real_carry[0:WORDS_PER_BEAT-1];
  wire [ACC_WIDTH-1:0] imag_save [0:WORDS_PER_BEAT-1];
  wire [ACC_WIDTH-1:0] imag_carry[0:WORDS_PER_BEAT-1];

  genvar bit_index;
  generate
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin : g_product
      wire [TWIDDLE_WIDTH-1:0] sine_inverted = ~sine[word];
      wire [REAL_ROWS*ACC_WIDTH-1:0] real_rows;
      wire [IMAG_ROWS*ACC_WIDTH-1:0] imag_rows;

      for (bit_index = 0; bit_index < TWIDDLE_WIDTH; bit_index = bit_index + 1) begin : g_row
        wire [Y_WIDTH-1:0] real_part;
        wire [Y_WIDTH-1:0] imag_part;

        if (bit_index < TWIDDLE_WIDTH - 1) begin : g_plain
          assign real_part = cosine[word][bit_index] ? y_cosine_reg[word] : {Y_WIDTH{1'b0}};
          assign imag_part = sine_inverted[bit_index] ? y_sine_reg[word] : {Y_WIDTH{1'b0}};
        end else begin : g_sign
          assign real_part = cosine[word][bit_index] ? ~y_cosine_reg[word] : {Y_WIDTH{1'b0}};
          assign imag_part = sine_inverted[bit_index] ? ~y_sine_reg[word] : {Y_WIDTH{1'b0}};
        end

        assign real_rows[bit_index*ACC_WIDTH+:ACC_WIDTH] = {
          {(ACC_WIDTH - Y_WIDTH) {1'b0}}, ~real_part[Y_WIDTH-1], real_part[Y_WIDTH-2:0]
        } << bit_index;
        assign imag_rows[bit_index*ACC_WIDTH+:ACC_WIDTH] = {
          {(ACC_WIDTH - Y_WIDTH) {1'b0}}, ~imag_part[Y_WIDTH-1], imag_part[Y_WIDTH-2:0]
        } << bit_index;
      end

      assign real_rows[TWIDDLE_WIDTH*ACC_WIDTH+:ACC_WIDTH] = REAL_CONSTANT | ({
        {(ACC_WIDTH - 1) {1'b0}}, cosine[word][TWIDDLE_WIDTH-1]
      } << (TWIDDLE_WIDTH - 1));
      assign imag_rows[TWIDDLE_WIDTH*ACC_WIDTH+:ACC_WIDTH] = IMAG_CONSTANT | ({
        {(ACC_WIDTH - 1) {1'b0}}, sine_inverted[TWIDDLE_WIDTH-1]
      } << (TWIDDLE_WIDTH - 1));
      assign imag_rows[(TWIDDLE_WIDTH+1)*ACC_WIDTH+:ACC_WIDTH] = {
        {(ACC_WIDTH - Y_WIDTH) {1'b0}}, ~y_sine_reg[word][Y_WIDTH-1], y_sine_reg[word][Y_WIDTH-2:0]
      };

      csw_out_csa #(
          .WIDTH(ACC_WIDTH),
          .ROWS (REAL_ROWS)
      ) u_real (
          .rows (real_rows),
          .save (real_save[word]),
          .carry(real_carry[word])
      );

      csw_out_csa #(
          .WIDTH(ACC_WIDTH),
          .ROWS (IMAG_ROWS)
      ) u_imag (
          .rows (imag_rows),
          .save (imag_save[word]),
          .carry(imag_carry[word])
      );
    end
  endgenerate

  reg [ACC_WIDTH-1:0] real_save_reg [0:WORDS_PER_BEAT-1];
  reg [ACC_WIDTH-1:0] real_carry_reg[0:WORDS_PER_BEAT-1];
  reg [ACC_WIDTH-1:0] imag_save_reg [0:WORDS_PER_BEAT-1];
  reg [ACC_WIDTH-1:0] imag_carry_reg[0:WORDS_PER_BEAT-1];

  always @(posedge clk) begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      real_save_reg[lane]  <= real_save[lane];
      real_carry_reg[lane] <= real_carry[lane];
      imag_save_reg[lane]  <= imag_save[lane];
      imag_carry_reg[lane] <= imag_carry[lane];
    end
  end

  // STAGE 3, BEAT SUMS
  // Words of the current pair and of the next pair are summed apart.
  reg [GROUP_ROWS*ACC_WIDTH-1:0] real_low_rows;
  reg [GROUP_ROWS*ACC_WIDTH-1:0] real_high_rows;
  reg [GROUP_ROWS*ACC_WIDTH-1:0] imag_low_rows;
  reg [GROUP_ROWS*ACC_WIDTH-1:0] imag_high_rows;

  always @* begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      real_low_rows[2*lane*ACC_WIDTH+:ACC_WIDTH] =
          word_low_reg[2][lane] ? real_save_reg[lane] : {ACC_WIDTH{1'b0}};
      real_low_rows[(2*lane+1)*ACC_WIDTH+:ACC_WIDTH] =
          word_low_reg[2][lane] ? real_carry_reg[lane] : {ACC_WIDTH{1'b0}};
      imag_low_rows[2*lane*ACC_WIDTH+:ACC_WIDTH] =
          word_low_reg[2][lane] ? imag_save_reg[lane] : {ACC_WIDTH{1'b0}};
      imag_low_rows[(2*lane+1)*ACC_WIDTH+:ACC_WIDTH] =
          word_low_reg[2][lane] ? imag_carry_reg[lane] : {ACC_WIDTH{1'b0}};
      real_high_rows[2*lane*ACC_WIDTH+:ACC_WIDTH] =
          word_high_reg[2][lane] ? real_save_reg[lane] : {ACC_WIDTH{1'b0}};
      real_high_rows[(2*lane+1)*ACC_WIDTH+:ACC_WIDTH] =
          word_high_reg[2][lane] ? real_carry_reg[lane] : {ACC_WIDTH{1'b0}};
      imag_high_rows[2*lane*ACC_WIDTH+:ACC_WIDTH] =
          word_high_reg[2][lane] ? imag_save_reg[lane] : {ACC_WIDTH{1'b0}};
      imag_high_rows[(2*lane+1)*ACC_WIDTH+:ACC_WIDTH] =
          word_high_reg[2][lane] ? imag_carry_reg[lane] : {ACC_WIDTH{1'b0}};
    end
  end

  wire [ACC_WIDTH-1:0] real_low_save;
  wire [ACC_WIDTH-1:0] real_low_carry;
  wire [ACC_WIDTH-1:0] real_high_save;
  wire [ACC_WIDTH-1:0] real_high_carry;
  wire [ACC_WIDTH-1:0] imag_low_save;
  wire [ACC_WIDTH-1:0] imag_low_carry;
  wire [ACC_WIDTH-1:0] imag_high_save;
  wire [ACC_WIDTH-1:0] imag_high_carry;

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (GROUP_ROWS)
  ) u_real_low (
      .rows (real_low_rows),
      .save (real_low_save),
      .carry(real_low_carry)
  );

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (GROUP_ROWS)
  ) u_real_high (
      .rows (real_high_rows),
      .save (real_high_save),
      .carry(real_high_carry)
  );

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (GROUP_ROWS)
  ) u_imag_low (
      .rows (imag_low_rows),
      .save (imag_low_save),
      .carry(imag_low_carry)
  );

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (GROUP_ROWS)
  ) u_imag_high (
      .rows (imag_high_rows),
      .save (imag_high_save),
      .carry(imag_high_carry)
  );

  reg [ACC_WIDTH-1:0] real_low_save_reg;
  reg [ACC_WIDTH-1:0] real_low_carry_reg;
  reg [ACC_WIDTH-1:0] real_high_save_reg;
  reg [ACC_WIDTH-1:0] real_high_carry_reg;
  reg [ACC_WIDTH-1:0] imag_low_save_reg;
  reg [ACC_WIDTH-1:0] imag_low_carry_reg;
  reg [ACC_WIDTH-1:0] imag_high_save_reg;
  reg [ACC_WIDTH-1:0] imag_high_carry_reg;

  always @(posedge clk) begin
    real_low_save_reg   <= real_low_save;
    real_low_carry_reg  <= real_low_carry;
    real_high_save_reg  <= real_high_save;
    real_high_carry_reg <= real_high_carry;
    imag_low_save_reg   <= imag_low_save;
    imag_low_carry_reg  <= imag_low_carry;
    imag_high_save_reg  <= imag_high_save;
    imag_high_carry_reg <= imag_high_carry;
  end

  // STAGE 4, PAIR ACCUMULATE
  // The accumulators stay in carry-save form, so the loop holds no carry
  // chain. They start at the rounding constant, so an output is a plain
  // shift of the final sum. The first value ends the current pair and the
  // second value is the next pair's start, or its whole sum.
  reg  [ACC_WIDTH-1:0] real_acc_save_reg;
  reg  [ACC_WIDTH-1:0] real_acc_carry_reg;
  reg  [ACC_WIDTH-1:0] imag_acc_save_reg;
  reg  [ACC_WIDTH-1:0] imag_acc_carry_reg;
  wire [ACC_WIDTH-1:0] real_base_save = fresh_reg[3] ? ROUND : real_acc_save_reg;
  wire [ACC_WIDTH-1:0] real_base_carry = fresh_reg[3] ? {ACC_WIDTH{1'b0}} : real_acc_carry_reg;
  wire [ACC_WIDTH-1:0] imag_base_save = fresh_reg[3] ? ROUND : imag_acc_save_reg;
  wire [ACC_WIDTH-1:0] imag_base_carry = fresh_reg[3] ? {ACC_WIDTH{1'b0}} : imag_acc_carry_reg;
  wire [ACC_WIDTH-1:0] real_first_save;
  wire [ACC_WIDTH-1:0] real_first_carry;
  wire [ACC_WIDTH-1:0] imag_first_save;
  wire [ACC_WIDTH-1:0] imag_first_carry;
  wire [ACC_WIDTH-1:0] real_second_save;
  wire [ACC_WIDTH-1:0] real_second_carry;
  wire [ACC_WIDTH-1:0] imag_second_save;
  wire [ACC_WIDTH-1:0] imag_second_carry;

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (4)
  ) u_real_first (
      .rows ({real_base_save, real_base_carry, real_low_save_reg, real_low_carry_reg}),
      .save (real_first_save),
      .carry(real_first_carry)
  );

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (4)
  ) u_imag_first (
      .rows ({imag_base_save, imag_base_carry, imag_low_save_reg, imag_low_carry_reg}),
      .save (imag_first_save),
      .carry(imag_first_carry)
  );

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (3)
  ) u_real_second (
      .rows ({ROUND, real_high_save_reg, real_high_carry_reg}),
      .save (real_second_save),
      .carry(real_second_carry)
  );

  csw_out_csa #(
      .WIDTH(ACC_WIDTH),
      .ROWS (3)
  ) u_imag_second (
      .rows ({ROUND, imag_high_save_reg, imag_high_carry_reg}),
      .save (imag_second_save),
      .carry(imag_second_carry)
  );

  always @(posedge clk) begin
    if (stage_valid_reg[3]) begin
      if (!first_ends_reg[3]) begin
        real_acc_save_reg  <= real_first_save;
        real_acc_carry_reg <= real_first_carry;
        imag_acc_save_reg  <= imag_first_save;
        imag_acc_carry_reg <= imag_first_carry;
      end else if (second_ends_reg[3]) begin
        real_acc_save_reg  <= ROUND;
        real_acc_carry_reg <= {ACC_WIDTH{1'b0}};
        imag_acc_save_reg  <= ROUND;
        imag_acc_carry_reg <= {ACC_WIDTH{1'b0}};
      end else begin
        real_acc_save_reg  <= real_second_save;
        real_acc_carry_reg <= real_second_carry;
        imag_acc_save_reg  <= imag_second_save;
        imag_acc_carry_reg <= imag_second_carry;
      end
    end
  end

  reg [ACC_WIDTH-1:0] real_first_save_reg;
  reg [ACC_WIDTH-1:0] real_first_carry_reg;
  reg [ACC_WIDTH-1:0] imag_first_save_reg;
  reg [ACC_WIDTH-1:0] imag_first_carry_reg;
  reg [ACC_WIDTH-1:0] real_second_save_reg;
  reg [ACC_WIDTH-1:0] real_second_carry_reg;
  reg [ACC_WIDTH-1:0] imag_second_save_reg;
  reg [ACC_WIDTH-1:0] imag_second_carry_reg;

  always @(posedge clk) begin
    real_first_save_reg   <= real_first_save;
    real_first_carry_reg  <= real_first_carry;
    imag_first_save_reg   <= imag_first_save;
    imag_first_carry_reg  <= imag_first_carry;
    real_second_save_reg  <= real_second_save;
    real_second_carry_reg <= real_second_carry;
    imag_second_save_reg  <= imag_second_save;
    imag_second_carry_reg <= imag_second_carry;
  end

  // STAGE 5, FINAL ADD, LOW PART
  // Only the carry and the bits from ROUND_SHIFT up are kept.
  wire [LOW_WIDTH:0] real_first_low = {1'b0, real_first_save_reg[LOW_WIDTH-1:0]} +
      {1'b0, real_first_carry_reg[LOW_WIDTH-1:0]};
  wire [LOW_WIDTH:0] imag_first_low = {1'b0, imag_first_save_reg[LOW_WIDTH-1:0]} +
      {1'b0, imag_first_carry_reg[LOW_WIDTH-1:0]};
  wire [LOW_WIDTH:0] real_second_low = {1'b0, real_second_save_reg[LOW_WIDTH-1:0]} +
      {1'b0, real_second_carry_reg[LOW_WIDTH-1:0]};
  wire [LOW_WIDTH:0] imag_second_low = {1'b0, imag_second_save_reg[LOW_WIDTH-1:0]} +
      {1'b0, imag_second_carry_reg[LOW_WIDTH-1:0]};
  reg [LOW_WIDTH:ROUND_SHIFT] real_first_low_reg;
  reg [LOW_WIDTH:ROUND_SHIFT] imag_first_low_reg;
  reg [LOW_WIDTH:ROUND_SHIFT] real_second_low_reg;
  reg [LOW_WIDTH:ROUND_SHIFT] imag_second_low_reg;
  reg [HIGH_WIDTH-1:0] real_first_high_save_reg;
  reg [HIGH_WIDTH-1:0] real_first_high_carry_reg;
  reg [HIGH_WIDTH-1:0] imag_first_high_save_reg;
  reg [HIGH_WIDTH-1:0] imag_first_high_carry_reg;
  reg [HIGH_WIDTH-1:0] real_second_high_save_reg;
  reg [HIGH_WIDTH-1:0] real_second_high_carry_reg;
  reg [HIGH_WIDTH-1:0] imag_second_high_save_reg;
  reg [HIGH_WIDTH-1:0] imag_second_high_carry_reg;

  always @(posedge clk) begin
    real_first_low_reg         <= real_first_low[LOW_WIDTH:ROUND_SHIFT];
    imag_first_low_reg         <= imag_first_low[LOW_WIDTH:ROUND_SHIFT];
    real_second_low_reg        <= real_second_low[LOW_WIDTH:ROUND_SHIFT];
    imag_second_low_reg        <= imag_second_low[LOW_WIDTH:ROUND_SHIFT];
    real_first_high_save_reg   <= real_first_save_reg[ACC_WIDTH-1:LOW_WIDTH];
    real_first_high_carry_reg  <= real_first_carry_reg[ACC_WIDTH-1:LOW_WIDTH];
    imag_first_high_save_reg   <= imag_first_save_reg[ACC_WIDTH-1:LOW_WIDTH];
    imag_first_high_carry_reg  <= imag_first_carry_reg[ACC_WIDTH-1:LOW_WIDTH];
    real_second_high_save_reg  <= real_second_save_reg[ACC_WIDTH-1:LOW_WIDTH];
    real_second_high_carry_reg <= real_second_carry_reg[ACC_WIDTH-1:LOW_WIDTH];
    imag_second_high_save_reg  <= imag_second_save_reg[ACC_WIDTH-1:LOW_WIDTH];
    imag_second_high_carry_reg <= imag_second_carry_reg[ACC_WIDTH-1:LOW_WIDTH];
  end

  // STAGE 6, FINAL ADD, HIGH PART
  wire [HIGH_WIDTH-1:0] real_first_high = real_first_high_save_reg + real_first_high_carry_reg +
      {{(HIGH_WIDTH - 1) {1'b0}}, real_first_low_reg[LOW_WIDTH]};
  wire [HIGH_WIDTH-1:0] imag_first_high = imag_first_high_save_reg + imag_first_high_carry_reg +
      {{(HIGH_WIDTH - 1) {1'b0}}, imag_first_low_reg[LOW_WIDTH]};
  wire [HIGH_WIDTH-1:0] real_second_high = real_second_high_save_reg + real_second_high_carry_reg +
      {{(HIGH_WIDTH - 1) {1'b0}}, real_second_low_reg[LOW_WIDTH]};
  wire [HIGH_WIDTH-1:0] imag_second_high = imag_second_high_save_reg + imag_second_high_carry_reg +
      {{(HIGH_WIDTH - 1) {1'b0}}, imag_second_low_reg[LOW_WIDTH]};
  wire [ACC_WIDTH-1:ROUND_SHIFT] real_first = {
    real_first_high, real_first_low_reg[LOW_WIDTH-1:ROUND_SHIFT]
  };
  wire [ACC_WIDTH-1:ROUND_SHIFT] imag_first = {
    imag_first_high, imag_first_low_reg[LOW_WIDTH-1:ROUND_SHIFT]
  };
  wire [ACC_WIDTH-1:ROUND_SHIFT] real_second = {
    real_second_high, real_second_low_reg[LOW_WIDTH-1:ROUND_SHIFT]
  };
  wire [ACC_WIDTH-1:ROUND_SHIFT] imag_second = {
    imag_second_high, imag_second_low_reg[LOW_WIDTH-1:ROUND_SHIFT]
  };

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

  // Rounding drops the low bits of the products.
  // verilator lint_off UNUSED
  wire unused_combine = |{real_first_low[ROUND_SHIFT-1:0], imag_first_low[ROUND_SHIFT-1:0],
                          real_second_low[ROUND_SHIFT-1:0], imag_second_low[ROUND_SHIFT-1:0]};
  // verilator lint_on UNUSED

endmodule
