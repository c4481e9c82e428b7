`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter CYCLES = 100000;

  localparam WATCHDOG_CYCLES = CYCLES + 1000;
  localparam [2:0] R_DRAIN_WALK = 3'd4;
  localparam [2:0] R_DRAIN_COUNT = 3'd5;

  logic       clk = 1'b0;
  logic       rst_n;
  logic       job_push;
  logic       job_empty;
  logic [1:0] job_format;
  logic [5:0] job_offset;
  logic [6:0] job_stride;
  logic [3:0] job_width;
  logic [1:0] job_height;
  logic       ar_ready_free;
  logic       r_valid_free;
  logic       r_error_free;
  logic       grp_ready;
  wire        job_ready;

  always #1 clk = !clk;

  // A deeper memory queue lets more bursts wait than in the proof.
  csw_fetch_formal #(
      .BURSTS(8),
      .CHECK_STRICT(1)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_format(job_format),
      .job_offset(job_offset),
      .job_stride(job_stride),
      .job_width(job_width),
      .job_height(job_height),
      .ar_ready_free(ar_ready_free),
      .r_valid_free(r_valid_free),
      .r_error_free(r_error_free),
      .grp_ready(grp_ready),
      .job_ready(job_ready)
  );

  // RATES
  int push_percent;
  int ar_percent;
  int r_percent;
  int error_permille;
  int grp_percent;

  task automatic pick_rates();
    push_percent = $urandom_range(5, 100);
    ar_percent = $urandom_range(10, 100);
    r_percent = $urandom_range(10, 100);
    error_permille = $urandom_range(0, 60);
    grp_percent = $urandom_range(10, 100);
  endtask

  task automatic drive();
    job_push = rst_n && job_ready && ($urandom_range(99) < push_percent);
    job_empty = ($urandom_range(9) == 0);
    job_format = 2'($urandom);
    job_offset = 6'($urandom);
    job_stride = 7'($urandom);
    job_width = 4'($urandom_range(1, 15));
    job_height = 2'($urandom_range(1, 3));
    ar_ready_free = ($urandom_range(99) < ar_percent);
    r_valid_free = ($urandom_range(99) < r_percent);
    r_error_free = ($urandom_range(999) < error_permille);
    grp_ready = ($urandom_range(99) < grp_percent);
  endtask

  // EVENTS SEEN
  int markers;
  int error_markers;
  int drain_walk_beats;
  int drain_count_beats;

  always @(posedge clk) begin
    if (rst_n && u_harness.marker_fire) begin
      markers <= markers + 1;
      if (u_harness.grp_read_error) begin
        error_markers <= error_markers + 1;
      end
    end
    if (rst_n && u_harness.r_fire && u_harness.dut.r_state_reg == R_DRAIN_WALK) begin
      drain_walk_beats <= drain_walk_beats + 1;
    end
    if (rst_n && u_harness.r_fire && u_harness.dut.r_state_reg == R_DRAIN_COUNT) begin
      drain_count_beats <= drain_count_beats + 1;
    end
  end

  int cycle;

  initial begin
    markers = 0;
    error_markers = 0;
    drain_walk_beats = 0;
    drain_count_beats = 0;
    rst_n = 1'b0;
    pick_rates();
    drive();
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        pick_rates();
      end
      rst_n = (cycle >= 3) && (cycle != CYCLES / 2);
      drive();
    end
    @(negedge clk);
    $display("%0d markers, %0d with a read error, %0d beats dropped by walk, %0d by count",
             markers, error_markers, drain_walk_beats, drain_count_beats);
    if (u_harness.failures == 0 && markers > 2000 && error_markers > 100 &&
        drain_walk_beats > 500 && drain_count_beats > 10) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $error("%0d property failures", u_harness.failures);
      $display("CSW_TEST_RESULT FAIL");
    end
    $finish;
  end

  // WATCHDOG
  int watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > WATCHDOG_CYCLES) begin
      $display("watchdog: no finish after %0d cycles", watchdog_cycles);
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog");
    end
  end

endmodule
