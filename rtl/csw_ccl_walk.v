// Union-find walk of each row's runs against the previous row's, one step a cycle.
`include "csw_ccl_defs.vh"

module csw_ccl_walk #(
    parameter MAX_WIDTH = 4096,
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire job_push,
    input  wire job_connect8,
    output wire job_ready,

    // RUNS
    input  wire                                    run_valid,
    output wire                                    run_ready,
    input  wire [     `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind,
    input  wire                                    run_read_error,
    input  wire [        `CSW_CCL_COORD_WIDTH-1:0] run_row,
    input  wire [        `CSW_CCL_COORD_WIDTH-1:0] run_start,
    input  wire [        `CSW_CCL_COORD_WIDTH-1:0] run_end,
    input  wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] run_area,
    input  wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x,
    input  wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2,
    input  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value,

    // LABEL POOL
    input  wire                      alloc_valid,
    input  wire [$clog2(LABELS)-1:0] alloc_label,
    input  wire                      alloc_exhausted,
    output wire                      alloc_take,
    output wire                      free_valid,
    output wire [$clog2(LABELS)-1:0] free_label,

    // LABEL TABLES
    output wire                           parent_rd_en,
    output wire [     $clog2(LABELS)-1:0] parent_rd_label,
    input  wire [     $clog2(LABELS)-1:0] parent_rd_root,
    output wire                           lastrun_rd_en,
    output wire                           lastrun_rd_parity,
    output wire [     $clog2(LABELS)-1:0] lastrun_rd_label,
    input  wire [$clog2(MAX_WIDTH/2)-1:0] lastrun_rd_index,
    output wire                           lastrun_wr_en,
    output wire                           lastrun_wr_parity,
    output wire [     $clog2(LABELS)-1:0] lastrun_wr_label,
    output wire [$clog2(MAX_WIDTH/2)-1:0] lastrun_wr_index,
    output wire                           merge_valid,
    output wire                           merge_parity,
    output wire [     $clog2(LABELS)-1:0] merge_loser,
    output wire [     $clog2(LABELS)-1:0] merge_winner,
    output wire                           row_end_valid,
    output wire                           row_end_parity,
    input  wire                           row_end_ready,
    output wire                           rebuild_valid,
    input  wire                           rebuild_ready,
    input  wire                           tables_ready,

    // STATISTICS COMMANDS
    output wire                                    cmd_valid,
    input  wire                                    cmd_ready,
    output wire [     `CSW_CCL_CMD_KIND_WIDTH-1:0] cmd_kind,
    output wire [              $clog2(LABELS)-1:0] cmd_label,
    output wire                                    cmd_fresh,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] cmd_row,
    output wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] cmd_area,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] cmd_xmin,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] cmd_xmax,
    output wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] cmd_sum_x,
    output wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] cmd_sum_x2,
    output wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] cmd_sum_value,
    output wire                                    cmd_read_error,
    output wire                                    cmd_label_overflow
);

  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam COUNT_WIDTH = INDEX_WIDTH + 1;
  localparam AREA_WIDTH = `CSW_CCL_ROW_AREA_WIDTH;
  localparam SUM_X_WIDTH = `CSW_CCL_ROW_SUM_X_WIDTH;
  localparam SUM_X2_WIDTH = `CSW_CCL_ROW_SUM_X2_WIDTH;
  localparam SUM_VALUE_WIDTH = `CSW_CCL_ROW_SUM_VALUE_WIDTH;
  localparam SUMS_WIDTH = AREA_WIDTH + SUM_X_WIDTH + SUM_X2_WIDTH + SUM_VALUE_WIDTH;
  // Nested classes of a row each hold two runs on either side of the classes inside them
  localparam STACK_DEPTH = (MAX_WIDTH / 4 > 4) ? MAX_WIDTH / 4 : 4;

  localparam CONTEXT_DEPTH = 4;
  localparam RUN_QUEUE_DEPTH = 2;
  localparam RUN_QUEUE_COUNT_WIDTH = $clog2(RUN_QUEUE_DEPTH + 1);
  // Run entry layout: {start, end, reach, sums}
  localparam RUN_ENTRY_WIDTH = 3 * COORD_WIDTH + 1 + SUMS_WIDTH;
  localparam CMD_QUEUE_DEPTH = 4;
  localparam CMD_QUEUE_COUNT_WIDTH = $clog2(CMD_QUEUE_DEPTH + 1);
  // Command layout: {kind, label, fresh, row, xmin, xmax, sums, read_error, label_overflow}
  localparam CMD_WIDTH = `CSW_CCL_CMD_KIND_WIDTH + LABEL_WIDTH + 1 + 3 * COORD_WIDTH + SUMS_WIDTH
      + 2;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WALK = 3'd1;
  localparam [2:0] STATE_FINAL = 3'd2;
  localparam [2:0] STATE_DRAIN = 3'd3;
  localparam [2:0] STATE_REBUILD = 3'd4;
  localparam [2:0] STATE_SETTLE = 3'd5;

  // JOB CONTROL
  reg  [                        2:0] state_reg;
  reg                                connect8_reg;
  reg                                overflow_reg;
  reg  [            COORD_WIDTH-1:0] row_reg;
  reg                                row_end_pending_reg;
  reg                                row_end_parity_reg;

  // CURRENT RUN
  reg                                end_seen_reg;
  reg                                end_marker_reg;
  reg                                end_error_reg;
  reg  [            COUNT_WIDTH-1:0] a_index_reg;
  reg                                a_touched_reg;

  // CLASS OF THE PREVIOUS-ROW RUN
  reg  [            LABEL_WIDTH-1:0] class_sor_reg;
  reg  [            LABEL_WIDTH-1:0] class_cur_reg;
  reg                                class_touched_reg;
  reg                                class_single_reg;
  reg                                b_touched_reg;

  // CHAIN
  reg  [            LABEL_WIDTH-1:0] chain_root_reg;
  reg                                acc_valid_reg;
  reg  [            COORD_WIDTH-1:0] acc_xmin_reg;
  reg  [            COORD_WIDTH-1:0] acc_xmax_reg;
  reg  [             AREA_WIDTH-1:0] acc_area_reg;
  reg  [            SUM_X_WIDTH-1:0] acc_sum_x_reg;
  reg  [           SUM_X2_WIDTH-1:0] acc_sum_x2_reg;
  reg  [        SUM_VALUE_WIDTH-1:0] acc_sum_value_reg;

  wire                               context_ready;
  wire                               context_valid;
  wire                               context_pop;
  wire                               context_connect8;

  wire                               run_is_run;
  wire                               run_is_row_end;
  wire                               run_fire;
  wire                               take_runs;
  wire                               take_row_end;
  wire                               take_marker;
  wire                               run_push;
  wire [        RUN_ENTRY_WIDTH-1:0] run_entry;
  wire [        RUN_ENTRY_WIDTH-1:0] a_entry;
  wire [  RUN_QUEUE_COUNT_WIDTH-1:0] a_count;
  wire [            COORD_WIDTH-1:0] a_start;
  wire [            COORD_WIDTH-1:0] a_end;
  wire [              COORD_WIDTH:0] a_reach;
  wire [             AREA_WIDTH-1:0] a_area;
  wire [            SUM_X_WIDTH-1:0] a_sum_x;
  wire [           SUM_X2_WIDTH-1:0] a_sum_x2;
  wire [        SUM_VALUE_WIDTH-1:0] a_sum_value;

  wire                               look_start;
  wire                               look_flush;
  wire                               tables_ok;
  wire                               b_pop;
  wire                               b0_valid;
  wire                               b0_done;
  wire [            COORD_WIDTH-1:0] b0_start;
  wire [            COORD_WIDTH-1:0] b0_end;
  wire [              COORD_WIDTH:0] b0_reach;
  wire                               b0_last;
  wire                               b1_valid;
  wire                               b1_done;
  wire [            LABEL_WIDTH-1:0] b1_sor;
  wire                               b1_last;
  wire                               b1_same;
  wire                               first_valid;
  wire [            LABEL_WIDTH-1:0] first_sor;
  wire                               first_last;

  wire                               stack_clear;
  wire                               stack_push;
  wire                               stack_pop;
  wire                               stack_mark;
  wire                               top_valid;
  wire [            LABEL_WIDTH-1:0] top_sor;
  wire [            LABEL_WIDTH-1:0] top_cur;
  wire                               top_touched;

  wire [  CMD_QUEUE_COUNT_WIDTH-1:0] cmd_count;
  wire [              CMD_WIDTH-1:0] cmd_head;
  wire                               cmd_room_one;
  wire                               cmd_room_two;
  wire                               cmd_push0;
  wire                               cmd_push1;
  wire [              CMD_WIDTH-1:0] cmd_entry0;
  wire [              CMD_WIDTH-1:0] cmd_entry1;
  wire                               cmd_pop;
  wire                               marker_push;
  wire [              CMD_WIDTH-1:0] marker_entry;

  wire                               a_present;
  wire                               a_over;
  wire                               b_present;
  wire                               b_over;
  wire                               read_stop;
  wire                               row_done;
  wire                               a_before;
  wire                               b_before;
  wire                               columns_touch;
  wire                               take_a;
  wire                               take_b;
  wire                               touch;
  wire                               chain_open;
  wire                               a_in;
  wire                               b_in;
  wire                               a_keep;
  wire                               b_keep;
  wire                               fresh;
  wire                               chain_end;
  wire                               chain_on_stack;
  wire                               top_is_class;
  wire                               class_wins;
  wire                               keep_chain;
  wire                               union_now;
  wire [            LABEL_WIDTH-1:0] touched_root;
  wire [            LABEL_WIDTH-1:0] root_now;
  wire [            LABEL_WIDTH-1:0] class_cur_now;
  wire                               class_touched_now;
  wire                               complete;
  wire                               mark_below;
  wire                               pop_match;
  wire [            LABEL_WIDTH-1:0] a_label;
  wire [            COORD_WIDTH-1:0] sum_xmin;
  wire [             AREA_WIDTH-1:0] sum_area;
  wire [            SUM_X_WIDTH-1:0] sum_x;
  wire [           SUM_X2_WIDTH-1:0] sum_x2;
  wire [        SUM_VALUE_WIDTH-1:0] sum_value;
  wire [             SUMS_WIDTH-1:0] commit_sums;
  wire [            COORD_WIDTH-1:0] commit_xmin;
  wire [            COORD_WIDTH-1:0] commit_xmax;
  wire [            LABEL_WIDTH-1:0] commit_label;
  wire [              CMD_WIDTH-1:0] gather_entry;
  wire [              CMD_WIDTH-1:0] commit_entry;
  wire [              CMD_WIDTH-1:0] emit_entry;
  wire                               step_ready;
  wire                               step_go;
  wire                               step;
  wire                               overflow_now;
  wire                               final_go;
  wire                               row_end_now;
  wire                               drain_marker;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(CONTEXT_DEPTH+1)-1:0] context_count;
  wire [            LABEL_WIDTH-1:0] b0_sor;
  wire [  $clog2(STACK_DEPTH+1)-1:0] stack_depth;
  wire                               unused_run_row = |run_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // JOB CONTEXT
  csw_fifo #(
      .WIDTH(1),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(context_ready),
      .push_data(job_connect8),
      .pop_valid(context_valid),
      .pop_ready(context_pop),
      .pop_data(context_connect8),
      .count(context_count)
  );

  assign job_ready = context_ready && rst_n;

  // RUN INTAKE
  // The row end and the marker stay at the head of the run stream, seen but not taken,
  // until the walk of the row has ended.
  assign run_is_run = (run_kind == `CSW_CCL_RUN_RUN);
  assign run_is_row_end = (run_kind == `CSW_CCL_RUN_ROW_END);
  assign take_runs = (state_reg == STATE_WALK && a_count < RUN_QUEUE_DEPTH && !end_seen_reg) ||
      state_reg == STATE_DRAIN;
  assign take_row_end = (state_reg == STATE_WALK && row_done && !end_marker_reg) ||
      state_reg == STATE_DRAIN;
  assign take_marker = final_go || drain_marker;
  assign run_ready = (run_is_run ? take_runs : run_is_row_end ? take_row_end : take_marker) && rst_n;
  assign run_fire = run_valid && run_ready;
  assign run_push = run_fire && run_is_run && state_reg == STATE_WALK;
  assign run_entry = {
    run_start,
    run_end,
    {1'b0, run_end} + {{COORD_WIDTH{1'b0}}, connect8_reg},
    run_area,
    run_sum_x,
    run_sum_x2,
    run_sum_value
  };

  always @(posedge clk) begin
    if (!rst_n || state_reg == STATE_IDLE) begin
      end_seen_reg <= 1'b0;
    end else if (run_fire && !run_is_run) begin
      end_seen_reg <= 1'b0;
    end else if (state_reg == STATE_WALK && run_valid && !run_is_run) begin
      end_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (run_valid && !run_is_run && !end_seen_reg) begin
      end_marker_reg <= !run_is_row_end;
      end_error_reg  <= run_read_error;
    end
  end

  csw_ccl_walk_queue #(
      .WIDTH(RUN_ENTRY_WIDTH),
      .DEPTH(RUN_QUEUE_DEPTH)
  ) u_runs (
      .clk(clk),
      .rst_n(rst_n),
      .clear(state_reg != STATE_WALK),
      .push0_valid(run_push),
      .push0_data(run_entry),
      .push1_valid(1'b0),
      .push1_data({RUN_ENTRY_WIDTH{1'b0}}),
      .pop(step && take_a),
      .head(a_entry),
      .count(a_count)
  );

  assign {a_start, a_end, a_reach, a_area, a_sum_x, a_sum_x2, a_sum_value} = a_entry;

  // LOOKAHEAD
  assign tables_ok = tables_ready && !row_end_valid;
  assign b_pop = (step && take_b) || (row_done && state_reg == STATE_WALK);

  csw_ccl_walk_look #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_look (
      .clk(clk),
      .rst_n(rst_n),
      .flush(look_flush),
      .start(look_start),
      .start_count((state_reg == STATE_IDLE) ? {COUNT_WIDTH{1'b0}} : a_index_reg),
      .start_parity(row_reg[0]),
      .connect8(connect8_reg),
      .tables_ok(tables_ok),
      .wr_en(step && take_a),
      .wr_parity(row_reg[0]),
      .wr_index(a_index_reg[INDEX_WIDTH-1:0]),
      .wr_start(a_start),
      .wr_end(a_end),
      .wr_label(a_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
      .pop(b_pop),
      .b0_valid(b0_valid),
      .b0_done(b0_done),
      .b0_start(b0_start),
      .b0_end(b0_end),
      .b0_reach(b0_reach),
      .b0_sor(b0_sor),
      .b0_last(b0_last),
      .b1_valid(b1_valid),
      .b1_done(b1_done),
      .b1_sor(b1_sor),
      .b1_last(b1_last),
      .b1_same(b1_same),
      .first_valid(first_valid),
      .first_sor(first_sor),
      .first_last(first_last)
  );

  // STEP DECISION
  // One magnitude compare of the run ends and the two reach compares of the touch rule,
  // with the reach (end plus one in 8-connectivity) formed when a run is queued.
  assign a_present = (a_count != {RUN_QUEUE_COUNT_WIDTH{1'b0}});
  assign a_over = !a_present && end_seen_reg;
  assign b_present = b0_valid && !b0_done;
  assign b_over = b0_valid && b0_done;
  assign read_stop = a_over && end_marker_reg && end_error_reg;
  assign row_done = a_over && b_over && !read_stop;

  assign a_before = (a_end < b0_end);
  assign b_before = (b0_end < a_end);
  assign columns_touch = ({1'b0, b0_start} <= a_reach) && ({1'b0, a_start} <= b0_reach);
  assign take_a = a_present && (b_over || !b_before);
  assign take_b = b_present && (a_over || !a_before);
  assign touch = a_present && b_present && columns_touch;

  // CHAINS
  assign chain_open = a_touched_reg || b_touched_reg;
  assign a_in = a_touched_reg || touch;
  assign b_in = b_touched_reg || touch;
  assign a_keep = !take_a && a_in;
  assign b_keep = !take_b && b_in;
  assign fresh = take_a && !a_in;
  assign chain_end = (a_in || b_in) && !a_keep && !b_keep;

  // IN-ROW UNION
  // The class with the deeper stack entry wins. The class of b counts as the top entry
  // unless it has a single run, and the chain's class has an entry only as the stack top,
  // because entries of one root sit together on the stack.
  assign chain_on_stack = top_valid && (top_cur == chain_root_reg);
  assign top_is_class = top_valid && (top_cur == class_cur_reg);
  assign class_wins = !class_single_reg && !chain_on_stack;
  assign keep_chain = chain_open && !class_wins;
  assign union_now = touch && chain_open && (chain_root_reg != class_cur_reg);
  assign touched_root = keep_chain ? chain_root_reg : class_cur_reg;
  assign root_now = touch ? touched_root : chain_root_reg;
  assign class_cur_now = touch ? touched_root : class_cur_reg;
  assign class_touched_now = class_touched_reg || touch;
  assign a_label = a_in ? root_now : alloc_label;

  // CLASS END
  // A class ends at its last run: untouched it is complete, and touched it passes the
  // touched flag to the stack top when that entry has the same root.
  assign complete = take_b && b0_last && !class_touched_now;
  assign mark_below = take_b && b0_last && class_touched_now &&
      ((touch && keep_chain) ? chain_on_stack : top_is_class);
  assign pop_match = take_b && b0_last && b1_valid && !b1_done && top_valid && (top_sor == b1_sor);

  // CHAIN ACCUMULATOR
  // No chain is open at a fresh run, so the accumulator is empty and the same sum serves
  // the fresh commit.
  assign sum_xmin = acc_valid_reg ? acc_xmin_reg : a_start;
  assign sum_area = acc_area_reg + a_area;
  assign sum_x = acc_sum_x_reg + a_sum_x;
  assign sum_x2 = acc_sum_x2_reg + a_sum_x2;
  assign sum_value = acc_sum_value_reg + a_sum_value;
  assign commit_sums = take_a ? {sum_area, sum_x, sum_x2, sum_value} :
      {acc_area_reg, acc_sum_x_reg, acc_sum_x2_reg, acc_sum_value_reg};
  assign commit_xmin = take_a ? sum_xmin : acc_xmin_reg;
  assign commit_xmax = take_a ? a_end : acc_xmax_reg;
  assign commit_label = fresh ? alloc_label : root_now;

  // COMMANDS
  assign gather_entry = {
    `CSW_CCL_CMD_GATHER, merge_loser, 1'b0, row_reg, {(2 * COORD_WIDTH + SUMS_WIDTH + 2) {1'b0}}
  };
  assign commit_entry = {
    `CSW_CCL_CMD_COMMIT, commit_label, fresh, row_reg, commit_xmin, commit_xmax, commit_sums, 2'b00
  };
  assign emit_entry = {
    `CSW_CCL_CMD_EMIT, class_cur_reg, 1'b0, row_reg, {(2 * COORD_WIDTH + SUMS_WIDTH + 2) {1'b0}}
  };
  assign marker_entry = {
    `CSW_CCL_CMD_MARKER,
    {LABEL_WIDTH{1'b0}},
    1'b0,
    row_reg,
    {(2 * COORD_WIDTH + SUMS_WIDTH) {1'b0}},
    (state_reg == STATE_DRAIN) && run_read_error,
    overflow_reg
  };

  assign cmd_room_one = (cmd_count < CMD_QUEUE_DEPTH);
  assign cmd_room_two = (cmd_count < CMD_QUEUE_DEPTH - 1);
  assign cmd_push0 = (step && (union_now || chain_end || fresh || complete)) || marker_push;
  assign cmd_push1 = step && union_now && (chain_end || fresh);
  assign cmd_entry0 = marker_push ? marker_entry : union_now ? gather_entry :
      (chain_end || fresh) ? commit_entry : emit_entry;
  assign cmd_entry1 = commit_entry;
  assign cmd_pop = cmd_valid && cmd_ready;

  csw_ccl_walk_queue #(
      .WIDTH(CMD_WIDTH),
      .DEPTH(CMD_QUEUE_DEPTH)
  ) u_commands (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push0_valid(cmd_push0),
      .push0_data(cmd_entry0),
      .push1_valid(cmd_push1),
      .push1_data(cmd_entry1),
      .pop(cmd_pop),
      .head(cmd_head),
      .count(cmd_count)
  );

  assign cmd_valid = (cmd_count != {CMD_QUEUE_COUNT_WIDTH{1'b0}}) && rst_n;
  assign {cmd_kind, cmd_label, cmd_fresh, cmd_row, cmd_xmin, cmd_xmax, cmd_area, cmd_sum_x,
          cmd_sum_x2, cmd_sum_value, cmd_read_error, cmd_label_overflow} = cmd_head;

  // OPEN-CLASS STACK
  // The class of the current b is held apart from the stack. It is pushed when its run is
  // taken and the next run starts another class, and an entry is popped into it when the
  // next run continues the class on top.
  assign stack_clear = (state_reg != STATE_WALK);
  assign stack_push = step && take_b && !b0_last && !b1_same;
  assign stack_pop = step && pop_match;
  assign stack_mark = step && mark_below && !pop_match;

  csw_ccl_walk_stack #(
      .LABEL_WIDTH(LABEL_WIDTH),
      .DEPTH(STACK_DEPTH)
  ) u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(stack_clear),
      .push(stack_push),
      .push_sor(class_sor_reg),
      .push_cur(class_cur_now),
      .push_touched(class_touched_now),
      .pop(stack_pop),
      .mark_top(stack_mark),
      .top_valid(top_valid),
      .top_sor(top_sor),
      .top_cur(top_cur),
      .top_touched(top_touched),
      .depth(stack_depth)
  );

  // STEP
  // A step waits for room for two commands, the next previous-row run when it takes b, and a
  // label when it takes a fresh run. An allocation that finds every label live is the label
  // overflow, and the step does not take place. The stack top needs no wait, because the
  // stack refills its flops faster than one pop a cycle can empty them.
  assign step_ready = (state_reg == STATE_WALK) && (a_present || a_over) && b0_valid &&
      !(a_over && b_over) && !read_stop;
  assign step_go = step_ready && cmd_room_two && (!take_b || b1_valid);
  assign overflow_now = step_go && fresh && alloc_exhausted;
  assign step = step_go && (!fresh || (alloc_valid && !alloc_exhausted));

  // LABEL REQUESTS
  assign alloc_take = step && fresh;
  assign free_valid = step && complete;
  assign free_label = class_sor_reg;
  assign merge_valid = step && union_now;
  assign merge_parity = row_reg[0];
  assign merge_loser = keep_chain ? class_cur_reg : chain_root_reg;
  assign merge_winner = touched_root;
  assign lastrun_wr_en = step && take_a;
  assign lastrun_wr_parity = row_reg[0];
  assign lastrun_wr_label = a_label;
  assign lastrun_wr_index = a_index_reg[INDEX_WIDTH-1:0];
  assign row_end_now = (state_reg == STATE_WALK) && row_done;
  assign row_end_valid = (row_end_pending_reg || row_end_now) && rst_n;
  assign row_end_parity = row_end_pending_reg ? row_end_parity_reg : row_reg[0];

  // RUN AND CHAIN STATE
  always @(posedge clk) begin
    if (!rst_n || state_reg != STATE_WALK || row_done) begin
      a_index_reg   <= {COUNT_WIDTH{1'b0}};
      a_touched_reg <= 1'b0;
      b_touched_reg <= 1'b0;
      acc_valid_reg <= 1'b0;
    end else if (step) begin
      a_index_reg   <= a_index_reg + {{(COUNT_WIDTH - 1) {1'b0}}, take_a};
      a_touched_reg <= a_keep;
      b_touched_reg <= b_keep;
      acc_valid_reg <= !chain_end && !fresh && (acc_valid_reg || take_a);
    end
  end

  always @(posedge clk) begin
    if (step) begin
      chain_root_reg <= root_now;
      if (chain_end || fresh) begin
        acc_area_reg      <= {AREA_WIDTH{1'b0}};
        acc_sum_x_reg     <= {SUM_X_WIDTH{1'b0}};
        acc_sum_x2_reg    <= {SUM_X2_WIDTH{1'b0}};
        acc_sum_value_reg <= {SUM_VALUE_WIDTH{1'b0}};
      end else if (take_a) begin
        acc_xmin_reg      <= sum_xmin;
        acc_xmax_reg      <= a_end;
        acc_area_reg      <= sum_area;
        acc_sum_x_reg     <= sum_x;
        acc_sum_x2_reg    <= sum_x2;
        acc_sum_value_reg <= sum_value;
      end
    end else if (state_reg != STATE_WALK || row_done) begin
      acc_area_reg      <= {AREA_WIDTH{1'b0}};
      acc_sum_x_reg     <= {SUM_X_WIDTH{1'b0}};
      acc_sum_x2_reg    <= {SUM_X2_WIDTH{1'b0}};
      acc_sum_value_reg <= {SUM_VALUE_WIDTH{1'b0}};
    end
  end

  // CLASS STATE
  always @(posedge clk) begin
    if (first_valid) begin
      class_sor_reg     <= first_sor;
      class_cur_reg     <= first_sor;
      class_touched_reg <= 1'b0;
      class_single_reg  <= first_last;
    end else if (step) begin
      if (!take_b || (!b0_last && b1_same)) begin
        class_cur_reg     <= class_cur_now;
        class_touched_reg <= class_touched_now;
        class_single_reg  <= class_single_reg && !take_b;
      end else if (pop_match) begin
        class_sor_reg     <= top_sor;
        class_cur_reg     <= top_cur;
        class_touched_reg <= top_touched || mark_below;
        class_single_reg  <= 1'b0;
      end else begin
        class_sor_reg     <= b1_sor;
        class_cur_reg     <= b1_sor;
        class_touched_reg <= 1'b0;
        class_single_reg  <= b1_last;
      end
    end
  end

  // JOB SEQUENCE
  assign final_go = (state_reg == STATE_FINAL) && !row_end_pending_reg && tables_ready &&
      cmd_room_one;
  assign drain_marker = (state_reg == STATE_DRAIN) && cmd_room_one;
  assign marker_push = final_go || (drain_marker && run_valid && !run_is_run && !run_is_row_end);
  assign look_start = (state_reg == STATE_IDLE && context_valid) ||
      (state_reg == STATE_WALK && row_done && !end_marker_reg);
  assign look_flush = (state_reg != STATE_WALK) && (state_reg != STATE_IDLE);
  assign context_pop = (final_go) || (state_reg == STATE_SETTLE && tables_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= STATE_IDLE;
      overflow_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          overflow_reg <= 1'b0;
          if (context_valid) begin
            state_reg <= STATE_WALK;
          end
        end
        STATE_WALK: begin
          if (overflow_now) begin
            overflow_reg <= 1'b1;
            state_reg    <= STATE_DRAIN;
          end else if (read_stop) begin
            state_reg <= STATE_DRAIN;
          end else if (row_done && end_marker_reg) begin
            state_reg <= STATE_FINAL;
          end
        end
        STATE_FINAL: begin
          if (final_go) begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_DRAIN: begin
          if (marker_push) begin
            state_reg <= STATE_REBUILD;
          end
        end
        STATE_REBUILD: begin
          if (rebuild_valid && rebuild_ready) begin
            state_reg <= STATE_SETTLE;
          end
        end
        STATE_SETTLE: begin
          if (tables_ready) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  assign rebuild_valid = (state_reg == STATE_REBUILD) && !row_end_pending_reg && tables_ready && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_end_pending_reg <= 1'b0;
    end else if (row_end_ready) begin
      row_end_pending_reg <= 1'b0;
    end else if (row_end_now) begin
      row_end_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE) begin
      row_reg      <= {COORD_WIDTH{1'b0}};
      connect8_reg <= context_connect8;
    end else if (state_reg == STATE_WALK && row_done) begin
      row_end_parity_reg <= row_reg[0];
      row_reg            <= row_reg + 1'b1;
    end
  end

endmodule
