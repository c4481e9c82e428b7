// Register slave, descriptor queue, dispatcher, completion queue and interrupt.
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
  localparam QUEUE_INDEX_WIDTH = 4;
  localparam QUEUE_COUNT_WIDTH = 5;
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam DONE_DEPTH = 16;
  localparam DONE_COUNT_WIDTH = 5;
  localparam K_WIDTH = `CSW_K_WIDTH;
  localparam PAIRS_K_WIDTH = `CSW_MAX_PAIRS * `CSW_K_WIDTH;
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
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_CTRL = 10'h040;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_SRC_LO = 10'h041;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_SRC_HI = 10'h042;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_STRIDE = 10'h043;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_ROI = 10'h044;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_DST_LO = 10'h045;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_DST_HI = 10'h046;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_BINS = 10'h047;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_OFFSET = 10'h048;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_TILES = 10'h049;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_TILE_SIZE = 10'h04A;
  // DESC_PAIR0 to DESC_PAIR7 are words 0x050 to 0x057
  localparam [WORD_ADDR_WIDTH-4:0] REG_PAIR_PAGE = 7'h0A;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_PUSH = 10'h060;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_HEAD = 10'h080;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DONE_POP = 10'h081;

  // CONSTANT REGISTERS
  localparam [DATA_WIDTH-1:0] ID_VALUE = 32'h4353_5748;
  localparam [DATA_WIDTH-1:0] VERSION_VALUE = 32'h0001_0000;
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

  // DESCRIPTOR ENTRY LAYOUT
  localparam DESC_MODE = 0;
  localparam DESC_FORMAT = DESC_MODE + 1;
  localparam DESC_SHIFT = DESC_FORMAT + `CSW_FORMAT_WIDTH;
  localparam DESC_PAIRS_M1 = DESC_SHIFT + `CSW_SHIFT_WIDTH;
  localparam DESC_TAG = DESC_PAIRS_M1 + 3;
  localparam DESC_SRC = DESC_TAG + `CSW_TAG_WIDTH;
  localparam DESC_STRIDE = DESC_SRC + `CSW_ADDR_WIDTH;
  localparam DESC_WIDTH_FIELD = DESC_STRIDE + `CSW_STRIDE_WIDTH;
  localparam DESC_HEIGHT = DESC_WIDTH_FIELD + `CSW_DIM_WIDTH;
  localparam DESC_DST = DESC_HEIGHT + `CSW_DIM_WIDTH;
  localparam DESC_BINS = DESC_DST + `CSW_ADDR_WIDTH;
  localparam DESC_OFFSET = DESC_BINS + `CSW_COUNT_WIDTH;
  localparam DESC_TILES_X = DESC_OFFSET + `CSW_OFFSET_WIDTH;
  localparam DESC_TILES_Y = DESC_TILES_X + `CSW_COUNT_WIDTH;
  localparam DESC_TILE_WIDTH = DESC_TILES_Y + `CSW_COUNT_WIDTH;
  localparam DESC_TILE_HEIGHT = DESC_TILE_WIDTH + `CSW_DIM_WIDTH;
  localparam DESC_K1 = DESC_TILE_HEIGHT + `CSW_DIM_WIDTH;
  localparam DESC_K2 = DESC_K1 + PAIRS_K_WIDTH;
  localparam DESC_ENTRY_WIDTH = DESC_K2 + PAIRS_K_WIDTH;
  localparam QUEUE_PAIRS_WIDTH = DESC_ENTRY_WIDTH - DESC_K1;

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

  // DESCRIPTOR SHADOW REGISTERS
  reg desc_mode_reg;
  reg [`CSW_FORMAT_WIDTH-1:0] desc_format_reg;
  reg [`CSW_SHIFT_WIDTH-1:0] desc_shift_reg;
  reg [2:0] desc_pairs_m1_reg;
  reg [`CSW_TAG_WIDTH-1:0] desc_tag_reg;
  reg [`CSW_ADDR_WIDTH-1:0] desc_src_reg;
  reg [`CSW_STRIDE_WIDTH-1:0] desc_stride_reg;
  reg [`CSW_DIM_WIDTH-1:0] desc_width_reg;
  reg [`CSW_DIM_WIDTH-1:0] desc_height_reg;
  reg [`CSW_ADDR_WIDTH-1:0] desc_dst_reg;
  reg [`CSW_COUNT_WIDTH-1:0] desc_bins_reg;
  reg [`CSW_OFFSET_WIDTH-1:0] desc_offset_reg;
  reg [`CSW_COUNT_WIDTH-1:0] desc_tiles_x_reg;
  reg [`CSW_COUNT_WIDTH-1:0] desc_tiles_y_reg;
  reg [`CSW_DIM_WIDTH-1:0] desc_tile_width_reg;
  reg [`CSW_DIM_WIDTH-1:0] desc_tile_height_reg;
  reg [K_WIDTH-1:0] desc_k1_reg[0:`CSW_MAX_PAIRS-1];
  reg [K_WIDTH-1:0] desc_k2_reg[0:`CSW_MAX_PAIRS-1];

  // REGISTER WORDS
  wire [DATA_WIDTH-1:0] caps0_word = {8'd0, CAPS_WORDS_PER_BEAT, CAPS_BANKS, CAPS_LANES};
  wire [DATA_WIDTH-1:0] caps1_word = {CAPS_PRIV_BINS, CAPS_SHARED_BINS};
  wire [DATA_WIDTH-1:0] irq_enable_word = {30'd0, irq_enable_reg};
  wire [DATA_WIDTH-1:0] error_word = {27'd0, error_reg};
  wire [DATA_WIDTH-1:0] sweep_period_word = {8'd0, sweep_period_reg};
  wire [DATA_WIDTH-1:0] ctrl_word = {
    8'd0,
    desc_tag_reg,
    5'd0,
    desc_pairs_m1_reg,
    desc_shift_reg,
    desc_format_reg,
    1'b0,
    desc_mode_reg
  };
  wire [DATA_WIDTH-1:0] src_lo_word = desc_src_reg[31:0];
  wire [DATA_WIDTH-1:0] src_hi_word = {24'd0, desc_src_reg[39:32]};
  wire [DATA_WIDTH-1:0] stride_word = {8'd0, desc_stride_reg};
  wire [DATA_WIDTH-1:0] roi_word = {desc_height_reg, desc_width_reg};
  wire [DATA_WIDTH-1:0] dst_lo_word = desc_dst_reg[31:0];
  wire [DATA_WIDTH-1:0] dst_hi_word = {24'd0, desc_dst_reg[39:32]};
  wire [DATA_WIDTH-1:0] bins_word = {19'd0, desc_bins_reg};
  wire [DATA_WIDTH-1:0] offset_word = {16'd0, desc_offset_reg};
  wire [DATA_WIDTH-1:0] tiles_word = {3'd0, desc_tiles_y_reg, 3'd0, desc_tiles_x_reg};
  wire [DATA_WIDTH-1:0] tile_size_word = {desc_tile_height_reg, desc_tile_width_reg};
  wire [DATA_WIDTH-1:0] status_word;
  wire [DATA_WIDTH-1:0] done_head_word;

  // WRITE DECODE
  wire write_any = |w_strb_reg;
  wire write_pair = (aw_addr_reg[WORD_ADDR_WIDTH-1:3] == REG_PAIR_PAGE);
  wire [2:0] write_pair_index = aw_addr_reg[2:0];
  wire [DATA_WIDTH-1:0] pair_merged = merge_bytes(
      {
        18'd0, desc_k2_reg[write_pair_index], 2'd0, desc_k1_reg[write_pair_index]
      },
      w_data_reg,
      w_strb_reg
  );

  reg write_mapped;
  always @(*) begin
    case (aw_addr_reg)
      REG_ID, REG_VERSION, REG_CAPS0, REG_CAPS1, REG_IRQ_ENABLE, REG_STATUS, REG_ERROR,
      REG_SWEEP_PERIOD, REG_DESC_CTRL, REG_DESC_SRC_LO, REG_DESC_SRC_HI, REG_DESC_STRIDE,
      REG_DESC_ROI, REG_DESC_DST_LO, REG_DESC_DST_HI, REG_DESC_BINS, REG_DESC_OFFSET,
      REG_DESC_TILES, REG_DESC_TILE_SIZE, REG_DESC_PUSH, REG_DONE_HEAD, REG_DONE_POP:
      write_mapped = 1'b1;
      default: write_mapped = write_pair;
    endcase
  end

  wire push_request = write_fire && (aw_addr_reg == REG_DESC_PUSH) && write_any;
  wire pop_request = write_fire && (aw_addr_reg == REG_DONE_POP) && write_any;
  wire error_write = write_fire && (aw_addr_reg == REG_ERROR);

  // SHADOW AND GLOBAL WRITES
  wire [DATA_WIDTH-1:0] merged_ctrl = merge_bytes(ctrl_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_src_lo = merge_bytes(src_lo_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_src_hi = merge_bytes(src_hi_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_stride = merge_bytes(stride_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_roi = merge_bytes(roi_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_dst_lo = merge_bytes(dst_lo_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_dst_hi = merge_bytes(dst_hi_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_bins = merge_bytes(bins_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_offset = merge_bytes(offset_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_tiles = merge_bytes(tiles_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_tile_size = merge_bytes(tile_size_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_irq_enable = merge_bytes(irq_enable_word, w_data_reg, w_strb_reg);
  wire [DATA_WIDTH-1:0] merged_sweep = merge_bytes(sweep_period_word, w_data_reg, w_strb_reg);
  wire unused_merged = &{
    1'b0,
    merged_ctrl[31:24],
    merged_ctrl[15:11],
    merged_ctrl[1],
    merged_src_hi[31:8],
    merged_stride[31:24],
    merged_dst_hi[31:8],
    merged_bins[31:13],
    merged_offset[31:16],
    merged_tiles[31:29],
    merged_tiles[15:13],
    merged_irq_enable[31:2],
    merged_sweep[31:24],
    pair_merged[31:14],
    pair_merged[7:6]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 2'd0;
      sweep_period_reg <= {`CSW_SWEEP_WIDTH{1'b0}};
      desc_mode_reg <= 1'b0;
      desc_format_reg <= {`CSW_FORMAT_WIDTH{1'b0}};
      desc_shift_reg <= {`CSW_SHIFT_WIDTH{1'b0}};
      desc_pairs_m1_reg <= 3'd0;
      desc_tag_reg <= {`CSW_TAG_WIDTH{1'b0}};
      desc_src_reg <= {`CSW_ADDR_WIDTH{1'b0}};
      desc_stride_reg <= {`CSW_STRIDE_WIDTH{1'b0}};
      desc_width_reg <= {`CSW_DIM_WIDTH{1'b0}};
      desc_height_reg <= {`CSW_DIM_WIDTH{1'b0}};
      desc_dst_reg <= {`CSW_ADDR_WIDTH{1'b0}};
      desc_bins_reg <= {`CSW_COUNT_WIDTH{1'b0}};
      desc_offset_reg <= {`CSW_OFFSET_WIDTH{1'b0}};
      desc_tiles_x_reg <= {`CSW_COUNT_WIDTH{1'b0}};
      desc_tiles_y_reg <= {`CSW_COUNT_WIDTH{1'b0}};
      desc_tile_width_reg <= {`CSW_DIM_WIDTH{1'b0}};
      desc_tile_height_reg <= {`CSW_DIM_WIDTH{1'b0}};
    end else if (write_fire) begin
      case (aw_addr_reg)
        REG_IRQ_ENABLE: irq_enable_reg <= merged_irq_enable[1:0];
        REG_SWEEP_PERIOD: sweep_period_reg <= merged_sweep[`CSW_SWEEP_WIDTH-1:0];
        REG_DESC_CTRL: begin
          desc_mode_reg <= merged_ctrl[0];
          desc_format_reg <= merged_ctrl[3:2];
          desc_shift_reg <= merged_ctrl[7:4];
          desc_pairs_m1_reg <= merged_ctrl[10:8];
          desc_tag_reg <= merged_ctrl[23:16];
        end
        REG_DESC_SRC_LO: desc_src_reg[31:0] <= merged_src_lo;
        REG_DESC_SRC_HI: desc_src_reg[39:32] <= merged_src_hi[7:0];
        REG_DESC_STRIDE: desc_stride_reg <= merged_stride[`CSW_STRIDE_WIDTH-1:0];
        REG_DESC_ROI: begin
          desc_width_reg  <= merged_roi[15:0];
          desc_height_reg <= merged_roi[31:16];
        end
        REG_DESC_DST_LO: desc_dst_reg[31:0] <= merged_dst_lo;
        REG_DESC_DST_HI: desc_dst_reg[39:32] <= merged_dst_hi[7:0];
        REG_DESC_BINS: desc_bins_reg <= merged_bins[`CSW_COUNT_WIDTH-1:0];
        REG_DESC_OFFSET: desc_offset_reg <= merged_offset[`CSW_OFFSET_WIDTH-1:0];
        REG_DESC_TILES: begin
          desc_tiles_x_reg <= merged_tiles[12:0];
          desc_tiles_y_reg <= merged_tiles[28:16];
        end
        REG_DESC_TILE_SIZE: begin
          desc_tile_width_reg  <= merged_tile_size[15:0];
          desc_tile_height_reg <= merged_tile_size[31:16];
        end
        default: begin
        end
      endcase
    end
  end

  integer pair_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (pair_index = 0; pair_index < `CSW_MAX_PAIRS; pair_index = pair_index + 1) begin
        desc_k1_reg[pair_index] <= {K_WIDTH{1'b0}};
        desc_k2_reg[pair_index] <= {K_WIDTH{1'b0}};
      end
    end else if (write_fire && write_pair) begin
      desc_k1_reg[write_pair_index] <= pair_merged[5:0];
      desc_k2_reg[write_pair_index] <= pair_merged[13:8];
    end
  end

  // WRITE RESPONSE
  always @(posedge clk) begin
    if (write_fire) begin
      bresp_reg <= write_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // DESCRIPTOR QUEUE
  // The entry under check stays in the queue until it is dispatched, so
  // DESC_COUNT and the full test include it.
  // The queue is held as two arrays, the scalar fields and the pair fields,
  // because synthesis keeps an array in flops only up to 4,096 bits.
  reg  [          DESC_K1-1:0] queue_fields_storage                         [0:QUEUE_DEPTH-1];
  reg  [QUEUE_PAIRS_WIDTH-1:0] queue_pairs_storage                          [0:QUEUE_DEPTH-1];
  reg  [QUEUE_INDEX_WIDTH-1:0] queue_head_reg;
  reg  [QUEUE_INDEX_WIDTH-1:0] queue_tail_reg;
  reg  [QUEUE_COUNT_WIDTH-1:0] queue_count_reg;
  wire                         queue_full = (queue_count_reg == QUEUE_FULL);
  wire                         push_accept = push_request && !queue_full;
  wire                         push_dropped = push_request && queue_full;
  wire                         dispatch;

  reg  [    PAIRS_K_WIDTH-1:0] shadow_k1;
  reg  [    PAIRS_K_WIDTH-1:0] shadow_k2;
  always @(*) begin
    for (pair_index = 0; pair_index < `CSW_MAX_PAIRS; pair_index = pair_index + 1) begin
      shadow_k1[pair_index*K_WIDTH+:K_WIDTH] = desc_k1_reg[pair_index];
      shadow_k2[pair_index*K_WIDTH+:K_WIDTH] = desc_k2_reg[pair_index];
    end
  end

  wire [DESC_ENTRY_WIDTH-1:0] push_entry = {
    shadow_k2,
    shadow_k1,
    desc_tile_height_reg,
    desc_tile_width_reg,
    desc_tiles_y_reg,
    desc_tiles_x_reg,
    desc_offset_reg,
    desc_bins_reg,
    desc_dst_reg,
    desc_height_reg,
    desc_width_reg,
    desc_stride_reg,
    desc_src_reg,
    desc_tag_reg,
    desc_pairs_m1_reg,
    desc_shift_reg,
    desc_format_reg,
    desc_mode_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {QUEUE_INDEX_WIDTH{1'b0}};
      queue_tail_reg  <= {QUEUE_INDEX_WIDTH{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_WIDTH{1'b0}};
    end else begin
      if (push_accept) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      if (dispatch) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (push_accept && !dispatch) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (dispatch && !push_accept) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_accept) begin
      queue_fields_storage[queue_tail_reg] <= push_entry[DESC_K1-1:0];
      queue_pairs_storage[queue_tail_reg]  <= push_entry[DESC_ENTRY_WIDTH-1:DESC_K1];
    end
  end

  // CANDIDATE
  // The head is copied into the candidate registers, checked over a few
  // cycles, and drives the job context until it is dispatched.
  reg                         candidate_valid_reg;
  reg                         check_start_reg;
  reg  [DESC_ENTRY_WIDTH-1:0] candidate_reg;
  wire                        candidate_load = !candidate_valid_reg && (queue_count_reg != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid_reg <= 1'b0;
      check_start_reg <= 1'b0;
    end else begin
      check_start_reg <= candidate_load;
      if (candidate_load) begin
        candidate_valid_reg <= 1'b1;
      end else if (dispatch) begin
        candidate_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (candidate_load) begin
      candidate_reg <= {queue_pairs_storage[queue_head_reg], queue_fields_storage[queue_head_reg]};
    end
  end

  wire candidate_mode = candidate_reg[DESC_MODE];
  wire [`CSW_FORMAT_WIDTH-1:0] candidate_format = candidate_reg[DESC_FORMAT+:`CSW_FORMAT_WIDTH];
  wire [2:0] candidate_pairs_m1 = candidate_reg[DESC_PAIRS_M1+:3];
  wire [`CSW_TAG_WIDTH-1:0] candidate_tag = candidate_reg[DESC_TAG+:`CSW_TAG_WIDTH];
  wire [`CSW_ADDR_WIDTH-1:0] candidate_src = candidate_reg[DESC_SRC+:`CSW_ADDR_WIDTH];
  wire [`CSW_STRIDE_WIDTH-1:0] candidate_stride = candidate_reg[DESC_STRIDE+:`CSW_STRIDE_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] candidate_width = candidate_reg[DESC_WIDTH_FIELD+:`CSW_DIM_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] candidate_height = candidate_reg[DESC_HEIGHT+:`CSW_DIM_WIDTH];
  wire [`CSW_ADDR_WIDTH-1:0] candidate_dst = candidate_reg[DESC_DST+:`CSW_ADDR_WIDTH];
  wire [`CSW_COUNT_WIDTH-1:0] candidate_bins = candidate_reg[DESC_BINS+:`CSW_COUNT_WIDTH];
  wire [`CSW_COUNT_WIDTH-1:0] candidate_tiles_x = candidate_reg[DESC_TILES_X+:`CSW_COUNT_WIDTH];
  wire [`CSW_COUNT_WIDTH-1:0] candidate_tiles_y = candidate_reg[DESC_TILES_Y+:`CSW_COUNT_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] candidate_tile_width = candidate_reg[DESC_TILE_WIDTH+:`CSW_DIM_WIDTH];
  wire [`CSW_DIM_WIDTH-1:0] candidate_tile_height = candidate_reg[DESC_TILE_HEIGHT+:`CSW_DIM_WIDTH];
  wire [PAIRS_K_WIDTH-1:0] candidate_k1 = candidate_reg[DESC_K1+:PAIRS_K_WIDTH];
  wire [PAIRS_K_WIDTH-1:0] candidate_k2 = candidate_reg[DESC_K2+:PAIRS_K_WIDTH];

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
      .start(check_start_reg),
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

  assign dispatch = rst_n && candidate_valid_reg && check_done && !check_start_reg && init_done &&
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
  assign job_shift = candidate_reg[DESC_SHIFT+:`CSW_SHIFT_WIDTH];
  assign job_offset = candidate_reg[DESC_OFFSET+:`CSW_OFFSET_WIDTH];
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
    7'd0, irq_reg, 3'd0, done_count, 3'd0, queue_count_reg, 5'd0, queue_full, busy, init_done
  };

  // READ DATA
  reg  [DATA_WIDTH-1:0] read_word;
  reg                   read_mapped;
  wire                  read_pair = (ar_addr_reg[WORD_ADDR_WIDTH-1:3] == REG_PAIR_PAGE);
  wire [           2:0] read_pair_index = ar_addr_reg[2:0];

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
      REG_DESC_CTRL: read_word = ctrl_word;
      REG_DESC_SRC_LO: read_word = src_lo_word;
      REG_DESC_SRC_HI: read_word = src_hi_word;
      REG_DESC_STRIDE: read_word = stride_word;
      REG_DESC_ROI: read_word = roi_word;
      REG_DESC_DST_LO: read_word = dst_lo_word;
      REG_DESC_DST_HI: read_word = dst_hi_word;
      REG_DESC_BINS: read_word = bins_word;
      REG_DESC_OFFSET: read_word = offset_word;
      REG_DESC_TILES: read_word = tiles_word;
      REG_DESC_TILE_SIZE: read_word = tile_size_word;
      REG_DESC_PUSH: read_word = {DATA_WIDTH{1'b0}};
      REG_DONE_HEAD: read_word = done_head_word;
      REG_DONE_POP: read_word = {DATA_WIDTH{1'b0}};
      default: begin
        read_mapped = read_pair;
        read_word = read_pair ? {18'd0, desc_k2_reg[read_pair_index], 2'd0,
            desc_k1_reg[read_pair_index]} : {DATA_WIDTH{1'b0}};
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
