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

  // Write the bytes of a word whose strobe is set.
  function [DATA_WIDTH-1:0] merge_bytes;
    input [DATA_WIDTH-1:0] old_word;
    input [DATA_WIDTH-1:0] new_word;
    input [3:0] strobe;
    integer byte_index;
    begin
      merge_bytes = old_word;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge_bytes[byte_index*8+:8] = strobe[byte_index] ? new_word[byte_index*8+:8] :
            old_word[byte_index*8+:8];
      end
    end
  endfunction

  // Only word addresses are decoded, so the two low address bits are ignored.
  wire unused_axil = &{1'b0, s_axil_awaddr[1:0], s_axil_araddr[1:0], s_axil_awprot, s_axil_arprot};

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
      if (ar_fire) begin
        ar_held_reg <= 1'b1;
      end else if (ar_held_reg) begin
        ar_held_reg <= 1'b0;
      end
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
  wire write_any = |w_strb_reg;
  wire shadow_write_hit;

  reg write_mapped;
  always @(*) begin
    case (aw_addr_reg)
      REG_ID, REG_VERSION, REG_CAPS0, REG_CAPS1, REG_IRQ_ENABLE, REG_STATUS, REG_ERROR,
      REG_SWEEP_PERIOD, REG_DESC_PUSH, REG_DONE_HEAD, REG_DONE_POP:
      write_mapped = 1'b1;
      default: write_mapped = shadow_write_hit;
    endcase
  end

  wire push_request = write_fire && (aw_addr_reg == REG_DESC_PUSH) && write_any;
  wire pop_request = write_fire && (aw_addr_reg == REG_DONE_POP) && write_any;
  wire error_write = write_fire && (aw_addr_reg == REG_ERROR);

  // GLOBAL WRITES
  wire [DATA_WIDTH-1:0] merged_irq_enable = merge_bytes(irq_enable_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_sweep = merge_bytes(sweep_period_word, w_data_reg, w_strb_reg);
  wire unused_merged = &{1'b0, merged_irq_enable[31:2], merged_sweep[31:24]};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg   <= 2'd0;
      sweep_period_reg <= {`CSW_SWEEP_WIDTH{1'b0}};
    end else if (write_fire) begin
      case (aw_addr_reg)
        REG_IRQ_ENABLE:   irq_enable_reg <= merged_irq_enable[1:0];
        REG_SWEEP_PERIOD: sweep_period_reg <= merged_sweep[`CSW_SWEEP_WIDTH-1:0];
        default: begin
        end
      endcase
    end
  end

  // WRITE RESPONSE
  always @(posedge clk) begin
    if (write_fire) begin
      bresp_reg <= write_mapped ? RESP_OKAY : RESP_SLVERR;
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
  wire                        retire_config_error;
  wire                        head_valid;
  wire                        head_private;
  wire                        head_config_error;
  wire                        head_read_error;
  wire                        head_write_error;
  wire                        head_overflow;
  wire [  `CSW_TAG_WIDTH-1:0] head_tag;

  csw_regs_done #(
      .DEPTH(DONE_DEPTH),
      .TAG_WIDTH(`CSW_TAG_WIDTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(dispatch),
      .alloc_tag(candidate_tag),
      .alloc_private(check_private),
      .alloc_config_error(check_bad),
      .entry_free(entry_free),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_overflow(retire_overflow),
      .retire_accept(retire_accept),
      .retire_config_error(retire_config_error),
      .pop(pop_request),
      .done_count(done_count),
      .busy(busy),
      .head_valid(head_valid),
      .head_private(head_private),
      .head_config_error(head_config_error),
      .head_read_error(head_read_error),
      .head_write_error(head_write_error),
      .head_overflow(head_overflow),
      .head_tag(head_tag)
  );

  assign done_head_word = {
    16'd0,
    head_tag,
    2'd0,
    head_overflow,
    head_write_error,
    head_read_error,
    head_config_error,
    head_private,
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
      error_next = error_next & ~(w_data_reg[ERROR_WIDTH-1:0] &{ERROR_WIDTH{w_strb_reg[0]}});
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
  reg [DATA_WIDTH-1:0] read_word;
  reg                  read_mapped;

  always @(*) begin
    read_mapped = 1'b1;
    case (ar_addr_reg)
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

  always @(posedge clk) begin
    if (ar_held_reg) begin
      rdata_reg <= read_word;
      rresp_reg <= read_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

endmodule
