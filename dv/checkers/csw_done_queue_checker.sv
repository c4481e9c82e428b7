// Occupancy, order and head properties of csw_done_queue.
module csw_done_queue_checker #(
    parameter DEPTH = 16,
    parameter ALLOC_WIDTH = 8,
    parameter RETIRE_WIDTH = 8
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    alloc,
    input wire [ ALLOC_WIDTH-1:0] alloc_fields,
    input wire                    entry_free,
    input wire                    retire_valid,
    input wire [RETIRE_WIDTH-1:0] retire_fields,
    input wire                    retire_accept,
    input wire [ ALLOC_WIDTH-1:0] retire_alloc_fields,
    input wire                    pop,
    input wire [ $clog2(DEPTH):0] done_count,
    input wire                    busy,
    input wire                    head_valid,
    input wire [ ALLOC_WIDTH-1:0] head_alloc_fields,
    input wire [RETIRE_WIDTH-1:0] head_retire_fields
);

  localparam COUNT_WIDTH = $clog2(DEPTH) + 1;
  localparam [COUNT_WIDTH-1:0] FULL = DEPTH;

  // REFERENCE QUEUE
  // Entries in allocation order: the first pending ones in flight, then
  // the retired ones waiting for a pop.
  reg [ALLOC_WIDTH-1:0] alloc_model[0:DEPTH-1];
  reg [RETIRE_WIDTH-1:0] retire_model[0:DEPTH-1];
  integer alloc_index;
  integer retire_index;
  integer pop_index;
  integer pending;
  integer waiting;

  wire alloc_accept = alloc && entry_free;
  wire pop_accept = pop && head_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_index <= 0;
      retire_index <= 0;
      pop_index <= 0;
      pending <= 0;
      waiting <= 0;
    end else begin
      if (alloc_accept) begin
        alloc_model[alloc_index] <= alloc_fields;
        alloc_index <= (alloc_index + 1) % DEPTH;
      end
      if (retire_accept) begin
        retire_model[retire_index] <= retire_fields;
        retire_index <= (retire_index + 1) % DEPTH;
      end
      if (pop_accept) begin
        pop_index <= (pop_index + 1) % DEPTH;
      end
      pending <= pending + alloc_accept - retire_accept;
      waiting <= waiting + retire_accept - pop_accept;
    end
  end

  // OCCUPANCY
  assert_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_count == waiting && busy == (pending != 0) && entry_free == (pending + waiting < DEPTH))
  else $error("csw_done_queue: occupancy disagrees with the reference queue");

  assert_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done_count <= FULL)
  else $error("csw_done_queue: count %0d over depth %0d", done_count, DEPTH);

  // HANDSHAKES
  assert_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> entry_free)
  else $error("csw_done_queue: allocation with every entry held");

  assert_retire_accept :
  assert property (@(posedge clk) disable iff (!rst_n) retire_accept == (retire_valid && busy))
  else $error("csw_done_queue: retirement taken with nothing in flight, or refused");

  // ORDER
  assert_retire_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> retire_alloc_fields === alloc_model[retire_index])
  else $error("csw_done_queue: retirement meets the wrong entry");

  assert_head_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> head_alloc_fields === alloc_model[pop_index] &&
      head_retire_fields === retire_model[pop_index])
  else $error("csw_done_queue: head record out of order");

  assert_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid == (done_count != 0) &&
      (head_valid || (head_alloc_fields == 0 && head_retire_fields == 0)))
  else $error("csw_done_queue: empty head with a record");

endmodule
