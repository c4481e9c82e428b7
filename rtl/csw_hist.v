// Coswig-HIST histogram and scatter-add engine, top level.
`include "csw_defs.vh"

module csw_hist #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    parameter PRIV_BINS = 256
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

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_BINS = SHARED_BINS / BANKS;
  localparam BANK_ADDR_WIDTH = $clog2(BANK_BINS);
  localparam UPDATE_WIDTH = `CSW_PRIV_WIDTH + $clog2(LANES);
  localparam MERGE_WIDTH = UPDATE_WIDTH + $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;

  // JOB CONTEXT
  wire                                     job_push;
  wire                                     job_empty;
  wire                                     job_mode;
  wire [            `CSW_FORMAT_WIDTH-1:0] job_format;
  wire                                     job_private;
  wire [              `CSW_ADDR_WIDTH-1:0] job_src_base;
  wire [            `CSW_STRIDE_WIDTH-1:0] job_src_stride;
  wire [               `CSW_DIM_WIDTH-1:0] job_width;
  wire [               `CSW_DIM_WIDTH-1:0] job_height;
  wire [              `CSW_ADDR_WIDTH-1:0] job_dst_base;
  wire [             `CSW_SHIFT_WIDTH-1:0] job_shift;
  wire [            `CSW_OFFSET_WIDTH-1:0] job_offset;
  wire [             `CSW_COUNT_WIDTH-1:0] job_bins;
  wire [             `CSW_COUNT_WIDTH-1:0] job_tiles_x;
  wire [             `CSW_COUNT_WIDTH-1:0] job_tiles_y;
  wire [               `CSW_DIM_WIDTH-1:0] job_tile_width;
  wire [               `CSW_DIM_WIDTH-1:0] job_tile_height;
  wire [             `CSW_PAIRS_WIDTH-1:0] job_pairs;
  wire [  `CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] job_k1;
  wire [  `CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] job_k2;
  wire [             `CSW_COUNT_WIDTH-1:0] job_value_bins;
  wire [             `CSW_SWEEP_WIDTH-1:0] job_sweep_period;
  wire                                     fetch_job_ready;
  wire                                     index_job_ready;
  wire                                     private_job_ready;
  wire                                     out_job_ready;

  // INIT, SET RELEASE AND RETIREMENT
  wire                                     bins_init_done;
  wire                                     private_init_done;
  wire                                     set_release;
  wire                                     set_release_id;
  wire                                     retire_valid;
  wire                                     retire_read_error;
  wire                                     retire_write_error;
  wire                                     retire_overflow;

  // PIXEL GROUPS
  wire                                     grp_valid;
  wire                                     grp_ready;
  wire                                     grp_marker;
  wire                                     grp_read_error;
  wire [       LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels;
  wire [                        LANES-1:0] grp_lane_valid;
  wire [               `CSW_DIM_WIDTH-1:0] grp_row;
  wire [               `CSW_DIM_WIDTH-1:0] grp_column;

  // LANE UPDATES
  wire                                     upd_valid;
  wire                                     upd_ready;
  wire                                     upd_marker;
  wire                                     upd_read_error;
  wire [                        LANES-1:0] upd_lane_valid;
  wire [                      2*LANES-1:0] upd_side;
  wire [        LANES*BIN_INDEX_WIDTH-1:0] upd_bin;
  wire [      LANES*`CSW_WEIGHT_WIDTH-1:0] upd_weight;

  // ACCUMULATE UPDATES
  wire                                     acc_valid;
  wire                                     acc_ready;
  wire                                     acc_marker;
  wire                                     acc_read_error;
  wire [                        LANES-1:0] acc_lane_valid;
  wire [                      2*LANES-1:0] acc_side;
  wire [        LANES*BIN_INDEX_WIDTH-1:0] acc_bin;
  wire [           LANES*UPDATE_WIDTH-1:0] acc_weight;

  // BANK QUEUES
  wire [                        BANKS-1:0] bank_valid;
  wire [                        BANKS-1:0] bank_ready;
  wire [                        BANKS-1:0] bank_marker;
  wire [                        BANKS-1:0] bank_read_error;
  wire [                        BANKS-1:0] bank_set;
  wire [        BANKS*BANK_ADDR_WIDTH-1:0] bank_addr;
  wire [            BANKS*MERGE_WIDTH-1:0] bank_weight;
  wire [                              1:0] side_valid;
  wire                                     side_set;
  wire [                2*MERGE_WIDTH-1:0] side_weight;

  // SET STATE AND READOUT
  wire [                              1:0] set_drained;
  wire [                              1:0] set_overflow;
  wire [                              1:0] set_read_error;
  wire                                     rd_valid;
  wire                                     rd_set;
  wire                                     rd_side;
  wire [              BIN_INDEX_WIDTH-1:0] rd_bin;
  wire                                     rd_data_valid;
  wire [WORDS_PER_BEAT*`CSW_BIN_WIDTH-1:0] rd_data;

  // REGISTERS AND DISPATCH
  csw_regs #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_BINS(PRIV_BINS)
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
      .job_mode(job_mode),
      .job_format(job_format),
      .job_private(job_private),
      .job_src_base(job_src_base),
      .job_src_stride(job_src_stride),
      .job_width(job_width),
      .job_height(job_height),
      .job_dst_base(job_dst_base),
      .job_shift(job_shift),
      .job_offset(job_offset),
      .job_bins(job_bins),
      .job_tiles_x(job_tiles_x),
      .job_tiles_y(job_tiles_y),
      .job_tile_width(job_tile_width),
      .job_tile_height(job_tile_height),
      .job_pairs(job_pairs),
      .job_k1(job_k1),
      .job_k2(job_k2),
      .job_value_bins(job_value_bins),
      .job_sweep_period(job_sweep_period),
      .fetch_job_ready(fetch_job_ready),
      .index_job_ready(index_job_ready),
      .private_job_ready(private_job_ready),
      .out_job_ready(out_job_ready),
      .bins_init_done(bins_init_done),
      .private_init_done(private_init_done),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_overflow(retire_overflow)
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

  // BIN AND WEIGHT
  csw_index #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS)
  ) u_index (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_mode(job_mode),
      .job_shift(job_shift),
      .job_offset(job_offset),
      .job_bins(job_bins),
      .job_tiles_x(job_tiles_x),
      .job_tiles_y(job_tiles_y),
      .job_tile_width(job_tile_width),
      .job_tile_height(job_tile_height),
      .job_width(job_width),
      .job_pairs(job_pairs),
      .job_k1(job_k1),
      .job_k2(job_k2),
      .job_ready(index_job_ready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight)
  );

  // PRIVATE BINS
  csw_private #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .PRIV_BINS(PRIV_BINS)
  ) u_private (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_private(job_private),
      .job_sweep_period(job_sweep_period),
      .job_ready(private_job_ready),
      .init_done(private_init_done),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight)
  );

  // MERGE AND BANK SHUFFLE
  csw_conflict #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS)
  ) u_conflict (
      .clk(clk),
      .rst_n(rst_n),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight)
  );

  // SHARED BINS
  csw_bins #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS)
  ) u_bins (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(bins_init_done),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight),
      .set_drained(set_drained),
      .set_overflow(set_overflow),
      .set_read_error(set_read_error),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data)
  );

  // READOUT, COMBINE AND WRITE
  csw_out #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_mode(job_mode),
      .job_width(job_width),
      .job_pairs(job_pairs),
      .job_value_bins(job_value_bins),
      .job_dst_base(job_dst_base),
      .job_ready(out_job_ready),
      .set_drained(set_drained),
      .set_overflow(set_overflow),
      .set_read_error(set_read_error),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data),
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
      .retire_overflow(retire_overflow)
  );

endmodule
