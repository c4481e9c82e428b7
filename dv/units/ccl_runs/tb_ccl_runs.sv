`timescale 1ns / 1ps
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module tb;
  parameter int LANES = 16;
  parameter int MODE = 0;  // 0 random jobs, 1 rate, 2 reset under traffic
  parameter int JOBS = 200;
  parameter int WATCHDOG_CYCLES = 3000000;

  localparam int MAX_WIDTH = 4096;
  localparam int RATE_SLACK = 24;  // pipeline fill from the first group to the first run

  typedef struct {
    bit [1:0]  format;
    bit [15:0] lo;
    bit [15:0] hi;
    int        width;
    int        height;
    bit        empty;
    bit        read_error;
    int        received;  // pixels received before the error, in raster order
  } job_t;

  typedef struct {
    bit [1:0]  kind;
    bit        read_error;
    int        row;
    int        start;
    int        stop;
    longint    area;
    longint    sum_x;
    longint    sum_x2;
    longint    sum_value;
  } item_t;

  typedef struct {
    bit                marker;
    bit                read_error;
    int                row;
    int                column;
    bit [LANES-1:0]    lane_valid;
    bit [LANES*16-1:0] pixels;
  } group_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_push = 1'b0;
  logic [1:0] job_format = '0;
  logic [15:0] job_window_lo = '0;
  logic [15:0] job_window_hi = '0;
  logic [15:0] job_width = '0;
  wire job_ready;
  logic grp_valid = 1'b0;
  wire grp_ready;
  logic grp_marker = 1'b0;
  logic grp_read_error = 1'b0;
  logic [LANES*16-1:0] grp_pixels = '0;
  logic [LANES-1:0] grp_lane_valid = '0;
  logic [15:0] grp_row = '0;
  logic [15:0] grp_column = '0;
  wire run_valid;
  logic run_ready = 1'b0;
  wire [1:0] run_kind;
  wire run_read_error;
  wire [11:0] run_row;
  wire [11:0] run_start;
  wire [11:0] run_end;
  wire [12:0] run_area;
  wire [22:0] run_sum_x;
  wire [34:0] run_sum_x2;
  wire [27:0] run_sum_value;

  csw_ccl_runs #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_format(job_format),
      .job_window_lo(job_window_lo),
      .job_window_hi(job_window_hi),
      .job_width(job_width),
      .job_ready(job_ready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column),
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
      .run_sum_value(run_sum_value)
  );

  always #1 clk = ~clk;

  // TEST STATE
  job_t jobs[$];
  group_t groups[$];
  item_t expected[$];
  int group_job[$];  // job of each queued group
  longint cycle = 0;
  int errors = 0;
  int items_seen = 0;
  int markers_seen = 0;
  int markers_expected = 0;
  int contexts_pushed = 0;
  int grp_valid_percent = 80;
  int run_ready_percent = 70;
  bit reset_pending = 1'b0;
  bit push_now = 1'b0;  // push at the next chance whatever the random gap

  // Rate probes
  longint rate_bound = 0;
  longint first_group_time = -1;
  longint first_run_time = -1;
  longint last_marker_time = -1;
  longint rate_pixels = 0;

  task automatic fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endtask

  // REFERENCE MODEL
  function automatic bit [15:0] format_mask(input bit [1:0] format);
    case (format)
      2'd0: return 16'h00ff;
      2'd1: return 16'h03ff;
      2'd2: return 16'h0fff;
      default: return 16'hffff;
    endcase
  endfunction

  // Expected stream of one job, with the cycles the rate rule allows it
  task automatic model_job(input job_t job, input bit [15:0] image[], output longint bound);
    item_t item;
    bit fg[];
    int rows;
    bound = 1;
    if (job.empty) begin
      item = '{kind: `CSW_CCL_RUN_MARKER, read_error: job.read_error, default: 0};
      expected.push_back(item);
      return;
    end
    fg = new[job.width * job.height];
    for (int p = 0; p < job.width * job.height; p++) begin
      bit [15:0] v = image[p] & format_mask(job.format);
      fg[p] = (v >= job.lo) && (v <= job.hi);
    end
    for (int y = 0; y < job.height; y++) begin
      int row_base = y * job.width;
      bit whole = (row_base + job.width <= job.received);
      if (row_base >= job.received && !(row_base == 0 && job.received == 0 && !job.read_error)) break;
      for (int x = 0; x < job.width; x++) begin
        if (fg[row_base+x] && (x == 0 || !fg[row_base+x-1])) begin
          int e = x;
          while (e + 1 < job.width && fg[row_base+e+1]) e++;
          // A run is sent once the pixel after it, or the row end, is received
          if ((e == job.width - 1) ? whole : (row_base + e + 1 < job.received)) begin
            item = '{kind: `CSW_CCL_RUN_RUN, row: y, start: x, stop: e, default: 0};
            for (int c = x; c <= e; c++) begin
              item.area++;
              item.sum_x += c;
              item.sum_x2 += longint'(c) * c;
              item.sum_value += image[row_base+c] & format_mask(job.format);
            end
            expected.push_back(item);
          end
        end
      end
      if (whole) begin
        item = '{kind: `CSW_CCL_RUN_ROW_END, row: y, default: 0};
        expected.push_back(item);
      end
    end
    item = '{kind: `CSW_CCL_RUN_MARKER, read_error: job.read_error, default: 0};
    expected.push_back(item);

    // max(1, k) cycles a group for k run ends in it, a row end a row
    rows = job.height;
    for (int y = 0; y < rows; y++) begin
      for (int c = 0; c < job.width; c += LANES) begin
        int ends = 0;
        for (int x = c; x < c + LANES && x < job.width; x++) begin
          if (fg[y*job.width+x] && (x == job.width - 1 || !fg[y*job.width+x+1])) ends++;
        end
        bound += (ends > 1) ? ends : 1;
      end
      bound += 1;
    end
  endtask

  // STIMULUS
  // Mask patterns: random runs, stripes of a given period, all or nothing
  function automatic bit pattern_bit(input int kind, input int x, input int y, input int period,
                                     inout bit state, input int flip);
    case (kind)
      0: begin
        if (($urandom % 100) < flip) state = !state;
        return state;
      end
      1: return ((x + y) % period) == 0;
      2: return ((x / period) + y) % 2 == 0;
      3: return 1'b1;
      4: return ($urandom % 2) == 0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit [15:0] pick_value(input job_t job, input bit want);
    bit [15:0] mask = format_mask(job.format);
    bit [15:0] v;
    bit [15:0] junk = (job.format == 2'd3) ? 16'h0000 : bit'(($urandom % 4) == 0) ?
        16'($urandom) & ~mask : 16'h0000;
    for (int tries = 0; tries < 50; tries++) begin
      if (want && job.lo <= job.hi && job.lo <= mask) begin
        int top = (job.hi > mask) ? mask : job.hi;
        v = 16'(job.lo + ($urandom % (top - job.lo + 1)));
      end else begin
        v = 16'($urandom) & mask;
      end
      if (((v >= job.lo) && (v <= job.hi)) == want) return v | junk;
    end
    return v | junk;
  endfunction

  task automatic add_job(input job_t job, input int pattern, input int period, input int flip);
    bit [15:0] image[];
    longint bound;
    bit state;
    group_t g;
    image = new[job.width * job.height];
    for (int y = 0; y < job.height; y++) begin
      state = ($urandom % 2) == 0;
      for (int x = 0; x < job.width; x++) begin
        image[y*job.width+x] = pick_value(job, pattern_bit(pattern, x, y, period, state, flip));
      end
    end
    model_job(job, image, bound);
    rate_bound += bound;
    if (!job.empty) rate_pixels += job.width * job.height;
    markers_expected++;
    jobs.push_back(job);

    // Groups as the fetch unit packs them, cut after the received pixels
    if (!job.empty) begin
      for (int y = 0; y < job.height; y++) begin
        for (int c = 0; c < job.width; c += LANES) begin
          g = '{default: 0};
          g.row = y;
          g.column = c;
          for (int l = 0; l < LANES; l++) begin
            if (c + l < job.width && y * job.width + c + l < job.received) begin
              g.lane_valid[l] = 1'b1;
              g.pixels[l*16+:16] = image[y*job.width+c+l];
            end
          end
          if (g.lane_valid != '0) begin
            groups.push_back(g);
            group_job.push_back(jobs.size() - 1);
          end
        end
      end
    end
    g = '{marker: 1'b1, read_error: job.read_error, default: 0};
    groups.push_back(g);
    group_job.push_back(jobs.size() - 1);
  endtask

  function automatic job_t random_job();
    job_t job;
    bit [15:0] mask;
    job.format = 2'($urandom % 4);
    mask = format_mask(job.format);
    job.width = 1 + ($urandom % 200);
    job.height = 1 + ($urandom % 12);
    job.lo = 16'($urandom) & mask;
    job.hi = 16'($urandom) & mask;
    if (($urandom % 10) != 0 && job.lo > job.hi) begin
      bit [15:0] t = job.lo;
      job.lo = job.hi;
      job.hi = t;
    end
    if (($urandom % 10) == 0) job.lo = 0;
    if (($urandom % 10) == 0) job.hi = 16'hffff;
    job.empty = ($urandom % 25) == 0;
    job.read_error = ($urandom % 6) == 0;
    job.received = job.width * job.height;
    if (job.read_error) begin
      job.received = $urandom % (job.width * job.height + 1);
      // Cuts at a group or row boundary, and after the whole image
      case ($urandom % 4)
        0: job.received = job.received - (job.received % LANES);
        1: job.received = job.received - (job.received % job.width);
        default: ;
      endcase
    end
    if (job.empty) begin
      job.width = $urandom % 2;
      job.received = 0;
    end
    return job;
  endfunction

  // CONTEXT PUSHES
  // Each job's context goes in before its first group, as the dispatch does.
  int jobs_started = 0;
  int group_index = 0;
  always @(posedge clk) begin
    if (rst_n && job_push && job_ready) contexts_pushed <= contexts_pushed + 1;
    if (rst_n && grp_valid && grp_ready) group_index <= group_index + 1;
  end

  task automatic drive_contexts();
    int next;
    forever begin
      @(negedge clk);
      next = contexts_pushed;
      if (reset_pending) begin
        job_push = 1'b0;
        continue;
      end
      if (next < jobs.size() && job_ready && (push_now || ($urandom % 100) < 70)) begin
        push_now = 1'b0;
        job_push = 1'b1;
        job_format = jobs[next].format;
        job_window_lo = jobs[next].lo;
        job_window_hi = jobs[next].hi;
        job_width = 16'(jobs[next].width);
      end else begin
        job_push = 1'b0;
      end
    end
  endtask

  // GROUPS
  int group_sent = -1;  // index of the group on the port
  task automatic drive_groups();
    forever begin
      @(negedge clk);
      if (reset_pending) begin
        grp_valid = 1'b0;
        group_sent = -1;
        continue;
      end
      if (grp_valid && group_sent == group_index) continue;
      if (group_index < groups.size() && group_job[group_index] < contexts_pushed &&
          ($urandom % 100) < grp_valid_percent) begin
        if (first_group_time < 0) first_group_time = cycle;
        grp_valid = 1'b1;
        group_sent = group_index;
        grp_marker = groups[group_index].marker;
        grp_read_error = groups[group_index].read_error;
        grp_pixels = groups[group_index].pixels;
        grp_lane_valid = groups[group_index].lane_valid;
        grp_row = 16'(groups[group_index].row);
        grp_column = 16'(groups[group_index].column);
      end else begin
        grp_valid = 1'b0;
        grp_marker = 1'($urandom);
        grp_pixels = {LANES{16'($urandom)}};
        grp_lane_valid = LANES'($urandom);
      end
    end
  endtask

  // RUN CHECK
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && run_valid && run_ready) begin
      item_t want;
      items_seen++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected entry of kind %0d", run_kind));
      end else begin
        want = expected.pop_front();
      if (first_run_time < 0) first_run_time = cycle;
        if (run_kind != want.kind) begin
          fail($sformatf("kind %0d, expected %0d (row %0d start %0d)", run_kind, want.kind,
                         want.row, want.start));
        end else if (want.kind == `CSW_CCL_RUN_MARKER) begin
          markers_seen++;
          last_marker_time = cycle;
          if (run_read_error != want.read_error) fail("marker read error flag");
        end else if (run_row != 12'(want.row)) begin
          fail($sformatf("row %0d, expected %0d", run_row, want.row));
        end else if (want.kind == `CSW_CCL_RUN_RUN) begin
          if (run_start != 12'(want.start) || run_end != 12'(want.stop) ||
              run_area != 13'(want.area) || run_sum_x != 23'(want.sum_x) ||
              run_sum_x2 != 35'(want.sum_x2) || run_sum_value != 28'(want.sum_value)) begin
            fail($sformatf(
                 "run row %0d: got %0d..%0d area %0d x %0d x2 %0d v %0d, expected %0d..%0d area %0d x %0d x2 %0d v %0d",
                 want.row, run_start, run_end, run_area, run_sum_x, run_sum_x2, run_sum_value,
                 want.start, want.stop, want.area, want.sum_x, want.sum_x2, want.sum_value));
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    run_ready = (MODE == 1) ? 1'b1 : (($urandom % 100) < run_ready_percent);
  end

  // SCENARIOS
  task automatic add_directed_jobs();
    job_t job;
    // A run end in every lane, at every period and phase
    for (int period = 2; period <= 5; period++) begin
      job = '{format: 2'd0, lo: 16'd128, hi: 16'd255, width: 3 * LANES + period,
              height: 2 * period, empty: 0, read_error: 0, default: 0};
      job.received = job.width * job.height;
      add_job(job, 1, period, 0);
      add_job(job, 2, period, 0);
    end
    // Whole rows of foreground, 16-bit pixels at the top of the range
    job = '{format: 2'd3, lo: 16'hff00, hi: 16'hffff, width: 200, height: 3, empty: 0,
            read_error: 0, default: 0};
    job.received = job.width * job.height;
    add_job(job, 3, 1, 0);
    // Rows as wide as the largest ROI, which fill every sum's width
    job = '{format: 2'd3, lo: 16'hffff, hi: 16'hffff, width: MAX_WIDTH, height: 2, empty: 0,
            read_error: 0, default: 0};
    job.received = job.width * job.height;
    add_job(job, 3, 1, 0);
    add_job(job, 0, 1, 2);
    // One pixel wide and one lane wide
    for (int w = 1; w <= LANES + 1; w++) begin
      job = '{format: 2'(w % 4), lo: 16'd0, hi: 16'd100, width: w, height: 4, empty: 0,
              read_error: 0, default: 0};
      job.received = job.width * job.height;
      add_job(job, 4, 1, 0);
    end
    // Empty window and an empty job
    job = '{format: 2'd1, lo: 16'd300, hi: 16'd200, width: 40, height: 3, empty: 0,
            read_error: 0, default: 0};
    job.received = job.width * job.height;
    add_job(job, 4, 1, 0);
    job = '{format: 2'd0, lo: 16'd0, hi: 16'd255, width: 0, height: 0, empty: 1,
            read_error: 0, default: 0};
    add_job(job, 4, 1, 0);
  endtask

  task automatic add_random_jobs(input int count);
    job_t job;
    for (int j = 0; j < count; j++) begin
      job = random_job();
      add_job(job, $urandom % 5, 2 + ($urandom % 6), 5 + ($urandom % 40));
    end
  endtask

  // One job at a time with the port always offered and always ready
  task automatic rate_job(input string name, input int width, input int height, input int pattern,
                          input int flip);
    job_t job;
    longint cycles;
    job = '{format: 2'd0, lo: 16'd128, hi: 16'd255, width: width, height: height, empty: 0,
            read_error: 0, default: 0};
    job.received = job.width * job.height;
    rate_bound = 0;
    rate_pixels = 0;
    first_group_time = -1;
    first_run_time = -1;
    add_job(job, pattern, 1, flip);
    wait_done();
    cycles = last_marker_time - first_group_time + 1;
    $display("CSW_MEASURE ccl-runs-rate %s pixels %0d cycles %0d rule %0d pixels_per_cycle %0.2f first_run %0d",
             name, rate_pixels, cycles, rate_bound, real'(rate_pixels) / real'(cycles),
             first_run_time - first_group_time);
    if (cycles > rate_bound + RATE_SLACK)
      fail($sformatf("rate of %s: %0d cycles, the rule allows %0d", name, cycles,
                     rate_bound + RATE_SLACK));
  endtask

  task automatic wait_done();
    while (markers_seen < markers_expected && cycle < WATCHDOG_CYCLES) @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES) fail("watchdog: test did not finish");
    repeat (20) @(posedge clk);
  endtask

  initial begin
    if ($value$plusargs("GRP_VALID_PERCENT=%d", grp_valid_percent)) ;
    fork
      drive_contexts();
      drive_groups();
    join_none
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (MODE)
      0: begin
        add_directed_jobs();
        add_random_jobs(JOBS);
        wait_done();
      end
      1: begin
        grp_valid_percent = 100;
        rate_job("long", 1024, 16, 0, 1);
        rate_job("noise", 512, 16, 4, 0);
        rate_job("short", 256, 16, 3, 0);
      end
      default: begin
        // Reset under traffic, then jobs from the first cycle after it
        for (int round = 0; round < 6; round++) begin
          add_random_jobs(JOBS / 6);
          repeat (50 + $urandom % 400) @(posedge clk);
          @(negedge clk);
          reset_pending = 1'b1;
          rst_n = 1'b0;
          grp_valid = 1'b0;
          job_push = 1'b0;
          repeat (1 + $urandom % 5) @(negedge clk);
          jobs.delete();
          groups.delete();
          group_job.delete();
          expected.delete();
          group_index = 0;
          contexts_pushed = 0;
          markers_seen = 0;
          markers_expected = 0;
          add_random_jobs(1);
          // The first edge that samples rst_n high also takes a push
          @(posedge clk);
          #0.5;
          rst_n = 1'b1;
          reset_pending = 1'b0;
          push_now = 1'b1;
          job_push = 1'b1;
          job_format = jobs[0].format;
          job_window_lo = jobs[0].lo;
          job_window_hi = jobs[0].hi;
          job_width = 16'(jobs[0].width);
        end
        add_random_jobs(JOBS / 6);
        wait_done();
      end
    endcase
    if (expected.size() != 0) fail($sformatf("%0d entries never came", expected.size()));
    $display("jobs %0d entries %0d", markers_seen, items_seen);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
