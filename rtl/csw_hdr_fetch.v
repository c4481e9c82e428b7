// Coswig-HDR fetch unit: frame reads, landing ring and pixel groups.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_fetch #(
    parameter LANES = 8,
    parameter AXI_DATA_WIDTH = 256,
    parameter MAX_WIDTH = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter EXPOSURES = 4,
    parameter PARAM_SETS = 4
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                                 job_push,
    input  wire                                 job_bad,
    input  wire [       `CSW_HDR_EXP_WIDTH-1:0] job_exposures,
    input  wire [    `CSW_HDR_FORMAT_WIDTH-1:0] job_format,
    input  wire                                 job_temporal,
    input  wire                                 job_policy,
    input  wire [ `CSW_HDR_SET_INDEX_WIDTH-1:0] job_set,
    input  wire [           `CSW_DIM_WIDTH-1:0] job_width,
    input  wire [           `CSW_DIM_WIDTH-1:0] job_height,
    input  wire [EXPOSURES*`CSW_ADDR_WIDTH-1:0] job_exp_base,
    input  wire [        `CSW_STRIDE_WIDTH-1:0] job_raw_stride,
    input  wire [          `CSW_ADDR_WIDTH-1:0] job_prev_base,
    input  wire [        `CSW_STRIDE_WIDTH-1:0] job_out_stride,
    output wire                                 job_ready,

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

  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam BLOCK_SHIFT = `CSW_HDR_BLOCK_SHIFT;
  localparam BLOCK_WIDTH = ADDR_WIDTH - BLOCK_SHIFT;
  localparam STRIDE_WIDTH = `CSW_STRIDE_WIDTH;
  localparam STRIDE_BLOCK_WIDTH = STRIDE_WIDTH - BLOCK_SHIFT;
  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam EXP_WIDTH = `CSW_HDR_EXP_WIDTH;
  localparam FORMAT_WIDTH = `CSW_HDR_FORMAT_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam SLOTS = `CSW_HDR_RING_SLOTS;
  localparam BANKS = `CSW_HDR_RING_BANKS;
  localparam SLOT_WIDTH = $clog2(SLOTS);
  localparam FREE_WIDTH = $clog2(SLOTS + 1);
  localparam JOBS = `CSW_HDR_JOB_DEPTH;
  localparam JOB_WIDTH = $clog2(JOBS);
  localparam JOB_POINTER_WIDTH = JOB_WIDTH + 1;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_32_BYTES = 3'd5;

  // CONTEXT FIELDS, LOW TO HIGH
  localparam CTX_OUT_STRIDE = 0;
  localparam CTX_PREV = CTX_OUT_STRIDE + STRIDE_BLOCK_WIDTH;
  localparam CTX_RAW_STRIDE = CTX_PREV + BLOCK_WIDTH;
  localparam CTX_EXP = CTX_RAW_STRIDE + STRIDE_BLOCK_WIDTH;
  localparam CTX_HEIGHT = CTX_EXP + EXPOSURES * BLOCK_WIDTH;
  localparam CTX_WIDTH = CTX_HEIGHT + DIM_WIDTH;
  localparam CTX_SET = CTX_WIDTH + DIM_WIDTH;
  localparam CTX_POLICY = CTX_SET + SET_INDEX_WIDTH;
  localparam CTX_TEMPORAL = CTX_POLICY + 1;
  localparam CTX_FORMAT = CTX_TEMPORAL + 1;
  localparam CTX_EXPOSURES = CTX_FORMAT + FORMAT_WIDTH;
  localparam CTX_BAD = CTX_EXPOSURES + EXP_WIDTH;
  localparam CTX_BITS = CTX_BAD + 1;

  // CONTEXT FIFO
  // One store with two read pointers: the issue side runs ahead of the group side, and an
  // entry is released only at the job's marker.
  reg     [             CTX_BITS-1:0] context_reg                               [0:JOBS-1];
  reg     [    JOB_POINTER_WIDTH-1:0] write_ptr_reg;
  reg     [    JOB_POINTER_WIDTH-1:0] issue_ptr_reg;
  reg     [    JOB_POINTER_WIDTH-1:0] group_ptr_reg;
  wire    [    JOB_POINTER_WIDTH-1:0] job_count = write_ptr_reg - group_ptr_reg;
  wire                                push = job_push && job_ready;
  wire                                issue_done;
  wire                                group_pop;

  reg     [BLOCK_WIDTH*EXPOSURES-1:0] push_exp_block;
  integer                             exposure;

  always @(*) begin
    for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin
      push_exp_block[exposure*BLOCK_WIDTH+:BLOCK_WIDTH] =
          job_exp_base[exposure*ADDR_WIDTH+BLOCK_SHIFT+:BLOCK_WIDTH];
    end
  end

  assign job_ready = rst_n && (job_count != JOBS[JOB_POINTER_WIDTH-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {JOB_POINTER_WIDTH{1'b0}};
      issue_ptr_reg <= {JOB_POINTER_WIDTH{1'b0}};
      group_ptr_reg <= {JOB_POINTER_WIDTH{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + {{JOB_WIDTH{1'b0}}, 1'b1};
      end
      if (issue_done) begin
        issue_ptr_reg <= issue_ptr_reg + {{JOB_WIDTH{1'b0}}, 1'b1};
      end
      if (group_pop) begin
        group_ptr_reg <= group_ptr_reg + {{JOB_WIDTH{1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      context_reg[write_ptr_reg[JOB_WIDTH-1:0]] <= {
        job_bad,
        job_exposures,
        job_format,
        job_temporal,
        job_policy,
        job_set,
        job_width,
        job_height,
        push_exp_block,
        job_raw_stride[STRIDE_WIDTH-1:BLOCK_SHIFT],
        job_prev_base[ADDR_WIDTH-1:BLOCK_SHIFT],
        job_out_stride[STRIDE_WIDTH-1:BLOCK_SHIFT]
      };
    end
  end

  wire [CTX_BITS-1:0] issue_context = context_reg[issue_ptr_reg[JOB_WIDTH-1:0]];
  wire [CTX_BITS-1:0] group_context = context_reg[group_ptr_reg[JOB_WIDTH-1:0]];

  // READ ISSUE
  wire slot_alloc;
  wire [FREE_WIDTH-1:0] slots_free;
  wire ar_valid;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  csw_hdr_fetch_issue #(
      .EXPOSURES(EXPOSURES)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(issue_ptr_reg != write_ptr_reg),
      .job_bad(issue_context[CTX_BAD]),
      .job_exposures(issue_context[CTX_EXPOSURES+:EXP_WIDTH]),
      .job_temporal(issue_context[CTX_TEMPORAL]),
      .job_width(issue_context[CTX_WIDTH+:DIM_WIDTH]),
      .job_height(issue_context[CTX_HEIGHT+:DIM_WIDTH]),
      .job_exp_block(issue_context[CTX_EXP+:EXPOSURES*BLOCK_WIDTH]),
      .job_raw_stride_block(issue_context[CTX_RAW_STRIDE+:STRIDE_BLOCK_WIDTH]),
      .job_prev_block(issue_context[CTX_PREV+:BLOCK_WIDTH]),
      .job_out_stride_block(issue_context[CTX_OUT_STRIDE+:STRIDE_BLOCK_WIDTH]),
      .job_done(issue_done),
      .slots_free(slots_free),
      .slot_alloc(slot_alloc),
      .ar_addr(m_axi_araddr),
      .ar_len(m_axi_arlen),
      .ar_valid(ar_valid),
      .ar_ready(m_axi_arready),
      .burst_done(r_fire && m_axi_rlast)
  );

  assign m_axi_arid = {`CSW_AXI_ID_WIDTH{1'b0}};
  assign m_axi_arsize = SIZE_32_BYTES;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = `CSW_AXI_CACHE;
  assign m_axi_arprot = 3'd0;
  assign m_axi_arqos = 4'd0;
  assign m_axi_arvalid = ar_valid && rst_n;
  // Every issued burst owns its slot, so read data is always taken.
  assign m_axi_rready = rst_n;

  // LANDING RING
  wire                            slot_free;
  wire [                     2:0] free_count;
  wire [               SLOTS-1:0] slot_landed;
  wire [               SLOTS-1:0] slot_failed;
  wire [               BANKS-1:0] bank_rd_en;
  wire [    BANKS*SLOT_WIDTH-1:0] bank_rd_addr;
  wire [BANKS*AXI_DATA_WIDTH-1:0] bank_rd_data;

  csw_hdr_fetch_ring #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .slot_alloc(slot_alloc),
      .slot_free(slot_free),
      .free_count(free_count),
      .slots_free(slots_free),
      .slot_landed(slot_landed),
      .slot_failed(slot_failed),
      .r_fire(r_fire),
      .r_data(m_axi_rdata),
      .r_error(m_axi_rresp != RESP_OKAY),
      .r_last(m_axi_rlast),
      .bank_rd_en(bank_rd_en),
      .bank_rd_addr(bank_rd_addr),
      .bank_rd_data(bank_rd_data)
  );

  // GROUPS
  csw_hdr_fetch_group #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .EXPOSURES(EXPOSURES)
  ) u_group (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(group_ptr_reg != write_ptr_reg),
      .job_issued(group_ptr_reg != issue_ptr_reg),
      .job_bad(group_context[CTX_BAD]),
      .job_exposures(group_context[CTX_EXPOSURES+:EXP_WIDTH]),
      .job_format(group_context[CTX_FORMAT+:FORMAT_WIDTH]),
      .job_temporal(group_context[CTX_TEMPORAL]),
      .job_policy(group_context[CTX_POLICY]),
      .job_set(group_context[CTX_SET+:SET_INDEX_WIDTH]),
      .job_width(group_context[CTX_WIDTH+:DIM_WIDTH]),
      .job_height(group_context[CTX_HEIGHT+:DIM_WIDTH]),
      .job_pop(group_pop),
      .slot_landed(slot_landed),
      .slot_failed(slot_failed),
      .slot_free(slot_free),
      .free_count(free_count),
      .bank_rd_en(bank_rd_en),
      .bank_rd_addr(bank_rd_addr),
      .bank_rd_data(bank_rd_data),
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

  // Addresses keep whole 256-byte blocks, and read IDs are all 0.
  wire unused_inputs = &{
    1'b0,
    m_axi_rid,
    job_raw_stride[BLOCK_SHIFT-1:0],
    job_prev_base[BLOCK_SHIFT-1:0],
    job_out_stride[BLOCK_SHIFT-1:0],
    job_exp_base[BLOCK_SHIFT-1:0],
    MAX_WIDTH[0],
    MAX_HEIGHT[0],
    PARAM_SETS[0]
  };

endmodule
