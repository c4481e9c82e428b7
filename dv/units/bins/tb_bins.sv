// Unit testbench of the shared bin store against a model written from the bank queue and readout rules.
`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16
);

  localparam BIN_WIDTH = `CSW_BIN_WIDTH;
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_BINS = SHARED_BINS / BANKS;
  localparam BANK_ADDR_WIDTH = $clog2(BANK_BINS);
  localparam MERGE_WIDTH = `CSW_PRIV_WIDTH + 2 * $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam longint BIN_MAX = (64'sd1 <<< (BIN_WIDTH - 1)) - 1;
  localparam longint BIN_MIN = -(64'sd1 <<< (BIN_WIDTH - 1));
  localparam longint WEIGHT_MAX = (64'sd1 <<< (MERGE_WIDTH - 1)) - 1;
  localparam longint WEIGHT_MIN = -(64'sd1 <<< (MERGE_WIDTH - 1));
  localparam DRAIN_LIMIT = 8;  // cycles from the last marker to set_drained
  localparam INIT_LIMIT = BANK_BINS + 1;  // cycles from reset release to init_done

  // ENTRIES
  typedef struct {
    bit marker;
    bit read_error;
    bit set;
    int unsigned addr;
    longint weight;
    int unsigned gap;
    int unsigned copies;  // presented this many times in a row
  } entry_t;

  typedef struct {
    bit [1:0] valid;
    bit set;
    longint weight[2];
    int unsigned copies;
  } side_t;

  typedef struct {
    int unsigned due;
    bit side;
    longint words[WORDS_PER_BEAT];
  } expect_t;

  // REFERENCE MODEL
  class BinsModel;
    longint bin_values[2][SHARED_BINS];
    longint side_values[2][2];
    bit overflow[2];
    bit read_error[2];
    int unsigned markers[2];

    function new();
      clear_all();
    endfunction

    function void clear_all();
      for (int s = 0; s < 2; s++) begin
        for (int b = 0; b < SHARED_BINS; b++) bin_values[s][b] = 0;
        side_values[s][0] = 0;
        side_values[s][1] = 0;
        overflow[s] = 0;
        read_error[s] = 0;
        markers[s] = 0;
      end
    endfunction

    function longint add_clamped(int s, longint value, longint weight);
      longint sum = value + weight;
      if (sum > BIN_MAX) begin
        overflow[s] = 1;
        return BIN_MAX;
      end
      if (sum < BIN_MIN) begin
        overflow[s] = 1;
        return BIN_MIN;
      end
      return sum;
    endfunction

    function void update(int s, int unsigned bin, longint weight);
      bin_values[s][bin] = add_clamped(s, bin_values[s][bin], weight);
    endfunction

    function void update_side(int s, int k, longint weight);
      side_values[s][k] = add_clamped(s, side_values[s][k], weight);
    endfunction

    function void marker(int s, bit error);
      markers[s]++;
      if (error) read_error[s] = 1;
    endfunction

    function longint read_clear(int s, bit side, int unsigned bin);
      longint value;
      if (side) begin
        if (bin >= 2) return 0;
        value = side_values[s][bin];
        side_values[s][bin] = 0;
      end else begin
        value = bin_values[s][bin];
        bin_values[s][bin] = 0;
      end
      return value;
    endfunction

    function void release_set(int s);
      overflow[s] = 0;
      read_error[s] = 0;
      markers[s] = 0;
    endfunction
  endclass

  // JOB
  class BinsJob;
    bit set;
    bit read_error;
    entry_t data[BANKS][$];
    side_t sides[$];
    int unsigned marker_gap[BANKS];
  endclass

  // DUT
  reg                                 clk;
  reg                                 rst_n;
  wire                                init_done;
  reg  [                   BANKS-1:0] bank_valid;
  wire [                   BANKS-1:0] bank_ready;
  reg  [                   BANKS-1:0] bank_marker;
  reg  [                   BANKS-1:0] bank_read_error;
  reg  [                   BANKS-1:0] bank_set;
  reg  [   BANKS*BANK_ADDR_WIDTH-1:0] bank_addr;
  reg  [       BANKS*MERGE_WIDTH-1:0] bank_weight;
  reg  [                         1:0] side_valid;
  reg                                 side_set;
  reg  [           2*MERGE_WIDTH-1:0] side_weight;
  wire [                         1:0] set_drained;
  wire [                         1:0] set_overflow;
  wire [                         1:0] set_read_error;
  reg                                 set_release;
  reg                                 set_release_id;
  reg                                 rd_valid;
  reg                                 rd_set;
  reg                                 rd_side;
  reg  [         BIN_INDEX_WIDTH-1:0] rd_bin;
  wire                                rd_data_valid;
  wire [WORDS_PER_BEAT*BIN_WIDTH-1:0] rd_data;

  csw_bins #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight),
      .set_drained(set_drained),
      .set_overflow(set_overflow),
      .set_read_error(set_read_error),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data)
  );

  // STATE
  BinsModel model;
  BinsJob jobs[$];  // jobs not yet dispatched
  BinsJob readout_jobs[$];  // dispatched jobs in readout order
  entry_t bank_queue[BANKS][$];
  side_t side_queue[$];
  expect_t expected[$];
  string scenario;
  int unsigned cycle;
  int unsigned errors;
  int unsigned watchdog_limit;
  bit set_busy[2];
  bit markers_pending;
  BinsJob side_job;
  int unsigned drain_wait[2];
  bit drained_seen[2];
  bit released_last[2];
  int unsigned overlap_cycles;
  int unsigned entries_accepted;
  int unsigned init_cycles;
  bit in_reset;
  bit [BANKS-1:0] accepted;  // bank handshakes seen at the last rising edge

  // READER
  typedef enum {
    READ_IDLE,
    READ_BINS,
    READ_SIDES,
    READ_WAIT,
    READ_RELEASE
  } read_state_t;
  read_state_t read_state;
  int unsigned read_bin;
  int unsigned read_gap_percent;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint random_weight();
    longint value = {$urandom, $urandom};
    return value >>> (64 - MERGE_WIDTH);
  endfunction

  function automatic int unsigned random_gap(int unsigned idle_percent, int unsigned max_gap);
    if (($urandom % 100) >= idle_percent) return 0;
    return 1 + ($urandom % max_gap);
  endfunction

  // JOB BUILDERS
  function automatic BinsJob new_job(bit set);
    BinsJob job = new();
    job.set = set;
    job.read_error = ($urandom % 4) == 0;
    for (int b = 0; b < BANKS; b++) job.marker_gap[b] = $urandom % 6;
    return job;
  endfunction

  function automatic void add_entry(BinsJob job, int b, int unsigned addr, longint weight,
                                    int unsigned gap, int unsigned copies = 1);
    entry_t entry;
    entry.copies = copies;
    entry.marker = 0;
    entry.read_error = 0;
    entry.set = job.set;
    entry.addr = addr;
    entry.weight = weight;
    entry.gap = gap;
    job.data[b].push_back(entry);
  endfunction

  function automatic void add_random_sides(BinsJob job, int unsigned count, int unsigned percent);
    for (int i = 0; i < count; i++) begin
      side_t item;
      item.set = job.set;
      item.copies = 1;
      item.valid[0] = ($urandom % 100) < percent;
      item.valid[1] = ($urandom % 100) < percent;
      item.weight[0] = random_weight();
      item.weight[1] = random_weight();
      job.sides.push_back(item);
    end
  endfunction

  function automatic BinsJob random_job(bit set, int unsigned max_entries, int unsigned idle_percent);
    BinsJob job = new_job(set);
    for (int b = 0; b < BANKS; b++) begin
      int unsigned count = $urandom % (max_entries + 1);
      for (int i = 0; i < count; i++) begin
        add_entry(job, b, $urandom % BANK_BINS, random_weight(), random_gap(idle_percent, 4));
      end
    end
    add_random_sides(job, $urandom % 64, 50);
    return job;
  endfunction

  // Same bin and neighbouring bins at every spacing from back to back to
  // past the pipeline depth.
  function automatic BinsJob forward_job(bit set);
    BinsJob job = new_job(set);
    for (int b = 0; b < BANKS; b++) begin
      for (int spacing = 0; spacing <= 6; spacing++) begin
        for (int pattern = 0; pattern < 4; pattern++) begin
          for (int i = 0; i < 12; i++) begin
            int unsigned addr;
            case (pattern)
              0: addr = 0;
              1: addr = i % 2;
              2: addr = (i % 3 == 2) ? 0 : 1 + (i % 3);
              default: addr = $urandom % 3;
            endcase
            add_entry(job, b, addr, random_weight(), spacing);
          end
        end
      end
      for (int i = 0; i < 64; i++) begin
        add_entry(job, b, $urandom % 4, random_weight(), random_gap(40, 4));
      end
    end
    add_random_sides(job, 32, 70);
    return job;
  endfunction

  // Bins walked to exactly the limits when exact is set, else past them.
  function automatic BinsJob clamp_job(bit set, bit exact);
    BinsJob job = new_job(set);
    side_t item;
    for (int b = 0; b < BANKS; b++) begin
      bit positive = (b % 2) == 0;
      longint weight = positive ? WEIGHT_MAX : WEIGHT_MIN;
      longint limit = positive ? BIN_MAX : BIN_MIN;
      longint steps = limit / weight;
      longint chunk = 997 + b;
      longint total = steps * weight;
      while (steps > 0) begin
        longint run = (steps < chunk) ? steps : chunk;
        add_entry(job, b, 3, weight, 0, run);
        add_entry(job, b, 4, -weight, $urandom % 3);
        steps -= run;
      end
      if (exact) begin
        if (total != limit) add_entry(job, b, 3, limit - total, 1);
        add_entry(job, b, 3, positive ? -1 : 1, 2);
      end else begin
        add_entry(job, b, 3, weight, 0);
        add_entry(job, b, 3, weight, 1);
        add_entry(job, b, 3, positive ? 1 : -1, 2);
        add_entry(job, b, 3, -weight, 3);
        add_entry(job, b, 3, -weight, 0);
        add_entry(job, b, 3, weight, 0, 3);
      end
    end
    item.set = set;
    item.valid = 2'b11;
    item.weight[0] = WEIGHT_MAX;
    item.weight[1] = WEIGHT_MIN;
    item.copies = (BIN_MAX / WEIGHT_MAX) + (exact ? 0 : 3);
    job.sides.push_back(item);
    item.valid = 2'b00;
    item.copies = 1;
    job.sides.push_back(item);
    return job;
  endfunction

  function automatic void build_jobs();
    bit set = 0;
    if (scenario == "forward") begin
      for (int j = 0; j < 4; j++) begin
        jobs.push_back(forward_job(set));
        set = !set;
      end
    end else if (scenario == "random" || scenario == "reset") begin
      for (int j = 0; j < 6; j++) begin
        jobs.push_back(random_job(set, 300, 30));
        set = !set;
      end
    end else if (scenario == "drain") begin
      for (int j = 0; j < 10; j++) begin
        BinsJob job;
        case (j % 4)
          0: job = new_job(set);
          1: begin
            job = new_job(set);
            for (int i = 0; i < 200; i++) add_entry(job, j % BANKS, $urandom % BANK_BINS, 1, 0);
          end
          2: job = random_job(set, 40, 80);
          default: begin
            job = new_job(set);
            for (int b = 0; b < BANKS; b++) job.marker_gap[b] = b * 7;
          end
        endcase
        jobs.push_back(job);
        set = !set;
      end
    end else if (scenario == "clamp") begin
      jobs.push_back(clamp_job(0, 1));
      jobs.push_back(clamp_job(1, 0));
      jobs.push_back(random_job(0, 50, 30));
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end
  endfunction

  function automatic void clear_traffic();
    for (int b = 0; b < BANKS; b++) bank_queue[b].delete();
    accepted = {BANKS{1'b0}};
    side_queue.delete();
    expected.delete();
    jobs.delete();
    readout_jobs.delete();
    set_busy[0] = 0;
    set_busy[1] = 0;
    markers_pending = 0;
    side_job = null;
    read_state = READ_IDLE;
    for (int s = 0; s < 2; s++) begin
      drain_wait[s] = 0;
      drained_seen[s] = 0;
      released_last[s] = 0;
    end
    model.clear_all();
  endfunction

  // CLOCK
  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  // MONITOR AND MODEL
  always @(posedge clk) begin
    if (!in_reset) begin
      cycle <= cycle + 1;

      if (bank_ready !== {BANKS{init_done}}) fail("bank_ready differs from init_done");
      if (!init_done) begin
        init_cycles++;
        if (init_cycles > INIT_LIMIT) fail("init_done late");
      end

      // bank entries
      accepted = bank_valid & bank_ready;
      for (int b = 0; b < BANKS; b++) begin
        if (accepted[b]) begin
          automatic int s = bank_set[b];
          entries_accepted++;
          if (set_drained[s]) fail($sformatf("bank %0d entry into drained set %0d", b, s));
          if (bank_marker[b]) begin
            model.marker(s, bank_read_error[b]);
          end else begin
            model.update(s, bank_addr[b*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] * BANKS + b,
                         longint'($signed(bank_weight[b*MERGE_WIDTH+:MERGE_WIDTH])));
          end
          if (rd_valid && rd_set != bank_set[b]) overlap_cycles++;
        end
      end

      // side bins
      for (int k = 0; k < 2; k++) begin
        if (side_valid[k]) begin
          model.update_side(side_set, k, longint'($signed(side_weight[k*MERGE_WIDTH+:MERGE_WIDTH])));
        end
      end

      // readout
      if (rd_valid) begin
        expect_t item;
        if (!set_drained[rd_set]) fail("readout of a set that is not drained");
        item.due = cycle + `CSW_READOUT_LATENCY;
        item.side = rd_side;
        for (int w = 0; w < WORDS_PER_BEAT; w++) begin
          item.words[w] = model.read_clear(rd_set, rd_side, rd_bin + w);
        end
        expected.push_back(item);
      end
      if (rd_data_valid) begin
        if (expected.size() == 0) begin
          fail("read data without a request");
        end else begin
          automatic expect_t item = expected.pop_front();
          if (item.due != cycle) fail($sformatf("read data at cycle %0d, due %0d", cycle, item.due));
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            automatic longint got = longint'($signed(rd_data[w*BIN_WIDTH+:BIN_WIDTH]));
            if (got != item.words[w]) begin
              fail($sformatf("%s word %0d read %0d, expected %0d", item.side ? "side" : "bin", w,
                             got, item.words[w]));
            end
          end
        end
      end
      if (expected.size() > 0 && expected[0].due < cycle) begin
        fail("read data missing");
        void'(expected.pop_front());
      end

      // set flags
      for (int s = 0; s < 2; s++) begin
        if (released_last[s] && (set_drained[s] || set_overflow[s] || set_read_error[s])) begin
          fail($sformatf("set %0d flags not cleared by release", s));
        end
        released_last[s] = 0;
        if (set_overflow[s] && !model.overflow[s]) fail($sformatf("set %0d overflow early", s));
        if (set_read_error[s] && !model.read_error[s]) begin
          fail($sformatf("set %0d read error early", s));
        end
        if (set_drained[s] && model.markers[s] != BANKS) begin
          fail($sformatf("set %0d drained after %0d markers", s, model.markers[s]));
        end
        if (set_drained[s] && !drained_seen[s]) begin
          drained_seen[s] = 1;
          if (set_overflow[s] != model.overflow[s]) begin
            fail($sformatf("set %0d overflow %0d, expected %0d", s, set_overflow[s],
                           model.overflow[s]));
          end
          if (set_read_error[s] != model.read_error[s]) begin
            fail($sformatf("set %0d read error %0d, expected %0d", s, set_read_error[s],
                           model.read_error[s]));
          end
        end
        if (model.markers[s] == BANKS && !set_drained[s]) begin
          drain_wait[s]++;
          if (drain_wait[s] > DRAIN_LIMIT) begin
            fail($sformatf("set %0d not drained", s));
            drain_wait[s] = 0;
          end
        end
      end
      if (set_release) begin
        model.release_set(set_release_id);
        released_last[set_release_id] = 1;
        drained_seen[set_release_id] = 0;
        drain_wait[set_release_id] = 0;
      end
    end
  end

  // BANK AND SIDE DRIVERS
  always @(negedge clk) begin
    if (in_reset) begin
      bank_valid  <= {BANKS{1'b0}};
      side_valid  <= 2'b00;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (accepted[b]) begin
          if (bank_queue[b][0].copies > 1) begin
            bank_queue[b][0].copies--;
          end else begin
            void'(bank_queue[b].pop_front());
          end
        end
        if (bank_queue[b].size() > 0 && bank_queue[b][0].gap > 0) begin
          bank_queue[b][0].gap--;
          bank_valid[b] = 1'b0;
        end else if (bank_queue[b].size() > 0) begin
          bank_valid[b] = 1'b1;
          bank_marker[b] = bank_queue[b][0].marker;
          bank_read_error[b] = bank_queue[b][0].read_error;
          bank_set[b] = bank_queue[b][0].set;
          bank_addr[b*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] = bank_queue[b][0].addr;
          bank_weight[b*MERGE_WIDTH+:MERGE_WIDTH] = bank_queue[b][0].weight;
        end else begin
          bank_valid[b] = 1'b0;
          bank_marker[b] = $urandom;
          bank_set[b] = $urandom;
          bank_addr[b*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] = $urandom;
        end
      end

      // markers follow the job's last side update
      if (markers_pending && side_queue.size() == 0 && side_valid == 2'b00) begin
        for (int b = 0; b < BANKS; b++) begin
          entry_t marker;
          marker.marker = 1;
          marker.read_error = side_job.read_error;
          marker.set = side_job.set;
          marker.addr = $urandom % BANK_BINS;
          marker.weight = 0;
          marker.gap = side_job.marker_gap[b];
          marker.copies = 1;
          bank_queue[b].push_back(marker);
        end
        markers_pending = 0;
      end

      // side updates have no ready, so they wait for init here
      if (side_queue.size() > 0 && init_done) begin
        automatic side_t item = side_queue[0];
        if (item.copies > 1) begin
          side_queue[0].copies--;
        end else begin
          void'(side_queue.pop_front());
        end
        side_valid = item.valid;
        side_set = item.set;
        side_weight = {item.weight[1][MERGE_WIDTH-1:0], item.weight[0][MERGE_WIDTH-1:0]};
      end else begin
        side_valid = 2'b00;
        side_weight = {$urandom, $urandom};
      end

      // dispatch
      if (!markers_pending && jobs.size() > 0 && !set_busy[jobs[0].set]) begin
        automatic BinsJob job = jobs.pop_front();
        set_busy[job.set] = 1;
        for (int b = 0; b < BANKS; b++) begin
          for (int i = 0; i < job.data[b].size(); i++) bank_queue[b].push_back(job.data[b][i]);
        end
        for (int i = 0; i < job.sides.size(); i++) side_queue.push_back(job.sides[i]);
        side_job = job;
        markers_pending = 1;
        readout_jobs.push_back(job);
      end
    end
  end

  // READER
  always @(negedge clk) begin
    rd_valid <= 1'b0;
    set_release <= 1'b0;
    rd_bin <= $urandom;
    rd_side <= $urandom;
    if (!in_reset) begin
      case (read_state)
        READ_IDLE: begin
          if (readout_jobs.size() > 0 && set_drained[readout_jobs[0].set]) begin
            read_state = READ_BINS;
            read_bin = 0;
          end
        end
        READ_BINS: begin
          if (($urandom % 100) >= read_gap_percent) begin
            rd_valid <= 1'b1;
            rd_set <= readout_jobs[0].set;
            rd_side <= 1'b0;
            rd_bin <= read_bin;
            read_bin += WORDS_PER_BEAT;
            if (read_bin >= SHARED_BINS) begin
              read_state = READ_SIDES;
              read_bin   = 0;
            end
          end
        end
        READ_SIDES: begin
          rd_valid <= 1'b1;
          rd_set <= readout_jobs[0].set;
          rd_side <= 1'b1;
          rd_bin <= read_bin;
          read_bin += WORDS_PER_BEAT;
          if (read_bin >= 2) read_state = READ_WAIT;
        end
        READ_WAIT: begin
          if (expected.size() == 0) read_state = READ_RELEASE;
        end
        default: begin
          automatic BinsJob job = readout_jobs.pop_front();
          set_release <= 1'b1;
          set_release_id <= job.set;
          set_busy[job.set] = 0;
          read_state = READ_IDLE;
        end
      endcase
    end
  end

  // RESET
  task automatic apply_reset(int unsigned length);
    in_reset = 1;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    @(negedge clk);
    clear_traffic();
    init_cycles = 0;
    rst_n <= 1'b1;
    in_reset = 0;
  endtask

  // MAIN
  initial begin
    model = new();
    errors = 0;
    cycle = 0;
    overlap_cycles = 0;
    entries_accepted = 0;
    init_cycles = 0;
    in_reset = 1;
    rst_n = 1'b0;
    bank_valid = {BANKS{1'b0}};
    side_valid = 2'b00;
    rd_valid = 1'b0;
    set_release = 1'b0;
    set_release_id = 1'b0;
    read_state = READ_IDLE;
    read_gap_percent = 20;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    watchdog_limit = (scenario == "clamp") ? 2500000 + 4 * (BIN_MAX / WEIGHT_MAX) : 200000;
    $display("csw_bins unit test %s, %0d banks of %0d bins, %0d words a beat", scenario, BANKS,
             BANK_BINS, WORDS_PER_BEAT);

    apply_reset(5);
    build_jobs();

    if (scenario == "reset") begin
      // reset in mid-traffic, then a full run on fresh jobs
      repeat (BANK_BINS + 600 + ($urandom % 400)) @(posedge clk);
      if (entries_accepted == 0) fail("no traffic before the reset");
      apply_reset(3);
      build_jobs();
    end

    while ((jobs.size() > 0 || readout_jobs.size() > 0) && cycle < watchdog_limit) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    if (cycle >= watchdog_limit) fail("watchdog: jobs did not finish");
    if (expected.size() != 0) fail("readout requests left without data");
    if (scenario == "random" && overlap_cycles == 0) fail("readout never met accumulation");
    $display("%0d cycles, %0d bank entries, %0d entries beside a readout", cycle, entries_accepted,
             overlap_cycles);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
