`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter LANES = 16;
  parameter SHARED_BINS = 4096;
  parameter BANKS = 16;
  // 0 merge patterns, 1 replay and backpressure, 2 throughput, 3 reset in traffic,
  // 4 full queues with toggling ready and markers
  parameter SCENARIO = 0;
  parameter BEATS = 4000;

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_BINS = SHARED_BINS / BANKS;
  localparam BANK_ADDR_WIDTH = $clog2(BANK_BINS);
  localparam UPDATE_WIDTH = `CSW_PRIV_WIDTH + $clog2(LANES);
  localparam MERGE_WIDTH = UPDATE_WIDTH + $clog2(LANES);
  localparam JOB_SLOTS = 16;
  localparam CLOCK_PERIOD = 2.604;
  localparam longint WEIGHT_MAX = (64'sd1 <<< (UPDATE_WIDTH - 1)) - 1;
  localparam longint WEIGHT_MIN = -(64'sd1 <<< (UPDATE_WIDTH - 1));
  localparam int WATCHDOG_CYCLES = 400000;
  localparam real LARGE_TARGET = 12.0;
  localparam real SMALL_TARGET = 3.0;

  // DUT PORTS
  logic                             clk;
  logic                             rst_n;
  logic                             acc_valid;
  wire                              acc_ready;
  logic                             acc_marker;
  logic                             acc_read_error;
  logic [                LANES-1:0] acc_lane_valid;
  logic [              2*LANES-1:0] acc_side;
  logic [LANES*BIN_INDEX_WIDTH-1:0] acc_bin;
  logic [   LANES*UPDATE_WIDTH-1:0] acc_weight;
  wire  [                BANKS-1:0] bank_valid;
  logic [                BANKS-1:0] bank_ready;
  wire  [                BANKS-1:0] bank_marker;
  wire  [                BANKS-1:0] bank_read_error;
  wire  [                BANKS-1:0] bank_set;
  wire  [BANKS*BANK_ADDR_WIDTH-1:0] bank_addr;
  wire  [    BANKS*MERGE_WIDTH-1:0] bank_weight;
  wire  [                      1:0] side_valid;
  wire                              side_set;
  wire  [        2*MERGE_WIDTH-1:0] side_weight;

  csw_conflict #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight)
  );

  // CLOCK AND WATCHDOG
  int cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no finish after %0d cycles", cycle);
      finish_test(1);
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  task automatic finish_test(input bit forced);
    if (forced) errors++;
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("%0d errors", errors);
      $display("CSW_TEST_RESULT FAIL");
      $error("conflict unit test failed");
    end
    $finish;
  endtask

  // REFERENCE MODEL
  // Expected sums per job slot and bin; side updates are expected one per class and beat.
  typedef struct {
    int job;
    longint weight;
  } side_event_t;

  longint exp_bins[JOB_SLOTS][SHARED_BINS];
  bit exp_read_error[JOB_SLOTS];
  longint obs_bins[2][SHARED_BINS];
  side_event_t side_expect_under[$];
  side_event_t side_expect_over[$];
  int jobs_accepted;  // markers taken by the unit
  int bank_job[BANKS];  // next marker expected per bank
  int oldest_job;  // every bank has passed markers below this
  longint expected_updates;
  longint observed_updates;
  bit measuring;

  // beat under construction
  bit beat_marker;
  bit beat_read_error;
  bit [LANES-1:0] beat_valid;
  bit [1:0] beat_side[LANES];
  int beat_bin[LANES];
  longint beat_weight[LANES];

  function automatic void clear_job_slot(input int job);
    for (int bin = 0; bin < SHARED_BINS; bin++) exp_bins[job%JOB_SLOTS][bin] = 0;
    exp_read_error[job%JOB_SLOTS] = 0;
  endfunction

  // Called for every beat the unit accepts.
  function automatic void model_beat();
    longint group_sum[int];
    int slot = jobs_accepted % JOB_SLOTS;
    if (beat_marker) begin
      exp_read_error[slot] = beat_read_error;
      jobs_accepted++;
      if (jobs_accepted - oldest_job >= JOB_SLOTS) begin
        fail($sformatf("test error: more than %0d jobs in flight", JOB_SLOTS - 1));
      end
      clear_job_slot(jobs_accepted);
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int key;
      if (!beat_valid[lane]) continue;
      if (beat_side[lane][0]) key = -1;
      else if (beat_side[lane][1]) key = -2;
      else key = beat_bin[lane];
      if (group_sum.exists(key)) group_sum[key] += beat_weight[lane];
      else group_sum[key] = beat_weight[lane];
    end
    foreach (group_sum[key]) begin
      side_event_t event_item;
      event_item.job = jobs_accepted;
      event_item.weight = group_sum[key];
      if (group_sum[key] == 0) continue;
      if (key == -1) side_expect_under.push_back(event_item);
      else if (key == -2) side_expect_over.push_back(event_item);
      else begin
        exp_bins[slot][key] += group_sum[key];
        if (measuring) expected_updates++;
      end
    end
  endfunction

  function automatic longint lane_weight(input int bank);
    return $signed(bank_weight[bank*MERGE_WIDTH+:MERGE_WIDTH]);
  endfunction

  task automatic check_side(input int class_index, input longint weight, input bit set);
    side_event_t expected;
    if (weight == 0) return;
    if (class_index == 0) begin
      if (side_expect_under.size() == 0) begin
        fail($sformatf("unexpected underflow update %0d", weight));
        return;
      end
      expected = side_expect_under.pop_front();
    end else begin
      if (side_expect_over.size() == 0) begin
        fail($sformatf("unexpected overflow update %0d", weight));
        return;
      end
      expected = side_expect_over.pop_front();
    end
    if (expected.weight != weight || expected.job % 2 != set) begin
      fail($sformatf(
           "side %0d: got %0d set %0d, expected %0d set %0d",
           class_index,
           weight,
           set,
           expected.weight,
           expected.job % 2
           ));
    end
  endtask

  // Every side update of a job arrives before its marker leaves any bank queue.
  task automatic check_sides_done(input int job);
    if (side_expect_under.size() != 0 && side_expect_under[0].job <= job) begin
      fail($sformatf("underflow update of job %0d still missing at its marker", job));
    end
    if (side_expect_over.size() != 0 && side_expect_over[0].job <= job) begin
      fail($sformatf("overflow update of job %0d still missing at its marker", job));
    end
  endtask

  // MONITOR
  // Inputs change just after the rising edge and outputs at it, so the falling edge sees the
  // values that the next rising edge takes, in every simulator.
  int monitor_job;
  int monitor_set;
  int monitor_bin;
  int mismatches;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int class_index = 0; class_index < 2; class_index++) begin
        if (side_valid[class_index]) begin
          check_side(class_index, $signed(side_weight[class_index*MERGE_WIDTH+:MERGE_WIDTH]),
                     side_set);
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_valid[bank] && bank_ready[bank]) begin
          monitor_job = bank_job[bank];
          monitor_set = monitor_job % 2;
          if (bank_set[bank] != monitor_set[0]) begin
            fail($sformatf("bank %0d: set %0d, expected %0d", bank, bank_set[bank], monitor_set));
          end
          if (monitor_job >= jobs_accepted && bank_marker[bank]) begin
            fail($sformatf("bank %0d: marker of job %0d before it was sent", bank, monitor_job));
          end else if (bank_marker[bank]) begin
            mismatches = 0;
            check_sides_done(monitor_job);
            if (bank_read_error[bank] != exp_read_error[monitor_job%JOB_SLOTS]) begin
              fail($sformatf(
                   "bank %0d: marker read error %0d for job %0d",
                   bank,
                   bank_read_error[bank],
                   monitor_job
                   ));
            end
            for (int bin = bank; bin < SHARED_BINS; bin += BANKS) begin
              if (obs_bins[monitor_set][bin] != exp_bins[monitor_job%JOB_SLOTS][bin]) begin
                mismatches++;
                if (mismatches <= 4) begin
                  fail($sformatf(
                       "job %0d set %0d bin %0d: sum %0d, expected %0d",
                       monitor_job,
                       monitor_set,
                       bin,
                       obs_bins[monitor_set][bin],
                       exp_bins[monitor_job%JOB_SLOTS][bin]
                       ));
                end
              end
              obs_bins[monitor_set][bin] = 0;
            end
            bank_job[bank]++;
          end else begin
            monitor_bin = bank_addr[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] * BANKS + bank;
            obs_bins[monitor_set][monitor_bin] += lane_weight(bank);
            if (measuring) observed_updates++;
          end
        end
      end
      oldest_job = bank_job[0];
      for (int bank = 1; bank < BANKS; bank++) begin
        if (bank_job[bank] < oldest_job) oldest_job = bank_job[bank];
      end
    end
  end

  // DRIVER
  int accept_cycle_first;
  int accept_cycle_last;
  int beats_accepted;
  int valid_gap_percent;

  task automatic send_beat();
    int gap = 0;
    bit taken;
    logic [LANES-1:0] lane_valid;
    logic [2*LANES-1:0] side;
    logic [LANES*BIN_INDEX_WIDTH-1:0] bin;
    logic [LANES*UPDATE_WIDTH-1:0] weight;
    while (valid_gap_percent != 0 && ($urandom % 100) < valid_gap_percent && gap < 8) begin
      acc_valid = 1'b0;
      @(posedge clk);
      #0.1;
      gap++;
    end
    // Inputs change 0.1 ns after the rising edge with blocking writes, which every simulator
    // orders alike.
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = beat_marker ? 1'b0 : beat_valid[lane];
      side[2*lane+:2] = beat_side[lane];
      bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = beat_bin[lane];
      weight[lane*UPDATE_WIDTH+:UPDATE_WIDTH] = beat_weight[lane];
    end
    acc_valid      = 1'b1;
    acc_marker     = beat_marker;
    acc_read_error = beat_read_error;
    acc_lane_valid = lane_valid;
    acc_side       = side;
    acc_bin        = bin;
    acc_weight     = weight;
    if (beat_marker) beat_valid = '0;
    do begin
      @(negedge clk);
      taken = acc_ready;
      @(posedge clk);
    end while (!taken);
    #0.1;
    if (beats_accepted == 0) accept_cycle_first = cycle;
    accept_cycle_last = cycle;
    beats_accepted++;
    model_beat();
    acc_valid = 1'b0;
    acc_lane_valid = 'x;
    acc_side = 'x;
    acc_bin = 'x;
    acc_weight = 'x;
    acc_marker = 1'bx;
    acc_read_error = 1'bx;
  endtask

  task automatic send_marker(input bit read_error);
    beat_marker = 1'b1;
    beat_read_error = read_error;
    send_beat();
    beat_marker = 1'b0;
    beat_read_error = 1'b0;
  endtask

  // STIMULUS
  function automatic longint random_weight(input int kind);
    case (kind)
      0: return 1;
      1: return longint'($urandom % 131071) - 65535;
      2: return ($urandom % 2) ? WEIGHT_MAX : WEIGHT_MIN;
      default: return WEIGHT_MIN + longint'({$urandom, $urandom} % (64'd1 << UPDATE_WIDTH));
    endcase
  endfunction

  function automatic int random_bin();
    return $urandom % SHARED_BINS;
  endfunction

  function automatic void fill_lanes(input int weight_kind, input int valid_percent);
    for (int lane = 0; lane < LANES; lane++) begin
      beat_valid[lane] = ($urandom % 100) < valid_percent;
      beat_side[lane] = 2'b00;
      beat_bin[lane] = random_bin();
      beat_weight[lane] = random_weight(weight_kind);
    end
  endfunction

  // One beat of a merge pattern, with lanes placed at random.
  function automatic void merge_pattern(input int pattern);
    int weight_kind = $urandom % 4;
    int group_size = 1 + $urandom % LANES;
    int shared_bin = random_bin();
    fill_lanes(weight_kind, 100);
    case (pattern)
      0: begin  // every lane one bin
        for (int lane = 0; lane < LANES; lane++) beat_bin[lane] = shared_bin;
      end
      1: begin  // pairs
        for (int lane = 0; lane + 1 < LANES; lane += 2) beat_bin[lane+1] = beat_bin[lane];
      end
      2: begin  // one group of a given size, the rest as drawn
        for (int placed = 0; placed < group_size; placed++) beat_bin[$urandom%LANES] = shared_bin;
      end
      3: begin  // side lanes mixed with value lanes
        for (int lane = 0; lane < LANES; lane++) begin
          case ($urandom % 4)
            0: beat_side[lane] = 2'b01;
            1: beat_side[lane] = 2'b10;
            default: beat_side[lane] = 2'b00;
          endcase
          beat_valid[lane] = ($urandom % 8) != 0;
        end
      end
      4: begin  // a few bins, random valid lanes
        for (int lane = 0; lane < LANES; lane++) begin
          beat_bin[lane]   = shared_bin ^ ($urandom % 4);
          beat_valid[lane] = $urandom % 2;
        end
      end
      5: begin  // groups that cancel to zero
        for (int lane = 0; lane + 1 < LANES; lane += 2) begin
          // the most negative weight has no negation in range
          if (beat_weight[lane] == WEIGHT_MIN) beat_weight[lane] = -WEIGHT_MAX;
          beat_bin[lane+1] = beat_bin[lane];
          beat_side[lane+1] = beat_side[lane];
          beat_weight[lane+1] = -beat_weight[lane];
        end
      end
      6: begin  // all side lanes of one class at full weight
        for (int lane = 0; lane < LANES; lane++) begin
          beat_side[lane]   = (group_size % 2) ? 2'b01 : 2'b10;
          beat_weight[lane] = (group_size % 3) ? WEIGHT_MIN : WEIGHT_MAX;
        end
      end
      default: begin  // lane l on group l mod n
        for (int lane = 0; lane < LANES; lane++) beat_bin[lane] = beat_bin[lane%group_size];
      end
    endcase
  endfunction

  // One beat for bank conflicts: distinct bins of one bank, a few banks, or random.
  function automatic void conflict_pattern(input int pattern);
    int bank = $urandom % BANKS;
    int start = $urandom % BANK_BINS;
    fill_lanes($urandom % 4, 100);
    case (pattern)
      0: begin
        for (int lane = 0; lane < LANES; lane++) begin
          beat_bin[lane] = ((start + lane) % BANK_BINS) * BANKS + bank;
        end
      end
      1: begin
        for (int lane = 0; lane < LANES; lane++) begin
          beat_bin[lane] = ($urandom % BANK_BINS) * BANKS + ((bank + $urandom % 2) % BANKS);
        end
      end
      2: merge_pattern($urandom % 8);
      default: ;
    endcase
  endfunction

  // BANK READY
  // With ready_toggle set, each bank's ready alternates every ready_period cycles, with a
  // phase of its own, instead of being drawn at random.
  int ready_low_percent;
  bit ready_toggle;
  int ready_period;

  always @(posedge clk) begin
    #0.1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (ready_toggle) bank_ready[bank] = (((cycle + bank) / ready_period) % 2) == 0;
      else bank_ready[bank] = ($urandom % 100) >= ready_low_percent;
    end
  end

  task automatic reset_unit(input int cycles);
    rst_n = 1'b0;
    acc_valid = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    for (int slot = 0; slot < JOB_SLOTS; slot++) clear_job_slot(slot);
    for (int set = 0; set < 2; set++) begin
      for (int bin = 0; bin < SHARED_BINS; bin++) obs_bins[set][bin] = 0;
    end
    side_expect_under.delete();
    side_expect_over.delete();
    jobs_accepted = 0;
    oldest_job = 0;
    for (int bank = 0; bank < BANKS; bank++) bank_job[bank] = 0;
  endtask

  task automatic drain_and_check();
    int waited = 0;
    ready_low_percent = 0;
    while (oldest_job < jobs_accepted && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
    #0.1;
    if (oldest_job != jobs_accepted) begin
      fail($sformatf("%0d markers sent, oldest bank passed %0d", jobs_accepted, oldest_job));
    end
    if (bank_valid != '0) fail("bank queues not empty after the last marker");
    if (side_expect_under.size() != 0 || side_expect_over.size() != 0) begin
      fail("side updates missing at the end");
    end
  endtask

  // SCENARIOS
  task automatic run_merge();
    for (int beat = 0; beat < BEATS; beat++) begin
      ready_low_percent = (beat / 500) % 2 ? 30 : 0;
      merge_pattern(beat % 8);
      send_beat();
      if ($urandom % 16 == 0) send_marker($urandom % 4 == 0);
    end
    send_marker(1'b0);
  endtask

  task automatic run_replay();
    valid_gap_percent = 10;
    for (int beat = 0; beat < BEATS; beat++) begin
      case ((beat / 400) % 4)
        0: ready_low_percent = 50;
        1: ready_low_percent = 90;
        2: ready_low_percent = 0;
        default: ready_low_percent = 20;
      endcase
      conflict_pattern($urandom % 4);
      send_beat();
      if ($urandom % 8 == 0) send_marker($urandom % 4 == 0);
      if ($urandom % 64 == 0) begin
        send_marker(1'b0);
        send_marker(1'b0);
      end
    end
    send_marker(1'b0);
  endtask

  task automatic run_throughput();
    int  flat_beats = 200;
    int  flat_first;
    real rate;
    real target = (LANES >= 16) ? LARGE_TARGET : SMALL_TARGET;

    // flat beats: every lane on one bin
    ready_low_percent = 0;
    beats_accepted = 0;
    for (int beat = 0; beat < flat_beats; beat++) begin
      merge_pattern(0);
      send_beat();
    end
    flat_first = accept_cycle_first;
    $display("flat beats: %0d beats accepted in %0d cycles", flat_beats,
             accept_cycle_last - flat_first + 1);
    if (accept_cycle_last - flat_first + 1 != flat_beats) begin
      fail("flat beats did not pass at one beat a cycle");
    end
    send_marker(1'b0);
    drain_and_check();

    // random bins over every shared bin
    beats_accepted = 0;
    expected_updates = 0;
    observed_updates = 0;
    measuring = 1'b1;
    for (int beat = 0; beat < BEATS; beat++) begin
      fill_lanes(0, 100);
      send_beat();
    end
    measuring = 1'b0;
    rate = real'(expected_updates) / real'(accept_cycle_last - accept_cycle_first + 1);
    $display("random bins: %0d beats, %0d surviving updates in %0d cycles, %0.2f updates a cycle",
             BEATS, expected_updates, accept_cycle_last - accept_cycle_first + 1, rate);
    if (rate < target) begin
      fail($sformatf("%0.2f updates a cycle is below the target of %0.1f", rate, target));
    end
    send_marker(1'b0);
  endtask

  // Distinct bins of one bank in every lane.
  function automatic void one_bank(input int bank);
    int start = $urandom % BANK_BINS;
    fill_lanes($urandom % 4, 100);
    for (int lane = 0; lane < LANES; lane++) begin
      beat_bin[lane] = ((start + lane) % BANK_BINS) * BANKS + bank;
    end
  endfunction

  // Queues stay full or nearly full while ready toggles, so ranks meet the space with and
  // without a pop, and markers wait for room in every queue.
  task automatic run_stress();
    valid_gap_percent = 0;
    for (int beat = 0; beat < BEATS; beat++) begin
      case ((beat / 250) % 4)
        0: begin
          ready_toggle = 1'b1;
          ready_period = 1;
        end
        1: begin
          ready_toggle = 1'b1;
          ready_period = 2 + (beat / 1000) % 3;
        end
        2: begin
          ready_toggle = 1'b0;
          ready_low_percent = 70;
        end
        default: begin
          ready_toggle = 1'b0;
          ready_low_percent = 95;
        end
      endcase
      case ($urandom % 4)
        0: one_bank(0);
        1: one_bank($urandom % BANKS);
        2: conflict_pattern(1);
        default: begin
          // most lanes in bank 0, the rest at random
          fill_lanes($urandom % 4, 100);
          for (int lane = 0; lane < LANES; lane++) begin
            if ($urandom % 4 != 0) beat_bin[lane] = ($urandom % BANK_BINS) * BANKS;
          end
        end
      endcase
      send_beat();
      case ($urandom % 8)
        0: send_marker($urandom % 2);
        1: begin
          send_marker(1'b0);
          send_marker(1'b1);
          send_marker(1'b0);
        end
        default: ;
      endcase
    end
    ready_toggle = 1'b0;
    send_marker(1'b0);
  endtask

  task automatic run_reset();
    for (int round = 0; round < 6; round++) begin
      ready_low_percent = 40;
      for (int beat = 0; beat < BEATS / 6; beat++) begin
        conflict_pattern($urandom % 4);
        send_beat();
        if ($urandom % 8 == 0) send_marker(1'b0);
      end
      // reset with beats and entries still in flight, then a beat in the first cycle after
      reset_unit(1 + $urandom % 3);
      if (bank_valid != '0 || side_valid != '0) fail("outputs valid after reset");
      conflict_pattern(2);
      send_beat();
      send_marker(1'b0);
      drain_and_check();
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    measuring = 1'b0;
    beats_accepted = 0;
    valid_gap_percent = 0;
    ready_low_percent = 0;
    ready_toggle = 1'b0;
    ready_period = 1;
    beat_marker = 1'b0;
    beat_read_error = 1'b0;
    acc_valid = 1'b0;
    rst_n = 1'b0;
    reset_unit(4);
    case (SCENARIO)
      0: run_merge();
      1: run_replay();
      2: run_throughput();
      3: run_reset();
      default: run_stress();
    endcase
    drain_and_check();
    $display("%0d beats accepted, %0d jobs", beats_accepted, jobs_accepted);
    finish_test(0);
  end

endmodule
