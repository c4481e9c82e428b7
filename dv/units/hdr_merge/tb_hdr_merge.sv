`timescale 1ns / 1ps
`include "csw_hdr_defs.vh"

module tb;
  parameter int MODE = 0;  // 0 random, 1 full rate, 2 heavy backpressure, 3 reset under traffic
  parameter int JOBS = 400;
  parameter int WATCHDOG_CYCLES = 400000;

  localparam int LANES = 8;
  localparam int EXPOSURES = 4;
  localparam int PARAM_SETS = 4;
  localparam int SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam longint VALUE_MAX = (64'd1 << 24) - 1;
  localparam int STALL_LIMIT = 5000;  // cycles without output while groups are owed

  localparam int MODE_RANDOM = 0;
  localparam int MODE_RATE = 1;
  localparam int MODE_BACKPRESSURE = 2;
  localparam int MODE_RESET = 3;

  typedef struct {
    bit [3:0][19:0]  gain;
    bit [15:0][15:0] black;  // entry 4 * exposure + quad position
    bit [2:0][15:0]  knee;
    bit [2:0][15:0]  slope;
    bit [2:0][23:0]  base;
    bit [2:0][4:0]   shift;
    bit [15:0]       saturation;
    bit [244:0]      other;  // temporal fields, which the merge must ignore
  } params_t;

  typedef struct {
    bit                 marker;
    bit                 read_error;
    bit [3:0][7:0][15:0] raw;
    bit [7:0][23:0]     prev;
    bit [11:0]          row;
    bit [11:0]          column;
    bit                 first;
    bit                 last;
    bit [2:0]           exposures;
    bit                 temporal;
    bit                 policy;
    bit [1:0]           set;
    bit                 load;  // the set takes new values before this group
    params_t            params;
    bit [7:0][23:0]     value;  // expected
    bit [7:0][3:0]      flags;
  } group_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PARAM_SETS*SET_WIDTH-1:0] param_sets = '0;
  logic grp_valid = 1'b0;
  wire grp_ready;
  logic grp_marker = 1'b0;
  logic grp_read_error = 1'b0;
  logic [EXPOSURES*LANES*16-1:0] grp_raw = '0;
  logic [LANES*24-1:0] grp_prev = '0;
  logic [11:0] grp_row = '0;
  logic [11:0] grp_column = '0;
  logic grp_first = 1'b0;
  logic grp_last = 1'b0;
  logic [2:0] grp_exposures = '0;
  logic grp_temporal = 1'b0;
  logic grp_policy = 1'b0;
  logic [1:0] grp_set = '0;
  wire mrg_valid;
  logic mrg_ready = 1'b0;
  wire mrg_marker;
  wire mrg_read_error;
  wire [LANES*24-1:0] mrg_value;
  wire [LANES*4-1:0] mrg_flags;
  wire [LANES*24-1:0] mrg_prev;
  wire [11:0] mrg_row;
  wire [11:0] mrg_column;
  wire mrg_first;
  wire mrg_last;
  wire mrg_temporal;
  wire [1:0] mrg_set;

  csw_hdr_merge #(
      .LANES(LANES),
      .EXPOSURES(EXPOSURES),
      .PARAM_SETS(PARAM_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .param_sets(param_sets),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_raw(grp_raw),
      .grp_prev(grp_prev),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .grp_first(grp_first),
      .grp_last(grp_last),
      .grp_exposures(grp_exposures),
      .grp_temporal(grp_temporal),
      .grp_policy(grp_policy),
      .grp_set(grp_set),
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
      .mrg_set(mrg_set)
  );

  always #1 clk = ~clk;

  // TEST STATE
  group_t groups[$];
  group_t expected[$];
  params_t shadow[PARAM_SETS];  // what the generated groups assume each set holds
  int in_flight[PARAM_SETS];
  longint cycle = 0;
  longint last_output = 0;
  int errors = 0;
  int groups_checked = 0;
  int markers_checked = 0;
  int grp_valid_percent = 80;
  int mrg_ready_percent = 70;
  bit reset_pending = 1'b0;

  // Rate probes
  longint first_input = -1;
  longint first_output = -1;
  longint last_input = -1;
  longint rate_outputs = 0;
  longint rate_gaps = 0;
  int latency = -1;

  // Stimulus reach, counted by the reference model
  int hit_ghost[2];
  int hit_near_threshold;
  int hit_alpha_inside;
  int hit_alpha_full;
  int hit_knee_edge;
  int hit_clamp;
  int hit_clip_saturation;
  int hit_clip_overflow;
  int hit_black_above;
  int hit_wide_shift;
  int hit_gain_zero;
  int hit_gain_max;
  int hit_exposures[5];
  int hit_set_change;  // consecutive groups taken on different sets
  int last_set = -1;

  task automatic fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endtask

  // REFERENCE MODEL
  // The merge arithmetic of the interface specification, section Merge, in
  // 64-bit integers.
  function automatic void merge_pixel(input params_t p, input int exposures, input bit policy,
                                      input int row, input int column, input longint v[4],
                                      input bit count, output longint value,
                                      output bit [3:0] flags);
    longint d[4];
    longint s[4];
    longint acc, alpha, t, diff, magnitude, scaled;
    int c = 2 * (row % 2) + (column % 2);
    flags = 4'b0000;
    for (int i = 0; i < exposures; i++) begin
      d[i] = v[i] - longint'(p.black[4*i+c]);
      if (d[i] < 0) begin
        d[i] = 0;
        if (count) hit_black_above++;
      end
      scaled = (d[i] * longint'(p.gain[i]) + 128) >>> 8;
      s[i] = (scaled > VALUE_MAX) ? VALUE_MAX : scaled;
      if (count && scaled > VALUE_MAX) hit_clamp++;
    end
    acc = s[0];
    for (int j = 0; j < exposures - 1; j++) begin
      if (v[j] <= longint'(p.knee[j])) begin
        alpha = 0;
      end else begin
        alpha = ((v[j] - longint'(p.knee[j])) * longint'(p.slope[j])) >>> 8;
        if (alpha > 256) alpha = 256;
      end
      if (count && v[j] == longint'(p.knee[j]) + 1) hit_knee_edge++;
      t = longint'(p.base[j]) + ((p.shift[j] >= 24) ? 0 : (s[j+1] >> p.shift[j]));
      diff = s[j+1] - acc;
      magnitude = (diff < 0) ? -diff : diff;
      if (count) begin
        if (alpha > 0 && alpha < 256) hit_alpha_inside++;
        if (alpha == 256) hit_alpha_full++;
        if (p.shift[j] >= 24) hit_wide_shift++;
        if (alpha > 0 && alpha < 256 && magnitude - t >= -1 && magnitude - t <= 1)
          hit_near_threshold++;
      end
      if (alpha > 0 && alpha < 256 && magnitude > t) begin
        flags[j] = 1'b1;
        alpha = policy ? 256 : 0;
        if (count) hit_ghost[policy]++;
      end
      acc = acc + ((alpha * diff + 128) >>> 8);
    end
    value = acc;
    scaled = (d[exposures-1] * longint'(p.gain[exposures-1]) + 128) >>> 8;
    if (v[exposures-1] >= longint'(p.saturation)) begin
      flags[3] = 1'b1;
      if (count) hit_clip_saturation++;
    end
    if (scaled > VALUE_MAX) begin
      flags[3] = 1'b1;
      if (count) hit_clip_overflow++;
    end
  endfunction

  // Merged value after pairs below stop, used to aim exposure stop at a ghost threshold
  function automatic longint partial_acc(input params_t p, input bit policy, input int row,
                                         input int column, input longint v[4], input int stop);
    longint value;
    bit [3:0] flags;
    merge_pixel(p, stop, policy, row, column, v, 1'b0, value, flags);
    return value;
  endfunction

  function automatic bit [SET_WIDTH-1:0] pack_set(input params_t p);
    bit [SET_WIDTH-1:0] bits;
    bits = '0;
    for (int i = 0; i < 4; i++) bits[`CSW_HDR_SET_GAIN+20*i+:20] = p.gain[i];
    for (int n = 0; n < 16; n++) bits[`CSW_HDR_SET_BLACK+16*n+:16] = p.black[n];
    for (int j = 0; j < 3; j++) begin
      bits[`CSW_HDR_SET_KNEE+16*j+:16] = p.knee[j];
      bits[`CSW_HDR_SET_SLOPE+16*j+:16] = p.slope[j];
      bits[`CSW_HDR_SET_BASE+24*j+:24] = p.base[j];
      bits[`CSW_HDR_SET_SHIFT+5*j+:5] = p.shift[j];
    end
    bits[`CSW_HDR_SET_SAT+:16] = p.saturation;
    bits[SET_WIDTH-1:`CSW_HDR_SET_DIFF_SHIFT] = p.other;
    return bits;
  endfunction

  // STIMULUS
  function automatic longint pick(input longint low, input longint high);
    longint unsigned draw = {$urandom, $urandom};
    if (high <= low) return low;
    return low + longint'(draw % longint'(high - low + 1));
  endfunction

  function automatic params_t random_params(input longint mask);
    params_t p;
    for (int i = 0; i < 4; i++) begin
      case ($urandom % 10)
        0: p.gain[i] = 20'd0;
        1: p.gain[i] = 20'hfffff;
        2, 3: p.gain[i] = 20'($urandom);
        default: p.gain[i] = 20'(pick(256, 256 * 64));
      endcase
    end
    for (int n = 0; n < 16; n++) begin
      case ($urandom % 8)
        0: p.black[n] = 16'd0;
        1: p.black[n] = 16'(pick(mask / 2, 16'hffff));
        default: p.black[n] = 16'(pick(0, mask / 16));
      endcase
    end
    for (int j = 0; j < 3; j++) begin
      p.knee[j] = 16'(($urandom % 5 == 0) ? pick(0, mask) : pick(mask / 2, mask));
      case ($urandom % 8)
        0: p.slope[j] = 16'd0;
        1: p.slope[j] = 16'hffff;
        default: p.slope[j] = 16'(pick(1, 4096));
      endcase
      case ($urandom % 6)
        0: p.base[j] = 24'd0;
        1: p.base[j] = 24'($urandom);
        default: p.base[j] = 24'(pick(0, 4096));
      endcase
      p.shift[j] = 5'($urandom);
    end
    p.saturation = 16'(($urandom % 4 == 0) ? $urandom : pick(mask - 64, mask));
    p.other = {8{$urandom}};
    return p;
  endfunction

  function automatic longint random_raw(input params_t p, input longint mask, input int exposure,
                                        input int c);
    longint v;
    case ($urandom % 9)
      0: v = pick(0, mask);
      1: v = mask - pick(0, 3);
      2: v = longint'(p.saturation) + pick(0, 4) - 2;
      3: v = longint'(p.black[4*exposure+c]) + pick(0, 4) - 2;
      4, 5: v = (exposure < 3) ? longint'(p.knee[exposure]) + pick(0, 4) - 1 : pick(0, mask);
      6: begin
        // near the end of the knee ramp, where alpha reaches 256
        longint ramp = (exposure < 3 && p.slope[exposure] != 0) ?
            (65536 + p.slope[exposure] - 1) / p.slope[exposure] : 0;
        v = (exposure < 3) ? longint'(p.knee[exposure]) + ramp + pick(0, 4) - 2 : pick(0, mask);
      end
      default: v = pick(0, mask / 4);
    endcase
    if (v < 0) v = 0;
    return v & mask;
  endfunction

  // Raw value of exposure pair + 1 that puts its scaled value near the pair's
  // ghost threshold, above or below acc.
  function automatic longint aimed_raw(input params_t p, input longint mask, input int pair,
                                       input int c, input longint acc);
    longint target, gain, d, v;
    longint sign = ($urandom % 2 == 0) ? 1 : -1;
    gain = longint'(p.gain[pair+1]);
    target = acc + sign * longint'(p.base[pair]);
    for (int k = 0; k < 3; k++) begin
      longint t = longint'(p.base[pair]) + ((p.shift[pair] >= 24) ? 0 : (target >> p.shift[pair]));
      target = acc + sign * t;
      if (target < 0) target = 0;
      if (target > VALUE_MAX) target = VALUE_MAX;
    end
    target = target + pick(0, 4) - 2;
    if (target < 0) target = 0;
    if (gain == 0) return pick(0, mask);
    d = (target * 256 + gain / 2) / gain;
    v = d + longint'(p.black[4*(pair+1)+c]) + pick(0, 2) - 1;
    if (v < 0) v = 0;
    if (v > mask) v = mask;
    return v;
  endfunction

  task automatic add_job(input int set, input bit fresh, input longint mask, input int exposures,
                         input int rows, input int width_groups, input bit policy);
    group_t g;
    params_t p;
    bit temporal = $urandom % 2;
    int row0 = $urandom % (4096 - rows);
    int column0 = 8 * ($urandom % (512 - width_groups));
    if (fresh) shadow[set] = random_params(mask);
    p = shadow[set];
    hit_exposures[exposures]++;
    if (p.gain[0] == 0) hit_gain_zero++;
    if (p.gain[0] == 20'hfffff) hit_gain_max++;
    for (int r = 0; r < rows; r++) begin
      for (int k = 0; k < width_groups; k++) begin
        g = '{default: 0};
        g.load = fresh && r == 0 && k == 0;
        g.params = p;
        g.row = 12'(row0 + r);
        g.column = 12'(column0 + 8 * k);
        g.first = (k == 0);
        g.last = (k == width_groups - 1);
        g.exposures = 3'(exposures);
        g.temporal = temporal;
        g.policy = policy;
        g.set = 2'(set);
        for (int l = 0; l < LANES; l++) begin
          longint v[4];
          longint value;
          bit [3:0] flags;
          int column = column0 + 8 * k + l;
          int c = 2 * ((row0 + r) % 2) + (column % 2);
          v = '{0, 0, 0, 0};
          for (int i = 0; i < exposures; i++) v[i] = random_raw(p, mask, i, c);
          if (exposures > 1 && $urandom % 2 == 0) begin
            int pair = $urandom % (exposures - 1);
            if ($urandom % 2 == 0 && p.slope[pair] != 0) begin
              v[pair] = longint'(p.knee[pair]) + pick(1, 65536 / p.slope[pair]);
              if (v[pair] > mask) v[pair] = mask;
            end
            v[pair+1] = aimed_raw(p, mask, pair, c,
                                  partial_acc(p, policy, row0 + r, column, v, pair + 1));
          end
          for (int i = 0; i < 4; i++) g.raw[i][l] = 16'(v[i]);
          if (temporal) g.prev[l] = 24'($urandom);
          merge_pixel(p, exposures, policy, row0 + r, column, v, 1'b1, value, flags);
          g.value[l] = 24'(value);
          g.flags[l] = flags;
        end
        groups.push_back(g);
      end
    end
    // The marker carries junk in its pixel fields, which pass through or are ignored
    g = '{default: 0};
    g.marker = 1'b1;
    g.read_error = ($urandom % 4 == 0);
    g.params = p;
    g.exposures = 3'(exposures);
    g.temporal = temporal;
    g.policy = policy;
    g.set = 2'(set);
    g.row = 12'($urandom);
    g.column = 12'($urandom);
    g.first = 1'($urandom);
    g.last = 1'($urandom);
    for (int i = 0; i < 4; i++) for (int l = 0; l < LANES; l++) g.raw[i][l] = 16'($urandom);
    for (int l = 0; l < LANES; l++) g.prev[l] = 24'($urandom);
    groups.push_back(g);
  endtask

  function automatic longint format_mask(input int format);
    case (format)
      0: return 64'h03ff;
      1: return 64'h0fff;
      2: return 64'h3fff;
      default: return 64'hffff;
    endcase
  endfunction

  // Short jobs on random sets, so groups of up to four sets share the pipeline
  task automatic add_random_jobs(input int count);
    for (int n = 0; n < count; n++) begin
      int set = $urandom % PARAM_SETS;
      bit fresh = ($urandom % 3 == 0);
      add_job(set, fresh, format_mask($urandom % 4), 1 + $urandom % 4, 1 + $urandom % 3,
              1 + $urandom % 6, $urandom % 2);
    end
  endtask

  // Corner values on one set: zero and largest gains, black levels above
  // every raw value, shifts of 24 and more, no knee ramp and a one-step ramp
  task automatic add_corner_jobs();
    params_t p;
    for (int variant = 0; variant < 6; variant++) begin
      for (int exposures = 1; exposures <= 4; exposures++) begin
        for (int policy = 0; policy < 2; policy++) begin
          p = random_params(64'hffff);
          case (variant)
            0: for (int i = 0; i < 4; i++) p.gain[i] = 20'hfffff;
            1: for (int i = 0; i < 4; i++) p.gain[i] = 20'd0;
            2: for (int n = 0; n < 16; n++) p.black[n] = 16'hffff;
            3: for (int j = 0; j < 3; j++) p.shift[j] = 5'(24 + $urandom % 8);
            4: for (int j = 0; j < 3; j++) p.slope[j] = 16'hffff;
            default: for (int j = 0; j < 3; j++) begin
              p.base[j] = 24'd0;
              p.shift[j] = 5'd31;
              p.slope[j] = 16'd1;
            end
          endcase
          shadow[(variant + exposures) % PARAM_SETS] = p;
          add_job((variant + exposures) % PARAM_SETS, 1'b0, 64'hffff, exposures, 2, 2, policy);
          groups[groups.size()-2*2-1].load = 1'b1;
        end
      end
    end
  endtask

  // GROUP DRIVER
  int driven = -1;  // index in groups of the group on the port
  int next_group = 0;

  always @(posedge clk) begin
    if (rst_n && grp_valid && grp_ready) begin
      if (first_input < 0) first_input = cycle;
      last_input = cycle;
      in_flight[grp_set]++;
      if (!grp_marker && last_set >= 0 && last_set != grp_set) hit_set_change++;
      if (!grp_marker) last_set = grp_set;
      expected.push_back(groups[next_group]);
      next_group++;
    end
  end

  task automatic drive_groups();
    group_t g;
    forever begin
      @(negedge clk);
      if (reset_pending) begin
        grp_valid = 1'b0;
        driven = -1;
        continue;
      end
      if (grp_valid && driven == next_group) continue;
      grp_valid = 1'b0;
      if (next_group >= groups.size()) continue;
      g = groups[next_group];
      // A set takes new values only once no group that reads it is in the unit
      if (g.load && driven != next_group) begin
        if (in_flight[g.set] != 0) continue;
        param_sets[g.set*SET_WIDTH+:SET_WIDTH] = pack_set(g.params);
      end
      if (MODE != MODE_RATE && ($urandom % 100) >= grp_valid_percent) begin
        // An idle port carries junk, which must not reach a group in the pipeline
        driven = next_group;
        grp_marker = 1'($urandom);
        grp_read_error = 1'($urandom);
        grp_raw = {16{$urandom}};
        grp_prev = {6{$urandom}};
        grp_row = 12'($urandom);
        grp_column = 12'($urandom);
        grp_exposures = 3'($urandom);
        grp_temporal = 1'($urandom);
        grp_policy = 1'($urandom);
        grp_set = 2'($urandom);
        continue;
      end
      driven = next_group;
      grp_valid = 1'b1;
      grp_marker = g.marker;
      grp_read_error = g.read_error;
      grp_raw = g.raw;
      grp_prev = g.prev;
      grp_row = g.row;
      grp_column = g.column;
      grp_first = g.first;
      grp_last = g.last;
      grp_exposures = g.exposures;
      grp_temporal = g.temporal;
      grp_policy = g.policy;
      grp_set = g.set;
    end
  endtask

  // OUTPUT CHECK
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && mrg_valid && mrg_ready) begin
      group_t want;
      last_output = cycle;
      if (first_output < 0) begin
        first_output = cycle;
        latency = int'(cycle - first_input);
      end
      rate_outputs++;
      if (expected.size() == 0) begin
        fail("merged group with none expected");
      end else begin
        want = expected.pop_front();
        in_flight[want.set]--;
        if (mrg_marker != want.marker || mrg_read_error != want.read_error ||
            mrg_prev != want.prev || mrg_row != want.row || mrg_column != want.column ||
            mrg_first != want.first || mrg_last != want.last ||
            mrg_temporal != want.temporal || mrg_set != want.set) begin
          fail($sformatf(
               "pass-through fields: marker %0d/%0d error %0d/%0d row %0d/%0d column %0d/%0d set %0d/%0d",
               mrg_marker, want.marker, mrg_read_error, want.read_error, mrg_row, want.row,
               mrg_column, want.column, mrg_set, want.set));
        end
        if (want.marker) begin
          markers_checked++;
        end else begin
          groups_checked++;
          for (int l = 0; l < LANES; l++) begin
            if (mrg_value[24*l+:24] != want.value[l] || mrg_flags[4*l+:4] != want.flags[l]) begin
              fail($sformatf(
                   "row %0d column %0d lane %0d E %0d set %0d: value %0d flags %b, expected %0d flags %b (raw %0d %0d %0d %0d)",
                   want.row, want.column, l, want.exposures, want.set, mrg_value[24*l+:24],
                   mrg_flags[4*l+:4], want.value[l], want.flags[l], want.raw[0][l],
                   want.raw[1][l], want.raw[2][l], want.raw[3][l]));
            end
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (MODE == MODE_RATE) mrg_ready = 1'b1;
    else mrg_ready = ($urandom % 100) < mrg_ready_percent;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog: test did not finish");
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
    if (rst_n && expected.size() != 0 && cycle - last_output > STALL_LIMIT) begin
      fail($sformatf("no merged group for %0d cycles with %0d owed", STALL_LIMIT,
                     expected.size()));
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  end

  task automatic wait_done();
    while ((next_group < groups.size() || expected.size() != 0) && cycle < WATCHDOG_CYCLES)
      @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic require(input string name, input int count, input int least);
    $display("CSW_MEASURE hdr-merge reach %s %0d", name, count);
    if (count < least) fail($sformatf("stimulus reached %s %0d times, at least %0d wanted", name,
                                      count, least));
  endtask

  task automatic check_reach();
    require("ghost_keep", hit_ghost[0], 20);
    require("ghost_short", hit_ghost[1], 20);
    require("near_threshold", hit_near_threshold, 10);
    require("alpha_inside", hit_alpha_inside, 100);
    require("alpha_full", hit_alpha_full, 100);
    require("knee_edge", hit_knee_edge, 20);
    require("clamp", hit_clamp, 20);
    require("clip_saturation", hit_clip_saturation, 20);
    require("clip_overflow", hit_clip_overflow, 20);
    require("black_above_raw", hit_black_above, 20);
    require("shift_24_up", hit_wide_shift, 20);
    require("gain_zero_jobs", hit_gain_zero, 2);
    require("gain_max_jobs", hit_gain_max, 2);
    require("set_change", hit_set_change, 50);
    for (int e = 1; e <= 4; e++) require($sformatf("exposures_%0d_jobs", e), hit_exposures[e], 5);
  endtask

  // Groups offered from the first cycle after reset, with the sets as they are
  task automatic reset_round();
    @(negedge clk);
    reset_pending = 1'b1;
    rst_n = 1'b0;
    grp_valid = 1'b0;
    repeat (1 + $urandom % 5) @(negedge clk);
    if (grp_ready || mrg_valid) fail("handshake output high in reset");
    groups.delete();
    expected.delete();
    next_group = 0;
    driven = -1;
    for (int s = 0; s < PARAM_SETS; s++) in_flight[s] = 0;
    // The first job after reset finds every set loaded already
    add_random_jobs(1);
    for (int s = 0; s < PARAM_SETS; s++) param_sets[s*SET_WIDTH+:SET_WIDTH] = pack_set(shadow[s]);
    groups[0].load = 1'b0;
    grp_valid = 1'b1;
    grp_marker = groups[0].marker;
    grp_read_error = groups[0].read_error;
    grp_raw = groups[0].raw;
    grp_prev = groups[0].prev;
    grp_row = groups[0].row;
    grp_column = groups[0].column;
    grp_first = groups[0].first;
    grp_last = groups[0].last;
    grp_exposures = groups[0].exposures;
    grp_temporal = groups[0].temporal;
    grp_policy = groups[0].policy;
    grp_set = groups[0].set;
    driven = 0;
    rst_n = 1'b1;
    reset_pending = 1'b0;
    @(posedge clk);
    #0.1;
    if (next_group != 1) fail("group offered in the first cycle after reset was not taken");
  endtask

  initial begin
    for (int s = 0; s < PARAM_SETS; s++) begin
      shadow[s] = random_params(64'hffff);
      param_sets[s*SET_WIDTH+:SET_WIDTH] = pack_set(shadow[s]);
      in_flight[s] = 0;
    end
    fork
      drive_groups();
    join_none
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (MODE)
      MODE_RATE: begin
        // Fixed sets, interleaved, with the port always offered and always ready
        for (int n = 0; n < JOBS; n++) begin
          add_job($urandom % PARAM_SETS, 1'b0, format_mask($urandom % 4), 1 + $urandom % 4, 2,
                  8, $urandom % 2);
        end
        wait_done();
        rate_gaps = (last_output - first_output + 1) - rate_outputs;
        $display("CSW_MEASURE hdr-merge-rate groups %0d cycles %0d groups_per_cycle %0.3f latency %0d",
                 rate_outputs, last_output - first_output + 1,
                 real'(rate_outputs) / real'(last_output - first_output + 1), latency);
        if (rate_gaps != 0) fail($sformatf("%0d idle output cycles at full rate", rate_gaps));
        if (last_input - first_input != last_output - first_output)
          fail("input and output spans differ at full rate");
      end
      MODE_RESET: begin
        for (int round = 0; round < 6; round++) begin
          add_random_jobs(JOBS / 6);
          repeat (50 + $urandom % 400) @(posedge clk);
          reset_round();
        end
        add_random_jobs(JOBS / 6);
        wait_done();
      end
      default: begin
        if (MODE == MODE_BACKPRESSURE) begin
          grp_valid_percent = 50;
          mrg_ready_percent = 25;
        end
        add_corner_jobs();
        add_random_jobs(JOBS);
        wait_done();
        check_reach();
      end
    endcase
    if (expected.size() != 0 || next_group != groups.size())
      fail($sformatf("%0d groups never came out", expected.size() + groups.size() - next_group));
    $display("CSW_MEASURE hdr-merge groups %0d markers %0d cycles %0d", groups_checked,
             markers_checked, cycle);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
