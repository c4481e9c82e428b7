`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter CYCLES = 20000;

  localparam LANES = 2;
  localparam SHARED_BINS = 8;
  localparam BANKS = 2;
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam UPDATE_WIDTH = `CSW_PRIV_WIDTH + $clog2(LANES);
  localparam ACCOUNTS = SHARED_BINS + 2;
  localparam WATCHES = 2 * ACCOUNTS;
  localparam NARROW_PRIV_WIDTH = 2;
  localparam NARROW_WIDTH = NARROW_PRIV_WIDTH + $clog2(LANES);
  localparam WATCHDOG_CYCLES = CYCLES + 1000;

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             acc_valid;
  logic                             acc_marker;
  logic                             acc_read_error;
  logic [                LANES-1:0] acc_lane_valid;
  logic [              2*LANES-1:0] acc_side;
  logic [LANES*BIN_INDEX_WIDTH-1:0] acc_bin;
  logic [   LANES*UPDATE_WIDTH-1:0] acc_weight;
  logic [   LANES*NARROW_WIDTH-1:0] narrow_weight;
  logic [                BANKS-1:0] bank_ready;
  int                               failures[2*WATCHES];

  always #1 clk = !clk;

  // One harness per watched set and account, all on the same inputs
  genvar watch;
  generate
    for (watch = 0; watch < WATCHES; watch = watch + 1) begin : g_watch
      csw_conflict_formal #(
          .LANES(LANES),
          .SHARED_BINS(SHARED_BINS),
          .BANKS(BANKS)
      ) u_harness (
          .clk(clk),
          .rst_n(rst_n),
          .acc_valid(acc_valid),
          .acc_marker(acc_marker),
          .acc_read_error(acc_read_error),
          .acc_lane_valid(acc_lane_valid),
          .acc_side(acc_side),
          .acc_bin(acc_bin),
          .acc_weight(acc_weight),
          .bank_ready(bank_ready),
          .watch_set(watch / ACCOUNTS),
          .watch_account(4'(watch % ACCOUNTS))
      );

      assign failures[watch] = u_harness.failures;
    end

    // the same at the narrow widths of the proofs
    for (watch = 0; watch < WATCHES; watch = watch + 1) begin : g_narrow
      csw_conflict_formal #(
          .LANES(LANES),
          .SHARED_BINS(SHARED_BINS),
          .BANKS(BANKS),
          .PRIV_WIDTH(NARROW_PRIV_WIDTH)
      ) u_harness (
          .clk(clk),
          .rst_n(rst_n),
          .acc_valid(acc_valid),
          .acc_marker(acc_marker),
          .acc_read_error(acc_read_error),
          .acc_lane_valid(acc_lane_valid),
          .acc_side(acc_side),
          .acc_bin(acc_bin),
          .acc_weight(narrow_weight),
          .bank_ready(bank_ready),
          .watch_set(watch / ACCOUNTS),
          .watch_account(4'(watch % ACCOUNTS))
      );

      assign failures[WATCHES+watch] = u_harness.failures;
    end
  endgenerate

  // STIMULUS
  function automatic logic [UPDATE_WIDTH-1:0] random_weight();
    case ($urandom_range(3))
      0: random_weight = UPDATE_WIDTH'($signed($urandom_range(6)) - 3);
      1: random_weight = UPDATE_WIDTH'($urandom);
      2: random_weight = {1'b1, {(UPDATE_WIDTH - 1) {1'b0}}};
      default: random_weight = UPDATE_WIDTH'($signed($urandom_range(2)) - 1);
    endcase
  endfunction

  task automatic drive_beat(input int ready_percent);
    int lane;
    acc_valid = ($urandom_range(99) < 75);
    acc_marker = ($urandom_range(99) < 6);
    acc_read_error = ($urandom_range(99) < 20);
    for (lane = 0; lane < LANES; lane++) begin
      acc_lane_valid[lane] = ($urandom_range(99) < 80);
      case ($urandom_range(9))
        0: acc_side[2*lane+:2] = 2'b01;
        1: acc_side[2*lane+:2] = 2'b10;
        default: acc_side[2*lane+:2] = 2'b00;
      endcase
      acc_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = BIN_INDEX_WIDTH'($urandom_range(SHARED_BINS - 1));
      acc_weight[lane*UPDATE_WIDTH+:UPDATE_WIDTH] = random_weight();
      narrow_weight[lane*NARROW_WIDTH+:NARROW_WIDTH] = NARROW_WIDTH'($urandom);
    end
    // equal weights of opposite sign on one bin cancel
    if ($urandom_range(9) == 0) begin
      acc_bin[BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = acc_bin[0+:BIN_INDEX_WIDTH];
      acc_side[2+:2] = acc_side[0+:2];
      acc_weight[UPDATE_WIDTH+:UPDATE_WIDTH] = -acc_weight[0+:UPDATE_WIDTH];
      narrow_weight[NARROW_WIDTH+:NARROW_WIDTH] = -narrow_weight[0+:NARROW_WIDTH];
    end
    for (lane = 0; lane < BANKS; lane++) begin
      bank_ready[lane] = ($urandom_range(99) < ready_percent);
    end
  endtask

  int cycle;
  int ready_percent;
  int total_failures;

  initial begin
    rst_n = 1'b0;
    ready_percent = 50;
    drive_beat(ready_percent);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        ready_percent = $urandom_range(10, 100);
      end
      rst_n = (cycle >= 3) && ($urandom_range(2999) != 0);
      drive_beat(ready_percent);
    end
    @(negedge clk);
    total_failures = 0;
    foreach (failures[watch_index]) total_failures += failures[watch_index];
    if (total_failures == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $error("%0d property failures", total_failures);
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
