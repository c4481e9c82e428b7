`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter CYCLES = 20000;

  localparam LANES = 2;
  localparam AXI_DATA_WIDTH = 64;
  localparam SHARED_BINS = 8;
  localparam BANKS = 2;
  localparam BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS);
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam PRIV_WIDTH = 2;
  localparam BIN_WIDTH = 6;
  localparam MERGE_WIDTH = PRIV_WIDTH + 2 * $clog2(LANES);
  localparam WIDE_MERGE_WIDTH = `CSW_PRIV_WIDTH + 2 * $clog2(LANES);
  localparam READS = SHARED_BINS + 2;
  localparam WATCHDOG_CYCLES = CYCLES + 1000;

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic [                BANKS-1:0] bank_valid;
  logic [                BANKS-1:0] bank_marker;
  logic [                BANKS-1:0] bank_read_error;
  logic [                BANKS-1:0] bank_set;
  logic [BANKS*BANK_ADDR_WIDTH-1:0] bank_addr;
  logic [    BANKS*MERGE_WIDTH-1:0] bank_weight;
  logic [                      1:0] side_valid;
  logic                             side_set;
  logic [        2*MERGE_WIDTH-1:0] side_weight;
  logic [BANKS*WIDE_MERGE_WIDTH-1:0] wide_bank_weight;
  logic [   2*WIDE_MERGE_WIDTH-1:0] wide_side_weight;
  logic                             set_release;
  logic                             set_release_id;
  logic                             rd_valid;
  logic                             rd_set;
  logic                             rd_side;
  logic [      BIN_INDEX_WIDTH-1:0] rd_bin;

  always #1 clk = !clk;

  // The narrow harness of the proofs, where bins clamp often, and one at the widths of
  // both builds on the same control inputs with full-scale weights.
  csw_bins_formal #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_WIDTH(PRIV_WIDTH),
      .BIN_WIDTH(BIN_WIDTH)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .bank_valid(bank_valid),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin)
  );

  csw_bins_formal #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_WIDTH(`CSW_PRIV_WIDTH),
      .BIN_WIDTH(`CSW_BIN_WIDTH)
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .bank_valid(bank_valid),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(wide_bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(wide_side_weight),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin)
  );

  // JOB AND READOUT STATE
  logic             accumulate_set;
  int               accumulate_left;
  logic [BANKS-1:0] marked;
  logic [      1:0] open_set;
  logic             reading;
  logic             read_pending;
  logic             read_set;
  int               read_index;
  int               entry_percent;
  int               reads_done;

  // WEIGHTS
  // A job leans up, down or neither, so that bins reach both clamps and come back.
  int lean;

  function automatic logic [MERGE_WIDTH-1:0] narrow_weight();
    int value;
    value = $urandom_range(15) - 8;
    if (lean > 0 && $urandom_range(1) == 0) begin
      value = $urandom_range(7);
    end else if (lean < 0 && $urandom_range(1) == 0) begin
      value = -$urandom_range(8);
    end
    narrow_weight = MERGE_WIDTH'(value);
  endfunction

  function automatic logic [WIDE_MERGE_WIDTH-1:0] wide_weight();
    case ($urandom_range(3))
      0: wide_weight = WIDE_MERGE_WIDTH'($signed($urandom_range(2)) - 1);
      1: wide_weight = {1'b0, {(WIDE_MERGE_WIDTH - 1) {1'b1}}};
      2: wide_weight = {1'b1, {(WIDE_MERGE_WIDTH - 1) {1'b0}}};
      default: wide_weight = WIDE_MERGE_WIDTH'($urandom);
    endcase
  endfunction

  task automatic restart();
    accumulate_set = 1'b0;
    accumulate_left = $urandom_range(5, 60);
    lean = 0;
    marked = '0;
    open_set = 2'b11;
    reading = 1'b0;
    read_pending = 1'b0;
    read_index = 0;
  endtask

  task automatic drive();
    int bank;
    bank_valid = '0;
    bank_marker = '0;
    side_valid = 2'b00;
    set_release = 1'b0;
    rd_valid = 1'b0;
    for (bank = 0; bank < BANKS; bank++) begin
      bank_read_error[bank] = ($urandom_range(9) == 0);
      bank_set[bank] = accumulate_set;
      bank_addr[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] = BANK_ADDR_WIDTH'($urandom);
      bank_weight[bank*MERGE_WIDTH+:MERGE_WIDTH] = narrow_weight();
      wide_bank_weight[bank*WIDE_MERGE_WIDTH+:WIDE_MERGE_WIDTH] = wide_weight();
    end
    side_set = accumulate_set;
    side_weight = {narrow_weight(), narrow_weight()};
    wide_side_weight = {wide_weight(), wide_weight()};
    rd_set = read_set;
    rd_side = 1'b0;
    rd_bin = '0;
    set_release_id = read_set;
    if (!u_harness.init_done) begin
      return;
    end

    // entries, side updates and markers of the accumulating set
    if (open_set[accumulate_set]) begin
      for (bank = 0; bank < BANKS; bank++) begin
        if (!marked[bank] && $urandom_range(99) < entry_percent) begin
          bank_valid[bank] = 1'b1;
          bank_marker[bank] = (accumulate_left == 0) && ($urandom_range(2) == 0);
          marked[bank] = bank_marker[bank];
        end
      end
      if (accumulate_left > 0) begin
        accumulate_left--;
        side_valid = {$urandom_range(4) == 0, $urandom_range(4) == 0};
      end else if (&marked && !read_pending && !reading) begin
        open_set[accumulate_set] = 1'b0;
        read_pending = 1'b1;
        read_set = accumulate_set;
        accumulate_set = !accumulate_set;
        accumulate_left = $urandom_range(5, 60);
        lean = $urandom_range(2) - 1;
        marked = '0;
      end
    end

    // readout of every bin and both side bins, then release
    if (read_pending && u_harness.set_drained[read_set] && $urandom_range(99) < 60) begin
      rd_valid = 1'b1;
      rd_set = read_set;
      if ($urandom_range(7) == 0 && read_index > 0) begin
        read_index--;
      end
      rd_side = (read_index >= SHARED_BINS);
      rd_bin = BIN_INDEX_WIDTH'(rd_side ? read_index - SHARED_BINS : read_index);
      read_index++;
      reads_done++;
      if (read_index == READS) begin
        read_index = 0;
        read_pending = 1'b0;
        set_release = 1'b1;
        set_release_id = read_set;
        open_set[read_set] = 1'b1;
      end
    end
  endtask

  // reads that return a clamp limit
  int clamped_reads = 0;

  always @(posedge clk) begin
    if (rst_n && u_harness.rd_data_valid &&
        (u_harness.rd_data[BIN_WIDTH-1:0] == {1'b0, {(BIN_WIDTH - 1) {1'b1}}} ||
         u_harness.rd_data[BIN_WIDTH-1:0] == {1'b1, {(BIN_WIDTH - 1) {1'b0}}})) begin
      clamped_reads <= clamped_reads + 1;
    end
  end

  int cycle;

  initial begin
    rst_n = 1'b0;
    reads_done = 0;
    entry_percent = 70;
    read_set = 1'b0;
    restart();
    drive();
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        entry_percent = $urandom_range(10, 100);
      end
      rst_n = (cycle >= 3) && (cycle != CYCLES / 2);
      if (!rst_n) begin
        restart();
      end
      drive();
    end
    @(negedge clk);
    if (u_harness.failures == 0 && u_wide.failures == 0 && reads_done > 100 && clamped_reads > 10) begin
      $display("%0d reads, %0d of clamped bins", reads_done, clamped_reads);
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $error("%0d and %0d property failures, %0d reads, %0d of clamped bins", u_harness.failures,
             u_wide.failures, reads_done, clamped_reads);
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
