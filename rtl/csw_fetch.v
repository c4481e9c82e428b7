// Pixel fetch: ROI read walk, read-side mirror walk and read error drain.
`include "csw_defs.vh"

module csw_fetch #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                         job_push,
    input  wire                         job_empty,
    input  wire [`CSW_FORMAT_WIDTH-1:0] job_format,
    input  wire [  `CSW_ADDR_WIDTH-1:0] job_src_base,
    input  wire [`CSW_STRIDE_WIDTH-1:0] job_src_stride,
    input  wire [   `CSW_DIM_WIDTH-1:0] job_width,
    input  wire [   `CSW_DIM_WIDTH-1:0] job_height,
    output wire                         job_ready,

    // MEMORY MASTER, READ
    output wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_arid,
    output wire [  `CSW_ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire                         m_axi_arlock,
    output wire [                  3:0] m_axi_arcache,
    output wire [                  2:0] m_axi_arprot,
    output wire [                  3:0] m_axi_arqos,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_rid,
    input  wire [   AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,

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
  localparam BEAT_ADDR_WIDTH = `CSW_ADDR_WIDTH - OFFSET_WIDTH;
  localparam BOUNDARY_BEATS = `CSW_BURST_BOUNDARY / BUS_BYTES;
  localparam BOUNDARY_WIDTH = $clog2(BOUNDARY_BEATS);
  localparam BURST_WIDTH = BOUNDARY_WIDTH + 1;  // holds 1 to BOUNDARY_BEATS
  localparam ROW_BYTES_WIDTH = `CSW_DIM_WIDTH + 2;  // beat offset plus 2 * WIDTH - 1
  localparam ROW_BEATS_WIDTH = ROW_BYTES_WIDTH;
  localparam OUTSTANDING_WIDTH = $clog2(`CSW_MAX_READ_BURSTS + 1);
  localparam SEQ_WIDTH = 2;  // jobs in flight between the two walkers stay below 4

  localparam AR_CONTEXT_WIDTH = 1 + `CSW_FORMAT_WIDTH + `CSW_ADDR_WIDTH + `CSW_STRIDE_WIDTH +
      2 * `CSW_DIM_WIDTH;
  localparam R_CONTEXT_WIDTH = 1 + `CSW_FORMAT_WIDTH + 2 * `CSW_DIM_WIDTH + 2 * OFFSET_WIDTH;
  localparam CONTEXT_DEPTH = 2;

  localparam [1:0] AR_IDLE = 2'd0;
  localparam [1:0] AR_LOAD = 2'd1;
  localparam [1:0] AR_RUN = 2'd2;

  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_LOAD = 3'd1;
  localparam [2:0] R_RUN = 3'd2;
  localparam [2:0] R_EMPTY = 3'd3;
  localparam [2:0] R_DRAIN_WALK = 3'd4;
  localparam [2:0] R_DRAIN_COUNT = 3'd5;

  // Token kinds, which must match csw_fetch_align
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_ERROR = 2'd1;
  localparam [1:0] KIND_EMPTY = 2'd2;

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] RESP_OKAY = 2'b00;

  // CONTEXT FIFOS
  wire                               ar_context_push_ready;
  wire                               ar_context_valid;
  wire                               ar_context_pop;
  wire [       AR_CONTEXT_WIDTH-1:0] ar_context;
  wire                               r_context_push_ready;
  wire                               r_context_valid;
  wire                               r_context_pop;
  wire [        R_CONTEXT_WIDTH-1:0] r_context;
  wire [$clog2(CONTEXT_DEPTH+1)-1:0] ar_context_count;
  wire [$clog2(CONTEXT_DEPTH+1)-1:0] r_context_count;

  assign job_ready = ar_context_push_ready && r_context_push_ready;

  csw_fifo #(
      .WIDTH(AR_CONTEXT_WIDTH),
      .DEPTH(CONTEXT_DEPTH)
  ) u_ar_context (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(ar_context_push_ready),
      .push_data({job_empty, job_format, job_src_base, job_src_stride, job_width, job_height}),
      .pop_valid(ar_context_valid),
      .pop_ready(ar_context_pop),
      .pop_data(ar_context),
      .count(ar_context_count)
  );

  csw_fifo #(
      .WIDTH(R_CONTEXT_WIDTH),
      .DEPTH(CONTEXT_DEPTH)
  ) u_r_context (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(r_context_push_ready),
      .push_data({
        job_empty,
        job_format,
        job_width,
        job_height,
        job_src_base[OFFSET_WIDTH-1:0],
        job_src_stride[OFFSET_WIDTH-1:0]
      }),
      .pop_valid(r_context_valid),
      .pop_ready(r_context_pop),
      .pop_data(r_context),
      .count(r_context_count)
  );

  // CONTEXT FIELDS
  wire ar_context_empty = ar_context[AR_CONTEXT_WIDTH-1];
  wire [`CSW_FORMAT_WIDTH-1:0] ar_context_format =
      ar_context[AR_CONTEXT_WIDTH-2-:`CSW_FORMAT_WIDTH];
  wire [  `CSW_ADDR_WIDTH-1:0] ar_context_base =
      ar_context[2*`CSW_DIM_WIDTH+`CSW_STRIDE_WIDTH+:`CSW_ADDR_WIDTH];
  wire [`CSW_STRIDE_WIDTH-1:0] ar_context_stride = ar_context[2*`CSW_DIM_WIDTH+:`CSW_STRIDE_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] ar_context_width = ar_context[`CSW_DIM_WIDTH+:`CSW_DIM_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] ar_context_height = ar_context[0+:`CSW_DIM_WIDTH];

  wire r_context_empty = r_context[R_CONTEXT_WIDTH-1];
  wire [`CSW_FORMAT_WIDTH-1:0] r_context_format = r_context[R_CONTEXT_WIDTH-2-:`CSW_FORMAT_WIDTH];
  wire [   `CSW_DIM_WIDTH-1:0] r_context_width =
      r_context[`CSW_DIM_WIDTH+2*OFFSET_WIDTH+:`CSW_DIM_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] r_context_height = r_context[2*OFFSET_WIDTH+:`CSW_DIM_WIDTH];
  wire [OFFSET_WIDTH-1:0] r_context_base_offset = r_context[OFFSET_WIDTH+:OFFSET_WIDTH];
  wire [OFFSET_WIDTH-1:0] r_context_stride_offset = r_context[0+:OFFSET_WIDTH];

  // Last byte of a row, relative to its first
  wire [  ROW_BYTES_WIDTH-1:0] ar_context_row_bytes_m1 =
      ((ar_context_format == `CSW_FORMAT_8) ? {2'b00, ar_context_width} :
                                              {1'b0, ar_context_width, 1'b0}) - 1'b1;
  wire [  ROW_BYTES_WIDTH-1:0] r_context_row_bytes_m1 =
      ((r_context_format == `CSW_FORMAT_8) ? {2'b00, r_context_width} :
                                             {1'b0, r_context_width, 1'b0}) - 1'b1;

  // SHARED STATE
  reg [OUTSTANDING_WIDTH-1:0] outstanding_reg;  // bursts loaded and not yet ended
  reg hold_reg;  // no bursts while a failed job drains
  reg [SEQ_WIDTH-1:0] ar_seq_reg;
  reg [SEQ_WIDTH-1:0] r_seq_reg;
  reg [1:0] ar_state_reg;
  reg [2:0] r_state_reg;

  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_last_fire = r_fire && m_axi_rlast;
  wire r_error = (m_axi_rresp != RESP_OKAY);
  wire r_error_fire = r_fire && (r_state_reg == R_RUN) && r_error;

  // AR WALKER
  reg [1:0] ar_state_next;
  reg [`CSW_ADDR_WIDTH-1:0] ar_next_row_reg;
  reg [`CSW_ADDR_WIDTH-1:0] ar_next_row_next;
  reg [`CSW_STRIDE_WIDTH-1:0] ar_stride_reg;
  reg [`CSW_STRIDE_WIDTH-1:0] ar_stride_next;
  reg [ROW_BYTES_WIDTH-1:0] ar_row_bytes_m1_reg;
  reg [ROW_BYTES_WIDTH-1:0] ar_row_bytes_m1_next;
  reg [`CSW_DIM_WIDTH-1:0] ar_rows_left_reg;
  reg [`CSW_DIM_WIDTH-1:0] ar_rows_left_next;
  reg [BEAT_ADDR_WIDTH-1:0] ar_beat_reg;
  reg [BEAT_ADDR_WIDTH-1:0] ar_beat_next;
  reg [ROW_BEATS_WIDTH-1:0] ar_beats_left_reg;
  reg [ROW_BEATS_WIDTH-1:0] ar_beats_left_next;
  reg [SEQ_WIDTH-1:0] ar_seq_next;

  reg arvalid_reg;
  reg arvalid_next;
  reg [`CSW_ADDR_WIDTH-1:0] araddr_reg;
  reg [`CSW_ADDR_WIDTH-1:0] araddr_next;
  reg [7:0] arlen_reg;
  reg [7:0] arlen_next;

  wire ar_abandon = (r_state_reg == R_DRAIN_COUNT);
  wire ar_slot_free = !arvalid_reg || m_axi_arready;
  wire ar_budget = (outstanding_reg < `CSW_MAX_READ_BURSTS);
  // The hold starts a cycle after the error beat, so that beat also blocks a load.
  wire ar_load = (ar_state_reg == AR_RUN) && ar_slot_free && ar_budget && !hold_reg &&
      !r_error_fire;

  // Next row, prepared one row ahead
  wire [      ROW_BYTES_WIDTH-1:0] ar_row_end =
      {{(ROW_BYTES_WIDTH - OFFSET_WIDTH) {1'b0}}, ar_next_row_reg[OFFSET_WIDTH-1:0]} +
      ar_row_bytes_m1_reg;
  wire [      ROW_BEATS_WIDTH-1:0] ar_row_beats =
      {{OFFSET_WIDTH{1'b0}}, ar_row_end[ROW_BYTES_WIDTH-1:OFFSET_WIDTH]} + 1'b1;
  wire [      `CSW_ADDR_WIDTH-1:0] ar_row_after =
      ar_next_row_reg + {{(`CSW_ADDR_WIDTH - `CSW_STRIDE_WIDTH) {1'b0}}, ar_stride_reg};

  // Burst to the boundary or the row end
  wire [          BURST_WIDTH-1:0] ar_boundary_beats =
      BOUNDARY_BEATS[BURST_WIDTH-1:0] - {1'b0, ar_beat_reg[BOUNDARY_WIDTH-1:0]};
  wire                             ar_row_ends =
      (ar_beats_left_reg <= {{(ROW_BEATS_WIDTH - BURST_WIDTH) {1'b0}}, ar_boundary_beats});
  wire [          BURST_WIDTH-1:0] ar_burst_beats =
      ar_row_ends ? ar_beats_left_reg[BURST_WIDTH-1:0] : ar_boundary_beats;
  wire [BEAT_ADDR_WIDTH-BOUNDARY_WIDTH-1:0] ar_block_after =
      ar_beat_reg[BEAT_ADDR_WIDTH-1:BOUNDARY_WIDTH] + 1'b1;

  always @* begin
    ar_state_next        = ar_state_reg;
    ar_next_row_next     = ar_next_row_reg;
    ar_stride_next       = ar_stride_reg;
    ar_row_bytes_m1_next = ar_row_bytes_m1_reg;
    ar_rows_left_next    = ar_rows_left_reg;
    ar_beat_next         = ar_beat_reg;
    ar_beats_left_next   = ar_beats_left_reg;
    ar_seq_next          = ar_seq_reg;
    arvalid_next         = arvalid_reg && !m_axi_arready;
    araddr_next          = araddr_reg;
    arlen_next           = arlen_reg;

    case (ar_state_reg)
      AR_IDLE: begin
        if (ar_context_valid && !hold_reg) begin
          ar_seq_next = ar_seq_reg + 1'b1;
          if (!ar_context_empty) begin
            ar_state_next        = AR_LOAD;
            ar_next_row_next     = ar_context_base;
            ar_stride_next       = ar_context_stride;
            ar_row_bytes_m1_next = ar_context_row_bytes_m1;
            ar_rows_left_next    = ar_context_height;
          end
        end
      end

      AR_LOAD: begin
        ar_state_next      = AR_RUN;
        ar_beat_next       = ar_next_row_reg[`CSW_ADDR_WIDTH-1:OFFSET_WIDTH];
        ar_beats_left_next = ar_row_beats;
        ar_next_row_next   = ar_row_after;
      end

      AR_RUN: begin
        if (ar_abandon) begin
          ar_state_next = AR_IDLE;
        end else if (ar_load) begin
          arvalid_next = 1'b1;
          araddr_next  = {ar_beat_reg, {OFFSET_WIDTH{1'b0}}};
          arlen_next   = {{(8 - BURST_WIDTH) {1'b0}}, ar_burst_beats} - 1'b1;
          if (ar_row_ends) begin
            if (ar_rows_left_reg == {{(`CSW_DIM_WIDTH - 1) {1'b0}}, 1'b1}) begin
              ar_state_next = AR_IDLE;
            end
            ar_rows_left_next  = ar_rows_left_reg - 1'b1;
            ar_beat_next       = ar_next_row_reg[`CSW_ADDR_WIDTH-1:OFFSET_WIDTH];
            ar_beats_left_next = ar_row_beats;
            ar_next_row_next   = ar_row_after;
          end else begin
            ar_beat_next = {ar_block_after, {BOUNDARY_WIDTH{1'b0}}};
            ar_beats_left_next = ar_beats_left_reg -
                {{(ROW_BEATS_WIDTH - BURST_WIDTH) {1'b0}}, ar_burst_beats};
          end
        end
      end

      default: ar_state_next = AR_IDLE;
    endcase
  end

  assign ar_context_pop = (ar_state_reg == AR_IDLE) && ar_context_valid && !hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_state_reg <= AR_IDLE;
      ar_seq_reg   <= {SEQ_WIDTH{1'b0}};
      arvalid_reg  <= 1'b0;
    end else begin
      ar_state_reg <= ar_state_next;
      ar_seq_reg   <= ar_seq_next;
      arvalid_reg  <= arvalid_next;
    end
  end

  always @(posedge clk) begin
    ar_next_row_reg     <= ar_next_row_next;
    ar_stride_reg       <= ar_stride_next;
    ar_row_bytes_m1_reg <= ar_row_bytes_m1_next;
    ar_rows_left_reg    <= ar_rows_left_next;
    ar_beat_reg         <= ar_beat_next;
    ar_beats_left_reg   <= ar_beats_left_next;
    araddr_reg          <= araddr_next;
    arlen_reg           <= arlen_next;
  end

  assign m_axi_arid    = {`CSW_AXI_ID_WIDTH{1'b0}};
  assign m_axi_araddr  = araddr_reg;
  assign m_axi_arlen   = arlen_reg;
  assign m_axi_arsize  = OFFSET_WIDTH[2:0];
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = `CSW_AXI_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;
  assign m_axi_arvalid = arvalid_reg;

  // OUTSTANDING BURSTS
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_WIDTH{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_WIDTH - 1) {1'b0}}, ar_load} -
          {{(OUTSTANDING_WIDTH - 1) {1'b0}}, r_last_fire};
    end
  end

  // R WALKER
  reg [2:0] r_state_next;
  reg [`CSW_FORMAT_WIDTH-1:0] r_format_reg;
  reg [`CSW_FORMAT_WIDTH-1:0] r_format_next;
  reg [`CSW_DIM_WIDTH-1:0] r_width_reg;
  reg [`CSW_DIM_WIDTH-1:0] r_width_next;
  reg [`CSW_DIM_WIDTH-1:0] r_rows_left_reg;
  reg [`CSW_DIM_WIDTH-1:0] r_rows_left_next;
  reg [ROW_BYTES_WIDTH-1:0] r_row_bytes_m1_reg;
  reg [ROW_BYTES_WIDTH-1:0] r_row_bytes_m1_next;
  reg [OFFSET_WIDTH-1:0] r_next_offset_reg;
  reg [OFFSET_WIDTH-1:0] r_next_offset_next;
  reg [OFFSET_WIDTH-1:0] r_stride_offset_reg;
  reg [OFFSET_WIDTH-1:0] r_stride_offset_next;
  reg [OFFSET_WIDTH-1:0] r_offset_reg;
  reg [OFFSET_WIDTH-1:0] r_offset_next;
  reg [ROW_BEATS_WIDTH-1:0] r_beats_left_reg;
  reg [ROW_BEATS_WIDTH-1:0] r_beats_left_next;
  reg r_row_first_reg;
  reg r_row_first_next;
  reg [SEQ_WIDTH-1:0] r_seq_next;
  reg hold_next;

  wire align_ready;
  wire ar_same_job = (ar_state_reg != AR_IDLE) && (ar_seq_reg == r_seq_reg);
  wire r_row_last = (r_beats_left_reg == {{(ROW_BEATS_WIDTH - 1) {1'b0}}, 1'b1});
  wire r_job_last = r_row_last && (r_rows_left_reg == {{(`CSW_DIM_WIDTH - 1) {1'b0}}, 1'b1});

  wire [ROW_BYTES_WIDTH-1:0] r_row_end =
      {{(ROW_BYTES_WIDTH - OFFSET_WIDTH) {1'b0}}, r_next_offset_reg} + r_row_bytes_m1_reg;
  wire [ROW_BEATS_WIDTH-1:0] r_row_beats =
      {{OFFSET_WIDTH{1'b0}}, r_row_end[ROW_BYTES_WIDTH-1:OFFSET_WIDTH]} + 1'b1;

  wire r_walking = (r_state_reg == R_RUN) || (r_state_reg == R_DRAIN_WALK);

  always @* begin
    r_state_next         = r_state_reg;
    r_format_next        = r_format_reg;
    r_width_next         = r_width_reg;
    r_rows_left_next     = r_rows_left_reg;
    r_row_bytes_m1_next  = r_row_bytes_m1_reg;
    r_next_offset_next   = r_next_offset_reg;
    r_stride_offset_next = r_stride_offset_reg;
    r_offset_next        = r_offset_reg;
    r_beats_left_next    = r_beats_left_reg;
    r_row_first_next     = r_row_first_reg;
    r_seq_next           = r_seq_reg;
    hold_next            = hold_reg;

    case (r_state_reg)
      R_IDLE: begin
        if (r_context_valid) begin
          r_seq_next           = r_seq_reg + 1'b1;
          r_state_next         = r_context_empty ? R_EMPTY : R_LOAD;
          r_format_next        = r_context_format;
          r_width_next         = r_context_width;
          r_rows_left_next     = r_context_height;
          r_row_bytes_m1_next  = r_context_row_bytes_m1;
          r_next_offset_next   = r_context_base_offset;
          r_stride_offset_next = r_context_stride_offset;
        end
      end

      R_LOAD: begin
        r_state_next       = R_RUN;
        r_beats_left_next  = r_row_beats;
        r_offset_next      = r_next_offset_reg;
        r_next_offset_next = r_next_offset_reg + r_stride_offset_reg;
        r_row_first_next   = 1'b1;
      end

      R_EMPTY: begin
        if (align_ready) begin
          r_state_next = R_IDLE;
        end
      end

      R_DRAIN_COUNT: begin
        // Beats of the failed job's bursts are all in once the count is zero,
        // because no burst of a later job was loaded since the error.
        if (outstanding_reg == {OUTSTANDING_WIDTH{1'b0}}) begin
          r_state_next = R_IDLE;
          hold_next    = 1'b0;
        end
      end

      default: begin
      end
    endcase

    // Walk advance on every beat of the job
    if (r_walking && r_fire) begin
      if (r_row_last) begin
        r_rows_left_next   = r_rows_left_reg - 1'b1;
        r_beats_left_next  = r_row_beats;
        r_offset_next      = r_next_offset_reg;
        r_next_offset_next = r_next_offset_reg + r_stride_offset_reg;
        r_row_first_next   = 1'b1;
      end else begin
        r_beats_left_next = r_beats_left_reg - 1'b1;
        r_row_first_next  = 1'b0;
      end
      if (r_job_last) begin
        r_state_next = R_IDLE;
        hold_next    = 1'b0;
      end else if ((r_state_reg == R_RUN) && r_error) begin
        r_state_next = ar_same_job ? R_DRAIN_COUNT : R_DRAIN_WALK;
        hold_next    = 1'b1;
      end
    end
  end

  assign r_context_pop = (r_state_reg == R_IDLE) && r_context_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_state_reg <= R_IDLE;
      r_seq_reg   <= {SEQ_WIDTH{1'b0}};
      hold_reg    <= 1'b0;
    end else begin
      r_state_reg <= r_state_next;
      r_seq_reg   <= r_seq_next;
      hold_reg    <= hold_next;
    end
  end

  always @(posedge clk) begin
    r_format_reg        <= r_format_next;
    r_width_reg         <= r_width_next;
    r_rows_left_reg     <= r_rows_left_next;
    r_row_bytes_m1_reg  <= r_row_bytes_m1_next;
    r_next_offset_reg   <= r_next_offset_next;
    r_stride_offset_reg <= r_stride_offset_next;
    r_offset_reg        <= r_offset_next;
    r_beats_left_reg    <= r_beats_left_next;
    r_row_first_reg     <= r_row_first_next;
  end

  // READ DATA INTO THE WINDOW
  wire       align_valid = ((r_state_reg == R_RUN) && m_axi_rvalid) || (r_state_reg == R_EMPTY);
  wire [1:0] align_kind = (r_state_reg == R_EMPTY) ? KIND_EMPTY : r_error ? KIND_ERROR : KIND_DATA;

  assign m_axi_rready = ((r_state_reg == R_RUN) && align_ready) ||
      (r_state_reg == R_DRAIN_WALK) || (r_state_reg == R_DRAIN_COUNT);

  csw_fetch_align #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(align_valid),
      .in_ready(align_ready),
      .in_kind(align_kind),
      .in_row_first(r_row_first_reg),
      .in_offset(r_offset_reg),
      .in_job_last(r_job_last),
      .in_format(r_format_reg),
      .in_width(r_width_reg),
      .in_data(m_axi_rdata),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column)
  );

  // Unused read ID (every read uses ID 0), FIFO counts and row end offsets
  wire unused_inputs = &{
    1'b0,
    m_axi_rid,
    ar_context_count,
    r_context_count,
    ar_row_end[OFFSET_WIDTH-1:0],
    r_row_end[OFFSET_WIDTH-1:0]
  };

endmodule
