`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter CYCLES = 50000;

  localparam LANES = 2;
  localparam SHARED_BINS = 8;
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam WEIGHT_WIDTH = 3;
  localparam WATCHDOG_CYCLES = CYCLES + 1000;

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             job_push;
  logic                             job_private;
  logic                             job_negative;
  logic [                      1:0] job_sweep_period;
  logic                             upd_valid;
  logic                             upd_marker;
  logic                             upd_read_error;
  logic [                LANES-1:0] upd_lane_valid;
  logic [              2*LANES-1:0] upd_side;
  logic [LANES*BIN_INDEX_WIDTH-1:0] upd_bin;
  logic [   LANES*WEIGHT_WIDTH-1:0] upd_weight;

  always #1 clk = !clk;

  // A wider reference holds the sums of long jobs.
  csw_joint_formal #(
      .REFERENCE_WIDTH(16)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_private(job_private),
      .job_negative(job_negative),
      .job_sweep_period(job_sweep_period),
      .upd_valid(upd_valid),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight)
  );

  // RATES AND JOB SHAPE
  int push_percent;
  int beat_percent;
  int small_percent;
  int bin_top;
  int beats_left;
  logic upd_taken;

  task automatic pick_rates();
    push_percent = $urandom_range(5, 100);
    beat_percent = $urandom_range(10, 100);
    small_percent = $urandom_range(0, 100);
    bin_top = $urandom_range(0, SHARED_BINS - 1);
  endtask

  function automatic logic [WEIGHT_WIDTH-1:0] job_weight(logic negative);
    int magnitude;
    magnitude = ($urandom_range(99) < small_percent) ? $urandom_range(1) : $urandom_range(3);
    if (negative) begin
      magnitude = ($urandom_range(3) == 0) ? 4 : magnitude;
      job_weight = WEIGHT_WIDTH'(-magnitude);
    end else begin
      job_weight = WEIGHT_WIDTH'(magnitude);
    end
  endfunction

  task automatic new_beat();
    int lane;
    logic negative;
    negative = u_harness.set_negative_reg[u_harness.upd_set_reg];
    upd_valid = 1'b1;
    upd_marker = (beats_left == 0);
    upd_read_error = upd_marker && ($urandom_range(7) == 0);
    upd_lane_valid = '0;
    upd_side = '0;
    for (lane = 0; lane < LANES; lane++) begin
      upd_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = BIN_INDEX_WIDTH'($urandom_range(0, bin_top));
      upd_weight[lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] = job_weight(negative);
      if (!upd_marker) begin
        upd_lane_valid[lane] = ($urandom_range(4) != 0);
        case ($urandom_range(9))
          0: upd_side[2*lane+:2] = 2'b01;
          1: upd_side[2*lane+:2] = 2'b10;
          default: upd_side[2*lane+:2] = 2'b00;
        endcase
      end
    end
  endtask

  task automatic drive();
    job_push = rst_n && u_harness.job_ready && u_harness.private_init_done &&
        u_harness.bins_init_done && !u_harness.set_busy_reg[u_harness.dispatch_set_reg] &&
        ($urandom_range(99) < push_percent);
    job_private = ($urandom_range(2) != 0);
    job_negative = $urandom_range(1);
    job_sweep_period = 2'($urandom);
    if (!rst_n) begin
      upd_valid = 1'b0;
      return;
    end
    if (upd_valid && !upd_taken) begin
      return;
    end
    if (upd_valid && upd_taken && upd_marker) begin
      beats_left = $urandom_range(0, 60);
    end else if (upd_valid && upd_taken) begin
      beats_left--;
    end
    upd_valid = 1'b0;
    if (u_harness.open_jobs_reg != 0 && $urandom_range(99) < beat_percent) begin
      new_beat();
    end
  endtask

  always @(posedge clk) begin
    upd_taken <= u_harness.upd_fire;
  end

  // EVENTS SEEN
  int drains;
  int clamped_drains;
  int private_drains;
  int threshold_flushes;

  always @(posedge clk) begin
    if (rst_n && u_harness.drain_rise != 2'b00) begin
      drains <= drains + 1;
      if ((u_harness.drain_rise & u_harness.set_overflow) != 2'b00) begin
        clamped_drains <= clamped_drains + 1;
      end
      if ((u_harness.drain_rise & u_harness.set_private_reg) != 2'b00) begin
        private_drains <= private_drains + 1;
      end
    end
    if (rst_n && u_harness.threshold_flush) begin
      threshold_flushes <= threshold_flushes + 1;
    end
  end

  int cycle;

  initial begin
    drains = 0;
    clamped_drains = 0;
    private_drains = 0;
    threshold_flushes = 0;
    upd_valid = 1'b0;
    upd_marker = 1'b0;
    upd_read_error = 1'b0;
    upd_lane_valid = '0;
    upd_side = '0;
    upd_bin = '0;
    upd_weight = '0;
    beats_left = $urandom_range(0, 60);
    rst_n = 1'b0;
    pick_rates();
    drive();
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        pick_rates();
      end
      rst_n = (cycle >= 3) && (cycle != CYCLES / 2);
      if (!rst_n) begin
        beats_left = $urandom_range(0, 60);
      end
      drive();
    end
    @(negedge clk);
    $display("%0d drains checked, %0d clamped, %0d private, %0d threshold flushes", drains,
             clamped_drains, private_drains, threshold_flushes);
    if (u_harness.failures == 0 && drains > 200 && clamped_drains > 20 &&
        drains - clamped_drains > 20 && private_drains > 50 && threshold_flushes > 100) begin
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
