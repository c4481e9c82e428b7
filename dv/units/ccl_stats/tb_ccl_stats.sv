`timescale 1ns / 1ps
`include "csw_ccl_defs.vh"

module tb;
  parameter int LABELS = 8;
  parameter int MODE = 0;  // 0 random, 1 forwarding, 2 reuse, 3 stalls, 4 extremes, 5 throughput,
                           // 6 reset
  parameter int COMMANDS = 20000;
  parameter int WATCHDOG_CYCLES = 2000000;

  localparam int LABEL_WIDTH = $clog2(LABELS);
  localparam int MAX_COORD = 4095;
  localparam longint unsigned AREA_MASK = (64'd1 << 25) - 1;
  localparam longint unsigned SUM_X_MASK = (64'd1 << 36) - 1;
  localparam longint unsigned SUM_X2_MASK = (64'd1 << 48) - 1;
  localparam longint unsigned SUM_VALUE_MASK = (64'd1 << 40) - 1;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_FORWARD = 1;
  localparam int MODE_REUSE = 2;
  localparam int MODE_STALL = 3;
  localparam int MODE_EXTREME = 4;
  localparam int MODE_THROUGHPUT = 5;
  localparam int MODE_RESET = 6;

  typedef struct {
    int        idle;            // cycles with cmd_valid low before the command
    bit [1:0]  kind;
    int        label;
    bit        fresh;
    bit [11:0] row;
    bit [12:0] area;
    bit [11:0] xmin;
    bit [11:0] xmax;
    bit [22:0] sum_x;
    bit [34:0] sum_x2;
    bit [27:0] sum_value;
    bit        read_error;
    bit        label_overflow;
  } command_t;

  typedef struct {
    bit              marker;
    bit              read_error;
    bit              label_overflow;
    longint unsigned area;
    longint unsigned xmin;
    longint unsigned xmax;
    longint unsigned ymin;
    longint unsigned ymax;
    longint unsigned sum_x;
    longint unsigned sum_y;
    longint unsigned sum_x2;
    longint unsigned sum_y2;
    longint unsigned sum_xy;
    longint unsigned sum_value;
  } record_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cmd_valid = 1'b0;
  wire cmd_ready;
  logic [1:0] cmd_kind = '0;
  logic [LABEL_WIDTH-1:0] cmd_label = '0;
  logic cmd_fresh = 1'b0;
  logic [11:0] cmd_row = '0;
  logic [12:0] cmd_area = '0;
  logic [11:0] cmd_xmin = '0;
  logic [11:0] cmd_xmax = '0;
  logic [22:0] cmd_sum_x = '0;
  logic [34:0] cmd_sum_x2 = '0;
  logic [27:0] cmd_sum_value = '0;
  logic cmd_read_error = 1'b0;
  logic cmd_label_overflow = 1'b0;
  wire rec_valid;
  logic rec_ready = 1'b0;
  wire rec_marker;
  wire rec_read_error;
  wire rec_label_overflow;
  wire [24:0] rec_area;
  wire [11:0] rec_xmin;
  wire [11:0] rec_xmax;
  wire [11:0] rec_ymin;
  wire [11:0] rec_ymax;
  wire [35:0] rec_sum_x;
  wire [35:0] rec_sum_y;
  wire [47:0] rec_sum_x2;
  wire [47:0] rec_sum_y2;
  wire [47:0] rec_sum_xy;
  wire [39:0] rec_sum_value;

  csw_ccl_stats #(
      .LABELS(LABELS)
  ) dut (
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

  always #1 clk = ~clk;

  // TEST STATE
  command_t commands[$];
  record_t expected[$];
  record_t records[LABELS];
  record_t accumulator;
  bit written[LABELS];
  int command_index = 0;
  int idle_left = 0;
  longint cycle = 0;
  int errors = 0;
  int records_seen = 0;
  int markers_seen = 0;
  int accepted = 0;
  bit running = 1'b0;

  // Reset schedule, in cycles
  longint reset_start = -1;
  longint reset_end = -1;
  int resets_done = 0;
  int reset_phases = 0;
  record_t frame_records[$];

  // Output backpressure
  int rec_ready_percent = 100;
  bit long_stalls = 1'b0;
  int stall_left = 0;
  int open_left = 0;

  // Throughput probes
  longint first_accept = -1;
  longint last_accept = -1;
  longint first_record = -1;
  longint first_output_accept = -1;
  longint last_record = -1;

  task automatic fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "too many errors");
    end
  endtask

  // REFERENCE MODEL
  function automatic record_t empty_record();
    record_t r;
    r = '{default: 0};
    r.xmin = MAX_COORD;
    r.ymin = MAX_COORD;
    return r;
  endfunction

  function automatic longint unsigned min_of(input longint unsigned a, input longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint unsigned max_of(input longint unsigned a, input longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic record_t merge(input record_t a, input record_t b);
    record_t r;
    r = '{default: 0};
    r.area = (a.area + b.area) & AREA_MASK;
    r.xmin = min_of(a.xmin, b.xmin);
    r.xmax = max_of(a.xmax, b.xmax);
    r.ymin = min_of(a.ymin, b.ymin);
    r.ymax = max_of(a.ymax, b.ymax);
    r.sum_x = (a.sum_x + b.sum_x) & SUM_X_MASK;
    r.sum_y = (a.sum_y + b.sum_y) & SUM_X_MASK;
    r.sum_x2 = (a.sum_x2 + b.sum_x2) & SUM_X2_MASK;
    r.sum_y2 = (a.sum_y2 + b.sum_y2) & SUM_X2_MASK;
    r.sum_xy = (a.sum_xy + b.sum_xy) & SUM_X2_MASK;
    r.sum_value = (a.sum_value + b.sum_value) & SUM_VALUE_MASK;
    return r;
  endfunction

  function automatic record_t delta_of(input command_t c);
    record_t r;
    longint unsigned y;
    r = '{default: 0};
    y = c.row;
    r.area = c.area;
    r.xmin = c.xmin;
    r.xmax = c.xmax;
    r.ymin = c.row;
    r.ymax = c.row;
    r.sum_x = c.sum_x;
    r.sum_y = y * c.area;
    r.sum_x2 = c.sum_x2;
    r.sum_y2 = y * y * c.area;
    r.sum_xy = y * c.sum_x;
    r.sum_value = c.sum_value;
    return r;
  endfunction

  function automatic void model_reset();
    accumulator = empty_record();
    for (int label = 0; label < LABELS; label++) written[label] = 1'b0;
  endfunction

  // Applies a command to the model in stream order and queues it
  function automatic void add(input command_t c);
    record_t old;
    record_t marker;
    case (c.kind)
      `CSW_CCL_CMD_GATHER: accumulator = merge(accumulator, records[c.label]);
      `CSW_CCL_CMD_COMMIT: begin
        old = c.fresh ? empty_record() : records[c.label];
        records[c.label] = merge(merge(old, accumulator), delta_of(c));
        accumulator = empty_record();
        written[c.label] = 1'b1;
      end
      `CSW_CCL_CMD_EMIT:   expected.push_back(records[c.label]);
      default: begin
        accumulator = empty_record();
        marker = '{default: 0};
        marker.marker = 1'b1;
        marker.read_error = c.read_error;
        marker.label_overflow = c.label_overflow;
        expected.push_back(marker);
      end
    endcase
    commands.push_back(c);
  endfunction

  // COMMAND BUILDERS
  function automatic command_t blank(input bit [1:0] kind, input int label, input int idle);
    command_t c;
    c = '{default: 0};
    c.kind = kind;
    c.label = label;
    c.idle = idle;
    return c;
  endfunction

  function automatic command_t random_commit(input int label, input bit fresh, input int idle);
    command_t c;
    int shape;
    c = blank(`CSW_CCL_CMD_COMMIT, label, idle);
    c.fresh = fresh;
    shape = $urandom_range(0, 9);
    if (shape == 0) begin
      // Every field at its maximum
      c.row = '1;
      c.area = '1;
      c.xmin = '1;
      c.xmax = '1;
      c.sum_x = '1;
      c.sum_x2 = '1;
      c.sum_value = '1;
    end else if (shape < 4) begin
      c.row = 12'($urandom_range(0, 31));
      c.area = 13'($urandom_range(1, 40));
      c.xmin = 12'($urandom_range(0, 100));
      c.xmax = 12'($urandom_range(c.xmin, c.xmin + 100));
      c.sum_x = 23'($urandom_range(0, 4000));
      c.sum_x2 = 35'($urandom_range(0, 400000));
      c.sum_value = 28'($urandom_range(0, 10000));
    end else begin
      c.row = 12'($urandom);
      c.area = 13'($urandom);
      c.xmin = 12'($urandom);
      c.xmax = 12'($urandom);
      c.sum_x = 23'($urandom);
      c.sum_x2 = {3'($urandom), 32'($urandom)};
      c.sum_value = 28'($urandom);
    end
    return c;
  endfunction

  function automatic int random_idle(input int dense_percent);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < dense_percent) return 0;
    if (pick < dense_percent + (100 - dense_percent) * 3 / 4) return $urandom_range(1, 3);
    return $urandom_range(4, 9);
  endfunction

  function automatic int written_label(input int window_base, input int window_size);
    int tries;
    int label;
    for (tries = 0; tries < 16; tries++) begin
      label = (window_base + $urandom_range(0, window_size - 1)) % LABELS;
      if (written[label]) return label;
    end
    return -1;
  endfunction

  // A random stream over a window of a few labels, so that most commands meet
  // an earlier command of their own label within the forwarding distance.
  function automatic void add_random(input int count, input int dense_percent);
    int window_base;
    int window_size;
    int pick;
    int label;
    command_t c;
    window_base = 0;
    window_size = (LABELS < 4) ? LABELS : 4;
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(0, 199) == 0) begin
        window_base = $urandom_range(0, LABELS - 1);
        window_size = $urandom_range(1, (LABELS < 6) ? LABELS : 6);
      end
      pick  = $urandom_range(0, 99);
      label = written_label(window_base, window_size);
      if (pick < 3) begin
        c = blank(`CSW_CCL_CMD_MARKER, 0, random_idle(dense_percent));
        c.read_error = 1'($urandom);
        c.label_overflow = 1'($urandom);
        add(c);
      end else if (label < 0 || pick < 15) begin
        label = (window_base + $urandom_range(0, window_size - 1)) % LABELS;
        add(random_commit(label, 1'b1, random_idle(dense_percent)));
      end else if (pick < 50) begin
        add(random_commit(label, 1'b0, random_idle(dense_percent)));
      end else if (pick < 75) begin
        add(blank(`CSW_CCL_CMD_GATHER, label, random_idle(dense_percent)));
      end else begin
        add(blank(`CSW_CCL_CMD_EMIT, label, random_idle(dense_percent)));
      end
    end
  endfunction

  // Every label gets a record before the directed patterns read it
  function automatic void add_initial_commits();
    for (int label = 0; label < LABELS; label++) begin
      add(random_commit(label, 1'b1, 0));
    end
  endfunction

  function automatic void add_fillers(input int count, input int label, input bit as_idle,
                                      output int idle);
    idle = 0;
    if (as_idle) begin
      idle = count;
      return;
    end
    for (int n = 0; n < count; n++) begin
      case (n % 3)
        0: add(random_commit(label, 1'b0, 0));
        1: add(blank(`CSW_CCL_CMD_EMIT, label, 0));
        default: add(blank(`CSW_CCL_CMD_GATHER, label, 0));
      endcase
    end
  endfunction

  // Each pattern places a dependent command 1 to 9 slots behind a commit of
  // its label, the slots filled with commands of another label or idle cycles.
  function automatic void add_forwarding(input bit with_reuse);
    int first;
    int second;
    int other;
    int idle;
    command_t c;
    add_initial_commits();
    for (int pass = 0; pass < 4; pass++) begin
      for (int spacing = 1; spacing <= 9; spacing++) begin
        for (int pattern = 0; pattern < 6; pattern++) begin
          first  = $urandom_range(0, LABELS - 1);
          second = (first + 1) % LABELS;
          other  = (first + 2) % LABELS;
          if (with_reuse && pattern < 3) begin
            // Emit, then the label comes back fresh and is read again
            add(blank(`CSW_CCL_CMD_EMIT, first, 0));
            add_fillers(spacing - 1, other, pass[0], idle);
            add(random_commit(first, 1'b1, idle));
            add_fillers(spacing - 1, other, pass[1], idle);
            c = blank(pattern == 0 ? `CSW_CCL_CMD_EMIT : `CSW_CCL_CMD_GATHER, first, idle);
            add(c);
            if (pattern != 0) add(random_commit(second, pattern == 2, 0));
            add(blank(`CSW_CCL_CMD_EMIT, first, 0));
            continue;
          end
          add(random_commit(first, pattern == 5, 0));
          add_fillers(spacing - 1, other, pass[0], idle);
          case (pattern % 5)
            0: add(random_commit(first, 1'b0, idle));
            1: begin
              add(blank(`CSW_CCL_CMD_GATHER, first, idle));
              add(random_commit(second, 1'b0, 0));
              add(blank(`CSW_CCL_CMD_EMIT, second, 0));
            end
            2: add(blank(`CSW_CCL_CMD_EMIT, first, idle));
            3: begin
              // Two losers gathered back to back into one winner
              add(blank(`CSW_CCL_CMD_GATHER, other, idle));
              add(blank(`CSW_CCL_CMD_GATHER, first, 0));
              add(random_commit(second, 1'b0, 0));
            end
            default: begin
              add(random_commit(first, 1'b0, idle));
              add(blank(`CSW_CCL_CMD_GATHER, first, 0));
              add(random_commit(second, 1'b0, 0));
            end
          endcase
          add(blank(`CSW_CCL_CMD_EMIT, first, 0));
        end
      end
    end
    add(blank(`CSW_CCL_CMD_MARKER, 0, 0));
  endfunction

  // A full 4,096 x 4,096 frame of 16-bit pixels at 65,535, as one blob and as
  // two halves that are joined on the last row.
  localparam longint unsigned FRAME_AREA = 64'd16777216;
  localparam longint unsigned FRAME_SUM = 64'd34351349760;
  localparam longint unsigned FRAME_SUM2 = 64'd93790635294720;
  localparam longint unsigned FRAME_SUM_XY = 64'd70334388633600;
  localparam longint unsigned FRAME_SUM_VALUE = 64'd1099494850560;

  function automatic command_t frame_row(input int label, input bit fresh, input int row,
                                         input int first_column, input int last_column);
    command_t c;
    longint unsigned sum_x2;
    c = blank(`CSW_CCL_CMD_COMMIT, label, 0);
    c.fresh = fresh;
    c.row = 12'(row);
    c.area = 13'(last_column - first_column + 1);
    c.xmin = 12'(first_column);
    c.xmax = 12'(last_column);
    c.sum_x = 23'((longint'(last_column) * (last_column + 1) - longint'(first_column) *
                   (first_column - 1)) / 2);
    sum_x2 = 0;
    for (int x = first_column; x <= last_column; x++) sum_x2 += longint'(x) * x;
    c.sum_x2 = 35'(sum_x2);
    c.sum_value = 28'(longint'(last_column - first_column + 1) * 65535);
    return c;
  endfunction

  function automatic void add_extremes();
    int left;
    int right;
    left  = 0;
    right = LABELS - 1;
    for (int row = 0; row <= MAX_COORD; row++) begin
      add(frame_row(left, row == 0, row, 0, MAX_COORD));
    end
    add(blank(`CSW_CCL_CMD_EMIT, left, 0));
    frame_records.push_back(expected[$]);
    for (int row = 0; row < MAX_COORD; row++) begin
      add(frame_row(left, row == 0, row, 0, 2047));
      add(frame_row(right, row == 0, row, 2048, MAX_COORD));
    end
    add(frame_row(right, 1'b0, MAX_COORD, 2048, MAX_COORD));
    add(blank(`CSW_CCL_CMD_GATHER, right, 0));
    add(frame_row(left, 1'b0, MAX_COORD, 0, 2047));
    add(blank(`CSW_CCL_CMD_EMIT, left, 0));
    frame_records.push_back(expected[$]);
    add(blank(`CSW_CCL_CMD_MARKER, 0, 0));
  endfunction

  // The model's frame sums against their closed forms
  function automatic bit frame_exact(input record_t r);
    return r.area == FRAME_AREA && r.sum_x == FRAME_SUM && r.sum_y == FRAME_SUM &&
        r.sum_x2 == FRAME_SUM2 && r.sum_y2 == FRAME_SUM2 && r.sum_xy == FRAME_SUM_XY &&
        r.sum_value == FRAME_SUM_VALUE && r.xmin == 0 && r.ymin == 0 && r.xmax == MAX_COORD &&
        r.ymax == MAX_COORD;
  endfunction

  function automatic void add_throughput(input int count);
    int pick;
    add_initial_commits();
    for (int n = 0; n < count; n++) begin
      pick = $urandom_range(0, 3);
      case (pick)
        0: add(random_commit($urandom_range(0, LABELS - 1), 1'b0, 0));
        1: add(blank(`CSW_CCL_CMD_GATHER, $urandom_range(0, LABELS - 1), 0));
        default: add(blank(`CSW_CCL_CMD_EMIT, $urandom_range(0, LABELS - 1), 0));
      endcase
    end
    add(blank(`CSW_CCL_CMD_MARKER, 0, 0));
  endfunction

  function automatic void build_phase();
    commands.delete();
    expected.delete();
    command_index = 0;
    model_reset();
    case (MODE)
      MODE_FORWARD: add_forwarding(1'b0);
      MODE_REUSE: add_forwarding(1'b1);
      MODE_EXTREME: add_extremes();
      MODE_THROUGHPUT: add_throughput(COMMANDS);
      MODE_RESET: add_random(COMMANDS / 8, 60);
      default: add_random(COMMANDS, (MODE == MODE_STALL) ? 90 : 60);
    endcase
    idle_left = commands[0].idle;
  endfunction

  // RECORD CHECK
  task automatic check_record();
    record_t e;
    string field;
    logic [2:0] flags;
    logic [328:0] fields;
    if (expected.size() == 0) begin
      fail("record with none expected");
      return;
    end
    e = expected.pop_front();
    field = "";
    flags = {rec_marker, rec_read_error, rec_label_overflow};
    fields = {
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
    };
    if ($isunknown(flags) || (!e.marker && $isunknown(fields))) field = "unknown bits";
    else if (rec_marker !== e.marker) field = "marker";
    else if (e.marker && rec_read_error !== e.read_error) field = "read_error";
    else if (e.marker && rec_label_overflow !== e.label_overflow) field = "label_overflow";
    else if (!e.marker) begin
      if (rec_area !== e.area) field = "area";
      else if (rec_xmin !== e.xmin) field = "xmin";
      else if (rec_xmax !== e.xmax) field = "xmax";
      else if (rec_ymin !== e.ymin) field = "ymin";
      else if (rec_ymax !== e.ymax) field = "ymax";
      else if (rec_sum_x !== e.sum_x) field = "sum_x";
      else if (rec_sum_y !== e.sum_y) field = "sum_y";
      else if (rec_sum_x2 !== e.sum_x2) field = "sum_x2";
      else if (rec_sum_y2 !== e.sum_y2) field = "sum_y2";
      else if (rec_sum_xy !== e.sum_xy) field = "sum_xy";
      else if (rec_sum_value !== e.sum_value) field = "sum_value";
    end
    if (field != "") begin
      fail($sformatf(
           "output %0d (%s): %s differs, area %0d sum_x %0d sum_y2 %0d, expected %0d %0d %0d",
           records_seen + markers_seen,
           e.marker ? "marker" : "record",
           field,
           rec_area,
           rec_sum_x,
           rec_sum_y2,
           e.area,
           e.sum_x,
           e.sum_y2
           ));
    end
    if (e.marker) markers_seen++;
    else records_seen++;
  endtask

  // DRIVER, MONITOR AND RESET
  // One process samples the handshakes before the edge and drives with
  // nonblocking assignments, so the order among processes does not matter.
  task automatic present(input command_t c);
    cmd_valid <= 1'b1;
    cmd_kind <= c.kind;
    cmd_label <= LABEL_WIDTH'(c.label);
    cmd_fresh <= c.fresh;
    cmd_row <= c.row;
    cmd_area <= c.area;
    cmd_xmin <= c.xmin;
    cmd_xmax <= c.xmax;
    cmd_sum_x <= c.sum_x;
    cmd_sum_x2 <= c.sum_x2;
    cmd_sum_value <= c.sum_value;
    cmd_read_error <= c.read_error;
    cmd_label_overflow <= c.label_overflow;
  endtask

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (running) begin
      // Handshakes of the cycle that ends at this edge
      if (rst_n && rec_valid && rec_ready) begin
        if (first_record < 0) first_record = cycle;
        last_record = cycle;
        check_record();
      end
      if (rst_n && cmd_valid && cmd_ready) begin
        if (first_accept < 0) first_accept = cycle;
        if (first_output_accept < 0 && commands[command_index].kind[1]) first_output_accept = cycle;
        last_accept = cycle;
        accepted++;
        command_index++;
        if (command_index < commands.size()) idle_left = commands[command_index].idle;
      end

      // Reset in mid-traffic. A command held when it starts is dropped, and the
      // new phase's first command is presented in the first cycle after it.
      if (cycle == reset_start) begin
        rst_n <= 1'b0;
      end
      if (cycle == reset_end) begin
        resets_done++;
        build_phase();
        rst_n <= 1'b1;
        reset_start = -1;
        if (resets_done < reset_phases) begin
          reset_start = cycle + $urandom_range(20, 600);
          reset_end   = reset_start + 1 + resets_done % 8;
        end
      end

      // Next command
      if (cycle >= reset_start && reset_start >= 0) begin
        cmd_valid <= 1'b0;
      end else if (cmd_valid && !cmd_ready && rst_n) begin
        // held with its payload
      end else if (command_index < commands.size() && idle_left == 0) begin
        present(commands[command_index]);
      end else begin
        cmd_valid <= 1'b0;
        if (idle_left > 0) idle_left--;
      end

      // Output backpressure
      if (long_stalls) begin
        if (stall_left > 0) begin
          stall_left--;
          rec_ready <= 1'b0;
        end else if (open_left > 0) begin
          open_left--;
          rec_ready <= ($urandom_range(0, 99) < 80);
        end else begin
          stall_left = $urandom_range(0, 3) == 0 ? $urandom_range(300, 3000) :
              $urandom_range(1, 40);
          open_left = $urandom_range(1, 60);
          rec_ready <= 1'b0;
        end
      end else begin
        rec_ready <= ($urandom_range(0, 99) < rec_ready_percent);
      end
    end
  end

  // SEQUENCE
  initial begin
    if (MODE == MODE_FORWARD || MODE == MODE_REUSE || MODE == MODE_THROUGHPUT) begin
      rec_ready_percent = 100;
    end else if (MODE == MODE_STALL) begin
      long_stalls = 1'b1;
    end else begin
      rec_ready_percent = 70;
    end
    if (MODE == MODE_RESET) reset_phases = 12;

    build_phase();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    running = 1'b1;
    if (MODE == MODE_RESET) begin
      reset_start = cycle + $urandom_range(20, 600);
      reset_end   = reset_start + 1 + resets_done % 8;
    end

    while (!(command_index >= commands.size() && expected.size() == 0 && reset_start < 0)) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "watchdog: %0d of %0d commands taken, %0d outputs missing",
             command_index,
             commands.size(),
             expected.size()
             ));
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (rec_valid) fail("output after the last expected one");

    foreach (frame_records[n]) begin
      if (!frame_exact(frame_records[n]))
        fail($sformatf("model frame %0d is not the closed form", n));
    end
    if (MODE == MODE_THROUGHPUT) begin
      $display("CSW_MEASURE ccl-stats commands %0d cycles %0d commands_per_cycle %0.3f", accepted,
               last_accept - first_accept + 1,
               real'(accepted) / real'(last_accept - first_accept + 1));
      $display("CSW_MEASURE ccl-stats emit_to_record_cycles %0d",
               first_record - first_output_accept);
      if (last_accept - first_accept + 1 != accepted)
        fail($sformatf(
             "%0d commands took %0d cycles with rec_ready high",
             accepted,
             last_accept - first_accept + 1
             ));
    end
    $display("ccl-stats mode %0d: %0d commands, %0d records, %0d markers, %0d resets, %0d cycles",
             MODE, accepted, records_seen, markers_seen, resets_done, cycle);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
