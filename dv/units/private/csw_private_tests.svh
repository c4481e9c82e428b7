// DIRECTED AND RANDOM TESTS

// Precharge a bin just below the threshold in every lane: 64 weights of
// 65535 leave it 64 short of 2^22.
task automatic precharge(input job_t job, input int bin);
  repeat (64) send(job, hot_beat(bin, MAX_WEIGHT));
endtask

// Same-bin and sibling-bin pairs at every spacing, with bubbles or with
// filler beats on other words between them.
task automatic test_spacing();
  job_t job;
  int spacing;
  int sibling;
  int filler;
  int index;
  job = new_job(1'b1, 0);
  push_job(job);
  for (filler = 0; filler < 2; filler++) begin
    for (sibling = 0; sibling < 2; sibling++) begin
      for (spacing = 1; spacing <= 8; spacing++) begin
        send(job, hot_beat(10, 3));
        for (index = 1; index < spacing; index++) begin
          if (filler) send(job, hot_beat(40 % PRIV_BINS + index, 5));
          else idle(1);
        end
        send(job, hot_beat(10 + sibling, 7));
      end
    end
  end
  // near the threshold, so the pair crosses it
  for (sibling = 0; sibling < 2; sibling++) begin
    for (spacing = 1; spacing <= 8; spacing++) begin
      precharge(job, 20);
      precharge(job, 21);
      send(job, hot_beat(20, MAX_WEIGHT));
      repeat (spacing - 1) send(job, hot_beat(30, 1));
      send(job, hot_beat(20 + sibling, MAX_WEIGHT));
    end
  end
  send_marker(job);
endtask

// A threshold crossing at every offset from a sweep pass or the end flush.
task automatic test_flush_race();
  job_t job;
  int offset;
  int period;
  for (period = 1; period <= 5; period += 2) begin
    job = new_job(1'b1, period);
    push_job(job);
    for (offset = 0; offset < 12; offset++) begin
      precharge(job, 6);
      send(job, hot_beat(7, 1));
      idle(offset);
      send(job, hot_beat(6, MAX_WEIGHT));
    end
    send_marker(job);
  end
  for (offset = 0; offset < 12; offset++) begin
    job = new_job(1'b1, 0);
    push_job(job);
    precharge(job, 8);
    send(job, hot_beat(9, -3));
    repeat (offset) send(job, hot_beat(9, 1));
    send(job, hot_beat(8, MAX_WEIGHT));
    send_marker(job);
  end
endtask

// Each lane brings one bin to 2^T, 2^T - 1, -2^T or 1 - 2^T with a last step
// of 1 or of the largest weight, then takes the same step once more. The
// lanes take the four values in turn over four bins. The model flushes at
// exactly 2^T and -2^T and keeps the values one short of them.
task automatic test_threshold();
  job_t job;
  beat_t b;
  longint targets[4];
  longint step[LANES];
  longint remaining[LANES];
  longint weight;
  int bin;
  bit pending;
  targets = '{THRESHOLD, THRESHOLD - 1, -THRESHOLD, 1 - THRESHOLD};
  job = new_job(1'b1, 0);
  push_job(job);
  for (int large_step = 0; large_step < 2; large_step++) begin
    for (int rotation = 0; rotation < 4; rotation++) begin
      bin = 2 * (4 * large_step + rotation) + 1;
      for (int lane = 0; lane < LANES; lane++) begin
        step[lane] = large_step ? MAX_WEIGHT : 1;
        if (targets[(lane+rotation)%4] < 0) step[lane] = -step[lane];
        remaining[lane] = targets[(lane+rotation)%4] - step[lane];
      end

      // charge to one step short
      do begin
        b = hot_beat(bin, 0);
        pending = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          weight = remaining[lane];
          if (weight > MAX_WEIGHT) weight = MAX_WEIGHT;
          if (weight < -MAX_WEIGHT) weight = -MAX_WEIGHT;
          b.weight[lane] = weight;
          remaining[lane] -= weight;
          if (remaining[lane] != 0) pending = 1'b1;
        end
        send(job, b);
      end while (pending);

      // land on the value, then step past it
      repeat (2) begin
        b = hot_beat(bin, 0);
        for (int lane = 0; lane < LANES; lane++) b.weight[lane] = step[lane];
        send(job, b);
      end
    end
  end
  send_marker(job);
  wait_drained();
  $display("threshold flushes predicted at 2^T: %0d, at -2^T: %0d",
           threshold_flushes_at.exists(THRESHOLD) ? threshold_flushes_at[THRESHOLD] : 0,
           threshold_flushes_at.exists(-THRESHOLD) ? threshold_flushes_at[-THRESHOLD] : 0);
  if (!threshold_flushes_at.exists(THRESHOLD) || !threshold_flushes_at.exists(-THRESHOLD)) begin
    fail("the model predicted no flush at exactly 2^T or -2^T");
  end
endtask

// A hot bin that keeps crossing its threshold, with the sweep off and while
// short sweeps run over many dirty words.
task automatic test_hot_sweep();
  job_t job;
  int period;
  int index;
  for (period = 1; period <= 32; period = period * 2 + 1) begin
    // the first pass runs with the sweep off, so only threshold flushes
    // keep the hot bin inside 24 bits
    job = new_job(1'b1, (period == 1) ? 0 : period);
    push_job(job);
    for (index = 0; index < 600; index++) begin
      if (index % 3 == 2) send(job, random_beat(job, PRIV_BINS, 1'b0, 0));
      else send(job, hot_beat(PRIV_BINS - 1, (index % 7 == 0) ? -MAX_WEIGHT : MAX_WEIGHT));
    end
    send_marker(job);
  end
endtask

// Sweep and end flush with the pipeline full and the output stalled.
task automatic test_pipeline_full();
  job_t job;
  int index;
  backpressure_percent = 70;
  job = new_job(1'b1, 7);
  push_job(job);
  for (index = 0; index < 400; index++) begin
    send(job, random_beat(job, PRIV_BINS, 1'b0, 0));
  end
  send_marker(job);
  backpressure_percent = 0;
  job = new_job(1'b1, 3);
  push_job(job);
  for (index = 0; index < 400; index++) begin
    send(job, hot_beat(index % 4, MAX_WEIGHT));
  end
  send_marker(job);
endtask

// Private and direct jobs back to back, in both orders, with read errors.
task automatic test_back_to_back();
  job_t job;
  int round;
  int index;
  for (round = 0; round < 8; round++) begin
    job = new_job(round[0], (round % 3 == 2) ? 5 : 0);
    job.read_error = (round % 3 == 1);
    push_job(job);
    for (index = 0; index < 20 + round; index++) begin
      send(job, random_beat(job, job.private_path ? PRIV_BINS : SHARED_BINS, round[1], 10));
    end
    send_marker(job);
  end
  // empty jobs
  job = new_job(1'b1, 0);
  push_job(job);
  send_marker(job);
  job = new_job(1'b0, 0);
  push_job(job);
  send_marker(job);
endtask

// Random mixed jobs with random backpressure, gaps and sweep periods.
task automatic test_random();
  job_t job;
  int count;
  int index;
  int beats;
  for (count = 0; count < 24; count++) begin
    backpressure_percent = $urandom_range(3) * 20;
    gap_percent = $urandom_range(2) * 15;
    job = new_job($urandom_range(3) != 0, $urandom_range(1) ? 0 : $urandom_range(1, 40));
    job.read_error = ($urandom_range(7) == 0);
    push_job(job);
    beats = $urandom_range(300);
    for (index = 0; index < beats; index++) begin
      if ($urandom_range(9) == 0) send(job, hot_beat($urandom_range(3), MAX_WEIGHT));
      else send(job, random_beat(job, job.private_path ? PRIV_BINS : SHARED_BINS,
                                 $urandom_range(1), 5));
    end
    send_marker(job);
  end
endtask

// Beats per cycle of a random private job over every bin, sweep off.
task automatic test_throughput();
  job_t job;
  int index;
  longint start_count;
  longint span;
  localparam int BEATS = 4096;
  job = new_job(1'b1, 0);
  push_job(job);
  start_count = accepted;
  for (index = 0; index < BEATS; index++) begin
    send(job, random_beat(job, PRIV_BINS, 1'b1, 0));
  end
  idle(2);
  if (accepted - start_count != BEATS) fail("beat count mismatch");
  span = last_accept_cycle - first_accept_cycle + 1;
  send_marker(job);
  $display("throughput: %0d beats in %0d cycles, %0.3f beats per cycle", BEATS, span,
           real'(BEATS) / real'(span));
  if (span != BEATS) fail("private job did not take one beat a cycle");
endtask

// Marker latency with every word dirty in every lane.
task automatic test_completion();
  job_t job;
  int index;
  beat_t b;
  longint start;
  longint latency;
  job = new_job(1'b1, 0);
  push_job(job);
  for (index = 0; index < PRIV_BINS; index++) begin
    b = new_beat();
    b.lane_valid = '1;
    for (int lane = 0; lane < LANES; lane++) begin
      b.bin[lane] = (index + lane) % PRIV_BINS;
      b.weight[lane] = 1;
    end
    send(job, b);
  end
  start = cycle;
  send_marker(job);
  wait_drained();
  latency = marker_out_cycle - start;
  $display("completion: marker out %0d cycles after it arrived, %0d words", latency, WORDS);
  if (latency > WORDS + 12) fail("end flush exceeded its budget");
endtask

// Model counterexample with whole-word writes: a sweep flush of a word,
// then a pixel op on the sibling bin at every spacing, which must not write
// the flushed bin back. The sweep period leaves the word alone afterwards, so
// the end flush reads it from the RAM.
task automatic test_model_flush_then_sibling();
  job_t job;
  beat_t b;
  int spacing;
  for (spacing = 0; spacing < 20; spacing++) begin
    job = new_job(1'b1, 12);
    push_job(job);
    b = new_beat();
    b.lane_valid[1] = 1'b1;
    b.bin[1] = 2;
    b.weight[1] = 3;
    send(job, b);
    idle(spacing);
    b = new_beat();
    b.lane_valid[1] = 1'b1;
    b.bin[1] = 3;
    b.weight[1] = 5;
    send(job, b);
    idle(8);
    send_marker(job);
  end
endtask

// Model counterexample without forwarding from stage 5: a sweep or end
// flush of a word, then the next job's first op on that word at every
// spacing, which must not see the flushed value again.
task automatic test_model_next_job_after_flush();
  job_t job;
  job_t next_job;
  beat_t b;
  int spacing;
  int period;
  for (period = 0; period < 3; period++) begin
    for (spacing = 0; spacing < 8; spacing++) begin
      job = new_job(1'b1, period);
      next_job = new_job(1'b1, period);
      push_job(job);
      push_job(next_job);
      b = new_beat();
      b.lane_valid = 2'b10;
      b.bin[1] = 0;
      b.weight[1] = 3;
      send(job, b);
      b = new_beat();
      b.lane_valid = 2'b11;
      b.bin[0] = 1;
      b.bin[1] = 1;
      b.weight[0] = 1;
      b.weight[1] = 1;
      send(job, b);
      send_marker(job);
      idle(spacing);
      b = new_beat();
      b.lane_valid = 2'b10;
      b.bin[1] = 0;
      b.weight[1] = 7;
      send(next_job, b);
      send_marker(next_job);
    end
  end
endtask

// Reset in mid-traffic with hot bins in every lane, then a job on the same
// bins from the first cycle that init allows.
task automatic test_reset();
  job_t job;
  int index;
  int init_cycles;
  job = new_job(1'b1, 9);
  push_job(job);
  fork
    begin
      for (index = 0; index < 300 && !stop_traffic; index++) begin
        send(job, random_beat(job, PRIV_BINS, 1'b0, 0));
      end
    end
  join_none
  idle(150);
  stop_traffic = 1'b1;
  rst_n = 1'b0;
  idle(3);
  if (upd_ready || acc_valid) fail("stream active in reset");
  upd_valid = 1'b0;
  job_push = 1'b0;
  expected_jobs.delete();
  seen_bin.delete();
  seen_side[0] = 0;
  seen_side[1] = 0;
  beat_index = 0;
  idle(2);
  stop_traffic = 1'b0;
  rst_n = 1'b1;
  init_cycles = 0;
  @(negedge clk);
  while (!init_done) begin
    if (upd_ready) fail("update accepted before init done");
    init_cycles++;
    @(negedge clk);
  end
  $display("init: %0d cycles after reset", init_cycles);
  if (init_cycles > WORDS + 1) fail("init took longer than one cycle a word");
  job = new_job(1'b1, 0);
  push_job(job);
  for (index = 0; index < PRIV_BINS; index++) begin
    send(job, hot_beat(index, 1));
  end
  send_marker(job);
endtask

// RACES WITH WORD FLUSHES
// The word sits in the middle of the array in both builds, so the end flush
// can be given lower dirty words to take first.
localparam int RACE_WORD = 20;
localparam int RACE_PERIOD = 161;
localparam int RACE_SCAN = 48;
localparam int RACE_WAIT = 4 * RACE_PERIOD;

// Bring the low bin of the race word to 64 short of the threshold in every
// lane, upward or downward.
task automatic precharge_race(input job_t job, input bit downward);
  repeat (64) send(job, hot_beat(2 * RACE_WORD, downward ? -MAX_WEIGHT : MAX_WEIGHT));
endtask

// Weights of 64 or more cross from the precharge in either direction.
function automatic beat_t crossing_beat(input bit downward);
  beat_t b = hot_beat(2 * RACE_WORD, 0);
  for (int lane = 0; lane < LANES; lane++) begin
    b.weight[lane] = $urandom_range(MAX_WEIGHT, 64);
    if (downward) b.weight[lane] = -b.weight[lane];
  end
  return b;
endfunction

task automatic send_sibling(input job_t job, output longint accepted_cycle);
  send(job, hot_beat(2 * RACE_WORD + 1, 1));
  accepted_cycle = cycle - 1;
endtask

// Wait for a flush of the race word to leave after the given cycle.
task automatic wait_word_flush(input longint after);
  longint start = cycle;
  while (word_flush_out_cycle <= after && cycle < start + RACE_WAIT) @(negedge clk);
  if (word_flush_out_cycle <= after) fail("no flush of the race word left the unit");
endtask

// The bound cover module keeps its own counts of the same events.
function automatic int cover_race_hits(input int kind, input int offset);
  if (kind == RACE_SWEEP) return dut.u_cover_private.sweep_race_hits[offset];
  return dut.u_cover_private.end_race_hits[offset];
endfunction

task automatic check_race_offsets(input int kind, input int first);
  string name = (kind == RACE_SWEEP) ? "sweep" : "end";
  string line = "";
  for (int offset = 1; offset <= RACE_OFFSETS; offset++) begin
    line = {line, $sformatf(" %0d:%0d/%0d", offset, race_hits[kind][offset],
                            cover_race_hits(kind, offset))};
  end
  $display("threshold vs %s flush offsets, testbench/cover:%s", name, line);
  for (int offset = first; offset <= RACE_OFFSETS; offset++) begin
    if (race_hits[kind][offset] == 0) begin
      fail($sformatf("no threshold crossing %0d cycles ahead of a %s flush", offset, name));
    end
    if (cover_race_hits(kind, offset) == 0) begin
      fail($sformatf("cover point threshold vs %s flush offset %0d not hit", name, offset));
    end
  end
endtask

// Threshold crossings 1 to 5 cycles ahead of a sweep flush of the same word.
// The period is longer than the precharge. Each try starts once the last
// pass has flushed the word, precharges it and then sends the crossing beat
// one cycle later than the try before, over the cycles ahead of the next
// pass. The first scan crosses upward and the second downward.
task automatic test_sweep_race();
  job_t job;
  longint start;
  longint sibling_cycle;
  int position;
  race_word = RACE_WORD;
  race_kind = RACE_SWEEP;
  job = new_job(1'b1, RACE_PERIOD);
  push_job(job);
  send_sibling(job, sibling_cycle);
  for (int downward = 0; downward < 2; downward++) begin
    for (position = RACE_PERIOD - RACE_SCAN; position <= RACE_PERIOD; position++) begin
      // a flush that leaves after the sibling beat came after the crossing beat, so the low bin
      // starts at 0
      wait_word_flush(sibling_cycle);
      start = cycle;
      precharge_race(job, downward);
      send(job, hot_beat(2 * RACE_WORD + 1, 1));
      while (cycle < start + position) @(negedge clk);
      send(job, crossing_beat(downward));
      // keep the word dirty for the next pass
      idle(16);
      send_sibling(job, sibling_cycle);
    end
  end
  idle(20);
  send_marker(job);
  wait_drained();
  check_race_offsets(RACE_SWEEP, 1);
  race_word = -1;
endtask

// Threshold crossings ahead of the end flush of the same word, separated
// from the marker by idle cycles or by lower dirty words that the end flush
// takes first. A gap of 0 to 3 gives offsets 2 to 5.
task automatic test_end_race();
  job_t job;
  race_word = RACE_WORD;
  race_kind = RACE_END;
  for (int downward = 0; downward < 2; downward++) begin
    for (int lower_words = 0; lower_words < 2; lower_words++) begin
      for (int gap = 0; gap <= 4; gap++) begin
        job = new_job(1'b1, 0);
        push_job(job);
        if (lower_words) begin
          for (int word = 1; word <= gap; word++) send(job, hot_beat(2 * word + 1, 3));
        end
        precharge_race(job, downward);
        send(job, hot_beat(2 * RACE_WORD + 1, 1));
        send(job, crossing_beat(downward));
        if (!lower_words) idle(gap);
        send_marker(job);
      end
    end
  end
  wait_drained();
  check_race_offsets(RACE_END, 2);
  race_word = -1;
endtask

task automatic run_test(input string name);
  $display("test %s, %0d lanes, %0d private bins", name, LANES, PRIV_BINS);
  case (name)
    "spacing": test_spacing();
    "flush-race": test_flush_race();
    "threshold": test_threshold();
    "hot-sweep": test_hot_sweep();
    "pipeline-full": test_pipeline_full();
    "back-to-back": test_back_to_back();
    "random": test_random();
    "throughput": test_throughput();
    "completion": test_completion();
    "model-flush-then-sibling": test_model_flush_then_sibling();
    "model-next-job-after-flush": test_model_next_job_after_flush();
    "reset": test_reset();
    "sweep-race": test_sweep_race();
    "end-race": test_end_race();
    default: fail({"unknown test ", name});
  endcase
endtask
