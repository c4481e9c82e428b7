// One pixel lane of the HDR merge: linearize, knee factors and the chain of pair blends.
`include "csw_hdr_defs.vh"

module csw_hdr_merge_lane #(
    parameter EXPOSURES = 4,
    parameter LANE = 0
) (
    input wire clk,
    input wire advance,

    // INPUT STAGE
    input wire [     EXPOSURES*`CSW_HDR_RAW_WIDTH-1:0] in_raw,
    input wire                                         in_column_odd,  // of lane 0
    input wire [ 2*EXPOSURES*`CSW_HDR_BLACK_WIDTH-1:0] in_black,       // even, odd column
    input wire [(EXPOSURES-1)*`CSW_HDR_KNEE_WIDTH-1:0] in_knee,
    input wire [               `CSW_HDR_SAT_WIDTH-1:0] in_saturation,
    input wire [                                  1:0] in_last,        // exposure E - 1

    // MULTIPLY STAGE
    input wire [     EXPOSURES*`CSW_HDR_GAIN_WIDTH-1:0] gain,
    input wire [(EXPOSURES-1)*`CSW_HDR_SLOPE_WIDTH-1:0] slope,

    // SCALE STAGE
    input wire [1:0] scale_last,

    // PAIR STAGES
    input wire [ (EXPOSURES-1)*`CSW_HDR_BASE_WIDTH-1:0] base,
    input wire [(EXPOSURES-1)*`CSW_HDR_SHIFT_WIDTH-1:0] shift,
    input wire [                         EXPOSURES-2:0] active,
    input wire [                         EXPOSURES-2:0] policy,

    output wire [`CSW_HDR_VALUE_WIDTH-1:0] out_value,
    output wire [ `CSW_HDR_FLAG_WIDTH-1:0] out_flags
);

  localparam PAIRS = EXPOSURES - 1;
  localparam RAW_WIDTH = `CSW_HDR_RAW_WIDTH;
  localparam GAIN_WIDTH = `CSW_HDR_GAIN_WIDTH;
  localparam SLOPE_WIDTH = `CSW_HDR_SLOPE_WIDTH;
  localparam BASE_WIDTH = `CSW_HDR_BASE_WIDTH;
  localparam SHIFT_WIDTH = `CSW_HDR_SHIFT_WIDTH;
  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam ALPHA_WIDTH = `CSW_HDR_BLEND_WIDTH;
  localparam FLAG_WIDTH = `CSW_HDR_FLAG_WIDTH;
  localparam ROUND_SHIFT = `CSW_HDR_KNEE_SHIFT;
  localparam SCALED_WIDTH = RAW_WIDTH + GAIN_WIDTH;
  localparam KNEE_PRODUCT_WIDTH = RAW_WIDTH + SLOPE_WIDTH;
  localparam ELEMENT_WIDTH = ALPHA_WIDTH + VALUE_WIDTH;  // alpha of pair k - 1 and s of exposure k
  localparam [ALPHA_WIDTH-1:0] ALPHA_ONE = `CSW_HDR_ALPHA_ONE;
  localparam [SCALED_WIDTH-1:0] HALF = 1 << (ROUND_SHIFT - 1);

  wire                             column_odd = in_column_odd ^ LANE[0];

  wire [EXPOSURES*VALUE_WIDTH-1:0] sample;
  wire [            EXPOSURES-1:0] overflow;
  wire [    PAIRS*ALPHA_WIDTH-1:0] alpha;
  reg                              saturated_reg;
  reg                              product_saturated_reg;
  reg                              clipped_reg;

  genvar exposure;
  genvar pair;

  // LINEARIZE
  generate
    for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin : g_exposure
      wire [RAW_WIDTH-1:0] raw = in_raw[exposure*RAW_WIDTH+:RAW_WIDTH];
      wire [RAW_WIDTH-1:0] black = column_odd ?
          in_black[(2*exposure+1)*RAW_WIDTH+:RAW_WIDTH] : in_black[2*exposure*RAW_WIDTH+:RAW_WIDTH];
      wire [RAW_WIDTH:0] level = {1'b0, raw} - {1'b0, black};

      reg [RAW_WIDTH-1:0] level_reg;
      reg [SCALED_WIDTH-1:0] partial_sum_reg;
      reg [SCALED_WIDTH-1:0] partial_carry_reg;
      reg [VALUE_WIDTH-1:0] sample_reg;

      always @(posedge clk) begin
        if (advance) begin
          level_reg <= level[RAW_WIDTH] ? {RAW_WIDTH{1'b0}} : level[RAW_WIDTH-1:0];
        end
      end

      // Gain multiply, carry-save
      wire [SCALED_WIDTH-1:0] partial_sum;
      wire [SCALED_WIDTH-1:0] partial_carry;

      csw_hdr_multiply #(
          .A_WIDTH(GAIN_WIDTH),
          .B_WIDTH(RAW_WIDTH),
          .WIDTH(SCALED_WIDTH),
          .SIGNED_A(0)
      ) u_gain_multiply (
          .a(gain[exposure*GAIN_WIDTH+:GAIN_WIDTH]),
          .b(level_reg),
          .sum(partial_sum),
          .carry(partial_carry)
      );

      always @(posedge clk) begin
        if (advance) begin
          partial_sum_reg   <= partial_sum;
          partial_carry_reg <= partial_carry;
        end
      end

      // Product and rounding in one add
      wire [SCALED_WIDTH-1:0] scaled = partial_sum_reg + partial_carry_reg + HALF;
      wire scaled_over = |scaled[SCALED_WIDTH-1:ROUND_SHIFT+VALUE_WIDTH];

      always @(posedge clk) begin
        if (advance) begin
          sample_reg <= scaled_over ? {VALUE_WIDTH{1'b1}} : scaled[ROUND_SHIFT+:VALUE_WIDTH];
        end
      end

      assign sample[exposure*VALUE_WIDTH+:VALUE_WIDTH] = sample_reg;
      assign overflow[exposure] = scaled_over;

      // verilator lint_off UNUSEDSIGNAL
      wire unused_scaled = &{1'b0, scaled[ROUND_SHIFT-1:0]};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // KNEE FACTORS
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_knee
      wire [RAW_WIDTH-1:0] raw = in_raw[pair*RAW_WIDTH+:RAW_WIDTH];
      wire [RAW_WIDTH:0] excess = {1'b0, raw} - {1'b0, in_knee[pair*RAW_WIDTH+:RAW_WIDTH]};

      reg [RAW_WIDTH-1:0] excess_reg;
      reg [KNEE_PRODUCT_WIDTH-1:0] partial_sum_reg;
      reg [KNEE_PRODUCT_WIDTH-1:0] partial_carry_reg;
      reg [ALPHA_WIDTH-1:0] alpha_reg;

      always @(posedge clk) begin
        if (advance) begin
          excess_reg <= excess[RAW_WIDTH] ? {RAW_WIDTH{1'b0}} : excess[RAW_WIDTH-1:0];
        end
      end

      // Slope multiply, carry-save
      wire [KNEE_PRODUCT_WIDTH-1:0] partial_sum;
      wire [KNEE_PRODUCT_WIDTH-1:0] partial_carry;

      csw_hdr_multiply #(
          .A_WIDTH(SLOPE_WIDTH),
          .B_WIDTH(RAW_WIDTH),
          .WIDTH(KNEE_PRODUCT_WIDTH),
          .SIGNED_A(0)
      ) u_slope_multiply (
          .a(slope[pair*SLOPE_WIDTH+:SLOPE_WIDTH]),
          .b(excess_reg),
          .sum(partial_sum),
          .carry(partial_carry)
      );

      always @(posedge clk) begin
        if (advance) begin
          partial_sum_reg   <= partial_sum;
          partial_carry_reg <= partial_carry;
        end
      end

      wire [KNEE_PRODUCT_WIDTH-1:0] product = partial_sum_reg + partial_carry_reg;

      always @(posedge clk) begin
        if (advance) begin
          alpha_reg <= (|product[KNEE_PRODUCT_WIDTH-1:2*ROUND_SHIFT]) ? ALPHA_ONE :
              {1'b0, product[2*ROUND_SHIFT-1:ROUND_SHIFT]};
        end
      end

      assign alpha[pair*ALPHA_WIDTH+:ALPHA_WIDTH] = alpha_reg;

      // verilator lint_off UNUSEDSIGNAL
      wire unused_product = &{1'b0, product[ROUND_SHIFT-1:0]};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // CLIPPED
  wire [RAW_WIDTH-1:0] last_raw = in_raw[in_last*RAW_WIDTH+:RAW_WIDTH];

  always @(posedge clk) begin
    if (advance) begin
      saturated_reg <= (last_raw >= in_saturation);
      product_saturated_reg <= saturated_reg;
      clipped_reg <= product_saturated_reg || overflow[scale_last];
    end
  end

  // PAIR BLENDS
  // Pair k takes the lowest element of its stream and passes the rest on with
  // the flags, which sit at the top of every stream.
  wire [FLAG_WIDTH+PAIRS*ELEMENT_WIDTH-1:0] head_stream;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_head_element
      assign head_stream[pair*ELEMENT_WIDTH+:ELEMENT_WIDTH] = {
        alpha[pair*ALPHA_WIDTH+:ALPHA_WIDTH], sample[(pair+1)*VALUE_WIDTH+:VALUE_WIDTH]
      };
    end
  endgenerate

  assign head_stream[PAIRS*ELEMENT_WIDTH+:FLAG_WIDTH] = {clipped_reg, {(FLAG_WIDTH - 1) {1'b0}}};

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam STREAM_WIDTH = FLAG_WIDTH + (PAIRS - pair) * ELEMENT_WIDTH;
      localparam CARRY_WIDTH = STREAM_WIDTH - ELEMENT_WIDTH;

      wire [ VALUE_WIDTH-1:0] acc;
      wire [STREAM_WIDTH-1:0] stream;
      wire [ VALUE_WIDTH-1:0] acc_next;
      wire [ CARRY_WIDTH-1:0] carry_next;

      if (pair == 0) begin : g_first
        assign acc    = sample[VALUE_WIDTH-1:0];
        assign stream = head_stream;
      end else begin : g_next
        assign acc    = g_pair[pair-1].acc_next;
        assign stream = g_pair[pair-1].carry_next;
      end

      csw_hdr_merge_pair #(
          .PAIR(pair),
          .CARRY_WIDTH(CARRY_WIDTH)
      ) u_pair (
          .clk(clk),
          .advance(advance),
          .base(base[pair*BASE_WIDTH+:BASE_WIDTH]),
          .shift(shift[pair*SHIFT_WIDTH+:SHIFT_WIDTH]),
          .active(active[pair]),
          .policy(policy[pair]),
          .in_acc(acc),
          .in_sample(stream[VALUE_WIDTH-1:0]),
          .in_alpha(stream[VALUE_WIDTH+:ALPHA_WIDTH]),
          .in_carry(stream[STREAM_WIDTH-1:ELEMENT_WIDTH]),
          .out_acc(acc_next),
          .out_carry(carry_next)
      );
    end
  endgenerate

  assign out_value = g_pair[PAIRS-1].acc_next;
  assign out_flags = g_pair[PAIRS-1].carry_next;

endmodule
