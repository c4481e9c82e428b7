// Motion index and temporal blend lanes of the denoise unit.
`include "csw_hdr_defs.vh"

module csw_hdr_tnr_blend #(
    parameter LANES = 8,
    parameter PARAM_SETS = 4,
    parameter SIDE_WIDTH = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [PARAM_SETS*`CSW_HDR_SET_WIDTH-1:0] param_sets,

    // CENTRE GROUP
    input wire                                                          in_valid,
    input wire [                    (LANES+2)*(`CSW_HDR_Q_WIDTH+2)-1:0] in_columns,
    input wire [LANES*(2*`CSW_HDR_VALUE_WIDTH+`CSW_HDR_FLAG_WIDTH)-1:0] in_centre,
    input wire                                                          in_temporal,
    input wire [                          `CSW_HDR_SET_INDEX_WIDTH-1:0] in_set,
    input wire [                                        SIDE_WIDTH-1:0] in_side,

    // OUTPUT WORDS
    output wire                                 out_valid,
    output wire [LANES*`CSW_HDR_WORD_WIDTH-1:0] out_words,
    output wire [               SIDE_WIDTH-1:0] out_side
);

  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam FLAG_WIDTH = `CSW_HDR_FLAG_WIDTH;
  localparam WORD_WIDTH = `CSW_HDR_WORD_WIDTH;
  localparam SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam MOTION_WIDTH = `CSW_HDR_MOTION_WIDTH;
  localparam KIDX_WIDTH = `CSW_HDR_KIDX_WIDTH;
  localparam MSHIFT_WIDTH = `CSW_HDR_MSHIFT_WIDTH;
  localparam BLEND_WIDTH = `CSW_HDR_BLEND_WIDTH;
  localparam SUM_WIDTH = `CSW_HDR_Q_WIDTH + 2;
  localparam PIXEL_WIDTH = 2 * VALUE_WIDTH + FLAG_WIDTH;
  localparam DIFF_WIDTH = VALUE_WIDTH + 1;
  localparam PRODUCT_WIDTH = DIFF_WIDTH + BLEND_WIDTH + 1;
  localparam MSB_WIDTH = 5;
  localparam [KIDX_WIDTH-1:0] KIDX_MAX = {KIDX_WIDTH{1'b1}};
  localparam [BLEND_WIDTH-1:0] BLEND_ONE = `CSW_HDR_ALPHA_ONE;

  // STAGE VALIDS
  reg motion_valid_reg;
  reg factor_valid_reg;
  reg product_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      motion_valid_reg  <= 1'b0;
      factor_valid_reg  <= 1'b0;
      product_valid_reg <= 1'b0;
    end else begin
      motion_valid_reg  <= in_valid;
      factor_valid_reg  <= motion_valid_reg;
      product_valid_reg <= factor_valid_reg;
    end
  end

  reg [SET_INDEX_WIDTH-1:0] motion_set_reg;

  // Only the temporal fields of a set are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SET_WIDTH-1:0] in_fields;
  wire [SET_WIDTH-1:0] motion_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  csw_hdr_set_select #(
      .PARAM_SETS(PARAM_SETS)
  ) u_in_set (
      .sets  (param_sets),
      .index (in_set),
      .fields(in_fields)
  );

  csw_hdr_set_select #(
      .PARAM_SETS(PARAM_SETS)
  ) u_motion_set (
      .sets  (param_sets),
      .index (motion_set_reg),
      .fields(motion_fields)
  );

  reg                  motion_temporal_reg;
  reg [SIDE_WIDTH-1:0] motion_side_reg;
  reg [SIDE_WIDTH-1:0] factor_side_reg;
  reg [SIDE_WIDTH-1:0] product_side_reg;

  always @(posedge clk) begin
    motion_temporal_reg <= in_temporal;
    motion_set_reg      <= in_set;
    motion_side_reg     <= in_side;
    factor_side_reg     <= motion_side_reg;
    product_side_reg    <= factor_side_reg;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [VALUE_WIDTH-1:0] acc = in_centre[lane*PIXEL_WIDTH+:VALUE_WIDTH];
      wire [VALUE_WIDTH-1:0] prev = in_centre[lane*PIXEL_WIDTH+VALUE_WIDTH+:VALUE_WIDTH];
      wire [FLAG_WIDTH-1:0] flags = in_centre[lane*PIXEL_WIDTH+2*VALUE_WIDTH+:FLAG_WIDTH];

      // MOTION SUM AND DIFFERENCE
      reg [MSB_WIDTH-1:0] prev_msb;
      integer bit_index;
      always @(*) begin
        prev_msb = {MSB_WIDTH{1'b0}};
        for (bit_index = 1; bit_index < VALUE_WIDTH; bit_index = bit_index + 1) begin
          if (prev[bit_index]) begin
            prev_msb = bit_index[MSB_WIDTH-1:0];
          end
        end
      end

      reg [MOTION_WIDTH-1:0] motion_reg;
      reg [MSHIFT_WIDTH-1:0] motion_shift_reg;
      reg [  DIFF_WIDTH-1:0] motion_diff_reg;
      reg [ VALUE_WIDTH-1:0] motion_prev_reg;
      reg [  FLAG_WIDTH-1:0] motion_flags_reg;

      always @(posedge clk) begin
        motion_reg <= {2'b00, in_columns[lane*SUM_WIDTH+:SUM_WIDTH]} +
            {2'b00, in_columns[(lane+1)*SUM_WIDTH+:SUM_WIDTH]} +
            {2'b00, in_columns[(lane+2)*SUM_WIDTH+:SUM_WIDTH]};
        motion_shift_reg <= in_fields[`CSW_HDR_SET_MSHIFT+prev_msb*MSHIFT_WIDTH+:MSHIFT_WIDTH];
        motion_diff_reg <= {1'b0, acc} - {1'b0, prev};
        motion_prev_reg <= prev;
        motion_flags_reg <= flags;
      end

      // MOTION INDEX AND FACTOR
      // Without temporal denoise the factor is 256, which gives p + (acc - p)
      // and thus acc exactly through the same lanes.
      wire [MOTION_WIDTH-1:0] motion_scaled = motion_reg >> motion_shift_reg;
      wire [KIDX_WIDTH-1:0] kidx = !motion_temporal_reg ? {KIDX_WIDTH{1'b0}} :
          (motion_scaled > {{(MOTION_WIDTH - KIDX_WIDTH) {1'b0}}, KIDX_MAX}) ? KIDX_MAX :
          motion_scaled[KIDX_WIDTH-1:0];
      wire [BLEND_WIDTH-1:0] factor = !motion_temporal_reg ? BLEND_ONE :
          motion_fields[`CSW_HDR_SET_BLEND+kidx*BLEND_WIDTH+:BLEND_WIDTH];

      reg [KIDX_WIDTH-1:0] factor_kidx_reg;
      reg [BLEND_WIDTH-1:0] factor_reg;
      reg [DIFF_WIDTH-1:0] factor_diff_reg;
      reg [VALUE_WIDTH-1:0] factor_prev_reg;
      reg [FLAG_WIDTH-1:0] factor_flags_reg;

      always @(posedge clk) begin
        factor_kidx_reg  <= kidx;
        factor_reg       <= factor;
        factor_diff_reg  <= motion_diff_reg;
        factor_prev_reg  <= motion_prev_reg;
        factor_flags_reg <= motion_flags_reg;
      end

      // PRODUCT
      wire [PRODUCT_WIDTH-1:0] partial_sum;
      wire [PRODUCT_WIDTH-1:0] partial_carry;

      csw_hdr_multiply #(
          .A_WIDTH(DIFF_WIDTH),
          .B_WIDTH(BLEND_WIDTH),
          .WIDTH(PRODUCT_WIDTH),
          .SIGNED_A(1)
      ) u_multiply (
          .a(factor_diff_reg),
          .b(factor_reg),
          .sum(partial_sum),
          .carry(partial_carry)
      );

      reg [PRODUCT_WIDTH-1:0] partial_sum_reg;
      reg [PRODUCT_WIDTH-1:0] partial_carry_reg;
      reg [   KIDX_WIDTH-1:0] product_kidx_reg;
      reg [  VALUE_WIDTH-1:0] product_prev_reg;
      reg [   FLAG_WIDTH-1:0] product_flags_reg;

      always @(posedge clk) begin
        partial_sum_reg   <= partial_sum;
        partial_carry_reg <= partial_carry;
        product_kidx_reg  <= factor_kidx_reg;
        product_prev_reg  <= factor_prev_reg;
        product_flags_reg <= factor_flags_reg;
      end

      // ROUNDED BLEND
      // The carry-save words are resolved here, which keeps the stage before to
      // the partial products and inside the clock period. The result lies
      // between p and acc.
      wire [VALUE_WIDTH-1:0] blended;

      csw_hdr_round #(
          .VALUE_WIDTH(VALUE_WIDTH),
          .WIDTH(PRODUCT_WIDTH)
      ) u_round (
          .base(product_prev_reg),
          .sum(partial_sum_reg),
          .carry(partial_carry_reg),
          .result(blended)
      );

      assign out_words[lane*WORD_WIDTH+:WORD_WIDTH] = {
        product_kidx_reg, product_flags_reg, blended
      };
    end
  endgenerate

  assign out_valid = product_valid_reg;
  assign out_side  = product_side_reg;

endmodule
