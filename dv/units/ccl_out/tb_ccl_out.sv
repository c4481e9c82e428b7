`timescale 1ns / 1ps
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module tb;
  // 0 random jobs, 1 rate, 2 reset under traffic, 3 short jobs, 4 write response backlog
  parameter int MODE = 0;
  parameter int JOBS = 120;
  parameter int WATCHDOG_CYCLES = 2000000;

  localparam int AXI_DATA_WIDTH = 256;
  localparam longint REGION_BYTES = 64'h1_0000;  // each job writes inside its own region

  typedef struct {
    bit [24:0] area;
    bit [11:0] xmin, xmax, ymin, ymax;
    bit [35:0] sum_x, sum_y;
    bit [47:0] sum_x2, sum_y2, sum_xy;
    bit [39:0] sum_value;
  } record_t;

  typedef struct {
    bit [39:0] dst;
    bit [24:0] min_area;
    bit [23:0] capacity;
    bit        read_error;
    bit        label_overflow;
    int        first;  // index of its first record in the record list
    int        count;
    int        found, written, filtered;
    bit        capacity_flag;
    int        bursts_done;  // write responses taken
    int        bursts_issued;  // address handshakes
    bit        write_error;
    bit        retired;
  } job_t;

  typedef struct {
    bit [39:0] addr;
    int        len;
    int        job;
  } burst_t;

  typedef struct {
    int     job;
    bit     error;
    longint time_ready;
  } response_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_push = 1'b0;
  logic [39:0] job_dst_base = '0;
  logic [24:0] job_min_area = '0;
  logic [23:0] job_capacity = '0;
  wire job_ready;
  logic rec_valid = 1'b0;
  wire rec_ready;
  logic rec_marker = 1'b0;
  logic rec_read_error = 1'b0;
  logic rec_label_overflow = 1'b0;
  record_t rec = '{default: 0};
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  wire [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [1:0] m_axi_bresp = 2'b00;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  wire retire_valid;
  wire retire_read_error;
  wire retire_write_error;
  wire retire_label_overflow;
  wire retire_capacity;
  wire [23:0] retire_found;
  wire [23:0] retire_written;
  wire [23:0] retire_filtered;

  csw_ccl_out #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_dst_base(job_dst_base),
      .job_min_area(job_min_area),
      .job_capacity(job_capacity),
      .job_ready(job_ready),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_marker(rec_marker),
      .rec_read_error(rec_read_error),
      .rec_label_overflow(rec_label_overflow),
      .rec_area(rec.area),
      .rec_xmin(rec.xmin),
      .rec_xmax(rec.xmax),
      .rec_ymin(rec.ymin),
      .rec_ymax(rec.ymax),
      .rec_sum_x(rec.sum_x),
      .rec_sum_y(rec.sum_y),
      .rec_sum_x2(rec.sum_x2),
      .rec_sum_y2(rec.sum_y2),
      .rec_sum_xy(rec.sum_xy),
      .rec_sum_value(rec.sum_value),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(4'd0),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_label_overflow(retire_label_overflow),
      .retire_capacity(retire_capacity),
      .retire_found(retire_found),
      .retire_written(retire_written),
      .retire_filtered(retire_filtered)
  );

  always #1 clk = ~clk;

  // TEST STATE
  job_t jobs[$];
  record_t records[$];
  burst_t aw_seen[$];  // address handshakes not yet matched with their data
  bit [AXI_DATA_WIDTH-1:0] w_beats[$];
  bit w_lasts[$];
  response_t responses[$];
  longint cycle = 0;
  int errors = 0;
  int contexts_pushed = 0;
  int records_sent = 0;  // records and markers taken by the DUT
  int retired = 0;
  int bursts_total = 0;
  int bursts_grouped = 0;
  int awvalid_bursts = 0;  // bursts whose address has been valid
  int wvalid_bursts = 0;  // bursts whose first beat has been valid
  bit w_in_burst = 1'b0;
  bit reset_pending = 1'b0;
  bit push_now = 1'b0;  // push at the next chance whatever the random gap
  int error_percent = 5;
  int awready_percent = 70;
  int wready_percent = 70;
  int bvalid_percent = 70;
  int rec_valid_percent = 80;
  int latency_min = 1;
  int latency_max = 30;
  int responses_waiting_max = 0;
  longint first_record_time = -1;
  longint last_retire_time = -1;

  task automatic fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endtask

  // REFERENCE MODEL
  function automatic bit [63:0] record_word(input record_t r, input int w);
    case (w)
      0: return 64'(r.area);
      1: return {4'd0, r.ymax, 4'd0, r.ymin, 4'd0, r.xmax, 4'd0, r.xmin};
      2: return 64'(r.sum_x);
      3: return 64'(r.sum_y);
      4: return 64'(r.sum_x2);
      5: return 64'(r.sum_y2);
      6: return 64'(r.sum_xy);
      default: return 64'(r.sum_value);
    endcase
  endfunction

  function automatic record_t random_record(input int max_area);
    record_t r;
    r.area = 25'($urandom % max_area);
    if (($urandom % 20) == 0) r.area = 25'($urandom);
    r.xmin = 12'($urandom);
    r.xmax = 12'($urandom);
    r.ymin = 12'($urandom);
    r.ymax = 12'($urandom);
    r.sum_x = {4'($urandom), 32'($urandom)};
    r.sum_y = {4'($urandom), 32'($urandom)};
    r.sum_x2 = {16'($urandom), 32'($urandom)};
    r.sum_y2 = {16'($urandom), 32'($urandom)};
    r.sum_xy = {16'($urandom), 32'($urandom)};
    r.sum_value = {8'($urandom), 32'($urandom)};
    return r;
  endfunction

  task automatic add_job(input int count, input int min_area, input int capacity,
                         input int max_area);
    job_t job;
    int kept = 0;
    job = '{default: 0};
    job.dst = 40'(longint'(jobs.size() + 1) * REGION_BYTES + 64 * ($urandom % 64));
    job.min_area = 25'(min_area);
    job.capacity = 24'(capacity);
    job.read_error = ($urandom % 8) == 0;
    job.label_overflow = ($urandom % 8) == 0;
    job.first = records.size();
    job.count = count;
    for (int k = 0; k < count; k++) begin
      record_t r = random_record(max_area);
      records.push_back(r);
      job.found++;
      if (r.area < job.min_area) job.filtered++;
      else begin
        kept++;
        if (kept <= capacity) job.written++;
        else job.capacity_flag = 1'b1;
      end
    end
    jobs.push_back(job);
  endtask

  // Record index of the k-th written record of a job
  function automatic int written_record(input int j, input int k);
    int kept = 0;
    for (int i = 0; i < jobs[j].count; i++) begin
      if (records[jobs[j].first+i].area >= jobs[j].min_area) begin
        if (kept == k) return jobs[j].first + i;
        kept++;
      end
    end
    return -1;
  endfunction

  // CONTEXTS AND RECORDS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && job_push && job_ready) contexts_pushed <= contexts_pushed + 1;
    if (rst_n && rec_valid && rec_ready) records_sent <= records_sent + 1;
  end

  task automatic drive_contexts();
    forever begin
      @(negedge clk);
      if (!reset_pending && contexts_pushed < jobs.size() && job_ready &&
          (push_now || ($urandom % 100) < 60)) begin
        push_now = 1'b0;
        job_push = 1'b1;
        job_dst_base = jobs[contexts_pushed].dst;
        job_min_area = jobs[contexts_pushed].min_area;
        job_capacity = jobs[contexts_pushed].capacity;
      end else begin
        job_push = 1'b0;
      end
    end
  endtask

  // The stream is every job's records, each job closed by its marker
  function automatic void stream_item(input int index, output int j, output int k);
    int at = index;
    j = 0;
    while (j < jobs.size() && at > jobs[j].count) begin
      at -= jobs[j].count + 1;
      j++;
    end
    k = at;  // k == count means the marker
  endfunction

  int stream_length = 0;
  int sent_index = -1;
  task automatic drive_records();
    int j, k;
    forever begin
      @(negedge clk);
      if (reset_pending) begin
        rec_valid = 1'b0;
        sent_index = -1;
        continue;
      end
      if (rec_valid && sent_index == records_sent) continue;
      stream_length = 0;
      foreach (jobs[i]) stream_length += jobs[i].count + 1;
      stream_item(records_sent, j, k);
      if (records_sent < stream_length && j < contexts_pushed &&
          ($urandom % 100) < rec_valid_percent) begin
        if (first_record_time < 0) first_record_time = cycle;
        rec_valid = 1'b1;
        sent_index = records_sent;
        rec_marker = (k == jobs[j].count);
        rec_read_error = rec_marker && jobs[j].read_error;
        rec_label_overflow = rec_marker && jobs[j].label_overflow;
        rec = rec_marker ? random_record(100) : records[jobs[j].first+k];
      end else begin
        rec_valid = 1'b0;
        rec_marker = 1'($urandom);
      end
    end
  endtask

  // MEMORY SLAVE
  int aw_job = 0;  // job of the next address burst, found from its region
  always @(negedge clk) begin
    m_axi_awready = !reset_pending && (($urandom % 100) < awready_percent);
    m_axi_wready = !reset_pending && (($urandom % 100) < wready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_in_burst <= 1'b0;
    end else begin
      // The address of a burst is valid no later than its first beat
      if (m_axi_wvalid && !w_in_burst) begin
        if (awvalid_bursts + (m_axi_awvalid ? 1 : 0) <= wvalid_bursts)
          fail("first beat of a burst valid before its address");
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        int j;
        b.addr = m_axi_awaddr;
        b.len = m_axi_awlen;
        j = int'(longint'(m_axi_awaddr) / REGION_BYTES) - 1;
        b.job = j;
        if (j < 0 || j >= jobs.size()) begin
          fail($sformatf("burst to %h outside every job's region", m_axi_awaddr));
        end else begin
          jobs[j].bursts_issued++;
        end
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awlock || m_axi_awcache != 4'b0011 ||
            m_axi_awprot != 0 || m_axi_awqos != 0 || m_axi_awid != 0)
          fail("burst fields");
        if (m_axi_awlen[0] != 1'b1 || m_axi_awlen > 8'd7) fail($sformatf("burst length %0d", m_axi_awlen));
        if ((longint'(m_axi_awaddr[7:0]) + 32 * (longint'(m_axi_awlen) + 1)) > 256)
          fail($sformatf("burst at %h of %0d beats crosses 256 bytes", m_axi_awaddr, m_axi_awlen + 1));
        aw_seen.push_back(b);
        awvalid_bursts <= awvalid_bursts + 1;
        bursts_total++;
        if (m_axi_awlen > 1) bursts_grouped++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != '1) fail("write strobes");
        w_beats.push_back(m_axi_wdata);
        w_lasts.push_back(m_axi_wlast);
        w_in_burst <= !m_axi_wlast;
        if (!w_in_burst) wvalid_bursts <= wvalid_bursts + 1;
      end
      match_bursts();
    end
  end

  task automatic match_bursts();
    while (aw_seen.size() != 0 && w_beats.size() >= aw_seen[0].len + 1) begin
      burst_t b = aw_seen.pop_front();
      int j = b.job;
      for (int beat = 0; beat <= b.len; beat++) begin
        bit [AXI_DATA_WIDTH-1:0] data = w_beats.pop_front();
        bit last = w_lasts.pop_front();
        longint offset = longint'(b.addr) + 32 * beat - longint'(jobs[j].dst);
        int k = int'(offset / 64);
        int index = written_record(j, k);
        if (last != (beat == b.len)) fail($sformatf("wlast on beat %0d of %0d", beat, b.len + 1));
        if (offset < 0 || k >= jobs[j].written || index < 0) begin
          fail($sformatf("write to %h beyond job %0d's %0d records", b.addr, j, jobs[j].written));
        end else begin
          for (int w = 0; w < 4; w++) begin
            bit [63:0] want = record_word(records[index], 4 * ((offset / 32) % 2) + w);
            if (data[64*w+:64] !== want)
              fail($sformatf("job %0d record %0d word %0d: %h, expected %h", j, k,
                             4 * ((offset / 32) % 2) + w, data[64*w+:64], want));
          end
        end
      end
      responses.push_back('{job: j, error: (($urandom % 100) < error_percent),
                            time_ready: cycle + latency_min + ($urandom % latency_max)});
    end
  endtask

  // Write responses in order, each after its latency
  bit b_taken = 1'b0;
  always @(posedge clk) begin
    if (rst_n && m_axi_bvalid && m_axi_bready) begin
      response_t r;
      r = responses.pop_front();
      jobs[r.job].bursts_done++;
      if (r.error) jobs[r.job].write_error = 1'b1;
      b_taken = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (reset_pending) begin
      m_axi_bvalid = 1'b0;
      b_taken = 1'b0;
    end else if (!m_axi_bvalid || b_taken) begin
      b_taken = 1'b0;
      m_axi_bvalid = 1'b0;
      if (responses.size() != 0 && responses[0].time_ready <= cycle &&
          ($urandom % 100) < bvalid_percent) begin
        m_axi_bvalid = 1'b1;
        m_axi_bresp = responses[0].error ? 2'b10 : 2'b00;
      end
    end
  end

  always @(posedge clk) begin
    if (responses.size() > responses_waiting_max) responses_waiting_max = responses.size();
  end

  // RETIREMENT CHECK
  always @(posedge clk) begin
    if (rst_n && retire_valid) begin
      if (retired >= jobs.size()) begin
        fail("retirement of a job never pushed");
      end else begin
        job_t job;
        job = jobs[retired];
        last_retire_time = cycle;
        if (retire_found != 24'(job.found) || retire_written != 24'(job.written) ||
            retire_filtered != 24'(job.filtered) || retire_capacity != job.capacity_flag ||
            retire_read_error != job.read_error || retire_label_overflow != job.label_overflow)
          fail($sformatf(
               "job %0d retired with found %0d written %0d filtered %0d flags %b%b%b, expected %0d %0d %0d %b%b%b",
               retired, retire_found, retire_written, retire_filtered, retire_capacity,
               retire_read_error, retire_label_overflow, job.found, job.written, job.filtered,
               job.capacity_flag, job.read_error, job.label_overflow));
        // Responses taken at the last negative edge are counted by now
        if (job.bursts_done != job.bursts_issued || job.bursts_issued == 0 && job.written != 0)
          fail($sformatf("job %0d retired with %0d of %0d write responses", retired,
                         job.bursts_done, job.bursts_issued));
        if (retire_write_error != job.write_error)
          fail($sformatf("job %0d write error flag %b, expected %b", retired, retire_write_error,
                         job.write_error));
        jobs[retired].retired = 1'b1;
      end
      retired <= retired + 1;
    end
  end

  // SCENARIOS
  task automatic add_random_jobs(input int count);
    for (int j = 0; j < count; j++) begin
      int n = $urandom % 24;
      int min_area = ($urandom % 3 == 0) ? 0 : $urandom % 40;
      int capacity = ($urandom % 4 == 0) ? $urandom % 6 : 1000;
      if (($urandom % 10) == 0) n = 0;
      add_job(n, min_area, capacity, 60);
    end
  endtask

  task automatic wait_done();
    while (retired < jobs.size() && cycle < WATCHDOG_CYCLES) @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES) fail($sformatf("watchdog: %0d of %0d jobs retired", retired, jobs.size()));
    repeat (10) @(posedge clk);
    if (responses.size() != 0 || aw_seen.size() != 0 || w_beats.size() != 0)
      fail("write traffic left after the last retirement");
  endtask

  initial begin
    fork
      drive_contexts();
      drive_records();
    join_none
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (MODE)
      0: begin
        // Capacity 0, capacity reached, every record filtered, no records
        add_job(10, 0, 0, 50);
        add_job(10, 0, 3, 50);
        add_job(10, 1000, 100, 50);
        add_job(0, 0, 10, 50);
        add_job(16, 0, 100, 50);
        add_random_jobs(JOBS);
        wait_done();
      end
      1: begin
        // Ready memory, one record a cycle offered
        awready_percent = 100;
        wready_percent = 100;
        bvalid_percent = 100;
        rec_valid_percent = 100;
        error_percent = 0;
        latency_max = 1;
        for (int j = 0; j < 8; j++) add_job(64, 0, 1000, 50);
        wait_done();
        $display("CSW_MEASURE ccl-out records %0d cycles %0d records_per_cycle %0.3f", 8 * 64,
                 last_retire_time - first_record_time + 1,
                 real'(8 * 64) / real'(last_retire_time - first_record_time + 1));
      end
      2: begin
        for (int round = 0; round < 5; round++) begin
          add_random_jobs(JOBS / 5);
          repeat (100 + $urandom % 600) @(posedge clk);
          @(negedge clk);
          reset_pending = 1'b1;
          rst_n = 1'b0;
          repeat (1 + $urandom % 5) @(negedge clk);
          jobs.delete();
          records.delete();
          aw_seen.delete();
          w_beats.delete();
          w_lasts.delete();
          responses.delete();
          contexts_pushed = 0;
          records_sent = 0;
          retired = 0;
          awvalid_bursts = 0;
          wvalid_bursts = 0;
          add_random_jobs(1);
          // The first edge that samples rst_n high also takes a push
          @(posedge clk);
          #0.5;
          rst_n = 1'b1;
          reset_pending = 1'b0;
          push_now = 1'b1;
          job_push = 1'b1;
          job_dst_base = jobs[0].dst;
          job_min_area = jobs[0].min_area;
          job_capacity = jobs[0].capacity;
        end
        add_random_jobs(JOBS / 5);
        wait_done();
      end
      4: begin
        // Write responses held back for hundreds of cycles behind spaced records, so
        // that every entry of the 32-entry retirement queue holds a burst and bursts
        // and markers wait for room
        rec_valid_percent = 10;
        latency_min = 600;
        latency_max = 200;
        for (int j = 0; j < JOBS; j++) add_job(48 + $urandom % 32, $urandom % 2 ? 0 : 10, 1000, 50);
        wait_done();
        $display("CSW_MEASURE ccl-out most write responses waiting %0d", responses_waiting_max);
        if (responses_waiting_max < 32)
          fail($sformatf("at most %0d write responses waited, the queue never filled",
                         responses_waiting_max));
      end
      default: begin
        // Many short jobs, most with nothing to write
        for (int j = 0; j < JOBS; j++) add_job($urandom % 3, $urandom % 2 ? 0 : 30, 1000, 40);
        wait_done();
      end
    endcase
    $display("jobs %0d bursts %0d grouped %0d", retired, bursts_total, bursts_grouped);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
