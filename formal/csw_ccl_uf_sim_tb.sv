`timescale 1ns / 1ps
`include "csw_ccl_defs.vh"

module tb;

  parameter CYCLES = 100000;

  localparam MAX_WIDTH = 8;
  localparam LABELS = 8;
  localparam WATCHDOG_CYCLES = CYCLES + 1000;
  // Longest row-end work and walk stall at this pool: every label a loser
  localparam ROW_END_LIMIT = LABELS + 4;
  localparam STALL_LIMIT = LABELS + `CSW_CCL_REFILL_LATENCY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int sva_failures = 0;

  // HARNESSES
  // Harness 0 takes free backpressure and gaps, harness 1 the progress rules.
  genvar index;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_uf
      wire                                    job_push;
      wire                                    job_connect8;
      wire                                    run_valid;
      wire [     `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind;
      wire                                    run_read_error;
      wire [        `CSW_CCL_COORD_WIDTH-1:0] run_start;
      wire [        `CSW_CCL_COORD_WIDTH-1:0] run_end;
      wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] run_area;
      wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x;
      wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2;
      wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value;
      wire                                    rec_ready;

      csw_ccl_uf_formal #(
          .MAX_WIDTH(MAX_WIDTH),
          .LABELS(LABELS),
          .PROGRESS(index)
      ) u_harness (
          .clk(clk),
          .rst_n(rst_n),
          .job_push(job_push),
          .job_connect8(job_connect8),
          .run_valid(run_valid),
          .run_kind(run_kind),
          .run_read_error(run_read_error),
          .run_start(run_start),
          .run_end(run_end),
          .run_area(run_area),
          .run_sum_x(run_sum_x),
          .run_sum_x2(run_sum_x2),
          .run_sum_value(run_sum_value),
          .rec_ready(rec_ready)
      );

      csw_ccl_uf_sim_stream #(
          .MAX_WIDTH(MAX_WIDTH),
          .PROGRESS(index)
      ) u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .job_ready(u_harness.job_ready),
          .init_done(u_harness.init_done),
          .job_open(u_harness.job_open_reg),
          .stream_open(u_harness.stream_open_reg),
          .run_ready(u_harness.run_ready),
          .job_push(job_push),
          .job_connect8(job_connect8),
          .run_valid(run_valid),
          .run_kind(run_kind),
          .run_read_error(run_read_error),
          .run_start(run_start),
          .run_end(run_end),
          .run_area(run_area),
          .run_sum_x(run_sum_x),
          .run_sum_x2(run_sum_x2),
          .run_sum_value(run_sum_value),
          .rec_ready(rec_ready)
      );

      // CONCURRENT FORMS OF THE HARNESS PROPERTIES
      sva_sums :
      assert property (@(posedge clk) disable iff (!u_harness.checking) u_harness.marker_clean |->
          u_harness.area_total_reg == 0 && u_harness.sum_x_total_reg == 0 &&
          u_harness.sum_value_total_reg == 0)
      else begin
        sva_failures++;
        $error("%m failed");
      end

      sva_walk_ledger :
      assert property (@(posedge clk) disable iff (!u_harness.checking)
          u_harness.job_open_reg && u_harness.walk_ledger_valid_reg |->
          u_harness.walk_ledger_match)
      else begin
        sva_failures++;
        $error("%m failed");
      end

      sva_record_in_job :
      assert property (@(posedge clk) disable iff (!u_harness.checking) u_harness.rec_valid |->
          u_harness.job_open_reg)
      else begin
        sva_failures++;
        $error("%m failed");
      end

      sva_marker :
      assert property (@(posedge clk) disable iff (!u_harness.checking)
          u_harness.rec_marker_fire |-> !u_harness.stream_open_reg &&
          u_harness.rec_read_error == u_harness.marker_error_reg)
      else begin
        sva_failures++;
        $error("%m failed");
      end

      // Hierarchical names inside a ranged delay do not resolve in the coverage
      // build, so the two properties with one read the harness through wires.
      wire harness_checking = u_harness.checking;
      wire harness_row_end_take = u_harness.row_end_take;
      wire harness_tables_ready = u_harness.tables_ready;
      wire harness_walk_busy = u_harness.walk_busy;
      wire harness_walk_moves = u_harness.walk_moves;

      sva_row_end_work :
      assert property (@(posedge clk) disable iff (!harness_checking)
          harness_row_end_take |=> ##[0:ROW_END_LIMIT-1] harness_tables_ready)
      else begin
        sva_failures++;
        $error("%m failed");
      end

      sva_row_end_time :
      assert property (@(posedge clk) disable iff (!u_harness.checking)
          u_harness.row_end_busy_reg && !u_harness.tables_ready |->
          u_harness.row_end_time_reg < u_harness.row_end_bound)
      else begin
        sva_failures++;
        $error("%m failed");
      end

      if (index == 1) begin : g_progress
        sva_row_time :
        assert property (@(posedge clk) disable iff (!u_harness.checking)
            u_harness.row_end_fire |-> u_harness.row_time_reg < u_harness.row_bound)
        else begin
        sva_failures++;
        $error("%m failed");
      end

        sva_stall :
        assert property (@(posedge clk) disable iff (!harness_checking)
            harness_walk_busy && !harness_walk_moves |->
            ##[1:STALL_LIMIT] (!harness_walk_busy || harness_walk_moves))
        else begin
        sva_failures++;
        $error("%m failed");
      end

        sva_stall_bound :
        assert property (@(posedge clk) disable iff (!u_harness.checking)
            u_harness.walk_busy |-> u_harness.stall_reg <= u_harness.stall_bound)
        else begin
        sva_failures++;
        $error("%m failed");
      end
      end
    end
  endgenerate

  // TALLIES
  int clean_markers[2] = '{0, 0};
  int clean_with_records[2] = '{0, 0};
  int error_markers[2] = '{0, 0};
  int overflow_markers[2] = '{0, 0};
  int unions[2] = '{0, 0};
  int records[2] = '{0, 0};
  int row_ends[2] = '{0, 0};
  int longest_row_end = 0;
  int longest_stall = 0;
  int first_clean_marker = 0;
  int cycle = 0;
  bit job_records[2] = '{0, 0};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (g_uf[0].u_harness.checking) begin
      if (g_uf[0].u_harness.rec_data_fire) job_records[0] <= 1'b1;
      if (g_uf[0].u_harness.rec_data_fire) records[0]++;
      if (g_uf[0].u_harness.merge_valid) unions[0]++;
      if (g_uf[0].u_harness.row_end_fire) row_ends[0]++;
      if (g_uf[0].u_harness.rec_marker_fire) begin
        job_records[0] <= 1'b0;
        if (g_uf[0].u_harness.rec_read_error) error_markers[0]++;
        if (g_uf[0].u_harness.rec_label_overflow) overflow_markers[0]++;
      end
      if (g_uf[0].u_harness.marker_clean) begin
        clean_markers[0]++;
        if (job_records[0]) clean_with_records[0]++;
        if (first_clean_marker == 0) first_clean_marker = cycle;
      end
    end
    if (g_uf[1].u_harness.checking) begin
      if (g_uf[1].u_harness.rec_data_fire) job_records[1] <= 1'b1;
      if (g_uf[1].u_harness.rec_data_fire) records[1]++;
      if (g_uf[1].u_harness.merge_valid) unions[1]++;
      if (g_uf[1].u_harness.row_end_fire) row_ends[1]++;
      if (g_uf[1].u_harness.rec_marker_fire) begin
        job_records[1] <= 1'b0;
        if (g_uf[1].u_harness.rec_read_error) error_markers[1]++;
        if (g_uf[1].u_harness.rec_label_overflow) overflow_markers[1]++;
      end
      if (g_uf[1].u_harness.marker_clean) begin
        clean_markers[1]++;
        if (job_records[1]) clean_with_records[1]++;
      end
      if (g_uf[1].u_harness.row_end_time_reg > longest_row_end &&
          g_uf[1].u_harness.row_end_busy_reg)
        longest_row_end = g_uf[1].u_harness.row_end_time_reg;
      if (g_uf[1].u_harness.stall_reg > longest_stall)
        longest_stall = g_uf[1].u_harness.stall_reg;
    end
  end

  // RUN
  // Reset for the first cycle, and again for three cycles half way through.
  initial begin
    int failures;
    rst_n = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    failures = sva_failures + g_uf[0].u_harness.failures + g_uf[1].u_harness.failures;
    for (int i = 0; i < 2; i++) begin
      $display("harness %0d: %0d clean markers, %0d with records, %0d read errors, %0d overflows, %0d records, %0d unions, %0d row ends",
               i, clean_markers[i], clean_with_records[i], error_markers[i], overflow_markers[i],
               records[i], unions[i], row_ends[i]);
    end
    $display("first clean marker in cycle %0d, longest row end %0d, longest walk stall %0d",
             first_clean_marker, longest_row_end, longest_stall);
    if (failures != 0) begin
      $error("%0d property failures", failures);
    end
    if (clean_with_records[0] < 500 || clean_with_records[1] < 500 || error_markers[0] < 50 ||
        unions[0] < 100 || unions[1] < 100) begin
      $error("too few jobs, records, read errors or unions");
      failures++;
    end
    $display("CSW_TEST_RESULT %s", failures == 0 ? "PASS" : "FAIL");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("CSW_TEST_RESULT FAIL (watchdog)");
    $finish;
  end

endmodule
