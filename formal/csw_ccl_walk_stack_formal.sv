// Open-class stack of the walk under free operations, against a reference stack.
module csw_ccl_walk_stack_formal #(
    parameter LABEL_WIDTH = 1,
    parameter DEPTH = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   clear,
    input wire                   push,
    input wire [LABEL_WIDTH-1:0] push_sor,
    input wire [LABEL_WIDTH-1:0] push_cur,
    input wire                   push_touched,
    input wire                   pop,
    input wire                   mark_top
);

  localparam ENTRY_WIDTH = 2 * LABEL_WIDTH + 1;
  localparam DEPTH_WIDTH = $clog2(DEPTH + 1);

  wire                   top_valid;
  wire [LABEL_WIDTH-1:0] top_sor;
  wire [LABEL_WIDTH-1:0] top_cur;
  wire                   top_touched;
  wire [DEPTH_WIDTH-1:0] depth;

  csw_ccl_walk_stack #(
      .LABEL_WIDTH(LABEL_WIDTH),
      .DEPTH(DEPTH)
  ) u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .push(push),
      .push_sor(push_sor),
      .push_cur(push_cur),
      .push_touched(push_touched),
      .pop(pop),
      .mark_top(mark_top),
      .top_valid(top_valid),
      .top_sor(top_sor),
      .top_cur(top_cur),
      .top_touched(top_touched),
      .depth(depth)
  );

  // REFERENCE STACK
  reg                   first_cycle = 1'b1;
  reg [ENTRY_WIDTH-1:0] reference    [0:DEPTH-1];
  reg [DEPTH_WIDTH-1:0] reference_depth;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (!rst_n || clear) begin
      reference_depth <= {DEPTH_WIDTH{1'b0}};
    end else if (push) begin
      reference_depth <= reference_depth + 1'b1;
      reference[reference_depth] <= {push_sor, push_cur, push_touched};
    end else if (pop) begin
      reference_depth <= reference_depth - 1'b1;
    end else if (mark_top) begin
      reference[reference_depth-1'b1][0] <= 1'b1;
    end
  end

  // OPERATIONS OF THE WALK
  // One operation a step, a pop or a mark only on a stack that holds an entry, no push
  // into a full stack, and none while the stack is cleared. Nothing waits for the top.
  always @* begin
    if (first_cycle) assume (!rst_n);
    assume ({1'b0, push} + {1'b0, pop} + {1'b0, mark_top} <= 2'd1);
    if (clear) assume (!push && !pop && !mark_top);
    if (pop || mark_top) assume (depth != {DEPTH_WIDTH{1'b0}});
    if (push) assume (depth != DEPTH[DEPTH_WIDTH-1:0]);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (!first_cycle && rst_n) begin
      assert (depth == reference_depth);
      assert (u_stack.cached_reg <= 3'd4);
`ifdef CHECK_CACHED
      assert (!top_valid || u_stack.cached_reg != 3'd0);
`endif
`ifdef CHECK_DATA
      if (top_valid) assert ({top_sor, top_cur, top_touched} == reference[depth-1'b1]);
`endif
`ifdef CHECK_REACH
      cover (u_stack.fetch_accept && pop && u_stack.cached_reg == 3'd1 && depth > 3'd5);
      cover (u_stack.fetch2_valid_reg && !u_stack.fetch_accept && !push);
`endif
    end
  end

endmodule
