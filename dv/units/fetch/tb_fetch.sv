`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;
  parameter int LANES = 16;
  parameter int AXI_DATA_WIDTH = 256;
  parameter int MODE = 0;  // 0 random jobs, 1 throughput, 2 read errors, 3 held groups, 4 reset,
                           // 5 wide rows
  parameter int JOBS = 80;
  parameter int WATCHDOG_CYCLES = 2000000;

  localparam int BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam int MAX_JOBS = 256;
  localparam int THROUGHPUT_LATENCY = 120;

  // DESCRIPTORS AND EXPECTED TRAFFIC
  typedef struct {
    bit        empty;
    bit [1:0]  format;
    bit [39:0] base;
    bit [23:0] stride;
    int        width;
    int        height;
    int        error_beat;  // -1 for none
  } job_t;

  typedef struct {
    bit [39:0] addr;
    int        len;
  } burst_t;

  typedef struct {
    bit                 marker;
    bit                 read_error;
    int                 row;
    int                 column;
    bit [LANES-1:0]     lane_valid;
    bit [LANES*16-1:0]  pixels;
    int                 job;
  } group_t;

  typedef struct {
    int        job;
    bit [39:0] addr;
    int        len;
    longint    ready_time;
  } pending_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_push = 1'b0;
  logic job_empty;
  logic [1:0] job_format;
  logic [39:0] job_src_base;
  logic [23:0] job_src_stride;
  logic [15:0] job_width;
  logic [15:0] job_height;
  wire job_ready;
  wire [3:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = 2'b00;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;
  wire grp_valid;
  logic grp_ready = 1'b0;
  wire grp_marker;
  wire grp_read_error;
  wire [LANES*16-1:0] grp_pixels;
  wire [LANES-1:0] grp_lane_valid;
  wire [15:0] grp_row;
  wire [15:0] grp_column;

  csw_fetch #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_format(job_format),
      .job_src_base(job_src_base),
      .job_src_stride(job_src_stride),
      .job_width(job_width),
      .job_height(job_height),
      .job_ready(job_ready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(4'd0),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column)
  );

  always #1 clk = ~clk;

  // TEST STATE
  job_t jobs[MAX_JOBS];
  int job_count = 0;
  burst_t expected_ar[MAX_JOBS][$];
  int ar_index[MAX_JOBS];
  group_t expected_groups[$];
  pending_t pending[$];
  longint ar_present[MAX_JOBS][$];
  bit error_seen[MAX_JOBS];
  longint error_time[MAX_JOBS];
  longint last_beat_time[MAX_JOBS];
  int beats_sent[MAX_JOBS];
  longint cycle = 0;
  int errors = 0;
  int markers_seen = 0;
  int groups_seen = 0;
  int ar_job = 0;
  int accepted_outstanding = 0;
  int max_outstanding = 0;
  bit [31:0] salt;

  // Backpressure knobs, in percent
  int arready_percent = 70;
  int rvalid_percent = 80;
  int grp_ready_percent = 75;
  int latency_min = 1;
  int latency_max = 40;

  // Throughput probes
  longint group_times[$];
  longint first_beat_time = -1;
  longint last_beat_accept_time = -1;
  int pixels_total = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "too many errors");
    end
  endtask

  // MEMORY MODEL
  function automatic bit [7:0] memory_byte(input bit [39:0] address);
    bit [31:0] h;
    h = address[31:0] ^ {24'd0, address[39:32]} ^ salt;
    h = h * 32'h9e3779b1;
    h = h ^ (h >> 15);
    h = h * 32'h85ebca77;
    return h[23:16];
  endfunction

  function automatic int pixel_bytes(input bit [1:0] format);
    return (format == 2'd0) ? 1 : 2;
  endfunction

  function automatic bit [15:0] pixel_value(input bit [1:0] format, input bit [39:0] address);
    bit [15:0] value;
    if (format == 2'd0) return {8'h00, memory_byte(address)};
    value = {memory_byte(address + 40'd1), memory_byte(address)};
    case (format)
      2'd1: value = value & 16'h03ff;
      2'd2: value = value & 16'h0fff;
      default: ;
    endcase
    return value;
  endfunction

  // REFERENCE MODEL
  // Bursts of one job: each row from the beat of its first byte to the beat
  // of its last byte, cut at 256-byte boundaries.
  task automatic build_bursts(input int j, output int total_beats);
    bit [39:0] row, first, last, beat, stop, boundary_last;
    total_beats = 0;
    expected_ar[j].delete();
    if (jobs[j].empty) return;
    for (int y = 0; y < jobs[j].height; y++) begin
      row   = jobs[j].base + 40'(y) * 40'(jobs[j].stride);
      first = row & ~40'(BUS_BYTES - 1);
      last  = (row + 40'(jobs[j].width * pixel_bytes(jobs[j].format)) - 40'd1) & ~40'(BUS_BYTES - 1);
      beat  = first;
      while (1) begin
        boundary_last = (beat & ~40'd255) + 40'd256 - 40'(BUS_BYTES);
        stop = (last < boundary_last) ? last : boundary_last;
        expected_ar[j].push_back('{addr: beat, len: int'((stop - beat) / BUS_BYTES)});
        total_beats += int'((stop - beat) / BUS_BYTES) + 1;
        if (stop == last) break;
        beat = stop + 40'(BUS_BYTES);
      end
    end
  endtask

  // Address of the job's beat with the given index, in walk order
  function automatic bit [39:0] beat_address(input int j, input int index, output int row_index);
    int count = 0;
    bit [39:0] row, first, last;
    row_index = -1;
    for (int y = 0; y < jobs[j].height; y++) begin
      row   = jobs[j].base + 40'(y) * 40'(jobs[j].stride);
      first = row & ~40'(BUS_BYTES - 1);
      last  = (row + 40'(jobs[j].width * pixel_bytes(jobs[j].format)) - 40'd1) & ~40'(BUS_BYTES - 1);
      if (index < count + int'((last - first) / BUS_BYTES) + 1) begin
        row_index = y;
        return first + 40'(index - count) * 40'(BUS_BYTES);
      end
      count += int'((last - first) / BUS_BYTES) + 1;
    end
    return 40'd0;
  endfunction

  task automatic push_row_groups(input int j, input int y, input int count);
    group_t g;
    bit [39:0] row;
    int pb;
    pb  = pixel_bytes(jobs[j].format);
    row = jobs[j].base + 40'(y) * 40'(jobs[j].stride);
    for (int c = 0; c < count; c += LANES) begin
      g = '{default: 0};
      g.job = j;
      g.row = y;
      g.column = c;
      for (int l = 0; l < LANES; l++) begin
        if (c + l < count) begin
          g.lane_valid[l] = 1'b1;
          g.pixels[l*16+:16] = pixel_value(jobs[j].format, row + 40'((c + l) * pb));
        end
      end
      expected_groups.push_back(g);
    end
  endtask

  task automatic build_groups(input int j);
    group_t marker;
    int error_row, counted;
    bit [39:0] error_address, row;
    marker = '{default: 0};
    marker.marker = 1'b1;
    marker.job = j;
    if (!jobs[j].empty) begin
      if (jobs[j].error_beat < 0) begin
        for (int y = 0; y < jobs[j].height; y++) push_row_groups(j, y, jobs[j].width);
      end else begin
        // Pixels whose bytes all came in beats before the failed one
        error_address = beat_address(j, jobs[j].error_beat, error_row);
        for (int y = 0; y < error_row; y++) push_row_groups(j, y, jobs[j].width);
        row = jobs[j].base + 40'(error_row) * 40'(jobs[j].stride);
        counted = (error_address > row) ? int'((error_address - row) / pixel_bytes(jobs[j].format)) : 0;
        if (counted > jobs[j].width) counted = jobs[j].width;
        push_row_groups(j, error_row, counted);
        marker.read_error = 1'b1;
      end
    end
    expected_groups.push_back(marker);
  endtask

  // JOB GENERATION
  task automatic make_random_job(input int j);
    int pb, total, row_bytes, pick;
    job_t job;
    job.empty  = ($urandom_range(0, 99) < 8);
    job.format = 2'($urandom_range(0, 3));
    pb = pixel_bytes(job.format);
    pick = $urandom_range(0, 99);
    if (pick < 40) job.width = $urandom_range(1, 3 * LANES);
    else if (pick < 85) job.width = $urandom_range(1, 300);
    else job.width = $urandom_range(300, 700);
    job.height = ($urandom_range(0, 5) == 0) ? $urandom_range(8, 40) : $urandom_range(1, 5);
    if (MODE == 2) begin
      job.empty  = ($urandom_range(0, 99) < 5);
      job.width  = $urandom_range(LANES, 700);
      job.height = $urandom_range(4, 40);
    end
    job.base = {2'b00, 6'($urandom), 32'($urandom)};
    job.base = job.base & ~40'(pb - 1);
    row_bytes = job.width * pb;
    pick = $urandom_range(0, 99);
    if (pick < 8) job.stride = 0;
    else if (pick < 20) job.stride = 24'($urandom_range(0, row_bytes + 64));
    else if (pick < 35) job.stride = 24'(((row_bytes + BUS_BYTES - 1) / BUS_BYTES) * BUS_BYTES);
    else job.stride = 24'(row_bytes + $urandom_range(0, 1000));
    job.stride = job.stride & ~24'(pb - 1);
    // The first jobs of a random run take every byte offset in the beat for every format
    if (MODE == 0 && j < 4 * BUS_BYTES) begin
      job.empty  = 1'b0;
      job.format = 2'(j / BUS_BYTES);
      pb = pixel_bytes(job.format);
      job.width = $urandom_range(1, 3 * LANES);
      job.base = (job.base & ~40'(BUS_BYTES - 1)) | 40'((j % BUS_BYTES) & ~(pb - 1));
      job.stride = 24'((job.width * pb + $urandom_range(0, 200)) & ~(pb - 1));
    end
    job.error_beat = -1;
    jobs[j] = job;
    build_bursts(j, total);
    if (!job.empty && $urandom_range(0, 99) < ((MODE == 2) ? 60 : 15)) begin
      // Early errors often leave the job's reads half issued
      jobs[j].error_beat = ($urandom_range(0, 1) == 0) ? $urandom_range(0, (total - 1) / 4) :
          $urandom_range(0, total - 1);
    end
    build_groups(j);
  endtask

  // A job without a read error, with its bursts and groups built
  task automatic set_plain_job(input int j, input bit [1:0] format, input int width,
                               input int height, input bit [39:0] base, input bit [23:0] stride);
    int total;
    jobs[j].empty = 1'b0;
    jobs[j].format = format;
    jobs[j].width = width;
    jobs[j].height = height;
    jobs[j].base = base;
    jobs[j].stride = stride;
    jobs[j].error_beat = -1;
    build_bursts(j, total);
    build_groups(j);
  endtask

  task automatic make_throughput_job(input int j);
    set_plain_job(j, 2'd2, 256, 256, 40'h12_3456_0000, 24'd1024);
  endtask

  // Rows of up to 65,535 pixels, whose last byte can lie 2^17 bytes or more past
  // the start of the row's first beat.
  task automatic make_wide_jobs();
    int widths[3], formats[2], offsets[2];
    int pb, first_wrap;
    bit [39:0] base;
    first_wrap = (131074 - (BUS_BYTES - 2)) / 2;
    widths = '{65535, first_wrap, first_wrap - 1};
    formats = '{3, 0};
    job_count = 0;
    foreach (formats[f]) begin
      pb = pixel_bytes(2'(formats[f]));
      offsets = '{0, BUS_BYTES - pb};
      foreach (widths[w]) begin
        foreach (offsets[o]) begin
          base = {2'b00, 6'($urandom), 32'($urandom)} & ~40'(BUS_BYTES - 1);
          set_plain_job(job_count, 2'(formats[f]), widths[w], 2, base | 40'(offsets[o]),
                        24'(widths[w] * pb));
          job_count++;
        end
      end
    end

    // 16-bit row four bytes into its beat, rows 2^17 bytes apart
    set_plain_job(job_count, 2'd3, 65535, 2, 40'h12_3456_0004, 24'h02_0000);
    job_count++;
  endtask

  // RESET IN MID-TRAFFIC
  int reset_job = JOBS / 2;
  bit reset_request = 1'b0;
  bit reset_done = 1'b0;
  int first_job = 0;
  int resets_seen = 0;

  initial begin
    if (MODE == 4) begin
      wait (reset_request);
      repeat ($urandom_range(0, 300)) @(posedge clk);
      $display("reset at cycle %0d with %0d bursts pending and %0d groups expected", cycle,
               pending.size(), expected_groups.size());
      rst_n <= 1'b0;
      repeat ($urandom_range(2, 10)) @(posedge clk);
      rst_n <= 1'b1;
      reset_done = 1'b1;
    end
  end

  // Work in flight at the reset is abandoned with it
  always @(posedge clk) begin
    if (MODE == 4 && reset_request && !rst_n && first_job != reset_job) begin
      group_t kept[$];
      first_job = reset_job;
      markers_seen = reset_job;
      ar_job = reset_job;
      foreach (expected_groups[i]) if (expected_groups[i].job >= reset_job) kept.push_back(expected_groups[i]);
      expected_groups = kept;
      resets_seen++;
    end
  end

  // JOB DRIVER
  int total_unused;
  initial begin
    salt = $urandom;
    if (MODE == 3) begin
      arready_percent = 100;
      rvalid_percent = 100;
      latency_min = THROUGHPUT_LATENCY;
      latency_max = THROUGHPUT_LATENCY;
      job_count = 1;
      make_throughput_job(0);
      jobs[0].width = 64;
      jobs[0].height = 64;
      jobs[0].stride = 24'd128;
      expected_groups.delete();
      build_bursts(0, total_unused);
      build_groups(0);
    end else if (MODE == 5) begin
      make_wide_jobs();
    end else if (MODE == 1) begin
      arready_percent = 100;
      rvalid_percent = 100;
      grp_ready_percent = 100;
      latency_min = THROUGHPUT_LATENCY;
      latency_max = THROUGHPUT_LATENCY;
      job_count = 1;
      make_throughput_job(0);
    end else begin
      job_count = JOBS;
      for (int j = 0; j < JOBS; j++) make_random_job(j);
    end
    for (int j = 0; j < MAX_JOBS; j++) begin
      ar_index[j] = 0;
      error_seen[j] = 1'b0;
      error_time[j] = -1;
      last_beat_time[j] = -1;
      beats_sent[j] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int j = 0; j < job_count; j++) begin
      if (MODE == 4 && j == reset_job) begin
        // The first job after the reset is pushed in its first cycle
        reset_request = 1'b1;
        wait (reset_done);
        @(posedge clk);
      end
      // Bursts of back-to-back jobs, with idle gaps now and then
      if (MODE != 1 && j != reset_job && $urandom_range(0, 3) == 0)
        repeat ($urandom_range(1, 200)) @(posedge clk);
      // A push is a one-cycle strobe given only while job_ready is high.
      while (!job_ready) @(posedge clk);
      job_push <= 1'b1;
      job_empty <= jobs[j].empty;
      job_format <= jobs[j].format;
      job_src_base <= jobs[j].base;
      job_src_stride <= jobs[j].stride;
      job_width <= 16'(jobs[j].width);
      job_height <= 16'(jobs[j].height);
      @(posedge clk);
      job_push <= 1'b0;
      @(posedge clk);
    end
  end

  // Random phases of heavy backpressure
  always @(posedge clk) begin
    if ((MODE == 0 || MODE == 2 || MODE == 4) && cycle % 5000 == 0) begin
      arready_percent   = $urandom_range(10, 100);
      rvalid_percent    = $urandom_range(10, 100);
      grp_ready_percent = $urandom_range(5, 100);
      latency_max       = $urandom_range(1, 160);
    end
  end

  // AXI READ SLAVE
  longint ar_rise_time = 0;
  bit ar_waiting = 1'b0;
  int beat_in_burst = 0;
  bit [39:0] r_addr;

  always @(posedge clk) begin
    pending_t p;
    burst_t b;
    int j;
    bit matched;
    cycle++;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      pending.delete();
      beat_in_burst = 0;
      accepted_outstanding = 0;
      ar_waiting = 1'b0;
    end else begin
      // The cycle an address first shows, for the drain-order check
      if (m_axi_arvalid && !ar_waiting) ar_rise_time = cycle;
      ar_waiting = m_axi_arvalid && !m_axi_arready;

      // R handshake
      if (m_axi_rvalid && m_axi_rready) begin
        p = pending[0];
        if (first_beat_time < 0) first_beat_time = cycle;
        last_beat_accept_time = cycle;
        if (m_axi_rresp != 2'b00 && !error_seen[p.job]) begin
          error_seen[p.job] = 1'b1;
          error_time[p.job] = cycle;
        end
        beats_sent[p.job]++;
        last_beat_time[p.job] = cycle;
        beat_in_burst++;
        if (m_axi_rlast) begin
          void'(pending.pop_front());
          beat_in_burst = 0;
          accepted_outstanding--;
        end
      end

      // AR handshake
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arid != 0 || m_axi_arsize != 3'($clog2(BUS_BYTES)) || m_axi_arburst != 2'b01 ||
            m_axi_arlock != 0 || m_axi_arcache != 4'b0011 || m_axi_arprot != 0 || m_axi_arqos != 0)
          fail("AR attribute fields");
        if (int'(m_axi_araddr[7:0]) + (int'(m_axi_arlen) + 1) * BUS_BYTES > 256)
          fail($sformatf("AR %h len %0d crosses a 256-byte boundary", m_axi_araddr, m_axi_arlen));
        if (m_axi_araddr % BUS_BYTES != 0) fail("AR address not bus aligned");
        matched = 1'b0;
        j = ar_job;
        while (!matched && j < job_count) begin
          if (!jobs[j].empty && ar_index[j] < expected_ar[j].size()) begin
            b = expected_ar[j][ar_index[j]];
            if (b.addr == m_axi_araddr && b.len == int'(m_axi_arlen)) begin
              matched = 1'b1;
              break;
            end
          end
          if (jobs[j].empty || ar_index[j] == expected_ar[j].size() || error_seen[j]) j++;
          else break;
        end
        if (!matched) begin
          fail($sformatf("unexpected AR %h len %0d (job %0d burst %0d)", m_axi_araddr, m_axi_arlen,
                         ar_job, ar_index[ar_job]));
        end else begin
          ar_job = j;
          ar_index[j]++;
          ar_present[j].push_back(ar_rise_time);
          p.job = j;
          p.addr = m_axi_araddr;
          p.len = int'(m_axi_arlen);
          p.ready_time = cycle + $urandom_range(latency_min, latency_max);
          if (pending.size() > 0 && pending[$].ready_time > p.ready_time)
            p.ready_time = pending[$].ready_time;
          pending.push_back(p);
          accepted_outstanding++;
          if (accepted_outstanding > max_outstanding) max_outstanding = accepted_outstanding;
          if (accepted_outstanding > `CSW_MAX_READ_BURSTS) fail("more than 32 bursts outstanding");
        end
      end

      m_axi_arready <= ($urandom_range(0, 99) < arready_percent);

      // R drive
      if (!m_axi_rvalid || m_axi_rready) begin
        if (pending.size() > 0 && pending[0].ready_time <= cycle &&
            $urandom_range(0, 99) < rvalid_percent) begin
          p = pending[0];
          r_addr = p.addr + 40'(beat_in_burst * BUS_BYTES);
          for (int i = 0; i < BUS_BYTES; i++) m_axi_rdata[i*8+:8] <= memory_byte(r_addr + 40'(i));
          m_axi_rlast <= (beat_in_burst == p.len);
          if (jobs[p.job].error_beat >= 0 && beats_sent[p.job] == jobs[p.job].error_beat)
            m_axi_rresp <= 2'b10;
          else if (error_seen[p.job])
            m_axi_rresp <= ($urandom_range(0, 1) == 0) ? 2'b00 : 2'b11;
          else m_axi_rresp <= 2'b00;
          m_axi_rvalid <= 1'b1;
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rdata  <= {AXI_DATA_WIDTH / 32{$urandom}};
        end
      end
    end
  end

  // Error paths seen, for the log
  int drain_count_jobs = 0;
  int drain_walk_jobs = 0;
  always @(posedge clk) begin
    if (rst_n && dut.r_state_reg != $past(dut.r_state_reg)) begin
      if (dut.r_state_reg == 3'd5) drain_count_jobs++;
      if (dut.r_state_reg == 3'd4) drain_walk_jobs++;
    end
  end

  // GROUP MONITOR
  always @(posedge clk) begin
    group_t e;
    if (MODE == 3) grp_ready <= (cycle % 8 == 0);
    else grp_ready <= ($urandom_range(0, 99) < grp_ready_percent);
    if (rst_n && grp_valid && grp_ready) begin
      if (expected_groups.size() == 0) begin
        fail("group with none expected");
      end else begin
        e = expected_groups.pop_front();
        if (grp_marker != e.marker) begin
          fail($sformatf("job %0d marker %0d expected %0d (row %0d column %0d)", e.job, grp_marker,
                         e.marker, e.row, e.column));
        end else if (e.marker) begin
          markers_seen++;
          if (grp_read_error != e.read_error)
            fail($sformatf("job %0d marker read error %0d expected %0d", e.job, grp_read_error,
                           e.read_error));
          if (grp_lane_valid != 0) fail("marker with lanes valid");
        end else begin
          groups_seen++;
          group_times.push_back(cycle);
          if (grp_read_error) fail("read error on a data group");
          if (grp_row != e.row || grp_column != e.column || grp_lane_valid != e.lane_valid)
            fail($sformatf("job %0d group row %0d column %0d lanes %h expected row %0d column %0d lanes %h",
                           e.job, grp_row, grp_column, grp_lane_valid, e.row, e.column,
                           e.lane_valid));
          for (int l = 0; l < LANES; l++) begin
            if (e.lane_valid[l] && grp_pixels[l*16+:16] != e.pixels[l*16+:16])
              fail($sformatf("job %0d row %0d column %0d lane %0d pixel %h expected %h", e.job,
                             e.row, e.column, l, grp_pixels[l*16+:16], e.pixels[l*16+:16]));
          end
          pixels_total += $countones(grp_lane_valid);
        end
      end
    end
  end

  // END OF TEST
  task automatic final_checks();
    real rate, pixel_rate;
    int warm, n;
    longint span;
    if (expected_groups.size() != 0) fail($sformatf("%0d groups missing", expected_groups.size()));
    if (pending.size() != 0) fail("bursts still pending");
    if (MODE == 4 && resets_seen != 1) fail("reset not applied in mid-traffic");
    for (int j = first_job; j < job_count; j++) begin
      if (!jobs[j].empty && jobs[j].error_beat < 0 && ar_index[j] != expected_ar[j].size())
        fail($sformatf("job %0d issued %0d of %0d bursts", j, ar_index[j], expected_ar[j].size()));
      if (jobs[j].error_beat >= 0 && !error_seen[j]) fail($sformatf("job %0d error not sent", j));
      if (error_seen[j]) begin
        // No read of this or a later job may start after the error before the drain
        for (int k = j; k < job_count; k++) begin
          for (int i = 0; i < ar_present[k].size(); i++) begin
            if (ar_present[k][i] > error_time[j] + 1 && (k == j || ar_present[k][i] <= last_beat_time[j]))
              fail($sformatf("job %0d read at cycle %0d after job %0d error at %0d, drained at %0d",
                             k, ar_present[k][i], j, error_time[j], last_beat_time[j]));
          end
        end
      end
    end
    $display("jobs %0d groups %0d markers %0d max outstanding %0d", job_count, groups_seen,
             markers_seen, max_outstanding);
    $display("failed jobs drained by count %0d, by walk %0d", drain_count_jobs, drain_walk_jobs);
    if (MODE == 3) begin
      // Groups still inside the unit when its last beat is taken
      n = 0;
      for (int i = 0; i < group_times.size(); i++) if (group_times[i] > last_beat_accept_time) n++;
      $display("held groups: %0d groups left after the last beat, the last one %0d cycles later", n,
               group_times[group_times.size()-1] - last_beat_accept_time);
      if (n > 2) fail("more than the output register and one group held after the last beat");
    end
    if (MODE == 1) begin
      warm = 256 / LANES;
      n = group_times.size() - warm;
      span = group_times[group_times.size()-1] - group_times[warm] + 1;
      rate = real'(n) / real'(span);
      pixel_rate = real'(pixels_total) / real'(last_beat_accept_time - first_beat_time + 1);
      $display("throughput: %0d groups in %0d cycles after the first row, %0.4f groups a cycle", n,
               span, rate);
      $display("throughput: %0.3f pixels a cycle from first to last beat accepted", pixel_rate);
      if (n != span) fail("group rate below one a cycle after warm-up");
    end
  endtask

  initial begin
    wait (rst_n);
    while ((markers_seen < job_count || pending.size() != 0) && cycle < WATCHDOG_CYCLES)
      @(posedge clk);
    repeat (300) @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES) fail("watchdog: test did not finish");
    final_checks();
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
      $finish;
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
      $finish;
    end
  end

endmodule
