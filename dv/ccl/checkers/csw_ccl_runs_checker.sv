// Assertions on the run extraction's handshakes, context FIFO and run stream.
module csw_ccl_runs_checker #(
    parameter LANES = 16,
    parameter RUN_DEPTH = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        job_push,
    input wire        job_ready,
    input wire        grp_valid,
    input wire        grp_ready,
    input wire        context_valid,
    input wire        context_pop,
    input wire        in_valid,
    input wire        in_marker,
    input wire        ser_valid,
    input wire        step,
    input wire        emit,
    input wire        last_step,
    input wire        sums_valid,
    input wire        run_push_ready,
    input wire [ 3:0] run_reserved,
    input wire [ 3:0] run_level,
    input wire        run_valid,
    input wire        run_ready,
    input wire [ 1:0] run_kind,
    input wire        run_read_error,
    input wire [11:0] run_row,
    input wire [11:0] run_start,
    input wire [11:0] run_end,
    input wire [12:0] run_area,
    input wire [22:0] run_sum_x,
    input wire [34:0] run_sum_x2,
    input wire [27:0] run_sum_value
);

  localparam [1:0] KIND_RUN = 2'd0;
  localparam [1:0] KIND_ROW_END = 2'd1;
  localparam [1:0] KIND_MARKER = 2'd2;

  wire [136:0] run_payload = {
    run_kind,
    run_read_error,
    run_row,
    run_start,
    run_end,
    run_area,
    run_sum_x,
    run_sum_x2,
    run_sum_value
  };
  wire run_fire = run_valid && run_ready;

  // HANDSHAKES
  run_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && !run_ready |=> run_valid && $stable(run_payload));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !run_valid && !grp_ready && !job_ready);

  // CONTEXT FIFO
  context_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);

  context_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) context_pop |-> context_valid);

  // Every group of a job comes after the job's context
  group_has_context :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> context_valid);

  // SERIALIZER AND RUN FIFO
  // A step is taken only with an entry reserved for it, so the sums pipeline
  // never meets a full FIFO.
  run_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |-> run_push_ready);

  reserved_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_reserved <= RUN_DEPTH && run_level <= run_reserved);

  step_needs_group :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> ser_valid);

  // RUN STREAM
  run_area_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && run_kind == KIND_RUN |->
      run_end >= run_start && run_area == {1'b0, run_end} - {1'b0, run_start} + 13'd1);

  run_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |-> run_kind != 2'd3);

  run_sums_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && run_kind == KIND_RUN |->
      {13'd0, run_sum_x} >= 36'(run_start) * 36'(run_area) &&
      {13'd0, run_sum_x} <= 36'(run_end) * 36'(run_area));

  // Runs of a row are in column order with background between them, and
  // rows follow each other from 0 within a job.
  reg        row_open_reg;
  reg [11:0] row_reg;
  reg [11:0] last_end_reg;
  reg        run_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_open_reg <= 1'b0;
      row_reg      <= 12'd0;
      run_seen_reg <= 1'b0;
    end else if (run_fire) begin
      case (run_kind)
        KIND_RUN: begin
          row_open_reg <= 1'b1;
          run_seen_reg <= 1'b1;
          last_end_reg <= run_end;
        end
        KIND_ROW_END: begin
          row_open_reg <= 1'b0;
          run_seen_reg <= 1'b0;
          row_reg      <= row_reg + 12'd1;
        end
        default: begin
          row_open_reg <= 1'b0;
          run_seen_reg <= 1'b0;
          row_reg      <= 12'd0;
        end
      endcase
    end
  end

  run_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && run_kind != KIND_MARKER |-> run_row == row_reg);

  runs_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && run_kind == KIND_RUN && run_seen_reg |->
      {1'b0, run_start} >= {1'b0, last_end_reg} + 13'd2);

  // COVER
  cover_many_ends :
  cover property (@(posedge clk) disable iff (!rst_n) emit && !last_step ##1 emit && !last_step);

  cover_error_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_fire && run_kind == KIND_MARKER && run_read_error && row_open_reg);

endmodule
