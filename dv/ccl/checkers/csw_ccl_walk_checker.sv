// Assertions on the walk's handshakes, label requests, stack and class order.
`include "csw_ccl_defs.vh"

module csw_ccl_walk_checker #(
    parameter MAX_WIDTH = 4096,
    parameter LABELS = 1024
) (
    input wire                                                     clk,
    input wire                                                     rst_n,
    input wire                                                     job_push,
    input wire                                                     job_ready,
    input wire                                                     run_valid,
    input wire                                                     run_ready,
    input wire [                      `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind,
    input wire [                         `CSW_CCL_COORD_WIDTH-1:0] run_row,
    input wire                                                     alloc_valid,
    input wire [                               $clog2(LABELS)-1:0] alloc_label,
    input wire                                                     alloc_exhausted,
    input wire                                                     alloc_take,
    input wire                                                     free_valid,
    input wire [                               $clog2(LABELS)-1:0] free_label,
    input wire                                                     parent_rd_en,
    input wire                                                     lastrun_rd_en,
    input wire                                                     lastrun_wr_en,
    input wire                                                     merge_valid,
    input wire [                               $clog2(LABELS)-1:0] merge_loser,
    input wire [                               $clog2(LABELS)-1:0] merge_winner,
    input wire                                                     row_end_valid,
    input wire                                                     row_end_parity,
    input wire                                                     row_end_ready,
    input wire                                                     rebuild_valid,
    input wire                                                     rebuild_ready,
    input wire                                                     tables_ready,
    input wire                                                     cmd_valid,
    input wire                                                     cmd_ready,
    input wire [                      `CSW_CCL_CMD_KIND_WIDTH-1:0] cmd_kind,
    input wire [                               $clog2(LABELS)-1:0] cmd_label,
    input wire                                                     cmd_fresh,
    input wire [                         `CSW_CCL_COORD_WIDTH-1:0] cmd_row,
    input wire [                      `CSW_CCL_ROW_AREA_WIDTH-1:0] cmd_area,
    input wire [                         `CSW_CCL_COORD_WIDTH-1:0] cmd_xmin,
    input wire [                         `CSW_CCL_COORD_WIDTH-1:0] cmd_xmax,
    input wire [                     `CSW_CCL_ROW_SUM_X_WIDTH-1:0] cmd_sum_x,
    input wire [                    `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] cmd_sum_x2,
    input wire [                 `CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] cmd_sum_value,
    input wire                                                     cmd_read_error,
    input wire                                                     cmd_label_overflow,
    // internal
    input wire                                                     walking,
    input wire                                                     draining,
    input wire                                                     row_done,
    input wire                                                     end_seen,
    input wire [                         `CSW_CCL_COORD_WIDTH-1:0] row,
    input wire                                                     step,
    input wire                                                     take_b,
    input wire                                                     b_present,
    input wire                                                     b0_last,
    input wire [                               $clog2(LABELS)-1:0] b0_sor,
    input wire                                                     b1_valid,
    input wire                                                     b1_done,
    input wire [                               $clog2(LABELS)-1:0] b1_sor,
    input wire [                               $clog2(LABELS)-1:0] class_sor,
    input wire                                                     top_valid,
    input wire [                               $clog2(LABELS)-1:0] top_sor,
    input wire [$clog2((MAX_WIDTH/4 > 4 ? MAX_WIDTH/4 : 4)+1)-1:0] stack_depth,
    input wire                                                     stack_push,
    input wire                                                     stack_pop,
    input wire                                                     stack_mark,
    input wire [                                              2:0] stack_cached,
    input wire                                                     stack_fetch_return,
    input wire                                                     stack_fetch_accept,
    input wire                                                     acc_valid,
    input wire [                                              2:0] cmd_count,
    input wire                                                     cmd_push0,
    input wire                                                     cmd_push1,
    input wire                                                     bank_write,
    input wire                                                     bank_write_parity,
    input wire                                                     bank_read,
    input wire                                                     bank_read_parity,
    input wire                                                     hold_push,
    input wire                                                     hold_push_ready,
    input wire [                                              2:0] hold_count,
    input wire [                                              3:0] queue_count,
    input wire                                                     queue_push,
    input wire                                                     queue_pop,
    input wire                                                     step_go,
    input wire                                                     fresh,
    input wire                                                     overflow,
    input wire                                                     mark_below
);

  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam STACK_DEPTH = (MAX_WIDTH / 4 > 4) ? MAX_WIDTH / 4 : 4;
  localparam DEPTH_WIDTH = $clog2(STACK_DEPTH + 1);
  localparam [DEPTH_WIDTH-1:0] STACK_FULL = STACK_DEPTH[DEPTH_WIDTH-1:0];
  localparam CMD_QUEUE_DEPTH = 4;
  localparam QUEUE_DEPTH = 10;
  localparam STACK_CACHE = 4;
  localparam HOLD_DEPTH = 4;

  wire run_take = run_valid && run_ready;
  wire [LABEL_WIDTH+13+3*12+23+35+28+4:0] cmd_payload = {
    cmd_kind,
    cmd_label,
    cmd_fresh,
    cmd_row,
    cmd_area,
    cmd_xmin,
    cmd_xmax,
    cmd_sum_x,
    cmd_sum_x2,
    cmd_sum_value,
    cmd_read_error,
    cmd_label_overflow
  };

  // SHADOW OF OPEN CLASSES
  // open_bits holds the start-of-row root of every class of the previous row whose first
  // run the walk has taken and whose last run it has not.
  reg [LABELS-1:0] open_bits;

  always @(posedge clk) begin
    if (!rst_n || !walking || row_done) begin
      open_bits <= {LABELS{1'b0}};
    end else if (step && take_b) begin
      open_bits[b0_sor] <= !b0_last;
    end
  end

  // SHADOW OF LABELS FREED IN THE ROW
  reg [LABELS-1:0] freed_bits;

  always @(posedge clk) begin
    if (!rst_n || !walking || row_done) begin
      freed_bits <= {LABELS{1'b0}};
    end else if (free_valid) begin
      freed_bits[free_label] <= 1'b1;
    end
  end

  // UNIONS OF ONE CHAIN
  // Gathers taken since the last commit, counted at the command port
  integer gathers;

  always @(posedge clk) begin
    if (!rst_n) begin
      gathers <= 0;
    end else if (cmd_valid && cmd_ready) begin
      if (cmd_kind == `CSW_CCL_CMD_GATHER) begin
        gathers <= gathers + 1;
      end else begin
        gathers <= 0;
      end
    end
  end

  reg pushed_reg;  // the last step pushed onto the stack

  always @(posedge clk) begin
    if (!rst_n || !walking) begin
      pushed_reg <= 1'b0;
    end else if (step) begin
      pushed_reg <= stack_push;
    end
  end

  // RESET
  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready && !run_ready && !cmd_valid &&
      !row_end_valid && !rebuild_valid)
  else $error("csw_ccl_walk: ready or valid high while rst_n is low");

  // HANDSHAKES
  // Each antecedent also takes the sampled reset, because a testbench may release rst_n at
  // the edge that samples it low, and disable iff sees the new value there.
  cmd_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_payload
  ))
  else $error("csw_ccl_walk: command changed while held");

  row_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && row_end_valid && !row_end_ready |=> row_end_valid && $stable(
      row_end_parity
  ))
  else $error("csw_ccl_walk: row end request dropped before it was taken");

  rebuild_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rebuild_valid && !rebuild_ready |=> rebuild_valid)
  else $error("csw_ccl_walk: rebuild request dropped before it was taken");

  job_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready)
  else $error("csw_ccl_walk: job pushed into a full context FIFO");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !cmd_valid && !run_ready && !row_end_valid &&
      !rebuild_valid && !alloc_take && !free_valid && !merge_valid && !parent_rd_en)
  else $error("csw_ccl_walk: output active after a reset cycle");

  // RUN STREAM
  // A row end is taken in the cycle after the row's last step, and no run of the next
  // row is taken before it.
  row_end_taken_at_row_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_take && run_kind == `CSW_CCL_RUN_ROW_END |-> draining || (walking && row_done))
  else $error("csw_ccl_walk: row end taken before the walk of its row ended");

  marker_taken_at_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_take && run_kind == `CSW_CCL_RUN_MARKER |-> !walking)
  else $error("csw_ccl_walk: marker taken during a row walk");

  no_run_behind_row_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_take && run_kind == `CSW_CCL_RUN_RUN && walking |-> !end_seen)
  else $error("csw_ccl_walk: run taken while a row end waits at the stream head");

  run_in_its_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_take && run_kind != `CSW_CCL_RUN_MARKER && walking |-> run_row == row)
  else $error("csw_ccl_walk: run or row end of row %0d taken in row %0d", run_row, row);

  // LABEL REQUESTS
  requests_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take || free_valid || merge_valid || parent_rd_en || lastrun_rd_en || lastrun_wr_en
      || row_end_valid || rebuild_valid |-> tables_ready)
  else $error("csw_ccl_walk: label request while tables_ready is low");

  take_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |-> alloc_valid && !alloc_exhausted)
  else $error("csw_ccl_walk: label taken that was not offered");

  free_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(free_valid && alloc_take && free_label == alloc_label))
  else $error("csw_ccl_walk: label %0d freed and taken in one cycle", free_label);

  merge_of_two :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> merge_loser != merge_winner)
  else $error("csw_ccl_walk: union of label %0d with itself", merge_loser);

  one_request_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_end_valid && rebuild_valid))
  else $error("csw_ccl_walk: row end and rebuild requested together");

  // CLASS ORDER
  // A previous-row run belongs to the class on top of the stack or to a class not seen
  // before in its row, because classes of one row never interleave.
  current_class :
  assert property (@(posedge clk) disable iff (!rst_n) step && b_present |-> class_sor == b0_sor)
  else $error("csw_ccl_walk: class register %0d against run root %0d", class_sor, b0_sor);

  next_class_top_or_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && take_b && b1_valid && !b1_done && b1_sor != b0_sor && open_bits[b1_sor]
      |-> top_valid && top_sor == b1_sor && b0_last)
  else $error("csw_ccl_walk: run of open class %0d is neither the top's nor new", b1_sor);

  new_class_not_on_stack :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && take_b && b1_valid && !b1_done && !open_bits[b1_sor] && b1_sor != b0_sor
      |-> !(top_valid && top_sor == b1_sor))
  else $error("csw_ccl_walk: new class %0d already on the stack", b1_sor);

  every_class_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking && row_done |-> open_bits == {LABELS{1'b0}})
  else $error("csw_ccl_walk: a class of the previous row ended without its last run");

  // STACK
  stack_empty_at_row_end :
  assert property (@(posedge clk) disable iff (!rst_n) walking && row_done |-> stack_depth == 0)
  else $error("csw_ccl_walk: %0d stack entries left at a row end", stack_depth);

  stack_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stack_pop && !top_valid) && !(stack_push && stack_depth == STACK_FULL))
  else $error("csw_ccl_walk: stack popped empty or pushed full");

  stack_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {stack_push, stack_pop, stack_mark}
  ))
  else $error("csw_ccl_walk: two stack operations in one step");

  // The refill keeps the top in flops, so a step never needs to wait for the stack RAM.
  stack_top_cached :
  assert property (@(posedge clk) disable iff (!rst_n) top_valid |-> stack_cached != 0)
  else $error("csw_ccl_walk: stack top not in flops with %0d entries on the stack", stack_depth);

  // CHAINS
  fresh_without_chain :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !acc_valid)
  else $error("csw_ccl_walk: fresh run taken while a chain accumulates");

  // QUEUES AND RUN BUFFER
  cmd_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_count + cmd_push0 + cmd_push1 <= CMD_QUEUE_DEPTH + (cmd_valid && cmd_ready))
  else $error("csw_ccl_walk: command queue overflow");

  cmd_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push1 |-> cmd_push0)
  else $error("csw_ccl_walk: second command without a first");

  bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_write && bank_read && bank_write_parity == bank_read_parity))
  else $error("csw_ccl_walk: run buffer bank written and read in one cycle");

  hold_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> hold_push_ready)
  else $error("csw_ccl_walk: lookahead hold FIFO overflow");

  queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_count < QUEUE_DEPTH || queue_pop)
  else $error("csw_ccl_walk: lookahead queue overflow");

  // COVER POINTS
  // Each cover property is also counted here and printed as a CSW_COVER line at the end of
  // the run, because the simulator reports no cover properties of its own.
  wire reach_stack_beyond_cache = walking && stack_depth > STACK_CACHE;
  wire reach_stack_depth_16 = walking && stack_depth >= 16;
  wire reach_stack_pop_after_push = step && stack_pop && pushed_reg;
  wire reach_stack_refill = walking && stack_fetch_accept;
  wire reach_stack_refill_at_pop = walking && stack_fetch_accept && stack_pop && stack_cached == 1;
  wire reach_stack_fetch_dropped = walking && stack_fetch_return && !stack_fetch_accept;
  wire reach_stack_fetch_moved = reach_stack_fetch_dropped && stack_pop;
  wire reach_hold_full = hold_count == HOLD_DEPTH;
  wire reach_touched_flag_down = step && mark_below;
  wire reach_chain_of_two_losers = cmd_valid && cmd_ready && cmd_kind == `CSW_CCL_CMD_COMMIT &&
      gathers >= 2;
  wire reach_label_reused_in_row = alloc_take && freed_bits[alloc_label];
  wire reach_alloc_waits_for_label = step_go && fresh && !alloc_exhausted && !alloc_valid;
  wire reach_label_overflow = overflow;
  wire reach_rebuild_taken = rebuild_valid && rebuild_ready;

  stack_beyond_cache :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_beyond_cache);

  stack_depth_16 :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_depth_16);

  stack_pop_after_push :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_pop_after_push);

  stack_refill :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_refill);

  stack_refill_at_pop :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_refill_at_pop);

  stack_fetch_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_fetch_dropped);

  stack_fetch_moved :
  cover property (@(posedge clk) disable iff (!rst_n) reach_stack_fetch_moved);

  hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) reach_hold_full);

  touched_flag_down :
  cover property (@(posedge clk) disable iff (!rst_n) reach_touched_flag_down);

  chain_of_two_losers :
  cover property (@(posedge clk) disable iff (!rst_n) reach_chain_of_two_losers);

  label_reused_in_row :
  cover property (@(posedge clk) disable iff (!rst_n) reach_label_reused_in_row);

  alloc_waits_for_label :
  cover property (@(posedge clk) disable iff (!rst_n) reach_alloc_waits_for_label);

  label_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) reach_label_overflow);

  rebuild_taken :
  cover property (@(posedge clk) disable iff (!rst_n) reach_rebuild_taken);

  // COVER COUNTS
  int stack_beyond_cache_hits = 0;
  int stack_depth_16_hits = 0;
  int stack_pop_after_push_hits = 0;
  int stack_refill_hits = 0;
  int stack_refill_at_pop_hits = 0;
  int stack_fetch_dropped_hits = 0;
  int stack_fetch_moved_hits = 0;
  int hold_full_hits = 0;
  int touched_flag_down_hits = 0;
  int chain_of_two_losers_hits = 0;
  int label_reused_in_row_hits = 0;
  int alloc_waits_for_label_hits = 0;
  int label_overflow_hits = 0;
  int rebuild_taken_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      stack_beyond_cache_hits <= stack_beyond_cache_hits + reach_stack_beyond_cache;
      stack_depth_16_hits <= stack_depth_16_hits + reach_stack_depth_16;
      stack_pop_after_push_hits <= stack_pop_after_push_hits + reach_stack_pop_after_push;
      stack_refill_hits <= stack_refill_hits + reach_stack_refill;
      stack_refill_at_pop_hits <= stack_refill_at_pop_hits + reach_stack_refill_at_pop;
      stack_fetch_dropped_hits <= stack_fetch_dropped_hits + reach_stack_fetch_dropped;
      stack_fetch_moved_hits <= stack_fetch_moved_hits + reach_stack_fetch_moved;
      hold_full_hits <= hold_full_hits + reach_hold_full;
      touched_flag_down_hits <= touched_flag_down_hits + reach_touched_flag_down;
      chain_of_two_losers_hits <= chain_of_two_losers_hits + reach_chain_of_two_losers;
      label_reused_in_row_hits <= label_reused_in_row_hits + reach_label_reused_in_row;
      alloc_waits_for_label_hits <= alloc_waits_for_label_hits + reach_alloc_waits_for_label;
      label_overflow_hits <= label_overflow_hits + reach_label_overflow;
      rebuild_taken_hits <= rebuild_taken_hits + reach_rebuild_taken;
    end
  end

  final begin
    $display("CSW_COVER %m stack_beyond_cache %0d stack_depth_16 %0d stack_pop_after_push %0d",
             stack_beyond_cache_hits, stack_depth_16_hits, stack_pop_after_push_hits);
    $display("CSW_COVER %m stack_refill %0d stack_refill_at_pop %0d", stack_refill_hits,
             stack_refill_at_pop_hits);
    $display("CSW_COVER %m stack_fetch_dropped %0d stack_fetch_moved %0d hold_full %0d",
             stack_fetch_dropped_hits, stack_fetch_moved_hits, hold_full_hits);
    $display("CSW_COVER %m touched_flag_down %0d", touched_flag_down_hits);
    $display("CSW_COVER %m chain_of_two_losers %0d label_reused_in_row %0d",
             chain_of_two_losers_hits, label_reused_in_row_hits);
    $display("CSW_COVER %m alloc_waits_for_label %0d label_overflow %0d rebuild_taken %0d",
             alloc_waits_for_label_hits, label_overflow_hits, rebuild_taken_hits);
  end

endmodule
