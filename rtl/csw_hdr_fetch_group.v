// Group side of the HDR fetch unit: reads landed slices out of the ring as pixel groups.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_fetch_group #(
    parameter LANES = 8,
    parameter AXI_DATA_WIDTH = 256,
    parameter EXPOSURES = 4
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                                job_valid,
    input  wire                                job_issued,     // the issue side is past the job
    input  wire                                job_bad,
    input  wire [      `CSW_HDR_EXP_WIDTH-1:0] job_exposures,
    input  wire [   `CSW_HDR_FORMAT_WIDTH-1:0] job_format,
    input  wire                                job_temporal,
    input  wire                                job_policy,
    input  wire [`CSW_HDR_SET_INDEX_WIDTH-1:0] job_set,
    input  wire [          `CSW_DIM_WIDTH-1:0] job_width,
    input  wire [          `CSW_DIM_WIDTH-1:0] job_height,
    output wire                                job_pop,

    // RING
    input  wire [                            `CSW_HDR_RING_SLOTS-1:0] slot_landed,
    input  wire [                            `CSW_HDR_RING_SLOTS-1:0] slot_failed,
    output wire                                                       slot_free,
    output wire [                                                2:0] free_count,
    output wire [                            `CSW_HDR_RING_BANKS-1:0] bank_rd_en,
    output wire [`CSW_HDR_RING_BANKS*$clog2(`CSW_HDR_RING_SLOTS)-1:0] bank_rd_addr,
    input  wire [             `CSW_HDR_RING_BANKS*AXI_DATA_WIDTH-1:0] bank_rd_data,

    // GROUPS
    output wire                                          grp_valid,
    input  wire                                          grp_ready,
    output wire                                          grp_marker,
    output wire                                          grp_read_error,
    output wire [EXPOSURES*LANES*`CSW_HDR_RAW_WIDTH-1:0] grp_raw,
    output wire [        LANES*`CSW_HDR_VALUE_WIDTH-1:0] grp_prev,
    output wire [              `CSW_HDR_COORD_WIDTH-1:0] grp_row,
    output wire [              `CSW_HDR_COORD_WIDTH-1:0] grp_column,
    output wire                                          grp_first,
    output wire                                          grp_last,
    output wire [                `CSW_HDR_EXP_WIDTH-1:0] grp_exposures,
    output wire                                          grp_temporal,
    output wire                                          grp_policy,
    output wire [          `CSW_HDR_SET_INDEX_WIDTH-1:0] grp_set
);

  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam EXP_WIDTH = `CSW_HDR_EXP_WIDTH;
  localparam FORMAT_WIDTH = `CSW_HDR_FORMAT_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam COORD_WIDTH = `CSW_HDR_COORD_WIDTH;
  localparam RAW_WIDTH = `CSW_HDR_RAW_WIDTH;
  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam WORD_WIDTH = `CSW_HDR_WORD_WIDTH;
  localparam SLICE_PIXELS = `CSW_HDR_SLICE_PIXELS;
  localparam SLICE_WIDTH = `CSW_HDR_COORD_WIDTH - $clog2(SLICE_PIXELS);
  localparam SLOTS = `CSW_HDR_RING_SLOTS;
  localparam BANKS = `CSW_HDR_RING_BANKS;
  localparam SLOT_WIDTH = $clog2(SLOTS);
  localparam BANK_WIDTH = $clog2(BANKS);
  localparam GROUP_WIDTH = 4;
  localparam RAW_BITS = EXPOSURES * LANES * RAW_WIDTH;
  localparam PREV_BITS = LANES * VALUE_WIDTH;
  localparam HALF_BITS = AXI_DATA_WIDTH / 2;
  localparam ITEM_WIDTH = RAW_BITS + PREV_BITS + 2 * COORD_WIDTH + EXP_WIDTH + SET_INDEX_WIDTH + 6;
  localparam OUT_DEPTH = 4;
  localparam LANE_SHIFT = $clog2(LANES);
  localparam OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);

  // Raw value masks of the formats
  localparam [RAW_WIDTH-1:0] MASK_10 = 16'h03ff;
  localparam [RAW_WIDTH-1:0] MASK_12 = 16'h0fff;
  localparam [RAW_WIDTH-1:0] MASK_14 = 16'h3fff;
  localparam [RAW_WIDTH-1:0] MASK_16 = 16'hffff;

  localparam STATE_IDLE = 2'd0;
  localparam STATE_RUN = 2'd1;
  localparam STATE_MARKER = 2'd2;

  // JOB FIELDS
  reg [1:0] state_reg;
  reg error_reg;
  reg [EXP_WIDTH-1:0] exposures_reg;
  reg [FORMAT_WIDTH-1:0] format_reg;
  reg temporal_reg;
  reg policy_reg;
  reg [SET_INDEX_WIDTH-1:0] set_reg;
  reg [DIM_WIDTH-1:0] width_reg;

  // SLICE WALK
  reg [DIM_WIDTH-1:0] remaining_reg;
  reg [DIM_WIDTH-1:0] rows_left_reg;
  reg [COORD_WIDTH-1:0] row_reg;
  reg [SLICE_WIDTH-1:0] slice_reg;
  reg [GROUP_WIDTH-1:0] group_reg;
  reg [SLOT_WIDTH-1:0] head_reg;  // first slot of the slice

  // SLICE SHAPE
  reg row_end_reg;
  reg last_row_reg;
  reg [2:0] bursts_reg;
  reg [GROUP_WIDTH-1:0] last_group_reg;

  wire [DIM_WIDTH-1:0] next_remaining = row_end_reg ? width_reg :
      remaining_reg - SLICE_PIXELS[DIM_WIDTH-1:0];
  wire [DIM_WIDTH-1:0] next_rows_left = row_end_reg ?
      rows_left_reg - {{(DIM_WIDTH - 1) {1'b0}}, 1'b1} : rows_left_reg;
  wire [SLOT_WIDTH-1:0] next_head = head_reg + {{(SLOT_WIDTH - 3) {1'b0}}, bursts_reg};
  wire [DIM_WIDTH-1:0] take_rows_left = job_height - {{(DIM_WIDTH - 1) {1'b0}}, 1'b1};

  wire next_row_end;
  wire [3:0] next_beats;
  wire next_two_halves;
  wire [2:0] next_bursts;
  wire take_row_end;
  wire [3:0] take_beats;
  wire take_two_halves;
  wire [2:0] take_bursts;

  csw_hdr_fetch_shape u_next_shape (
      .remaining(next_remaining),
      .exposures(exposures_reg),
      .temporal(temporal_reg),
      .row_end(next_row_end),
      .beats(next_beats),
      .two_halves(next_two_halves),
      .bursts(next_bursts)
  );

  csw_hdr_fetch_shape u_take_shape (
      .remaining(job_width),
      .exposures(job_exposures),
      .temporal(job_temporal),
      .row_end(take_row_end),
      .beats(take_beats),
      .two_halves(take_two_halves),
      .bursts(take_bursts)
  );

  // Two groups a raw beat, so a full slice wraps to group 15
  wire [GROUP_WIDTH-1:0] next_last_group = {next_beats[2:0], 1'b0} - 4'd1;
  wire [GROUP_WIDTH-1:0] take_last_group = {take_beats[2:0], 1'b0} - 4'd1;
  // verilator lint_off UNUSEDSIGNAL
  wire unused_beats = &{1'b0, next_beats[3], take_beats[3]};
  // verilator lint_on UNUSEDSIGNAL

  wire slice_last_group = (group_reg == last_group_reg);
  wire prev_half = group_reg[3];
  wire [2:0] prev_stream = exposures_reg + {2'b00, prev_half};

  // SLOT MASKS
  // The slots of the slice are kept as masks over the ring, loaded with the walk: the last
  // slot, the raw streams and each previous-frame half. The landed and failed checks are then
  // AND-OR trees over the slot bits instead of multiplexers indexed by the head.
  reg [SLOTS-1:0] last_mask_reg;
  reg [SLOTS-1:0] raw_mask_reg;
  reg [SLOTS-1:0] prev_low_mask_reg;
  reg [SLOTS-1:0] prev_high_mask_reg;

  wire [SLOTS-1:0] take_last_mask;
  wire [SLOTS-1:0] take_raw_mask;
  wire [SLOTS-1:0] take_prev_low_mask;
  wire [SLOTS-1:0] take_prev_high_mask;
  wire [SLOTS-1:0] next_last_mask;
  wire [SLOTS-1:0] next_raw_mask;
  wire [SLOTS-1:0] next_prev_low_mask;
  wire [SLOTS-1:0] next_prev_high_mask;

  wire [SLOT_WIDTH-1:0] take_raw_end = {{(SLOT_WIDTH - 3) {1'b0}}, job_exposures};
  wire [SLOT_WIDTH-1:0] take_last_offset = {{(SLOT_WIDTH - 3) {1'b0}}, take_bursts - 3'd1};
  wire [SLOT_WIDTH-1:0] next_raw_end = {{(SLOT_WIDTH - 3) {1'b0}}, exposures_reg};
  wire [SLOT_WIDTH-1:0] next_last_offset = {{(SLOT_WIDTH - 3) {1'b0}}, next_bursts - 3'd1};
  wire [SLOT_WIDTH-1:0] one_slot = {{(SLOT_WIDTH - 1) {1'b0}}, 1'b1};

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_mask
      wire [SLOT_WIDTH-1:0] take_offset = slot[SLOT_WIDTH-1:0] - head_reg;
      wire [SLOT_WIDTH-1:0] next_offset = slot[SLOT_WIDTH-1:0] - next_head;

      assign take_last_mask[slot] = (take_offset == take_last_offset);
      assign take_raw_mask[slot] = (take_offset < take_raw_end);
      assign take_prev_low_mask[slot] = job_temporal && (take_offset == take_raw_end);
      assign take_prev_high_mask[slot] = job_temporal && take_two_halves &&
          (take_offset == take_raw_end + one_slot);
      assign next_last_mask[slot] = (next_offset == next_last_offset);
      assign next_raw_mask[slot] = (next_offset < next_raw_end);
      assign next_prev_low_mask[slot] = temporal_reg && (next_offset == next_raw_end);
      assign next_prev_high_mask[slot] = temporal_reg && next_two_halves &&
          (next_offset == next_raw_end + one_slot);
    end
  endgenerate

  // SLICE STATUS
  // Bursts land in slot order, so the slice has landed once its last slot has.
  wire slice_landed = |(slot_landed & last_mask_reg);
  wire raw_failed = |(slot_failed & raw_mask_reg);
  wire prev_failed = prev_half ? |(slot_failed & prev_high_mask_reg) :
      |(slot_failed & prev_low_mask_reg);
  wire group_failed = raw_failed || prev_failed;

  // CREDITS
  reg read1_valid_reg;
  reg read2_valid_reg;
  wire [OUT_COUNT_WIDTH-1:0] out_count;
  wire [OUT_COUNT_WIDTH:0] credit_used = {1'b0, out_count} + {
    {(OUT_COUNT_WIDTH - 1) {1'b0}}, read1_valid_reg
  } + {{(OUT_COUNT_WIDTH - 1) {1'b0}}, read2_valid_reg};
  wire credit = (credit_used < OUT_DEPTH[OUT_COUNT_WIDTH:0]);

  // STEP
  wire running = (state_reg == STATE_RUN) && slice_landed;
  wire read_group = running && !error_reg && !group_failed && credit;
  wire fail_group = running && !error_reg && group_failed;
  wire drain_slice = running && error_reg;
  wire slice_end = (read_group && slice_last_group) || drain_slice;
  wire job_end = slice_end && last_row_reg;
  wire send_marker = (state_reg == STATE_MARKER) && job_issued && credit;
  wire take = (state_reg == STATE_IDLE) && job_valid;

  assign job_pop = send_marker;

  // SLOT FREE
  // The free of a finished slice reaches the ring a cycle later, which keeps the landed and
  // failed bit clears and the free pointer off the landed check. The walk moves its own head
  // at once, so the next slice can read in the next cycle.
  reg free_reg;
  reg [2:0] free_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b0;
    end else begin
      free_reg <= slice_end;
    end
  end

  always @(posedge clk) begin
    if (slice_end) begin
      free_count_reg <= bursts_reg;
    end
  end

  assign slot_free  = free_reg;
  assign free_count = free_count_reg;

  // JOB STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      error_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (take) begin
            state_reg <= job_bad ? STATE_MARKER : STATE_RUN;
            error_reg <= 1'b0;
          end
        end
        STATE_RUN: begin
          if (fail_group) begin
            error_reg <= 1'b1;
          end
          if (job_end) begin
            state_reg <= STATE_MARKER;
          end
        end
        STATE_MARKER: begin
          if (send_marker) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {SLOT_WIDTH{1'b0}};
    end else if (slice_end) begin
      head_reg <= next_head;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      exposures_reg <= job_exposures;
      format_reg <= job_format;
      temporal_reg <= job_temporal;
      policy_reg <= job_policy;
      set_reg <= job_set;
      width_reg <= job_width;
      remaining_reg <= job_width;
      rows_left_reg <= take_rows_left;
      row_reg <= {COORD_WIDTH{1'b0}};
      slice_reg <= {SLICE_WIDTH{1'b0}};
      group_reg <= {GROUP_WIDTH{1'b0}};
      row_end_reg <= take_row_end;
      last_row_reg <= take_row_end && (take_rows_left == {DIM_WIDTH{1'b0}});
      bursts_reg <= take_bursts;
      last_group_reg <= take_last_group;
      last_mask_reg <= take_last_mask;
      raw_mask_reg <= take_raw_mask;
      prev_low_mask_reg <= take_prev_low_mask;
      prev_high_mask_reg <= take_prev_high_mask;
    end else if (slice_end) begin
      group_reg <= {GROUP_WIDTH{1'b0}};
      remaining_reg <= next_remaining;
      rows_left_reg <= next_rows_left;
      row_end_reg <= next_row_end;
      last_row_reg <= next_row_end && (next_rows_left == {DIM_WIDTH{1'b0}});
      bursts_reg <= next_bursts;
      last_group_reg <= next_last_group;
      last_mask_reg <= next_last_mask;
      raw_mask_reg <= next_raw_mask;
      prev_low_mask_reg <= next_prev_low_mask;
      prev_high_mask_reg <= next_prev_high_mask;
      if (row_end_reg) begin
        row_reg   <= row_reg + {{(COORD_WIDTH - 1) {1'b0}}, 1'b1};
        slice_reg <= {SLICE_WIDTH{1'b0}};
      end else begin
        slice_reg <= slice_reg + {{(SLICE_WIDTH - 1) {1'b0}}, 1'b1};
      end
    end else if (read_group) begin
      group_reg <= group_reg + {{(GROUP_WIDTH - 1) {1'b0}}, 1'b1};
    end
  end

  // BANK READS
  // Bank b holds stream (b - head) mod 8 of the slice; raw streams give one beat every two
  // groups and the previous-frame stream of the group's half one beat a group.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read
      wire [BANK_WIDTH-1:0] bank_stream = bank[BANK_WIDTH-1:0] - head_reg[BANK_WIDTH-1:0];
      wire [BANK_WIDTH:0] bank_sum = {1'b0, head_reg[BANK_WIDTH-1:0]} + {1'b0, bank_stream};
      wire wrap = bank_sum[BANK_WIDTH];
      wire [SLOT_WIDTH-BANK_WIDTH-1:0] bank_row = head_reg[SLOT_WIDTH-1:BANK_WIDTH] + {
        {(SLOT_WIDTH - BANK_WIDTH - 1) {1'b0}}, wrap
      };
      wire raw_stream = (bank_stream < exposures_reg);
      wire prev_read = temporal_reg && (bank_stream == prev_stream);
      wire [2:0] beat = raw_stream ? group_reg[3:1] : group_reg[2:0];

      assign bank_rd_en[bank] = read_group && (raw_stream || prev_read);
      assign bank_rd_addr[bank*SLOT_WIDTH+:SLOT_WIDTH] = {bank_row, beat};
    end
  endgenerate

  wire [COORD_WIDTH-1:0] column = {slice_reg, group_reg, {LANE_SHIFT{1'b0}}};

  // READ PIPELINE
  // Two stages follow the two-cycle RAM read with the group's fields.
  localparam META_WIDTH = 2 * COORD_WIDTH + EXP_WIDTH + FORMAT_WIDTH + SET_INDEX_WIDTH +
      BANK_WIDTH + 8;
  wire [META_WIDTH-1:0] read_meta = {
    send_marker,
    send_marker && error_reg,
    head_reg[BANK_WIDTH-1:0],
    group_reg[0],
    prev_half,
    exposures_reg,
    format_reg,
    temporal_reg,
    policy_reg,
    set_reg,
    send_marker ? {COORD_WIDTH{1'b0}} : row_reg,
    send_marker ? {COORD_WIDTH{1'b0}} : column,
    !send_marker && (slice_reg == {SLICE_WIDTH{1'b0}}) && (group_reg == {GROUP_WIDTH{1'b0}}),
    !send_marker && row_end_reg && slice_last_group
  };
  reg [META_WIDTH-1:0] read1_meta_reg;
  reg [META_WIDTH-1:0] read2_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= read_group || send_marker;
      read2_valid_reg <= read1_valid_reg;
    end
  end

  always @(posedge clk) begin
    read1_meta_reg <= read_meta;
    read2_meta_reg <= read1_meta_reg;
  end

  wire                       item_marker;
  wire                       item_read_error;
  wire [     BANK_WIDTH-1:0] item_head;
  wire                       item_raw_half;
  wire                       item_prev_half;
  wire [      EXP_WIDTH-1:0] item_exposures;
  wire [   FORMAT_WIDTH-1:0] item_format;
  wire                       item_temporal;
  wire                       item_policy;
  wire [SET_INDEX_WIDTH-1:0] item_set;
  wire [    COORD_WIDTH-1:0] item_row;
  wire [    COORD_WIDTH-1:0] item_column;
  wire                       item_first;
  wire                       item_last;

  assign {item_marker, item_read_error, item_head, item_raw_half, item_prev_half, item_exposures,
          item_format, item_temporal, item_policy, item_set, item_row, item_column, item_first,
          item_last} = read2_meta_reg;

  // GROUP FORMAT
  wire [RAW_WIDTH-1:0] format_mask = (item_format == `CSW_HDR_FORMAT_10) ? MASK_10 :
      (item_format == `CSW_HDR_FORMAT_12) ? MASK_12 :
      (item_format == `CSW_HDR_FORMAT_14) ? MASK_14 : MASK_16;
  wire [BANK_WIDTH-1:0] prev_bank = item_head + item_exposures[BANK_WIDTH-1:0] +
      {{(BANK_WIDTH - 1) {1'b0}}, item_prev_half};
  // Flag bits of the previous words are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AXI_DATA_WIDTH-1:0] prev_beat = bank_rd_data[prev_bank*AXI_DATA_WIDTH+:AXI_DATA_WIDTH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire prev_used = item_temporal && !item_marker;

  wire [RAW_BITS-1:0] item_raw;
  wire [PREV_BITS-1:0] item_prev;

  genvar exposure;
  genvar lane;
  generate
    for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin : g_exposure
      wire [BANK_WIDTH-1:0] raw_bank = item_head + exposure[BANK_WIDTH-1:0];
      wire [AXI_DATA_WIDTH-1:0] raw_beat = bank_rd_data[raw_bank*AXI_DATA_WIDTH+:AXI_DATA_WIDTH];
      wire [HALF_BITS-1:0] raw_half = item_raw_half ? raw_beat[HALF_BITS+:HALF_BITS] :
          raw_beat[0+:HALF_BITS];
      wire raw_used = !item_marker && (exposure < item_exposures);
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign item_raw[(exposure*LANES+lane)*RAW_WIDTH+:RAW_WIDTH] =
            raw_used ? (raw_half[lane*RAW_WIDTH+:RAW_WIDTH] & format_mask) : {RAW_WIDTH{1'b0}};
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_prev
      assign item_prev[lane*VALUE_WIDTH+:VALUE_WIDTH] =
          prev_used ? prev_beat[lane*WORD_WIDTH+:VALUE_WIDTH] : {VALUE_WIDTH{1'b0}};
    end
  endgenerate

  // OUTPUT BUFFER
  // Credits cover the two reads in flight, so the buffer always has room for what arrives.
  wire [ITEM_WIDTH-1:0] out_item;
  wire                  out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  out_room;
  /* verilator lint_on UNUSEDSIGNAL */

  csw_fifo #(
      .WIDTH(ITEM_WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read2_valid_reg),
      .push_ready(out_room),
      .push_data({
        item_marker,
        item_read_error,
        item_raw,
        item_prev,
        item_row,
        item_column,
        item_first,
        item_last,
        item_exposures,
        item_temporal,
        item_policy,
        item_set
      }),
      .pop_valid(out_valid),
      .pop_ready(grp_ready && rst_n),
      .pop_data(out_item),
      .count(out_count)
  );

  assign grp_valid = out_valid && rst_n;
  assign {grp_marker, grp_read_error, grp_raw, grp_prev, grp_row, grp_column, grp_first, grp_last,
          grp_exposures, grp_temporal, grp_policy, grp_set} = out_item;

endmodule
