// Bin and signed weight for every lane of a pixel group.
`include "csw_defs.vh"

module csw_index #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Job context
    input  wire                                   job_push,
    input  wire                                   job_empty,
    input  wire                                   job_mode,
    input  wire [           `CSW_SHIFT_WIDTH-1:0] job_shift,
    input  wire [          `CSW_OFFSET_WIDTH-1:0] job_offset,
    input  wire [           `CSW_COUNT_WIDTH-1:0] job_bins,
    input  wire [           `CSW_COUNT_WIDTH-1:0] job_tiles_x,
    input  wire [           `CSW_COUNT_WIDTH-1:0] job_tiles_y,
    input  wire [             `CSW_DIM_WIDTH-1:0] job_tile_width,
    input  wire [             `CSW_DIM_WIDTH-1:0] job_tile_height,
    input  wire [             `CSW_DIM_WIDTH-1:0] job_width,
    input  wire [           `CSW_PAIRS_WIDTH-1:0] job_pairs,
    input  wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] job_k1,
    input  wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] job_k2,
    output wire                                   job_ready,
    // Pixel groups
    input  wire                                   grp_valid,
    output wire                                   grp_ready,
    input  wire                                   grp_marker,
    input  wire                                   grp_read_error,
    input  wire [     LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels,
    input  wire [                      LANES-1:0] grp_lane_valid,
    input  wire [             `CSW_DIM_WIDTH-1:0] grp_row,
    input  wire [             `CSW_DIM_WIDTH-1:0] grp_column,
    // Lane updates
    output wire                                   upd_valid,
    input  wire                                   upd_ready,
    output wire                                   upd_marker,
    output wire                                   upd_read_error,
    output wire [                      LANES-1:0] upd_lane_valid,
    output wire [                    2*LANES-1:0] upd_side,
    output wire [  LANES*$clog2(SHARED_BINS)-1:0] upd_bin,
    output wire [    LANES*`CSW_WEIGHT_WIDTH-1:0] upd_weight
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam STEP_WIDTH = $clog2(LANES + 1);
  localparam LEVELS = $clog2(LANES);
  localparam LANE_BITS = $clog2(LANES);
  localparam PIXEL_WIDTH = `CSW_PIXEL_WIDTH;
  localparam WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH;
  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam COUNT_WIDTH = `CSW_COUNT_WIDTH;
  localparam K_WIDTH = `CSW_K_WIDTH;
  localparam PAIRS = `CSW_MAX_PAIRS;
  localparam PAIR_INDEX_WIDTH = $clog2(`CSW_MAX_PAIRS);
  localparam SIZE_WIDTH = 7;  // spectral N up to 64
  localparam CONTEXT_DEPTH = 2;

  // CONTEXT FIELDS
  localparam CTX_EMPTY = 0;
  localparam CTX_MODE = CTX_EMPTY + 1;
  localparam CTX_SHIFT = CTX_MODE + 1;
  localparam CTX_OFFSET = CTX_SHIFT + `CSW_SHIFT_WIDTH;
  localparam CTX_BINS = CTX_OFFSET + `CSW_OFFSET_WIDTH;
  localparam CTX_TILES_X = CTX_BINS + COUNT_WIDTH;
  localparam CTX_TILES_Y = CTX_TILES_X + COUNT_WIDTH;
  localparam CTX_TILE_WIDTH = CTX_TILES_Y + COUNT_WIDTH;
  localparam CTX_TILE_HEIGHT = CTX_TILE_WIDTH + DIM_WIDTH;
  localparam CTX_SIZE = CTX_TILE_HEIGHT + DIM_WIDTH;
  localparam CTX_PAIRS = CTX_SIZE + SIZE_WIDTH;
  localparam CTX_K1 = CTX_PAIRS + `CSW_PAIRS_WIDTH;
  localparam CTX_K2 = CTX_K1 + PAIRS * K_WIDTH;
  localparam CTX_WIDTH = CTX_K2 + PAIRS * K_WIDTH;

  // Job states
  localparam STATE_IDLE = 2'd0;
  localparam STATE_SETUP = 2'd1;
  localparam STATE_RUN = 2'd2;

  // OUTPUT BEAT FIELDS
  localparam OUT_MARKER = 0;
  localparam OUT_READ_ERROR = 1;
  localparam OUT_LANE_VALID = 2;
  localparam OUT_SIDE = OUT_LANE_VALID + LANES;
  localparam OUT_BIN = OUT_SIDE + 2 * LANES;
  localparam OUT_WEIGHT = OUT_BIN + LANES * BIN_INDEX_WIDTH;
  localparam OUT_WIDTH = OUT_WEIGHT + LANES * WEIGHT_WIDTH;

  // CONTEXT FIFO
  wire [              CTX_WIDTH-1:0] ctx_push_data;
  wire [              CTX_WIDTH-1:0] ctx_data;
  wire                               ctx_valid;
  wire                               ctx_pop;
  wire [$clog2(CONTEXT_DEPTH+1)-1:0] ctx_count;

  assign ctx_push_data[CTX_EMPTY] = job_empty;
  assign ctx_push_data[CTX_MODE] = job_mode;
  assign ctx_push_data[CTX_SHIFT+:`CSW_SHIFT_WIDTH] = job_shift;
  assign ctx_push_data[CTX_OFFSET+:`CSW_OFFSET_WIDTH] = job_offset;
  assign ctx_push_data[CTX_BINS+:COUNT_WIDTH] = job_bins;
  assign ctx_push_data[CTX_TILES_X+:COUNT_WIDTH] = job_tiles_x;
  assign ctx_push_data[CTX_TILES_Y+:COUNT_WIDTH] = job_tiles_y;
  assign ctx_push_data[CTX_TILE_WIDTH+:DIM_WIDTH] = job_tile_width;
  assign ctx_push_data[CTX_TILE_HEIGHT+:DIM_WIDTH] = job_tile_height;
  assign ctx_push_data[CTX_SIZE+:SIZE_WIDTH] = job_width[SIZE_WIDTH-1:0];
  assign ctx_push_data[CTX_PAIRS+:`CSW_PAIRS_WIDTH] = job_pairs;
  assign ctx_push_data[CTX_K1+:PAIRS*K_WIDTH] = job_k1;
  assign ctx_push_data[CTX_K2+:PAIRS*K_WIDTH] = job_k2;

  csw_fifo #(
      .WIDTH(CTX_WIDTH),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(job_ready),
      .push_data(ctx_push_data),
      .pop_valid(ctx_valid),
      .pop_ready(ctx_pop),
      .pop_data(ctx_data),
      .count(ctx_count)
  );

  // JOB CONFIGURATION
  // Fields are copied out of the FIFO at job start, because the FIFO head moves on at the
  // marker. A job starts only once the data beats of the job before have left the lane
  // pipeline, because they read the same tables. Markers read none.
  reg [1:0] state_reg;
  reg run_empty_reg;
  reg cfg_spectral_reg;
  reg [`CSW_SHIFT_WIDTH-1:0] cfg_shift_reg;
  reg [`CSW_OFFSET_WIDTH-1:0] cfg_offset_reg;
  reg [COUNT_WIDTH-1:0] cfg_bins_reg;
  reg [COUNT_WIDTH-1:0] cfg_tiles_x_reg;
  reg [COUNT_WIDTH-1:0] cfg_last_tile_x_reg;
  reg [COUNT_WIDTH-1:0] cfg_last_tile_y_reg;
  reg [DIM_WIDTH-1:0] cfg_tile_width_reg;
  reg [DIM_WIDTH-1:0] cfg_tile_height_reg;
  reg [SIZE_WIDTH-1:0] cfg_size_reg;
  reg [SIZE_WIDTH-2:0] cfg_half_size_reg;
  reg [PAIR_INDEX_WIDTH-1:0] cfg_last_pair_reg;
  reg [PAIRS*K_WIDTH-1:0] cfg_k1_reg;
  reg [PAIRS*K_WIDTH-1:0] cfg_k2_reg;

  wire setup_busy;
  wire setup_done;
  wire [(LANES+1)*BIN_INDEX_WIDTH-1:0] bin_multiples;
  wire [LANES-1:0] boundary_pattern;
  wire [STEP_WIDTH-1:0] tile_quotient;
  wire [STEP_WIDTH-1:0] tile_remainder;
  wire [DIM_WIDTH-1:0] tile_width_less_remainder;
  wire [BIN_INDEX_WIDTH-1:0] row_stride;
  wire [PAIRS*(LANES+1)*K_WIDTH-1:0] lane_offsets;
  wire [PAIRS*8-1:0] pair_bases;

  // Multiples of B, padded with zeros so that every step index reads inside the table
  wire [(1<<STEP_WIDTH)*BIN_INDEX_WIDTH-1:0] multiples_padded = {
    {((1 << STEP_WIDTH) - LANES - 1) * BIN_INDEX_WIDTH{1'b0}}, bin_multiples
  };

  wire s1_data;
  wire s2_data;
  wire s3_data;
  wire pipe_drained = !s1_data && !s2_data && !s3_data;
  wire ctx_empty = ctx_data[CTX_EMPTY];
  wire job_start = (state_reg == STATE_IDLE) && ctx_valid && (ctx_empty || pipe_drained);
  wire setup_start = job_start && !ctx_empty;

  always @(posedge clk) begin
    if (setup_start) begin
      cfg_spectral_reg <= ctx_data[CTX_MODE];
      cfg_shift_reg <= ctx_data[CTX_SHIFT+:`CSW_SHIFT_WIDTH];
      cfg_offset_reg <= ctx_data[CTX_OFFSET+:`CSW_OFFSET_WIDTH];
      cfg_bins_reg <= ctx_data[CTX_BINS+:COUNT_WIDTH];
      cfg_tiles_x_reg <= ctx_data[CTX_TILES_X+:COUNT_WIDTH];
      cfg_last_tile_x_reg <= ctx_data[CTX_TILES_X+:COUNT_WIDTH] - 1'b1;
      cfg_last_tile_y_reg <= ctx_data[CTX_TILES_Y+:COUNT_WIDTH] - 1'b1;
      cfg_tile_width_reg <= ctx_data[CTX_TILE_WIDTH+:DIM_WIDTH];
      cfg_tile_height_reg <= ctx_data[CTX_TILE_HEIGHT+:DIM_WIDTH];
      cfg_size_reg <= ctx_data[CTX_SIZE+:SIZE_WIDTH];
      cfg_half_size_reg <= ctx_data[CTX_SIZE+1+:SIZE_WIDTH-1];
      cfg_last_pair_reg <= ctx_data[CTX_PAIRS+:PAIR_INDEX_WIDTH] - 1'b1;
      cfg_k1_reg <= ctx_data[CTX_K1+:PAIRS*K_WIDTH];
      cfg_k2_reg <= ctx_data[CTX_K2+:PAIRS*K_WIDTH];
    end
  end

  csw_index_setup #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS)
  ) u_setup (
      .clk(clk),
      .rst_n(rst_n),
      .start(setup_start),
      .value_bins(cfg_bins_reg[BIN_INDEX_WIDTH-1:0]),
      .tiles_x(cfg_tiles_x_reg),
      .tile_width(cfg_tile_width_reg),
      .size(cfg_size_reg),
      .half_size(cfg_half_size_reg),
      .k2(cfg_k2_reg),
      .busy(setup_busy),
      .done(setup_done),
      .bin_multiples(bin_multiples),
      .boundary_pattern(boundary_pattern),
      .tile_quotient(tile_quotient),
      .tile_remainder(tile_remainder),
      .tile_width_less_remainder(tile_width_less_remainder),
      .row_stride(row_stride),
      .lane_offsets(lane_offsets),
      .pair_bases(pair_bases)
  );

  // The spectral size is at most 64, and the count and setup flag are for the checker.
  wire unused_inputs = ^{job_width[DIM_WIDTH-1:SIZE_WIDTH], ctx_count, setup_busy};

  // ISSUE CONTROL
  wire skid_ready;
  wire advance = skid_ready;
  reg [PAIR_INDEX_WIDTH-1:0] pair_reg;
  wire running = (state_reg == STATE_RUN);
  wire last_pair = run_empty_reg || !cfg_spectral_reg || (pair_reg == cfg_last_pair_reg);
  wire issue_step = running && advance && grp_valid;
  wire issue = issue_step && (!grp_marker || last_pair);
  wire group_done = issue_step && last_pair && !grp_marker;
  wire marker_done = issue_step && last_pair && grp_marker;

  assign grp_ready = running && advance && last_pair;
  assign ctx_pop   = marker_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      run_empty_reg <= 1'b0;
      pair_reg <= {PAIR_INDEX_WIDTH{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (job_start) begin
            state_reg <= ctx_empty ? STATE_RUN : STATE_SETUP;
            run_empty_reg <= ctx_empty;
          end
        end
        STATE_SETUP: begin
          if (setup_done) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (marker_done) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
      if (issue_step) begin
        pair_reg <= last_pair ? {PAIR_INDEX_WIDTH{1'b0}} : pair_reg + 1'b1;
      end
    end
  end

  // TILE COLUMN COUNTERS
  wire row_start = (grp_column == {DIM_WIDTH{1'b0}});
  wire first_row = (grp_row == {DIM_WIDTH{1'b0}});
  reg [DIM_WIDTH-1:0] phase_reg;  // lane 0 to the next tile boundary
  reg [BIN_INDEX_WIDTH-1:0] column_base_reg;
  reg [COUNT_WIDTH-1:0] columns_left_reg;

  wire [DIM_WIDTH-1:0] phase_now = row_start ? cfg_tile_width_reg : phase_reg;
  wire [ BIN_INDEX_WIDTH-1:0] column_base_now = row_start ? {BIN_INDEX_WIDTH{1'b0}} :
      column_base_reg;
  wire [COUNT_WIDTH-1:0] columns_left_now = row_start ? cfg_last_tile_x_reg : columns_left_reg;

  wire boundary_carry = ({{(DIM_WIDTH - STEP_WIDTH) {1'b0}}, tile_remainder} >= phase_now);
  wire [STEP_WIDTH-1:0] quotient_plus_one = (tile_quotient == LANES[STEP_WIDTH-1:0]) ?
      tile_quotient : tile_quotient + 1'b1;
  wire [STEP_WIDTH-1:0] step_plain = ({{(COUNT_WIDTH - STEP_WIDTH) {1'b0}}, tile_quotient} >
      columns_left_now) ? columns_left_now[STEP_WIDTH-1:0] : tile_quotient;
  wire [STEP_WIDTH-1:0] step_carry = ({{(COUNT_WIDTH - STEP_WIDTH) {1'b0}}, quotient_plus_one} >
      columns_left_now) ? columns_left_now[STEP_WIDTH-1:0] : quotient_plus_one;
  wire [BIN_INDEX_WIDTH-1:0] base_plain = column_base_now +
      multiples_padded[step_plain*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH];
  wire [BIN_INDEX_WIDTH-1:0] base_carry = column_base_now +
      multiples_padded[step_carry*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH];
  wire [DIM_WIDTH-1:0] phase_plain = phase_now -
      {{(DIM_WIDTH - STEP_WIDTH) {1'b0}}, tile_remainder};
  wire [DIM_WIDTH-1:0] phase_wrap = phase_now + tile_width_less_remainder;

  always @(posedge clk) begin
    if (group_done) begin
      phase_reg <= boundary_carry ? phase_wrap : phase_plain;
      column_base_reg <= boundary_carry ? base_carry : base_plain;
      columns_left_reg <= columns_left_now -
          {{(COUNT_WIDTH - STEP_WIDTH) {1'b0}}, boundary_carry ? step_carry : step_plain};
    end
  end

  // TILE ROW COUNTERS
  reg [DIM_WIDTH-1:0] tile_row_line_reg;  // row within the tile row
  reg [COUNT_WIDTH-1:0] tile_row_reg;
  reg [BIN_INDEX_WIDTH-1:0] row_base_reg;

  wire [DIM_WIDTH-1:0] tile_row_line_plus_one = tile_row_line_reg + 1'b1;
  wire tile_row_end = (tile_row_line_plus_one == cfg_tile_height_reg);
  wire tile_row_step = tile_row_end && (tile_row_reg != cfg_last_tile_y_reg);
  wire [BIN_INDEX_WIDTH-1:0] row_base_step = row_base_reg + row_stride;
  wire [BIN_INDEX_WIDTH-1:0] row_base_now = !row_start ? row_base_reg :
      first_row ? {BIN_INDEX_WIDTH{1'b0}} : tile_row_step ? row_base_step : row_base_reg;

  always @(posedge clk) begin
    if (group_done && row_start) begin
      row_base_reg <= row_base_now;
      if (first_row) begin
        tile_row_line_reg <= {DIM_WIDTH{1'b0}};
        tile_row_reg <= {COUNT_WIDTH{1'b0}};
      end else begin
        tile_row_line_reg <= tile_row_end ? {DIM_WIDTH{1'b0}} : tile_row_line_plus_one;
        if (tile_row_step) begin
          tile_row_reg <= tile_row_reg + 1'b1;
        end
      end
    end
  end

  // PHASE COUNTERS
  reg [K_WIDTH-1:0] row_phase_reg[0:PAIRS-1];
  reg [K_WIDTH-1:0] group_phase_reg[0:PAIRS-1];
  reg [K_WIDTH-1:0] row_phase_now[0:PAIRS-1];
  reg [K_WIDTH-1:0] group_phase_now[0:PAIRS-1];
  reg [K_WIDTH-1:0] group_phase_next[0:PAIRS-1];
  reg [K_WIDTH:0] phase_sum;
  integer p;

  always @* begin
    for (p = 0; p < PAIRS; p = p + 1) begin
      phase_sum = {1'b0, row_phase_reg[p]} + {1'b0, cfg_k1_reg[p*K_WIDTH+:K_WIDTH]};
      if (phase_sum >= cfg_size_reg) begin
        phase_sum = phase_sum - cfg_size_reg;
      end
      row_phase_now[p] = !row_start ? row_phase_reg[p] : first_row ? {K_WIDTH{1'b0}} :
          phase_sum[K_WIDTH-1:0];
      group_phase_now[p] = row_start ? {K_WIDTH{1'b0}} : group_phase_reg[p];
      phase_sum = {1'b0, group_phase_now[p]} +
          {1'b0, lane_offsets[(p*(LANES+1)+LANES)*K_WIDTH+:K_WIDTH]};
      if (phase_sum >= cfg_size_reg) begin
        phase_sum = phase_sum - cfg_size_reg;
      end
      group_phase_next[p] = phase_sum[K_WIDTH-1:0];
    end
  end

  always @(posedge clk) begin
    if (group_done) begin
      for (p = 0; p < PAIRS; p = p + 1) begin
        row_phase_reg[p]   <= row_phase_now[p];
        group_phase_reg[p] <= group_phase_next[p];
      end
    end
  end

  // STAGE 1: OFFSET, SHIFT AND BOUNDARY MASK
  reg                         s1_valid_reg;
  reg                         s1_marker_reg;
  reg                         s1_read_error_reg;
  reg                         s1_spectral_reg;
  reg [LANES*PIXEL_WIDTH-1:0] s1_pixels_reg;
  reg [            LANES-1:0] s1_lane_valid_reg;
  reg [        DIM_WIDTH-1:0] s1_phase_reg;
  reg [  BIN_INDEX_WIDTH-1:0] s1_column_base_reg;
  reg [  BIN_INDEX_WIDTH-1:0] s1_row_base_reg;
  reg [      COUNT_WIDTH-1:0] s1_columns_left_reg;
  reg [ PAIR_INDEX_WIDTH-1:0] s1_pair_reg;
  reg [          K_WIDTH-1:0] s1_row_phase_reg;
  reg [          K_WIDTH-1:0] s1_group_phase_reg;

  assign s1_data = s1_valid_reg && !s1_marker_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (advance && issue) begin
      s1_marker_reg <= grp_marker;
      s1_read_error_reg <= grp_marker && grp_read_error;
      s1_spectral_reg <= cfg_spectral_reg && !run_empty_reg;
      s1_pixels_reg <= grp_pixels;
      s1_lane_valid_reg <= grp_marker ? {LANES{1'b0}} : grp_lane_valid;
      s1_phase_reg <= phase_now;
      s1_column_base_reg <= column_base_now;
      s1_row_base_reg <= row_base_now;
      s1_columns_left_reg <= columns_left_now;
      s1_pair_reg <= pair_reg;
      s1_row_phase_reg <= row_phase_now[pair_reg];
      s1_group_phase_reg <= group_phase_now[pair_reg];
    end
  end

  reg     [LANES*PIXEL_WIDTH-1:0] s1_value;
  reg     [            LANES-1:0] s1_underflow;
  reg     [        PIXEL_WIDTH:0] s1_difference;
  integer                         l;
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      s1_difference = {1'b0, s1_pixels_reg[l*PIXEL_WIDTH+:PIXEL_WIDTH]} - {1'b0, cfg_offset_reg};
      s1_underflow[l] = s1_difference[PIXEL_WIDTH];
      s1_value[l*PIXEL_WIDTH+:PIXEL_WIDTH] = s1_difference[PIXEL_WIDTH-1:0] >> cfg_shift_reg;
    end
  end

  wire [LANES-1:0] s1_pattern_shifted = boundary_pattern << s1_phase_reg[LANE_BITS-1:0];
  wire s1_mask_on = (s1_phase_reg < LANES[DIM_WIDTH-1:0]);
  wire [LANES-1:0] s1_mask = s1_mask_on ? s1_pattern_shifted : {LANES{1'b0}};

  wire [K_WIDTH:0] s1_base_sum = {1'b0, s1_row_phase_reg} + {1'b0, s1_group_phase_reg};
  wire [K_WIDTH-1:0] s1_base_wrap = s1_base_sum[K_WIDTH-1:0] - cfg_size_reg[K_WIDTH-1:0];
  wire [K_WIDTH-1:0] s1_base_phase = (s1_base_sum >= cfg_size_reg) ? s1_base_wrap :
      s1_base_sum[K_WIDTH-1:0];

  // STAGE 2: PREFIX COUNT, CLAMP AND PHASE
  reg s2_valid_reg;
  reg s2_marker_reg;
  reg s2_read_error_reg;
  reg s2_spectral_reg;
  reg [LANES*PIXEL_WIDTH-1:0] s2_pixels_reg;
  reg [LANES-1:0] s2_lane_valid_reg;
  reg [LANES*PIXEL_WIDTH-1:0] s2_value_reg;
  reg [LANES-1:0] s2_underflow_reg;
  reg [LANES-1:0] s2_mask_reg;
  reg [BIN_INDEX_WIDTH-1:0] s2_tile_base_reg;
  reg [COUNT_WIDTH-1:0] s2_columns_left_reg;
  reg [PAIR_INDEX_WIDTH-1:0] s2_pair_reg;
  reg [K_WIDTH-1:0] s2_base_phase_reg;

  assign s2_data = s2_valid_reg && !s2_marker_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (advance) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s1_valid_reg) begin
      s2_marker_reg <= s1_marker_reg;
      s2_read_error_reg <= s1_read_error_reg;
      s2_spectral_reg <= s1_spectral_reg;
      s2_pixels_reg <= s1_pixels_reg;
      s2_lane_valid_reg <= s1_lane_valid_reg;
      s2_value_reg <= s1_value;
      s2_underflow_reg <= s1_underflow;
      s2_mask_reg <= s1_mask;
      s2_tile_base_reg <= s1_column_base_reg + s1_row_base_reg;
      s2_columns_left_reg <= s1_columns_left_reg;
      s2_pair_reg <= s1_pair_reg;
      s2_base_phase_reg <= s1_base_phase;
    end
  end

  // Prefix count of the boundary mask, log-depth
  wire [(LEVELS+1)*LANES*STEP_WIDTH-1:0] prefix_tree;
  genvar g, level;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_prefix_leaf
      assign prefix_tree[g*STEP_WIDTH+:STEP_WIDTH] = {{(STEP_WIDTH - 1) {1'b0}}, s2_mask_reg[g]};
    end
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_prefix_level
      for (g = 0; g < LANES; g = g + 1) begin : g_prefix_lane
        if (g >= (1 << (level - 1))) begin : g_add
          assign prefix_tree[(level*LANES+g)*STEP_WIDTH+:STEP_WIDTH] =
              prefix_tree[((level-1)*LANES+g)*STEP_WIDTH+:STEP_WIDTH] +
              prefix_tree[((level-1)*LANES+g-(1<<(level-1)))*STEP_WIDTH+:STEP_WIDTH];
        end else begin : g_pass
          assign prefix_tree[(level*LANES+g)*STEP_WIDTH+:STEP_WIDTH] =
              prefix_tree[((level-1)*LANES+g)*STEP_WIDTH+:STEP_WIDTH];
        end
      end
    end
  endgenerate

  reg [ LANES*STEP_WIDTH-1:0] s2_tile_step;
  reg [            LANES-1:0] s2_overflow;
  reg [            LANES-1:0] s2_upper_half;
  reg [LANES*(K_WIDTH-1)-1:0] s2_half_phase;
  reg [       STEP_WIDTH-1:0] prefix;
  reg [            K_WIDTH:0] lane_phase;
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      prefix = prefix_tree[(LEVELS*LANES+l)*STEP_WIDTH+:STEP_WIDTH];
      s2_tile_step[l*STEP_WIDTH+:STEP_WIDTH] =
          ({{(COUNT_WIDTH - STEP_WIDTH) {1'b0}}, prefix} > s2_columns_left_reg) ?
          s2_columns_left_reg[STEP_WIDTH-1:0] : prefix;
      s2_overflow[l] = !s2_underflow_reg[l] &&
          (s2_value_reg[l*PIXEL_WIDTH+:PIXEL_WIDTH] >=
           {{(PIXEL_WIDTH - COUNT_WIDTH) {1'b0}}, cfg_bins_reg});

      lane_phase = {1'b0, s2_base_phase_reg} +
          {1'b0, lane_offsets[(s2_pair_reg*(LANES+1)+l)*K_WIDTH+:K_WIDTH]};
      if (lane_phase >= cfg_size_reg) begin
        lane_phase = lane_phase - cfg_size_reg;
      end
      s2_upper_half[l] = (lane_phase >= {1'b0, cfg_half_size_reg});
      if (s2_upper_half[l]) begin
        lane_phase = lane_phase - {1'b0, cfg_half_size_reg};
      end
      s2_half_phase[l*(K_WIDTH-1)+:K_WIDTH-1] = lane_phase[K_WIDTH-2:0];
    end
  end

  // STAGE 3: BIN AND WEIGHT
  reg                             s3_valid_reg;
  reg                             s3_marker_reg;
  reg                             s3_read_error_reg;
  reg                             s3_spectral_reg;
  reg [    LANES*PIXEL_WIDTH-1:0] s3_pixels_reg;
  reg [                LANES-1:0] s3_lane_valid_reg;
  reg [LANES*BIN_INDEX_WIDTH-1:0] s3_value_reg;
  reg [                LANES-1:0] s3_underflow_reg;
  reg [                LANES-1:0] s3_overflow_reg;
  reg [     LANES*STEP_WIDTH-1:0] s3_tile_step_reg;
  reg [      BIN_INDEX_WIDTH-1:0] s3_tile_base_reg;
  reg [     PAIR_INDEX_WIDTH-1:0] s3_pair_reg;
  reg [                LANES-1:0] s3_upper_half_reg;
  reg [    LANES*(K_WIDTH-1)-1:0] s3_half_phase_reg;

  assign s3_data = s3_valid_reg && !s3_marker_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else if (advance) begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s2_valid_reg) begin
      s3_marker_reg <= s2_marker_reg;
      s3_read_error_reg <= s2_read_error_reg;
      s3_spectral_reg <= s2_spectral_reg;
      s3_pixels_reg <= s2_pixels_reg;
      s3_lane_valid_reg <= s2_lane_valid_reg;
      for (l = 0; l < LANES; l = l + 1) begin
        s3_value_reg[l*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] <=
            s2_value_reg[l*PIXEL_WIDTH+:BIN_INDEX_WIDTH];
      end
      s3_underflow_reg <= s2_underflow_reg;
      s3_overflow_reg <= s2_overflow;
      s3_tile_step_reg <= s2_tile_step;
      s3_tile_base_reg <= s2_tile_base_reg;
      s3_pair_reg <= s2_pair_reg;
      s3_upper_half_reg <= s2_upper_half;
      s3_half_phase_reg <= s2_half_phase;
    end
  end

  reg [      OUT_WIDTH-1:0] s3_beat;
  reg [BIN_INDEX_WIDTH-1:0] lane_bin;
  reg [   WEIGHT_WIDTH-1:0] lane_weight;
  reg [   WEIGHT_WIDTH-1:0] pixel_weight;
  reg                       lane_on;
  reg                       lane_underflow;
  reg                       lane_overflow;
  reg [BIN_INDEX_WIDTH-1:0] pair_base;
  always @* begin
    s3_beat = {OUT_WIDTH{1'b0}};
    s3_beat[OUT_MARKER] = s3_marker_reg;
    s3_beat[OUT_READ_ERROR] = s3_read_error_reg;
    s3_beat[OUT_LANE_VALID+:LANES] = s3_lane_valid_reg;
    pair_base = {{(BIN_INDEX_WIDTH - 8) {1'b0}}, pair_bases[s3_pair_reg*8+:8]};
    for (l = 0; l < LANES; l = l + 1) begin
      lane_on = s3_lane_valid_reg[l];
      pixel_weight = {1'b0, s3_pixels_reg[l*PIXEL_WIDTH+:PIXEL_WIDTH]};
      if (s3_spectral_reg) begin
        lane_underflow = 1'b0;
        lane_overflow = 1'b0;
        lane_bin = pair_base +
            {{(BIN_INDEX_WIDTH - K_WIDTH + 1) {1'b0}},
             s3_half_phase_reg[l*(K_WIDTH-1)+:K_WIDTH-1]};
        lane_weight = s3_upper_half_reg[l] ? -pixel_weight : pixel_weight;
      end else begin
        lane_underflow = s3_underflow_reg[l];
        lane_overflow = s3_overflow_reg[l];
        lane_bin = s3_tile_base_reg + s3_value_reg[l*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] +
            multiples_padded[s3_tile_step_reg[l*STEP_WIDTH+:STEP_WIDTH]*BIN_INDEX_WIDTH+:
                          BIN_INDEX_WIDTH];
        lane_weight = {{(WEIGHT_WIDTH - 1) {1'b0}}, 1'b1};
      end
      if (lane_underflow || lane_overflow) begin
        lane_bin = {BIN_INDEX_WIDTH{1'b0}};
      end
      s3_beat[OUT_SIDE+2*l+`CSW_SIDE_UNDERFLOW] = lane_on && lane_underflow;
      s3_beat[OUT_SIDE+2*l+`CSW_SIDE_OVERFLOW] = lane_on && lane_overflow;
      s3_beat[OUT_BIN+l*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = lane_on ? lane_bin :
          {BIN_INDEX_WIDTH{1'b0}};
      s3_beat[OUT_WEIGHT+l*WEIGHT_WIDTH+:WEIGHT_WIDTH] = lane_on ? lane_weight :
          {WEIGHT_WIDTH{1'b0}};
    end
  end

  // OUTPUT REGISTER
  wire [OUT_WIDTH-1:0] out_beat;

  csw_skid #(
      .WIDTH(OUT_WIDTH)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s3_valid_reg && advance),
      .s_ready(skid_ready),
      .s_data(s3_beat),
      .m_valid(upd_valid),
      .m_ready(upd_ready),
      .m_data(out_beat)
  );

  assign upd_marker = out_beat[OUT_MARKER];
  assign upd_read_error = out_beat[OUT_READ_ERROR];
  assign upd_lane_valid = out_beat[OUT_LANE_VALID+:LANES];
  assign upd_side = out_beat[OUT_SIDE+:2*LANES];
  assign upd_bin = out_beat[OUT_BIN+:LANES*BIN_INDEX_WIDTH];
  assign upd_weight = out_beat[OUT_WEIGHT+:LANES*WEIGHT_WIDTH];

endmodule
