`timescale 1ns / 1ps
`include "csw_ccl_defs.vh"

module tb;
  import csw_ccl_model_pkg::*;
  import csw_ccl_uf_jobs_pkg::*;

  parameter int MAX_WIDTH = 4096;
  parameter int LABELS = 1024;
  parameter int TEST = 0;  // see csw_ccl_uf_jobs_pkg
  parameter int JOBS = 100;
  parameter int FIRST_MASK = 0;  // exhaustive tests: masks FIRST_MASK .. LAST_MASK
  parameter int LAST_MASK = 65535;
  parameter longint WATCHDOG_CYCLES = 64'd50_000_000;
  parameter int MIN_RESET = 1;  // shortest reset pulse of the reset test, in cycles

  localparam int LABEL_WIDTH = $clog2(LABELS);
  localparam int RUN_INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam int COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  // No handshake on any stream for this long while a job is open is a hang. A row
  // end and a rebuild each take about LABELS cycles.
  localparam int IDLE_LIMIT = 4 * LABELS + 4000;
  localparam int JOBS_AHEAD = 6;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_push = 1'b0;
  logic job_connect8 = 1'b0;
  wire job_ready;

  logic run_valid = 1'b0;
  wire run_ready;
  logic [`CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind = '0;
  logic run_read_error = 1'b0;
  logic [COORD_WIDTH-1:0] run_row = '0;
  logic [COORD_WIDTH-1:0] run_start = '0;
  logic [COORD_WIDTH-1:0] run_end = '0;
  logic [`CSW_CCL_ROW_AREA_WIDTH-1:0] run_area = '0;
  logic [`CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x = '0;
  logic [`CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2 = '0;
  logic [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value = '0;

  wire alloc_valid;
  wire [LABEL_WIDTH-1:0] alloc_label;
  wire alloc_exhausted;
  wire alloc_take;
  wire free_valid;
  wire [LABEL_WIDTH-1:0] free_label;
  wire parent_rd_en;
  wire [LABEL_WIDTH-1:0] parent_rd_label;
  wire [LABEL_WIDTH-1:0] parent_rd_root;
  wire lastrun_rd_en;
  wire lastrun_rd_parity;
  wire [LABEL_WIDTH-1:0] lastrun_rd_label;
  wire [RUN_INDEX_WIDTH-1:0] lastrun_rd_index;
  wire lastrun_wr_en;
  wire lastrun_wr_parity;
  wire [LABEL_WIDTH-1:0] lastrun_wr_label;
  wire [RUN_INDEX_WIDTH-1:0] lastrun_wr_index;
  wire merge_valid;
  wire merge_parity;
  wire [LABEL_WIDTH-1:0] merge_loser;
  wire [LABEL_WIDTH-1:0] merge_winner;
  wire row_end_valid;
  wire row_end_parity;
  wire row_end_ready;
  wire rebuild_valid;
  wire rebuild_ready;
  wire tables_ready;
  wire init_done;

  wire cmd_valid;
  wire cmd_ready;
  wire [`CSW_CCL_CMD_KIND_WIDTH-1:0] cmd_kind;
  wire [LABEL_WIDTH-1:0] cmd_label;
  wire cmd_fresh;
  wire [COORD_WIDTH-1:0] cmd_row;
  wire [`CSW_CCL_ROW_AREA_WIDTH-1:0] cmd_area;
  wire [COORD_WIDTH-1:0] cmd_xmin;
  wire [COORD_WIDTH-1:0] cmd_xmax;
  wire [`CSW_CCL_ROW_SUM_X_WIDTH-1:0] cmd_sum_x;
  wire [`CSW_CCL_ROW_SUM_X2_WIDTH-1:0] cmd_sum_x2;
  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] cmd_sum_value;
  wire cmd_read_error;
  wire cmd_label_overflow;

  wire rec_valid;
  logic rec_ready = 1'b0;
  wire rec_marker;
  wire rec_read_error;
  wire rec_label_overflow;
  wire [`CSW_CCL_AREA_WIDTH-1:0] rec_area;
  wire [COORD_WIDTH-1:0] rec_xmin;
  wire [COORD_WIDTH-1:0] rec_xmax;
  wire [COORD_WIDTH-1:0] rec_ymin;
  wire [COORD_WIDTH-1:0] rec_ymax;
  wire [`CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_x;
  wire [`CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_y;
  wire [`CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_x2;
  wire [`CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_y2;
  wire [`CSW_CCL_SUM_XY_WIDTH-1:0] rec_sum_xy;
  wire [`CSW_CCL_SUM_VALUE_WIDTH-1:0] rec_sum_value;

  always #1.302 clk = ~clk;

  // UNITS
  csw_ccl_walk #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_connect8(job_connect8),
      .job_ready(job_ready),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_kind(run_kind),
      .run_read_error(run_read_error),
      .run_row(run_row),
      .run_start(run_start),
      .run_end(run_end),
      .run_area(run_area),
      .run_sum_x(run_sum_x),
      .run_sum_x2(run_sum_x2),
      .run_sum_value(run_sum_value),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
      .lastrun_wr_en(lastrun_wr_en),
      .lastrun_wr_parity(lastrun_wr_parity),
      .lastrun_wr_label(lastrun_wr_label),
      .lastrun_wr_index(lastrun_wr_index),
      .merge_valid(merge_valid),
      .merge_parity(merge_parity),
      .merge_loser(merge_loser),
      .merge_winner(merge_winner),
      .row_end_valid(row_end_valid),
      .row_end_parity(row_end_parity),
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_label(cmd_label),
      .cmd_fresh(cmd_fresh),
      .cmd_row(cmd_row),
      .cmd_area(cmd_area),
      .cmd_xmin(cmd_xmin),
      .cmd_xmax(cmd_xmax),
      .cmd_sum_x(cmd_sum_x),
      .cmd_sum_x2(cmd_sum_x2),
      .cmd_sum_value(cmd_sum_value),
      .cmd_read_error(cmd_read_error),
      .cmd_label_overflow(cmd_label_overflow)
  );

  csw_ccl_labels #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_labels (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
      .lastrun_wr_en(lastrun_wr_en),
      .lastrun_wr_parity(lastrun_wr_parity),
      .lastrun_wr_label(lastrun_wr_label),
      .lastrun_wr_index(lastrun_wr_index),
      .merge_valid(merge_valid),
      .merge_parity(merge_parity),
      .merge_loser(merge_loser),
      .merge_winner(merge_winner),
      .row_end_valid(row_end_valid),
      .row_end_parity(row_end_parity),
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .init_done(init_done)
  );

  csw_ccl_stats #(
      .LABELS(LABELS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_label(cmd_label),
      .cmd_fresh(cmd_fresh),
      .cmd_row(cmd_row),
      .cmd_area(cmd_area),
      .cmd_xmin(cmd_xmin),
      .cmd_xmax(cmd_xmax),
      .cmd_sum_x(cmd_sum_x),
      .cmd_sum_x2(cmd_sum_x2),
      .cmd_sum_value(cmd_sum_value),
      .cmd_read_error(cmd_read_error),
      .cmd_label_overflow(cmd_label_overflow),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_marker(rec_marker),
      .rec_read_error(rec_read_error),
      .rec_label_overflow(rec_label_overflow),
      .rec_area(rec_area),
      .rec_xmin(rec_xmin),
      .rec_xmax(rec_xmax),
      .rec_ymin(rec_ymin),
      .rec_ymax(rec_ymax),
      .rec_sum_x(rec_sum_x),
      .rec_sum_y(rec_sum_y),
      .rec_sum_x2(rec_sum_x2),
      .rec_sum_y2(rec_sum_y2),
      .rec_sum_xy(rec_sum_xy),
      .rec_sum_value(rec_sum_value)
  );

  // STREAM RULES AT THE TESTBENCH BOUNDARY
  job_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);

  rec_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid &&
      $stable(
      {
        rec_marker,
        rec_read_error,
        rec_label_overflow,
        rec_area,
        rec_xmin,
        rec_xmax,
        rec_ymin,
        rec_ymax,
        rec_sum_x,
        rec_sum_y,
        rec_sum_x2,
        rec_sum_y2,
        rec_sum_xy,
        rec_sum_value
      }
  ));

  cmd_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid &&
      $stable(
      {
        cmd_kind,
        cmd_label,
        cmd_fresh,
        cmd_row,
        cmd_area,
        cmd_xmin,
        cmd_xmax,
        cmd_sum_x,
        cmd_sum_x2,
        cmd_sum_value,
        cmd_read_error,
        cmd_label_overflow
      }
  ));

  no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rec_valid && !cmd_valid && !run_ready);

  // BOOKKEEPING
  longint cycle = 0;
  int errors = 0;
  int jobs_submitted = 0;
  int jobs_checked = 0;
  int jobs_dropped = 0;  // cut off by a reset
  int records_checked = 0;
  int idle_cycles = 0;
  int gap_percent = 0;
  int epoch = 0;
  int stall_percent = 0;
  int long_stall_min = 0;  // stall lengths of the long-stall mode, 0 when off
  int long_stall_max = 0;
  int ready_window_max = 1;
  bit measure_rows = 1'b0;
  string case_dir;
  string test_name;

  mailbox #(uf_job) push_box = new(JOBS_AHEAD);
  mailbox #(uf_job) stream_box = new();
  uf_job expect_queue[$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $display("CSW_ERROR %s", message);
  endfunction

  // JOB CONTEXT
  initial begin : pusher
    uf_job job;
    forever begin
      push_box.get(job);
      // Ready is sampled after a cycle without a push, so the level it shows is current.
      do @(posedge clk); while (!(rst_n && init_done && job_ready) && job.epoch == epoch);
      if (job.epoch != epoch) begin
        jobs_dropped++;
        continue;
      end
      job_push <= 1'b1;
      job_connect8 <= job.connect8;
      expect_queue.push_back(job);
      stream_box.put(job);
      @(posedge clk);
      job_push <= 1'b0;
    end
  end

  // RUN STREAM
  // Row y ends when the walk takes its ROW_END.
  function automatic void check_row_time(uf_job job, int row);
    longint interval;
    longint bound;
    longint slack;
    longint previous_unions;
    if (row == 0) interval = cycle - job.first_offer_cycle;
    else interval = cycle - job.last_row_end_cycle;
    job.last_row_end_cycle = cycle;
    if (!job.measure_rows) return;
    previous_unions = 0;
    if (row >= 1) previous_unions = job.model.unions[row-1];
    if (row >= 2 && job.model.unions[row-2] > previous_unions)
      previous_unions = job.model.unions[row-2];
    bound = longint'(job.model.runs[row]) + previous_unions + `CSW_CCL_REFILL_LATENCY;
    if (row >= 1) bound += job.model.runs[row-1];
    slack = bound - interval;
    if (row == 0 || slack < job.worst_slack) begin
      job.worst_slack = slack;
      job.worst_row = row;
    end
    if (slack < 0)
      fail($sformatf("%s: row %0d took %0d cycles, bound %0d", job.name, row, interval, bound));
  endfunction

  // Jobs are flattened into one queue of entries, each with its job, so that one clocked
  // block drives the stream and assigns run_valid once an edge.
  uf_run_t pending_entries[$];
  uf_job pending_jobs[$];
  bit pending_first[$];
  int gap_left = 0;

  initial begin : streamer
    uf_job job;
    uf_run_t entries[$];
    forever begin
      stream_box.get(job);
      if (job.epoch != epoch) continue;
      build_stream(job, entries);
      foreach (entries[i]) begin
        pending_entries.push_back(entries[i]);
        pending_jobs.push_back(job);
        pending_first.push_back(i == 0);
      end
    end
  end

  always @(posedge clk) begin : run_driver
    bit valid_next;
    valid_next = run_valid;
    if (run_valid && run_ready && rst_n) begin
      if (run_kind == `CSW_CCL_RUN_ROW_END) check_row_time(pending_jobs[0], int'(run_row));
      void'(pending_entries.pop_front());
      void'(pending_jobs.pop_front());
      void'(pending_first.pop_front());
      valid_next = 1'b0;
      if (gap_percent != 0 && $urandom_range(99) < gap_percent) gap_left = $urandom_range(4, 1);
    end
    while (pending_jobs.size() != 0 && pending_jobs[0].epoch != epoch) begin
      void'(pending_entries.pop_front());
      void'(pending_jobs.pop_front());
      void'(pending_first.pop_front());
      valid_next = 1'b0;
    end
    if (!rst_n) valid_next = 1'b0;
    if (!valid_next && gap_left > 0) begin
      gap_left--;
    end else if (!valid_next && pending_entries.size() != 0) begin
      if (pending_first[0]) pending_jobs[0].first_offer_cycle = cycle;
      run_kind <= pending_entries[0].kind;
      run_read_error <= pending_entries[0].read_error;
      run_row <= pending_entries[0].row[COORD_WIDTH-1:0];
      run_start <= pending_entries[0].start[COORD_WIDTH-1:0];
      run_end <= pending_entries[0].stop[COORD_WIDTH-1:0];
      run_area <= pending_entries[0].area[`CSW_CCL_ROW_AREA_WIDTH-1:0];
      run_sum_x <= pending_entries[0].sum_x[`CSW_CCL_ROW_SUM_X_WIDTH-1:0];
      run_sum_x2 <= pending_entries[0].sum_x2[`CSW_CCL_ROW_SUM_X2_WIDTH-1:0];
      run_sum_value <= pending_entries[0].sum_value[`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0];
      valid_next = 1'b1;
    end
    run_valid <= valid_next;
  end

  // RECORDS
  initial begin : ready_driver
    int stall;
    int window;
    stall = 0;
    window = 0;
    forever begin
      @(posedge clk);
      if (long_stall_max != 0) begin
        // Short ready windows between stalls of hundreds to thousands of cycles
        if (stall > 0) begin
          stall--;
          rec_ready <= 1'b0;
        end else if (window > 0) begin
          window--;
          rec_ready <= 1'b1;
        end else begin
          stall  = $urandom_range(long_stall_max, long_stall_min);
          window = $urandom_range(ready_window_max, 1);
          rec_ready <= 1'b0;
        end
      end else if (stall > 0) begin
        stall--;
        rec_ready <= 1'b0;
      end else if (stall_percent != 0 && $urandom_range(99) < stall_percent) begin
        // Mostly short stalls, now and then a long one
        stall = ($urandom_range(15) == 0) ? $urandom_range(60, 20) : $urandom_range(3);
        rec_ready <= 1'b0;
      end else begin
        rec_ready <= 1'b1;
      end
    end
  end

  function automatic csw_ccl_blob_t seen_record();
    csw_ccl_blob_t blob;
    blob.area = rec_area;
    blob.xmin = rec_xmin;
    blob.xmax = rec_xmax;
    blob.ymin = rec_ymin;
    blob.ymax = rec_ymax;
    blob.sum_x = rec_sum_x;
    blob.sum_y = rec_sum_y;
    blob.sum_x2 = rec_sum_x2;
    blob.sum_y2 = rec_sum_y2;
    blob.sum_xy = rec_sum_xy;
    blob.sum_value = rec_sum_value;
    return blob;
  endfunction

  function automatic void job_error(uf_job job, string message);
    job.errors++;
    if (job.errors <= 8) fail($sformatf("%s: %s", job.name, message));
    else errors++;
  endfunction

  function automatic void finish_job(uf_job job);
    int expected_records;
    expected_records = job.model.found.size();
    if (job.seen.size() != expected_records)
      job_error(job, $sformatf("%0d records, expected %0d", job.seen.size(), expected_records));
    if (rec_read_error != job.model.read_error)
      job_error(job, $sformatf("marker read error %0d, expected %0d", rec_read_error,
                               job.model.read_error));
    if (rec_label_overflow != job.model.label_overflow)
      job_error(job, $sformatf("marker label overflow %0d, expected %0d", rec_label_overflow,
                               job.model.label_overflow));
    if (job.errors != 0) write_case(job, case_dir, test_name);
    if (job.measure_rows) report_rows(job);
    sample_job_coverage(job);
    jobs_checked++;
  endfunction

  longint worst_slack = 64'h7FFF_FFFF_FFFF_FFFF;
  string worst_slack_place;

  function automatic void report_rows(uf_job job);
    longint cycles;
    longint pixels;
    if (job.worst_slack < worst_slack) begin
      worst_slack = job.worst_slack;
      worst_slack_place = $sformatf("%s row %0d", job.name, job.worst_row);
    end
    if (TEST == TEST_ROW_BOUND_RANDOM) return;
    cycles = cycle - job.first_offer_cycle;
    pixels = longint'(job.width) * job.height;
    $display("CSW_MEASURE %s worst_row_slack %0d row %0d", job.name, job.worst_slack,
             job.worst_row);
    $display("CSW_MEASURE %s cycles %0d pixels %0d cycles_per_pixel %0.3f", job.name, cycles,
             pixels, real'(cycles) / real'(pixels));
  endfunction

  always @(posedge clk) begin : record_monitor
    uf_job job;
    csw_ccl_blob_t seen;
    if (rst_n && rec_valid && rec_ready) begin
      idle_cycles = 0;
      if (expect_queue.size() == 0) begin
        fail("record or marker with no job open");
      end else begin
        job = expect_queue[0];
        if (rec_marker) begin
          finish_job(job);
          void'(expect_queue.pop_front());
        end else begin
          seen = seen_record();
          job.seen.push_back(seen);
          if (job.seen.size() > job.model.found.size()) begin
            job_error(job, $sformatf("extra record %0d: %s", job.seen.size() - 1,
                                     csw_ccl_model::blob_to_string(seen)));
          end else if (blob_difference(seen, job.model.found[job.seen.size()-1]) != "") begin
            job_error(job, $sformatf("record %0d differs in %s: %s, expected %s",
                                     job.seen.size() - 1,
                                     blob_difference(seen, job.model.found[job.seen.size()-1]),
                                     csw_ccl_model::blob_to_string(seen),
                                     csw_ccl_model::blob_to_string(
                                     job.model.found[job.seen.size()-1])));
          end else begin
            records_checked++;
          end
        end
      end
    end
  end

  // PROGRESS WATCHDOG
  always @(posedge clk) begin : watchdog
    // Cycles with rec_ready low are not counted, because the long stalls hold every stream.
    if ((run_valid && run_ready) || (cmd_valid && cmd_ready) || (rec_valid && rec_ready)
        || expect_queue.size() == 0)
      idle_cycles = 0;
    else if (rec_ready) idle_cycles++;
    if (idle_cycles == IDLE_LIMIT) begin
      fail($sformatf("watchdog: no progress for %0d cycles in job %s", IDLE_LIMIT,
                     expect_queue[0].name));
      write_case(expect_queue[0], case_dir, test_name);
      finish_test();
    end
    if (cycle == WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog: test not finished after %0d cycles", WATCHDOG_CYCLES));
      finish_test();
    end
  end

  // BACKPRESSURE REACH
  // A stall of 100 cycles or more counts as full when, at its end, both the command and the
  // run stream have been held for at least FULL_STREAK cycles.
  localparam int FULL_STREAK = 32;
  int stall_length = 0;
  int cmd_held = 0;
  int run_held = 0;
  int long_stalls = 0;
  int full_stalls = 0;
  int longest_stall = 0;

  always @(posedge clk) begin : backpressure_monitor
    if (!rst_n || rec_ready) begin
      if (stall_length >= 100) begin
        long_stalls++;
        if (cmd_held >= FULL_STREAK && run_held >= FULL_STREAK) full_stalls++;
      end
      if (stall_length > longest_stall) longest_stall = stall_length;
      stall_length = 0;
      cmd_held = 0;
      run_held = 0;
    end else begin
      stall_length++;
      cmd_held = (cmd_valid && !cmd_ready) ? cmd_held + 1 : 0;
      run_held = (run_valid && !run_ready) ? run_held + 1 : 0;
    end
  end

  // COVERAGE
  // Counted here as well because the simulator prints no covergroup report.
  covergroup row_cg with function sample (int unions, int completions, int depth);
    unions_cp: coverpoint unions {
      bins none = {0};
      bins one = {1};
      bins few = {[2 : 7]};
      bins many = {[8 : $]};
    }
    completions_cp: coverpoint completions {
      bins none = {0};
      bins one = {1};
      bins few = {[2 : 7]};
      bins many = {[8 : $]};
    }
    depth_cp: coverpoint depth {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins three_to_seven = {[3 : 7]};
      bins eight_or_more = {[8 : $]};
    }
    unions_completions: cross unions_cp, completions_cp;
  endgroup

  covergroup job_cg with function sample (bit connect8, bit overflow, bit read_error);
    connect8_cp: coverpoint connect8;
    overflow_cp: coverpoint overflow;
    read_error_cp: coverpoint read_error;
    ending_cross: cross connect8_cp, overflow_cp, read_error_cp;
  endgroup

  covergroup row_event_cg with function sample (bit reuse, bit chained_merge, bit two_chains);
    reuse_cp: coverpoint reuse;
    chained_merge_cp: coverpoint chained_merge;
    two_chains_cp: coverpoint two_chains;
  endgroup

  row_cg row_cov = new();
  job_cg job_cov = new();
  row_event_cg row_event_cov = new();

  int union_hits[4];
  int completion_hits[4];
  int depth_hits[5];
  int deepest_nesting = 0;  // most classes open at once in a previous row
  int ending_hits[8];
  int reuse_rows;
  int chained_merge_rows;
  int two_chain_rows;
  int rows_seen;

  function automatic int small_bin(int count);
    if (count == 0) return 0;
    if (count == 1) return 1;
    if (count < 8) return 2;
    return 3;
  endfunction

  function automatic int depth_bin(int depth);
    if (depth <= 2) return depth;
    if (depth < 8) return 3;
    return 4;
  endfunction

  function automatic void sample_job_coverage(uf_job job);
    int depth[];
    int walks;
    if (job.height == 0) return;
    job_cov.sample(job.connect8, job.model.label_overflow, job.model.read_error);
    ending_hits[{job.connect8, job.model.label_overflow, job.model.read_error}]++;
    if (job.model.read_error || job.model.label_overflow) return;
    stack_depths(job, depth);
    walks = job.height + 1;
    for (int y = 0; y < walks; y++) begin
      int unions;
      int completions;
      int nesting;
      unions = job.model.unions[y];
      completions = job.model.completions[y];
      nesting = (y == 0) ? 0 : depth[y-1];
      if (nesting > deepest_nesting) deepest_nesting = nesting;
      row_cov.sample(unions, completions, nesting);
      union_hits[small_bin(unions)]++;
      completion_hits[small_bin(completions)]++;
      depth_hits[depth_bin(nesting)]++;
    end
  endfunction

  // Label reuse, chained merges and classes committed twice, per row
  bit freed_in_row[LABELS];
  bit won_in_row[LABELS];
  bit committed_in_row[LABELS];
  bit row_reuse;
  bit row_chained_merge;
  bit row_two_chains;

  always @(posedge clk) begin : row_events
    if (!rst_n) begin
      freed_in_row = '{default: 1'b0};
      won_in_row = '{default: 1'b0};
      committed_in_row = '{default: 1'b0};
      row_reuse = 1'b0;
      row_chained_merge = 1'b0;
      row_two_chains = 1'b0;
    end else begin
      if (alloc_take && freed_in_row[alloc_label]) row_reuse = 1'b1;
      if (free_valid) freed_in_row[free_label] = 1'b1;
      if (merge_valid && won_in_row[merge_loser]) row_chained_merge = 1'b1;
      if (merge_valid) won_in_row[merge_winner] = 1'b1;
      if (cmd_valid && cmd_ready && cmd_kind == `CSW_CCL_CMD_COMMIT) begin
        if (committed_in_row[cmd_label] && !cmd_fresh) row_two_chains = 1'b1;
        committed_in_row[cmd_label] = 1'b1;
      end
      if (row_end_valid && row_end_ready) begin
        row_event_cov.sample(row_reuse, row_chained_merge, row_two_chains);
        reuse_rows += int'(row_reuse);
        chained_merge_rows += int'(row_chained_merge);
        two_chain_rows += int'(row_two_chains);
        rows_seen++;
        freed_in_row = '{default: 1'b0};
        won_in_row = '{default: 1'b0};
        committed_in_row = '{default: 1'b0};
        row_reuse = 1'b0;
        row_chained_merge = 1'b0;
        row_two_chains = 1'b0;
      end
    end
  end

  function automatic void report_coverage();
    $display("CSW_COVER tb unions_per_row 0:%0d 1:%0d 2-7:%0d 8+:%0d", union_hits[0],
             union_hits[1], union_hits[2], union_hits[3]);
    $display("CSW_COVER tb completions_per_row 0:%0d 1:%0d 2-7:%0d 8+:%0d",
             completion_hits[0], completion_hits[1], completion_hits[2], completion_hits[3]);
    $display("CSW_COVER tb stack_depth 0:%0d 1:%0d 2:%0d 3-7:%0d 8+:%0d deepest:%0d",
             depth_hits[0], depth_hits[1], depth_hits[2], depth_hits[3], depth_hits[4],
             deepest_nesting);
    $display("CSW_COVER tb job_endings c4:%0d c4_read_error:%0d c4_overflow:%0d c4_both:%0d",
             ending_hits[0], ending_hits[1], ending_hits[2], ending_hits[3]);
    $display("CSW_COVER tb job_endings c8:%0d c8_read_error:%0d c8_overflow:%0d c8_both:%0d",
             ending_hits[4], ending_hits[5], ending_hits[6], ending_hits[7]);
    $display("CSW_COVER tb rows %0d label_reused_in_row %0d winner_lost_later_in_row %0d",
             rows_seen, reuse_rows, chained_merge_rows);
    $display("CSW_COVER tb rows_with_two_chains_of_one_class %0d", two_chain_rows);
  endfunction

  // TEST FLOW
  task automatic submit(uf_job job);
    job.epoch = epoch;
    job.model.labels = LABELS;
    // A job of no rows is a marker alone, as a bad descriptor reaches the walk.
    if (job.height != 0) job.model.run();
    job.measure_rows = measure_rows;
    jobs_submitted++;
    push_box.put(job);
  endtask

  task automatic drain();
    while (jobs_checked + jobs_dropped != jobs_submitted) @(posedge clk);
  endtask

  // Reset in the middle of traffic. Every job not yet finished is dropped, and the jobs
  // still queued in the testbench are skipped by their epoch.
  // rst_n changes at the falling edge. Raised at the rising edge that samples the
  // last reset cycle, it would switch the checkers' disable off while their sampled
  // values still predate a one-cycle reset.
  task automatic reset_units(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    epoch++;
    repeat (cycles) @(posedge clk);
    jobs_dropped += expect_queue.size();
    expect_queue.delete();
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic finish_test();
    check_goals();
    report_coverage();
    if (long_stalls != 0)
      $display("CSW_MEASURE tb record_stalls_over_100_cycles %0d full %0d longest %0d",
               long_stalls, full_stalls, longest_stall);
    if (measure_rows)
      $display("CSW_MEASURE tb worst_row_slack %0d in %s", worst_slack, worst_slack_place);
    $display("CSW_MEASURE tb jobs %0d records %0d cycles %0d", jobs_checked, records_checked,
             cycle);
    if (jobs_dropped != 0) $display("CSW_MEASURE tb jobs_cut_by_reset %0d", jobs_dropped);
    if (errors == 0 && jobs_checked + jobs_dropped == jobs_submitted)
      $display("CSW_TEST_RESULT PASS");
    else begin
      if (jobs_checked + jobs_dropped != jobs_submitted)
        $display("CSW_ERROR %0d of %0d jobs not finished",
                 jobs_submitted - jobs_checked - jobs_dropped, jobs_submitted);
      $display("CSW_TEST_RESULT FAIL");
    end
    $finish;
  endtask

  `include "csw_ccl_uf_tests.svh"

  initial begin : main
    if (!$value$plusargs("uf_cases=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("uf_name=%s", test_name)) test_name = "ccl_uf";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);
    run_test();
    drain();
    finish_test();
  end

endmodule
