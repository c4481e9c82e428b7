// Blob record output: area filter, counts, record bursts and in-order retirement.
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module csw_ccl_out #(
    parameter AXI_DATA_WIDTH = 256
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                            job_push,
    input  wire [     `CSW_ADDR_WIDTH-1:0] job_dst_base,
    input  wire [ `CSW_CCL_AREA_WIDTH-1:0] job_min_area,
    input  wire [`CSW_CCL_COUNT_WIDTH-1:0] job_capacity,
    output wire                            job_ready,

    // RECORDS
    input  wire                                rec_valid,
    output wire                                rec_ready,
    input  wire                                rec_marker,
    input  wire                                rec_read_error,
    input  wire                                rec_label_overflow,
    input  wire [     `CSW_CCL_AREA_WIDTH-1:0] rec_area,
    input  wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_xmin,
    input  wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_xmax,
    input  wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_ymin,
    input  wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_ymax,
    input  wire [    `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_x,
    input  wire [    `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_y,
    input  wire [   `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_x2,
    input  wire [   `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_y2,
    input  wire [   `CSW_CCL_SUM_XY_WIDTH-1:0] rec_sum_xy,
    input  wire [`CSW_CCL_SUM_VALUE_WIDTH-1:0] rec_sum_value,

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
    output wire                            retire_label_overflow,
    output wire                            retire_capacity,
    output wire [`CSW_CCL_COUNT_WIDTH-1:0] retire_found,
    output wire [`CSW_CCL_COUNT_WIDTH-1:0] retire_written,
    output wire [`CSW_CCL_COUNT_WIDTH-1:0] retire_filtered
);

  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam AREA_WIDTH = `CSW_CCL_AREA_WIDTH;
  localparam COUNT_WIDTH = `CSW_CCL_COUNT_WIDTH;
  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam X_WIDTH = `CSW_CCL_SUM_X_WIDTH;
  localparam X2_WIDTH = `CSW_CCL_SUM_X2_WIDTH;
  localparam XY_WIDTH = `CSW_CCL_SUM_XY_WIDTH;
  localparam VALUE_WIDTH = `CSW_CCL_SUM_VALUE_WIDTH;
  localparam WORD_WIDTH = `CSW_WORD_WIDTH;
  localparam RECORD_SHIFT = $clog2(`CSW_CCL_RECORD_BYTES);
  localparam BOUNDARY_SHIFT = $clog2(`CSW_BURST_BOUNDARY);
  localparam RECORDS_PER_BURST = `CSW_BURST_BOUNDARY / `CSW_CCL_RECORD_BYTES;
  localparam BURST_COUNT_WIDTH = $clog2(RECORDS_PER_BURST + 1);
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam BYTE_SHIFT = $clog2(BUS_BYTES);
  localparam JOB_DEPTH = 8;
  localparam JOB_COUNT_WIDTH = $clog2(JOB_DEPTH + 1);
  localparam CONTEXT_WIDTH = ADDR_WIDTH + AREA_WIDTH + COUNT_WIDTH;
  localparam RECORD_WIDTH = AREA_WIDTH + 4 * COORD_WIDTH + 2 * X_WIDTH + 2 * X2_WIDTH + XY_WIDTH +
      VALUE_WIDTH;
  localparam INPUT_WIDTH = 3 + RECORD_WIDTH;
  localparam RECORD_DEPTH = 4;
  localparam BURST_DEPTH = 4;
  localparam PENDING_DEPTH = 32;  // bursts and job ends waiting for their turn to retire
  localparam SUMMARY_WIDTH = 3 + 3 * COUNT_WIDTH;
  localparam [1:0] BURST_INCR = 2'b01;

  // JOB CONTEXT
  // Contexts are read at the record intake and leave at the job's marker.
  // The jobs counted here run from the push to the retirement.
  reg  [    JOB_COUNT_WIDTH-1:0] jobs_reg;
  wire                           context_valid;
  wire                           context_pop;
  wire                           context_push_ready;
  wire [         ADDR_WIDTH-1:0] context_dst_base;
  wire [         AREA_WIDTH-1:0] context_min_area;
  wire [        COUNT_WIDTH-1:0] context_capacity;
  wire [$clog2(JOB_DEPTH+1)-1:0] context_level;
  wire                           retire_now;

  csw_fifo #(
      .WIDTH(CONTEXT_WIDTH),
      .DEPTH(JOB_DEPTH)
  ) u_context_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(context_push_ready),
      .push_data({job_dst_base, job_min_area, job_capacity}),
      .pop_valid(context_valid),
      .pop_ready(context_pop),
      .pop_data({context_dst_base, context_min_area, context_capacity}),
      .count(context_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_reg <= {JOB_COUNT_WIDTH{1'b0}};
    end else if (job_push && !retire_now) begin
      jobs_reg <= jobs_reg + 1'b1;
    end else if (retire_now && !job_push) begin
      jobs_reg <= jobs_reg - 1'b1;
    end
  end

  assign job_ready = (jobs_reg != JOB_DEPTH[JOB_COUNT_WIDTH-1:0]) && rst_n;

  // INPUT SKID
  wire                    in_valid;
  wire                    in_ready;
  wire                    in_marker;
  wire                    in_read_error;
  wire                    in_label_overflow;
  wire [RECORD_WIDTH-1:0] in_record;
  wire                    skid_ready;

  csw_skid #(
      .WIDTH(INPUT_WIDTH)
  ) u_record_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(rec_valid),
      .s_ready(skid_ready),
      .s_data({
        rec_marker,
        rec_read_error,
        rec_label_overflow,
        rec_area,
        rec_xmin,
        rec_xmax,
        rec_ymin,
        rec_ymax,
        rec_sum_x,
        rec_sum_y,
        rec_sum_x2,
        rec_sum_y2,
        rec_sum_xy,
        rec_sum_value
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data({in_marker, in_read_error, in_label_overflow, in_record})
  );

  assign rec_ready = skid_ready && rst_n;

  // FILTER AND COUNTS
  reg [COUNT_WIDTH-1:0] found_reg;
  reg [COUNT_WIDTH-1:0] written_reg;
  reg [COUNT_WIDTH-1:0] filtered_reg;
  reg capacity_reg;
  reg started_reg;  // a record of the job has passed, next_addr_reg is set
  reg [ADDR_WIDTH-1:0] next_addr_reg;

  wire [AREA_WIDTH-1:0] in_area = in_record[RECORD_WIDTH-1-:AREA_WIDTH];
  wire filtered = in_area < context_min_area;
  wire room_left = written_reg < context_capacity;
  wire to_write = !in_marker && !filtered && room_left;
  wire [ADDR_WIDTH-1:0] record_addr = started_reg ? next_addr_reg : context_dst_base;

  // OPEN BURST
  // Records are gathered into one open burst that is closed at a 256-byte
  // boundary, at the job's marker, or as soon as the data channel has no
  // other burst to send. Closing while the last beat of the only queued burst
  // goes out keeps the data channel busy, so records wait only while it is.
  reg open_valid_reg;
  reg [ADDR_WIDTH-1:0] open_addr_reg;
  reg [BURST_COUNT_WIDTH-1:0] open_count_reg;
  reg open_full_reg;
  reg awvalid_reg;
  reg [ADDR_WIDTH-1:0] awaddr_reg;
  reg [7:0] awlen_reg;

  wire record_push_ready;
  wire burst_push_ready;
  wire burst_valid;
  wire pending_push_ready;
  wire summary_push_ready;
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire close_room = aw_free && burst_push_ready && pending_push_ready;
  wire burst_draining;
  wire close_wanted = open_full_reg || (in_valid && in_marker) || !burst_valid || burst_draining;
  wire close_now = open_valid_reg && close_wanted && close_room;

  wire append = open_valid_reg && !open_full_reg && !close_now;
  wire write_accept = record_push_ready && (append || !open_valid_reg || close_now);
  // A marker waits for the open burst to close, because both enter the
  // retirement queue and it takes one entry a cycle.
  wire marker_accept = !open_valid_reg && pending_push_ready && summary_push_ready;

  assign in_ready = !in_valid ? 1'b1 : in_marker ? marker_accept : to_write ? write_accept : 1'b1;

  wire in_fire = in_valid && in_ready;
  wire record_fire = in_fire && to_write;
  wire marker_fire = in_fire && in_marker;

  assign context_pop = marker_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      found_reg    <= {COUNT_WIDTH{1'b0}};
      written_reg  <= {COUNT_WIDTH{1'b0}};
      filtered_reg <= {COUNT_WIDTH{1'b0}};
      capacity_reg <= 1'b0;
      started_reg  <= 1'b0;
    end else if (marker_fire) begin
      found_reg    <= {COUNT_WIDTH{1'b0}};
      written_reg  <= {COUNT_WIDTH{1'b0}};
      filtered_reg <= {COUNT_WIDTH{1'b0}};
      capacity_reg <= 1'b0;
      started_reg  <= 1'b0;
    end else if (in_fire) begin
      found_reg <= found_reg + 1'b1;
      if (filtered) begin
        filtered_reg <= filtered_reg + 1'b1;
      end else if (room_left) begin
        written_reg <= written_reg + 1'b1;
      end else begin
        capacity_reg <= 1'b1;
      end
      if (record_fire) begin
        started_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (record_fire) begin
      next_addr_reg <= record_addr + `CSW_CCL_RECORD_BYTES;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg <= 1'b0;
    end else if (record_fire) begin
      open_valid_reg <= 1'b1;
    end else if (close_now) begin
      open_valid_reg <= 1'b0;
    end
  end

  wire [BOUNDARY_SHIFT-RECORD_SHIFT-1:0] record_slot = record_addr[BOUNDARY_SHIFT-1:RECORD_SHIFT];

  always @(posedge clk) begin
    if (record_fire) begin
      open_full_reg <= (record_slot == {(BOUNDARY_SHIFT - RECORD_SHIFT) {1'b1}});
      if (append) begin
        open_count_reg <= open_count_reg + 1'b1;
      end else begin
        open_addr_reg  <= record_addr;
        open_count_reg <= {{(BURST_COUNT_WIDTH - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ADDRESS CHANNEL
  wire [7:0] close_len = {{(7 - BURST_COUNT_WIDTH) {1'b0}}, open_count_reg, 1'b0} - 8'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (close_now) begin
      awvalid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (close_now) begin
      awaddr_reg <= open_addr_reg;
      awlen_reg  <= close_len;
    end
  end

  assign m_axi_awid    = {`CSW_AXI_ID_WIDTH{1'b0}};
  assign m_axi_awaddr  = awaddr_reg;
  assign m_axi_awlen   = awlen_reg;
  assign m_axi_awsize  = BYTE_SHIFT[2:0];
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = `CSW_AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_awvalid = awvalid_reg && rst_n;

  // RECORD DATA
  wire                              record_valid;
  wire                              record_pop;
  wire [          RECORD_WIDTH-1:0] record_head;
  wire [$clog2(RECORD_DEPTH+1)-1:0] record_level;

  csw_fifo #(
      .WIDTH(RECORD_WIDTH),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(record_fire),
      .push_ready(record_push_ready),
      .push_data(in_record),
      .pop_valid(record_valid),
      .pop_ready(record_pop),
      .pop_data(record_head),
      .count(record_level)
  );

  // A burst enters the data queue when its address is loaded, so its first
  // beat never goes out ahead of its address.
  wire                             burst_pop;
  wire [                      7:0] burst_head_len;
  wire [$clog2(BURST_DEPTH+1)-1:0] burst_level;

  csw_fifo #(
      .WIDTH(8),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(close_now),
      .push_ready(burst_push_ready),
      .push_data(close_len),
      .pop_valid(burst_valid),
      .pop_ready(burst_pop),
      .pop_data(burst_head_len),
      .count(burst_level)
  );

  // DATA BEATS
  // Beat 0 of a record holds words 0 to 3 and beat 1 words 4 to 7.
  wire [ AREA_WIDTH-1:0] head_area;
  wire [COORD_WIDTH-1:0] head_xmin;
  wire [COORD_WIDTH-1:0] head_xmax;
  wire [COORD_WIDTH-1:0] head_ymin;
  wire [COORD_WIDTH-1:0] head_ymax;
  wire [    X_WIDTH-1:0] head_sum_x;
  wire [    X_WIDTH-1:0] head_sum_y;
  wire [   X2_WIDTH-1:0] head_sum_x2;
  wire [   X2_WIDTH-1:0] head_sum_y2;
  wire [   XY_WIDTH-1:0] head_sum_xy;
  wire [VALUE_WIDTH-1:0] head_sum_value;
  reg  [            7:0] beat_index_reg;

  assign {head_area, head_xmin, head_xmax, head_ymin, head_ymax, head_sum_x, head_sum_y,
          head_sum_x2, head_sum_y2, head_sum_xy, head_sum_value} = record_head;

  wire [WORD_WIDTH-1:0] word_area = {{(WORD_WIDTH - AREA_WIDTH) {1'b0}}, head_area};
  wire [WORD_WIDTH-1:0] word_box = {
    4'd0, head_ymax, 4'd0, head_ymin, 4'd0, head_xmax, 4'd0, head_xmin
  };
  wire [WORD_WIDTH-1:0] word_sum_x = {{(WORD_WIDTH - X_WIDTH) {1'b0}}, head_sum_x};
  wire [WORD_WIDTH-1:0] word_sum_y = {{(WORD_WIDTH - X_WIDTH) {1'b0}}, head_sum_y};
  wire [WORD_WIDTH-1:0] word_sum_x2 = {{(WORD_WIDTH - X2_WIDTH) {1'b0}}, head_sum_x2};
  wire [WORD_WIDTH-1:0] word_sum_y2 = {{(WORD_WIDTH - X2_WIDTH) {1'b0}}, head_sum_y2};
  wire [WORD_WIDTH-1:0] word_sum_xy = {{(WORD_WIDTH - XY_WIDTH) {1'b0}}, head_sum_xy};
  wire [WORD_WIDTH-1:0] word_sum_value = {{(WORD_WIDTH - VALUE_WIDTH) {1'b0}}, head_sum_value};

  wire second_beat = beat_index_reg[0];
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire wlast = (beat_index_reg == burst_head_len);

  assign m_axi_wvalid = burst_valid && record_valid && rst_n;
  assign m_axi_wdata = second_beat ? {word_sum_value, word_sum_xy, word_sum_y2, word_sum_x2} :
      {word_sum_y, word_sum_x, word_box, word_area};
  assign m_axi_wstrb = {BUS_BYTES{1'b1}};
  assign m_axi_wlast = wlast;
  assign record_pop = w_fire && second_beat;
  assign burst_pop = w_fire && wlast;
  assign burst_draining = burst_pop && (burst_level == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index_reg <= 8'd0;
    end else if (w_fire) begin
      beat_index_reg <= wlast ? 8'd0 : beat_index_reg + 8'd1;
    end
  end

  // RETIREMENT ORDER
  // Every burst and every job end enters one queue in issue order. A burst
  // leaves with its write response, and a job end at the head retires its job.
  wire                     pending_push = close_now || marker_fire;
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
      .push_summary({
        in_read_error, in_label_overflow, capacity_reg, found_reg, written_reg, filtered_reg
      }),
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

  assign {retire_read_error, retire_label_overflow, retire_capacity, retire_found, retire_written,
          retire_filtered} = retire_summary;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_out = &{
    1'b0,
    m_axi_bid,
    context_valid,
    context_level,
    record_level,
    context_push_ready
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
