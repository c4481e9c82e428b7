// Coswig-HDR output writer with in-order job retirement.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_out #(
    parameter LANES = 8,
    parameter AXI_DATA_WIDTH = 256
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                         job_push,
    input  wire [  `CSW_ADDR_WIDTH-1:0] job_out_base,
    input  wire [`CSW_STRIDE_WIDTH-1:0] job_out_stride,
    output wire                         job_ready,

    // RESULT GROUPS
    input  wire                                 res_valid,
    output wire                                 res_ready,
    input  wire                                 res_marker,
    input  wire                                 res_read_error,
    input  wire [LANES*`CSW_HDR_WORD_WIDTH-1:0] res_words,
    input  wire [     `CSW_HDR_COORD_WIDTH-1:0] res_row,
    input  wire [     `CSW_HDR_COORD_WIDTH-1:0] res_column,
    input  wire                                 res_last,

    // AXI WRITE
    output wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_awid,
    output wire [  `CSW_ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awlock,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire [                  3:0] m_axi_awqos,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [   AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output wire [ AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,

    // RETIREMENT
    output wire                            retire_valid,
    output wire                            retire_read_error,
    output wire                            retire_write_error,
    output wire [`CSW_HDR_COUNT_WIDTH-1:0] retire_ghost,
    output wire [`CSW_HDR_COUNT_WIDTH-1:0] retire_clipped,
    output wire [`CSW_HDR_COUNT_WIDTH-1:0] retire_motion
);

  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam STRIDE_WIDTH = `CSW_STRIDE_WIDTH;
  localparam COORD_WIDTH = `CSW_HDR_COORD_WIDTH;
  localparam COUNT_WIDTH = `CSW_HDR_COUNT_WIDTH;
  localparam WORD_WIDTH = `CSW_HDR_WORD_WIDTH;
  localparam GROUP_WIDTH = LANES * WORD_WIDTH;
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam BYTE_SHIFT = $clog2(BUS_BYTES);
  localparam WORD_SHIFT = $clog2(WORD_WIDTH / 8);
  localparam LANE_SHIFT = $clog2(LANES);
  localparam BURST_BEATS = `CSW_BURST_BOUNDARY / BUS_BYTES;
  localparam LEN_WIDTH = $clog2(BURST_BEATS);
  localparam TALLY_WIDTH = $clog2(LANES + 1);
  localparam JOB_DEPTH = `CSW_HDR_JOB_DEPTH;
  localparam BEAT_DEPTH = 16;
  localparam ADDRESS_DEPTH = 4;
  localparam LENGTH_DEPTH = BEAT_DEPTH;  // every burst in it still has a beat queued
  localparam PENDING_DEPTH = 32;  // write bursts outstanding, with the job ends between them
  localparam CONTEXT_WIDTH = ADDR_WIDTH + STRIDE_WIDTH;
  localparam INPUT_WIDTH = 3 + COORD_WIDTH + GROUP_WIDTH;
  localparam SUMMARY_WIDTH = 1 + 3 * COUNT_WIDTH;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] MOTION_HIGH = 4'd15;

  // JOB CONTEXT
  // The current job's context sits in registers, with the jobs behind it in
  // the queue. The row base is then always a register, and no 40-bit add
  // follows the queue's read multiplexer.
  reg                          context_valid_reg;
  reg  [       ADDR_WIDTH-1:0] row_base_reg;
  reg  [     STRIDE_WIDTH-1:0] stride_reg;

  wire                         queue_valid;
  wire                         queue_push_ready;
  wire [       ADDR_WIDTH-1:0] queue_out_base;
  wire [     STRIDE_WIDTH-1:0] queue_out_stride;
  wire [$clog2(JOB_DEPTH)-1:0] queue_level;

  wire                         context_pop;
  wire                         context_load = !context_valid_reg || context_pop;
  wire                         job_fire = job_push && queue_push_ready;
  wire                         job_bypass = context_load && !queue_valid;

  csw_fifo #(
      .WIDTH(CONTEXT_WIDTH),
      .DEPTH(JOB_DEPTH - 1)
  ) u_context_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push && !job_bypass),
      .push_ready(queue_push_ready),
      .push_data({job_out_base, job_out_stride}),
      .pop_valid(queue_valid),
      .pop_ready(context_load),
      .pop_data({queue_out_base, queue_out_stride}),
      .count(queue_level)
  );

  assign job_ready = queue_push_ready && rst_n;

  // INPUT SKID
  wire                   in_valid;
  wire                   in_ready;
  wire                   in_marker;
  wire                   in_read_error;
  wire                   in_last;
  wire [COORD_WIDTH-1:0] in_column;
  wire [GROUP_WIDTH-1:0] in_words;
  wire                   skid_ready;

  csw_skid #(
      .WIDTH(INPUT_WIDTH)
  ) u_result_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(res_valid),
      .s_ready(skid_ready),
      .s_data({res_marker, res_read_error, res_last, res_column, res_words}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data({in_marker, in_read_error, in_last, in_column, in_words})
  );

  assign res_ready = skid_ready && rst_n;

  // GROUP ADDRESS
  // Rows start on a 256-byte boundary, so the column alone gives the beat's
  // place in its block.
  wire [ADDR_WIDTH-1:0] column_offset = {
    {(ADDR_WIDTH - COORD_WIDTH - WORD_SHIFT) {1'b0}}, in_column, {WORD_SHIFT{1'b0}}
  };
  wire [ADDR_WIDTH-1:0] group_addr = row_base_reg + column_offset;
  wire [LEN_WIDTH-1:0] block_beat = in_column[LANE_SHIFT+:LEN_WIDTH];
  wire block_end = in_last || (block_beat == {LEN_WIDTH{1'b1}});

  // OPEN BURST
  reg open_valid_reg;
  reg [ADDR_WIDTH-1:0] open_addr_reg;
  reg [LEN_WIDTH-1:0] open_len_reg;  // beats gathered, less one

  wire [ADDR_WIDTH-1:0] burst_addr = open_valid_reg ? open_addr_reg : group_addr;
  wire [LEN_WIDTH-1:0] burst_len = open_valid_reg ? open_len_reg + 1'b1 : {LEN_WIDTH{1'b0}};

  // INTAKE
  wire beat_push_ready;
  wire address_push_ready;
  wire pending_push_ready;
  wire summary_push_ready;
  wire close_room = address_push_ready && pending_push_ready;
  wire group_accept = beat_push_ready && (!block_end || close_room);
  // A marker behind a cut prefix first closes the open burst, because the
  // burst and the job end take one retirement queue entry a cycle each.
  wire marker_accept = !open_valid_reg && pending_push_ready && summary_push_ready;

  assign in_ready = in_marker ? marker_accept : group_accept;

  wire group_fire = in_valid && !in_marker && in_ready;
  wire marker_fire = in_valid && in_marker && in_ready;
  wire marker_close = in_valid && in_marker && open_valid_reg && close_room;
  wire close_now = (group_fire && block_end) || marker_close;
  wire [ADDR_WIDTH-1:0] close_addr = marker_close ? open_addr_reg : burst_addr;
  wire [LEN_WIDTH-1:0] close_len = marker_close ? open_len_reg : burst_len;

  assign context_pop = marker_fire;

  // CURRENT JOB
  // A job pushed while the registers are free, or freed by the marker in the
  // same cycle, goes straight into them when the queue is empty. The queue is
  // one entry short of JOB_DEPTH, so job_ready still falls at eight jobs.
  always @(posedge clk) begin
    if (!rst_n) begin
      context_valid_reg <= 1'b0;
    end else if (context_load) begin
      context_valid_reg <= queue_valid || job_fire;
    end
  end

  always @(posedge clk) begin
    if (context_load) begin
      row_base_reg <= queue_valid ? queue_out_base : job_out_base;
      stride_reg   <= queue_valid ? queue_out_stride : job_out_stride;
    end else if (group_fire && in_last) begin
      row_base_reg <= row_base_reg + {{(ADDR_WIDTH - STRIDE_WIDTH) {1'b0}}, stride_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg <= 1'b0;
    end else if (group_fire) begin
      open_valid_reg <= !block_end;
    end else if (marker_close) begin
      open_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (group_fire) begin
      open_addr_reg <= burst_addr;
      open_len_reg  <= burst_len;
    end
  end

  // PIXEL COUNTS
  // Each group's tallies are registered and added a cycle later, so the
  // marker takes the running totals plus the last group's tallies.
  reg [TALLY_WIDTH-1:0] ghost_tally;
  reg [TALLY_WIDTH-1:0] clipped_tally;
  reg [TALLY_WIDTH-1:0] motion_tally;
  reg [TALLY_WIDTH-1:0] ghost_tally_reg;
  reg [TALLY_WIDTH-1:0] clipped_tally_reg;
  reg [TALLY_WIDTH-1:0] motion_tally_reg;
  reg [COUNT_WIDTH-1:0] ghost_reg;
  reg [COUNT_WIDTH-1:0] clipped_reg;
  reg [COUNT_WIDTH-1:0] motion_reg;
  integer lane;

  always @(*) begin
    ghost_tally   = {TALLY_WIDTH{1'b0}};
    clipped_tally = {TALLY_WIDTH{1'b0}};
    motion_tally  = {TALLY_WIDTH{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ghost_tally = ghost_tally +
          {{(TALLY_WIDTH - 1) {1'b0}},
           |in_words[lane*WORD_WIDTH+`CSW_HDR_WORD_GHOST+:`CSW_HDR_GHOST_WIDTH]};
      clipped_tally = clipped_tally +
          {{(TALLY_WIDTH - 1) {1'b0}}, in_words[lane*WORD_WIDTH+`CSW_HDR_WORD_CLIPPED]};
      motion_tally = motion_tally + {
        {(TALLY_WIDTH - 1) {1'b0}},
        in_words[lane*WORD_WIDTH+`CSW_HDR_WORD_KIDX+:`CSW_HDR_KIDX_WIDTH] == MOTION_HIGH
      };
    end
  end

  wire [COUNT_WIDTH-1:0] ghost_total = ghost_reg +
      {{(COUNT_WIDTH - TALLY_WIDTH) {1'b0}}, ghost_tally_reg};
  wire [COUNT_WIDTH-1:0] clipped_total = clipped_reg +
      {{(COUNT_WIDTH - TALLY_WIDTH) {1'b0}}, clipped_tally_reg};
  wire [COUNT_WIDTH-1:0] motion_total = motion_reg +
      {{(COUNT_WIDTH - TALLY_WIDTH) {1'b0}}, motion_tally_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      ghost_tally_reg   <= {TALLY_WIDTH{1'b0}};
      clipped_tally_reg <= {TALLY_WIDTH{1'b0}};
      motion_tally_reg  <= {TALLY_WIDTH{1'b0}};
    end else if (group_fire) begin
      ghost_tally_reg   <= ghost_tally;
      clipped_tally_reg <= clipped_tally;
      motion_tally_reg  <= motion_tally;
    end else begin
      ghost_tally_reg   <= {TALLY_WIDTH{1'b0}};
      clipped_tally_reg <= {TALLY_WIDTH{1'b0}};
      motion_tally_reg  <= {TALLY_WIDTH{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || marker_fire) begin
      ghost_reg   <= {COUNT_WIDTH{1'b0}};
      clipped_reg <= {COUNT_WIDTH{1'b0}};
      motion_reg  <= {COUNT_WIDTH{1'b0}};
    end else begin
      ghost_reg   <= ghost_total;
      clipped_reg <= clipped_total;
      motion_reg  <= motion_total;
    end
  end

  // BEATS
  wire                            beat_valid;
  wire                            beat_pop;
  wire [         GROUP_WIDTH-1:0] beat_head;
  wire [$clog2(BEAT_DEPTH+1)-1:0] beat_level;

  csw_fifo #(
      .WIDTH(GROUP_WIDTH),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(group_fire),
      .push_ready(beat_push_ready),
      .push_data(in_words),
      .pop_valid(beat_valid),
      .pop_ready(beat_pop),
      .pop_data(beat_head),
      .count(beat_level)
  );

  // ADDRESS CHANNEL
  wire                               address_valid;
  wire [             ADDR_WIDTH-1:0] address_head;
  wire [              LEN_WIDTH-1:0] address_len;
  wire [$clog2(ADDRESS_DEPTH+1)-1:0] address_level;
  wire                               aw_fire = m_axi_awvalid && m_axi_awready;

  csw_fifo #(
      .WIDTH(ADDR_WIDTH + LEN_WIDTH),
      .DEPTH(ADDRESS_DEPTH)
  ) u_address_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(close_now),
      .push_ready(address_push_ready),
      .push_data({close_addr, close_len}),
      .pop_valid(address_valid),
      .pop_ready(aw_fire),
      .pop_data({address_head, address_len}),
      .count(address_level)
  );

  assign m_axi_awid    = {`CSW_AXI_ID_WIDTH{1'b0}};
  assign m_axi_awaddr  = address_head;
  assign m_axi_awlen   = {{(8 - LEN_WIDTH) {1'b0}}, address_len};
  assign m_axi_awsize  = BYTE_SHIFT[2:0];
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = `CSW_AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_awvalid = address_valid && rst_n;

  // DATA CHANNEL
  // A burst's length enters this queue at its address handshake. No beat can
  // then leave ahead of its address.
  wire                              length_valid;
  wire                              length_pop;
  wire [             LEN_WIDTH-1:0] length_head;
  wire                              length_push_ready;
  wire [$clog2(LENGTH_DEPTH+1)-1:0] length_level;
  reg  [             LEN_WIDTH-1:0] beat_index_reg;

  csw_fifo #(
      .WIDTH(LEN_WIDTH),
      .DEPTH(LENGTH_DEPTH)
  ) u_length_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(aw_fire),
      .push_ready(length_push_ready),
      .push_data(address_len),
      .pop_valid(length_valid),
      .pop_ready(length_pop),
      .pop_data(length_head),
      .count(length_level)
  );

  // The length queue's storage is not reset, so wlast is held low while the
  // queue is empty.
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire wlast = (beat_index_reg == length_head);

  assign m_axi_wvalid = length_valid && beat_valid && rst_n;
  assign m_axi_wdata  = beat_head;
  assign m_axi_wstrb  = {BUS_BYTES{1'b1}};
  assign m_axi_wlast  = length_valid && wlast;
  assign beat_pop     = w_fire;
  assign length_pop   = w_fire && wlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index_reg <= {LEN_WIDTH{1'b0}};
    end else if (w_fire) begin
      beat_index_reg <= wlast ? {LEN_WIDTH{1'b0}} : beat_index_reg + 1'b1;
    end
  end

  // RETIREMENT
  wire                     pending_push = close_now || marker_fire;
  wire                     retire_now;
  wire [SUMMARY_WIDTH-1:0] retire_summary;

  csw_write_retire #(
      .PENDING_DEPTH(PENDING_DEPTH),
      .JOB_DEPTH(JOB_DEPTH),
      .SUMMARY_WIDTH(SUMMARY_WIDTH)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pending_push),
      .push_job_end(marker_fire),
      .push_summary({in_read_error, ghost_total, clipped_total, motion_total}),
      .push_ready(pending_push_ready),
      .summary_ready(summary_push_ready),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .retire_now(retire_now),
      .retire_valid(retire_valid),
      .retire_write_error(retire_write_error),
      .retire_summary(retire_summary)
  );

  assign {retire_read_error, retire_ghost, retire_clipped, retire_motion} = retire_summary;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_out = &{
    1'b0,
    res_row,
    m_axi_bid,
    queue_level,
    beat_level,
    address_level,
    length_push_ready,
    length_level,
    retire_now
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
