// Temporal denoise: 3x3 motion measure over line buffers and blend with the previous frame.
`include "csw_hdr_defs.vh"

module csw_hdr_tnr #(
    parameter LANES = 8,
    parameter MAX_WIDTH = 4096,
    parameter PARAM_SETS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [PARAM_SETS*`CSW_HDR_SET_WIDTH-1:0] param_sets,

    // MERGED GROUPS
    input  wire                                  mrg_valid,
    output wire                                  mrg_ready,
    input  wire                                  mrg_marker,
    input  wire                                  mrg_read_error,
    input  wire [LANES*`CSW_HDR_VALUE_WIDTH-1:0] mrg_value,
    input  wire [ LANES*`CSW_HDR_FLAG_WIDTH-1:0] mrg_flags,
    input  wire [LANES*`CSW_HDR_VALUE_WIDTH-1:0] mrg_prev,
    input  wire [      `CSW_HDR_COORD_WIDTH-1:0] mrg_row,
    input  wire [      `CSW_HDR_COORD_WIDTH-1:0] mrg_column,
    input  wire                                  mrg_first,
    input  wire                                  mrg_last,
    input  wire                                  mrg_temporal,
    input  wire [  `CSW_HDR_SET_INDEX_WIDTH-1:0] mrg_set,

    // RESULT GROUPS
    output wire                                 res_valid,
    input  wire                                 res_ready,
    output wire                                 res_marker,
    output wire                                 res_read_error,
    output wire [LANES*`CSW_HDR_WORD_WIDTH-1:0] res_words,
    output wire [     `CSW_HDR_COORD_WIDTH-1:0] res_row,
    output wire [     `CSW_HDR_COORD_WIDTH-1:0] res_column,
    output wire                                 res_last
);

  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam FLAG_WIDTH = `CSW_HDR_FLAG_WIDTH;
  localparam WORD_WIDTH = `CSW_HDR_WORD_WIDTH;
  localparam COORD_WIDTH = `CSW_HDR_COORD_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam Q_WIDTH = `CSW_HDR_Q_WIDTH;
  localparam SHIFT_WIDTH = `CSW_HDR_SHIFT_WIDTH;
  localparam LANE_WIDTH = $clog2(LANES);
  localparam GROUP_WIDTH = $clog2(MAX_WIDTH / LANES);
  localparam PIXEL_WIDTH = 2 * VALUE_WIDTH + FLAG_WIDTH;
  localparam CENTRE_WIDTH = LANES * PIXEL_WIDTH;
  localparam DIFF_WIDTH = VALUE_WIDTH + 1;
  localparam [Q_WIDTH-1:0] Q_MAX = {Q_WIDTH{1'b1}};

  // The pipeline never stalls. A step that will emit reserves a FIFO entry at
  // issue, and at full rate the entry comes back 11 cycles later. Twelve
  // entries keep one group a cycle. The FIFO is built of flops and must stay
  // within the 4,096-bit flop array limit, which 16 entries (4,528 bits) pass.
  localparam FIFO_DEPTH = 12;
  localparam FIFO_COUNT_WIDTH = $clog2(FIFO_DEPTH + 1);

  // Step fields carried to the output, flags at the top
  localparam SIDE_FLAGS = 4;
  localparam SIDE_WIDTH = SIDE_FLAGS + COORD_WIDTH + GROUP_WIDTH;
  localparam WINDOW_SIDE_WIDTH = SIDE_WIDTH + SET_INDEX_WIDTH + 1;

  // STEP ISSUE
  reg spare_pending_reg;
  reg [COORD_WIDTH-1:0] spare_row_reg;
  reg drain_active_reg;
  reg [GROUP_WIDTH-1:0] drain_group_reg;
  reg marker_pending_reg;
  reg job_open_reg;  // a group of the job has entered
  reg [COORD_WIDTH-1:0] last_row_reg;
  reg [GROUP_WIDTH-1:0] last_group_reg;
  reg job_temporal_reg;
  reg [SET_INDEX_WIDTH-1:0] job_set_reg;
  reg [FIFO_COUNT_WIDTH-1:0] reserved_reg;

  wire result_pop = res_valid && res_ready;
  wire room = (reserved_reg != FIFO_DEPTH[FIFO_COUNT_WIDTH-1:0]);
  wire hold_input = spare_pending_reg || drain_active_reg || marker_pending_reg;

  assign mrg_ready = rst_n && room && !hold_input;

  wire accept = mrg_valid && mrg_ready;
  wire accept_group = accept && !mrg_marker;
  wire accept_marker = accept && mrg_marker;
  wire drain_needed = job_open_reg && !mrg_read_error;
  wire issue_spare = room && spare_pending_reg;
  wire issue_drain = room && !spare_pending_reg && drain_active_reg;
  wire issue_marker = room && !spare_pending_reg && !drain_active_reg && marker_pending_reg;

  wire [GROUP_WIDTH-1:0] mrg_group = mrg_column[LANE_WIDTH+:GROUP_WIDTH];
  wire mrg_top_row = (mrg_row == {COORD_WIDTH{1'b0}});

  wire step_incoming = accept_group;
  wire step_drain = issue_drain || (accept_marker && drain_needed);
  wire step_marker = issue_marker || (accept_marker && !drain_needed);
  wire step_valid = accept || issue_spare || issue_drain || issue_marker;
  wire [GROUP_WIDTH-1:0] drain_group = issue_drain ? drain_group_reg : {GROUP_WIDTH{1'b0}};

  reg step_emit;
  reg [GROUP_WIDTH-1:0] step_group;
  reg [GROUP_WIDTH-1:0] step_out_group;
  reg [COORD_WIDTH-1:0] step_out_row;
  reg step_parity;
  reg step_temporal;
  reg [SET_INDEX_WIDTH-1:0] step_set;

  always @(*) begin
    step_emit = 1'b1;
    step_group = drain_group;
    step_out_group = drain_group - 1'b1;
    step_out_row = last_row_reg;
    step_parity = !last_row_reg[0];
    step_temporal = job_temporal_reg;
    step_set = job_set_reg;
    if (step_incoming) begin
      step_emit = !mrg_top_row && (mrg_group != {GROUP_WIDTH{1'b0}});
      step_group = mrg_group;
      step_out_group = mrg_group - 1'b1;
      step_out_row = mrg_row - 1'b1;
      step_parity = mrg_row[0];
      step_temporal = mrg_temporal;
      step_set = mrg_set;
    end else if (issue_spare) begin
      step_out_group = last_group_reg;
      step_out_row   = spare_row_reg;
    end else if (step_drain) begin
      step_emit = (drain_group != {GROUP_WIDTH{1'b0}});
    end
  end

  // JOB STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      spare_pending_reg  <= 1'b0;
      drain_active_reg   <= 1'b0;
      marker_pending_reg <= 1'b0;
      job_open_reg       <= 1'b0;
      reserved_reg       <= {FIFO_COUNT_WIDTH{1'b0}};
    end else begin
      if (accept_group) begin
        job_open_reg <= 1'b1;
        if (mrg_last && !mrg_top_row) begin
          spare_pending_reg <= 1'b1;
        end
      end
      if (accept_marker) begin
        job_open_reg <= 1'b0;
        if (drain_needed) begin
          marker_pending_reg <= 1'b1;
          drain_active_reg   <= 1'b1;
        end
      end
      if (issue_spare) begin
        spare_pending_reg <= 1'b0;
      end
      if (issue_drain && drain_group_reg == last_group_reg) begin
        drain_active_reg  <= 1'b0;
        spare_pending_reg <= 1'b1;
      end
      if (issue_marker) begin
        marker_pending_reg <= 1'b0;
      end
      reserved_reg <= reserved_reg + {{(FIFO_COUNT_WIDTH - 1) {1'b0}}, step_valid && step_emit} -
          {{(FIFO_COUNT_WIDTH - 1) {1'b0}}, result_pop};
    end
  end

  // A marker step reads these before any group of the job has entered, so
  // they are reset to keep the first marker after reset known.
  always @(posedge clk) begin
    if (!rst_n) begin
      last_row_reg     <= {COORD_WIDTH{1'b0}};
      job_temporal_reg <= 1'b0;
      job_set_reg      <= {SET_INDEX_WIDTH{1'b0}};
    end else if (accept_group) begin
      last_row_reg     <= mrg_row;
      job_temporal_reg <= mrg_temporal;
      job_set_reg      <= mrg_set;
    end
  end

  always @(posedge clk) begin
    if (accept_group) begin
      if (mrg_last) begin
        last_group_reg <= mrg_group;
        spare_row_reg  <= mrg_row - 1'b1;
      end
    end
    if (accept_marker) begin
      drain_group_reg <= {{(GROUP_WIDTH - 1) {1'b0}}, 1'b1};
      spare_row_reg   <= last_row_reg;
    end
    if (issue_drain) begin
      drain_group_reg <= drain_group_reg + 1'b1;
    end
  end

  // DIFFERENCE STAGE
  reg                       diff_valid_reg;
  reg                       diff_read_reg;
  reg                       diff_write_reg;
  reg                       diff_write_both_reg;
  reg                       diff_parity_reg;
  reg [    GROUP_WIDTH-1:0] diff_group_reg;
  reg                       diff_temporal_reg;
  reg [SET_INDEX_WIDTH-1:0] diff_set_reg;
  reg [     SIDE_WIDTH-1:0] diff_side_reg;
  reg                       diff_left_repeat_reg;
  reg                       diff_right_repeat_reg;
  reg [   CENTRE_WIDTH-1:0] diff_centre_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= step_valid;
    end
  end

  // Centre row word
  reg [CENTRE_WIDTH-1:0] step_centre;
  integer lane_index;
  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      step_centre[lane_index*PIXEL_WIDTH+:PIXEL_WIDTH] = {
        mrg_flags[lane_index*FLAG_WIDTH+:FLAG_WIDTH],
        mrg_prev[lane_index*VALUE_WIDTH+:VALUE_WIDTH],
        mrg_value[lane_index*VALUE_WIDTH+:VALUE_WIDTH]
      };
    end
  end

  always @(posedge clk) begin
    diff_read_reg <= step_incoming || step_drain;
    diff_write_reg <= step_incoming;
    diff_write_both_reg <= mrg_top_row;
    diff_parity_reg <= step_parity;
    diff_group_reg <= step_group;
    diff_temporal_reg <= step_temporal;
    diff_set_reg <= step_set;
    diff_side_reg <= {
      step_emit,
      step_marker,
      accept_marker && mrg_read_error,
      issue_spare,
      step_out_row,
      step_out_group
    };
    diff_left_repeat_reg <= (step_out_group == {GROUP_WIDTH{1'b0}});
    diff_right_repeat_reg <= issue_spare;
    diff_centre_reg <= step_centre;
  end

  // Q STAGE
  // Both differences are formed so that |acc - p| needs a select, not a negate.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SET_WIDTH-1:0] diff_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  csw_hdr_set_select #(
      .PARAM_SETS(PARAM_SETS)
  ) u_diff_set (
      .sets  (param_sets),
      .index (diff_set_reg),
      .fields(diff_fields)
  );

  reg                        q_valid_reg;
  reg                        q_read_reg;
  reg                        q_write_reg;
  reg                        q_write_both_reg;
  reg                        q_parity_reg;
  reg [     GROUP_WIDTH-1:0] q_group_reg;
  reg                        q_temporal_reg;
  reg [ SET_INDEX_WIDTH-1:0] q_set_reg;
  reg [      SIDE_WIDTH-1:0] q_side_reg;
  reg                        q_left_repeat_reg;
  reg                        q_right_repeat_reg;
  reg [    CENTRE_WIDTH-1:0] q_centre_reg;
  reg [     SHIFT_WIDTH-1:0] q_shift_reg;
  reg [LANES*DIFF_WIDTH-1:0] q_up_reg;
  reg [LANES*DIFF_WIDTH-1:0] q_down_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      q_up_reg[lane_index*DIFF_WIDTH+:DIFF_WIDTH] <=
          {1'b0, diff_centre_reg[lane_index*PIXEL_WIDTH+:VALUE_WIDTH]} -
          {1'b0, diff_centre_reg[lane_index*PIXEL_WIDTH+VALUE_WIDTH+:VALUE_WIDTH]};
      q_down_reg[lane_index*DIFF_WIDTH+:DIFF_WIDTH] <=
          {1'b0, diff_centre_reg[lane_index*PIXEL_WIDTH+VALUE_WIDTH+:VALUE_WIDTH]} -
          {1'b0, diff_centre_reg[lane_index*PIXEL_WIDTH+:VALUE_WIDTH]};
    end
    q_read_reg         <= diff_read_reg;
    q_write_reg        <= diff_write_reg;
    q_write_both_reg   <= diff_write_both_reg;
    q_parity_reg       <= diff_parity_reg;
    q_group_reg        <= diff_group_reg;
    q_temporal_reg     <= diff_temporal_reg;
    q_set_reg          <= diff_set_reg;
    q_side_reg         <= diff_side_reg;
    q_left_repeat_reg  <= diff_left_repeat_reg;
    q_right_repeat_reg <= diff_right_repeat_reg;
    q_centre_reg       <= diff_centre_reg;
    q_shift_reg        <= diff_fields[`CSW_HDR_SET_DIFF_SHIFT+:SHIFT_WIDTH];
  end

  // Saturated q
  reg [LANES*Q_WIDTH-1:0] step_q;
  reg [DIFF_WIDTH-1:0] magnitude;
  reg [DIFF_WIDTH-1:0] scaled;
  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      magnitude = q_up_reg[lane_index*DIFF_WIDTH+DIFF_WIDTH-1] ?
          q_down_reg[lane_index*DIFF_WIDTH+:DIFF_WIDTH] :
          q_up_reg[lane_index*DIFF_WIDTH+:DIFF_WIDTH];
      scaled = magnitude >> q_shift_reg;
      step_q[lane_index*Q_WIDTH+:Q_WIDTH] =
          (scaled > {{(DIFF_WIDTH - Q_WIDTH) {1'b0}}, Q_MAX}) ? Q_MAX : scaled[Q_WIDTH-1:0];
    end
  end

  // LINE BUFFERS AND WINDOW
  reg                         ram_valid_reg;
  reg                         ram_read_reg;
  reg                         ram_write_reg;
  reg                         ram_write_both_reg;
  reg                         ram_parity_reg;
  reg [      GROUP_WIDTH-1:0] ram_group_reg;
  reg [WINDOW_SIDE_WIDTH-1:0] ram_side_reg;
  reg                         ram_left_repeat_reg;
  reg                         ram_right_repeat_reg;
  reg [     CENTRE_WIDTH-1:0] ram_centre_reg;
  reg [    LANES*Q_WIDTH-1:0] ram_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_valid_reg <= 1'b0;
    end else begin
      ram_valid_reg <= q_valid_reg;
    end
  end

  always @(posedge clk) begin
    ram_read_reg         <= q_read_reg;
    ram_write_reg        <= q_write_reg;
    ram_write_both_reg   <= q_write_both_reg;
    ram_parity_reg       <= q_parity_reg;
    ram_group_reg        <= q_group_reg;
    ram_side_reg         <= {q_temporal_reg, q_set_reg, q_side_reg};
    ram_left_repeat_reg  <= q_left_repeat_reg;
    ram_right_repeat_reg <= q_right_repeat_reg;
    ram_centre_reg       <= q_centre_reg;
    ram_q_reg            <= step_q;
  end

  wire                             window_valid;
  wire [(LANES+2)*(Q_WIDTH+2)-1:0] window_columns;
  wire [         CENTRE_WIDTH-1:0] window_centre;
  wire [    WINDOW_SIDE_WIDTH-1:0] window_side;

  csw_hdr_tnr_window #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH),
      .SIDE_WIDTH(WINDOW_SIDE_WIDTH)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ram_valid_reg),
      .in_read(ram_read_reg),
      .in_write(ram_write_reg),
      .in_write_both(ram_write_both_reg),
      .in_parity(ram_parity_reg),
      .in_group(ram_group_reg),
      .in_q(ram_q_reg),
      .in_centre(ram_centre_reg),
      .in_left_repeat(ram_left_repeat_reg),
      .in_right_repeat(ram_right_repeat_reg),
      .in_side(ram_side_reg),
      .out_valid(window_valid),
      .out_columns(window_columns),
      .out_centre(window_centre),
      .out_side(window_side)
  );

  // MOTION AND BLEND
  wire                        blend_valid;
  wire [LANES*WORD_WIDTH-1:0] blend_words;
  wire [      SIDE_WIDTH-1:0] blend_side;

  csw_hdr_tnr_blend #(
      .LANES(LANES),
      .PARAM_SETS(PARAM_SETS),
      .SIDE_WIDTH(SIDE_WIDTH)
  ) u_blend (
      .clk(clk),
      .rst_n(rst_n),
      .param_sets(param_sets),
      .in_valid(window_valid),
      .in_columns(window_columns),
      .in_centre(window_centre),
      .in_temporal(window_side[SIDE_WIDTH+SET_INDEX_WIDTH]),
      .in_set(window_side[SIDE_WIDTH+:SET_INDEX_WIDTH]),
      .in_side(window_side[SIDE_WIDTH-1:0]),
      .out_valid(blend_valid),
      .out_words(blend_words),
      .out_side(blend_side)
  );

  // OUTPUT FIFO
  localparam SIDE_EMIT = SIDE_WIDTH - 1;
  localparam SIDE_MARKER = SIDE_WIDTH - 2;
  localparam SIDE_READ_ERROR = SIDE_WIDTH - 3;
  localparam SIDE_LAST = SIDE_WIDTH - 4;
  localparam RESULT_FLAGS = 3;  // marker, read error, last
  localparam RESULT_WIDTH = RESULT_FLAGS + 2 * COORD_WIDTH + LANES * WORD_WIDTH;

  wire blend_emit = blend_side[SIDE_EMIT];
  wire blend_marker = blend_side[SIDE_MARKER];
  wire blend_read_error = blend_side[SIDE_READ_ERROR];
  wire blend_last = blend_side[SIDE_LAST];
  wire [COORD_WIDTH-1:0] blend_row = blend_side[GROUP_WIDTH+:COORD_WIDTH];
  wire [GROUP_WIDTH-1:0] blend_group = blend_side[GROUP_WIDTH-1:0];
  wire [COORD_WIDTH-1:0] blend_column = {
    {(COORD_WIDTH - GROUP_WIDTH - LANE_WIDTH) {1'b0}}, blend_group, {LANE_WIDTH{1'b0}}
  };
  wire push = blend_valid && blend_emit;
  wire push_ready;
  wire [FIFO_COUNT_WIDTH-1:0] fifo_count;
  wire [LANES*WORD_WIDTH-1:0] push_words = blend_marker ? {LANES * WORD_WIDTH{1'b0}} : blend_words;

  csw_fifo #(
      .WIDTH(RESULT_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_result_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data({blend_marker, blend_read_error, blend_last, blend_row, blend_column, push_words}),
      .pop_valid(res_valid),
      .pop_ready(res_ready),
      .pop_data({res_marker, res_read_error, res_last, res_row, res_column, res_words}),
      .count(fifo_count)
  );

  // Groups are addressed by column, and the FIFO level is for the checker.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_tnr = &{1'b0, mrg_first, mrg_column, push_ready, fifo_count};
  // verilator lint_on UNUSEDSIGNAL

endmodule
