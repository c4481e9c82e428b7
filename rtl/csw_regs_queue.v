// Descriptor shadow registers, descriptor queue and the candidate under check.
`include "csw_defs.vh"

module csw_regs_queue #(
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // SHADOW WRITE
    input  wire                            write_fire,
    input  wire [`CSW_AXIL_ADDR_WIDTH-3:0] write_addr,
    input  wire [`CSW_AXIL_DATA_WIDTH-1:0] write_data,
    input  wire [                     3:0] write_strb,
    output reg                             write_hit,

    // SHADOW READ
    input  wire [`CSW_AXIL_ADDR_WIDTH-3:0] read_addr,
    output reg                             read_hit,
    output reg  [`CSW_AXIL_DATA_WIDTH-1:0] read_data,

    // QUEUE
    input  wire                   push,
    input  wire                   dispatch,
    output wire                   push_dropped,
    output wire                   queue_full,
    output wire [$clog2(DEPTH):0] queue_count,

    // CANDIDATE
    output wire                                   candidate_valid,
    output wire                                   check_start,
    output wire                                   candidate_mode,
    output wire [          `CSW_FORMAT_WIDTH-1:0] candidate_format,
    output wire [           `CSW_SHIFT_WIDTH-1:0] candidate_shift,
    output wire [                            2:0] candidate_pairs_m1,
    output wire [             `CSW_TAG_WIDTH-1:0] candidate_tag,
    output wire [            `CSW_ADDR_WIDTH-1:0] candidate_src,
    output wire [          `CSW_STRIDE_WIDTH-1:0] candidate_stride,
    output wire [             `CSW_DIM_WIDTH-1:0] candidate_width,
    output wire [             `CSW_DIM_WIDTH-1:0] candidate_height,
    output wire [            `CSW_ADDR_WIDTH-1:0] candidate_dst,
    output wire [           `CSW_COUNT_WIDTH-1:0] candidate_bins,
    output wire [          `CSW_OFFSET_WIDTH-1:0] candidate_offset,
    output wire [           `CSW_COUNT_WIDTH-1:0] candidate_tiles_x,
    output wire [           `CSW_COUNT_WIDTH-1:0] candidate_tiles_y,
    output wire [             `CSW_DIM_WIDTH-1:0] candidate_tile_width,
    output wire [             `CSW_DIM_WIDTH-1:0] candidate_tile_height,
    output wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] candidate_k1,
    output wire [`CSW_MAX_PAIRS*`CSW_K_WIDTH-1:0] candidate_k2
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam INDEX_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = INDEX_WIDTH + 1;
  localparam [COUNT_WIDTH-1:0] FULL = DEPTH;
  localparam K_WIDTH = `CSW_K_WIDTH;
  localparam PAIRS_K_WIDTH = `CSW_MAX_PAIRS * `CSW_K_WIDTH;

  // REGISTER WORD ADDRESSES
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

  // SHADOW REGISTERS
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

  // WRITE DECODE
  wire write_pair = (write_addr[WORD_ADDR_WIDTH-1:3] == REG_PAIR_PAGE);
  wire [2:0] write_pair_index = write_addr[2:0];
  wire [DATA_WIDTH-1:0] pair_merged = merge_bytes(
      {
        18'd0, desc_k2_reg[write_pair_index], 2'd0, desc_k1_reg[write_pair_index]
      },
      write_data,
      write_strb
  );

  always @(*) begin
    case (write_addr)
      REG_DESC_CTRL, REG_DESC_SRC_LO, REG_DESC_SRC_HI, REG_DESC_STRIDE, REG_DESC_ROI,
      REG_DESC_DST_LO, REG_DESC_DST_HI, REG_DESC_BINS, REG_DESC_OFFSET, REG_DESC_TILES,
      REG_DESC_TILE_SIZE:
      write_hit = 1'b1;
      default: write_hit = write_pair;
    endcase
  end

  // SHADOW WRITES
  wire [DATA_WIDTH-1:0] merged_ctrl = merge_bytes(ctrl_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_src_lo = merge_bytes(src_lo_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_src_hi = merge_bytes(src_hi_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_stride = merge_bytes(stride_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_roi = merge_bytes(roi_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_dst_lo = merge_bytes(dst_lo_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_dst_hi = merge_bytes(dst_hi_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_bins = merge_bytes(bins_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_offset = merge_bytes(offset_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_tiles = merge_bytes(tiles_word, write_data, write_strb);
  wire [DATA_WIDTH-1:0] merged_tile_size = merge_bytes(tile_size_word, write_data, write_strb);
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
    pair_merged[31:14],
    pair_merged[7:6]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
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
      case (write_addr)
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
        REG_DESC_BINS:   desc_bins_reg <= merged_bins[`CSW_COUNT_WIDTH-1:0];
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

  // READ DATA
  wire read_pair = (read_addr[WORD_ADDR_WIDTH-1:3] == REG_PAIR_PAGE);
  wire [2:0] read_pair_index = read_addr[2:0];

  always @(*) begin
    read_hit = 1'b1;
    case (read_addr)
      REG_DESC_CTRL: read_data = ctrl_word;
      REG_DESC_SRC_LO: read_data = src_lo_word;
      REG_DESC_SRC_HI: read_data = src_hi_word;
      REG_DESC_STRIDE: read_data = stride_word;
      REG_DESC_ROI: read_data = roi_word;
      REG_DESC_DST_LO: read_data = dst_lo_word;
      REG_DESC_DST_HI: read_data = dst_hi_word;
      REG_DESC_BINS: read_data = bins_word;
      REG_DESC_OFFSET: read_data = offset_word;
      REG_DESC_TILES: read_data = tiles_word;
      REG_DESC_TILE_SIZE: read_data = tile_size_word;
      default: begin
        read_hit = read_pair;
        read_data = read_pair ? {18'd0, desc_k2_reg[read_pair_index], 2'd0,
            desc_k1_reg[read_pair_index]} : {DATA_WIDTH{1'b0}};
      end
    endcase
  end

  // DESCRIPTOR QUEUE
  // The entry under check stays in the queue until it is dispatched, so
  // DESC_COUNT and the full test include it.
  // The queue is held as two arrays, the scalar fields and the pair fields,
  // because synthesis keeps an array in flops only up to 4,096 bits.
  reg  [          DESC_K1-1:0] queue_fields_storage              [0:DEPTH-1];
  reg  [QUEUE_PAIRS_WIDTH-1:0] queue_pairs_storage               [0:DEPTH-1];
  reg  [      INDEX_WIDTH-1:0] queue_head_reg;
  reg  [      INDEX_WIDTH-1:0] queue_tail_reg;
  reg  [      COUNT_WIDTH-1:0] queue_count_reg;
  wire                         push_accept = push && !queue_full;

  assign queue_full   = (queue_count_reg == FULL);
  assign push_dropped = push && queue_full;
  assign queue_count  = queue_count_reg;

  reg [PAIRS_K_WIDTH-1:0] shadow_k1;
  reg [PAIRS_K_WIDTH-1:0] shadow_k2;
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
      queue_head_reg  <= {INDEX_WIDTH{1'b0}};
      queue_tail_reg  <= {INDEX_WIDTH{1'b0}};
      queue_count_reg <= {COUNT_WIDTH{1'b0}};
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

  assign candidate_valid = candidate_valid_reg;
  assign check_start = check_start_reg;
  assign candidate_mode = candidate_reg[DESC_MODE];
  assign candidate_format = candidate_reg[DESC_FORMAT+:`CSW_FORMAT_WIDTH];
  assign candidate_shift = candidate_reg[DESC_SHIFT+:`CSW_SHIFT_WIDTH];
  assign candidate_pairs_m1 = candidate_reg[DESC_PAIRS_M1+:3];
  assign candidate_tag = candidate_reg[DESC_TAG+:`CSW_TAG_WIDTH];
  assign candidate_src = candidate_reg[DESC_SRC+:`CSW_ADDR_WIDTH];
  assign candidate_stride = candidate_reg[DESC_STRIDE+:`CSW_STRIDE_WIDTH];
  assign candidate_width = candidate_reg[DESC_WIDTH_FIELD+:`CSW_DIM_WIDTH];
  assign candidate_height = candidate_reg[DESC_HEIGHT+:`CSW_DIM_WIDTH];
  assign candidate_dst = candidate_reg[DESC_DST+:`CSW_ADDR_WIDTH];
  assign candidate_bins = candidate_reg[DESC_BINS+:`CSW_COUNT_WIDTH];
  assign candidate_offset = candidate_reg[DESC_OFFSET+:`CSW_OFFSET_WIDTH];
  assign candidate_tiles_x = candidate_reg[DESC_TILES_X+:`CSW_COUNT_WIDTH];
  assign candidate_tiles_y = candidate_reg[DESC_TILES_Y+:`CSW_COUNT_WIDTH];
  assign candidate_tile_width = candidate_reg[DESC_TILE_WIDTH+:`CSW_DIM_WIDTH];
  assign candidate_tile_height = candidate_reg[DESC_TILE_HEIGHT+:`CSW_DIM_WIDTH];
  assign candidate_k1 = candidate_reg[DESC_K1+:PAIRS_K_WIDTH];
  assign candidate_k2 = candidate_reg[DESC_K2+:PAIRS_K_WIDTH];

endmodule
