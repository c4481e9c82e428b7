// Registered copy of a handshake payload, for the hold rules of the formal harnesses.
module csw_formal_hold #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             valid,
    input  wire             ready,
    input  wire [WIDTH-1:0] payload,
    output wire             stable,
    output reg              held_reg,
    output reg  [WIDTH-1:0] payload_reg
);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
    end else begin
      held_reg <= valid && !ready;
    end
    payload_reg <= payload;
  end

  // A beat held last cycle is offered again, unchanged
  assign stable = !held_reg || (valid && payload == payload_reg);

endmodule
