`timescale 1ns / 1ps

module tb;

  parameter CYCLES = 200000;

  localparam LABELS = 8;
  localparam MAX_WIDTH = 8;
  localparam LW = $clog2(LABELS);
  localparam WATCHDOG_CYCLES = CYCLES + 1000;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           alloc_take;
  logic                           free_valid;
  logic [                 LW-1:0] free_label;
  logic                           parent_rd_en;
  logic [                 LW-1:0] parent_rd_label;
  logic                           lastrun_rd_en;
  logic                           lastrun_rd_parity;
  logic [                 LW-1:0] lastrun_rd_label;
  logic                           lastrun_wr_en;
  logic                           lastrun_wr_parity;
  logic [                 LW-1:0] lastrun_wr_label;
  logic [$clog2(MAX_WIDTH/2)-1:0] lastrun_wr_index;
  logic                           merge_valid;
  logic                           merge_parity;
  logic [                 LW-1:0] merge_loser;
  logic [                 LW-1:0] merge_winner;
  logic                           row_end_valid;
  logic                           row_end_parity;
  logic                           rebuild_valid;

  always #1 clk = !clk;

  csw_ccl_labels_formal #(
      .LABELS(LABELS),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_wr_en(lastrun_wr_en),
      .lastrun_wr_parity(lastrun_wr_parity),
      .lastrun_wr_label(lastrun_wr_label),
      .lastrun_wr_index(lastrun_wr_index),
      .merge_valid(merge_valid),
      .merge_parity(merge_parity),
      .merge_loser(merge_loser),
      .merge_winner(merge_winner),
      .row_end_valid(row_end_valid),
      .row_end_parity(row_end_parity),
      .rebuild_valid(rebuild_valid)
  );

  // RATES
  int take_percent;
  int free_percent;
  int merge_percent;
  int lookup_percent;
  int row_end_percent;
  int rebuild_permille;
  int drain_percent;

  task automatic pick_rates();
    take_percent = $urandom_range(10, 90);
    free_percent = $urandom_range(0, 40);
    merge_percent = $urandom_range(10, 90);
    lookup_percent = $urandom_range(0, 80);
    row_end_percent = $urandom_range(3, 30);
    rebuild_permille = $urandom_range(0, 20);
    drain_percent = $urandom_range(10, 50);
  endtask

  // LABEL CHOICE
  // A random member of a label set, starting the search at a random label.
  function automatic int pick(input logic [LABELS-1:0] labels);
    int start;
    int offset;
    begin
      pick  = -1;
      start = $urandom_range(LABELS - 1);
      for (offset = 0; offset < LABELS; offset++) begin
        if (pick < 0 && labels[(start+offset)%LABELS]) begin
          pick = (start + offset) % LABELS;
        end
      end
    end
  endfunction

  // STIMULUS
  // The walk's rules come from the harness's own shadow state. A drain frees every root
  // and ends two rows, as the last pass of a job does, so that the pool comes to rest.
  logic drain;

  task automatic drive();
    logic [LABELS-1:0] live;
    logic [LABELS-1:0] own;
    logic [LABELS-1:0] roots;
    logic [LABELS-1:0] lookups;
    int loser;
    int winner;
    int freed;
    int looked;
    bit ready;
    begin
      live = u_harness.live_reg;
      own = live & ~u_harness.lost_cur_reg & ~u_harness.lost_prev_reg;
      roots = own & ~u_harness.won_cur;
      lookups = live & ~u_harness.taken_cur_reg;
      ready = rst_n && u_harness.tables_ready;

      alloc_take = 1'b0;
      free_valid = 1'b0;
      free_label = LW'($urandom);
      merge_valid = 1'b0;
      merge_parity = u_harness.parity_reg;
      merge_loser = LW'($urandom);
      merge_winner = LW'($urandom);
      parent_rd_en = 1'b0;
      parent_rd_label = LW'($urandom);
      row_end_valid = 1'b0;
      row_end_parity = u_harness.parity_reg;
      rebuild_valid = 1'b0;
      lastrun_rd_en = 1'($urandom);
      lastrun_rd_parity = 1'($urandom);
      lastrun_rd_label = LW'($urandom);
      lastrun_wr_en = 1'($urandom);
      lastrun_wr_parity = 1'($urandom);
      lastrun_wr_label = LW'($urandom);
      lastrun_wr_index = 2'($urandom);

      if (ready && !drain && $urandom_range(999) < rebuild_permille) begin
        rebuild_valid = 1'b1;
      end else if (ready) begin
        if (!drain && u_harness.alloc_valid && !u_harness.alloc_exhausted && $urandom_range(
                99
            ) < take_percent) begin
          alloc_take = 1'b1;
        end
        freed = pick(roots);
        if (freed >= 0 && (drain || $urandom_range(99) < free_percent)) begin
          free_valid = 1'b1;
          free_label = LW'(freed);
          own[freed] = 1'b0;
        end
        loser = pick(own);
        if (loser >= 0) begin
          own[loser] = 1'b0;
          winner = pick(own);
          if (!drain && winner >= 0 && $urandom_range(99) < merge_percent) begin
            merge_valid  = 1'b1;
            merge_loser  = LW'(loser);
            merge_winner = LW'(winner);
          end
        end
        looked = pick(lookups);
        if (looked >= 0 && $urandom_range(99) < lookup_percent) begin
          parent_rd_en = 1'b1;
          parent_rd_label = LW'(looked);
        end
        if ($urandom_range(99) < (drain ? 50 : row_end_percent)) begin
          row_end_valid = 1'b1;
        end
      end else if ($urandom_range(3) == 0) begin
        // a row end may wait for ready
        row_end_valid = !rebuild_valid && (u_harness.row_end_busy || !rst_n);
      end
    end
  endtask

  // EVENTS SEEN
  int row_ends;
  int forwards1;
  int forwards2;
  int chains;
  int rebuilds;
  int rebuilds_live;
  int rests;
  int exhausted;
  int releases;
  int lookups_done;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.row_end_take) row_ends <= row_ends + 1;
      if (u_harness.stage2 && u_harness.dut.forward1) forwards1 <= forwards1 + 1;
      if (u_harness.stage2 && u_harness.dut.forward2) forwards2 <= forwards2 + 1;
      if (u_harness.row_end_take && u_harness.chain_count >= 2) chains <= chains + 1;
      if (u_harness.rebuild_take) rebuilds <= rebuilds + 1;
      if (u_harness.rebuild_take && u_harness.live_reg != 0) rebuilds_live <= rebuilds_live + 1;
      if (u_harness.rest && !$past(u_harness.rest)) rests <= rests + 1;
      if (u_harness.alloc_exhausted) exhausted <= exhausted + 1;
      if (u_harness.release_push) releases <= releases + 1;
      if (parent_rd_en) lookups_done <= lookups_done + 1;
    end
  end

  int cycle;
  int drain_left;

  initial begin
    row_ends = 0;
    forwards1 = 0;
    forwards2 = 0;
    chains = 0;
    rebuilds = 0;
    rebuilds_live = 0;
    rests = 0;
    exhausted = 0;
    releases = 0;
    lookups_done = 0;
    drain = 1'b0;
    drain_left = 0;
    rst_n = 1'b0;
    pick_rates();
    drive();
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        pick_rates();
      end
      if (!drain && $urandom_range(999) < drain_percent) begin
        drain = 1'b1;
        drain_left = 60;
      end else if (drain) begin
        drain_left--;
        if (drain_left == 0 || (u_harness.rest && $urandom_range(3) == 0)) begin
          drain = 1'b0;
        end
      end
      rst_n = (cycle >= 3) && (cycle != CYCLES / 2) && (cycle != CYCLES / 2 + 1);
      drive();
    end
    @(negedge clk);
    $display("%0d row ends, %0d with a chain of two or more, %0d forwards from one entry ahead,",
             row_ends, chains, forwards1);
    $display(
        "%0d from two ahead, %0d released losers, %0d lookups, %0d rebuilds (%0d with live labels),",
        forwards2, releases, lookups_done, rebuilds, rebuilds_live);
    $display("%0d rests with every label in the pool, %0d cycles with every label live", rests,
             exhausted);
    if (u_harness.failures == 0 && row_ends > 5000 && chains > 200 && forwards1 > 200 &&
        forwards2 > 100 && rebuilds_live > 50 && rests > 200 && exhausted > 100) begin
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
