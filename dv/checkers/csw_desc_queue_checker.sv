// Count, candidate and order properties of csw_desc_queue.
module csw_desc_queue_checker #(
    parameter DEPTH = 16,
    parameter ENTRY_WIDTH = 64
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   push,
    input wire [ENTRY_WIDTH-1:0] push_entry,
    input wire                   dispatch,
    input wire                   push_dropped,
    input wire                   queue_full,
    input wire [$clog2(DEPTH):0] queue_count,
    input wire                   candidate_load,
    input wire                   candidate_valid,
    input wire [ENTRY_WIDTH-1:0] candidate_entry
);

  localparam COUNT_WIDTH = $clog2(DEPTH) + 1;
  localparam [COUNT_WIDTH-1:0] FULL = DEPTH;

  wire push_accept = push && !queue_full;

  // COUNT AND FLAGS
  assert_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= FULL)
  else $error("csw_desc_queue: count %0d over depth %0d", queue_count, DEPTH);

  assert_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> queue_count == $past(queue_count + push_accept - dispatch))
  else $error("csw_desc_queue: count did not move by push minus dispatch");

  assert_full_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_full == (queue_count == FULL) && push_dropped == (push && queue_full))
  else $error("csw_desc_queue: full flag or dropped push disagrees with the count");

  // CANDIDATE
  assert_dispatch_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> candidate_valid)
  else $error("csw_desc_queue: dispatch without a candidate");

  assert_candidate_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) candidate_valid |-> queue_count != 0)
  else $error("csw_desc_queue: candidate held with an empty queue");

  assert_candidate_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_load == (!candidate_valid && queue_count != 0))
  else $error("csw_desc_queue: candidate not loaded from a waiting head");

  assert_candidate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && candidate_valid && !dispatch |=> candidate_valid && $stable(candidate_entry))
  else $error("csw_desc_queue: candidate changed before dispatch");

  // ORDER
  // Entries leave the queue in the order they were pushed.
  reg [ENTRY_WIDTH-1:0] contents[0:DEPTH-1];
  integer head;
  integer tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      head <= 0;
      tail <= 0;
    end else begin
      if (push_accept) begin
        contents[tail] <= push_entry;
        tail <= (tail + 1) % DEPTH;
      end
      if (dispatch) begin
        head <= (head + 1) % DEPTH;
      end
    end
  end

  assert_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_valid |-> candidate_entry === contents[head])
  else $error("csw_desc_queue: candidate out of push order");

endmodule
