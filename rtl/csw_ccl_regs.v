// CCL register slave, job dispatch, completion queue, sticky errors and interrupt.
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module csw_ccl_regs #(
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

    output wire irq,

    // JOB CONTEXT
    output wire                            job_push,
    output wire                            job_empty,
    output wire [   `CSW_FORMAT_WIDTH-1:0] job_format,
    output wire [     `CSW_ADDR_WIDTH-1:0] job_src_base,
    output wire [   `CSW_STRIDE_WIDTH-1:0] job_src_stride,
    output wire [      `CSW_DIM_WIDTH-1:0] job_width,
    output wire [      `CSW_DIM_WIDTH-1:0] job_height,
    output wire                            job_connect8,
    output wire [`CSW_CCL_VALUE_WIDTH-1:0] job_window_lo,
    output wire [`CSW_CCL_VALUE_WIDTH-1:0] job_window_hi,
    output wire [ `CSW_CCL_AREA_WIDTH-1:0] job_min_area,
    output wire [`CSW_CCL_COUNT_WIDTH-1:0] job_capacity,
    output wire [     `CSW_ADDR_WIDTH-1:0] job_dst_base,
    input  wire                            fetch_job_ready,
    input  wire                            runs_job_ready,
    input  wire                            walk_job_ready,
    input  wire                            out_job_ready,

    // INIT AND RETIREMENT
    input wire                            labels_init_done,
    input wire                            retire_valid,
    input wire                            retire_read_error,
    input wire                            retire_write_error,
    input wire                            retire_label_overflow,
    input wire                            retire_capacity,
    input wire [`CSW_CCL_COUNT_WIDTH-1:0] retire_found,
    input wire [`CSW_CCL_COUNT_WIDTH-1:0] retire_written,
    input wire [`CSW_CCL_COUNT_WIDTH-1:0] retire_filtered
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam COUNT_WIDTH = `CSW_CCL_COUNT_WIDTH;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_COUNT_WIDTH = 4;
  localparam DONE_DEPTH = 8;
  localparam DONE_COUNT_WIDTH = 4;
  localparam ERROR_WIDTH = 5;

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
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_FOUND = 10'h082;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_WRITTEN = 10'h083;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_FILTERED = 10'h084;

  // CONSTANT REGISTERS
  localparam [DATA_WIDTH-1:0] ID_VALUE = 32'h4353_434C;
  localparam [15:0] VERSION_MAJOR = 16'd1;
  localparam [15:0] VERSION_MINOR = 16'd0;
  localparam [DATA_WIDTH-1:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};
  localparam [7:0] CAPS_LANES = LANES[7:0];
  localparam [15:0] CAPS_LABELS = LABELS[15:0];
  localparam [15:0] CAPS_MAX_WIDTH = MAX_WIDTH[15:0];
  localparam [15:0] CAPS_MAX_HEIGHT = MAX_HEIGHT[15:0];
  localparam [DATA_WIDTH-1:0] CAPS0_VALUE = {8'd0, CAPS_LANES, CAPS_LABELS};
  localparam [DATA_WIDTH-1:0] CAPS1_VALUE = {CAPS_MAX_HEIGHT, CAPS_MAX_WIDTH};

  // ERROR BITS
  localparam ERROR_QUEUE_OVERFLOW = 0;
  localparam ERROR_CONFIG = 1;
  localparam ERROR_READ = 2;
  localparam ERROR_WRITE = 3;
  localparam ERROR_LABEL_OVERFLOW = 4;

  // COMPLETION ENTRY FIELDS
  localparam ALLOC_TAG = 0;
  localparam ALLOC_CONFIG_ERROR = ALLOC_TAG + `CSW_TAG_WIDTH;
  localparam ALLOC_WIDTH = ALLOC_CONFIG_ERROR + 1;
  localparam RETIRE_READ_ERROR = 0;
  localparam RETIRE_WRITE_ERROR = 1;
  localparam RETIRE_LABEL_OVERFLOW = 2;
  localparam RETIRE_CAPACITY = 3;
  localparam RETIRE_FOUND = 4;
  localparam RETIRE_WRITTEN = RETIRE_FOUND + COUNT_WIDTH;
  localparam RETIRE_FILTERED = RETIRE_WRITTEN + COUNT_WIDTH;
  localparam RETIRE_WIDTH = RETIRE_FILTERED + COUNT_WIDTH;

  // Records are 64 bytes whatever the bus width, so AXI_DATA_WIDTH only
  // travels with the other parameters.
  wire                       unused_parameters = &{1'b0, AXI_DATA_WIDTH[0]};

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
  wire [DATA_WIDTH-1:0] done_found_word;
  wire [DATA_WIDTH-1:0] done_written_word;
  wire [DATA_WIDTH-1:0] done_filtered_word;

  // WRITE DECODE
  wire write_any = |write_strb;
  wire shadow_write_hit;

  always @(*) begin
    case (write_addr)
      REG_ID, REG_VERSION, REG_CAPS0, REG_CAPS1, REG_IRQ_ENABLE, REG_STATUS, REG_ERROR,
      REG_DESC_PUSH, REG_DONE_HEAD, REG_DONE_POP, REG_DONE_FOUND, REG_DONE_WRITTEN,
      REG_DONE_FILTERED:
      write_mapped = 1'b1;
      default: write_mapped = shadow_write_hit;
    endcase
  end

  wire push_request = write_fire && (write_addr == REG_DESC_PUSH) && write_any;
  wire pop_request = write_fire && (write_addr == REG_DONE_POP) && write_any;
  wire error_write = write_fire && (write_addr == REG_ERROR);

  // IRQ ENABLE
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 2'd0;
    end else if (write_fire && (write_addr == REG_IRQ_ENABLE) && write_strb[0]) begin
      irq_enable_reg <= write_data[1:0];
    end
  end

  // SHADOW REGISTERS AND DESCRIPTOR QUEUE
  wire                         shadow_read_hit;
  wire [       DATA_WIDTH-1:0] shadow_read_data;
  wire                         push_dropped;
  wire                         queue_full;
  wire [QUEUE_COUNT_WIDTH-1:0] queue_count;
  wire                         dispatch;
  wire                         candidate_valid;
  wire                         candidate_bad;
  wire [   `CSW_TAG_WIDTH-1:0] candidate_tag;

  csw_ccl_regs_queue #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .DEPTH     (QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .write_fire(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_strb(write_strb),
      .write_hit(shadow_write_hit),
      .read_addr(read_addr),
      .read_hit(shadow_read_hit),
      .read_data(shadow_read_data),
      .push(push_request),
      .dispatch(dispatch),
      .push_dropped(push_dropped),
      .queue_full(queue_full),
      .queue_count(queue_count),
      .candidate_valid(candidate_valid),
      .candidate_bad(candidate_bad),
      .candidate_connect8(job_connect8),
      .candidate_format(job_format),
      .candidate_tag(candidate_tag),
      .candidate_src(job_src_base),
      .candidate_stride(job_src_stride),
      .candidate_width(job_width),
      .candidate_height(job_height),
      .candidate_dst(job_dst_base),
      .candidate_window_lo(job_window_lo),
      .candidate_window_hi(job_window_hi),
      .candidate_min_area(job_min_area),
      .candidate_capacity(job_capacity)
  );

  // DISPATCH
  wire init_done = labels_init_done;
  wire units_ready = fetch_job_ready && runs_job_ready && walk_job_ready && out_job_ready;
  wire entry_free;

  assign dispatch  = rst_n && candidate_valid && init_done && entry_free && units_ready;
  assign job_push  = dispatch;
  assign job_empty = candidate_bad;

  // COMPLETION QUEUE
  wire [DONE_COUNT_WIDTH-1:0] done_count;
  wire                        busy;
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
      .alloc_fields({candidate_bad, candidate_tag}),
      .entry_free(entry_free),
      .retire_valid(retire_valid),
      .retire_fields({
        retire_filtered,
        retire_written,
        retire_found,
        retire_capacity,
        retire_label_overflow,
        retire_write_error,
        retire_read_error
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
  wire unused_retire_fields = &{1'b0, retire_alloc_fields[ALLOC_CONFIG_ERROR-1:ALLOC_TAG]};

  assign done_head_word = {
    16'd0,
    head_alloc_fields[ALLOC_TAG+:`CSW_TAG_WIDTH],
    1'b0,
    head_retire_fields[RETIRE_CAPACITY],
    head_retire_fields[RETIRE_LABEL_OVERFLOW],
    head_retire_fields[RETIRE_WRITE_ERROR],
    head_retire_fields[RETIRE_READ_ERROR],
    head_alloc_fields[ALLOC_CONFIG_ERROR],
    1'b0,
    head_valid
  };
  assign done_found_word = {8'd0, head_retire_fields[RETIRE_FOUND+:COUNT_WIDTH]};
  assign done_written_word = {8'd0, head_retire_fields[RETIRE_WRITTEN+:COUNT_WIDTH]};
  assign done_filtered_word = {8'd0, head_retire_fields[RETIRE_FILTERED+:COUNT_WIDTH]};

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
    error_set[ERROR_LABEL_OVERFLOW] = retire_accept && retire_label_overflow;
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

  assign irq = irq_reg;

  // STATUS
  assign status_word = {
    7'd0, irq_reg, 4'd0, done_count, 4'd0, queue_count, 5'd0, queue_full, busy, init_done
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
      REG_DONE_FOUND: read_word = done_found_word;
      REG_DONE_WRITTEN: read_word = done_written_word;
      REG_DONE_FILTERED: read_word = done_filtered_word;
      default: begin
        read_mapped = shadow_read_hit;
        read_word   = shadow_read_data;
      end
    endcase
  end

endmodule
