// Rounded blend of Coswig-HDR: base + ((product + 128) >> 8) from a carry-save product.
`include "csw_hdr_defs.vh"

module csw_hdr_round #(
    parameter VALUE_WIDTH = 24,
    parameter WIDTH = 35
) (
    input  wire [VALUE_WIDTH-1:0] base,
    input  wire [      WIDTH-1:0] sum,
    input  wire [      WIDTH-1:0] carry,
    output wire [VALUE_WIDTH-1:0] result
);

  localparam SHIFT = $clog2(`CSW_HDR_ALPHA_ONE);
  localparam [SHIFT-1:0] HALF = {1'b1, {(SHIFT - 1) {1'b0}}};

  // The product is never resolved on its own. Both carry-save words go into one add with
  // base * 256 + 128, which saves a carry chain in the stage.
  wire [WIDTH-1:0] total = {{(WIDTH - VALUE_WIDTH - SHIFT) {1'b0}}, base, HALF} + sum + carry;

  assign result = total[SHIFT+:VALUE_WIDTH];

  // verilator lint_off UNUSEDSIGNAL
  wire unused_total = &{1'b0, total[SHIFT-1:0], total[WIDTH-1:SHIFT+VALUE_WIDTH]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
