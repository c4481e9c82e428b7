// Descriptor queue whose head is copied into a candidate held until dispatch.
module csw_desc_queue #(
    parameter DEPTH = 16,
    parameter ENTRY_WIDTH = 64,
    parameter LOW_WIDTH = ENTRY_WIDTH
) (
    input wire clk,
    input wire rst_n,

    // QUEUE
    input  wire                   push,
    input  wire [ENTRY_WIDTH-1:0] push_entry,
    input  wire                   dispatch,
    output wire                   push_dropped,
    output wire                   queue_full,
    output wire [$clog2(DEPTH):0] queue_count,
    output wire [ENTRY_WIDTH-1:0] head_entry,

    // CANDIDATE
    output wire                   candidate_load,
    output wire                   candidate_valid,
    output reg  [ENTRY_WIDTH-1:0] candidate_entry
);

  localparam INDEX_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = INDEX_WIDTH + 1;
  localparam [COUNT_WIDTH-1:0] FULL = DEPTH;

  // POINTERS
  // The candidate stays in the queue until it is dispatched, so the count
  // and the full test include it.
  reg  [INDEX_WIDTH-1:0] queue_head_reg;
  reg  [INDEX_WIDTH-1:0] queue_tail_reg;
  reg  [COUNT_WIDTH-1:0] queue_count_reg;
  wire                   push_accept = push && !queue_full;

  assign queue_full   = (queue_count_reg == FULL);
  assign push_dropped = push && queue_full;
  assign queue_count  = queue_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {INDEX_WIDTH{1'b0}};
      queue_tail_reg  <= {INDEX_WIDTH{1'b0}};
      queue_count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (push_accept) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      if (dispatch) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (push_accept && !dispatch) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (dispatch && !push_accept) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  // STORAGE
  // An entry wider than LOW_WIDTH is held in two arrays, because synthesis
  // keeps an array in flops only up to 4,096 bits.
  reg [LOW_WIDTH-1:0] low_storage[0:DEPTH-1];

  always @(posedge clk) begin
    if (push_accept) begin
      low_storage[queue_tail_reg] <= push_entry[LOW_WIDTH-1:0];
    end
  end

  generate
    if (LOW_WIDTH < ENTRY_WIDTH) begin : g_split
      reg [ENTRY_WIDTH-LOW_WIDTH-1:0] high_storage[0:DEPTH-1];

      always @(posedge clk) begin
        if (push_accept) begin
          high_storage[queue_tail_reg] <= push_entry[ENTRY_WIDTH-1:LOW_WIDTH];
        end
      end

      assign head_entry = {high_storage[queue_head_reg], low_storage[queue_head_reg]};
    end else begin : g_whole
      assign head_entry = low_storage[queue_head_reg];
    end
  endgenerate

  // CANDIDATE
  reg candidate_valid_reg;

  assign candidate_load  = !candidate_valid_reg && (queue_count_reg != {COUNT_WIDTH{1'b0}});
  assign candidate_valid = candidate_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid_reg <= 1'b0;
    end else if (candidate_load) begin
      candidate_valid_reg <= 1'b1;
    end else if (dispatch) begin
      candidate_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (candidate_load) begin
      candidate_entry <= head_entry;
    end
  end

endmodule
