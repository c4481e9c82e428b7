// Unit testbench of csw_private.
`include "csw_defs.vh"

module tb;

  parameter LANES = 16;
  parameter SHARED_BINS = 4096;
  parameter PRIV_BINS = 256;

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam UPDATE_WIDTH = `CSW_PRIV_WIDTH + $clog2(LANES);
  localparam WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH;
  localparam WORDS = PRIV_BINS / 2;
  localparam MAX_WEIGHT = 65535;
  localparam longint THRESHOLD = longint'(1) << `CSW_PRIV_THRESHOLD_LOG2;
  localparam WATCHDOG_CYCLES = 2000000;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.302 clk = !clk;

  // DUT
  reg                              job_push = 1'b0;
  reg                              job_private = 1'b0;
  reg  [     `CSW_SWEEP_WIDTH-1:0] job_sweep_period = '0;
  wire                             job_ready;
  wire                             init_done;
  reg                              upd_valid = 1'b0;
  wire                             upd_ready;
  reg                              upd_marker = 1'b0;
  reg                              upd_read_error = 1'b0;
  reg  [                LANES-1:0] upd_lane_valid = '0;
  reg  [              2*LANES-1:0] upd_side = '0;
  reg  [LANES*BIN_INDEX_WIDTH-1:0] upd_bin = '0;
  reg  [   LANES*WEIGHT_WIDTH-1:0] upd_weight = '0;
  wire                             acc_valid;
  reg                              acc_ready = 1'b1;
  wire                             acc_marker;
  wire                             acc_read_error;
  wire [                LANES-1:0] acc_lane_valid;
  wire [              2*LANES-1:0] acc_side;
  wire [LANES*BIN_INDEX_WIDTH-1:0] acc_bin;
  wire [   LANES*UPDATE_WIDTH-1:0] acc_weight;

  csw_private #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .PRIV_BINS(PRIV_BINS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_private(job_private),
      .job_sweep_period(job_sweep_period),
      .job_ready(job_ready),
      .init_done(init_done),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight)
  );

  // BEAT
  class beat_t;
    bit marker;
    bit read_error;
    bit [LANES-1:0] lane_valid;
    bit [1:0] side[LANES];
    int bin[LANES];
    longint weight[LANES];
  endclass

  // REFERENCE MODEL: expected sums per job
  // A direct job and a private job with the sweep off are also predicted beat
  // for beat. Such a private job starts with every private bin at 0, because
  // the end flush of the job before it emptied every word it had touched.
  class job_t;
    bit private_path;
    int sweep_period;
    bit read_error;
    longint bin_sum[int];
    longint side_sum[2];
    bit beat_exact;
    beat_t expected_beats[$];
    longint lane_value[int];  // private bin of a lane, keyed lane * PRIV_BINS + bin
  endclass

  job_t expected_jobs[$];
  int threshold_flushes_at[longint];  // predicted threshold flushes by value
  job_t driven_jobs[$];
  int errors = 0;
  int jobs_checked = 0;
  longint cycle = 0;
  int backpressure_percent = 0;
  int gap_percent = 0;
  bit stop_traffic = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // ACCEPTED UPDATE BEATS
  longint accepted = 0;
  longint first_accept_cycle = 0;
  longint last_accept_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && upd_valid && upd_ready) begin
      if (accepted == 0) first_accept_cycle <= cycle;
      last_accept_cycle <= cycle;
      accepted <= accepted + 1;
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // ACC READY
  always @(posedge clk) begin
    if (backpressure_percent == 0) begin
      acc_ready <= 1'b1;
    end else begin
      acc_ready <= ($urandom_range(99) >= backpressure_percent);
    end
  end

  // JOB PUSH
  // Stimulus changes at the falling edge and handshakes are judged just after
  // it, so the result does not depend on how a simulator orders the rising
  // edge against the testbench's own waits.
  localparam real SETTLE = 0.1;

  task automatic push_job(input job_t job);
    job_push = 1'b1;
    job_private = job.private_path;
    job_sweep_period = job.sweep_period;
    #(SETTLE);
    while (!job_ready) begin
      @(negedge clk);
      #(SETTLE);
    end
    @(negedge clk);
    job_push = 1'b0;
    expected_jobs.push_back(job);
  endtask

  // UPDATE DRIVER: valid held with stable payload until ready
  task automatic drive_beat(input beat_t b);
    int lane;
    while (gap_percent != 0 && $urandom_range(
        99
    ) < gap_percent) begin
      upd_valid = 1'b0;
      @(negedge clk);
    end
    upd_valid = 1'b1;
    upd_marker = b.marker;
    upd_read_error = b.read_error;
    upd_lane_valid = b.lane_valid;
    for (lane = 0; lane < LANES; lane++) begin
      upd_side[2*lane+:2] = b.side[lane];
      upd_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = b.bin[lane][BIN_INDEX_WIDTH-1:0];
      upd_weight[lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] = b.weight[lane][WEIGHT_WIDTH-1:0];
    end
    #(SETTLE);
    while (!upd_ready && !stop_traffic) begin
      @(negedge clk);
      #(SETTLE);
    end
    @(negedge clk);
    upd_valid = 1'b0;
    upd_marker = 1'b0;
    upd_read_error = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Account a beat into the job's expected sums, then drive it.
  task automatic send(input job_t job, input beat_t b);
    int lane;
    for (lane = 0; lane < LANES; lane++) begin
      if (b.lane_valid[lane]) begin
        if (b.side[lane][0]) job.side_sum[0] += b.weight[lane];
        else if (b.side[lane][1]) job.side_sum[1] += b.weight[lane];
        else if (job.bin_sum.exists(b.bin[lane])) job.bin_sum[b.bin[lane]] += b.weight[lane];
        else job.bin_sum[b.bin[lane]] = b.weight[lane];
      end
    end
    if (!job.private_path && b.lane_valid != 0) job.expected_beats.push_back(b);
    else if (job.private_path && job.beat_exact) model_pixel(job, b);
    drive_beat(b);
  endtask

  task automatic send_marker(input job_t job);
    beat_t b = new();
    if (job.private_path && job.beat_exact) model_end_flush(job);
    b.marker = 1'b1;
    b.read_error = job.read_error;
    drive_beat(b);
  endtask

  function automatic beat_t new_beat();
    beat_t b = new();
    int lane;
    for (lane = 0; lane < LANES; lane++) begin
      b.side[lane] = 2'b00;
      b.bin[lane] = 0;
      b.weight[lane] = 0;
    end
    return b;
  endfunction

  // PRIVATE BIN MODEL
  // A lane flushes its bin when the new value reaches THRESHOLD in magnitude,
  // and the beat carries the side lanes and one lane per flush.
  function automatic void model_pixel(input job_t job, input beat_t b);
    beat_t out = new_beat();
    int lane;
    int key;
    longint value;
    for (lane = 0; lane < LANES; lane++) begin
      out.bin[lane] = b.bin[lane];
      if (!b.lane_valid[lane]) continue;
      if (b.side[lane] != 2'b00) begin
        out.lane_valid[lane] = 1'b1;
        out.side[lane] = b.side[lane];
        out.weight[lane] = b.weight[lane];
        continue;
      end
      key = lane * PRIV_BINS + b.bin[lane];
      value = (job.lane_value.exists(key) ? job.lane_value[key] : 0) + b.weight[lane];
      if (value >= THRESHOLD || value <= -THRESHOLD) begin
        out.lane_valid[lane] = 1'b1;
        out.weight[lane] = value;
        value = 0;
        if (threshold_flushes_at.exists(out.weight[lane])) threshold_flushes_at[out.weight[lane]]++;
        else threshold_flushes_at[out.weight[lane]] = 1;
      end
      job.lane_value[key] = value;
    end
    if (out.lane_valid != 0) job.expected_beats.push_back(out);
  endfunction

  // The end flush takes the words in order and sends both bins of a word,
  // summed over the lanes, on lanes 0 and 1, dropping a zero sum.
  function automatic void model_end_flush(input job_t job);
    beat_t out;
    int word;
    int half;
    int lane;
    int key;
    longint sum;
    for (word = 0; word < WORDS; word++) begin
      out = new_beat();
      for (half = 0; half < 2; half++) begin
        sum = 0;
        for (lane = 0; lane < LANES; lane++) begin
          key = lane * PRIV_BINS + 2 * word + half;
          if (job.lane_value.exists(key)) sum += job.lane_value[key];
        end
        out.bin[half] = 2 * word + half;
        out.weight[half] = sum;
        out.lane_valid[half] = (sum != 0);
      end
      if (out.lane_valid != 0) job.expected_beats.push_back(out);
    end
    job.lane_value.delete();
  endfunction

  // All lanes on one bin with one weight.
  function automatic beat_t hot_beat(input int bin, input longint weight);
    beat_t b = new_beat();
    int lane;
    b.lane_valid = '1;
    for (lane = 0; lane < LANES; lane++) begin
      b.bin[lane] = bin;
      b.weight[lane] = weight;
    end
    return b;
  endfunction

  function automatic longint random_weight(input bit histogram);
    if (histogram) return 1;
    return longint'($urandom_range(2 * MAX_WEIGHT)) - MAX_WEIGHT;
  endfunction

  function automatic beat_t random_beat(input job_t job, input int bin_count, input bit histogram,
                                        input int side_percent);
    beat_t b = new_beat();
    int lane;
    for (lane = 0; lane < LANES; lane++) begin
      b.lane_valid[lane] = ($urandom_range(9) != 0);
      b.bin[lane] = $urandom_range(bin_count - 1);
      b.weight[lane] = random_weight(histogram);
      if (histogram && $urandom_range(99) < side_percent) begin
        b.side[lane] = $urandom_range(1) ? 2'b01 : 2'b10;
      end
    end
    return b;
  endfunction

  function automatic job_t new_job(input bit private_path, input int sweep_period);
    job_t job = new();
    job.private_path = private_path;
    job.sweep_period = sweep_period;
    job.read_error   = 1'b0;
    job.side_sum[0]  = 0;
    job.side_sum[1]  = 0;
    job.beat_exact   = !private_path || sweep_period == 0;
    return job;
  endfunction

  // MONITOR AND SCOREBOARD
  longint seen_bin[int];
  longint seen_side[2];
  int beat_index = 0;
  longint marker_out_cycle = 0;
  longint beats_out = 0;

  function automatic longint lane_weight(input int lane);
    return longint'($signed(acc_weight[lane*UPDATE_WIDTH+:UPDATE_WIDTH]));
  endfunction

  // RACE TIMING AT THE OUTPUT
  // A threshold flush and a word flush both leave the pipeline five cycles
  // after issue and the output is never stalled in the race tests, so the
  // distance between their beats is the distance between the two ops.
  localparam int RACE_SWEEP = 0;
  localparam int RACE_END = 1;
  localparam int RACE_OFFSETS = 5;

  int race_word = -1;
  int race_kind = RACE_SWEEP;
  longint threshold_out_cycle = -100;
  longint word_flush_out_cycle = 0;
  int word_flushes_out = 0;
  int race_hits[2][1:RACE_OFFSETS];

  function automatic bit lane_on(input int lane, input int bin);
    return acc_lane_valid[lane] && acc_side[2*lane+:2] == 2'b00 &&
        acc_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] == bin;
  endfunction

  // Threshold flushes of a hot beat use every lane, and a word flush only
  // lanes 0 and 1.
  task automatic watch_race();
    int offset;
    if (acc_lane_valid[LANES-1:2] != 0) begin
      if (lane_on(LANES - 1, 2 * race_word)) threshold_out_cycle = cycle;
    end else if (lane_on(0, 2 * race_word) || lane_on(1, 2 * race_word + 1)) begin
      offset = int'(cycle - threshold_out_cycle);
      if (offset >= 1 && offset <= RACE_OFFSETS) race_hits[race_kind][offset]++;
      word_flush_out_cycle = cycle;
      word_flushes_out++;
    end
  endtask

  task automatic check_job(input job_t job);
    int bin;
    if (acc_read_error !== job.read_error) fail("marker read error does not match");
    foreach (job.bin_sum[bin]) begin
      if (!seen_bin.exists(bin)) seen_bin[bin] = 0;
    end
    foreach (seen_bin[bin]) begin
      longint expected = job.bin_sum.exists(bin) ? job.bin_sum[bin] : 0;
      if (seen_bin[bin] != expected) begin
        fail($sformatf(
             "job %0d bin %0d: sum %0d, expected %0d", jobs_checked, bin, seen_bin[bin], expected));
      end
    end
    if (seen_side[0] != job.side_sum[0]) fail("underflow sum mismatch");
    if (seen_side[1] != job.side_sum[1]) fail("overflow sum mismatch");
    if (job.beat_exact && beat_index != job.expected_beats.size()) begin
      fail($sformatf("job %0d: %0d beats out, %0d expected", jobs_checked, beat_index,
                     job.expected_beats.size()));
    end
    seen_bin.delete();
    seen_side[0] = 0;
    seen_side[1] = 0;
    beat_index = 0;
    jobs_checked++;
  endtask

  always @(posedge clk) begin
    int   lane;
    int   bin;
    job_t job;
    if (rst_n && acc_valid && acc_ready) begin
      beats_out++;
      if (expected_jobs.size() == 0) begin
        fail("output beat with no job pushed");
      end else begin
        job = expected_jobs[0];
        if (acc_marker) begin
          if (acc_lane_valid != 0) fail("marker with lanes valid");
          check_job(job);
          void'(expected_jobs.pop_front());
          marker_out_cycle = cycle;
        end else begin
          if (job.private_path && race_word >= 0) watch_race();
          if (job.beat_exact) begin
            beat_t b;
            if (beat_index >= job.expected_beats.size()) begin
              fail($sformatf("job %0d: beat %0d not expected", jobs_checked, beat_index));
            end else begin
              b = job.expected_beats[beat_index];
              if (acc_lane_valid != b.lane_valid) begin
                fail($sformatf("job %0d beat %0d: lanes %0h, expected %0h", jobs_checked,
                               beat_index, acc_lane_valid, b.lane_valid));
              end
              for (lane = 0; lane < LANES; lane++) begin
                if (b.lane_valid[lane] && (acc_side[2*lane+:2] != b.side[lane] ||
                    (b.side[lane] == 0 && acc_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] != b.bin[lane]) ||
                    lane_weight(
                        lane
                    ) != b.weight[lane])) begin
                  fail($sformatf("job %0d beat %0d lane %0d: bin %0d weight %0d, expected bin %0d weight %0d",
                                 jobs_checked, beat_index, lane,
                                 acc_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH], lane_weight(lane),
                                 b.bin[lane], b.weight[lane]));
                end
              end
              beat_index++;
            end
          end
          for (lane = 0; lane < LANES; lane++) begin
            if (acc_lane_valid[lane]) begin
              bin = acc_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH];
              if (acc_side[2*lane+:2] == 2'b01) seen_side[0] += lane_weight(lane);
              else if (acc_side[2*lane+:2] == 2'b10) seen_side[1] += lane_weight(lane);
              else if (acc_side[2*lane+:2] != 2'b00) fail("both side bits set");
              else begin
                if (job.private_path && bin >= PRIV_BINS)
                  fail("private flush outside the private bins");
                if (seen_bin.exists(bin)) seen_bin[bin] += lane_weight(lane);
                else seen_bin[bin] = lane_weight(lane);
              end
            end
          end
        end
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired");
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_drained();
    int guard = 0;
    while (expected_jobs.size() != 0 && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    if (expected_jobs.size() != 0) fail("jobs did not drain");
  endtask

  // TESTS
  `include "csw_private_tests.svh"

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    seen_side[0] = 0;
    seen_side[1] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    run_test(test_name);
    wait_drained();
    idle(20);
    if (jobs_checked == 0) fail("no job was checked");
    $display("jobs checked: %0d", jobs_checked);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
