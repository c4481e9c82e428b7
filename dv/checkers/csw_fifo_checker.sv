// Count, flag, handshake and order properties of csw_fifo.
module csw_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       push_valid,
    input wire                       push_ready,
    input wire [          WIDTH-1:0] push_data,
    input wire                       pop_valid,
    input wire                       pop_ready,
    input wire [          WIDTH-1:0] pop_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam [COUNT_WIDTH:0] FULL = DEPTH;
  localparam MODEL_DEPTH = 16;  // deeper FIFOs are checked on one sampled entry

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;
  wire [COUNT_WIDTH:0] count_next = {1'b0, count} + push_fire - pop_fire;

  // COUNT AND FLAGS
  assert_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} <= FULL)
  else $error("csw_fifo: count %0d over depth %0d", count, DEPTH);

  // The sampled rst_n in the antecedents keeps an attempt from starting at the edge
  // of a one-cycle reset pulse, where disable iff already sees the released reset.
  assert_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> {1'b0, count} == $past(count_next))
  else $error("csw_fifo: count did not move by push minus pop");

  assert_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid == (count != 0) && push_ready == ({1'b0, count} != FULL))
  else $error("csw_fifo: flags disagree with count %0d", count);

  // HANDSHAKES
  // The FIFO refuses a push while full even when a pop is taken in the same cycle.
  assert_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> {1'b0, count} != FULL)
  else $error("csw_fifo: push taken while full");

  assert_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> count != 0)
  else $error("csw_fifo: pop taken while empty");

  assert_push_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && push_valid && !push_ready |=> push_valid && $stable(push_data))
  else $error("csw_fifo: push refused while full was not held");

  // ORDER
  // Entries are compared with case equality, because a partial output beat carries unknown
  // data in its masked words.
  generate
    if (DEPTH <= MODEL_DEPTH) begin : g_model
      reg [WIDTH-1:0] contents[0:DEPTH-1];
      integer head;
      integer tail;

      always @(posedge clk) begin
        if (!rst_n) begin
          head <= 0;
          tail <= 0;
        end else begin
          if (push_fire) begin
            contents[tail] <= push_data;
            tail <= (tail + 1) % DEPTH;
          end
          if (pop_fire) begin
            head <= (head + 1) % DEPTH;
          end
        end
      end

      assert_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pop_valid |-> pop_data === contents[head])
      else $error("csw_fifo: head data out of order");
    end else begin : g_sample
      reg                   sample_valid;
      reg [      WIDTH-1:0] sample_data;
      reg [COUNT_WIDTH-1:0] sample_ahead;  // entries to leave before the sampled one

      always @(posedge clk) begin
        if (!rst_n) begin
          sample_valid <= 1'b0;
        end else if (sample_valid) begin
          if (pop_fire) begin
            sample_valid <= (sample_ahead != 0);
            sample_ahead <= sample_ahead - 1'b1;
          end
        end else if (push_fire) begin
          sample_valid <= 1'b1;
          sample_data  <= push_data;
          sample_ahead <= count - COUNT_WIDTH'(pop_fire);
        end
      end

      assert_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          sample_valid && sample_ahead == 0 |-> pop_valid && pop_data === sample_data)
      else $error("csw_fifo: sampled entry out of order");
    end
  endgenerate

endmodule
