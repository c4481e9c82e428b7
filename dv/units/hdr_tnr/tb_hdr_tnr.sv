`timescale 1ns / 1ps
`include "csw_hdr_defs.vh"

module tb;
  parameter int MAX_WIDTH = 256;
  parameter int MODE = 0;  // 0 borders, 1 job changes, 2 read errors, 3 random, 4 rate, 5 full size,
                           // 6 reset under traffic
  parameter int JOBS = 40;
  parameter int WATCHDOG_CYCLES = 2000000;

  localparam int LANES = 8;
  localparam int PARAM_SETS = 4;
  localparam int SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam int VALUE_MAX = (1 << 24) - 1;
  localparam int RATE_SLACK = 16;  // pipeline and FIFO from the last step to the marker on res

  typedef struct {
    int width;
    int height;
    bit temporal;
    int set;
    bit read_error;
    int received;  // groups received before the error, in raster order
    bit empty;
    int style;
  } job_t;

  typedef struct {
    bit marker;
    bit read_error;
    int row;
    int column;
    bit last;
    bit [LANES*32-1:0] words;
  } result_t;

  typedef struct {
    bit marker;
    bit read_error;
    bit [LANES*24-1:0] value;
    bit [LANES*4-1:0] flags;
    bit [LANES*24-1:0] prev;
    int row;
    int column;
    bit first;
    bit last;
    bit temporal;
    int set;
  } group_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PARAM_SETS*SET_WIDTH-1:0] param_sets;
  logic mrg_valid = 1'b0;
  wire mrg_ready;
  logic mrg_marker = 1'b0;
  logic mrg_read_error = 1'b0;
  logic [LANES*24-1:0] mrg_value = '0;
  logic [LANES*4-1:0] mrg_flags = '0;
  logic [LANES*24-1:0] mrg_prev = '0;
  logic [11:0] mrg_row = '0;
  logic [11:0] mrg_column = '0;
  logic mrg_first = 1'b0;
  logic mrg_last = 1'b0;
  logic mrg_temporal = 1'b0;
  logic [1:0] mrg_set = '0;
  wire res_valid;
  logic res_ready = 1'b0;
  wire res_marker;
  wire res_read_error;
  wire [LANES*32-1:0] res_words;
  wire [11:0] res_row;
  wire [11:0] res_column;
  wire res_last;

  csw_hdr_tnr #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH),
      .PARAM_SETS(PARAM_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .param_sets(param_sets),
      .mrg_valid(mrg_valid),
      .mrg_ready(mrg_ready),
      .mrg_marker(mrg_marker),
      .mrg_read_error(mrg_read_error),
      .mrg_value(mrg_value),
      .mrg_flags(mrg_flags),
      .mrg_prev(mrg_prev),
      .mrg_row(mrg_row),
      .mrg_column(mrg_column),
      .mrg_first(mrg_first),
      .mrg_last(mrg_last),
      .mrg_temporal(mrg_temporal),
      .mrg_set(mrg_set),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_marker(res_marker),
      .res_read_error(res_read_error),
      .res_words(res_words),
      .res_row(res_row),
      .res_column(res_column),
      .res_last(res_last)
  );

  always #1 clk = ~clk;

  // TEST STATE
  group_t groups[$];
  result_t expected[$];
  longint cycle = 0;
  int errors = 0;
  int results_seen = 0;
  int markers_seen = 0;
  int markers_expected = 0;
  int valid_percent = 80;
  int ready_percent = 70;
  int group_index = 0;
  bit reset_active = 1'b0;

  // Rate probes
  longint first_accept = -1;
  longint last_marker_out = -1;
  longint marker_accept = -1;
  longint next_accept_gap = -1;
  longint accept_time[int];  // incoming group accept cycle by row * 4096 + group
  longint latency_min = -1;
  longint latency_max = -1;
  int groups_accepted = 0;

  task automatic fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endtask

  // PARAMETER SETS
  function automatic int set_field(input int set, input int offset, input int width);
    return int'((param_sets >> (set * SET_WIDTH + offset)) & ((64'd1 << width) - 1));
  endfunction

  task automatic put_field(input int set, input int offset, input int width, input int value);
    for (int b = 0; b < width; b++) param_sets[set*SET_WIDTH+offset+b] = value[b];
  endtask

  task automatic random_sets();
    for (int b = 0; b < PARAM_SETS * SET_WIDTH; b++) param_sets[b] = 1'($urandom);
    for (int s = 0; s < PARAM_SETS; s++) begin
      int shift = ($urandom % 4 == 0) ? $urandom % 32 : $urandom % 9;
      put_field(s, `CSW_HDR_SET_DIFF_SHIFT, 5, shift);
      for (int m = 0; m < 24; m++) begin
        int ms = ($urandom % 5 == 0) ? $urandom % 16 : $urandom % 7;
        put_field(s, `CSW_HDR_SET_MSHIFT + 4 * m, 4, ms);
      end
      for (int k = 0; k < 16; k++) begin
        int b;
        case ($urandom % 6)
          0: b = 0;
          1: b = 256;
          default: b = $urandom % 257;
        endcase
        put_field(s, `CSW_HDR_SET_BLEND + 9 * k, 9, b);
      end
    end
  endtask

  // REFERENCE MODEL
  // The denoise arithmetic of the interface specification, pixel by pixel.
  function automatic int msb_of(input int p);
    int m = 0;
    for (int b = 1; b < 24; b++) if (p[b]) m = b;
    return m;
  endfunction

  function automatic int clamp_index(input int i, input int n);
    if (i < 0) return 0;
    if (i >= n) return n - 1;
    return i;
  endfunction

  task automatic model_job(input job_t job, input int acc[], input int prev[], input int flags[]);
    int w = job.width;
    int h = job.height;
    int groups_per_row = w / LANES;
    int q[];
    bit [31:0] word[];
    result_t r;
    markers_expected++;
    if (job.empty) begin
      r = '{marker: 1'b1, read_error: job.read_error, default: 0};
      expected.push_back(r);
      return;
    end
    q = new[w * h];
    word = new[w * h];
    if (job.temporal) begin
      int diff_shift = set_field(job.set, `CSW_HDR_SET_DIFF_SHIFT, 5);
      for (int i = 0; i < w * h; i++) begin
        longint e = longint'(acc[i]) - longint'(prev[i]);
        longint magnitude = (e < 0) ? -e : e;
        magnitude = magnitude >> diff_shift;
        q[i] = (magnitude > 255) ? 255 : int'(magnitude);
      end
    end
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int i = y * w + x;
        if (!job.temporal) begin
          word[i] = {4'd0, 4'(flags[i]), 24'(acc[i])};
        end else begin
          int motion = 0;
          int kidx;
          int factor;
          longint blended;
          for (int dy = -1; dy <= 1; dy++)
          for (int dx = -1; dx <= 1; dx++)
          motion += q[clamp_index(y + dy, h)*w+clamp_index(x + dx, w)];
          kidx = motion >> set_field(job.set, `CSW_HDR_SET_MSHIFT + 4 * msb_of(prev[i]), 4);
          if (kidx > 15) kidx = 15;
          factor = set_field(job.set, `CSW_HDR_SET_BLEND + 9 * kidx, 9);
          blended = longint'(prev[i]) +
              ((longint'(factor) * (longint'(acc[i]) - longint'(prev[i])) + 128) >>> 8);
          word[i] = {4'(kidx), 4'(flags[i]), 24'(blended)};
        end
      end
    end
    for (int y = 0; y < h; y++) begin
      for (int g = 0; g < groups_per_row; g++) begin
        int release_group = (y + 1) * groups_per_row + ((g + 1 < groups_per_row) ? g + 1 :
            groups_per_row - 1);
        if (job.read_error && (y == h - 1 || release_group >= job.received)) continue;
        r = '{marker: 1'b0, read_error: 1'b0, row: y, column: g * LANES,
              last: (g == groups_per_row - 1), default: 0};
        for (int l = 0; l < LANES; l++) r.words[l*32+:32] = word[y*w+g*LANES+l];
        expected.push_back(r);
      end
    end
    r = '{marker: 1'b1, read_error: job.read_error, default: 0};
    expected.push_back(r);
  endtask

  // STIMULUS
  function automatic int pick_prev(input int style);
    case (style)
      0: return $urandom & VALUE_MAX;
      2: begin
        case ($urandom % 4)
          0: return 0;
          1: return 1;
          2: return VALUE_MAX;
          default: return 1 << ($urandom % 24);
        endcase
      end
      default: return $urandom & ((1 << ($urandom % 25)) - 1);
    endcase
  endfunction

  function automatic int pick_acc(input int style, input int prev, input int spread);
    int noise;
    int acc;
    case (style)
      0: return $urandom & VALUE_MAX;
      2: begin
        case ($urandom % 4)
          0: return 0;
          1: return VALUE_MAX;
          2: return prev;
          default: return $urandom & VALUE_MAX;
        endcase
      end
      default: begin
        noise = int'($urandom % (2 * spread + 1)) - spread;
        acc = prev + noise;
        if (acc < 0) acc = 0;
        if (acc > VALUE_MAX) acc = VALUE_MAX;
        return acc;
      end
    endcase
  endfunction

  task automatic add_job(input job_t job);
    int w = job.width;
    int h = job.height;
    int acc[];
    int prev[];
    int flags[];
    int spread = 1 << ($urandom % 12);
    int sent = 0;
    group_t g;
    if (!job.empty) begin
      acc   = new[w * h];
      prev  = new[w * h];
      flags = new[w * h];
      for (int i = 0; i < w * h; i++) begin
        prev[i]  = pick_prev(job.style);
        acc[i]   = pick_acc(job.style, prev[i], spread);
        flags[i] = $urandom % 16;
        if (!job.temporal && ($urandom % 2 == 0)) prev[i] = 0;
      end
      for (int y = 0; y < h; y++) begin
        for (int c = 0; c < w; c += LANES) begin
          if (job.read_error && sent >= job.received) break;
          g = '{marker: 1'b0, row: y, column: c, first: (c == 0), last: (c == w - LANES),
                temporal: job.temporal, set: job.set, default: 0};
          for (int l = 0; l < LANES; l++) begin
            g.value[l*24+:24] = 24'(acc[y*w+c+l]);
            g.prev[l*24+:24]  = 24'(prev[y*w+c+l]);
            g.flags[l*4+:4]   = 4'(flags[y*w+c+l]);
          end
          groups.push_back(g);
          sent++;
        end
      end
    end
    g = '{marker: 1'b1, read_error: job.read_error, temporal: job.temporal, set: job.set,
          default: 0};
    groups.push_back(g);
    model_job(job, acc, prev, flags);
  endtask

  function automatic job_t make_job(input int width, input int height, input bit temporal,
                                    input int set);
    job_t job;
    job = '{width: width, height: height, temporal: temporal, set: set, read_error: 1'b0,
            received: 0, empty: 1'b0, style: 1};
    job.received = (width / LANES) * height;
    return job;
  endfunction

  function automatic job_t random_job(input int max_height);
    job_t job;
    int widths = MAX_WIDTH / 16;
    int width = 16 * (1 + ($urandom % widths));
    if ($urandom % 5 == 0) width = ($urandom % 2 == 0) ? 16 : MAX_WIDTH;
    job = make_job(width, 1 + ($urandom % max_height), ($urandom % 4) != 0, $urandom % PARAM_SETS);
    job.style = $urandom % 3;
    return job;
  endfunction

  task automatic cut_job(inout job_t job, input int received);
    job.read_error = 1'b1;
    job.received = received;
  endtask

  // DRIVER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && mrg_valid && mrg_ready) begin
      group_index <= group_index + 1;
      if (first_accept < 0) first_accept = cycle;
      if (mrg_marker) begin
        if (marker_accept < 0) marker_accept = cycle;
        accept_time.delete();
      end else begin
        if (marker_accept >= 0 && next_accept_gap < 0) next_accept_gap = cycle - marker_accept;
        accept_time[mrg_row*4096+mrg_column/LANES] = cycle;
        groups_accepted++;
      end
    end
  end

  int port_index = -1;  // index of the item on the port

  task automatic present(input int index);
    group_t g = groups[index];
    mrg_valid = 1'b1;
    port_index = index;
    mrg_marker = g.marker;
    mrg_read_error = g.read_error;
    mrg_value = g.value;
    mrg_flags = g.flags;
    mrg_prev = g.prev;
    mrg_row = 12'(g.row);
    mrg_column = 12'(g.column);
    mrg_first = g.first;
    mrg_last = g.last;
    mrg_temporal = g.temporal;
    mrg_set = 2'(g.set);
  endtask
  task automatic drive_groups();
    forever begin
      @(negedge clk);
      if (reset_active) begin
        mrg_valid = 1'b0;
        port_index = -1;
        continue;
      end
      if (mrg_valid && port_index == group_index) continue;
      if (group_index < groups.size() && ($urandom % 100) < valid_percent) begin
        present(group_index);
      end else begin
        mrg_valid = 1'b0;
        port_index = -1;
        mrg_marker = 1'($urandom);
        mrg_read_error = 1'($urandom);
        mrg_value = {LANES{24'($urandom)}};
        mrg_row = 12'($urandom);
        mrg_column = 12'($urandom);
        mrg_last = 1'($urandom);
        mrg_set = 2'($urandom);
      end
    end
  endtask

  always @(negedge clk) begin
    res_ready = ($urandom % 100) < ready_percent;
  end

  // RESULT CHECK
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      automatic result_t want;
      results_seen++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected result marker %0d row %0d column %0d", res_marker, res_row,
                       res_column));
      end else begin
        want = expected.pop_front();
        if (res_marker !== want.marker) begin
          fail($sformatf("marker %0d, expected %0d (row %0d column %0d, got row %0d column %0d)",
                         res_marker, want.marker, want.row, want.column, res_row, res_column));
        end else if (want.marker) begin
          markers_seen++;
          last_marker_out = cycle;
          if (res_read_error !== want.read_error) fail("marker read error flag");
        end else begin
          if (res_row !== 12'(want.row) || res_column !== 12'(want.column) ||
              res_last !== want.last) begin
            fail($sformatf("position row %0d column %0d last %0d, expected %0d %0d %0d", res_row,
                           res_column, res_last, want.row, want.column, want.last));
          end
          for (int l = 0; l < LANES; l++) begin
            if (res_words[l*32+:32] !== want.words[l*32+:32]) begin
              fail($sformatf("row %0d column %0d lane %0d: word %08h, expected %08h", want.row,
                             want.column + l, l, res_words[l*32+:32], want.words[l*32+:32]));
            end
          end
          // Latency from the incoming group that releases this one
          begin
            automatic int release_key = (want.row + 1) * 4096 + want.column / LANES + (want.last ? 0 : 1);
            if (accept_time.exists(release_key)) begin
              automatic longint latency = cycle - accept_time[release_key];
              if (latency_min < 0 || latency < latency_min) latency_min = latency;
              if (latency > latency_max) latency_max = latency;
            end
          end
        end
      end
    end
  end

  task automatic wait_done();
    while (markers_seen < markers_expected && cycle < WATCHDOG_CYCLES) @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES) fail("watchdog: test did not finish");
    repeat (30) @(posedge clk);
  endtask

  // SCENARIOS
  task automatic add_borders();
    int heights[] = '{1, 2, 3, 4};
    int widths[] = '{16, 32, 48, MAX_WIDTH};
    foreach (widths[i]) begin
      foreach (heights[j]) begin
        job_t job = make_job(widths[i], heights[j], 1'b1, (i + j) % PARAM_SETS);
        job.style = (i + j) % 3;
        add_job(job);
      end
    end
    for (int j = 0; j < 8; j++) add_job(random_job(6));
  endtask

  task automatic add_job_changes();
    job_t job;
    for (int j = 0; j < JOBS; j++) begin
      job = random_job(5);
      job.temporal = j % 2;
      job.set = (j / 2) % PARAM_SETS;
      add_job(job);
      if (j % 7 == 3) begin
        job.empty = 1'b1;
        job.read_error = j % 2;
        add_job(job);
        job.empty = 1'b1;
        job.read_error = 1'b0;
        add_job(job);
      end
    end
  endtask

  task automatic add_errors();
    job_t job;
    int groups_per_row;
    int total;
    for (int j = 0; j < JOBS; j++) begin
      job = random_job(6);
      if (job.height < 2) job.height = 2 + $urandom % 3;
      groups_per_row = job.width / LANES;
      total = groups_per_row * job.height;
      job.received = total;
      case (j % 8)
        0: cut_job(job, 0);
        1: cut_job(job, total - 1);
        2: cut_job(job, total);
        3: cut_job(job, groups_per_row * (1 + $urandom % (job.height - 1)));
        4: cut_job(job, groups_per_row * (1 + $urandom % (job.height - 1)) - 1);
        5: cut_job(job, groups_per_row * (1 + $urandom % (job.height - 1)) + 1);
        6: ;
        default: cut_job(job, $urandom % (total + 1));
      endcase
      add_job(job);
    end
  endtask

  task automatic rate_job(input int width, input int height);
    job_t job = make_job(width, height, 1'b1, $urandom % PARAM_SETS);
    longint cycles;
    longint rule;
    int groups_per_row = width / LANES;
    first_accept = -1;
    marker_accept = -1;
    next_accept_gap = -1;
    groups_accepted = 0;
    latency_min = -1;
    latency_max = -1;
    add_job(job);
    // A second job behind it shows the drain gap at the port.
    add_job(make_job(16, 1, 1'b0, 0));
    wait_done();
    cycles = marker_accept - first_accept;
    rule = groups_per_row * height + (height - 1);
    $display(
        "CSW_MEASURE hdr-tnr-rate width %0d height %0d groups %0d input_cycles %0d rule %0d groups_per_cycle %0.3f",
        width, height, groups_per_row * height, cycles, rule, real'(groups_per_row * height) /
        real'(cycles));
    $display("CSW_MEASURE hdr-tnr-rate latency_min %0d latency_max %0d drain_gap %0d", latency_min,
             latency_max, next_accept_gap);
    if (cycles > rule) fail($sformatf("input took %0d cycles, the rule allows %0d", cycles, rule));
  endtask

  initial begin
    if ($value$plusargs("VALID_PERCENT=%d", valid_percent));
    random_sets();
    fork
      drive_groups();
    join_none
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (MODE)
      0: begin
        add_borders();
        wait_done();
      end
      1: begin
        // Back to back with no gap, then with gaps and backpressure
        valid_percent = 100;
        ready_percent = 100;
        add_job_changes();
        wait_done();
        valid_percent = 70;
        ready_percent = 60;
        add_job_changes();
        wait_done();
      end
      2: begin
        add_errors();
        wait_done();
        valid_percent = 100;
        ready_percent = 100;
        add_errors();
        wait_done();
      end
      3: begin
        for (int phase = 0; phase < 4; phase++) begin
          valid_percent = (phase == 0) ? 100 : 30 + $urandom % 70;
          ready_percent = (phase == 1) ? 100 : 10 + $urandom % 90;
          for (int j = 0; j < JOBS / 4; j++) begin
            automatic job_t job = random_job(8);
            if ($urandom % 6 == 0) cut_job(job, $urandom % ((job.width / LANES) * job.height + 1));
            if ($urandom % 15 == 0) job.empty = 1'b1;
            add_job(job);
          end
          wait_done();
        end
      end
      4: begin
        valid_percent = 100;
        ready_percent = 100;
        rate_job(1024, 16);
        rate_job(MAX_WIDTH, 8);
        rate_job(16, 64);
      end
      6: begin
        // Reset for 1 to 5 cycles in mid-traffic, then a group offered in the
        // first cycle after it
        for (int round = 0; round < 6; round++) begin
          for (int j = 0; j < JOBS / 6; j++) begin
            automatic job_t job = random_job(6);
            if ($urandom % 5 == 0) cut_job(job, $urandom % ((job.width / LANES) * job.height + 1));
            add_job(job);
          end
          valid_percent = 50 + $urandom % 51;
          ready_percent = 20 + $urandom % 81;
          repeat (20 + $urandom % 800) @(posedge clk);
          @(negedge clk);
          reset_active = 1'b1;
          rst_n = 1'b0;
          mrg_valid = 1'b0;
          repeat (1 + $urandom % 5) @(negedge clk);
          groups.delete();
          expected.delete();
          group_index = 0;
          markers_seen = 0;
          markers_expected = 0;
          add_job(random_job(4));
          rst_n = 1'b1;
          reset_active = 1'b0;
          present(0);
          @(posedge clk);
          if (!mrg_ready) fail("group not taken in the first cycle after reset");
        end
        add_job(random_job(6));
        wait_done();
      end
      default: begin
        add_job(make_job(MAX_WIDTH, 3, 1'b1, 1));
        add_job(make_job(MAX_WIDTH, 1, 1'b1, 2));
        add_job(make_job(16, 2, 1'b1, 3));
        begin
          automatic job_t job = make_job(MAX_WIDTH, 4, 1'b1, 0);
          cut_job(job, 2 * (MAX_WIDTH / LANES) + 5);
          add_job(job);
        end
        add_job(make_job(MAX_WIDTH, 2, 1'b0, 0));
        for (int j = 0; j < JOBS; j++) add_job(random_job(3));
        wait_done();
      end
    endcase
    if (expected.size() != 0) fail($sformatf("%0d results never came", expected.size()));
    if (group_index != groups.size()) fail("input not all taken");
    $display("jobs %0d results %0d", markers_seen, results_seen);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES + 100);
    $display("CSW_ERROR watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
