// Two-beat window that packs each ROI row into groups of consecutive pixels.
`include "csw_defs.vh"

module csw_fetch_align #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256
) (
    input wire clk,
    input wire rst_n,

    // BEATS AND TOKENS
    input  wire                                in_valid,
    output wire                                in_ready,
    input  wire [                         1:0] in_kind,
    input  wire                                in_row_first,
    input  wire [$clog2(AXI_DATA_WIDTH/8)-1:0] in_offset,
    input  wire                                in_job_last,
    input  wire [       `CSW_FORMAT_WIDTH-1:0] in_format,
    input  wire [          `CSW_DIM_WIDTH-1:0] in_width,
    input  wire [          AXI_DATA_WIDTH-1:0] in_data,

    // PIXEL GROUPS
    output wire                              grp_valid,
    input  wire                              grp_ready,
    output wire                              grp_marker,
    output wire                              grp_read_error,
    output wire [LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels,
    output wire [                 LANES-1:0] grp_lane_valid,
    output wire [        `CSW_DIM_WIDTH-1:0] grp_row,
    output wire [        `CSW_DIM_WIDTH-1:0] grp_column
);

  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam OFFSET_WIDTH = $clog2(BUS_BYTES);
  localparam POSITION_WIDTH = OFFSET_WIDTH + 1;  // holds 0 to 2 * BUS_BYTES - 1
  localparam LANE_COUNT_WIDTH = $clog2(LANES + 1);

  // Token kinds, which must match csw_fetch
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_ERROR = 2'd1;
  localparam [1:0] KIND_EMPTY = 2'd2;

  localparam [`CSW_PIXEL_WIDTH-1:0] PIXEL_MASK_10 = 16'h03ff;
  localparam [`CSW_PIXEL_WIDTH-1:0] PIXEL_MASK_12 = 16'h0fff;
  localparam [`CSW_PIXEL_WIDTH-1:0] PIXEL_MASK_16 = 16'hffff;

  localparam [POSITION_WIDTH-1:0] BUS_BYTES_POSITION = BUS_BYTES[POSITION_WIDTH-1:0];
  localparam [`CSW_DIM_WIDTH-1:0] LANES_DIM = LANES[`CSW_DIM_WIDTH-1:0];
  localparam integer HALF_BUS_BYTES = BUS_BYTES / 2;
  localparam [OFFSET_WIDTH-1:0] HALF_BUS_OFFSET = HALF_BUS_BYTES[OFFSET_WIDTH-1:0];

  // WINDOW
  reg w0_valid_reg;
  reg [1:0] w0_kind_reg;
  reg w0_job_last_reg;
  reg [`CSW_FORMAT_WIDTH-1:0] w0_format_reg;
  reg [AXI_DATA_WIDTH-1:0] w0_data_reg;
  reg w1_valid_reg;
  reg [1:0] w1_kind_reg;
  reg w1_row_first_reg;
  reg [OFFSET_WIDTH-1:0] w1_offset_reg;
  reg w1_job_last_reg;
  reg [`CSW_FORMAT_WIDTH-1:0] w1_format_reg;
  reg [`CSW_DIM_WIDTH-1:0] w1_width_reg;
  reg [AXI_DATA_WIDTH-1:0] w1_data_reg;

  // ROW POSITION
  reg [OFFSET_WIDTH-1:0] ptr_reg;  // next byte of the row in w0
  reg [`CSW_DIM_WIDTH-1:0] pixels_left_reg;  // pixels of the row from ptr on
  reg [`CSW_DIM_WIDTH-1:0] row_reg;
  reg [`CSW_DIM_WIDTH-1:0] column_reg;
  reg marker_pending_reg;

  // OUTPUT REGISTER
  reg grp_valid_reg;
  reg grp_marker_reg;
  reg grp_read_error_reg;
  reg [LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels_reg;
  reg [LANES-1:0] grp_lane_valid_reg;
  reg [`CSW_DIM_WIDTH-1:0] grp_row_reg;
  reg [`CSW_DIM_WIDTH-1:0] grp_column_reg;

  wire out_free = !grp_valid_reg || grp_ready;

  // GROUP AT PTR
  wire wide = (w0_format_reg != `CSW_FORMAT_8);
  wire row_last = (pixels_left_reg <= LANES_DIM);
  wire [LANE_COUNT_WIDTH-1:0] row_last_lanes = pixels_left_reg[LANE_COUNT_WIDTH-1:0];
  wire [    POSITION_WIDTH-1:0] group_pixels =
      row_last ? {{(POSITION_WIDTH - LANE_COUNT_WIDTH) {1'b0}}, row_last_lanes} :
                 LANES[POSITION_WIDTH-1:0];
  wire [    POSITION_WIDTH-1:0] group_bytes = wide ? {group_pixels[POSITION_WIDTH-2:0], 1'b0} :
      group_pixels;
  wire [POSITION_WIDTH-1:0] group_end = {1'b0, ptr_reg} + group_bytes;
  wire spans = (group_end > BUS_BYTES_POSITION);
  wire w0_data = w0_valid_reg && (w0_kind_reg == KIND_DATA);
  wire w1_data = w1_valid_reg && (w1_kind_reg == KIND_DATA);
  wire w1_error = w1_valid_reg && (w1_kind_reg == KIND_ERROR);

  // Emission choice, oldest first
  wire take_pending = marker_pending_reg;
  wire take_token = !marker_pending_reg && w0_valid_reg && !w0_data;
  wire take_whole = !marker_pending_reg && w0_data && (!spans || w1_data);
  wire take_partial = !marker_pending_reg && w0_data && spans && w1_error;
  wire take_group = take_whole || take_partial;
  wire emit = out_free && (take_pending || take_token || take_group);
  wire emit_whole = emit && take_whole;
  wire job_end = row_last && (spans ? w1_job_last_reg : w0_job_last_reg);

  // Window use by this cycle's emission
  wire                          w0_consumed = emit && (take_token || take_partial ||
      (take_whole && (spans || row_last || (group_end == BUS_BYTES_POSITION))));
  wire w1_consumed = emit_whole && spans && row_last;
  wire w1_moves = w0_consumed && !w1_consumed && w1_valid_reg;
  wire w0_valid_after = (w0_valid_reg && !w0_consumed) || w1_moves;
  wire w1_valid_after = w1_valid_reg && !w0_consumed;
  wire [      OFFSET_WIDTH-1:0] ptr_moved =
      w1_row_first_reg ? w1_offset_reg : group_end[OFFSET_WIDTH-1:0];
  wire [      OFFSET_WIDTH-1:0] ptr_after =
      w1_moves ? ptr_moved : emit_whole ? group_end[OFFSET_WIDTH-1:0] : ptr_reg;
  wire [1:0] w0_kind_after = w1_moves ? w1_kind_reg : w0_kind_reg;
  wire [`CSW_FORMAT_WIDTH-1:0] w0_format_after = w1_moves ? w1_format_reg : w0_format_reg;

  // A new beat is taken only while no whole group waits behind the one
  // leaving now, which keeps the data held here to one group beyond the
  // output register and still gives one group a cycle.
  wire wide_after = (w0_format_after != `CSW_FORMAT_8);
  wire [OFFSET_WIDTH-1:0] whole_limit = wide_after ? {OFFSET_WIDTH{1'b0}} : HALF_BUS_OFFSET;
  wire                          w0_whole_after = w0_valid_after && (w0_kind_after == KIND_DATA) &&
      (ptr_after <= whole_limit);
  assign in_ready = !w1_valid_after && !w0_whole_after;

  wire in_fire = in_valid && in_ready;
  wire in_to_w0 = in_fire && !w0_valid_after;
  wire in_to_w1 = in_fire && w0_valid_after;

  // WINDOW UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      w0_valid_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
    end else begin
      w0_valid_reg <= w0_valid_after || in_fire;
      w1_valid_reg <= w1_valid_after || in_to_w1;
    end
  end

  always @(posedge clk) begin
    if (in_to_w0) begin
      w0_kind_reg     <= in_kind;
      w0_job_last_reg <= in_job_last;
      w0_format_reg   <= in_format;
      w0_data_reg     <= in_data;
    end else if (w1_moves) begin
      w0_kind_reg     <= w1_kind_reg;
      w0_job_last_reg <= w1_job_last_reg;
      w0_format_reg   <= w1_format_reg;
      w0_data_reg     <= w1_data_reg;
    end
    if (in_to_w1) begin
      w1_kind_reg      <= in_kind;
      w1_row_first_reg <= in_row_first;
      w1_offset_reg    <= in_offset;
      w1_job_last_reg  <= in_job_last;
      w1_format_reg    <= in_format;
      w1_width_reg     <= in_width;
      w1_data_reg      <= in_data;
    end
  end

  // ROW POSITION UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg            <= {`CSW_DIM_WIDTH{1'b0}};
      column_reg         <= {`CSW_DIM_WIDTH{1'b0}};
      marker_pending_reg <= 1'b0;
    end else begin
      if (emit && (take_pending || take_token)) begin
        row_reg            <= {`CSW_DIM_WIDTH{1'b0}};
        column_reg         <= {`CSW_DIM_WIDTH{1'b0}};
        marker_pending_reg <= 1'b0;
      end else if (emit_whole) begin
        marker_pending_reg <= job_end;
        if (row_last) begin
          row_reg    <= row_reg + 1'b1;
          column_reg <= {`CSW_DIM_WIDTH{1'b0}};
        end else begin
          column_reg <= column_reg + LANES_DIM;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_to_w0) begin
      ptr_reg <= in_row_first ? in_offset : {OFFSET_WIDTH{1'b0}};
    end else begin
      ptr_reg <= ptr_after;
    end
    if (in_to_w0 && in_row_first) begin
      pixels_left_reg <= in_width;
    end else if (w1_moves && w1_row_first_reg) begin
      pixels_left_reg <= w1_width_reg;
    end else if (emit_whole && !row_last) begin
      pixels_left_reg <= pixels_left_reg - LANES_DIM;
    end
  end

  // PIXEL ROTATE
  wire [2*AXI_DATA_WIDTH-1:0] window_bits = {w1_data_reg, w0_data_reg};
  wire [2*AXI_DATA_WIDTH-1:0] rotated = window_bits >> {ptr_reg, 3'b000};
  wire [`CSW_PIXEL_WIDTH-1:0] pixel_mask =
      (w0_format_reg == `CSW_FORMAT_10) ? PIXEL_MASK_10 :
      (w0_format_reg == `CSW_FORMAT_12) ? PIXEL_MASK_12 : PIXEL_MASK_16;

  reg [LANES*`CSW_PIXEL_WIDTH-1:0] group_data;
  integer lane;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (wide) begin
        group_data[lane*`CSW_PIXEL_WIDTH+:`CSW_PIXEL_WIDTH] = rotated[lane*16+:16] & pixel_mask;
      end else begin
        group_data[lane*`CSW_PIXEL_WIDTH+:`CSW_PIXEL_WIDTH] = {8'h00, rotated[lane*8+:8]};
      end
    end
  end

  // LANE MASK
  wire [POSITION_WIDTH-1:0] w0_bytes_left = BUS_BYTES_POSITION - {1'b0, ptr_reg};
  wire [POSITION_WIDTH-1:0] partial_pixels = wide ? {1'b0, w0_bytes_left[POSITION_WIDTH-1:1]} :
      w0_bytes_left;
  wire [POSITION_WIDTH-1:0] lane_count = take_partial ? partial_pixels : group_pixels;
  wire [LANES-1:0] lane_ones = ~({LANES{1'b1}} << lane_count);

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      grp_valid_reg <= 1'b0;
    end else if (out_free) begin
      grp_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      grp_marker_reg     <= !take_group;
      grp_read_error_reg <= take_token && (w0_kind_reg == KIND_ERROR);
      grp_pixels_reg     <= group_data;
      grp_lane_valid_reg <= take_group ? lane_ones : {LANES{1'b0}};
      grp_row_reg        <= row_reg;
      grp_column_reg     <= column_reg;
    end
  end

  assign grp_valid      = grp_valid_reg;
  assign grp_marker     = grp_marker_reg;
  assign grp_read_error = grp_read_error_reg;
  assign grp_pixels     = grp_pixels_reg;
  assign grp_lane_valid = grp_lane_valid_reg;
  assign grp_row        = grp_row_reg;
  assign grp_column     = grp_column_reg;

  // Only the low half of the rotated window reaches the lanes.
  wire unused_rotated = &{1'b0, rotated[2*AXI_DATA_WIDTH-1:AXI_DATA_WIDTH], KIND_EMPTY};

endmodule
