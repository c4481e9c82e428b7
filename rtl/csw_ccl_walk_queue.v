// Collapsing queue of the walk with its head in a fixed register and two push ports.
module csw_ccl_walk_queue #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       push0_valid,
    input  wire [          WIDTH-1:0] push0_data,
    input  wire                       push1_valid,
    input  wire [          WIDTH-1:0] push1_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] head,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  reg  [      WIDTH-1:0] entry_reg [0:DEPTH-1];
  reg  [COUNT_WIDTH-1:0] count_reg;

  wire [COUNT_WIDTH-1:0] kept;
  wire [COUNT_WIDTH-1:0] pushed;

  // A push1 without push0 is not allowed, so the pushes fill from the first free slot
  assign kept = count_reg - {{(COUNT_WIDTH - 1) {1'b0}}, pop};
  assign pushed = {{(COUNT_WIDTH - 1) {1'b0}}, push0_valid} +
      {{(COUNT_WIDTH - 1) {1'b0}}, push1_valid};
  assign head = entry_reg[0];
  assign count = count_reg;

  // COUNT
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      count_reg <= kept + pushed;
    end
  end

  // ENTRIES
  // A slot at or beyond the kept entries takes a push, valid or not, which is harmless
  // because the count leaves it out.
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      localparam [COUNT_WIDTH-1:0] SLOT = slot;

      always @(posedge clk) begin
        if (kept == SLOT) begin
          entry_reg[slot] <= push0_data;
        end else if ({1'b0, kept} + 1'b1 == {1'b0, SLOT}) begin
          entry_reg[slot] <= push1_data;
        end else if (pop && slot < DEPTH - 1) begin
          entry_reg[slot] <= entry_reg[(slot+1)%DEPTH];
        end
      end
    end
  endgenerate

endmodule
