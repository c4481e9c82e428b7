// Show-ahead FIFO in flops.
module csw_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push_valid,
    output wire                       push_ready,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       pop_valid,
    input  wire                       pop_ready,
    output wire [          WIDTH-1:0] pop_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  reg  [        WIDTH-1:0] storage                              [0:DEPTH-1];
  reg  [POINTER_WIDTH-1:0] head_reg;
  reg  [POINTER_WIDTH-1:0] tail_reg;
  reg  [  COUNT_WIDTH-1:0] count_reg;

  wire                     push_fire = push_valid && push_ready;
  wire                     pop_fire = pop_valid && pop_ready;

  assign push_ready = (count_reg != DEPTH[COUNT_WIDTH-1:0]);
  assign pop_valid  = (count_reg != {COUNT_WIDTH{1'b0}});
  assign pop_data   = storage[head_reg];
  assign count      = count_reg;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {POINTER_WIDTH{1'b0}};
      tail_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (push_fire) begin
        tail_reg <= (tail_reg == DEPTH[POINTER_WIDTH-1:0] - 1'b1) ? {POINTER_WIDTH{1'b0}} :
            tail_reg + 1'b1;
      end
      if (pop_fire) begin
        head_reg <= (head_reg == DEPTH[POINTER_WIDTH-1:0] - 1'b1) ? {POINTER_WIDTH{1'b0}} :
            head_reg + 1'b1;
      end
      if (push_fire && !pop_fire) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop_fire && !push_fire) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push_fire) begin
      storage[tail_reg] <= push_data;
    end
  end

endmodule
