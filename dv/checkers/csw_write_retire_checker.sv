module csw_write_retire_checker #(
    parameter PENDING_DEPTH = 32,
    parameter JOB_DEPTH = 8,
    parameter SUMMARY_WIDTH = 1
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               push_valid,
    input wire                               push_job_end,
    input wire [          SUMMARY_WIDTH-1:0] push_summary,
    input wire                               push_ready,
    input wire                               summary_ready,
    input wire [                        1:0] bresp,
    input wire                               bvalid,
    input wire                               bready,
    input wire                               retire_now,
    input wire                               retire_valid,
    input wire                               retire_write_error,
    input wire [          SUMMARY_WIDTH-1:0] retire_summary,
    input wire [$clog2(PENDING_DEPTH+1)-1:0] pending_level,
    input wire [    $clog2(JOB_DEPTH+1)-1:0] summary_level
);

  wire b_fire = bvalid && bready;
  wire push_fire = push_valid && push_ready;

  // REFERENCE QUEUE
  // Entry kinds and summaries are kept apart from the design's own FIFOs.
  reg                     kinds       [0:PENDING_DEPTH-1];
  reg [SUMMARY_WIDTH-1:0] summaries   [    0:JOB_DEPTH-1];
  integer                 kind_head;
  integer                 kind_tail;
  integer                 kind_count;
  integer                 summary_head;
  integer                 summary_tail;
  integer                 ends_waiting;
  reg                     error_seen;
  reg                     error_at_retire;
  reg [SUMMARY_WIDTH-1:0] summary_at_retire;

  always @(posedge clk) begin
    if (!rst_n) begin
      kind_head    <= 0;
      kind_tail    <= 0;
      kind_count   <= 0;
      summary_head <= 0;
      summary_tail <= 0;
      ends_waiting <= 0;
      error_seen   <= 1'b0;
    end else begin
      if (push_fire) begin
        kinds[kind_tail] <= push_job_end;
        kind_tail <= (kind_tail + 1) % PENDING_DEPTH;
        if (push_job_end) begin
          summaries[summary_tail] <= push_summary;
          summary_tail <= (summary_tail + 1) % JOB_DEPTH;
        end
      end
      if (b_fire || retire_now) begin
        kind_head <= (kind_head + 1) % PENDING_DEPTH;
      end
      kind_count <= kind_count + (push_fire ? 1 : 0) - ((b_fire || retire_now) ? 1 : 0);
      ends_waiting <= ends_waiting + ((push_fire && push_job_end) ? 1 : 0) - (retire_now ? 1 : 0);
      if (retire_now) begin
        summary_head <= (summary_head + 1) % JOB_DEPTH;
        error_at_retire <= error_seen;
        summary_at_retire <= summaries[summary_head];
        error_seen <= 1'b0;
      end else if (b_fire && bresp != 2'b00) begin
        error_seen <= 1'b1;
      end
    end
  end

  // PUSHES
  assert_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("csw_write_retire: push into a full pending queue");

  assert_summary_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push_job_end |-> summary_ready)
  else $error("csw_write_retire: job end without room for its summary");

  assert_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_level == kind_count && summary_level == ends_waiting)
  else $error("csw_write_retire: queue levels differ from the reference");

  // ORDER
  assert_response_to_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> kind_count != 0 && !kinds[kind_head])
  else $error("csw_write_retire: response taken with no burst at the head");

  assert_retire_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) retire_now |-> kind_count != 0 && kinds[kind_head])
  else $error("csw_write_retire: retirement with a burst ahead of the job end");

  // An end at the head never waits, so an empty job does not stall the ones behind it.
  assert_end_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) kind_count != 0 && kinds[kind_head] |-> retire_now)
  else $error("csw_write_retire: job end held at the head");

  assert_bready_at_burst :
  assert property (@(posedge clk) disable iff (!rst_n) kind_count != 0 && !kinds[kind_head] |-> bready)
  else $error("csw_write_retire: bready low with a burst at the head");

  // RETIREMENT
  assert_retire_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> retire_valid == $past(retire_now))
  else $error("csw_write_retire: retire_valid is not the retirement of the cycle before");

  assert_retire_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_write_error == error_at_retire && retire_summary == summary_at_retire)
  else $error("csw_write_retire: retirement fields differ from the reference");

  assert_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !bready && !retire_valid)
  else $error("csw_write_retire: bready or retire_valid in reset");

  // COVER
  cover_error_retired :
  cover property (@(posedge clk) disable iff (!rst_n) retire_valid && retire_write_error);

  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !push_ready);

endmodule
