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
  wire [DATA_WIDTH-1:0] write_pair_word = {
    18'd0, desc_k2_reg[write_pair_index], 2'd0, desc_k1_reg[write_pair_index]
  };

  // The bytes of the addressed word that the strobe leaves out keep their value.
  reg [DATA_WIDTH-1:0] write_word;
  always @(*) begin
    write_hit = 1'b1;
    case (write_addr)
      REG_DESC_CTRL: write_word = ctrl_word;
      REG_DESC_SRC_LO: write_word = src_lo_word;
      REG_DESC_SRC_HI: write_word = src_hi_word;
      REG_DESC_STRIDE: write_word = stride_word;
      REG_DESC_ROI: write_word = roi_word;
      REG_DESC_DST_LO: write_word = dst_lo_word;
      REG_DESC_DST_HI: write_word = dst_hi_word;
      REG_DESC_BINS: write_word = bins_word;
      REG_DESC_OFFSET: write_word = offset_word;
      REG_DESC_TILES: write_word = tiles_word;
      REG_DESC_TILE_SIZE: write_word = tile_size_word;
      default: begin
        write_hit  = write_pair;
        write_word = write_pair_word;
      end
    endcase
  end

  // SHADOW WRITES
  wire [DATA_WIDTH-1:0] merged;

  csw_byte_merge #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_merge (
      .old_word(write_word),
      .new_word(write_data),
      .strobe(write_strb),
      .merged_word(merged)
  );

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
          desc_mode_reg <= merged[0];
          desc_format_reg <= merged[3:2];
          desc_shift_reg <= merged[7:4];
          desc_pairs_m1_reg <= merged[10:8];
          desc_tag_reg <= merged[23:16];
        end
        REG_DESC_SRC_LO: desc_src_reg[31:0] <= merged;
        REG_DESC_SRC_HI: desc_src_reg[39:32] <= merged[7:0];
        REG_DESC_STRIDE: desc_stride_reg <= merged[`CSW_STRIDE_WIDTH-1:0];
        REG_DESC_ROI: begin
          desc_width_reg  <= merged[15:0];
          desc_height_reg <= merged[31:16];
        end
        REG_DESC_DST_LO: desc_dst_reg[31:0] <= merged;
        REG_DESC_DST_HI: desc_dst_reg[39:32] <= merged[7:0];
        REG_DESC_BINS:   desc_bins_reg <= merged[`CSW_COUNT_WIDTH-1:0];
        REG_DESC_OFFSET: desc_offset_reg <= merged[`CSW_OFFSET_WIDTH-1:0];
        REG_DESC_TILES: begin
          desc_tiles_x_reg <= merged[12:0];
          desc_tiles_y_reg <= merged[28:16];
        end
        REG_DESC_TILE_SIZE: begin
          desc_tile_width_reg  <= merged[15:0];
          desc_tile_height_reg <= merged[31:16];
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
      desc_k1_reg[write_pair_index] <= merged[5:0];
      desc_k2_reg[write_pair_index] <= merged[13:8];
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

  // The pair fields go in a second array of the queue.
  wire [DESC_ENTRY_WIDTH-1:0] head_entry;
  wire candidate_load;
  wire [DESC_ENTRY_WIDTH-1:0] candidate_reg;

  csw_desc_queue #(
      .DEPTH(DEPTH),
      .ENTRY_WIDTH(DESC_ENTRY_WIDTH),
      .LOW_WIDTH(DESC_K1)
  ) u_desc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_entry(push_entry),
      .dispatch(dispatch),
      .push_dropped(push_dropped),
      .queue_full(queue_full),
      .queue_count(queue_count),
      .head_entry(head_entry),
      .candidate_load(candidate_load),
      .candidate_valid(candidate_valid),
      .candidate_entry(candidate_reg)
  );

  wire unused_head = &{1'b0, head_entry};

  // CHECK START
  // The check starts in the cycle after the head is copied into the candidate.
  reg  check_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_start_reg <= 1'b0;
    end else begin
      check_start_reg <= candidate_load;
    end
  end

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
