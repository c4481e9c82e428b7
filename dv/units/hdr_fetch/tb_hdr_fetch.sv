`timescale 1ns / 1ps
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module tb_hdr_fetch;
  parameter int TEST = 0;  // see the test table in unit.mk
  parameter int JOBS = 40;
  parameter int WATCHDOG_CYCLES = 300000;
  parameter int READ_LATENCY = 120;  // fixed read latency of the rate test
  parameter int MARKER_LIMIT = 40;  // last read beat to marker in the rows test

  localparam int LANES = 8;
  localparam int EXPOSURES = 4;
  localparam int DATA_WIDTH = 256;
  localparam int SLOTS = 64;
  localparam int BANKS = 8;

  localparam int TEST_MIX = 0;
  localparam int TEST_WIDTHS = 1;
  localparam int TEST_SWITCH = 2;
  localparam int TEST_BAD = 3;
  localparam int TEST_ERROR = 4;
  localparam int TEST_RESET = 5;
  localparam int TEST_FULL = 6;
  localparam int TEST_RATE = 7;
  localparam int TEST_RANDOM = 8;
  localparam int TEST_FAST = 9;
  localparam int TEST_ROWS = 10;
  localparam int TEST_FOLLOW = 11;

  // JOBS AND EXPECTED TRAFFIC
  class job_c;
    int        id;
    bit        bad;
    int        exposures;
    int        format;
    bit        temporal;
    bit        policy;
    int        set;
    int        width;
    int        height;
    bit [39:0] exp_base   [EXPOSURES];
    bit [23:0] raw_stride;
    bit [39:0] prev_base;
    bit [23:0] out_stride;
    bit        error_beat [int];
    bit        alone;  // pushed only when the jobs before have left
  endclass

  class burst_c;
    bit [39:0] addr;
    int        beats;
    int        job;
    int        slice;
    bit        first;  // first burst of its slice
    bit        row_start;  // its slice starts a row
    bit        job_start;  // its slice starts a job
    int        width;  // of its job
    int        pixels;  // pixels of its slice
    bit [ 7:0] error_mask;
    bit        slice_end;  // last burst of its slice
    longint    due;
    bit [39:0] low;  // frame row the burst must stay in
    bit [39:0] high;
  endclass

  class group_c;
    bit                          marker;
    bit                          read_error;
    bit [EXPOSURES*LANES*16-1:0] raw;
    bit [        LANES*24-1:0]   prev;
    int                          row;
    int                          column;
    bit                          first;
    bit                          last;
    int                          exposures;
    bit                          temporal;
    bit                          policy;
    int                          set;
    int                          job;
    int                          slice;
  endclass

  // DUT SIGNALS
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              push_want = 1'b0;
  wire                               job_push;
  logic                              job_bad;
  logic [                       2:0] job_exposures;
  logic [                       2:0] job_format;
  logic                              job_temporal;
  logic                              job_policy;
  logic [                       1:0] job_set;
  logic [                      15:0] job_width;
  logic [                      15:0] job_height;
  logic [            EXPOSURES*40-1:0] job_exp_base;
  logic [                      23:0] job_raw_stride;
  logic [                      39:0] job_prev_base;
  logic [                      23:0] job_out_stride;
  wire                               job_ready;
  wire  [                       3:0] m_axi_arid;
  wire  [                      39:0] m_axi_araddr;
  wire  [                       7:0] m_axi_arlen;
  wire  [                       2:0] m_axi_arsize;
  wire  [                       1:0] m_axi_arburst;
  wire                               m_axi_arlock;
  wire  [                       3:0] m_axi_arcache;
  wire  [                       2:0] m_axi_arprot;
  wire  [                       3:0] m_axi_arqos;
  wire                               m_axi_arvalid;
  logic                              m_axi_arready = 1'b0;
  logic [            DATA_WIDTH-1:0] m_axi_rdata;
  logic [                       1:0] m_axi_rresp;
  logic                              m_axi_rlast;
  logic                              m_axi_rvalid = 1'b0;
  wire                               m_axi_rready;
  wire                               grp_valid;
  logic                              grp_ready = 1'b0;
  wire                               grp_marker;
  wire                               grp_read_error;
  wire  [    EXPOSURES*LANES*16-1:0] grp_raw;
  wire  [              LANES*24-1:0] grp_prev;
  wire  [                      11:0] grp_row;
  wire  [                      11:0] grp_column;
  wire                               grp_first;
  wire                               grp_last;
  wire  [                       2:0] grp_exposures;
  wire                               grp_temporal;
  wire                               grp_policy;
  wire  [                       1:0] grp_set;

  assign job_push = push_want && job_ready;

  csw_hdr_fetch dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_bad(job_bad),
      .job_exposures(job_exposures),
      .job_format(job_format),
      .job_temporal(job_temporal),
      .job_policy(job_policy),
      .job_set(job_set),
      .job_width(job_width),
      .job_height(job_height),
      .job_exp_base(job_exp_base),
      .job_raw_stride(job_raw_stride),
      .job_prev_base(job_prev_base),
      .job_out_stride(job_out_stride),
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
      .grp_raw(grp_raw),
      .grp_prev(grp_prev),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .grp_first(grp_first),
      .grp_last(grp_last),
      .grp_exposures(grp_exposures),
      .grp_temporal(grp_temporal),
      .grp_policy(grp_policy),
      .grp_set(grp_set)
  );

  always #1 clk = !clk;

  // TEST STATE
  longint cycle = 0;
  int     errors = 0;
  job_c   to_push        [$];
  burst_c expected_ar    [$];
  burst_c accepted       [$];
  group_c expected_group [$];
  int     next_job = 0;
  int     next_slice = 0;
  int     r_beat = 0;

  // Memory model settings, changed by the tests
  int     latency_min = 20;
  int     latency_max = 140;
  int     arready_percent = 70;
  int     rgap_percent = 20;
  int     grp_ready_percent = 70;
  int     push_percent = 50;
  bit     hold_groups = 1'b0;
  bit     denoise_ready = 1'b0;  // grp_ready as the denoise unit drives it
  int     marker_limit = 0;  // cycles from a job's last R beat to its marker, 0 for no limit

  // Measurements
  longint last_first_ar = -1;
  int     last_first_width = 0;  // width of the job of that slice
  int     pace_slack_min = 1 << 30;
  int     pace_checked = 0;
  longint slice_landed_cycle [int];
  longint slice_seen_cycle   [int];
  int     landing_latency_min = 1 << 30;
  int     landing_latency_max = 0;
  int     max_used = 0;
  longint job_first_ar       [int];
  longint job_marker_cycle   [int];
  int     job_pixels         [int];
  int     groups_taken = 0;
  longint busy_cycles = 0;
  int     read_error_markers = 0;
  int     max_jobs = 0;
  longint job_first_group    [int];
  longint job_last_group     [int];
  int     job_groups         [int];
  longint job_last_beat      [int];
  int     job_width_of       [int];
  int     hold_cycles = 0;
  int     marker_delay_max = 0;

  task automatic fail(string message);
    $display("CSW_ERROR %s (cycle %0d)", message, cycle);
    errors = errors + 1;
    if (errors > 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endtask

  // MEMORY IMAGE
  // Every halfword of the address space holds a hash of its address.
  function automatic bit [15:0] mem16(bit [39:0] addr);
    bit [63:0] x;
    x = {24'd0, addr[39:1], 1'b0} * 64'h9E3779B97F4A7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    return x[15:0];
  endfunction

  function automatic bit [DATA_WIDTH-1:0] beat_data(bit [39:0] addr);
    bit [DATA_WIDTH-1:0] data;
    for (int k = 0; k < DATA_WIDTH / 16; k++) begin
      data[16*k+:16] = mem16(addr + 40'(2 * k));
    end
    return data;
  endfunction

  function automatic int urange(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // EXPECTED READS AND GROUPS
  function automatic void add_burst(job_c job, bit [39:0] addr, int beats, int slice, bit first,
                                    int pixels, ref int beat_offset, output bit failed,
                                    input bit [39:0] low, input bit [39:0] high);
    burst_c burst = new();
    burst.addr = addr;
    burst.beats = beats;
    burst.job = job.id;
    burst.slice = slice;
    burst.first = first;
    burst.pixels = pixels;
    burst.error_mask = 8'd0;
    burst.slice_end = 1'b0;
    burst.low = low;
    burst.high = high;
    for (int beat = 0; beat < beats; beat++) begin
      if (job.error_beat.exists(beat_offset + beat)) begin
        burst.error_mask[beat] = 1'b1;
      end
    end
    failed = (burst.error_mask != 8'd0);
    beat_offset += beats;
    expected_ar.push_back(burst);
  endfunction

  function automatic bit [15:0] format_mask(int format);
    case (format)
      0: return 16'h03ff;
      1: return 16'h0fff;
      2: return 16'h3fff;
      default: return 16'hffff;
    endcase
  endfunction

  function automatic void expect_job(job_c job);
    int beat_offset = 0;
    bit stopped = 1'b0;
    group_c marker;
    job_pixels[job.id] = job.bad ? 0 : job.width * job.height;
    job_width_of[job.id] = job.width;
    if (!job.bad) begin
      for (int y = 0; y < job.height; y++) begin
        for (int x0 = 0; x0 < job.width; x0 += 128) begin
          int n = (job.width - x0 < 128) ? job.width - x0 : 128;
          int slice = next_slice++;
          bit raw_failed = 1'b0;
          bit prev_failed[2] = '{1'b0, 1'b0};
          bit failed;
          int first_index = expected_ar.size();
          for (int i = 0; i < job.exposures; i++) begin
            bit [39:0] row = job.exp_base[i] + 40'(y) * 40'(job.raw_stride);
            add_burst(job, row + 40'(2 * x0), n / 16, slice, i == 0, n, beat_offset, failed, row,
                      row + 40'(2 * job.width));
            raw_failed |= failed;
          end
          if (job.temporal) begin
            bit [39:0] row = job.prev_base + 40'(y) * 40'(job.out_stride);
            add_burst(job, row + 40'(4 * x0), ((n < 64) ? n : 64) / 8, slice, 1'b0, n, beat_offset,
                      failed, row, row + 40'(4 * job.width));
            prev_failed[0] = failed;
            if (n > 64) begin
              add_burst(job, row + 40'(4 * x0 + 256), (n - 64) / 8, slice, 1'b0, n, beat_offset,
                        failed, row, row + 40'(4 * job.width));
              prev_failed[1] = failed;
            end
          end
          expected_ar[$].slice_end = 1'b1;
          expected_ar[first_index].row_start = (x0 == 0);
          expected_ar[first_index].job_start = (x0 == 0 && y == 0);
          expected_ar[first_index].width = job.width;
          for (int g = 0; g < n / 8 && !stopped; g++) begin
            group_c group;
            if (raw_failed || (job.temporal && prev_failed[g/8])) begin
              stopped = 1'b1;
            end else begin
              group = new();
              group.marker = 1'b0;
              group.read_error = 1'b0;
              group.row = y;
              group.column = x0 + 8 * g;
              group.first = (group.column == 0);
              group.last = (group.column + 8 == job.width);
              group.exposures = job.exposures;
              group.temporal = job.temporal;
              group.policy = job.policy;
              group.set = job.set;
              group.job = job.id;
              group.slice = slice;
              group.raw = '0;
              group.prev = '0;
              for (int l = 0; l < LANES; l++) begin
                int x = group.column + l;
                for (int i = 0; i < job.exposures; i++) begin
                  group.raw[(i*LANES+l)*16+:16] = mem16(
                      job.exp_base[i] + 40'(y) * 40'(job.raw_stride) + 40'(2 * x)
                  ) & format_mask(
                      job.format
                  );
                end
                if (job.temporal) begin
                  bit [39:0] a = job.prev_base + 40'(y) * 40'(job.out_stride) + 40'(4 * x);
                  group.prev[l*24+:24] = {mem16(a + 40'd2), mem16(a)};
                end
              end
              expected_group.push_back(group);
            end
          end
        end
      end
    end
    marker = new();
    marker.marker = 1'b1;
    marker.read_error = stopped;
    marker.raw = '0;
    marker.prev = '0;
    marker.row = 0;
    marker.column = 0;
    marker.first = 1'b0;
    marker.last = 1'b0;
    marker.exposures = job.exposures;
    marker.temporal = job.temporal;
    marker.policy = job.policy;
    marker.set = job.set;
    marker.job = job.id;
    marker.slice = -1;
    expected_group.push_back(marker);
  endfunction

  // JOB MAKERS
  function automatic job_c make_job(int exposures, bit temporal, int width, int height);
    job_c job = new();
    job.id = next_job++;
    job.bad = 1'b0;
    job.exposures = exposures;
    job.format = urange(0, 3);
    job.temporal = temporal;
    job.policy = 1'($urandom);
    job.set = urange(0, 3);
    job.width = width;
    job.height = height;
    for (int i = 0; i < EXPOSURES; i++) begin
      job.exp_base[i] = {8'($urandom), 24'($urandom), 8'h00};
    end
    job.raw_stride = 24'((2 * width + 255) / 256 * 256 + 256 * urange(0, 3));
    job.prev_base = {8'($urandom), 24'($urandom), 8'h00};
    job.out_stride = 24'((4 * width + 255) / 256 * 256 + 256 * urange(0, 3));
    return job;
  endfunction

  function automatic job_c make_bad_job();
    job_c job = make_job(urange(0, 7), 1'($urandom), 16 * urange(0, 8) + urange(0, 15), urange(0, 4));
    job.bad = 1'b1;
    return job;
  endfunction

  function automatic job_c random_job(int max_width, int max_height);
    return make_job(urange(1, 4), 1'($urandom), 16 * urange(1, max_width / 16), urange(1, max_height));
  endfunction

  function automatic int job_beats(job_c job);
    int beats = 0;
    for (int x0 = 0; x0 < job.width; x0 += 128) begin
      int n = (job.width - x0 < 128) ? job.width - x0 : 128;
      beats += job.exposures * n / 16 + (job.temporal ? n / 8 : 0);
    end
    return beats * job.height;
  endfunction

  // JOB PUSH
  always @(posedge clk) begin
    job_c job;
    if (job_push) begin
      job = to_push.pop_front();
      expect_job(job);
    end
    if ((job_push || !push_want) && to_push.size() > 0 && urange(1, 100) <= push_percent &&
        (!to_push[0].alone || expected_group.size() == 0)) begin
      job = to_push[0];
      push_want <= 1'b1;
      job_bad <= job.bad;
      job_exposures <= 3'(job.exposures);
      job_format <= 3'(job.format);
      job_temporal <= job.temporal;
      job_policy <= job.policy;
      job_set <= 2'(job.set);
      job_width <= 16'(job.width);
      job_height <= 16'(job.height);
      for (int i = 0; i < EXPOSURES; i++) begin
        job_exp_base[40*i+:40] <= job.exp_base[i];
      end
      job_raw_stride <= job.raw_stride;
      job_prev_base <= job.prev_base;
      job_out_stride <= job.out_stride;
    end else if (job_push) begin
      push_want <= 1'b0;
    end
  end

  // READ SLAVE
  // Read data returns in order after a random latency, with gaps that do not wait for rready.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_c burst;
        if (expected_ar.size() == 0) begin
          fail($sformatf("read of %h with no read expected", m_axi_araddr));
        end else begin
          burst = expected_ar.pop_front();
          if (m_axi_araddr != burst.addr || m_axi_arlen != 8'(burst.beats - 1)) begin
            fail($sformatf("read %h len %0d, expected %h len %0d (job %0d)", m_axi_araddr,
                           m_axi_arlen + 1, burst.addr, burst.beats, burst.job));
          end
          if (m_axi_araddr < burst.low ||
              m_axi_araddr + 40'(32 * (m_axi_arlen + 1)) > burst.high) begin
            fail($sformatf("read %h outside its frame row", m_axi_araddr));
          end
          burst.due = cycle + longint'(urange(latency_min, latency_max));
          accepted.push_back(burst);
          if (!job_first_ar.exists(burst.job)) begin
            job_first_ar[burst.job] = cycle;
          end
          if (burst.first) begin
            if (last_first_ar >= 0) begin
              int spacing;
              int pace;
              spacing = int'(cycle - last_first_ar);
              pace = burst.pixels / 8 + (burst.row_start ? 1 : 0);
              if (burst.job_start) pace += last_first_width / 8 + 2;
              pace_checked++;
              if (spacing - pace < pace_slack_min) begin
                pace_slack_min = spacing - pace;
              end
              if (spacing < pace) begin
                fail($sformatf("slice of %0d pixels started %0d cycles after the one before, %0d expected",
                               burst.pixels, spacing, pace));
              end
            end
            last_first_ar = cycle;
            last_first_width = burst.width;
          end
        end
      end
      m_axi_arready <= (urange(1, 100) <= arready_percent);

      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          slice_landed_cycle[accepted[0].slice] = cycle;
          job_last_beat[accepted[0].job] = cycle;
          void'(accepted.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (accepted.size() > 0 && accepted[0].due <= cycle && urange(1, 100) > rgap_percent) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= beat_data(accepted[0].addr + 40'(32 * r_beat));
          m_axi_rresp <= accepted[0].error_mask[r_beat] ? 2'b10 : 2'b00;
          m_axi_rlast <= (r_beat == accepted[0].beats - 1);
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rdata <= {DATA_WIDTH{1'bx}};
          m_axi_rlast <= 1'bx;
        end
      end
    end
  end

  // LANDING WRITES
  // Beat k of the n-th burst since reset must land in bank n mod 8 at entry
  // ((n mod 64) div 8) * 8 + k, one cycle after its handshake.
  wire [BANKS-1:0] bank_write;
  wire [BANKS*6-1:0] bank_write_addr;
  wire [BANKS*DATA_WIDTH-1:0] bank_write_data;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_write[bank] = dut.u_ring.g_bank[bank].u_bank.wr_en;
      assign bank_write_addr[bank*6+:6] = dut.u_ring.g_bank[bank].u_bank.wr_addr;
      assign bank_write_data[bank*DATA_WIDTH+:DATA_WIDTH] = dut.u_ring.g_bank[bank].u_bank.wr_data;
    end
  endgenerate

  int burst_count = 0;
  int land_beat = 0;
  bit land_pending = 1'b0;
  int land_bank;
  int land_entry;
  bit [DATA_WIDTH-1:0] land_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      land_pending = 1'b0;
      burst_count = 0;
      land_beat = 0;
    end else begin
      if (land_pending) begin
        if (bank_write != (8'd1 << land_bank)) begin
          fail($sformatf("landing wrote banks %b, expected bank %0d", bank_write, land_bank));
        end else if (bank_write_addr[land_bank*6+:6] != 6'(land_entry) ||
                     bank_write_data[land_bank*DATA_WIDTH+:DATA_WIDTH] != land_data) begin
          fail($sformatf("landing wrote bank %0d entry %0d, expected entry %0d", land_bank,
                         bank_write_addr[land_bank*6+:6], land_entry));
        end
      end else if (bank_write != 8'd0) begin
        fail("landing write with no beat received");
      end
      land_pending = m_axi_rvalid && m_axi_rready;
      if (land_pending) begin
        land_bank = burst_count % 8;
        land_entry = ((burst_count % SLOTS) / 8) * 8 + land_beat;
        land_data = m_axi_rdata;
        if (m_axi_rlast) begin
          burst_count++;
          land_beat = 0;
        end else begin
          land_beat++;
        end
      end
    end
  end

  // GROUP MONITOR
  always @(posedge clk) begin
    int used;
    used = int'(7'(dut.u_ring.alloc_ptr_reg - dut.u_ring.free_ptr_reg));
    if (rst_n && used > max_used) begin
      max_used = used;
    end
    if (rst_n && int'(dut.job_count) > max_jobs) begin
      max_jobs = int'(dut.job_count);
    end
    if (rst_n && (expected_group.size() > 0 || to_push.size() > 0)) begin
      busy_cycles++;
    end
    if (rst_n && grp_valid && expected_group.size() > 0 && !expected_group[0].marker &&
        expected_group[0].column % 128 == 0 && !slice_seen_cycle.exists(expected_group[0].slice)) begin
      int slice;
      slice = expected_group[0].slice;
      slice_seen_cycle[slice] = cycle;
      if (slice_landed_cycle.exists(slice)) begin
        int latency;
        latency = int'(cycle - slice_landed_cycle[slice]);
        if (latency < landing_latency_min) landing_latency_min = latency;
        if (latency > landing_latency_max) landing_latency_max = latency;
      end
    end
    if (rst_n && grp_valid && grp_ready) begin
      group_c group;
      if (expected_group.size() == 0) begin
        fail($sformatf("group at row %0d column %0d with no group expected", grp_row, grp_column));
      end else begin
        group = expected_group.pop_front();
        groups_taken++;
        if (grp_marker != group.marker || grp_read_error != group.read_error) begin
          fail($sformatf("job %0d: marker %0d error %0d, expected marker %0d error %0d at row %0d column %0d",
                         group.job, grp_marker, grp_read_error, group.marker, group.read_error,
                         group.row, group.column));
        end else if (grp_exposures != 3'(group.exposures) || grp_temporal != group.temporal ||
                     grp_policy != group.policy || grp_set != 2'(group.set)) begin
          fail($sformatf("job %0d: context fields differ", group.job));
        end else if (!group.marker && (grp_row != 12'(group.row) || grp_column != 12'(group.column) ||
                                       grp_first != group.first || grp_last != group.last)) begin
          fail($sformatf("job %0d: group at row %0d column %0d, expected row %0d column %0d",
                         group.job, grp_row, grp_column, group.row, group.column));
        end else if (!group.marker && (grp_raw != group.raw || grp_prev != group.prev)) begin
          fail($sformatf("job %0d: pixels differ at row %0d column %0d", group.job, group.row,
                         group.column));
        end
        if (!group.marker) begin
          if (!job_first_group.exists(group.job)) begin
            job_first_group[group.job] = cycle;
            job_groups[group.job] = 0;
          end
          job_last_group[group.job] = cycle;
          job_groups[group.job]++;
        end
        if (group.marker) begin
          job_marker_cycle[group.job] = cycle;
          if (group.read_error) read_error_markers++;
          if (job_last_beat.exists(group.job)) begin
            int marker_delay;
            marker_delay = int'(cycle - job_last_beat[group.job]);
            if (marker_delay > marker_delay_max) marker_delay_max = marker_delay;
            if (marker_limit > 0 && marker_delay > marker_limit) begin
              fail($sformatf("job %0d: marker %0d cycles after the last read beat, limit %0d",
                             group.job, marker_delay, marker_limit));
            end
          end
        end

        // The denoise unit spends a spare cycle after every row but the first, and a drain of
        // NG + 1 cycles after a marker without a read error.
        if (denoise_ready) begin
          if (!group.marker && group.last && group.row > 0) begin
            hold_cycles = 1;
          end else if (group.marker && !group.read_error && job_groups.exists(group.job)) begin
            hold_cycles = job_width_of[group.job] / 8 + 1;
          end
        end
      end
    end
    if (hold_groups) begin
      grp_ready <= 1'b0;
    end else if (hold_cycles > 0) begin
      grp_ready <= 1'b0;
      hold_cycles--;
    end else begin
      grp_ready <= (urange(1, 100) <= grp_ready_percent);
    end
  end

  // RESET
  task automatic reset_all(int cycles);
    rst_n <= 1'b0;
    repeat (1) @(posedge clk);
    expected_ar.delete();
    accepted.delete();
    expected_group.delete();
    r_beat = 0;
    last_first_ar = -1;
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_done();
    while (to_push.size() > 0 || expected_group.size() > 0 || expected_ar.size() > 0 ||
           accepted.size() > 0) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (grp_valid || m_axi_arvalid) begin
      fail("traffic after the last job");
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("CSW_ERROR watchdog: %0d cycles, %0d jobs to push, %0d groups and %0d reads expected",
               cycle, to_push.size(), expected_group.size(), expected_ar.size());
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  end

  // ERROR PLACEMENT
  // A job's read beats are counted in read order; the helpers name the first and last beat
  // of a row and of the frame.
  function automatic int row_beats(job_c job);
    return job_beats(job) / job.height;
  endfunction

  // First beat of the job's burst with the given index
  function automatic int burst_beat(job_c job, int index);
    int beats = 0;
    int count = 0;
    for (int y = 0; y < job.height; y++) begin
      for (int x0 = 0; x0 < job.width; x0 += 128) begin
        int n = (job.width - x0 < 128) ? job.width - x0 : 128;
        for (int i = 0; i < job.exposures; i++) begin
          if (count++ == index) return beats;
          beats += n / 16;
        end
        if (job.temporal) begin
          if (count++ == index) return beats;
          beats += ((n < 64) ? n : 64) / 8;
          if (n > 64) begin
            if (count++ == index) return beats;
            beats += (n - 64) / 8;
          end
        end
      end
    end
    return beats;
  endfunction

  task automatic report_rates();
    foreach (job_marker_cycle[id]) begin
      if (job_first_ar.exists(id) && job_groups.exists(id) && job_pixels[id] > 0) begin
        real rate = real'(job_pixels[id]) / real'(job_marker_cycle[id] - job_first_ar[id]);
        real group_rate = real'(job_groups[id]) /
            real'(job_last_group[id] - job_first_group[id] + 1);
        $display("CSW_MEASURE job %0d pixels_per_cycle %0.2f groups_per_cycle %0.3f marker_delay %0d",
                 id, rate, group_rate, job_marker_cycle[id] - job_last_beat[id]);
      end
    end
  endtask

  // TESTS
  initial begin
    job_c job;
    int choice;
    $display("tb_hdr_fetch TEST=%0d JOBS=%0d", TEST, JOBS);
    case (TEST)
      TEST_MIX: begin
        for (int round = 0; round < JOBS / 8 + 1; round++) begin
          for (int e = 1; e <= 4; e++) begin
            for (int t = 0; t < 2; t++) begin
              to_push.push_back(make_job(e, 1'(t), 16 * urange(1, 40), urange(1, 3)));
            end
          end
        end
      end
      TEST_WIDTHS: begin
        for (int w = 16; w <= 112; w += 16) begin
          for (int t = 0; t < 2; t++) begin
            to_push.push_back(make_job(urange(1, 4), 1'(t), w, urange(1, 3)));
            to_push.push_back(make_job(urange(1, 4), 1'(t), 128 * urange(1, 3) + w, urange(1, 3)));
          end
        end
        to_push.push_back(make_job(1, 1'b1, 16, 20));
        to_push.push_back(make_job(4, 1'b1, 16, 20));
        to_push.push_back(make_job(1, 1'b1, 48, 12));
        to_push.push_back(make_job(4, 1'b1, 48, 12));
        for (int e = 1; e <= 4; e += 3) begin
          to_push.push_back(make_job(e, 1'b1, 1040, 2));
          to_push.push_back(make_job(e, 1'b1, 4000, 1));
        end
      end
      TEST_SWITCH: begin
        for (int round = 0; round < JOBS / 4 + 1; round++) begin
          to_push.push_back(make_job(1, 1'b0, 16 * urange(8, 64), urange(1, 4)));
          to_push.push_back(make_job(4, 1'b1, 16 * urange(1, 64), urange(1, 4)));
          to_push.push_back(make_job(4, 1'b1, 16 * urange(1, 64), urange(1, 4)));
          to_push.push_back(make_job(1, 1'b0, 16 * urange(1, 64), urange(1, 4)));
          if (round % 2 == 1) begin
            to_push.push_back(make_bad_job());
          end
        end
      end
      TEST_BAD: begin
        for (int k = 0; k < JOBS; k++) begin
          choice = urange(0, 2);
          to_push.push_back(choice == 0 ? make_bad_job() : random_job(384, 3));
        end
        to_push.push_back(make_bad_job());
        to_push.push_back(make_bad_job());
      end
      TEST_ERROR: begin
        for (int k = 0; k < JOBS; k++) begin
          job = random_job(512, 4);
          case (k % 6)
            0: job.error_beat[urange(0, job_beats(job) - 1)] = 1'b1;
            1: job.error_beat[0] = 1'b1;
            2: job.error_beat[job_beats(job) - 1] = 1'b1;
            3: job.error_beat[row_beats(job) * urange(0, job.height - 1)] = 1'b1;
            4: job.error_beat[row_beats(job) * urange(1, job.height) - 1] = 1'b1;
            default: begin
              for (int e = 0; e < 3; e++) job.error_beat[urange(0, job_beats(job) - 1)] = 1'b1;
            end
          endcase
          to_push.push_back(job);
          if (k % 5 == 4) to_push.push_back(random_job(256, 2));
        end
      end
      TEST_RESET: begin
        push_percent = 100;
        for (int k = 0; k < JOBS; k++) begin
          to_push.push_back(random_job(512, 4));
        end
      end
      TEST_RANDOM, TEST_FAST: begin
        if (TEST == TEST_FAST) begin
          latency_min = 0;
          latency_max = 3;
          arready_percent = 100;
          rgap_percent = 0;
          grp_ready_percent = 60;
        end
        for (int k = 0; k < JOBS; k++) begin
          choice = urange(0, 11);
          if (choice == 0) begin
            job = make_bad_job();
          end else begin
            job = random_job(640, 4);
            if (choice <= 3) begin
              job.error_beat[urange(0, job_beats(job) - 1)] = 1'b1;
            end
          end
          to_push.push_back(job);
        end
      end
      TEST_FULL: begin
        latency_min = 10;
        latency_max = 60;
        arready_percent = 100;
        rgap_percent = 0;
        hold_groups = 1'b1;
        to_push.push_back(make_job(1, 1'b0, 1024, 10));
        to_push.push_back(make_job(4, 1'b1, 1024, 2));
        to_push.push_back(make_job(2, 1'b1, 112, 30));
      end
      TEST_RATE: begin
        latency_min = READ_LATENCY;
        latency_max = READ_LATENCY;
        arready_percent = 100;
        rgap_percent = 0;
        grp_ready_percent = 100;
        push_percent = 100;
        to_push.push_back(make_job(1, 1'b0, 1024, 32));
        to_push.push_back(make_job(2, 1'b0, 1024, 32));
        to_push.push_back(make_job(3, 1'b1, 1024, 32));
        to_push.push_back(make_job(4, 1'b1, 1024, 32));
      end
      TEST_ROWS: begin
        latency_min = READ_LATENCY;
        latency_max = READ_LATENCY;
        arready_percent = 100;
        rgap_percent = 0;
        grp_ready_percent = 100;
        push_percent = 100;
        denoise_ready = 1'b1;
        marker_limit = MARKER_LIMIT;

        // One at a time
        to_push.push_back(make_job(1, 1'b0, 1024, 96));
        to_push.push_back(make_job(2, 1'b0, 1024, 96));
        to_push.push_back(make_job(2, 1'b0, 256, 96));
        to_push.push_back(make_job(3, 1'b1, 1024, 8));
        to_push.push_back(make_job(1, 1'b0, 16, 200));
        foreach (to_push[k]) to_push[k].alone = 1'b1;

        // Back to back, across changes of width. A job behind one that runs at the read port
        // (E = 3 or 4 with denoise) is left out, because pacing does not remove the backlog
        // that it leaves.
        to_push.push_back(make_job(1, 1'b0, 1024, 48));
        to_push.push_back(make_job(1, 1'b0, 1024, 48));
        to_push.push_back(make_job(2, 1'b0, 1024, 48));
        to_push.push_back(make_job(2, 1'b0, 256, 48));
        to_push.push_back(make_job(1, 1'b0, 1024, 48));
        to_push.push_back(make_job(2, 1'b0, 1024, 48));
        to_push.push_back(make_job(1, 1'b0, 48, 64));
        to_push.push_back(make_job(2, 1'b0, 4000, 8));
        to_push.push_back(make_job(1, 1'b0, 2048, 16));
      end
      TEST_FOLLOW: begin
        // A cut at the first previous-frame burst of row 2, then a clean job behind two cut
        // jobs, in the shapes of the top-level read-error cases
        job = make_job(4, 1'b1, 224, 5);
        job.error_beat[burst_beat(job, 28) + 2] = 1'b1;
        to_push.push_back(job);
        to_push.push_back(random_job(256, 2));
        job = make_job(1, 1'b0, 256, 3);
        job.error_beat[urange(0, job_beats(job) - 1)] = 1'b1;
        to_push.push_back(job);
        job = make_job(4, 1'b1, 224, 5);
        job.error_beat[burst_beat(job, 30) + 2] = 1'b1;
        to_push.push_back(job);
        to_push.push_back(make_job(3, 1'b0, 288, 2));

        // Two cut jobs and a clean one, repeated
        for (int k = 0; k < JOBS; k++) begin
          for (int f = 0; f < 2; f++) begin
            job = random_job(320, 8);
            if (job.height < 2) job.height = 2;
            job.error_beat[urange(0, job_beats(job) - 1)] = 1'b1;
            to_push.push_back(job);
          end
          to_push.push_back(make_job(urange(1, 4), 1'($urandom), 256 + 16 * urange(1, 4), 2));
        end
      end
      default: begin
        fail($sformatf("unknown test %0d", TEST));
      end
    endcase

    reset_all(4);

    case (TEST)
      TEST_RESET: begin
        for (int k = 0; k < 6; k++) begin
          repeat (urange(200, 3000)) @(posedge clk);
          reset_all(urange(1, 3));
          @(posedge clk);
          if (to_push.size() > 0 && !job_push) begin
            fail("no job pushed in the first cycle after reset");
          end
        end
        wait_done();
      end
      TEST_FULL: begin
        repeat (3000) @(posedge clk);
        if (max_used != SLOTS) begin
          fail($sformatf("ring reached %0d slots with groups held", max_used));
        end
        $display("CSW_MEASURE full_ring_slots %0d", max_used);
        hold_groups = 1'b0;
        grp_ready_percent = 100;
        wait_done();
      end
      default: begin
        wait_done();
      end
    endcase

    report_rates();
    $display("CSW_MEASURE groups %0d busy_cycles %0d groups_per_cycle %0.3f", groups_taken,
             busy_cycles, real'(groups_taken) / real'(busy_cycles));
    $display("CSW_MEASURE pace_checked %0d pace_slack_min %0d", pace_checked, pace_slack_min);
    $display("CSW_MEASURE landing_to_group_min %0d landing_to_group_max %0d", landing_latency_min,
             landing_latency_max);
    $display("CSW_MEASURE max_slots_used %0d max_jobs %0d read_error_markers %0d", max_used,
             max_jobs, read_error_markers);
    $display("CSW_MEASURE last_beat_to_marker_max %0d", marker_delay_max);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
    end
    $finish;
  end

endmodule
