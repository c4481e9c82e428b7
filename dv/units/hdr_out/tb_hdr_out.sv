`timescale 1ns / 1ps
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module tb;
  // 0 random jobs, 1 rate, 2 reset under traffic, 3 errors and empty jobs, 4 response backlog
  parameter int MODE = 0;
  parameter int JOBS = 60;
  parameter int WATCHDOG_CYCLES = 2000000;

  localparam int LANES = 8;
  localparam int AXI_DATA_WIDTH = 256;

  typedef struct {
    int                       row;
    int                       column;
    bit                       last;
    bit [AXI_DATA_WIDTH-1:0]  words;
  } group_t;

  typedef struct {
    bit [39:0] base;
    bit [23:0] stride;
    int        width;
    int        height;
    int        first;  // index of its first group in the group list
    int        count;  // groups sent, a prefix of the frame after a read error
    bit        read_error;
    int        ghost, clipped, motion;
    int        bursts;  // bursts the job must write
    int        bursts_done;  // write responses taken
    bit        write_error;
  } job_t;

  typedef struct {
    bit [39:0] addr;
    int        len;  // beats less one
    int        job;
    int        first;  // group of its first beat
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
  logic [39:0] job_out_base = '0;
  logic [23:0] job_out_stride = '0;
  wire job_ready;
  logic res_valid = 1'b0;
  wire res_ready;
  logic res_marker = 1'b0;
  logic res_read_error = 1'b0;
  logic [LANES*32-1:0] res_words = '0;
  logic [11:0] res_row = '0;
  logic [11:0] res_column = '0;
  logic res_last = 1'b0;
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
  wire [24:0] retire_ghost;
  wire [24:0] retire_clipped;
  wire [24:0] retire_motion;

  csw_hdr_out #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_out_base(job_out_base),
      .job_out_stride(job_out_stride),
      .job_ready(job_ready),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_marker(res_marker),
      .res_read_error(res_read_error),
      .res_words(res_words),
      .res_row(res_row),
      .res_column(res_column),
      .res_last(res_last),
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
      .retire_ghost(retire_ghost),
      .retire_clipped(retire_clipped),
      .retire_motion(retire_motion)
  );

  always #1 clk = ~clk;

  // TEST STATE
  job_t jobs[$];
  group_t groups[$];
  burst_t expected[$];  // bursts of every job in issue order
  burst_t aw_seen[$];  // address handshakes not yet matched with their data
  bit [AXI_DATA_WIDTH-1:0] w_beats[$];
  bit w_lasts[$];
  response_t responses[$];
  longint cycle = 0;
  int errors = 0;
  int contexts_pushed = 0;
  int items_taken = 0;  // groups and markers taken by the DUT
  int retired = 0;
  int aw_count = 0;
  int b_count = 0;
  int outstanding_max = 0;
  int beats_total = 0;
  int awvalid_bursts = 0;  // bursts whose address has been valid
  int wvalid_bursts = 0;  // bursts whose first beat has been valid
  bit w_in_burst = 1'b0;
  bit reset_pending = 1'b0;
  bit push_now = 1'b0;  // push at the next chance whatever the random gap
  bit push_after_marker = 1'b0;  // push each job only after the marker of the one before
  int markers_taken = 0;
  longint marker_cycle = 0;
  int push_delay = 0;
  int error_percent = 5;
  int awready_percent = 70;
  int wready_percent = 70;
  int bvalid_percent = 70;
  int res_valid_percent = 80;
  int push_percent = 60;
  int latency_min = 1;
  int latency_max = 40;
  int max_width = 640;
  int max_height = 5;
  longint first_beat_time = -1;
  longint last_beat_time = -1;
  longint stall_cycles = 0;  // a group offered and refused while the memory is always ready

  task automatic fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endtask

  // REFERENCE MODEL
  function automatic bit [31:0] random_word();
    bit [31:0] word = $urandom;
    case ($urandom % 4)
      0: word[31:28] = 4'd15;
      1: word[27:24] = 4'd0;
      default: ;
    endcase
    return word;
  endfunction

  function automatic bit [39:0] group_addr(input job_t job, input group_t g);
    return job.base + 40'(longint'(g.row) * longint'(job.stride)) + 40'(4 * g.column);
  endfunction

  // Bursts follow the 64-pixel blocks of each row and end early only where
  // the prefix ends.
  task automatic add_job(input int width, input int height, input int count, input bit read_error);
    job_t job;
    int j = jobs.size();
    int open = 0;
    burst_t b;
    job = '{default: 0};
    job.base = {8'($urandom), 24'($urandom), 8'd0};
    job.stride = 24'(((4 * width + 255) / 256 + $urandom % 3) * 256);
    job.width = width;
    job.height = height;
    job.first = groups.size();
    job.count = count;
    job.read_error = read_error;
    for (int k = 0; k < count; k++) begin
      group_t g;
      g.row = k / (width / 8);
      g.column = 8 * (k % (width / 8));
      g.last = (g.column == width - 8);
      for (int l = 0; l < LANES; l++) begin
        bit [31:0] word = random_word();
        g.words[32*l+:32] = word;
        if (word[26:24] != 0) job.ghost++;
        if (word[27]) job.clipped++;
        if (word[31:28] == 4'd15) job.motion++;
      end
      groups.push_back(g);
      if (!open) begin
        b.addr = group_addr(job, g);
        b.len = -1;
        b.job = j;
        b.first = job.first + k;
        open = 1;
      end
      b.len++;
      if (g.last || g.column % 64 == 56 || k == count - 1) begin
        expected.push_back(b);
        job.bursts++;
        open = 0;
      end
    end
    jobs.push_back(job);
  endtask

  task automatic add_random_job(input int empty_percent, input int cut_percent);
    int width = 16 * (1 + $urandom % (max_width / 16));
    int height = 1 + $urandom % max_height;
    int total = width / 8 * height;
    if (($urandom % 100) < empty_percent) add_job(width, height, 0, $urandom % 2);
    else if (($urandom % 100) < cut_percent) add_job(width, height, 1 + $urandom % total, 1'b1);
    else add_job(width, height, total, 1'b0);
  endtask

  // CONTEXTS AND GROUPS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && job_push && job_ready) contexts_pushed <= contexts_pushed + 1;
    if (rst_n && res_valid && res_ready) items_taken <= items_taken + 1;
    if (rst_n && res_valid && res_ready && res_marker) begin
      markers_taken <= markers_taken + 1;
      marker_cycle  <= cycle;
    end
    if (rst_n && res_valid && !res_ready && !res_marker && MODE == 1 && first_beat_time >= 0)
      stall_cycles <= stall_cycles + 1;
  end

  task automatic drive_contexts();
    forever begin
      @(negedge clk);
      if (!reset_pending && contexts_pushed < jobs.size() && job_ready &&
          (push_after_marker ?
           (contexts_pushed == markers_taken && cycle - marker_cycle > push_delay) :
           (push_now || ($urandom % 100) < push_percent))) begin
        push_now = 1'b0;
        push_delay = $urandom % 4;
        job_push = 1'b1;
        job_out_base = jobs[contexts_pushed].base;
        job_out_stride = jobs[contexts_pushed].stride;
      end else begin
        job_push = 1'b0;
        job_out_base = {$urandom, 8'($urandom)};
      end
    end
  endtask

  // The stream is every job's groups, each job closed by its marker
  int item_job = 0;
  int item_offset = 0;  // items of the jobs before item_job
  task automatic stream_item(input int index, output int j, output int k);
    while (item_job < jobs.size() && index - item_offset > jobs[item_job].count) begin
      item_offset += jobs[item_job].count + 1;
      item_job++;
    end
    j = item_job;
    k = index - item_offset;  // k == count means the marker
  endtask

  int sent_index = -1;
  bit offer_first = 1'b0;  // offer at the first chance whatever the random gap
  task automatic drive_groups();
    int j, k;
    forever begin
      @(negedge clk);
      if (reset_pending) begin
        res_valid = 1'b0;
        sent_index = -1;
        item_job = 0;
        item_offset = 0;
        continue;
      end
      if (res_valid && sent_index == items_taken) continue;
      stream_item(items_taken, j, k);
      if (j < jobs.size() && j < contexts_pushed &&
          (offer_first || ($urandom % 100) < res_valid_percent)) begin
        offer_first = 1'b0;
        res_valid = 1'b1;
        sent_index = items_taken;
        res_marker = (k == jobs[j].count);
        res_read_error = res_marker && jobs[j].read_error;
        if (res_marker) begin
          res_words = {8{$urandom}};
          res_row = 12'($urandom);
          res_column = 12'($urandom);
          res_last = 1'($urandom);
        end else begin
          group_t g = groups[jobs[j].first+k];
          res_words = g.words;
          res_row = 12'(g.row);
          res_column = 12'(g.column);
          res_last = g.last;
        end
      end else begin
        res_valid = 1'b0;
        res_marker = 1'($urandom);
      end
    end
  endtask

  // MEMORY SLAVE
  always @(negedge clk) begin
    m_axi_awready = !reset_pending && (($urandom % 100) < awready_percent);
    m_axi_wready = !reset_pending && (($urandom % 100) < wready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_in_burst <= 1'b0;
    end else begin
      if (m_axi_wvalid && !w_in_burst) begin
        if (awvalid_bursts + (m_axi_awvalid ? 1 : 0) <= wvalid_bursts)
          fail("first beat of a burst valid before its address");
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01 || m_axi_awlock || m_axi_awcache != 4'b0011 ||
            m_axi_awprot != 0 || m_axi_awqos != 0 || m_axi_awid != 0)
          fail("burst fields");
        if ((longint'(m_axi_awaddr[7:0]) + 32 * (longint'(m_axi_awlen) + 1)) > 256)
          fail($sformatf("burst at %h of %0d beats crosses 256 bytes", m_axi_awaddr, m_axi_awlen + 1));
        if (aw_count >= expected.size()) begin
          fail($sformatf("burst at %h beyond every expected burst", m_axi_awaddr));
          b = '{addr: m_axi_awaddr, len: m_axi_awlen, job: 0, first: -1};
        end else begin
          b = expected[aw_count];
          if (m_axi_awaddr != b.addr || m_axi_awlen != 8'(b.len))
            fail($sformatf("burst %0d of job %0d at %h of %0d beats, expected %h of %0d", aw_count,
                           b.job, m_axi_awaddr, m_axi_awlen + 1, b.addr, b.len + 1));
        end
        aw_seen.push_back(b);
        aw_count <= aw_count + 1;
        awvalid_bursts <= awvalid_bursts + 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != '1) fail("write strobes");
        if (first_beat_time < 0) first_beat_time = cycle;
        last_beat_time = cycle;
        beats_total++;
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
      for (int beat = 0; beat <= b.len; beat++) begin
        bit [AXI_DATA_WIDTH-1:0] data = w_beats.pop_front();
        bit last = w_lasts.pop_front();
        if (last != (beat == b.len)) fail($sformatf("wlast on beat %0d of %0d", beat, b.len + 1));
        if (b.first >= 0 && data !== groups[b.first+beat].words)
          fail($sformatf("job %0d beat %0d of the burst at %h: %h, expected %h", b.job, beat, b.addr,
                         data, groups[b.first+beat].words));
      end
      responses.push_back('{job: b.job, error: (($urandom % 100) < error_percent),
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
      b_count <= b_count + 1;
    end
    if (aw_count - b_count > outstanding_max) outstanding_max = aw_count - b_count;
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

  // RETIREMENT CHECK
  always @(posedge clk) begin
    if (rst_n && retire_valid) begin
      if (retired >= jobs.size()) begin
        fail("retirement of a job never pushed");
      end else begin
        job_t job;
        job = jobs[retired];
        if (retire_ghost != 25'(job.ghost) || retire_clipped != 25'(job.clipped) ||
            retire_motion != 25'(job.motion) || retire_read_error != job.read_error)
          fail($sformatf(
               "job %0d retired with ghost %0d clipped %0d motion %0d read error %b, expected %0d %0d %0d %b",
               retired, retire_ghost, retire_clipped, retire_motion, retire_read_error, job.ghost,
               job.clipped, job.motion, job.read_error));
        if (job.bursts_done != job.bursts)
          fail($sformatf("job %0d retired with %0d of %0d write responses", retired, job.bursts_done,
                         job.bursts));
        if (retire_write_error != job.write_error)
          fail($sformatf("job %0d write error flag %b, expected %b", retired, retire_write_error,
                         job.write_error));
      end
      retired <= retired + 1;
    end
  end

  // RESET
  task automatic reset_now();
    @(negedge clk);
    reset_pending = 1'b1;
    rst_n = 1'b0;
    repeat (1 + $urandom % 5) @(negedge clk);
    if (job_ready || res_ready || m_axi_awvalid || m_axi_wvalid || m_axi_bready || retire_valid)
      fail("a valid or ready output high in reset");
    jobs.delete();
    groups.delete();
    expected.delete();
    aw_seen.delete();
    w_beats.delete();
    w_lasts.delete();
    responses.delete();
    contexts_pushed = 0;
    items_taken = 0;
    retired = 0;
    aw_count = 0;
    b_count = 0;
    awvalid_bursts = 0;
    wvalid_bursts = 0;
    add_random_job(0, 20);
    // The first edge that samples rst_n high takes a push, and the first
    // group is offered one cycle later.
    @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    reset_pending = 1'b0;
    push_now = 1'b1;
    offer_first = 1'b1;
    job_push = 1'b1;
    job_out_base = jobs[0].base;
    job_out_stride = jobs[0].stride;
    #0.1;
    if (!job_ready || !res_ready) fail("job_ready or res_ready low in the first cycle after reset");
  endtask

  task automatic wait_done();
    while (retired < jobs.size() && cycle < WATCHDOG_CYCLES) @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES) fail($sformatf("watchdog: %0d of %0d jobs retired", retired, jobs.size()));
    repeat (10) @(posedge clk);
    if (responses.size() != 0 || aw_seen.size() != 0 || w_beats.size() != 0)
      fail("write traffic left after the last retirement");
    if (aw_count != expected.size())
      fail($sformatf("%0d bursts written, expected %0d", aw_count, expected.size()));
  endtask

  initial begin
    fork
      drive_contexts();
      drive_groups();
    join_none
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (MODE)
      0: begin
        // The narrowest frame, a full-width row, a prefix of one group, an
        // empty job between good ones, short row ends, a prefix cut mid-burst
        add_job(16, 1, 2, 1'b0);
        add_job(4096, 1, 512, 1'b0);
        add_job(64, 3, 1, 1'b1);
        add_job(128, 2, 0, 1'b0);
        add_job(80, 2, 20, 1'b0);
        add_job(160, 2, 25, 1'b1);
        for (int j = 0; j < JOBS; j++) add_random_job(10, 20);
        wait_done();
      end
      1: begin
        // Memory always ready, a group offered every cycle, 120 cycles of
        // write latency
        awready_percent = 100;
        wready_percent = 100;
        bvalid_percent = 100;
        res_valid_percent = 100;
        push_percent = 100;
        error_percent = 0;
        latency_min = 120;
        latency_max = 1;
        for (int j = 0; j < 4; j++) add_job(1024, 8, 1024, 1'b0);
        wait_done();
        $display("CSW_MEASURE hdr-out beats %0d cycles %0d beats_per_cycle %0.3f refused_groups %0d",
                 beats_total, last_beat_time - first_beat_time + 1,
                 real'(beats_total) / real'(last_beat_time - first_beat_time + 1), stall_cycles);
        if (real'(beats_total) / real'(last_beat_time - first_beat_time + 1) < 0.99)
          fail("below one beat a cycle");
      end
      2: begin
        for (int round = 0; round < 6; round++) begin
          for (int j = 0; j < JOBS / 6; j++) add_random_job(10, 20);
          repeat (100 + $urandom % 1500) @(posedge clk);
          reset_now();
        end
        for (int j = 0; j < JOBS / 6; j++) add_random_job(10, 20);
        wait_done();
      end
      4: begin
        // Write responses held back behind full-rate groups, so that 32
        // bursts are outstanding and the queue refuses more
        awready_percent = 100;
        wready_percent = 100;
        res_valid_percent = 100;
        latency_min = 500;
        latency_max = 100;
        for (int j = 0; j < JOBS; j++) add_random_job(5, 10);
        wait_done();
        $display("CSW_MEASURE hdr-out most bursts outstanding %0d", outstanding_max);
        if (outstanding_max != 32)
          fail($sformatf("at most %0d bursts outstanding, expected the limit of 32", outstanding_max));
      end
      5: begin
        // Each job pushed 1 to 4 cycles after the previous marker was taken
        // at the port, with groups always offered and the memory always
        // ready. One of the four delays pushes in the cycle in which the
        // marker leaves the skid buffer and frees the job context.
        awready_percent = 100;
        wready_percent = 100;
        bvalid_percent = 100;
        res_valid_percent = 100;
        push_after_marker = 1'b1;
        for (int j = 0; j < JOBS; j++) add_random_job(10, 20);
        wait_done();
      end
      default: begin
        // Write errors on a third of the bursts, short and cut jobs, empty
        // jobs between good ones
        error_percent = 30;
        max_width = 160;
        max_height = 3;
        for (int j = 0; j < JOBS; j++) begin
          add_random_job(0, 40);
          if (($urandom % 3) == 0) add_job(16 * (1 + $urandom % 8), 1, 0, $urandom % 2);
        end
        wait_done();
      end
    endcase
    $display("jobs %0d bursts %0d beats %0d", retired, aw_count, beats_total);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
