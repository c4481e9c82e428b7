// Register slave, job dispatch, sticky errors and interrupt.
`include "csw_defs.vh"

module csw_regs #(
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

    output wire irq,

    // JOB CONTEXT
    output wire                                   job_push,
    output wire                                   job_empty,
    output wire                                   job_mode,
    output wire [          `CSW_FORMAT_WIDTH-1:0] job_format,
    output wire                                   job_private,
    output wire [            `CSW_ADDR_WIDTH-1:0] job_src_base,
    output wire [          `CSW_STRIDE_WIDTH-1:0] job_src_stride,
    output wire [             `CSW_DIM_WIDTH-1:0] job_width,
    output wire [             `CSW_DIM_WIDTH-1:0] job_height,
    output wire [            `CSW_ADDR_WIDTH-1:0] job_dst_base,
    output wire [           `CSW_SHIFT_WIDTH-1:0] job_shift,
    output wire [          `CSW_OFFSET_WIDTH-1:0] job_offset,
    output wire [           `CSW_COUNT_WIDTH-1:0] job_bins,
    output wire [           `CSW_COUNT_WIDTH-1:0] job_tiles_x,
    output wire [           `CSW_COUNT_WIDTH-1:0] job_tiles_y,
    output wire [             `CSW_DIM_WIDTH-1:0] job_tile_width,
    output wire [             `CSW_DIM_WIDTH-1:0] job_tile_height,
    output wire [           `CSW_PAIRS_WIDTH-1:0] job_pairs,
    output wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] job_k1,
    output wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] job_k2,
    output wire [           `CSW_COUNT_WIDTH-1:0] job_value_bins,
    output wire [           `CSW_SWEEP_WIDTH-1:0] job_sweep_period,
    input  wire                                   fetch_job_ready,
    input  wire                                   index_job_ready,
    input  wire                                   private_job_ready,
    input  wire                                   out_job_ready,

    // INIT, SET RELEASE AND RETIREMENT
    input wire bins_init_done,
    input wire private_init_done,
    input wire set_release,
    input wire set_release_id,
    input wire retire_valid,
    input wire retire_read_error,
    input wire retire_write_error,
    input wire retire_overflow
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam BUS_OFFSET_WIDTH = $clog2(AXI_DATA_WIDTH / 8);
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_COUNT_WIDTH = 5;
  localparam DONE_DEPTH = 16;
  localparam DONE_COUNT_WIDTH = 5;
  localparam ERROR_WIDTH = 5;

  // REGISTER WORD ADDRESSES
  localparam [WORD_ADDR_WIDTH-1:0] REG_ID = 10'h000;
  localparam [WORD_ADDR_WIDTH-1:0] REG_VERSION = 10'h001;
  localparam [WORD_ADDR_WIDTH-1:0] REG_CAPS0 = 10'h002;
  localparam [WORD_ADDR_WIDTH-1:0] REG_CAPS1 = 10'h003;
  localparam [WORD_ADDR_WIDTH-1:0] REG_IRQ_ENABLE = 10'h004;
  localparam [WORD_ADDR_WIDTH-1:0] REG_STATUS = 10'h005;
  localparam [WORD_ADDR_WIDTH-1:0] REG_ERROR = 10'h006;
  localparam [WORD_ADDR_WIDTH-1:0] REG_SWEEP_PERIOD = 10'h007;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_PUSH = 10'h060;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_HEAD = 10'h080;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_POP = 10'h081;

  // CONSTANT REGISTERS
  localparam [DATA_WIDTH-1:0] ID_VALUE = 32'h4353_5748;
  localparam [15:0] VERSION_MAJOR = 16'd1;
  localparam [15:0] VERSION_MINOR = 16'd0;
  localparam [DATA_WIDTH-1:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};
  localparam [7:0] CAPS_LANES = LANES[7:0];
  localparam [7:0] CAPS_BANKS = BANKS[7:0];
  localparam [7:0] CAPS_WORDS_PER_BEAT = WORDS_PER_BEAT[7:0];
  localparam [15:0] CAPS_SHARED_BINS = SHARED_BINS[15:0];
  localparam [15:0] CAPS_PRIV_BINS = PRIV_BINS[15:0];

  // ERROR BITS
  localparam ERROR_QUEUE_OVERFLOW = 0;
  localparam ERROR_CONFIG = 1;
  localparam ERROR_READ = 2;
  localparam ERROR_WRITE = 3;
  localparam ERROR_BIN_OVERFLOW = 4;

  // COMPLETION ENTRY FIELDS
  localparam ALLOC_TAG = 0;
  localparam ALLOC_PRIVATE = ALLOC_TAG + `CSW_TAG_WIDTH;
  localparam ALLOC_CONFIG_ERROR = ALLOC_PRIVATE + 1;
  localparam ALLOC_WIDTH = ALLOC_CONFIG_ERROR + 1;
  localparam RETIRE_READ_ERROR = 0;
  localparam RETIRE_WRITE_ERROR = 1;
  localparam RETIRE_OVERFLOW = 2;
  localparam RETIRE_WIDTH = 3;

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
  reg [`CSW_SWEEP_WIDTH-1:0] sweep_period_reg;
  reg [ERROR_WIDTH-1:0] error_reg;
  reg [ERROR_WIDTH-1:0] error_next;
  reg irq_reg;

  // REGISTER WORDS
  wire [DATA_WIDTH-1:0] caps0_word = {8'd0, CAPS_WORDS_PER_BEAT, CAPS_BANKS, CAPS_LANES};
  wire [DATA_WIDTH-1:0] caps1_word = {CAPS_PRIV_BINS, CAPS_SHARED_BINS};
  wire [DATA_WIDTH-1:0] irq_enable_word = {30'd0, irq_enable_reg};
  wire [DATA_WIDTH-1:0] error_word = {27'd0, error_reg};
  wire [DATA_WIDTH-1:0] sweep_period_word = {8'd0, sweep_period_reg};
  wire [DATA_WIDTH-1:0] status_word;
  wire [DATA_WIDTH-1:0] done_head_word;

  // WRITE DECODE
  wire write_any = |write_strb;
  wire shadow_write_hit;

  always @(*) begin
    case (write_addr)
      REG_ID, REG_VERSION, REG_CAPS0, REG_CAPS1, REG_IRQ_ENABLE, REG_STATUS, REG_ERROR,
      REG_SWEEP_PERIOD, REG_DESC_PUSH, REG_DONE_HEAD, REG_DONE_POP:
      write_mapped = 1'b1;
      default: write_mapped = shadow_write_hit;
    endcase
  end

  wire push_request = write_fire && (write_addr == REG_DESC_PUSH) && write_any;
  wire pop_request = write_fire && (write_addr == REG_DONE_POP) && write_any;
  wire error_write = write_fire && (write_addr == REG_ERROR);

  // GLOBAL WRITES
  reg [DATA_WIDTH-1:0] global_word;
  wire [DATA_WIDTH-1:0] global_merged;

  always @(*) begin
    case (write_addr)
      REG_IRQ_ENABLE:   global_word = irq_enable_word;
      REG_SWEEP_PERIOD: global_word = sweep_period_word;
      default:          global_word = {DATA_WIDTH{1'b0}};
    endcase
  end

  csw_byte_merge #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_global_merge (
      .old_word(global_word),
      .new_word(write_data),
      .strobe(write_strb),
      .merged_word(global_merged)
  );

  wire unused_global_merged = &{1'b0, global_merged[DATA_WIDTH-1:`CSW_SWEEP_WIDTH]};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg   <= 2'd0;
      sweep_period_reg <= {`CSW_SWEEP_WIDTH{1'b0}};
    end else if (write_fire) begin
      case (write_addr)
        REG_IRQ_ENABLE:   irq_enable_reg <= global_merged[1:0];
        REG_SWEEP_PERIOD: sweep_period_reg <= global_merged[`CSW_SWEEP_WIDTH-1:0];
        default: begin
        end
      endcase
    end
  end

  // SHADOW REGISTERS AND DESCRIPTOR QUEUE
  wire                                   shadow_read_hit;
  wire [                 DATA_WIDTH-1:0] shadow_read_data;
  wire                                   push_dropped;
  wire                                   queue_full;
  wire [          QUEUE_COUNT_WIDTH-1:0] queue_count;
  wire                                   dispatch;
  wire                                   candidate_valid;
  wire                                   check_start;
  wire                                   candidate_mode;
  wire [          `CSW_FORMAT_WIDTH-1:0] candidate_format;
  wire [           `CSW_SHIFT_WIDTH-1:0] candidate_shift;
  wire [                            2:0] candidate_pairs_m1;
  wire [             `CSW_TAG_WIDTH-1:0] candidate_tag;
  wire [            `CSW_ADDR_WIDTH-1:0] candidate_src;
  wire [          `CSW_STRIDE_WIDTH-1:0] candidate_stride;
  wire [             `CSW_DIM_WIDTH-1:0] candidate_width;
  wire [             `CSW_DIM_WIDTH-1:0] candidate_height;
  wire [            `CSW_ADDR_WIDTH-1:0] candidate_dst;
  wire [           `CSW_COUNT_WIDTH-1:0] candidate_bins;
  wire [          `CSW_OFFSET_WIDTH-1:0] candidate_offset;
  wire [           `CSW_COUNT_WIDTH-1:0] candidate_tiles_x;
  wire [           `CSW_COUNT_WIDTH-1:0] candidate_tiles_y;
  wire [             `CSW_DIM_WIDTH-1:0] candidate_tile_width;
  wire [             `CSW_DIM_WIDTH-1:0] candidate_tile_height;
  wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] candidate_k1;
  wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] candidate_k2;

  csw_regs_queue #(
      .DEPTH(QUEUE_DEPTH)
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
      .check_start(check_start),
      .candidate_mode(candidate_mode),
      .candidate_format(candidate_format),
      .candidate_shift(candidate_shift),
      .candidate_pairs_m1(candidate_pairs_m1),
      .candidate_tag(candidate_tag),
      .candidate_src(candidate_src),
      .candidate_stride(candidate_stride),
      .candidate_width(candidate_width),
      .candidate_height(candidate_height),
      .candidate_dst(candidate_dst),
      .candidate_bins(candidate_bins),
      .candidate_offset(candidate_offset),
      .candidate_tiles_x(candidate_tiles_x),
      .candidate_tiles_y(candidate_tiles_y),
      .candidate_tile_width(candidate_tile_width),
      .candidate_tile_height(candidate_tile_height),
      .candidate_k1(candidate_k1),
      .candidate_k2(candidate_k2)
  );

  // DESCRIPTOR CHECK
  wire check_done;
  wire check_bad;
  wire check_private;
  wire [`CSW_COUNT_WIDTH-1:0] check_value_bins;

  csw_regs_check #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .PRIV_BINS(PRIV_BINS)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_start),
      .mode(candidate_mode),
      .format(candidate_format),
      .pairs_m1(candidate_pairs_m1),
      .src_lsb(candidate_src[0]),
      .stride_lsb(candidate_stride[0]),
      .dst_offset(candidate_dst[BUS_OFFSET_WIDTH-1:0]),
      .width(candidate_width),
      .height(candidate_height),
      .tile_bins(candidate_bins),
      .tiles_x(candidate_tiles_x),
      .tiles_y(candidate_tiles_y),
      .tile_width(candidate_tile_width),
      .tile_height(candidate_tile_height),
      .k1(candidate_k1),
      .k2(candidate_k2),
      .done(check_done),
      .bad(check_bad),
      .private_path(check_private),
      .value_bins(check_value_bins)
  );

  // SET STATE
  reg [1:0] set_busy_reg;
  reg       dispatch_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      set_busy_reg <= 2'b00;
      dispatch_set_reg <= 1'b0;
    end else begin
      if (set_release) begin
        set_busy_reg[set_release_id] <= 1'b0;
      end
      if (dispatch) begin
        set_busy_reg[dispatch_set_reg] <= 1'b1;
        dispatch_set_reg <= !dispatch_set_reg;
      end
    end
  end

  // DISPATCH
  wire init_done = bins_init_done && private_init_done;
  wire units_ready = fetch_job_ready && index_job_ready && private_job_ready && out_job_ready;
  wire entry_free;

  assign dispatch = rst_n && candidate_valid && check_done && !check_start && init_done &&
      !set_busy_reg[dispatch_set_reg] && entry_free && units_ready;

  assign job_push = dispatch;
  assign job_empty = check_bad;
  assign job_mode = candidate_mode;
  assign job_format = candidate_format;
  assign job_private = check_private;
  assign job_src_base = candidate_src;
  assign job_src_stride = candidate_stride;
  assign job_width = candidate_width;
  assign job_height = candidate_height;
  assign job_dst_base = candidate_dst;
  assign job_shift = candidate_shift;
  assign job_offset = candidate_offset;
  assign job_bins = candidate_bins;
  assign job_tiles_x = candidate_tiles_x;
  assign job_tiles_y = candidate_tiles_y;
  assign job_tile_width = candidate_tile_width;
  assign job_tile_height = candidate_tile_height;
  assign job_pairs = {1'b0, candidate_pairs_m1} + 1'b1;
  assign job_k1 = candidate_k1;
  assign job_k2 = candidate_k2;
  assign job_value_bins = check_value_bins;
  assign job_sweep_period = sweep_period_reg;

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
      .alloc_fields({check_bad, check_private, candidate_tag}),
      .entry_free(entry_free),
      .retire_valid(retire_valid),
      .retire_fields({retire_overflow, retire_write_error, retire_read_error}),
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
  wire unused_retire_fields = &{1'b0, retire_alloc_fields[ALLOC_PRIVATE:ALLOC_TAG]};

  assign done_head_word = {
    16'd0,
    head_alloc_fields[ALLOC_TAG+:`CSW_TAG_WIDTH],
    2'd0,
    head_retire_fields[RETIRE_OVERFLOW],
    head_retire_fields[RETIRE_WRITE_ERROR],
    head_retire_fields[RETIRE_READ_ERROR],
    head_alloc_fields[ALLOC_CONFIG_ERROR],
    head_alloc_fields[ALLOC_PRIVATE],
    head_valid
  };

  // STICKY ERRORS
  // A bit set in the same cycle as its W1C stays set.
  reg [ERROR_WIDTH-1:0] error_set;
  always @(*) begin
    error_set = {ERROR_WIDTH{1'b0}};
    error_set[ERROR_QUEUE_OVERFLOW] = push_dropped;
    error_set[ERROR_CONFIG] = retire_accept && retire_config_error;
    error_set[ERROR_READ] = retire_accept && retire_read_error;
    error_set[ERROR_WRITE] = retire_accept && retire_write_error;
    error_set[ERROR_BIN_OVERFLOW] = retire_accept && retire_overflow;
    error_next = error_reg;
    if (error_write) begin
      error_next = error_next & ~(write_data[ERROR_WIDTH-1:0] &{ERROR_WIDTH{write_strb[0]}});
    end
    error_next = error_next | error_set;
  end

  // INTERRUPT
  wire irq_condition = (irq_enable_reg[0] && (done_count != 0)) ||
      (irq_enable_reg[1] && (error_reg != 0));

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
    7'd0, irq_reg, 3'd0, done_count, 3'd0, queue_count, 5'd0, queue_full, busy, init_done
  };

  // READ DATA
  always @(*) begin
    read_mapped = 1'b1;
    case (read_addr)
      REG_ID: read_word = ID_VALUE;
      REG_VERSION: read_word = VERSION_VALUE;
      REG_CAPS0: read_word = caps0_word;
      REG_CAPS1: read_word = caps1_word;
      REG_IRQ_ENABLE: read_word = irq_enable_word;
      REG_STATUS: read_word = status_word;
      REG_ERROR: read_word = error_word;
      REG_SWEEP_PERIOD: read_word = sweep_period_word;
      REG_DESC_PUSH: read_word = {DATA_WIDTH{1'b0}};
      REG_DONE_HEAD: read_word = done_head_word;
      REG_DONE_POP: read_word = {DATA_WIDTH{1'b0}};
      default: begin
        read_mapped = shadow_read_hit;
        read_word   = shadow_read_data;
      end
    endcase
  end

endmodule
