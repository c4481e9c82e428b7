`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter LANES = 16;
  parameter SHARED_BINS = 4096;
  parameter SPECTRAL = 0;  // 0 histogram and empty jobs, 1 spectral jobs
  parameter JOBS = 60;
  parameter THROUGHPUT = 0;
  parameter RESET = 0;  // 1: reset in mid-traffic, then a push in the first cycle after it  // 1: no gaps, no backpressure, rate checked per job
  parameter MAX_CYCLES = 3000000;

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam PIXEL_WIDTH = `CSW_PIXEL_WIDTH;
  localparam WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH;
  localparam K_WIDTH = `CSW_K_WIDTH;
  localparam PAIRS = `CSW_MAX_PAIRS;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.302 clk = !clk;

  // DUT PORTS
  reg                              job_push = 1'b0;
  reg                              job_empty = 1'b0;
  reg                              job_mode = 1'b0;
  reg  [     `CSW_SHIFT_WIDTH-1:0] job_shift = '0;
  reg  [    `CSW_OFFSET_WIDTH-1:0] job_offset = '0;
  reg  [     `CSW_COUNT_WIDTH-1:0] job_bins = '0;
  reg  [     `CSW_COUNT_WIDTH-1:0] job_tiles_x = '0;
  reg  [     `CSW_COUNT_WIDTH-1:0] job_tiles_y = '0;
  reg  [       `CSW_DIM_WIDTH-1:0] job_tile_width = '0;
  reg  [       `CSW_DIM_WIDTH-1:0] job_tile_height = '0;
  reg  [       `CSW_DIM_WIDTH-1:0] job_width = '0;
  reg  [     `CSW_PAIRS_WIDTH-1:0] job_pairs = '0;
  reg  [        PAIRS*K_WIDTH-1:0] job_k1 = '0;
  reg  [        PAIRS*K_WIDTH-1:0] job_k2 = '0;
  wire                             job_ready;
  reg                              grp_valid = 1'b0;
  wire                             grp_ready;
  reg                              grp_marker = 1'b0;
  reg                              grp_read_error = 1'b0;
  reg  [    LANES*PIXEL_WIDTH-1:0] grp_pixels = '0;
  reg  [                LANES-1:0] grp_lane_valid = '0;
  reg  [       `CSW_DIM_WIDTH-1:0] grp_row = '0;
  reg  [       `CSW_DIM_WIDTH-1:0] grp_column = '0;
  wire                             upd_valid;
  reg                              upd_ready = 1'b0;
  wire                             upd_marker;
  wire                             upd_read_error;
  wire [                LANES-1:0] upd_lane_valid;
  wire [              2*LANES-1:0] upd_side;
  wire [LANES*BIN_INDEX_WIDTH-1:0] upd_bin;
  wire [   LANES*WEIGHT_WIDTH-1:0] upd_weight;

  csw_index #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_mode(job_mode),
      .job_shift(job_shift),
      .job_offset(job_offset),
      .job_bins(job_bins),
      .job_tiles_x(job_tiles_x),
      .job_tiles_y(job_tiles_y),
      .job_tile_width(job_tile_width),
      .job_tile_height(job_tile_height),
      .job_width(job_width),
      .job_pairs(job_pairs),
      .job_k1(job_k1),
      .job_k2(job_k2),
      .job_ready(job_ready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight)
  );

  // JOB DESCRIPTION
  class index_job;
    bit empty;
    bit spectral;
    int shift;
    int offset;
    int value_bins;
    int tiles_x;
    int tiles_y;
    int tile_width;
    int tile_height;
    int width;
    int height;
    int pairs;
    int k1[PAIRS];
    int k2[PAIRS];
    int pixel_mask;
    bit flat;
    int flat_value;
    bit read_error;
    int groups_kept;  // groups sent before a read error cuts the job
    int lanes_kept;  // valid lanes of the last group of a cut job
  endclass

  // EXPECTED BEAT
  class index_beat;
    bit marker;
    bit read_error;
    bit lane_valid[LANES];
    int side[LANES];
    int bin[LANES];
    int weight[LANES];
  endclass

  mailbox #(index_job) job_box = new();
  index_beat expected[$];
  int errors = 0;
  int jobs_driven = 0;
  int markers_seen = 0;
  int beats_seen = 0;
  longint cycle = 0;
  longint last_progress = 0;
  longint accept_cycle;
  int setup_cycles_max = 0;
  longint previous_marker_cycle = -1;

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // RANDOM JOBS
  function automatic index_job make_histogram(int index);
    index_job job = new();
    int tile_widths[7] = '{1, 2, 3, 15, 16, 17, 0};
    int tiles;
    int choice;
    job.empty = 0;
    job.spectral = 0;
    case (index % 3)
      0: job.tiles_x = 1;
      1: job.tiles_x = pick(1, 12);
      default: job.tiles_x = pick(13, 80);
    endcase
    job.tiles_y = pick(1, (index % 4 == 0 || job.tiles_x > 12) ? 1 : 6);
    while (job.tiles_x * job.tiles_y > SHARED_BINS) job.tiles_y = 1;
    tiles = job.tiles_x * job.tiles_y;
    job.value_bins = pick(1, SHARED_BINS / tiles);
    if ($urandom % 4 == 0) job.value_bins = SHARED_BINS / tiles;
    choice = pick(0, 6);
    job.tile_width = (choice == 6) ? pick(1, 40) : tile_widths[choice];
    job.tile_height = pick(1, 5);
    // ROI ends inside, at, or past the last tile column
    case ($urandom % 3)
      0: job.width = pick(1, job.tiles_x * job.tile_width);
      1: job.width = job.tiles_x * job.tile_width + pick(1, 3 * LANES);
      default: job.width = pick(1, 6 * LANES + 3);
    endcase
    if (job.width > 800) job.width = pick(1, 800);
    job.height = pick(1, job.tiles_y * job.tile_height + 4);
    if (job.height > 24) job.height = pick(1, 24);
    if (job.width > 200 && job.height > 4) job.height = pick(1, 4);
    case ($urandom % 4)
      0: job.pixel_mask = 16'h00ff;
      1: job.pixel_mask = 16'h03ff;
      2: job.pixel_mask = 16'h0fff;
      default: job.pixel_mask = 16'hffff;
    endcase
    job.shift = ($urandom % 2) ? pick(0, 3) : pick(0, 15);
    job.offset = ($urandom % 3 == 0) ? 0 : (($urandom % 2) ? pick(0, 300) : pick(0, 65535));
    job.flat = ($urandom % 5 == 0);
    job.flat_value = $urandom & job.pixel_mask;
    job.pairs = pick(1, 8);
    foreach (job.k1[j]) begin
      job.k1[j] = $urandom % 64;
      job.k2[j] = $urandom % 64;
    end
    return job;
  endfunction

  function automatic index_job make_spectral(int size);
    index_job job = new();
    int half = size / 2;
    int factor;
    job.empty = 0;
    job.spectral = 1;
    job.width = size;
    job.height = size;
    job.pairs = pick(1, 8);
    foreach (job.k1[j]) begin
      case ($urandom % 4)
        0: begin
          job.k1[j] = 0;
          job.k2[j] = 0;
        end
        1: begin
          // pairs that share a factor with M
          factor = pick(1, half);
          while (half % factor != 0) factor = factor - 1;
          job.k1[j] = (factor * pick(0, size)) % size;
          job.k2[j] = (factor * pick(0, size)) % size;
        end
        default: begin
          job.k1[j] = $urandom % size;
          job.k2[j] = $urandom % size;
        end
      endcase
    end
    job.pixel_mask = ($urandom % 2) ? 16'hffff : 16'h0fff;
    job.flat = ($urandom % 8 == 0);
    job.flat_value = $urandom & job.pixel_mask;
    // unused histogram fields carry junk, as they may from the registers
    job.shift = $urandom % 16;
    job.offset = $urandom % 65536;
    job.value_bins = $urandom % 8192;
    job.tiles_x = $urandom % 8192;
    job.tiles_y = $urandom % 8192;
    job.tile_width = $urandom % 65536;
    job.tile_height = $urandom % 65536;
    return job;
  endfunction

  function automatic index_job make_empty();
    index_job job = new();
    job.empty = 1;
    job.spectral = $urandom % 2;
    job.shift = $urandom % 16;
    job.offset = $urandom % 65536;
    job.value_bins = $urandom % 8192;
    job.tiles_x = $urandom % 8192;
    job.tiles_y = $urandom % 8192;
    job.tile_width = $urandom % 65536;
    job.tile_height = $urandom % 65536;
    job.width = $urandom % 65536;
    job.height = 0;
    job.pairs = pick(1, 8);
    foreach (job.k1[j]) begin
      job.k1[j] = $urandom % 64;
      job.k2[j] = $urandom % 64;
    end
    return job;
  endfunction

  // REFERENCE MODEL
  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic void model_histogram(index_job job, int row, int column, int pixels[LANES],
                                          bit valid[LANES]);
    index_beat beat = new();
    int d;
    int v;
    int tile_x;
    int tile_y;
    beat.marker = 0;
    beat.read_error = 0;
    for (int l = 0; l < LANES; l++) begin
      beat.lane_valid[l] = valid[l];
      beat.side[l] = 0;
      beat.bin[l] = 0;
      beat.weight[l] = 1;
      d = pixels[l] - job.offset;
      if (d < 0) begin
        beat.side[l] = 1;
      end else begin
        v = d >> job.shift;
        if (v >= job.value_bins) begin
          beat.side[l] = 2;
        end else begin
          tile_x = min_int((column + l) / job.tile_width, job.tiles_x - 1);
          tile_y = min_int(row / job.tile_height, job.tiles_y - 1);
          beat.bin[l] = (tile_y * job.tiles_x + tile_x) * job.value_bins + v;
        end
      end
    end
    expected.push_back(beat);
  endfunction

  function automatic void model_spectral(index_job job, int row, int column, int pixels[LANES],
                                         bit valid[LANES]);
    int half = job.width / 2;
    int phase;
    for (int j = 0; j < job.pairs; j++) begin
      index_beat beat = new();
      beat.marker = 0;
      beat.read_error = 0;
      for (int l = 0; l < LANES; l++) begin
        phase = (row * job.k1[j] + (column + l) * job.k2[j]) % job.width;
        beat.lane_valid[l] = valid[l];
        beat.side[l] = 0;
        beat.bin[l] = j * half + phase % half;
        beat.weight[l] = (phase < half) ? pixels[l] : -pixels[l];
      end
      expected.push_back(beat);
    end
  endfunction

  function automatic void model_marker(bit read_error);
    index_beat beat = new();
    beat.marker = 1;
    beat.read_error = read_error;
    for (int l = 0; l < LANES; l++) begin
      beat.lane_valid[l] = 0;
      beat.side[l] = 0;
      beat.bin[l] = 0;
      beat.weight[l] = 0;
    end
    expected.push_back(beat);
  endfunction

  // DISPATCH
  bit hold_ready = 0;
  bit push_now = 0;
  bit queue_jobs = 1;

  task automatic dispatch(index_job job);
    if (!push_now) repeat (pick(0, 3)) @(negedge clk);
    push_now = 0;
    while (!job_ready) @(negedge clk);
    job_push = 1'b1;
    job_empty = job.empty;
    job_mode = job.spectral;
    job_shift = job.shift[`CSW_SHIFT_WIDTH-1:0];
    job_offset = job.offset[`CSW_OFFSET_WIDTH-1:0];
    job_bins = job.value_bins[`CSW_COUNT_WIDTH-1:0];
    job_tiles_x = job.tiles_x[`CSW_COUNT_WIDTH-1:0];
    job_tiles_y = job.tiles_y[`CSW_COUNT_WIDTH-1:0];
    job_tile_width = job.tile_width[`CSW_DIM_WIDTH-1:0];
    job_tile_height = job.tile_height[`CSW_DIM_WIDTH-1:0];
    job_width = job.width[`CSW_DIM_WIDTH-1:0];
    job_pairs = job.pairs[`CSW_PAIRS_WIDTH-1:0];
    for (int j = 0; j < PAIRS; j++) begin
      job_k1[j*K_WIDTH+:K_WIDTH] = job.k1[j][K_WIDTH-1:0];
      job_k2[j*K_WIDTH+:K_WIDTH] = job.k2[j][K_WIDTH-1:0];
    end
    @(negedge clk);
    job_push = 1'b0;
    job_k1   = {PAIRS * K_WIDTH{1'b1}};
    job_k2   = {PAIRS * K_WIDTH{1'b1}};
    if (queue_jobs) job_box.put(job);
  endtask

  // GROUP DRIVER
  task automatic send_group(bit marker, bit read_error, int row, int column, int pixels[LANES],
                            bit valid[LANES]);
    if (THROUGHPUT == 0) repeat (($urandom % 4 == 0) ? pick(1, 3) : 0) @(negedge clk);
    grp_valid = 1'b1;
    grp_marker = marker;
    grp_read_error = read_error;
    grp_row = row[`CSW_DIM_WIDTH-1:0];
    grp_column = column[`CSW_DIM_WIDTH-1:0];
    for (int l = 0; l < LANES; l++) begin
      grp_pixels[l*PIXEL_WIDTH+:PIXEL_WIDTH] = pixels[l][PIXEL_WIDTH-1:0];
      grp_lane_valid[l] = valid[l];
    end
    @(posedge clk);
    while (!grp_ready) @(posedge clk);
    accept_cycle = cycle;
    @(negedge clk);
    grp_valid = 1'b0;
    grp_marker = 1'b0;
    grp_read_error = 1'b0;
    grp_pixels = {LANES * PIXEL_WIDTH{1'bx}};
    grp_row = {`CSW_DIM_WIDTH{1'bx}};
    grp_column = {`CSW_DIM_WIDTH{1'bx}};
  endtask

  task automatic send_job(index_job job);
    int pixels[LANES];
    bit valid[LANES];
    int groups_per_row;
    int group_count = 0;
    bit cut = 0;
    longint first_cycle = 0;
    longint last_cycle = 0;
    int beats_per_group;
    groups_per_row = (job.width + LANES - 1) / LANES;
    if (!job.empty) begin
      for (int row = 0; row < job.height && !cut; row++) begin
        for (int g = 0; g < groups_per_row && !cut; g++) begin
          for (int l = 0; l < LANES; l++) begin
            valid[l] = (g * LANES + l < job.width);
            if (job.read_error && group_count == job.groups_kept) begin
              valid[l] = valid[l] && (l < job.lanes_kept);
            end
            pixels[l] = job.flat ? job.flat_value : ($urandom & job.pixel_mask);
            if (!valid[l]) pixels[l] = $urandom & 16'hffff;
          end
          if (job.read_error && group_count == job.groups_kept) begin
            cut = 1;
            if (job.lanes_kept == 0) break;
          end
          if (job.spectral) model_spectral(job, row, g * LANES, pixels, valid);
          else model_histogram(job, row, g * LANES, pixels, valid);
          send_group(0, 0, row, g * LANES, pixels, valid);
          if (group_count == 0) first_cycle = accept_cycle;
          last_cycle = accept_cycle;
          group_count++;
        end
      end
    end
    for (int l = 0; l < LANES; l++) begin
      valid[l]  = 0;
      pixels[l] = $urandom & 16'hffff;
    end
    model_marker(job.read_error);
    send_group(1, job.read_error, $urandom % 65536, $urandom % 65536, pixels, valid);
    if (THROUGHPUT != 0 && group_count > 0) begin
      beats_per_group = job.spectral ? job.pairs : 1;
      $display("tb: job of %0d groups, %0d cycles from first to last group, start %0d cycles",
               group_count, last_cycle - first_cycle + 1, first_cycle - previous_marker_cycle);
      if (last_cycle - first_cycle != (group_count - 1) * beats_per_group) begin
        $display("tb: rate below one group every %0d cycles", beats_per_group);
        errors++;
      end
      if (first_cycle - previous_marker_cycle > setup_cycles_max) begin
        setup_cycles_max = first_cycle - previous_marker_cycle;
      end
    end
    previous_marker_cycle = accept_cycle;
  endtask

  initial begin : g_groups
    index_job job;
    forever begin
      job_box.get(job);
      send_job(job);
      jobs_driven++;
    end
  end

  // OUTPUT BACKPRESSURE
  int ready_percent = 70;
  always @(negedge clk) begin
    if ($urandom % 500 == 0) ready_percent = ($urandom % 2) ? 100 : pick(10, 90);
    upd_ready = rst_n && !hold_ready && ((THROUGHPUT != 0) || (($urandom % 100) < ready_percent));
  end

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && upd_valid && upd_ready) begin
      check_beat();
      last_progress <= cycle;
    end
  end

  function automatic void check_beat();
    index_beat beat;
    int got_bin;
    int got_weight;
    int got_side;
    beats_seen++;
    if (expected.size() == 0) begin
      $display("tb: unexpected beat %0d with no expected beat", beats_seen);
      errors++;
      return;
    end
    beat = expected.pop_front();
    if (upd_marker !== beat.marker || upd_read_error !== beat.read_error) begin
      $display("tb: beat %0d marker %b read_error %b, expected %b %b", beats_seen, upd_marker,
               upd_read_error, beat.marker, beat.read_error);
      errors++;
    end
    if (beat.marker) markers_seen++;
    for (int l = 0; l < LANES; l++) begin
      if (upd_lane_valid[l] !== beat.lane_valid[l]) begin
        $display("tb: beat %0d lane %0d valid %b, expected %b", beats_seen, l, upd_lane_valid[l],
                 beat.lane_valid[l]);
        errors++;
      end else if (beat.lane_valid[l]) begin
        got_side = upd_side[2*l+:2];
        got_bin = upd_bin[l*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH];
        got_weight = $signed(upd_weight[l*WEIGHT_WIDTH+:WEIGHT_WIDTH]);
        if (got_side != beat.side[l] || (beat.side[l] == 0 && got_bin != beat.bin[l]) ||
            got_weight != beat.weight[l]) begin
          if (errors < 20) begin
            $display("tb: beat %0d lane %0d side %0d bin %0d weight %0d, expected %0d %0d %0d",
                     beats_seen, l, got_side, got_bin, got_weight, beat.side[l], beat.bin[l],
                     beat.weight[l]);
          end
          errors++;
        end
      end
    end
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES || (rst_n && cycle - last_progress > 20000)) begin
      $display("tb: watchdog at cycle %0d, %0d beats seen, %0d expected left", cycle, beats_seen,
               expected.size());
      $display("CSW_TEST_RESULT FAIL");
      $error("watchdog");
      $finish;
    end
  end

  // STIMULUS
  index_job job_list[$];
  initial begin : g_main
    index_job job;
    int job_count;
    int pixels[LANES];
    bit valid[LANES];
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (RESET != 0) begin
      // two groups of a job held by backpressure, a third pending, then reset
      hold_ready = 1;
      queue_jobs = 0;
      job = make_histogram(1);
      job.width = 8 * LANES;
      job.height = 4;
      dispatch(job);
      dispatch(make_spectral(8));
      for (int l = 0; l < LANES; l++) begin
        pixels[l] = $urandom & 16'hffff;
        valid[l]  = 1;
      end
      for (int g = 0; g < 2; g++) send_group(0, 0, 0, g * LANES, pixels, valid);
      repeat (3) @(negedge clk);
      grp_valid = 1'b1;
      grp_marker = 1'b0;
      grp_row = 0;
      grp_column = 2 * LANES;
      rst_n = 1'b0;
      repeat (4) begin
        @(posedge clk);
        #0.1;
        if (upd_valid !== 1'b0 || grp_ready !== 1'b0) begin
          $display("tb: upd_valid %b grp_ready %b during reset", upd_valid, grp_ready);
          errors++;
        end
      end
      @(negedge clk);
      grp_valid = 1'b0;
      hold_ready = 0;
      queue_jobs = 1;
      rst_n = 1'b1;
      push_now = 1;
      if (job_ready !== 1'b1) begin
        $display("tb: job_ready low in the first cycle after reset");
        errors++;
      end
    end
    if (THROUGHPUT != 0) begin
      job_list.push_back(make_histogram(2));
      job_list[0].width = 8 * LANES + 5;
      job_list[0].height = 6;
      job_list[0].tile_width = 3;
      job_list.push_back(make_histogram(1));
      job_list[1].width  = 16 * LANES;
      job_list[1].height = 3;
      job_list[1].flat   = 1;
      job_list.push_back(make_spectral(64));
      job_list[2].pairs = 8;
      job_list.push_back(make_spectral(6));
      job_list[3].pairs = 3;
      job_list.push_back(make_histogram(0));
    end else if (SPECTRAL != 0) begin
      // every even size once, then random sizes
      for (int size = 4; size <= 64; size += 2) job_list.push_back(make_spectral(size));
      for (int i = 0; i < JOBS / 4; i++) job_list.push_back(make_spectral(2 * pick(2, 32)));
      for (int i = 0; i < 6; i++) job_list.push_back(make_empty());
    end else begin
      for (int i = 0; i < JOBS; i++) begin
        if ($urandom % 8 == 0) job_list.push_back(make_empty());
        else job_list.push_back(make_histogram(i));
      end
    end
    // shuffle empty jobs in and set read errors
    if (THROUGHPUT == 0) job_list.shuffle();
    foreach (job_list[i]) begin
      job_list[i].read_error = (THROUGHPUT == 0) && ($urandom % 6 == 0);
      job_list[i].groups_kept = pick(
          0,
          ((job_list[i].width + LANES - 1) / LANES) *
                                        (job_list[i].height > 0 ? job_list[i].height : 1)
      );
      job_list[i].lanes_kept = pick(0, LANES - 1);
    end
    job_count = job_list.size();
    foreach (job_list[i]) dispatch(job_list[i]);
    wait (jobs_driven == job_count);
    wait (expected.size() == 0);
    repeat (20) @(posedge clk);
    if (upd_valid) begin
      $display("tb: beat left after the last expected one");
      errors++;
    end
    $display("tb: %0d jobs, %0d beats, %0d markers, %0d errors", job_count, beats_seen,
             markers_seen, errors);
    if (THROUGHPUT != 0) begin
      $display("tb: longest gap from a marker to the next job's first group %0d cycles",
               setup_cycles_max);
    end
    if (errors == 0 && markers_seen == job_count) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
