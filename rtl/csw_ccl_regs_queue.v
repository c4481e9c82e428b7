// CCL descriptor shadow registers, descriptor queue and the checked candidate.
`include "csw_defs.vh"
`include "csw_ccl_defs.vh"

module csw_ccl_regs_queue #(
    parameter MAX_WIDTH  = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter DEPTH      = 8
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
    output wire                            candidate_valid,
    output wire                            candidate_bad,
    output wire                            candidate_connect8,
    output wire [   `CSW_FORMAT_WIDTH-1:0] candidate_format,
    output wire [      `CSW_TAG_WIDTH-1:0] candidate_tag,
    output wire [     `CSW_ADDR_WIDTH-1:0] candidate_src,
    output wire [   `CSW_STRIDE_WIDTH-1:0] candidate_stride,
    output wire [      `CSW_DIM_WIDTH-1:0] candidate_width,
    output wire [      `CSW_DIM_WIDTH-1:0] candidate_height,
    output wire [     `CSW_ADDR_WIDTH-1:0] candidate_dst,
    output wire [`CSW_CCL_VALUE_WIDTH-1:0] candidate_window_lo,
    output wire [`CSW_CCL_VALUE_WIDTH-1:0] candidate_window_hi,
    output wire [ `CSW_CCL_AREA_WIDTH-1:0] candidate_min_area,
    output wire [`CSW_CCL_COUNT_WIDTH-1:0] candidate_capacity
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam VALUE_WIDTH = `CSW_CCL_VALUE_WIDTH;
  localparam AREA_WIDTH = `CSW_CCL_AREA_WIDTH;
  localparam CAPACITY_WIDTH = `CSW_CCL_COUNT_WIDTH;
  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam [DIM_WIDTH:0] WIDTH_LIMIT = MAX_WIDTH;
  localparam [DIM_WIDTH:0] HEIGHT_LIMIT = MAX_HEIGHT;
  localparam RECORD_OFFSET_WIDTH = $clog2(`CSW_CCL_RECORD_BYTES);

  // REGISTER WORD ADDRESSES
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_CTRL = 10'h040;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_SRC_LO = 10'h041;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_SRC_HI = 10'h042;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_STRIDE = 10'h043;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_ROI = 10'h044;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_DST_LO = 10'h045;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_DST_HI = 10'h046;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_WINDOW = 10'h047;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_MIN_AREA = 10'h048;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_CAPACITY = 10'h049;

  // DESCRIPTOR ENTRY LAYOUT
  localparam DESC_CONNECT8 = 0;
  localparam DESC_FORMAT = DESC_CONNECT8 + 1;
  localparam DESC_TAG = DESC_FORMAT + `CSW_FORMAT_WIDTH;
  localparam DESC_SRC = DESC_TAG + `CSW_TAG_WIDTH;
  localparam DESC_STRIDE = DESC_SRC + `CSW_ADDR_WIDTH;
  localparam DESC_WIDTH_FIELD = DESC_STRIDE + `CSW_STRIDE_WIDTH;
  localparam DESC_HEIGHT = DESC_WIDTH_FIELD + DIM_WIDTH;
  localparam DESC_DST = DESC_HEIGHT + DIM_WIDTH;
  localparam DESC_WINDOW_LO = DESC_DST + `CSW_ADDR_WIDTH;
  localparam DESC_WINDOW_HI = DESC_WINDOW_LO + VALUE_WIDTH;
  localparam DESC_MIN_AREA = DESC_WINDOW_HI + VALUE_WIDTH;
  localparam DESC_CAPACITY = DESC_MIN_AREA + AREA_WIDTH;
  localparam DESC_ENTRY_WIDTH = DESC_CAPACITY + CAPACITY_WIDTH;

  // SHADOW REGISTERS
  reg desc_connect8_reg;
  reg [`CSW_FORMAT_WIDTH-1:0] desc_format_reg;
  reg [`CSW_TAG_WIDTH-1:0] desc_tag_reg;
  reg [`CSW_ADDR_WIDTH-1:0] desc_src_reg;
  reg [`CSW_STRIDE_WIDTH-1:0] desc_stride_reg;
  reg [DIM_WIDTH-1:0] desc_width_reg;
  reg [DIM_WIDTH-1:0] desc_height_reg;
  reg [`CSW_ADDR_WIDTH-1:0] desc_dst_reg;
  reg [VALUE_WIDTH-1:0] desc_window_lo_reg;
  reg [VALUE_WIDTH-1:0] desc_window_hi_reg;
  reg [AREA_WIDTH-1:0] desc_min_area_reg;
  reg [CAPACITY_WIDTH-1:0] desc_capacity_reg;

  // REGISTER WORDS
  wire [DATA_WIDTH-1:0] ctrl_word = {
    8'd0, desc_tag_reg, 12'd0, desc_format_reg, 1'b0, desc_connect8_reg
  };
  wire [DATA_WIDTH-1:0] src_lo_word = desc_src_reg[31:0];
  wire [DATA_WIDTH-1:0] src_hi_word = {24'd0, desc_src_reg[39:32]};
  wire [DATA_WIDTH-1:0] stride_word = {8'd0, desc_stride_reg};
  wire [DATA_WIDTH-1:0] roi_word = {desc_height_reg, desc_width_reg};
  wire [DATA_WIDTH-1:0] dst_lo_word = desc_dst_reg[31:0];
  wire [DATA_WIDTH-1:0] dst_hi_word = {24'd0, desc_dst_reg[39:32]};
  wire [DATA_WIDTH-1:0] window_word = {desc_window_hi_reg, desc_window_lo_reg};
  wire [DATA_WIDTH-1:0] min_area_word = {7'd0, desc_min_area_reg};
  wire [DATA_WIDTH-1:0] capacity_word = {8'd0, desc_capacity_reg};

  // WRITE DECODE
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
      REG_DESC_WINDOW: write_word = window_word;
      REG_DESC_MIN_AREA: write_word = min_area_word;
      REG_DESC_CAPACITY: write_word = capacity_word;
      default: begin
        write_hit  = 1'b0;
        write_word = {DATA_WIDTH{1'b0}};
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
      desc_connect8_reg <= 1'b0;
      desc_format_reg <= {`CSW_FORMAT_WIDTH{1'b0}};
      desc_tag_reg <= {`CSW_TAG_WIDTH{1'b0}};
      desc_src_reg <= {`CSW_ADDR_WIDTH{1'b0}};
      desc_stride_reg <= {`CSW_STRIDE_WIDTH{1'b0}};
      desc_width_reg <= {DIM_WIDTH{1'b0}};
      desc_height_reg <= {DIM_WIDTH{1'b0}};
      desc_dst_reg <= {`CSW_ADDR_WIDTH{1'b0}};
      desc_window_lo_reg <= {VALUE_WIDTH{1'b0}};
      desc_window_hi_reg <= {VALUE_WIDTH{1'b0}};
      desc_min_area_reg <= {AREA_WIDTH{1'b0}};
      desc_capacity_reg <= {CAPACITY_WIDTH{1'b0}};
    end else if (write_fire) begin
      case (write_addr)
        REG_DESC_CTRL: begin
          desc_connect8_reg <= merged[0];
          desc_format_reg <= merged[3:2];
          desc_tag_reg <= merged[23:16];
        end
        REG_DESC_SRC_LO:   desc_src_reg[31:0] <= merged;
        REG_DESC_SRC_HI:   desc_src_reg[39:32] <= merged[7:0];
        REG_DESC_STRIDE:   desc_stride_reg <= merged[`CSW_STRIDE_WIDTH-1:0];
        REG_DESC_ROI: begin
          desc_width_reg  <= merged[15:0];
          desc_height_reg <= merged[31:16];
        end
        REG_DESC_DST_LO:   desc_dst_reg[31:0] <= merged;
        REG_DESC_DST_HI:   desc_dst_reg[39:32] <= merged[7:0];
        REG_DESC_WINDOW: begin
          desc_window_lo_reg <= merged[15:0];
          desc_window_hi_reg <= merged[31:16];
        end
        REG_DESC_MIN_AREA: desc_min_area_reg <= merged[AREA_WIDTH-1:0];
        REG_DESC_CAPACITY: desc_capacity_reg <= merged[CAPACITY_WIDTH-1:0];
        default: begin
        end
      endcase
    end
  end

  // READ DATA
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
      REG_DESC_WINDOW: read_data = window_word;
      REG_DESC_MIN_AREA: read_data = min_area_word;
      REG_DESC_CAPACITY: read_data = capacity_word;
      default: begin
        read_hit  = 1'b0;
        read_data = {DATA_WIDTH{1'b0}};
      end
    endcase
  end

  // DESCRIPTOR QUEUE
  wire [DESC_ENTRY_WIDTH-1:0] push_entry = {
    desc_capacity_reg,
    desc_min_area_reg,
    desc_window_hi_reg,
    desc_window_lo_reg,
    desc_dst_reg,
    desc_height_reg,
    desc_width_reg,
    desc_stride_reg,
    desc_src_reg,
    desc_tag_reg,
    desc_format_reg,
    desc_connect8_reg
  };

  wire [DESC_ENTRY_WIDTH-1:0] head_entry;
  wire candidate_load;
  wire [DESC_ENTRY_WIDTH-1:0] candidate_reg;

  csw_desc_queue #(
      .DEPTH(DEPTH),
      .ENTRY_WIDTH(DESC_ENTRY_WIDTH)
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

  // HEAD CHECK
  wire [`CSW_FORMAT_WIDTH-1:0] head_format = head_entry[DESC_FORMAT+:`CSW_FORMAT_WIDTH];
  wire [DIM_WIDTH-1:0] head_width = head_entry[DESC_WIDTH_FIELD+:DIM_WIDTH];
  wire [DIM_WIDTH-1:0] head_height = head_entry[DESC_HEIGHT+:DIM_WIDTH];
  wire head_wide_pixel = (head_format != `CSW_FORMAT_8);
  wire head_align_bad = head_wide_pixel && (head_entry[DESC_SRC] || head_entry[DESC_STRIDE]);
  wire head_dst_bad = |head_entry[DESC_DST+:RECORD_OFFSET_WIDTH];
  wire head_size_bad = (head_width == {DIM_WIDTH{1'b0}}) || (head_height == {DIM_WIDTH{1'b0}}) ||
      ({1'b0, head_width} > WIDTH_LIMIT) || ({1'b0, head_height} > HEIGHT_LIMIT);
  wire head_bad = head_align_bad || head_dst_bad || head_size_bad;

  // CANDIDATE VERDICT
  // The verdict is registered with the head, so the candidate carries it
  // from its first cycle.
  reg candidate_bad_reg;

  always @(posedge clk) begin
    if (candidate_load) begin
      candidate_bad_reg <= head_bad;
    end
  end

  assign candidate_bad = candidate_bad_reg;
  assign candidate_connect8 = candidate_reg[DESC_CONNECT8];
  assign candidate_format = candidate_reg[DESC_FORMAT+:`CSW_FORMAT_WIDTH];
  assign candidate_tag = candidate_reg[DESC_TAG+:`CSW_TAG_WIDTH];
  assign candidate_src = candidate_reg[DESC_SRC+:`CSW_ADDR_WIDTH];
  assign candidate_stride = candidate_reg[DESC_STRIDE+:`CSW_STRIDE_WIDTH];
  assign candidate_width = candidate_reg[DESC_WIDTH_FIELD+:DIM_WIDTH];
  assign candidate_height = candidate_reg[DESC_HEIGHT+:DIM_WIDTH];
  assign candidate_dst = candidate_reg[DESC_DST+:`CSW_ADDR_WIDTH];
  assign candidate_window_lo = candidate_reg[DESC_WINDOW_LO+:VALUE_WIDTH];
  assign candidate_window_hi = candidate_reg[DESC_WINDOW_HI+:VALUE_WIDTH];
  assign candidate_min_area = candidate_reg[DESC_MIN_AREA+:AREA_WIDTH];
  assign candidate_capacity = candidate_reg[DESC_CAPACITY+:CAPACITY_WIDTH];

endmodule
