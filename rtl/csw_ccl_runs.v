// Run extraction: foreground window, runs of each row and their partial sums.
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module csw_ccl_runs #(
    parameter LANES = 16,
    parameter MAX_WIDTH = 4096
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                            job_push,
    input  wire [   `CSW_FORMAT_WIDTH-1:0] job_format,
    input  wire [`CSW_CCL_VALUE_WIDTH-1:0] job_window_lo,
    input  wire [`CSW_CCL_VALUE_WIDTH-1:0] job_window_hi,
    input  wire [      `CSW_DIM_WIDTH-1:0] job_width,
    output wire                            job_ready,

    // PIXEL GROUPS
    input  wire                              grp_valid,
    output wire                              grp_ready,
    input  wire                              grp_marker,
    input  wire                              grp_read_error,
    input  wire [LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels,
    input  wire [                 LANES-1:0] grp_lane_valid,
    input  wire [        `CSW_DIM_WIDTH-1:0] grp_row,
    input  wire [        `CSW_DIM_WIDTH-1:0] grp_column,

    // RUNS
    output wire                                    run_valid,
    input  wire                                    run_ready,
    output wire [     `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind,
    output wire                                    run_read_error,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] run_row,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] run_start,
    output wire [        `CSW_CCL_COORD_WIDTH-1:0] run_end,
    output wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] run_area,
    output wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x,
    output wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2,
    output wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value
);

  localparam LANE_WIDTH = $clog2(LANES);
  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam COLUMN_WIDTH = $clog2(MAX_WIDTH);
  localparam GROUP_WIDTH = COLUMN_WIDTH - LANE_WIDTH;
  localparam PIXEL_WIDTH = `CSW_PIXEL_WIDTH;
  localparam VALUE_WIDTH = `CSW_CCL_VALUE_WIDTH;
  localparam FORMAT_WIDTH = `CSW_FORMAT_WIDTH;
  localparam SEGMENT_WIDTH = LANE_WIDTH + VALUE_WIDTH;  // sum of one group's values
  localparam KIND_WIDTH = `CSW_CCL_RUN_KIND_WIDTH;
  localparam CONTEXT_DEPTH = 4;
  localparam CONTEXT_WIDTH = FORMAT_WIDTH + 2 * VALUE_WIDTH + COLUMN_WIDTH;
  localparam GROUP_PAYLOAD_WIDTH = 2 + LANES * PIXEL_WIDTH + LANES + COORD_WIDTH + COLUMN_WIDTH;
  localparam SCAN_SPLIT = LANE_WIDTH / 2;
  localparam RUN_DEPTH = 8;  // covers the six steps from the serializer to the run FIFO
  localparam RUN_COUNT_WIDTH = $clog2(RUN_DEPTH + 1);
  localparam RUN_WIDTH = KIND_WIDTH + 1 + 3 * COORD_WIDTH + `CSW_CCL_ROW_AREA_WIDTH +
      `CSW_CCL_ROW_SUM_X_WIDTH + `CSW_CCL_ROW_SUM_X2_WIDTH + `CSW_CCL_ROW_SUM_VALUE_WIDTH;

  // Event bits of a group, served lowest first: the end of a run at the
  // column before the group, the run ends at each lane, the row end, the marker.
  localparam EVENTS = LANES + 3;
  localparam EVENT_PREVIOUS = 0;
  localparam EVENT_ROW_END = LANES + 1;
  localparam EVENT_MARKER = LANES + 2;

  localparam [VALUE_WIDTH-1:0] PIXEL_MASK_8 = 16'h00ff;
  localparam [VALUE_WIDTH-1:0] PIXEL_MASK_10 = 16'h03ff;
  localparam [VALUE_WIDTH-1:0] PIXEL_MASK_12 = 16'h0fff;
  localparam [VALUE_WIDTH-1:0] PIXEL_MASK_16 = 16'hffff;

  // JOB CONTEXT
  wire                               context_valid;
  wire                               context_pop;
  wire [           FORMAT_WIDTH-1:0] context_format;
  wire [            VALUE_WIDTH-1:0] context_lo;
  wire [            VALUE_WIDTH-1:0] context_hi;
  wire [           COLUMN_WIDTH-1:0] context_last_column;
  wire                               context_push_ready;
  wire [$clog2(CONTEXT_DEPTH+1)-1:0] context_level;
  wire [           COLUMN_WIDTH-1:0] job_last_column = job_width[COLUMN_WIDTH-1:0] - 1'b1;

  csw_fifo #(
      .WIDTH(CONTEXT_WIDTH),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(context_push_ready),
      .push_data({job_format, job_window_lo, job_window_hi, job_last_column}),
      .pop_valid(context_valid),
      .pop_ready(context_pop),
      .pop_data({context_format, context_lo, context_hi, context_last_column}),
      .count(context_level)
  );

  assign job_ready = context_push_ready && rst_n;

  // INPUT SKID
  // The fetch unit's rready follows grp_ready combinationally, so the input
  // is taken through a skid buffer with a registered ready.
  wire                         in_valid;
  wire                         in_ready;
  wire                         in_marker;
  wire                         in_read_error;
  wire [LANES*PIXEL_WIDTH-1:0] in_pixels;
  wire [            LANES-1:0] in_lane_valid;
  wire [      COORD_WIDTH-1:0] in_row;
  wire [     COLUMN_WIDTH-1:0] in_column;
  wire                         skid_ready;

  csw_skid #(
      .WIDTH(GROUP_PAYLOAD_WIDTH)
  ) u_group_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(grp_valid),
      .s_ready(skid_ready),
      .s_data({
        grp_marker,
        grp_read_error,
        grp_pixels,
        grp_lane_valid,
        grp_row[COORD_WIDTH-1:0],
        grp_column[COLUMN_WIDTH-1:0]
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data({in_marker, in_read_error, in_pixels, in_lane_valid, in_row, in_column})
  );

  assign grp_ready = skid_ready && rst_n;

  // STAGE CONTROL
  reg  fg_valid_reg;
  reg  scan_valid_reg;
  reg  ser_valid_reg;
  wire ser_free;
  wire scan_free = !scan_valid_reg || ser_free;
  wire fg_free = !fg_valid_reg || scan_free;
  wire in_move = in_valid && fg_free;
  wire fg_move = fg_valid_reg && scan_free;
  wire scan_move = scan_valid_reg && ser_free;

  assign in_ready    = fg_free;
  assign context_pop = in_move && in_marker;

  always @(posedge clk) begin
    if (!rst_n) begin
      fg_valid_reg   <= 1'b0;
      scan_valid_reg <= 1'b0;
    end else begin
      if (fg_free) begin
        fg_valid_reg <= in_valid;
      end
      if (scan_free) begin
        scan_valid_reg <= fg_valid_reg;
      end
    end
  end

  // FOREGROUND
  reg [VALUE_WIDTH-1:0] pixel_mask;
  reg                   previous_foreground_reg;  // last lane of the group before

  always @(*) begin
    case (context_format)
      `CSW_FORMAT_8:  pixel_mask = PIXEL_MASK_8;
      `CSW_FORMAT_10: pixel_mask = PIXEL_MASK_10;
      `CSW_FORMAT_12: pixel_mask = PIXEL_MASK_12;
      default:        pixel_mask = PIXEL_MASK_16;
    endcase
  end

  wire [GROUP_WIDTH-1:0] in_group = in_column[COLUMN_WIDTH-1:LANE_WIDTH];
  wire [GROUP_WIDTH-1:0] last_group = context_last_column[COLUMN_WIDTH-1:LANE_WIDTH];
  wire [LANE_WIDTH-1:0] last_lane = context_last_column[LANE_WIDTH-1:0];
  wire in_row_end = !in_marker && (in_group == last_group) && in_lane_valid[last_lane];
  wire carry_in = previous_foreground_reg && (in_group != {GROUP_WIDTH{1'b0}});

  wire [LANES-1:0] foreground;
  wire [LANES-1:0] run_head;
  wire [LANES-1:0] run_tail;
  wire [LANES*VALUE_WIDTH-1:0] masked_value;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_foreground
      wire [VALUE_WIDTH-1:0] value = in_pixels[lane*PIXEL_WIDTH+:VALUE_WIDTH] & pixel_mask;
      wire below = (lane == 0) ? carry_in : foreground[(lane+LANES-1)%LANES];
      wire following = (lane == LANES - 1) ? 1'b0 :
          in_lane_valid[(lane+1)%LANES] && !foreground[(lane+1)%LANES];
      wire row_last = in_row_end && (last_lane == lane);
      assign foreground[lane] = in_lane_valid[lane] && (value >= context_lo) &&
          (value <= context_hi);
      assign run_head[lane] = foreground[lane] && !below;
      assign run_tail[lane] = foreground[lane] && (following || row_last);
      assign masked_value[lane*VALUE_WIDTH+:VALUE_WIDTH] = foreground[lane] ? value :
          {VALUE_WIDTH{1'b0}};
    end
  endgenerate

  wire previous_tail = carry_in && in_lane_valid[0] && !foreground[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_foreground_reg <= 1'b0;
    end else if (in_move) begin
      previous_foreground_reg <= !in_marker && foreground[LANES-1];
    end
  end

  reg                         fg_read_error_reg;
  reg [           EVENTS-1:0] fg_events_reg;
  reg                         fg_open_reg;
  reg [      COORD_WIDTH-1:0] fg_row_reg;
  reg [      GROUP_WIDTH-1:0] fg_group_reg;
  reg [            LANES-1:0] fg_head_reg;
  reg [LANES*VALUE_WIDTH-1:0] fg_value_reg;

  always @(posedge clk) begin
    if (in_move) begin
      fg_read_error_reg <= in_read_error;
      fg_events_reg     <= in_marker ? {1'b1, {(EVENTS - 1) {1'b0}}} :
          {1'b0, in_row_end, run_tail, previous_tail};
      fg_open_reg <= !in_marker && foreground[LANES-1] && !in_row_end;
      fg_row_reg <= in_row;
      fg_group_reg <= in_group;
      fg_head_reg <= in_marker ? {LANES{1'b0}} : run_head;
      fg_value_reg <= masked_value;
    end
  end

  // SCAN, FIRST LEVELS
  // Each lane gets the lane of its run's head in the group, and whether the
  // head is in the group at all, and the sum of values from there.
  wire [LANES*SEGMENT_WIDTH-1:0] fg_segment_value;
  wire [LANES-1:0] scan_head_half;
  wire [LANES*SEGMENT_WIDTH-1:0] scan_sum_half;
  reg [LANES-1:0] head_found;
  reg [LANES*LANE_WIDTH-1:0] head_lane;
  wire [   2*GROUP_WIDTH-1:0] fg_group_square = {{GROUP_WIDTH{1'b0}}, fg_group_reg} *
      {{GROUP_WIDTH{1'b0}}, fg_group_reg};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_widen
      assign fg_segment_value[lane*SEGMENT_WIDTH+:SEGMENT_WIDTH] = {
        {LANE_WIDTH{1'b0}}, fg_value_reg[lane*VALUE_WIDTH+:VALUE_WIDTH]
      };
    end
  endgenerate

  csw_ccl_runs_scan #(
      .LANES(LANES),
      .WIDTH(SEGMENT_WIDTH),
      .FIRST_LEVEL(0),
      .LAST_LEVEL(SCAN_SPLIT)
  ) u_scan_low (
      .in_head (fg_head_reg),
      .in_sum  (fg_segment_value),
      .out_head(scan_head_half),
      .out_sum (scan_sum_half)
  );

  integer lane_index;
  integer head_index;
  always @(*) begin
    head_found = {LANES{1'b0}};
    head_lane  = {LANES * LANE_WIDTH{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      for (head_index = 0; head_index <= lane_index; head_index = head_index + 1) begin
        if (fg_head_reg[head_index]) begin
          head_found[lane_index] = 1'b1;
          head_lane[lane_index*LANE_WIDTH+:LANE_WIDTH] = head_index[LANE_WIDTH-1:0];
        end
      end
    end
  end

  reg                           scan_read_error_reg;
  reg [             EVENTS-1:0] scan_events_reg;
  reg                           scan_open_reg;
  reg [        COORD_WIDTH-1:0] scan_row_reg;
  reg [        GROUP_WIDTH-1:0] scan_group_reg;
  reg [      2*GROUP_WIDTH-1:0] scan_group_square_reg;
  reg [              LANES-1:0] scan_found_reg;
  reg [   LANES*LANE_WIDTH-1:0] scan_head_lane_reg;
  reg [              LANES-1:0] scan_head_reg;
  reg [LANES*SEGMENT_WIDTH-1:0] scan_sum_reg;

  always @(posedge clk) begin
    if (fg_move) begin
      scan_read_error_reg   <= fg_read_error_reg;
      scan_events_reg       <= fg_events_reg;
      scan_open_reg         <= fg_open_reg;
      scan_row_reg          <= fg_row_reg;
      scan_group_reg        <= fg_group_reg;
      scan_group_square_reg <= fg_group_square;
      scan_found_reg        <= head_found;
      scan_head_lane_reg    <= head_lane;
      scan_head_reg         <= scan_head_half;
      scan_sum_reg          <= scan_sum_half;
    end
  end

  // SCAN, LAST LEVELS
  wire [              LANES-1:0] scan_head_full;
  wire [LANES*SEGMENT_WIDTH-1:0] scan_sum_full;

  csw_ccl_runs_scan #(
      .LANES(LANES),
      .WIDTH(SEGMENT_WIDTH),
      .FIRST_LEVEL(SCAN_SPLIT),
      .LAST_LEVEL(LANE_WIDTH)
  ) u_scan_high (
      .in_head (scan_head_reg),
      .in_sum  (scan_sum_reg),
      .out_head(scan_head_full),
      .out_sum (scan_sum_full)
  );

  // SERIALIZER
  // A group stays here for one step per event, or one step when it has none.
  reg  [             EVENTS-1:0] ser_events_reg;
  reg                            ser_read_error_reg;
  reg                            ser_open_reg;
  reg  [        COORD_WIDTH-1:0] ser_row_reg;
  reg  [        GROUP_WIDTH-1:0] ser_group_reg;
  reg  [      2*GROUP_WIDTH-1:0] ser_group_square_reg;
  reg  [              LANES-1:0] ser_found_reg;
  reg  [   LANES*LANE_WIDTH-1:0] ser_head_lane_reg;
  reg  [LANES*SEGMENT_WIDTH-1:0] ser_sum_reg;
  reg  [       COLUMN_WIDTH-1:0] open_start_reg;  // first column of the open run
  reg  [    RUN_COUNT_WIDTH-1:0] run_reserved_reg;

  wire [             EVENTS-1:0] pick = ser_events_reg & (~ser_events_reg + 1'b1);
  wire [             EVENTS-1:0] events_left = ser_events_reg & ~pick;
  wire                           last_step = (events_left == {EVENTS{1'b0}});
  wire                           room = (run_reserved_reg != RUN_DEPTH[RUN_COUNT_WIDTH-1:0]);
  wire                           step = ser_valid_reg && room;
  wire [              LANES-1:0] pick_lane = pick[LANES:1];
  wire                           pick_previous = pick[EVENT_PREVIOUS];
  wire                           pick_row_end = pick[EVENT_ROW_END];
  wire                           pick_marker = pick[EVENT_MARKER];
  wire                           pick_run = pick_previous || (pick_lane != {LANES{1'b0}});
  wire                           emit = step && (pick_run || pick_row_end || pick_marker);

  assign ser_free = !ser_valid_reg || (step && last_step);

  // One-hot selection of the picked lane's fields
  reg     [   LANE_WIDTH-1:0] pick_last;
  reg     [   LANE_WIDTH-1:0] pick_first;
  reg                         pick_found;
  reg     [SEGMENT_WIDTH-1:0] pick_sum;

  integer                     pick_index;
  always @(*) begin
    pick_last  = {LANE_WIDTH{1'b0}};
    pick_first = {LANE_WIDTH{1'b0}};
    pick_found = 1'b0;
    pick_sum   = {SEGMENT_WIDTH{1'b0}};
    for (pick_index = 0; pick_index < LANES; pick_index = pick_index + 1) begin
      if (pick_lane[pick_index]) begin
        pick_last  = pick_last | pick_index[LANE_WIDTH-1:0];
        pick_first = pick_first | ser_head_lane_reg[pick_index*LANE_WIDTH+:LANE_WIDTH];
        pick_found = pick_found | ser_found_reg[pick_index];
        pick_sum   = pick_sum | ser_sum_reg[pick_index*SEGMENT_WIDTH+:SEGMENT_WIDTH];
      end
    end
  end

  wire final_continued = pick_previous || !pick_found;
  wire [GROUP_WIDTH-1:0] previous_group = ser_group_reg - 1'b1;
  wire [COLUMN_WIDTH-1:0] step_start = final_continued ? open_start_reg :
      {ser_group_reg, pick_first};
  wire [COLUMN_WIDTH-1:0] step_end = pick_previous ? {previous_group, {LANE_WIDTH{1'b1}}} :
      {ser_group_reg, pick_last};
  wire [KIND_WIDTH-1:0] step_kind = pick_marker ? `CSW_CCL_RUN_MARKER :
      pick_row_end ? `CSW_CCL_RUN_ROW_END : `CSW_CCL_RUN_RUN;
  wire open_step = ser_open_reg && last_step;
  wire open_continued = !ser_found_reg[LANES-1];
  wire [LANE_WIDTH-1:0] open_first = ser_head_lane_reg[(LANES-1)*LANE_WIDTH+:LANE_WIDTH];

  always @(posedge clk) begin
    if (!rst_n) begin
      ser_valid_reg <= 1'b0;
    end else if (ser_free) begin
      ser_valid_reg <= scan_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (scan_move) begin
      ser_events_reg       <= scan_events_reg;
      ser_read_error_reg   <= scan_read_error_reg;
      ser_open_reg         <= scan_open_reg;
      ser_row_reg          <= scan_row_reg;
      ser_group_reg        <= scan_group_reg;
      ser_group_square_reg <= scan_group_square_reg;
      ser_found_reg        <= scan_found_reg;
      ser_head_lane_reg    <= scan_head_lane_reg;
      ser_sum_reg          <= scan_sum_full;
    end else if (step) begin
      ser_events_reg <= events_left;
    end
    if (step && open_step && !open_continued) begin
      open_start_reg <= {ser_group_reg, open_first};
    end
  end

  // RUN SUMS
  wire                                    sums_valid;
  wire [                  KIND_WIDTH-1:0] sums_kind;
  wire                                    sums_read_error;
  wire [                 COORD_WIDTH-1:0] sums_row;
  wire [                 COORD_WIDTH-1:0] sums_start;
  wire [                 COORD_WIDTH-1:0] sums_end;
  wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] sums_area;
  wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] sums_sum_x;
  wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] sums_sum_x2;
  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] sums_sum_value;

  csw_ccl_runs_sums #(
      .LANES(LANES),
      .GROUP_WIDTH(GROUP_WIDTH)
  ) u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step),
      .in_emit(emit),
      .in_kind(step_kind),
      .in_read_error(ser_read_error_reg),
      .in_row(ser_row_reg),
      .in_start({{(COORD_WIDTH - COLUMN_WIDTH) {1'b0}}, step_start}),
      .in_end({{(COORD_WIDTH - COLUMN_WIDTH) {1'b0}}, step_end}),
      .in_final_continued(final_continued && pick_run),
      .in_final_empty(pick_previous || !pick_run),
      .in_final_first(final_continued ? {LANE_WIDTH{1'b0}} : pick_first),
      .in_final_last(pick_last),
      .in_final_value(pick_sum),
      .in_open_valid(open_step),
      .in_open_continued(open_continued),
      .in_open_first(open_continued ? {LANE_WIDTH{1'b0}} : open_first),
      .in_open_value(ser_sum_reg[(LANES-1)*SEGMENT_WIDTH+:SEGMENT_WIDTH]),
      .in_group(ser_group_reg),
      .in_group_square(ser_group_square_reg),
      .out_valid(sums_valid),
      .out_kind(sums_kind),
      .out_read_error(sums_read_error),
      .out_row(sums_row),
      .out_start(sums_start),
      .out_end(sums_end),
      .out_area(sums_area),
      .out_sum_x(sums_sum_x),
      .out_sum_x2(sums_sum_x2),
      .out_sum_value(sums_sum_value)
  );

  // RUN FIFO
  // A step is taken only with a FIFO entry reserved for it, so the sums
  // pipeline never stalls.
  wire                       run_push_ready;
  wire                       fifo_valid;
  wire [RUN_COUNT_WIDTH-1:0] run_level;
  wire                       run_pop = fifo_valid && run_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reserved_reg <= {RUN_COUNT_WIDTH{1'b0}};
    end else if (emit && !run_pop) begin
      run_reserved_reg <= run_reserved_reg + 1'b1;
    end else if (run_pop && !emit) begin
      run_reserved_reg <= run_reserved_reg - 1'b1;
    end
  end

  csw_fifo #(
      .WIDTH(RUN_WIDTH),
      .DEPTH(RUN_DEPTH)
  ) u_run_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(sums_valid),
      .push_ready(run_push_ready),
      .push_data({
        sums_kind,
        sums_read_error,
        sums_row,
        sums_start,
        sums_end,
        sums_area,
        sums_sum_x,
        sums_sum_x2,
        sums_sum_value
      }),
      .pop_valid(fifo_valid),
      .pop_ready(run_ready),
      .pop_data({
        run_kind,
        run_read_error,
        run_row,
        run_start,
        run_end,
        run_area,
        run_sum_x,
        run_sum_x2,
        run_sum_value
      }),
      .count(run_level)
  );

  assign run_valid = fifo_valid && rst_n;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_runs = &{
    1'b0,
    context_valid,
    context_level,
    run_push_ready,
    run_level,
    scan_head_full,
    in_column[LANE_WIDTH-1:0],
    grp_row[`CSW_DIM_WIDTH-1:COORD_WIDTH],
    grp_column[`CSW_DIM_WIDTH-1:COLUMN_WIDTH],
    job_width[`CSW_DIM_WIDTH-1:COLUMN_WIDTH]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
