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

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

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
  localparam [15:0] VERSION_MAJOR = 16'd0;
  localparam [15:0] VERSION_MINOR = 16'd1;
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

  // Only word addresses are decoded, so the two low address bits are ignored.
  // Records are 64 bytes whatever the bus width, so AXI_DATA_WIDTH only
  // travels with the other parameters.
  wire unused_inputs = &{
    1'b0, s_axil_awaddr[1:0], s_axil_araddr[1:0], s_axil_awprot, s_axil_arprot, AXI_DATA_WIDTH[0]
  };

  // WRITE CHANNELS
  reg aw_held_reg;
  reg [WORD_ADDR_WIDTH-1:0] aw_addr_reg;
  reg w_held_reg;
  reg [DATA_WIDTH-1:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire write_fire = aw_held_reg && w_held_reg && !bvalid_reg;

  assign s_axil_awready = rst_n && !aw_held_reg;
  assign s_axil_wready  = rst_n && !w_held_reg;
  assign s_axil_bvalid  = rst_n && bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  // READ CHANNELS
  reg                        ar_held_reg;
  reg  [WORD_ADDR_WIDTH-1:0] ar_addr_reg;
  reg                        rvalid_reg;
  reg  [     DATA_WIDTH-1:0] rdata_reg;
  reg  [                1:0] rresp_reg;

  wire                       ar_fire = s_axil_arvalid && s_axil_arready;
  wire                       r_fire = s_axil_rvalid && s_axil_rready;

  assign s_axil_arready = rst_n && !ar_held_reg && !rvalid_reg;
  assign s_axil_rvalid  = rst_n && rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  // CHANNEL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      ar_held_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_reg <= 1'b1;
      end else if (write_fire) begin
        aw_held_reg <= 1'b0;
      end
      if (w_fire) begin
        w_held_reg <= 1'b1;
      end else if (write_fire) begin
        w_held_reg <= 1'b0;
      end
      if (write_fire) begin
        bvalid_reg <= 1'b1;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end
      ar_held_reg <= ar_fire;
      if (ar_held_reg) begin
        rvalid_reg <= 1'b1;
      end else if (r_fire) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr[`CSW_AXIL_ADDR_WIDTH-1:2];
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_reg <= s_axil_araddr[`CSW_AXIL_ADDR_WIDTH-1:2];
    end
  end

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
  wire write_any = |w_strb_reg;
  wire shadow_write_hit;

  reg write_mapped;
  always @(*) begin
    case (aw_addr_reg)
      REG_ID, REG_VERSION, REG_CAPS0, REG_CAPS1, REG_IRQ_ENABLE, REG_STATUS, REG_ERROR,
      REG_DESC_PUSH, REG_DONE_HEAD, REG_DONE_POP, REG_DONE_FOUND, REG_DONE_WRITTEN,
      REG_DONE_FILTERED:
      write_mapped = 1'b1;
      default: write_mapped = shadow_write_hit;
    endcase
  end

  wire push_request = write_fire && (aw_addr_reg == REG_DESC_PUSH) && write_any;
  wire pop_request = write_fire && (aw_addr_reg == REG_DONE_POP) && write_any;
  wire error_write = write_fire && (aw_addr_reg == REG_ERROR);

  // IRQ ENABLE
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 2'd0;
    end else if (write_fire && (aw_addr_reg == REG_IRQ_ENABLE) && w_strb_reg[0]) begin
      irq_enable_reg <= w_data_reg[1:0];
    end
  end

  // WRITE RESPONSE
  always @(posedge clk) begin
    if (write_fire) begin
      bresp_reg <= write_mapped ? RESP_OKAY : RESP_SLVERR;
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
      .write_addr(aw_addr_reg),
      .write_data(w_data_reg),
      .write_strb(w_strb_reg),
      .write_hit(shadow_write_hit),
      .read_addr(ar_addr_reg),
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
  wire                        retire_config_error;
  wire                        head_valid;
  wire                        head_config_error;
  wire                        head_read_error;
  wire                        head_write_error;
  wire                        head_label_overflow;
  wire                        head_capacity;
  wire [  `CSW_TAG_WIDTH-1:0] head_tag;
  wire [     COUNT_WIDTH-1:0] head_found;
  wire [     COUNT_WIDTH-1:0] head_written;
  wire [     COUNT_WIDTH-1:0] head_filtered;

  csw_ccl_regs_done #(
      .DEPTH      (DONE_DEPTH),
      .TAG_WIDTH  (`CSW_TAG_WIDTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(dispatch),
      .alloc_tag(candidate_tag),
      .alloc_config_error(candidate_bad),
      .entry_free(entry_free),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_label_overflow(retire_label_overflow),
      .retire_capacity(retire_capacity),
      .retire_found(retire_found),
      .retire_written(retire_written),
      .retire_filtered(retire_filtered),
      .retire_accept(retire_accept),
      .retire_config_error(retire_config_error),
      .pop(pop_request),
      .done_count(done_count),
      .busy(busy),
      .head_valid(head_valid),
      .head_config_error(head_config_error),
      .head_read_error(head_read_error),
      .head_write_error(head_write_error),
      .head_label_overflow(head_label_overflow),
      .head_capacity(head_capacity),
      .head_tag(head_tag),
      .head_found(head_found),
      .head_written(head_written),
      .head_filtered(head_filtered)
  );

  assign done_head_word = {
    16'd0,
    head_tag,
    1'b0,
    head_capacity,
    head_label_overflow,
    head_write_error,
    head_read_error,
    head_config_error,
    1'b0,
    head_valid
  };
  assign done_found_word = {8'd0, head_found};
  assign done_written_word = {8'd0, head_written};
  assign done_filtered_word = {8'd0, head_filtered};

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
      error_next = error_next & ~(w_data_reg[ERROR_WIDTH-1:0] &{ERROR_WIDTH{w_strb_reg[0]}});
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
  reg [DATA_WIDTH-1:0] read_word;
  reg                  read_mapped;

  always @(*) begin
    read_mapped = 1'b1;
    case (ar_addr_reg)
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

  always @(posedge clk) begin
    if (ar_held_reg) begin
      rdata_reg <= read_word;
      rresp_reg <= read_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

endmodule
