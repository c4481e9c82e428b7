// Job order, job boundaries and the label pool across the units of csw_ccl.
module csw_ccl_checker #(
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input wire        job_push,
    input wire        job_empty,
    input wire [23:0] job_capacity,

    // JOB MARKERS ALONG THE CHAIN
    input wire       grp_valid,
    input wire       grp_ready,
    input wire       grp_marker,
    input wire       grp_read_error,
    input wire       run_valid,
    input wire       run_ready,
    input wire [1:0] run_kind,
    input wire       run_read_error,
    input wire       cmd_valid,
    input wire       cmd_ready,
    input wire [1:0] cmd_kind,
    input wire       cmd_read_error,
    input wire       cmd_label_overflow,
    input wire       rec_valid,
    input wire       rec_ready,
    input wire       rec_marker,
    input wire       rec_read_error,
    input wire       rec_label_overflow,

    // RETIREMENT
    input wire        retire_valid,
    input wire        retire_read_error,
    input wire        retire_write_error,
    input wire        retire_label_overflow,
    input wire        retire_capacity,
    input wire [23:0] retire_found,
    input wire [23:0] retire_written,
    input wire [23:0] retire_filtered,

    // WALK JOB ENDS
    input wire walk_end,        // the job's MARKER command enters the walk's output queue
    input wire walk_final_end,  // the same, for a job that ends normally

    // LABEL POOL
    input wire                      alloc_take,
    input wire                      alloc_exhausted,
    input wire [$clog2(LABELS+1)-1:0] live_count
);

  localparam SLOTS = 16;
  localparam SLOT_WIDTH = 4;
  localparam [15:0] IN_FLIGHT_LIMIT = 16'd8;
  localparam [1:0] RUN_MARKER = 2'd2;
  localparam [1:0] CMD_EMIT = 2'd2;
  localparam [1:0] CMD_MARKER = 2'd3;

  wire grp_end = grp_valid && grp_ready && grp_marker;
  wire run_fire = run_valid && run_ready;
  wire run_end = run_fire && (run_kind == RUN_MARKER);
  wire cmd_fire = cmd_valid && cmd_ready;
  wire cmd_end = cmd_fire && (cmd_kind == CMD_MARKER);
  wire rec_fire = rec_valid && rec_ready;
  wire rec_end = rec_fire && rec_marker;

  // MARKER COUNTS
  // Every stage passes its jobs' markers in dispatch order, so each count
  // trails the one before it by at most the jobs in flight.
  reg [15:0] dispatched_reg;
  reg [15:0] grp_ends_reg;
  reg [15:0] run_ends_reg;
  reg [15:0] walk_ends_reg;
  reg [15:0] cmd_ends_reg;
  reg [15:0] rec_ends_reg;
  reg [15:0] retired_reg;
  reg [23:0] emits_reg;
  reg [23:0] records_reg;
  reg        pool_check_reg;

  // PER-JOB FLAGS
  reg        empty_slot          [0:SLOTS-1];
  reg [23:0] capacity_slot       [0:SLOTS-1];
  reg        read_error_slot     [0:SLOTS-1];
  reg        label_overflow_slot [0:SLOTS-1];
  reg [23:0] emits_slot          [0:SLOTS-1];
  reg [23:0] records_slot        [0:SLOTS-1];

  wire [SLOT_WIDTH-1:0] grp_slot = grp_ends_reg[SLOT_WIDTH-1:0];
  wire [SLOT_WIDTH-1:0] run_slot = run_ends_reg[SLOT_WIDTH-1:0];
  wire [SLOT_WIDTH-1:0] cmd_slot = cmd_ends_reg[SLOT_WIDTH-1:0];
  wire [SLOT_WIDTH-1:0] rec_slot = rec_ends_reg[SLOT_WIDTH-1:0];
  wire [SLOT_WIDTH-1:0] retire_slot = retired_reg[SLOT_WIDTH-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatched_reg <= 16'd0;
      grp_ends_reg <= 16'd0;
      run_ends_reg <= 16'd0;
      walk_ends_reg <= 16'd0;
      cmd_ends_reg <= 16'd0;
      rec_ends_reg <= 16'd0;
      retired_reg <= 16'd0;
      emits_reg <= 24'd0;
      records_reg <= 24'd0;
      pool_check_reg <= 1'b1;
    end else begin
      if (job_push) begin
        dispatched_reg <= dispatched_reg + 16'd1;
        empty_slot[dispatched_reg[SLOT_WIDTH-1:0]] <= job_empty;
        capacity_slot[dispatched_reg[SLOT_WIDTH-1:0]] <= job_capacity;
      end
      if (grp_end) begin
        grp_ends_reg <= grp_ends_reg + 16'd1;
        read_error_slot[grp_slot] <= grp_read_error;
      end
      if (run_end) begin
        run_ends_reg <= run_ends_reg + 16'd1;
      end
      if (walk_end) begin
        walk_ends_reg <= walk_ends_reg + 16'd1;
      end
      if (cmd_end) begin
        cmd_ends_reg <= cmd_ends_reg + 16'd1;
        label_overflow_slot[cmd_slot] <= cmd_label_overflow;
        emits_slot[cmd_slot] <= emits_reg;
        emits_reg <= 24'd0;
      end else if (cmd_fire && cmd_kind == CMD_EMIT) begin
        emits_reg <= emits_reg + 24'd1;
      end
      if (rec_end) begin
        rec_ends_reg <= rec_ends_reg + 16'd1;
        records_slot[rec_slot] <= records_reg;
        records_reg <= 24'd0;
      end else if (rec_fire) begin
        records_reg <= records_reg + 24'd1;
      end
      if (retire_valid) begin
        retired_reg <= retired_reg + 16'd1;
      end
      if (walk_end) begin
        pool_check_reg <= 1'b1;
      end else if (alloc_take) begin
        pool_check_reg <= 1'b0;
      end
    end
  end

  wire [15:0] jobs_in_flight = dispatched_reg - retired_reg;
  wire [15:0] walk_ends_pending = run_ends_reg - walk_ends_reg;

  // JOB ORDER
  assert_dispatch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_in_flight <= IN_FLIGHT_LIMIT)
  else $error("csw_ccl: more than eight jobs between dispatch and retirement");

  assert_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_end |-> dispatched_reg != grp_ends_reg)
  else $error("csw_ccl: a fetch marker without a dispatched job");

  assert_runs_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_end |-> grp_ends_reg != run_ends_reg)
  else $error("csw_ccl: a run marker ahead of its fetch marker");

  assert_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_end |-> run_ends_reg != cmd_ends_reg)
  else $error("csw_ccl: a command marker ahead of its run marker");

  assert_stats_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_end |-> cmd_ends_reg != rec_ends_reg)
  else $error("csw_ccl: a record marker ahead of its command marker");

  assert_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> rec_ends_reg != retired_reg)
  else $error("csw_ccl: a retirement ahead of its record marker");

  // ONE JOB IN THE WALK
  // Between a job's run marker and the walk's end of that job, when its
  // MARKER command is queued, the walk takes nothing of the next job. The
  // output queue may still hold the job's last commands after that.
  assert_walk_one_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_ends_pending <= 16'd1)
  else $error("csw_ccl: the walk holds two job ends");

  assert_walk_end_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_end |-> run_ends_reg != walk_ends_reg || run_end)
  else $error("csw_ccl: the walk ended a job before taking its run marker");

  assert_walk_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_fire && run_kind != RUN_MARKER |-> run_ends_reg == walk_ends_reg)
  else $error("csw_ccl: the walk took a run of the next job before ending the last one");

  assert_walk_final_end :
  assert property (@(posedge clk) disable iff (!rst_n) walk_final_end |-> walk_end)
  else $error("csw_ccl: a normal job end without its MARKER command");

  // FLAGS ALONG THE CHAIN
  assert_empty_job_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_end && empty_slot[grp_slot] |-> !grp_read_error)
  else $error("csw_ccl: an empty job with a read error");

  assert_run_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_end |-> run_read_error == read_error_slot[run_slot])
  else $error("csw_ccl: run marker read error differs from the fetch marker");

  assert_cmd_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_end |-> cmd_read_error == read_error_slot[cmd_slot])
  else $error("csw_ccl: command marker read error differs from the fetch marker");

  assert_rec_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_end |-> rec_read_error == read_error_slot[rec_slot] &&
      rec_label_overflow == label_overflow_slot[rec_slot])
  else $error("csw_ccl: record marker flags differ from the command marker");

  assert_retire_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_read_error == read_error_slot[retire_slot] &&
      retire_label_overflow == label_overflow_slot[retire_slot])
  else $error("csw_ccl: retirement flags differ from the job's marker");

  // COUNTS AT RETIREMENT
  assert_found_emitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_found == emits_slot[retire_slot] &&
      retire_found == records_slot[retire_slot])
  else $error("csw_ccl: FOUND differs from the job's emitted records");

  assert_counts_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_filtered <= retire_found &&
      retire_written == ((retire_found - retire_filtered > capacity_slot[retire_slot]) ?
                         capacity_slot[retire_slot] : retire_found - retire_filtered) &&
      retire_capacity == (retire_found - retire_filtered > capacity_slot[retire_slot]))
  else $error("csw_ccl: WRITTEN or CAPACITY differs from the kept count and the capacity");

  assert_empty_job_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && empty_slot[retire_slot] |-> retire_found == 24'd0 && !retire_read_error &&
      !retire_write_error && !retire_label_overflow && !retire_capacity)
  else $error("csw_ccl: an empty job retired with counts or flags");

  // LABEL POOL
  // A job that ends normally has freed every label once its final end-of-row
  // work is done. The first allocation after any job's end, or after reset,
  // also finds every label free, which covers the rebuild after an error.
  assert_pool_full_at_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_final_end |-> live_count == 0 && !alloc_exhausted)
  else $error("csw_ccl: labels still live after the final end-of-row work of a job");

  assert_pool_full_at_job_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && pool_check_reg |-> live_count == 0 && !alloc_exhausted)
  else $error("csw_ccl: labels still live at the first allocation of a job");

  // COVER
  cover_back_to_back_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) jobs_in_flight >= 16'd3);

  cover_overflow_job :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_end && cmd_label_overflow);

  cover_read_error_job :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_end && cmd_read_error);

endmodule
