// One exposure pair of the HDR merge: ghost test and blend of acc with the shorter exposure.
`include "csw_hdr_defs.vh"

module csw_hdr_merge_pair #(
    parameter PAIR = 0,
    parameter CARRY_WIDTH = 4
) (
    input wire clk,
    input wire advance,

    // PARAMETERS
    input wire [ `CSW_HDR_BASE_WIDTH-1:0] base,    // set of the group entering the pair
    input wire [`CSW_HDR_SHIFT_WIDTH-1:0] shift,
    input wire                            active,  // group in the last stage of the pair
    input wire                            policy,

    // DATA
    input  wire [`CSW_HDR_VALUE_WIDTH-1:0] in_acc,
    input  wire [`CSW_HDR_VALUE_WIDTH-1:0] in_sample,
    input  wire [`CSW_HDR_BLEND_WIDTH-1:0] in_alpha,
    input  wire [         CARRY_WIDTH-1:0] in_carry,
    output wire [`CSW_HDR_VALUE_WIDTH-1:0] out_acc,
    output wire [         CARRY_WIDTH-1:0] out_carry
);

  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam ALPHA_WIDTH = `CSW_HDR_BLEND_WIDTH;
  localparam FLAG_WIDTH = `CSW_HDR_FLAG_WIDTH;
  localparam DIFF_WIDTH = VALUE_WIDTH + 1;
  localparam PRODUCT_WIDTH = DIFF_WIDTH + ALPHA_WIDTH + 1;
  localparam GHOST_BIT = CARRY_WIDTH - FLAG_WIDTH + PAIR;

  // DIFFERENCE AND THRESHOLD
  wire [ DIFF_WIDTH-1:0] forward = {1'b0, in_sample} - {1'b0, in_acc};
  wire [VALUE_WIDTH-1:0] backward = in_acc - in_sample;
  wire [VALUE_WIDTH-1:0] scaled = in_sample >> shift;

  reg  [ DIFF_WIDTH-1:0] diff_reg;
  reg  [VALUE_WIDTH-1:0] distance_reg;
  reg  [ DIFF_WIDTH-1:0] threshold_reg;
  reg  [VALUE_WIDTH-1:0] diff_acc_reg;
  reg  [VALUE_WIDTH-1:0] diff_sample_reg;
  reg  [ALPHA_WIDTH-1:0] alpha_reg;
  reg  [CARRY_WIDTH-1:0] diff_carry_reg;

  always @(posedge clk) begin
    if (advance) begin
      diff_reg <= forward;
      distance_reg <= forward[DIFF_WIDTH-1] ? backward : forward[VALUE_WIDTH-1:0];
      threshold_reg <= {1'b0, base} + {1'b0, scaled};
      diff_acc_reg <= in_acc;
      diff_sample_reg <= in_sample;
      alpha_reg <= in_alpha;
      diff_carry_reg <= in_carry;
    end
  end

  // GHOST TEST AND PRODUCT
  wire alpha_inside = (alpha_reg != {ALPHA_WIDTH{1'b0}}) && !alpha_reg[ALPHA_WIDTH-1];
  wire [PRODUCT_WIDTH-1:0] partial_sum;
  wire [PRODUCT_WIDTH-1:0] partial_carry;

  csw_hdr_multiply #(
      .A_WIDTH(DIFF_WIDTH),
      .B_WIDTH(ALPHA_WIDTH),
      .WIDTH(PRODUCT_WIDTH),
      .SIGNED_A(1)
  ) u_blend_multiply (
      .a(diff_reg),
      .b(alpha_reg),
      .sum(partial_sum),
      .carry(partial_carry)
  );

  reg [PRODUCT_WIDTH-1:0] partial_sum_reg;
  reg [PRODUCT_WIDTH-1:0] partial_carry_reg;
  reg ghost_reg;
  reg [VALUE_WIDTH-1:0] product_acc_reg;
  reg [VALUE_WIDTH-1:0] product_sample_reg;
  reg [CARRY_WIDTH-1:0] product_carry_reg;

  always @(posedge clk) begin
    if (advance) begin
      partial_sum_reg <= partial_sum;
      partial_carry_reg <= partial_carry;
      ghost_reg <= alpha_inside && ({1'b0, distance_reg} > threshold_reg);
      product_acc_reg <= diff_acc_reg;
      product_sample_reg <= diff_sample_reg;
      product_carry_reg <= diff_carry_reg;
    end
  end

  // ROUNDING
  wire [VALUE_WIDTH-1:0] rounded;

  csw_hdr_round #(
      .VALUE_WIDTH(VALUE_WIDTH),
      .WIDTH(PRODUCT_WIDTH)
  ) u_round (
      .base(product_acc_reg),
      .sum(partial_sum_reg),
      .carry(partial_carry_reg),
      .result(rounded)
  );

  wire ghost = active && ghost_reg;
  wire keep = !active || (ghost_reg && !policy);

  reg [VALUE_WIDTH-1:0] acc_reg;
  reg [CARRY_WIDTH-1:0] carry_reg;

  always @(posedge clk) begin
    if (advance) begin
      if (keep) begin
        acc_reg <= product_acc_reg;
      end else if (ghost_reg) begin
        acc_reg <= product_sample_reg;
      end else begin
        acc_reg <= rounded;
      end
      carry_reg <= product_carry_reg | ({{(CARRY_WIDTH - 1) {1'b0}}, ghost} << GHOST_BIT);
    end
  end

  assign out_acc   = acc_reg;
  assign out_carry = carry_reg;

endmodule
