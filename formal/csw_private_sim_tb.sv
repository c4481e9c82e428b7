`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter CYCLES = 20000;

  localparam LANES = 2;
  localparam SHARED_BINS = 16;
  localparam PRIV_BINS = 8;
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam WEIGHT_WIDTH = 2;
  localparam ACCOUNTS = PRIV_BINS + 2;
  localparam WATCHDOG_CYCLES = CYCLES + 1000;

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             job_push;
  logic                             job_private;
  logic [   `CSW_SWEEP_WIDTH-1:0]   job_sweep_period;
  logic                             upd_valid;
  logic                             upd_marker;
  logic                             upd_read_error;
  logic [                LANES-1:0] upd_lane_valid;
  logic [              2*LANES-1:0] upd_side;
  logic [LANES*BIN_INDEX_WIDTH-1:0] upd_bin;
  logic [   LANES*WEIGHT_WIDTH-1:0] upd_weight;
  logic                             acc_ready;
  logic                             watch_start;

  always #1 clk = !clk;

  // HARNESSES, ONE PER WATCHED BIN
  logic [ACCOUNTS-1:0] harness_failed;

  genvar watch;
  generate
    for (watch = 0; watch < ACCOUNTS; watch = watch + 1) begin : g_harness
      csw_private_formal #(
          .LANES(LANES),
          .SHARED_BINS(SHARED_BINS),
          .PRIV_BINS(PRIV_BINS),
          .WEIGHT_WIDTH(WEIGHT_WIDTH)
      ) u_harness (
          .clk(clk),
          .rst_n(rst_n),
          .job_push(job_push),
          .job_private(job_private),
          .job_sweep_period(job_sweep_period),
          .upd_valid(upd_valid),
          .upd_marker(upd_marker),
          .upd_read_error(upd_read_error),
          .upd_lane_valid(upd_lane_valid),
          .upd_side(upd_side),
          .upd_bin(upd_bin),
          .upd_weight(upd_weight),
          .acc_ready(acc_ready),
          .watch_start(watch_start),
          .watch_bin(4'(watch))
      );

      assign harness_failed[watch] = (u_harness.failures != 0);
    end
  endgenerate

  // handshakes of the first harness, every unit gets the same inputs
  wire harness_upd_ready = g_harness[0].u_harness.upd_ready;
  wire harness_job_ready = g_harness[0].u_harness.job_ready;
  wire harness_acc_valid = g_harness[0].u_harness.acc_valid;
  wire harness_acc_marker = g_harness[0].u_harness.acc_marker;

  // HOLD OF THE UPDATE STREAM
  logic upd_hold;

  always @(posedge clk) begin
    upd_hold <= rst_n && upd_valid && !harness_upd_ready;
  end

  // STIMULUS
  task automatic drive_beat(input int ready_percent, input int marker_percent);
    int lane;
    if (!upd_hold) begin
      upd_valid = ($urandom_range(99) < 70);
      upd_marker = ($urandom_range(99) < marker_percent);
      upd_read_error = ($urandom_range(99) < 10);
      for (lane = 0; lane < LANES; lane++) begin
        upd_lane_valid[lane] = ($urandom_range(99) < 80);
        case ($urandom_range(9))
          0: upd_side[2*lane+:2] = 2'b01;
          1: upd_side[2*lane+:2] = 2'b10;
          default: upd_side[2*lane+:2] = 2'b00;
        endcase
        upd_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = BIN_INDEX_WIDTH'($urandom_range(PRIV_BINS - 1));
        upd_weight[lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] = WEIGHT_WIDTH'($urandom_range(3));
      end
    end
    acc_ready = ($urandom_range(99) < ready_percent);
    watch_start = ($urandom_range(99) < 30);
    job_private = $urandom_range(1);
    job_sweep_period = `CSW_SWEEP_WIDTH'($urandom_range(3));
    job_push = harness_job_ready && ($urandom_range(99) < 20);
  endtask

  int cycle;
  int ready_percent;
  int marker_percent;
  int markers_seen;

  always @(posedge clk) begin
    if (harness_acc_valid && acc_ready && harness_acc_marker) begin
      markers_seen <= markers_seen + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    upd_hold = 1'b0;
    markers_seen = 0;
    ready_percent = 60;
    marker_percent = 5;
    drive_beat(ready_percent, marker_percent);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        ready_percent = $urandom_range(10, 100);
        marker_percent = $urandom_range(1, 20);
      end
      rst_n = (cycle >= 3) && ($urandom_range(4999) != 0);
      drive_beat(ready_percent, marker_percent);
    end
    @(negedge clk);
    $display("%0d markers left the unit", markers_seen);
    $display("reached: %0d threshold flushes, %0d crossings in a sweep, %0d sweep races, %0d races closed by the end flush",
             g_harness[0].u_harness.reached_crossing, g_harness[0].u_harness.reached_hot_sweep,
             g_harness[0].u_harness.reached_sweep_race, g_harness[0].u_harness.reached_race_end);
    $display("longest marker wait with the output ready: %0d cycles", g_harness[0].u_harness.longest_wait);
    if (harness_failed == 0 && markers_seen > 0 && g_harness[0].u_harness.reached_race_end > 0 &&
        g_harness[0].u_harness.reached_hot_sweep > 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $error("failing harnesses %b, %0d markers", harness_failed, markers_seen);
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
