// Coswig-HDR top: multi-frame HDR merge and temporal denoise pipeline.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr #(
    parameter LANES = 8,
    parameter AXI_DATA_WIDTH = 256,
    parameter MAX_WIDTH = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter EXPOSURES = 4,
    parameter PARAM_SETS = 4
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

  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam STRIDE_WIDTH = `CSW_STRIDE_WIDTH;
  localparam COORD_WIDTH = `CSW_HDR_COORD_WIDTH;
  localparam COUNT_WIDTH = `CSW_HDR_COUNT_WIDTH;
  localparam EXP_WIDTH = `CSW_HDR_EXP_WIDTH;
  localparam FORMAT_WIDTH = `CSW_HDR_FORMAT_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam RAW_WIDTH = `CSW_HDR_RAW_WIDTH;
  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam FLAG_WIDTH = `CSW_HDR_FLAG_WIDTH;
  localparam WORD_WIDTH = `CSW_HDR_WORD_WIDTH;

  // JOB CONTEXT
  wire                                 job_push;
  wire                                 job_bad;
  wire [                EXP_WIDTH-1:0] job_exposures;
  wire [             FORMAT_WIDTH-1:0] job_format;
  wire                                 job_temporal;
  wire                                 job_policy;
  wire [          SET_INDEX_WIDTH-1:0] job_set;
  wire [                DIM_WIDTH-1:0] job_width;
  wire [                DIM_WIDTH-1:0] job_height;
  wire [     EXPOSURES*ADDR_WIDTH-1:0] job_exp_base;
  wire [             STRIDE_WIDTH-1:0] job_raw_stride;
  wire [               ADDR_WIDTH-1:0] job_prev_base;
  wire [               ADDR_WIDTH-1:0] job_out_base;
  wire [             STRIDE_WIDTH-1:0] job_out_stride;
  wire                                 fetch_job_ready;
  wire                                 out_job_ready;
  wire [     PARAM_SETS*SET_WIDTH-1:0] param_sets;

  // RETIREMENT
  wire                                 retire_valid;
  wire                                 retire_read_error;
  wire                                 retire_write_error;
  wire [              COUNT_WIDTH-1:0] retire_ghost;
  wire [              COUNT_WIDTH-1:0] retire_clipped;
  wire [              COUNT_WIDTH-1:0] retire_motion;

  // RAW GROUPS
  wire                                 grp_valid;
  wire                                 grp_ready;
  wire                                 grp_marker;
  wire                                 grp_read_error;
  wire [EXPOSURES*LANES*RAW_WIDTH-1:0] grp_raw;
  wire [        LANES*VALUE_WIDTH-1:0] grp_prev;
  wire [              COORD_WIDTH-1:0] grp_row;
  wire [              COORD_WIDTH-1:0] grp_column;
  wire                                 grp_first;
  wire                                 grp_last;
  wire [                EXP_WIDTH-1:0] grp_exposures;
  wire                                 grp_temporal;
  wire                                 grp_policy;
  wire [          SET_INDEX_WIDTH-1:0] grp_set;

  // MERGED GROUPS
  wire                                 mrg_valid;
  wire                                 mrg_ready;
  wire                                 mrg_marker;
  wire                                 mrg_read_error;
  wire [        LANES*VALUE_WIDTH-1:0] mrg_value;
  wire [         LANES*FLAG_WIDTH-1:0] mrg_flags;
  wire [        LANES*VALUE_WIDTH-1:0] mrg_prev;
  wire [              COORD_WIDTH-1:0] mrg_row;
  wire [              COORD_WIDTH-1:0] mrg_column;
  wire                                 mrg_first;
  wire                                 mrg_last;
  wire                                 mrg_temporal;
  wire [          SET_INDEX_WIDTH-1:0] mrg_set;

  // RESULT GROUPS
  wire                                 res_valid;
  wire                                 res_ready;
  wire                                 res_marker;
  wire                                 res_read_error;
  wire [         LANES*WORD_WIDTH-1:0] res_words;
  wire [              COORD_WIDTH-1:0] res_row;
  wire [              COORD_WIDTH-1:0] res_column;
  wire                                 res_last;

  // REGISTERS
  csw_hdr_regs #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .EXPOSURES(EXPOSURES),
      .PARAM_SETS(PARAM_SETS)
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
      .job_bad(job_bad),
      .job_exposures(job_exposures),
      .job_format(job_format),
      .job_temporal(job_temporal),
      .job_policy(job_policy),
      .job_set(job_set),
      .job_width(job_width),
      .job_height(job_height),
      .job_exp_base(job_exp_base),
      .job_raw_stride(job_raw_stride),
      .job_prev_base(job_prev_base),
      .job_out_base(job_out_base),
      .job_out_stride(job_out_stride),
      .fetch_job_ready(fetch_job_ready),
      .out_job_ready(out_job_ready),
      .param_sets(param_sets),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_ghost(retire_ghost),
      .retire_clipped(retire_clipped),
      .retire_motion(retire_motion)
  );

  // FETCH AND LANDING RING
  csw_hdr_fetch #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .EXPOSURES(EXPOSURES),
      .PARAM_SETS(PARAM_SETS)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_bad(job_bad),
      .job_exposures(job_exposures),
      .job_format(job_format),
      .job_temporal(job_temporal),
      .job_policy(job_policy),
      .job_set(job_set),
      .job_width(job_width),
      .job_height(job_height),
      .job_exp_base(job_exp_base),
      .job_raw_stride(job_raw_stride),
      .job_prev_base(job_prev_base),
      .job_out_stride(job_out_stride),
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
      .grp_raw(grp_raw),
      .grp_prev(grp_prev),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .grp_first(grp_first),
      .grp_last(grp_last),
      .grp_exposures(grp_exposures),
      .grp_temporal(grp_temporal),
      .grp_policy(grp_policy),
      .grp_set(grp_set)
  );

  // MERGE
  csw_hdr_merge #(
      .LANES(LANES),
      .EXPOSURES(EXPOSURES),
      .PARAM_SETS(PARAM_SETS)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .param_sets(param_sets),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_raw(grp_raw),
      .grp_prev(grp_prev),
      .grp_row(grp_row),
      .grp_column(grp_column),
      .grp_first(grp_first),
      .grp_last(grp_last),
      .grp_exposures(grp_exposures),
      .grp_temporal(grp_temporal),
      .grp_policy(grp_policy),
      .grp_set(grp_set),
      .mrg_valid(mrg_valid),
      .mrg_ready(mrg_ready),
      .mrg_marker(mrg_marker),
      .mrg_read_error(mrg_read_error),
      .mrg_value(mrg_value),
      .mrg_flags(mrg_flags),
      .mrg_prev(mrg_prev),
      .mrg_row(mrg_row),
      .mrg_column(mrg_column),
      .mrg_first(mrg_first),
      .mrg_last(mrg_last),
      .mrg_temporal(mrg_temporal),
      .mrg_set(mrg_set)
  );

  // TEMPORAL DENOISE
  csw_hdr_tnr #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH),
      .PARAM_SETS(PARAM_SETS)
  ) u_tnr (
      .clk(clk),
      .rst_n(rst_n),
      .param_sets(param_sets),
      .mrg_valid(mrg_valid),
      .mrg_ready(mrg_ready),
      .mrg_marker(mrg_marker),
      .mrg_read_error(mrg_read_error),
      .mrg_value(mrg_value),
      .mrg_flags(mrg_flags),
      .mrg_prev(mrg_prev),
      .mrg_row(mrg_row),
      .mrg_column(mrg_column),
      .mrg_first(mrg_first),
      .mrg_last(mrg_last),
      .mrg_temporal(mrg_temporal),
      .mrg_set(mrg_set),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_marker(res_marker),
      .res_read_error(res_read_error),
      .res_words(res_words),
      .res_row(res_row),
      .res_column(res_column),
      .res_last(res_last)
  );

  // OUTPUT WRITES AND RETIREMENT
  csw_hdr_out #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_out_base(job_out_base),
      .job_out_stride(job_out_stride),
      .job_ready(out_job_ready),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_marker(res_marker),
      .res_read_error(res_read_error),
      .res_words(res_words),
      .res_row(res_row),
      .res_column(res_column),
      .res_last(res_last),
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
      .retire_ghost(retire_ghost),
      .retire_clipped(retire_clipped),
      .retire_motion(retire_motion)
  );

endmodule
