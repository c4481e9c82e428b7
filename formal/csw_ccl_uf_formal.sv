// Walk, label and statistics units wired as in the block, at a small width and pool.
`include "csw_ccl_defs.vh"

module csw_ccl_uf_formal #(
    parameter MAX_WIDTH = 8,
    parameter LABELS = 8,
    parameter PROGRESS = 0,  // record side always ready and runs always offered
    parameter CHECK_SUMS = 1,  // sums, marker and end-of-row properties
    parameter CHECK_LEDGER = 1,  // walk ledger property
    parameter TOTAL_WIDTH = 12,
    parameter SUM_X_BITS = 6,
    parameter SUM_VALUE_BITS = 6
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire                                    job_push,
    input wire                                    job_connect8,
    input wire                                    run_valid,
    input wire [     `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind,
    input wire                                    run_read_error,
    input wire [        `CSW_CCL_COORD_WIDTH-1:0] run_start,
    input wire [        `CSW_CCL_COORD_WIDTH-1:0] run_end,
    input wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] run_area,
    input wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x,
    input wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2,
    input wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value,
    input wire                                    rec_ready
);

  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam RUN_INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam COUNT_WIDTH = 5;
  localparam TIME_WIDTH = 7;
  localparam [TIME_WIDTH-1:0] TIME_MAX = {TIME_WIDTH{1'b1}};
  localparam REFILL = `CSW_CCL_REFILL_LATENCY;
  // Cycles of a row end beyond its longer log walk: the two-cycle log read and the
  // parent write stage behind it
  localparam ROW_END_EXTRA = 4;

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
`define CSW_FORMAL_FAIL
`else
`define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // UNITS UNDER PROOF
  wire                                    job_ready;
  wire                                    run_ready;
  wire [                 COORD_WIDTH-1:0] run_row;
  wire                                    alloc_valid;
  wire [                 LABEL_WIDTH-1:0] alloc_label;
  wire                                    alloc_exhausted;
  wire                                    alloc_take;
  wire                                    free_valid;
  wire [                 LABEL_WIDTH-1:0] free_label;
  wire                                    parent_rd_en;
  wire [                 LABEL_WIDTH-1:0] parent_rd_label;
  wire [                 LABEL_WIDTH-1:0] parent_rd_root;
  wire                                    lastrun_rd_en;
  wire                                    lastrun_rd_parity;
  wire [                 LABEL_WIDTH-1:0] lastrun_rd_label;
  wire [             RUN_INDEX_WIDTH-1:0] lastrun_rd_index;
  wire                                    lastrun_wr_en;
  wire                                    lastrun_wr_parity;
  wire [                 LABEL_WIDTH-1:0] lastrun_wr_label;
  wire [             RUN_INDEX_WIDTH-1:0] lastrun_wr_index;
  wire                                    merge_valid;
  wire                                    merge_parity;
  wire [                 LABEL_WIDTH-1:0] merge_loser;
  wire [                 LABEL_WIDTH-1:0] merge_winner;
  wire                                    row_end_valid;
  wire                                    row_end_parity;
  wire                                    row_end_ready;
  wire                                    rebuild_valid;
  wire                                    rebuild_ready;
  wire                                    tables_ready;
  wire                                    init_done;
  wire                                    cmd_valid;
  wire                                    cmd_ready;
  wire [     `CSW_CCL_CMD_KIND_WIDTH-1:0] cmd_kind;
  wire [                 LABEL_WIDTH-1:0] cmd_label;
  wire                                    cmd_fresh;
  wire [                 COORD_WIDTH-1:0] cmd_row;
  wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] cmd_area;
  wire [                 COORD_WIDTH-1:0] cmd_xmin;
  wire [                 COORD_WIDTH-1:0] cmd_xmax;
  wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] cmd_sum_x;
  wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] cmd_sum_x2;
  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] cmd_sum_value;
  wire                                    cmd_read_error;
  wire                                    cmd_label_overflow;
  wire                                    rec_valid;
  wire                                    rec_marker;
  wire                                    rec_read_error;
  wire                                    rec_label_overflow;
  wire [         `CSW_CCL_AREA_WIDTH-1:0] rec_area;
  wire [                 COORD_WIDTH-1:0] rec_xmin;
  wire [                 COORD_WIDTH-1:0] rec_xmax;
  wire [                 COORD_WIDTH-1:0] rec_ymin;
  wire [                 COORD_WIDTH-1:0] rec_ymax;
  wire [        `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_x;
  wire [        `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_y;
  wire [       `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_x2;
  wire [       `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_y2;
  wire [       `CSW_CCL_SUM_XY_WIDTH-1:0] rec_sum_xy;
  wire [    `CSW_CCL_SUM_VALUE_WIDTH-1:0] rec_sum_value;

  csw_ccl_walk #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_connect8(job_connect8),
      .job_ready(job_ready),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_kind(run_kind),
      .run_read_error(run_read_error),
      .run_row(run_row),
      .run_start(run_start),
      .run_end(run_end),
      .run_area(run_area),
      .run_sum_x(run_sum_x),
      .run_sum_x2(run_sum_x2),
      .run_sum_value(run_sum_value),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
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
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_label(cmd_label),
      .cmd_fresh(cmd_fresh),
      .cmd_row(cmd_row),
      .cmd_area(cmd_area),
      .cmd_xmin(cmd_xmin),
      .cmd_xmax(cmd_xmax),
      .cmd_sum_x(cmd_sum_x),
      .cmd_sum_x2(cmd_sum_x2),
      .cmd_sum_value(cmd_sum_value),
      .cmd_read_error(cmd_read_error),
      .cmd_label_overflow(cmd_label_overflow)
  );

  csw_ccl_labels #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_labels (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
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
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .init_done(init_done)
  );

  csw_ccl_stats #(
      .LABELS(LABELS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_label(cmd_label),
      .cmd_fresh(cmd_fresh),
      .cmd_row(cmd_row),
      .cmd_area(cmd_area),
      .cmd_xmin(cmd_xmin),
      .cmd_xmax(cmd_xmax),
      .cmd_sum_x(cmd_sum_x),
      .cmd_sum_x2(cmd_sum_x2),
      .cmd_sum_value(cmd_sum_value),
      .cmd_read_error(cmd_read_error),
      .cmd_label_overflow(cmd_label_overflow),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_marker(rec_marker),
      .rec_read_error(rec_read_error),
      .rec_label_overflow(rec_label_overflow),
      .rec_area(rec_area),
      .rec_xmin(rec_xmin),
      .rec_xmax(rec_xmax),
      .rec_ymin(rec_ymin),
      .rec_ymax(rec_ymax),
      .rec_sum_x(rec_sum_x),
      .rec_sum_y(rec_sum_y),
      .rec_sum_x2(rec_sum_x2),
      .rec_sum_y2(rec_sum_y2),
      .rec_sum_xy(rec_sum_xy),
      .rec_sum_value(rec_sum_value)
  );

  // RESET
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire checking = rst_n && started_reg;

`ifdef FORMAL
  always @(*) begin
    assume (rst_n == started_reg);
  end
`endif

  // HANDSHAKES
  wire job_fire = job_push && job_ready;
  wire run_fire = run_valid && run_ready;
  wire run_is_run = (run_kind == `CSW_CCL_RUN_RUN);
  wire run_is_row_end = (run_kind == `CSW_CCL_RUN_ROW_END);
  wire run_is_marker = (run_kind == `CSW_CCL_RUN_MARKER);
  wire run_data_fire = run_fire && run_is_run;
  wire row_end_fire = run_fire && run_is_row_end;
  wire run_marker_fire = run_fire && run_is_marker;
  wire rec_fire = rec_valid && rec_ready;
  wire rec_data_fire = rec_fire && !rec_marker;
  wire rec_marker_fire = rec_fire && rec_marker;

  // JOB AND STREAM STATE
  // A job is open from its push until its marker leaves the statistics unit, and its
  // stream is open until the walk takes the run stream's marker.
  reg                   job_open_reg;
  reg                   stream_open_reg;
  reg                   row_has_run_reg;
  reg [COORD_WIDTH-1:0] row_last_end_reg;
  reg [COORD_WIDTH-1:0] row_index_reg;
  reg                   marker_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg <= 1'b0;
      stream_open_reg <= 1'b0;
      row_has_run_reg <= 1'b0;
      row_index_reg <= {COORD_WIDTH{1'b0}};
      marker_error_reg <= 1'b0;
    end else begin
      if (job_fire) begin
        job_open_reg <= 1'b1;
        stream_open_reg <= 1'b1;
        row_has_run_reg <= 1'b0;
        row_index_reg <= {COORD_WIDTH{1'b0}};
      end else if (rec_marker_fire) begin
        job_open_reg <= 1'b0;
      end
      if (run_data_fire) begin
        row_has_run_reg <= 1'b1;
      end else if (row_end_fire) begin
        row_has_run_reg <= 1'b0;
        row_index_reg <= row_index_reg + 1'b1;
      end else if (run_marker_fire) begin
        stream_open_reg <= 1'b0;
        marker_error_reg <= run_read_error;
      end
    end
    if (run_data_fire) begin
      row_last_end_reg <= run_end;
    end
  end

  assign run_row = row_index_reg;

  // INPUT RULES
  // A job is pushed after the pool fill and only while no other job is open. Runs come
  // only for an open stream, in raster order with a gap of at least one column between
  // runs of a row, inside MAX_WIDTH, with their pixel count as area and narrow sums. A
  // marker without a read error ends a row, and one with an error may cut a row. Every
  // entry holds its payload until taken.
  wire run_stable;

  csw_formal_hold #(
      .WIDTH(`CSW_CCL_RUN_KIND_WIDTH + 1 + 2 * COORD_WIDTH + `CSW_CCL_ROW_AREA_WIDTH +
             `CSW_CCL_ROW_SUM_X_WIDTH + `CSW_CCL_ROW_SUM_X2_WIDTH +
             `CSW_CCL_ROW_SUM_VALUE_WIDTH)
  ) u_run_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(run_valid),
      .ready(run_ready),
      .payload({
        run_kind,
        run_read_error,
        run_start,
        run_end,
        run_area,
        run_sum_x,
        run_sum_x2,
        run_sum_value
      }),
      .stable(run_stable),
      .held_reg(),
      .payload_reg()
  );

  wire run_columns_legal = (run_start <= run_end) && (run_end < MAX_WIDTH) &&
      (!row_has_run_reg || run_start >= row_last_end_reg + 2'd2);
  wire run_sums_legal = (run_area == run_end - run_start + 1'b1) &&
      ((run_sum_x >> SUM_X_BITS) == 0) && ((run_sum_value >> SUM_VALUE_BITS) == 0);
  wire run_entry_legal = run_is_run ? (run_columns_legal && run_sums_legal && !run_read_error) :
      run_is_row_end ? !run_read_error :
      run_is_marker ? (run_read_error || (!row_has_run_reg && row_index_reg != 0)) : 1'b0;

  wire job_legal = !job_push || (job_ready && init_done && !job_open_reg);
  wire run_legal = !run_valid || (stream_open_reg && run_entry_legal);
  wire offer_legal = !PROGRESS || (rec_ready && (!stream_open_reg || run_valid));

  assume_job : assume property (@(posedge clk) !checking || job_legal) `CSW_FORMAL_FAIL;
  assume_run : assume property (@(posedge clk) !checking || run_legal) `CSW_FORMAL_FAIL;
  assume_run_stable : assume property (@(posedge clk) !checking || run_stable) `CSW_FORMAL_FAIL;
  assume_offer : assume property (@(posedge clk) !checking || offer_legal) `CSW_FORMAL_FAIL;

  // RUNNING TOTALS
  // What the job's accepted runs brought in, less what its emitted records carried out,
  // cleared when the job's marker leaves.
  reg [TOTAL_WIDTH-1:0] area_total_reg;
  reg [TOTAL_WIDTH-1:0] sum_x_total_reg;
  reg [TOTAL_WIDTH-1:0] sum_value_total_reg;

  always @(posedge clk) begin
    if (!rst_n || rec_marker_fire) begin
      area_total_reg <= {TOTAL_WIDTH{1'b0}};
      sum_x_total_reg <= {TOTAL_WIDTH{1'b0}};
      sum_value_total_reg <= {TOTAL_WIDTH{1'b0}};
    end else begin
      area_total_reg <= area_total_reg +
          (run_data_fire ? run_area[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}}) -
          (rec_data_fire ? rec_area[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}});
      sum_x_total_reg <= sum_x_total_reg +
          (run_data_fire ? run_sum_x[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}}) -
          (rec_data_fire ? rec_sum_x[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}});
      sum_value_total_reg <= sum_value_total_reg +
          (run_data_fire ? run_sum_value[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}}) -
          (rec_data_fire ? rec_sum_value[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}});
    end
  end

  wire marker_clean = rec_marker_fire && !rec_read_error && !rec_label_overflow;

  // WALK LEDGER
  // The run sums the walk's steps have taken, less the chain deltas it has committed, are
  // what its chain accumulator holds. A job stopped by a read error or a label overflow
  // drops its accumulator, so the ledger is not checked after the stop.
  localparam SUMS_WIDTH = `CSW_CCL_ROW_AREA_WIDTH + `CSW_CCL_ROW_SUM_X_WIDTH +
      `CSW_CCL_ROW_SUM_X2_WIDTH + `CSW_CCL_ROW_SUM_VALUE_WIDTH;
  localparam COMMIT_AREA_LSB = SUMS_WIDTH - `CSW_CCL_ROW_AREA_WIDTH;
  localparam COMMIT_SUM_X_LSB = `CSW_CCL_ROW_SUM_X2_WIDTH + `CSW_CCL_ROW_SUM_VALUE_WIDTH;

  wire                  walk_take = u_walk.step && u_walk.take_a;
  wire                  walk_commit = u_walk.step && (u_walk.chain_end || u_walk.fresh);
  wire [SUMS_WIDTH-1:0] walk_commit_sums = u_walk.commit_sums;
  reg                   walk_ledger_valid_reg;
  reg [TOTAL_WIDTH-1:0] walk_area_reg;
  reg [TOTAL_WIDTH-1:0] walk_sum_x_reg;
  reg [TOTAL_WIDTH-1:0] walk_sum_value_reg;

  always @(posedge clk) begin
    if (!rst_n || job_fire) begin
      walk_ledger_valid_reg <= rst_n;
      walk_area_reg <= {TOTAL_WIDTH{1'b0}};
      walk_sum_x_reg <= {TOTAL_WIDTH{1'b0}};
      walk_sum_value_reg <= {TOTAL_WIDTH{1'b0}};
    end else begin
      if (u_walk.state_reg == 3'd3) begin
        walk_ledger_valid_reg <= 1'b0;
      end
      walk_area_reg <= walk_area_reg +
          (walk_take ? u_walk.a_area[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}}) -
          (walk_commit ? walk_commit_sums[COMMIT_AREA_LSB+:TOTAL_WIDTH] : {TOTAL_WIDTH{1'b0}});
      walk_sum_x_reg <= walk_sum_x_reg +
          (walk_take ? u_walk.a_sum_x[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}}) -
          (walk_commit ? walk_commit_sums[COMMIT_SUM_X_LSB+:TOTAL_WIDTH] : {TOTAL_WIDTH{1'b0}});
      walk_sum_value_reg <= walk_sum_value_reg +
          (walk_take ? u_walk.a_sum_value[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}}) -
          (walk_commit ? walk_commit_sums[TOTAL_WIDTH-1:0] : {TOTAL_WIDTH{1'b0}});
    end
  end

  wire walk_ledger_match = (walk_area_reg == u_walk.acc_area_reg[TOTAL_WIDTH-1:0]) &&
      (walk_sum_x_reg == u_walk.acc_sum_x_reg[TOTAL_WIDTH-1:0]) &&
      (walk_sum_value_reg == u_walk.acc_sum_value_reg[TOTAL_WIDTH-1:0]);

  // ROW ACCOUNTS
  // Runs and unions of the current row and the rows before it, cleared at each push.
  // They give the bounds of the row walk and of the end-of-row work.
  reg [COUNT_WIDTH-1:0] runs_row_reg;
  reg [COUNT_WIDTH-1:0] runs_prev_reg;
  reg [COUNT_WIDTH-1:0] merges_row_reg;
  reg [COUNT_WIDTH-1:0] merges_prev_reg;
  reg [COUNT_WIDTH-1:0] merges_prev2_reg;

  always @(posedge clk) begin
    if (!rst_n || job_fire) begin
      runs_row_reg <= {COUNT_WIDTH{1'b0}};
      runs_prev_reg <= {COUNT_WIDTH{1'b0}};
      merges_row_reg <= {COUNT_WIDTH{1'b0}};
      merges_prev_reg <= {COUNT_WIDTH{1'b0}};
      merges_prev2_reg <= {COUNT_WIDTH{1'b0}};
    end else if (row_end_fire) begin
      runs_row_reg <= {COUNT_WIDTH{1'b0}};
      runs_prev_reg <= runs_row_reg;
      merges_row_reg <= {COUNT_WIDTH{1'b0}};
      merges_prev_reg <= merges_row_reg + {{(COUNT_WIDTH - 1) {1'b0}}, merge_valid};
      merges_prev2_reg <= merges_prev_reg;
    end else begin
      runs_row_reg <= runs_row_reg + {{(COUNT_WIDTH - 1) {1'b0}}, run_data_fire};
      merges_row_reg <= merges_row_reg + {{(COUNT_WIDTH - 1) {1'b0}}, merge_valid};
    end
  end

  wire [COUNT_WIDTH-1:0] merges_back = (merges_prev_reg > merges_prev2_reg) ? merges_prev_reg :
      merges_prev2_reg;
  wire [COUNT_WIDTH-1:0] merges_now = (merges_row_reg > merges_prev_reg) ? merges_row_reg :
      merges_prev_reg;

  // ROW TIME
  // A row is timed from the cycle after the previous row end was taken (row 0 from the
  // first cycle its stream is offered) to the cycle its own row end is taken, inclusive.
  reg [TIME_WIDTH-1:0] row_time_reg;

  always @(posedge clk) begin
    if (!rst_n || !stream_open_reg || row_end_fire) begin
      row_time_reg <= {TIME_WIDTH{1'b0}};
    end else if (row_time_reg != TIME_MAX) begin
      row_time_reg <= row_time_reg + 1'b1;
    end
  end

  wire [TIME_WIDTH:0] row_bound = runs_row_reg + runs_prev_reg + merges_back + REFILL;

  // WALK STALL
  // Cycles in a row walk or the final wait in which the walk neither steps, ends the row
  // nor sends the marker.
  wire walk_busy = (u_walk.state_reg == 3'd1) || (u_walk.state_reg == 3'd2);
  wire walk_moves = u_walk.step || u_walk.row_end_now || u_walk.final_go;
  reg [TIME_WIDTH-1:0] stall_reg;

  always @(posedge clk) begin
    if (!rst_n || !walk_busy || walk_moves) begin
      stall_reg <= {TIME_WIDTH{1'b0}};
    end else if (stall_reg != TIME_MAX) begin
      stall_reg <= stall_reg + 1'b1;
    end
  end

  wire [TIME_WIDTH:0] stall_bound = merges_back + REFILL;

  // END-OF-ROW WORK
  // From the cycle a row end is handed to the label unit, its tables stay busy for the
  // longer of the two log walks plus ROW_END_EXTRA cycles.
  wire                 row_end_take = row_end_valid && row_end_ready;
  reg                  row_end_busy_reg;
  reg [TIME_WIDTH-1:0] row_end_time_reg;
  reg [COUNT_WIDTH-1:0] row_end_work_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_end_busy_reg <= 1'b0;
      row_end_time_reg <= {TIME_WIDTH{1'b0}};
    end else if (row_end_take) begin
      row_end_busy_reg <= 1'b1;
      row_end_time_reg <= {TIME_WIDTH{1'b0}};
    end else if (tables_ready) begin
      row_end_busy_reg <= 1'b0;
    end else if (row_end_time_reg != TIME_MAX) begin
      row_end_time_reg <= row_end_time_reg + 1'b1;
    end
    if (row_end_take) begin
      row_end_work_reg <= merges_now;
    end
  end

  wire [TIME_WIDTH:0] row_end_bound = row_end_work_reg + ROW_END_EXTRA;

  // PROPERTIES
  // Sums of an error-free job
  assert_area : assert property (@(posedge clk) !checking || !CHECK_SUMS || !marker_clean ||
      area_total_reg == 0) `CSW_FORMAL_FAIL;
  assert_sum_x : assert property (@(posedge clk) !checking || !CHECK_SUMS || !marker_clean ||
      sum_x_total_reg == 0) `CSW_FORMAL_FAIL;
  assert_sum_value : assert property (@(posedge clk) !checking || !CHECK_SUMS ||
      !marker_clean || sum_value_total_reg == 0) `CSW_FORMAL_FAIL;

  // Chain sums of the walk, in every cycle of a job that has not been stopped
  assert_walk_ledger : assert property (@(posedge clk) !checking || !CHECK_LEDGER ||
      !job_open_reg || !walk_ledger_valid_reg || walk_ledger_match) `CSW_FORMAL_FAIL;

  // Records and markers belong to the open job
  assert_record_in_job : assert property (@(posedge clk) !checking || !CHECK_SUMS ||
      !rec_valid || job_open_reg) `CSW_FORMAL_FAIL;
  assert_marker_last : assert property (@(posedge clk) !checking || !CHECK_SUMS ||
      !rec_marker_fire || !stream_open_reg) `CSW_FORMAL_FAIL;
  assert_marker_error : assert property (@(posedge clk) !checking || !CHECK_SUMS ||
      !rec_marker_fire || rec_read_error == marker_error_reg) `CSW_FORMAL_FAIL;

  // End-of-row work
  assert_row_end_time : assert property (@(posedge clk) !checking || !CHECK_SUMS ||
      !row_end_busy_reg || tables_ready || row_end_time_reg < row_end_bound) `CSW_FORMAL_FAIL;

  // Walk progress, with the record side ready and runs offered
  assert_row_time : assert property (@(posedge clk) !checking || !PROGRESS || !row_end_fire ||
      row_time_reg + 1'b1 <= row_bound) `CSW_FORMAL_FAIL;
  assert_stall : assert property (@(posedge clk) !checking || !PROGRESS ||
      stall_reg <= stall_bound) `CSW_FORMAL_FAIL;

  // REACH
  reg job_union_reg;
  reg job_record_reg;

  always @(posedge clk) begin
    if (!rst_n || job_fire) begin
      job_union_reg  <= 1'b0;
      job_record_reg <= 1'b0;
    end else begin
      job_union_reg  <= job_union_reg || merge_valid;
      job_record_reg <= job_record_reg || rec_data_fire;
    end
  end

  cover_clean_records : cover property (@(posedge clk) checking && marker_clean &&
      job_record_reg);
  cover_row_end_work : cover property (@(posedge clk) checking && row_end_busy_reg &&
      !tables_ready && row_end_work_reg != 0);
  cover_error_marker : cover property (@(posedge clk) checking && rec_marker_fire &&
      rec_read_error);

  // A job with a union ends with its marker about 58 cycles after reset, beyond the depth
  // of the reach task.
`ifdef CSW_CCL_UF_DEEP
  cover_clean_union : cover property (@(posedge clk) checking && marker_clean && job_union_reg);
`endif

endmodule
