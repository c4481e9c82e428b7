// HDR register slave, job dispatch, completion queue, sticky errors and interrupt.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_regs #(
    parameter LANES = 8,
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

    output wire irq,

    // JOB CONTEXT
    output wire                                     job_push,
    output wire                                     job_bad,
    output wire [           `CSW_HDR_EXP_WIDTH-1:0] job_exposures,
    output wire [        `CSW_HDR_FORMAT_WIDTH-1:0] job_format,
    output wire                                     job_temporal,
    output wire                                     job_policy,
    output wire [     `CSW_HDR_SET_INDEX_WIDTH-1:0] job_set,
    output wire [               `CSW_DIM_WIDTH-1:0] job_width,
    output wire [               `CSW_DIM_WIDTH-1:0] job_height,
    output wire [    EXPOSURES*`CSW_ADDR_WIDTH-1:0] job_exp_base,
    output wire [            `CSW_STRIDE_WIDTH-1:0] job_raw_stride,
    output wire [              `CSW_ADDR_WIDTH-1:0] job_prev_base,
    output wire [              `CSW_ADDR_WIDTH-1:0] job_out_base,
    output wire [            `CSW_STRIDE_WIDTH-1:0] job_out_stride,
    input  wire                                     fetch_job_ready,
    input  wire                                     out_job_ready,
    output wire [PARAM_SETS*`CSW_HDR_SET_WIDTH-1:0] param_sets,

    // RETIREMENT
    input wire                            retire_valid,
    input wire                            retire_read_error,
    input wire                            retire_write_error,
    input wire [`CSW_HDR_COUNT_WIDTH-1:0] retire_ghost,
    input wire [`CSW_HDR_COUNT_WIDTH-1:0] retire_clipped,
    input wire [`CSW_HDR_COUNT_WIDTH-1:0] retire_motion
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam COUNT_WIDTH = `CSW_HDR_COUNT_WIDTH;
  localparam TAG_WIDTH = `CSW_TAG_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam QUEUE_DEPTH = `CSW_HDR_JOB_DEPTH;
  localparam QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam DONE_DEPTH = `CSW_HDR_JOB_DEPTH;
  localparam DONE_COUNT_WIDTH = $clog2(DONE_DEPTH + 1);
  localparam LOCK_WIDTH = $clog2(QUEUE_DEPTH + DONE_DEPTH + 1);
  localparam ERROR_WIDTH = 5;
  localparam STATUS_SETS = 4;

  // REGISTER WORD ADDRESSES
  localparam [WORD_ADDR_WIDTH-1:0] REG_ID = 10'h000;
  localparam [WORD_ADDR_WIDTH-1:0] REG_VERSION = 10'h001;
  localparam [WORD_ADDR_WIDTH-1:0] REG_CAPS0 = 10'h002;
  localparam [WORD_ADDR_WIDTH-1:0] REG_CAPS1 = 10'h003;
  localparam [WORD_ADDR_WIDTH-1:0] REG_IRQ_ENABLE = 10'h004;
  localparam [WORD_ADDR_WIDTH-1:0] REG_STATUS = 10'h005;
  localparam [WORD_ADDR_WIDTH-1:0] REG_ERROR = 10'h006;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_PUSH = 10'h060;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_HEAD = 10'h080;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_POP = 10'h081;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_GHOST = 10'h082;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_CLIPPED = 10'h083;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_MOTION = 10'h084;

  // CONSTANT REGISTERS
  localparam [DATA_WIDTH-1:0] ID_VALUE = 32'h4353_4844;
  localparam [15:0] VERSION_MAJOR = 16'd0;
  localparam [15:0] VERSION_MINOR = 16'd1;
  localparam [DATA_WIDTH-1:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};
  localparam [7:0] CAPS_LANES = LANES[7:0];
  localparam [3:0] CAPS_EXPOSURES = EXPOSURES[3:0];
  localparam [3:0] CAPS_SETS = PARAM_SETS[3:0];
  localparam [15:0] CAPS_MAX_WIDTH = MAX_WIDTH[15:0];
  localparam [15:0] CAPS_MAX_HEIGHT = MAX_HEIGHT[15:0];
  localparam [DATA_WIDTH-1:0] CAPS0_VALUE = {16'd0, CAPS_SETS, CAPS_EXPOSURES, CAPS_LANES};
  localparam [DATA_WIDTH-1:0] CAPS1_VALUE = {CAPS_MAX_HEIGHT, CAPS_MAX_WIDTH};

  // ERROR BITS
  localparam ERROR_QUEUE_OVERFLOW = 0;
  localparam ERROR_CONFIG = 1;
  localparam ERROR_READ = 2;
  localparam ERROR_WRITE = 3;
  localparam ERROR_LOCKED = 4;

  // COMPLETION ENTRY FIELDS
  localparam ALLOC_TAG = 0;
  localparam ALLOC_CONFIG_ERROR = ALLOC_TAG + TAG_WIDTH;
  localparam ALLOC_SET = ALLOC_CONFIG_ERROR + 1;
  localparam ALLOC_WIDTH = ALLOC_SET + SET_INDEX_WIDTH;
  localparam RETIRE_READ_ERROR = 0;
  localparam RETIRE_WRITE_ERROR = 1;
  localparam RETIRE_GHOST = 2;
  localparam RETIRE_CLIPPED = RETIRE_GHOST + COUNT_WIDTH;
  localparam RETIRE_MOTION = RETIRE_CLIPPED + COUNT_WIDTH;
  localparam RETIRE_WIDTH = RETIRE_MOTION + COUNT_WIDTH;

  // REGISTER SLAVE
  wire                       write_fire;
  wire [WORD_ADDR_WIDTH-1:0] write_addr;
  wire [     DATA_WIDTH-1:0] write_data;
  wire [                3:0] write_strb;
  reg                        write_mapped;
  wire [WORD_ADDR_WIDTH-1:0] read_addr;
  reg  [     DATA_WIDTH-1:0] read_word;
  reg                        read_mapped;

  csw_axil_slave #(
      .ADDR_WIDTH(`CSW_AXIL_ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH)
  ) u_slave (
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
      .write_fire(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_strb(write_strb),
      .write_mapped(write_mapped),
      .read_addr(read_addr),
      .read_data(read_word),
      .read_mapped(read_mapped)
  );

  // GLOBAL REGISTERS
  reg [1:0] irq_enable_reg;
  reg [ERROR_WIDTH-1:0] error_reg;
  reg [ERROR_WIDTH-1:0] error_next;
  reg irq_reg;

  wire [DATA_WIDTH-1:0] irq_enable_word = {30'd0, irq_enable_reg};
  wire [DATA_WIDTH-1:0] error_word = {27'd0, error_reg};
  wire [DATA_WIDTH-1:0] status_word;
  wire [DATA_WIDTH-1:0] done_head_word;
  wire [DATA_WIDTH-1:0] done_ghost_word;
  wire [DATA_WIDTH-1:0] done_clipped_word;
  wire [DATA_WIDTH-1:0] done_motion_word;

  // WRITE DECODE
  wire write_any = |write_strb;
  wire staging_write_hit;
  wire set_write_hit;
  wire set_write_locked;

  always @(*) begin
    case (write_addr)
      REG_ID, REG_VERSION, REG_CAPS0, REG_CAPS1, REG_IRQ_ENABLE, REG_STATUS, REG_ERROR,
      REG_DESC_PUSH, REG_DONE_HEAD, REG_DONE_POP, REG_DONE_GHOST, REG_DONE_CLIPPED,
      REG_DONE_MOTION:
      write_mapped = 1'b1;
      default: write_mapped = staging_write_hit || (set_write_hit && !set_write_locked);
    endcase
  end

  wire push_request = write_fire && (write_addr == REG_DESC_PUSH) && write_any;
  wire pop_request = write_fire && (write_addr == REG_DONE_POP) && write_any;
  wire error_write = write_fire && (write_addr == REG_ERROR);
  wire locked_write = write_fire && set_write_locked;

  // IRQ ENABLE
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 2'd0;
    end else if (write_fire && (write_addr == REG_IRQ_ENABLE) && write_strb[0]) begin
      irq_enable_reg <= write_data[1:0];
    end
  end

  // STAGING REGISTERS AND DESCRIPTOR QUEUE
  wire                         staging_read_hit;
  wire [       DATA_WIDTH-1:0] staging_read_data;
  wire                         push_dropped;
  wire                         queue_full;
  wire [QUEUE_COUNT_WIDTH-1:0] queue_count;
  wire [  SET_INDEX_WIDTH-1:0] push_set;
  wire                         dispatch;
  wire                         candidate_valid;
  wire                         candidate_bad;
  wire                         candidate_barrier;
  wire [        TAG_WIDTH-1:0] candidate_tag;

  csw_hdr_regs_queue #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .EXPOSURES (EXPOSURES),
      .PARAM_SETS(PARAM_SETS),
      .DEPTH     (QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .write_addr(write_addr),
      .write_fire(write_fire),
      .write_data(write_data),
      .write_strb(write_strb),
      .write_hit(staging_write_hit),
      .read_addr(read_addr),
      .read_hit(staging_read_hit),
      .read_data(staging_read_data),
      .push(push_request),
      .dispatch(dispatch),
      .push_dropped(push_dropped),
      .queue_full(queue_full),
      .queue_count(queue_count),
      .push_set(push_set),
      .candidate_valid(candidate_valid),
      .candidate_bad(candidate_bad),
      .candidate_barrier(candidate_barrier),
      .candidate_tag(candidate_tag),
      .candidate_exposures(job_exposures),
      .candidate_format(job_format),
      .candidate_temporal(job_temporal),
      .candidate_policy(job_policy),
      .candidate_set(job_set),
      .candidate_width(job_width),
      .candidate_height(job_height),
      .candidate_exp_base(job_exp_base),
      .candidate_raw_stride(job_raw_stride),
      .candidate_prev_base(job_prev_base),
      .candidate_out_base(job_out_base),
      .candidate_out_stride(job_out_stride)
  );

  wire push_accept = push_request && !queue_full;

  // DISPATCH
  // A barrier candidate waits until every dispatched job has retired.
  wire entry_free;
  wire busy;
  wire barrier_hold = candidate_barrier && busy;

  assign dispatch = rst_n && candidate_valid && entry_free && fetch_job_ready && out_job_ready &&
      !barrier_hold;
  assign job_push = dispatch;
  assign job_bad = candidate_bad;

  // COMPLETION QUEUE
  wire [DONE_COUNT_WIDTH-1:0] done_count;
  wire                        retire_accept;
  wire [     ALLOC_WIDTH-1:0] retire_alloc_fields;
  wire                        head_valid;
  wire [     ALLOC_WIDTH-1:0] head_alloc_fields;
  wire [    RETIRE_WIDTH-1:0] head_retire_fields;

  csw_done_queue #(
      .DEPTH(DONE_DEPTH),
      .ALLOC_WIDTH(ALLOC_WIDTH),
      .RETIRE_WIDTH(RETIRE_WIDTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(dispatch),
      .alloc_fields({job_set, candidate_bad, candidate_tag}),
      .entry_free(entry_free),
      .retire_valid(retire_valid),
      .retire_fields({
        retire_motion, retire_clipped, retire_ghost, retire_write_error, retire_read_error
      }),
      .retire_accept(retire_accept),
      .retire_alloc_fields(retire_alloc_fields),
      .pop(pop_request),
      .done_count(done_count),
      .busy(busy),
      .head_valid(head_valid),
      .head_alloc_fields(head_alloc_fields),
      .head_retire_fields(head_retire_fields)
  );

  wire retire_config_error = retire_alloc_fields[ALLOC_CONFIG_ERROR];
  wire [SET_INDEX_WIDTH-1:0] retire_set = retire_alloc_fields[ALLOC_SET+:SET_INDEX_WIDTH];
  wire unused_retire_fields = &{1'b0, retire_alloc_fields[ALLOC_TAG+:TAG_WIDTH],
      head_alloc_fields[ALLOC_SET+:SET_INDEX_WIDTH]};

  assign done_head_word = {
    16'd0,
    head_alloc_fields[ALLOC_TAG+:TAG_WIDTH],
    3'd0,
    head_retire_fields[RETIRE_WRITE_ERROR],
    head_retire_fields[RETIRE_READ_ERROR],
    head_alloc_fields[ALLOC_CONFIG_ERROR],
    1'b0,
    head_valid
  };
  assign done_ghost_word = {7'd0, head_retire_fields[RETIRE_GHOST+:COUNT_WIDTH]};
  assign done_clipped_word = {7'd0, head_retire_fields[RETIRE_CLIPPED+:COUNT_WIDTH]};
  assign done_motion_word = {7'd0, head_retire_fields[RETIRE_MOTION+:COUNT_WIDTH]};

  // PARAMETER SETS AND LOCKS
  wire                             set_read_hit;
  wire [           DATA_WIDTH-1:0] set_read_data;
  wire [PARAM_SETS*LOCK_WIDTH-1:0] lock_counts;
  wire [           PARAM_SETS-1:0] set_locked;

  csw_hdr_regs_sets #(
      .PARAM_SETS(PARAM_SETS),
      .LOCK_WIDTH(LOCK_WIDTH)
  ) u_sets (
      .clk(clk),
      .rst_n(rst_n),
      .write_fire(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_strb(write_strb),
      .write_hit(set_write_hit),
      .write_locked(set_write_locked),
      .read_addr(read_addr),
      .read_hit(set_read_hit),
      .read_data(set_read_data),
      .raise(push_accept),
      .raise_set(push_set),
      .lower(retire_accept),
      .lower_set(retire_set),
      .lock_counts(lock_counts),
      .set_locked(set_locked),
      .param_sets(param_sets)
  );

  wire [STATUS_SETS-1:0] status_locked;
  genvar set_index;
  generate
    for (set_index = 0; set_index < STATUS_SETS; set_index = set_index + 1) begin : g_status
      if (set_index < PARAM_SETS) begin : g_present
        assign status_locked[set_index] = set_locked[set_index];
      end else begin : g_absent
        assign status_locked[set_index] = 1'b0;
      end
    end
  endgenerate
  wire unused_lock_counts = &{1'b0, lock_counts};

  // STICKY ERRORS
  // A W1C clears before the errors of the same edge are set, so a bit set
  // again in the cycle of its clear stays set.
  reg [ERROR_WIDTH-1:0] error_set;
  always @(*) begin
    error_set = {ERROR_WIDTH{1'b0}};
    error_set[ERROR_QUEUE_OVERFLOW] = push_dropped;
    error_set[ERROR_CONFIG] = retire_accept && retire_config_error;
    error_set[ERROR_READ] = retire_accept && retire_read_error;
    error_set[ERROR_WRITE] = retire_accept && retire_write_error;
    error_set[ERROR_LOCKED] = locked_write;
    error_next = error_reg;
    if (error_write) begin
      error_next = error_next & ~(write_data[ERROR_WIDTH-1:0] &{ERROR_WIDTH{write_strb[0]}});
    end
    error_next = error_next | error_set;
  end

  // INTERRUPT
  wire irq_condition = (irq_enable_reg[0] && (done_count != {DONE_COUNT_WIDTH{1'b0}})) ||
      (irq_enable_reg[1] && (error_reg != {ERROR_WIDTH{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg <= {ERROR_WIDTH{1'b0}};
      irq_reg   <= 1'b0;
    end else begin
      error_reg <= error_next;
      irq_reg   <= irq_condition;
    end
  end

  // The interrupt is gated like the ready and valid outputs, so it is low
  // in the first cycle of a reset as well.
  assign irq = rst_n && irq_reg;

  // STATUS
  assign status_word = {
    7'd0, irq_reg, 4'd0, done_count, 4'd0, queue_count, status_locked, 1'b0, queue_full, busy, 1'b0
  };

  // READ DATA
  always @(*) begin
    read_mapped = 1'b1;
    case (read_addr)
      REG_ID: read_word = ID_VALUE;
      REG_VERSION: read_word = VERSION_VALUE;
      REG_CAPS0: read_word = CAPS0_VALUE;
      REG_CAPS1: read_word = CAPS1_VALUE;
      REG_IRQ_ENABLE: read_word = irq_enable_word;
      REG_STATUS: read_word = status_word;
      REG_ERROR: read_word = error_word;
      REG_DESC_PUSH: read_word = {DATA_WIDTH{1'b0}};
      REG_DONE_HEAD: read_word = done_head_word;
      REG_DONE_POP: read_word = {DATA_WIDTH{1'b0}};
      REG_DONE_GHOST: read_word = done_ghost_word;
      REG_DONE_CLIPPED: read_word = done_clipped_word;
      REG_DONE_MOTION: read_word = done_motion_word;
      default: begin
        read_mapped = staging_read_hit || set_read_hit;
        read_word   = staging_read_data | set_read_data;
      end
    endcase
  end

endmodule
