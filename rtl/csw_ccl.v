// Coswig-CCL top: connected-component labeling and blob statistics engine.
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module csw_ccl #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter MAX_WIDTH = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input  wire [`CSW_AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  wire [                     2:0] s_axil_awprot,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [`CSW_AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [`CSW_AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  wire [                     2:0] s_axil_arprot,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [`CSW_AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,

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

    // MEMORY MASTER, WRITE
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

    output wire irq
);

  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam RUN_INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam COUNT_WIDTH = `CSW_CCL_COUNT_WIDTH;

  // JOB CONTEXT
  wire                                    job_push;
  wire                                    job_empty;
  wire [           `CSW_FORMAT_WIDTH-1:0] job_format;
  wire [             `CSW_ADDR_WIDTH-1:0] job_src_base;
  wire [           `CSW_STRIDE_WIDTH-1:0] job_src_stride;
  wire [              `CSW_DIM_WIDTH-1:0] job_width;
  wire [              `CSW_DIM_WIDTH-1:0] job_height;
  wire                                    job_connect8;
  wire [        `CSW_CCL_VALUE_WIDTH-1:0] job_window_lo;
  wire [        `CSW_CCL_VALUE_WIDTH-1:0] job_window_hi;
  wire [         `CSW_CCL_AREA_WIDTH-1:0] job_min_area;
  wire [        `CSW_CCL_COUNT_WIDTH-1:0] job_capacity;
  wire [             `CSW_ADDR_WIDTH-1:0] job_dst_base;
  wire                                    fetch_job_ready;
  wire                                    runs_job_ready;
  wire                                    walk_job_ready;
  wire                                    out_job_ready;
  wire                                    labels_init_done;

  // RETIREMENT
  wire                                    retire_valid;
  wire                                    retire_read_error;
  wire                                    retire_write_error;
  wire                                    retire_label_overflow;
  wire                                    retire_capacity;
  wire [                 COUNT_WIDTH-1:0] retire_found;
  wire [                 COUNT_WIDTH-1:0] retire_written;
  wire [                 COUNT_WIDTH-1:0] retire_filtered;

  // PIXEL GROUPS
  wire                                    grp_valid;
  wire                                    grp_ready;
  wire                                    grp_marker;
  wire                                    grp_read_error;
  wire [      LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels;
  wire [                       LANES-1:0] grp_lane_valid;
  wire [              `CSW_DIM_WIDTH-1:0] grp_row;
  wire [              `CSW_DIM_WIDTH-1:0] grp_column;

  // RUNS
  wire                                    run_valid;
  wire                                    run_ready;
  wire [     `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind;
  wire                                    run_read_error;
  wire [                 COORD_WIDTH-1:0] run_row;
  wire [                 COORD_WIDTH-1:0] run_start;
  wire [                 COORD_WIDTH-1:0] run_end;
  wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] run_area;
  wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x;
  wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2;
  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value;

  // WALK AND LABELS
  wire                                    alloc_valid;
  wire [                 LABEL_WIDTH-1:0] alloc_label;
  wire                                    alloc_exhausted;
  wire                                    alloc_take;
  wire                                    free_valid;
  wire [                 LABEL_WIDTH-1:0] free_label;
  wire                                    parent_rd_en;
  wire [                 LABEL_WIDTH-1:0] parent_rd_label;
  wire [                 LABEL_WIDTH-1:0] parent_rd_root;
  wire                                    lastrun_rd_en;
  wire                                    lastrun_rd_parity;
  wire [                 LABEL_WIDTH-1:0] lastrun_rd_label;
  wire [             RUN_INDEX_WIDTH-1:0] lastrun_rd_index;
  wire                                    lastrun_wr_en;
  wire                                    lastrun_wr_parity;
  wire [                 LABEL_WIDTH-1:0] lastrun_wr_label;
  wire [             RUN_INDEX_WIDTH-1:0] lastrun_wr_index;
  wire                                    merge_valid;
  wire                                    merge_parity;
  wire [                 LABEL_WIDTH-1:0] merge_loser;
  wire [                 LABEL_WIDTH-1:0] merge_winner;
  wire                                    row_end_valid;
  wire                                    row_end_parity;
  wire                                    row_end_ready;
  wire                                    rebuild_valid;
  wire                                    rebuild_ready;
  wire                                    tables_ready;

  // STATISTICS COMMANDS
  wire                                    cmd_valid;
  wire                                    cmd_ready;
  wire [     `CSW_CCL_CMD_KIND_WIDTH-1:0] cmd_kind;
  wire [                 LABEL_WIDTH-1:0] cmd_label;
  wire                                    cmd_fresh;
  wire [                 COORD_WIDTH-1:0] cmd_row;
  wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] cmd_area;
  wire [                 COORD_WIDTH-1:0] cmd_xmin;
  wire [                 COORD_WIDTH-1:0] cmd_xmax;
  wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] cmd_sum_x;
  wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] cmd_sum_x2;
  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] cmd_sum_value;
  wire                                    cmd_read_error;
  wire                                    cmd_label_overflow;

  // RECORDS
  wire                                    rec_valid;
  wire                                    rec_ready;
  wire                                    rec_marker;
  wire                                    rec_read_error;
  wire                                    rec_label_overflow;
  wire [         `CSW_CCL_AREA_WIDTH-1:0] rec_area;
  wire [                 COORD_WIDTH-1:0] rec_xmin;
  wire [                 COORD_WIDTH-1:0] rec_xmax;
  wire [                 COORD_WIDTH-1:0] rec_ymin;
  wire [                 COORD_WIDTH-1:0] rec_ymax;
  wire [        `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_x;
  wire [        `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_y;
  wire [       `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_x2;
  wire [       `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_y2;
  wire [       `CSW_CCL_SUM_XY_WIDTH-1:0] rec_sum_xy;
  wire [    `CSW_CCL_SUM_VALUE_WIDTH-1:0] rec_sum_value;

  // REGISTERS
  csw_ccl_regs #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .LABELS(LABELS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_format(job_format),
      .job_src_base(job_src_base),
      .job_src_stride(job_src_stride),
      .job_width(job_width),
      .job_height(job_height),
      .job_connect8(job_connect8),
      .job_window_lo(job_window_lo),
      .job_window_hi(job_window_hi),
      .job_min_area(job_min_area),
      .job_capacity(job_capacity),
      .job_dst_base(job_dst_base),
      .fetch_job_ready(fetch_job_ready),
      .runs_job_ready(runs_job_ready),
      .walk_job_ready(walk_job_ready),
      .out_job_ready(out_job_ready),
      .labels_init_done(labels_init_done),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_label_overflow(retire_label_overflow),
      .retire_capacity(retire_capacity),
      .retire_found(retire_found),
      .retire_written(retire_written),
      .retire_filtered(retire_filtered)
  );

  // PIXEL FETCH
  csw_fetch #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_format(job_format),
      .job_src_base(job_src_base),
      .job_src_stride(job_src_stride),
      .job_width(job_width),
      .job_height(job_height),
      .job_ready(fetch_job_ready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column)
  );

  // RUN EXTRACTION
  csw_ccl_runs #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_runs (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_format(job_format),
      .job_window_lo(job_window_lo),
      .job_window_hi(job_window_hi),
      .job_width(job_width),
      .job_ready(runs_job_ready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_kind(run_kind),
      .run_read_error(run_read_error),
      .run_row(run_row),
      .run_start(run_start),
      .run_end(run_end),
      .run_area(run_area),
      .run_sum_x(run_sum_x),
      .run_sum_x2(run_sum_x2),
      .run_sum_value(run_sum_value)
  );

  // UNION-FIND WALK
  csw_ccl_walk #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_connect8(job_connect8),
      .job_ready(walk_job_ready),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_kind(run_kind),
      .run_read_error(run_read_error),
      .run_row(run_row),
      .run_start(run_start),
      .run_end(run_end),
      .run_area(run_area),
      .run_sum_x(run_sum_x),
      .run_sum_x2(run_sum_x2),
      .run_sum_value(run_sum_value),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
      .lastrun_wr_en(lastrun_wr_en),
      .lastrun_wr_parity(lastrun_wr_parity),
      .lastrun_wr_label(lastrun_wr_label),
      .lastrun_wr_index(lastrun_wr_index),
      .merge_valid(merge_valid),
      .merge_parity(merge_parity),
      .merge_loser(merge_loser),
      .merge_winner(merge_winner),
      .row_end_valid(row_end_valid),
      .row_end_parity(row_end_parity),
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_label(cmd_label),
      .cmd_fresh(cmd_fresh),
      .cmd_row(cmd_row),
      .cmd_area(cmd_area),
      .cmd_xmin(cmd_xmin),
      .cmd_xmax(cmd_xmax),
      .cmd_sum_x(cmd_sum_x),
      .cmd_sum_x2(cmd_sum_x2),
      .cmd_sum_value(cmd_sum_value),
      .cmd_read_error(cmd_read_error),
      .cmd_label_overflow(cmd_label_overflow)
  );

  // LABEL POOL AND TABLES
  csw_ccl_labels #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) u_labels (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
      .lastrun_wr_en(lastrun_wr_en),
      .lastrun_wr_parity(lastrun_wr_parity),
      .lastrun_wr_label(lastrun_wr_label),
      .lastrun_wr_index(lastrun_wr_index),
      .merge_valid(merge_valid),
      .merge_parity(merge_parity),
      .merge_loser(merge_loser),
      .merge_winner(merge_winner),
      .row_end_valid(row_end_valid),
      .row_end_parity(row_end_parity),
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .init_done(labels_init_done)
  );

  // STATISTICS RECORDS
  csw_ccl_stats #(
      .LABELS(LABELS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_label(cmd_label),
      .cmd_fresh(cmd_fresh),
      .cmd_row(cmd_row),
      .cmd_area(cmd_area),
      .cmd_xmin(cmd_xmin),
      .cmd_xmax(cmd_xmax),
      .cmd_sum_x(cmd_sum_x),
      .cmd_sum_x2(cmd_sum_x2),
      .cmd_sum_value(cmd_sum_value),
      .cmd_read_error(cmd_read_error),
      .cmd_label_overflow(cmd_label_overflow),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_marker(rec_marker),
      .rec_read_error(rec_read_error),
      .rec_label_overflow(rec_label_overflow),
      .rec_area(rec_area),
      .rec_xmin(rec_xmin),
      .rec_xmax(rec_xmax),
      .rec_ymin(rec_ymin),
      .rec_ymax(rec_ymax),
      .rec_sum_x(rec_sum_x),
      .rec_sum_y(rec_sum_y),
      .rec_sum_x2(rec_sum_x2),
      .rec_sum_y2(rec_sum_y2),
      .rec_sum_xy(rec_sum_xy),
      .rec_sum_value(rec_sum_value)
  );

  // RECORD WRITES AND RETIREMENT
  csw_ccl_out #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_dst_base(job_dst_base),
      .job_min_area(job_min_area),
      .job_capacity(job_capacity),
      .job_ready(out_job_ready),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_marker(rec_marker),
      .rec_read_error(rec_read_error),
      .rec_label_overflow(rec_label_overflow),
      .rec_area(rec_area),
      .rec_xmin(rec_xmin),
      .rec_xmax(rec_xmax),
      .rec_ymin(rec_ymin),
      .rec_ymax(rec_ymax),
      .rec_sum_x(rec_sum_x),
      .rec_sum_y(rec_sum_y),
      .rec_sum_x2(rec_sum_x2),
      .rec_sum_y2(rec_sum_y2),
      .rec_sum_xy(rec_sum_xy),
      .rec_sum_value(rec_sum_value),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_label_overflow(retire_label_overflow),
      .retire_capacity(retire_capacity),
      .retire_found(retire_found),
      .retire_written(retire_written),
      .retire_filtered(retire_filtered)
  );

endmodule
