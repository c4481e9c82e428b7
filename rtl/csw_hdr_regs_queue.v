// HDR descriptor staging registers, their check, the descriptor queue and the candidate.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_regs_queue #(
    parameter MAX_WIDTH  = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter EXPOSURES  = 4,
    parameter PARAM_SETS = 4,
    parameter DEPTH      = 8
) (
    input wire clk,
    input wire rst_n,

    // STAGING WRITE
    input  wire [`CSW_AXIL_ADDR_WIDTH-3:0] write_addr,
    input  wire                            write_fire,
    input  wire [`CSW_AXIL_DATA_WIDTH-1:0] write_data,
    input  wire [                     3:0] write_strb,
    output reg                             write_hit,

    // STAGING READ
    input  wire [`CSW_AXIL_ADDR_WIDTH-3:0] read_addr,
    output reg                             read_hit,
    output reg  [`CSW_AXIL_DATA_WIDTH-1:0] read_data,

    // QUEUE
    input  wire                                push,
    input  wire                                dispatch,
    output wire                                push_dropped,
    output wire                                queue_full,
    output wire [             $clog2(DEPTH):0] queue_count,
    output wire [`CSW_HDR_SET_INDEX_WIDTH-1:0] push_set,

    // CANDIDATE
    output wire                                 candidate_valid,
    output wire                                 candidate_bad,
    output wire                                 candidate_barrier,
    output wire [           `CSW_TAG_WIDTH-1:0] candidate_tag,
    output wire [       `CSW_HDR_EXP_WIDTH-1:0] candidate_exposures,
    output wire [    `CSW_HDR_FORMAT_WIDTH-1:0] candidate_format,
    output wire                                 candidate_temporal,
    output wire                                 candidate_policy,
    output wire [ `CSW_HDR_SET_INDEX_WIDTH-1:0] candidate_set,
    output wire [           `CSW_DIM_WIDTH-1:0] candidate_width,
    output wire [           `CSW_DIM_WIDTH-1:0] candidate_height,
    output wire [EXPOSURES*`CSW_ADDR_WIDTH-1:0] candidate_exp_base,
    output wire [        `CSW_STRIDE_WIDTH-1:0] candidate_raw_stride,
    output wire [          `CSW_ADDR_WIDTH-1:0] candidate_prev_base,
    output wire [          `CSW_ADDR_WIDTH-1:0] candidate_out_base,
    output wire [        `CSW_STRIDE_WIDTH-1:0] candidate_out_stride
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam STRIDE_WIDTH = `CSW_STRIDE_WIDTH;
  localparam TAG_WIDTH = `CSW_TAG_WIDTH;
  localparam EXP_WIDTH = `CSW_HDR_EXP_WIDTH;
  localparam FORMAT_WIDTH = `CSW_HDR_FORMAT_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam HI_WIDTH = ADDR_WIDTH - DATA_WIDTH;
  localparam BASE_REGS = 4;
  localparam ALIGN_BITS = $clog2(`CSW_BURST_BOUNDARY);
  localparam WIDTH_ALIGN_BITS = 4;
  localparam [DIM_WIDTH:0] WIDTH_LIMIT = MAX_WIDTH[DIM_WIDTH:0];
  localparam [DIM_WIDTH:0] HEIGHT_LIMIT = MAX_HEIGHT[DIM_WIDTH:0];
  localparam [EXP_WIDTH:0] EXPOSURE_LIMIT = EXPOSURES[EXP_WIDTH:0];
  localparam [SET_INDEX_WIDTH:0] SET_LIMIT = PARAM_SETS[SET_INDEX_WIDTH:0];
  localparam [FORMAT_WIDTH-1:0] FORMAT_LAST = `CSW_HDR_FORMAT_16;

  // REGISTER WORD ADDRESSES
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_CTRL = 10'h040;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_SIZE = 10'h041;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_RAW_STRIDE = 10'h042;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_OUT_STRIDE = 10'h043;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_EXP_FIRST = 10'h044;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_PREV_LO = 10'h04C;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_PREV_HI = 10'h04D;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_OUT_LO = 10'h04E;
  localparam [WORD_ADDR_WIDTH-1:0] REG_DESC_OUT_HI = 10'h04F;

  // DESCRIPTOR ENTRY LAYOUT
  localparam DESC_BAD = 0;
  localparam DESC_BARRIER = DESC_BAD + 1;
  localparam DESC_TAG = DESC_BARRIER + 1;
  localparam DESC_EXPOSURES = DESC_TAG + TAG_WIDTH;
  localparam DESC_FORMAT = DESC_EXPOSURES + EXP_WIDTH;
  localparam DESC_TEMPORAL = DESC_FORMAT + FORMAT_WIDTH;
  localparam DESC_POLICY = DESC_TEMPORAL + 1;
  localparam DESC_SET = DESC_POLICY + 1;
  localparam DESC_WIDTH_FIELD = DESC_SET + SET_INDEX_WIDTH;
  localparam DESC_HEIGHT = DESC_WIDTH_FIELD + DIM_WIDTH;
  localparam DESC_RAW_STRIDE = DESC_HEIGHT + DIM_WIDTH;
  localparam DESC_OUT_STRIDE = DESC_RAW_STRIDE + STRIDE_WIDTH;
  localparam DESC_PREV = DESC_OUT_STRIDE + STRIDE_WIDTH;
  localparam DESC_OUT = DESC_PREV + ADDR_WIDTH;
  localparam DESC_EXP = DESC_OUT + ADDR_WIDTH;
  localparam DESC_ENTRY_WIDTH = DESC_EXP + EXPOSURES * ADDR_WIDTH;

  // STAGING REGISTERS
  reg [EXP_WIDTH-1:0] desc_exposures_reg;
  reg [FORMAT_WIDTH-1:0] desc_format_reg;
  reg desc_temporal_reg;
  reg desc_policy_reg;
  reg desc_barrier_reg;
  reg [SET_INDEX_WIDTH-1:0] desc_set_reg;
  reg [TAG_WIDTH-1:0] desc_tag_reg;
  reg [DIM_WIDTH-1:0] desc_width_reg;
  reg [DIM_WIDTH-1:0] desc_height_reg;
  reg [STRIDE_WIDTH-1:0] desc_raw_stride_reg;
  reg [STRIDE_WIDTH-1:0] desc_out_stride_reg;
  reg [BASE_REGS*ADDR_WIDTH-1:0] desc_exp_reg;
  reg [ADDR_WIDTH-1:0] desc_prev_reg;
  reg [ADDR_WIDTH-1:0] desc_out_reg;

  // REGISTER WORDS
  wire [DATA_WIDTH-1:0] ctrl_word = {
    8'd0,
    desc_tag_reg,
    2'd0,
    desc_set_reg,
    1'b0,
    desc_barrier_reg,
    desc_policy_reg,
    desc_temporal_reg,
    1'b0,
    desc_format_reg,
    1'b0,
    desc_exposures_reg
  };
  wire [DATA_WIDTH-1:0] size_word = {desc_height_reg, desc_width_reg};
  wire [DATA_WIDTH-1:0] raw_stride_word = {8'd0, desc_raw_stride_reg};
  wire [DATA_WIDTH-1:0] out_stride_word = {8'd0, desc_out_stride_reg};
  wire [DATA_WIDTH-1:0] prev_lo_word = desc_prev_reg[DATA_WIDTH-1:0];
  wire [DATA_WIDTH-1:0] prev_hi_word = {
    {(2 * DATA_WIDTH - ADDR_WIDTH) {1'b0}}, desc_prev_reg[ADDR_WIDTH-1:DATA_WIDTH]
  };
  wire [DATA_WIDTH-1:0] out_lo_word = desc_out_reg[DATA_WIDTH-1:0];
  wire [DATA_WIDTH-1:0] out_hi_word = {
    {(2 * DATA_WIDTH - ADDR_WIDTH) {1'b0}}, desc_out_reg[ADDR_WIDTH-1:DATA_WIDTH]
  };

  // Exposure base words: LO at even offsets from the first, HI at odd ones
  wire [WORD_ADDR_WIDTH-1:0] exp_write_offset = write_addr - REG_DESC_EXP_FIRST;
  wire [WORD_ADDR_WIDTH-1:0] exp_read_offset = read_addr - REG_DESC_EXP_FIRST;
  wire exp_write_hit = (exp_write_offset[WORD_ADDR_WIDTH-1:3] == {(WORD_ADDR_WIDTH - 3) {1'b0}});
  wire exp_read_hit = (exp_read_offset[WORD_ADDR_WIDTH-1:3] == {(WORD_ADDR_WIDTH - 3) {1'b0}});
  wire [1:0] exp_write_index = exp_write_offset[2:1];
  wire [1:0] exp_read_index = exp_read_offset[2:1];
  wire exp_write_high = exp_write_offset[0];
  wire exp_read_high = exp_read_offset[0];
  wire [ADDR_WIDTH-1:0] exp_write_base = desc_exp_reg[exp_write_index*ADDR_WIDTH+:ADDR_WIDTH];
  wire [ADDR_WIDTH-1:0] exp_read_base = desc_exp_reg[exp_read_index*ADDR_WIDTH+:ADDR_WIDTH];
  wire [DATA_WIDTH-1:0] exp_write_word = exp_write_high ?
      {{(2 * DATA_WIDTH - ADDR_WIDTH) {1'b0}}, exp_write_base[ADDR_WIDTH-1:DATA_WIDTH]} :
      exp_write_base[DATA_WIDTH-1:0];
  wire [DATA_WIDTH-1:0] exp_read_word = exp_read_high ?
      {{(2 * DATA_WIDTH - ADDR_WIDTH) {1'b0}}, exp_read_base[ADDR_WIDTH-1:DATA_WIDTH]} :
      exp_read_base[DATA_WIDTH-1:0];

  // WRITE DECODE
  // The bytes of the addressed word that the strobe leaves out keep their value.
  reg [DATA_WIDTH-1:0] write_word;
  always @(*) begin
    write_hit = 1'b1;
    case (write_addr)
      REG_DESC_CTRL: write_word = ctrl_word;
      REG_DESC_SIZE: write_word = size_word;
      REG_DESC_RAW_STRIDE: write_word = raw_stride_word;
      REG_DESC_OUT_STRIDE: write_word = out_stride_word;
      REG_DESC_PREV_LO: write_word = prev_lo_word;
      REG_DESC_PREV_HI: write_word = prev_hi_word;
      REG_DESC_OUT_LO: write_word = out_lo_word;
      REG_DESC_OUT_HI: write_word = out_hi_word;
      default: begin
        write_hit  = exp_write_hit;
        write_word = exp_write_word;
      end
    endcase
  end

  // STAGING WRITES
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
      desc_exposures_reg <= {EXP_WIDTH{1'b0}};
      desc_format_reg <= {FORMAT_WIDTH{1'b0}};
      desc_temporal_reg <= 1'b0;
      desc_policy_reg <= 1'b0;
      desc_barrier_reg <= 1'b0;
      desc_set_reg <= {SET_INDEX_WIDTH{1'b0}};
      desc_tag_reg <= {TAG_WIDTH{1'b0}};
      desc_width_reg <= {DIM_WIDTH{1'b0}};
      desc_height_reg <= {DIM_WIDTH{1'b0}};
      desc_raw_stride_reg <= {STRIDE_WIDTH{1'b0}};
      desc_out_stride_reg <= {STRIDE_WIDTH{1'b0}};
      desc_exp_reg <= {(BASE_REGS * ADDR_WIDTH) {1'b0}};
      desc_prev_reg <= {ADDR_WIDTH{1'b0}};
      desc_out_reg <= {ADDR_WIDTH{1'b0}};
    end else if (write_fire) begin
      case (write_addr)
        REG_DESC_CTRL: begin
          desc_exposures_reg <= merged[2:0];
          desc_format_reg <= merged[6:4];
          desc_temporal_reg <= merged[8];
          desc_policy_reg <= merged[9];
          desc_barrier_reg <= merged[10];
          desc_set_reg <= merged[13:12];
          desc_tag_reg <= merged[23:16];
        end
        REG_DESC_SIZE: begin
          desc_width_reg  <= merged[15:0];
          desc_height_reg <= merged[31:16];
        end
        REG_DESC_RAW_STRIDE: desc_raw_stride_reg <= merged[STRIDE_WIDTH-1:0];
        REG_DESC_OUT_STRIDE: desc_out_stride_reg <= merged[STRIDE_WIDTH-1:0];
        REG_DESC_PREV_LO: desc_prev_reg[DATA_WIDTH-1:0] <= merged;
        REG_DESC_PREV_HI: desc_prev_reg[ADDR_WIDTH-1:DATA_WIDTH] <= merged[HI_WIDTH-1:0];
        REG_DESC_OUT_LO: desc_out_reg[DATA_WIDTH-1:0] <= merged;
        REG_DESC_OUT_HI: desc_out_reg[ADDR_WIDTH-1:DATA_WIDTH] <= merged[HI_WIDTH-1:0];
        default: begin
          if (exp_write_hit && exp_write_high) begin
            desc_exp_reg[exp_write_index*ADDR_WIDTH+DATA_WIDTH+:HI_WIDTH] <= merged[HI_WIDTH-1:0];
          end else if (exp_write_hit) begin
            desc_exp_reg[exp_write_index*ADDR_WIDTH+:DATA_WIDTH] <= merged;
          end
        end
      endcase
    end
  end

  // READ DATA
  always @(*) begin
    read_hit = 1'b1;
    case (read_addr)
      REG_DESC_CTRL: read_data = ctrl_word;
      REG_DESC_SIZE: read_data = size_word;
      REG_DESC_RAW_STRIDE: read_data = raw_stride_word;
      REG_DESC_OUT_STRIDE: read_data = out_stride_word;
      REG_DESC_PREV_LO: read_data = prev_lo_word;
      REG_DESC_PREV_HI: read_data = prev_hi_word;
      REG_DESC_OUT_LO: read_data = out_lo_word;
      REG_DESC_OUT_HI: read_data = out_hi_word;
      default: begin
        read_hit  = exp_read_hit;
        read_data = exp_read_hit ? exp_read_word : {DATA_WIDTH{1'b0}};
      end
    endcase
  end

  // STAGING CHECK
  // The staging registers cannot change in the cycle of a push, so the
  // verdict is formed from them and queued with the descriptor, which keeps
  // the stride compares off the dispatch path.
  wire [EXPOSURES-1:0] exp_misaligned;
  genvar base_index;
  generate
    for (base_index = 0; base_index < EXPOSURES; base_index = base_index + 1) begin : g_exp_check
      localparam [EXP_WIDTH-1:0] BASE_INDEX = base_index;
      assign exp_misaligned[base_index] = (desc_exposures_reg > BASE_INDEX) &&
          (desc_exp_reg[base_index*ADDR_WIDTH+:ALIGN_BITS] != {ALIGN_BITS{1'b0}});
    end
  endgenerate
  wire exp_align_bad = |exp_misaligned;

  wire exposures_bad = (desc_exposures_reg == {EXP_WIDTH{1'b0}}) ||
      ({1'b0, desc_exposures_reg} > EXPOSURE_LIMIT);
  wire format_bad = (desc_format_reg > FORMAT_LAST);
  wire set_bad = ({1'b0, desc_set_reg} >= SET_LIMIT);
  wire width_bad = (desc_width_reg == {DIM_WIDTH{1'b0}}) ||
      ({1'b0, desc_width_reg} > WIDTH_LIMIT) ||
      (desc_width_reg[WIDTH_ALIGN_BITS-1:0] != {WIDTH_ALIGN_BITS{1'b0}});
  wire height_bad = (desc_height_reg == {DIM_WIDTH{1'b0}}) ||
      ({1'b0, desc_height_reg} > HEIGHT_LIMIT);
  wire align_bad = exp_align_bad ||
      (desc_raw_stride_reg[ALIGN_BITS-1:0] != {ALIGN_BITS{1'b0}}) ||
      (desc_out_stride_reg[ALIGN_BITS-1:0] != {ALIGN_BITS{1'b0}}) ||
      (desc_out_reg[ALIGN_BITS-1:0] != {ALIGN_BITS{1'b0}}) ||
      (desc_temporal_reg && (desc_prev_reg[ALIGN_BITS-1:0] != {ALIGN_BITS{1'b0}}));
  wire stride_bad = (desc_raw_stride_reg < {7'd0, desc_width_reg, 1'b0}) ||
      (desc_out_stride_reg < {6'd0, desc_width_reg, 2'b00});
  wire desc_bad = exposures_bad || format_bad || set_bad || width_bad || height_bad ||
      align_bad || stride_bad;

  // DESCRIPTOR QUEUE
  wire [DESC_ENTRY_WIDTH-1:0] push_entry = {
    desc_exp_reg[EXPOSURES*ADDR_WIDTH-1:0],
    desc_out_reg,
    desc_prev_reg,
    desc_out_stride_reg,
    desc_raw_stride_reg,
    desc_height_reg,
    desc_width_reg,
    desc_set_reg,
    desc_policy_reg,
    desc_temporal_reg,
    desc_format_reg,
    desc_exposures_reg,
    desc_tag_reg,
    desc_barrier_reg,
    desc_bad
  };

  wire [DESC_ENTRY_WIDTH-1:0] head_entry;
  wire candidate_load;
  wire [DESC_ENTRY_WIDTH-1:0] candidate_reg;
  wire unused_queue_outputs = &{1'b0, head_entry, candidate_load};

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

  assign push_set = desc_set_reg;

  // CANDIDATE
  assign candidate_bad = candidate_reg[DESC_BAD];
  assign candidate_barrier = candidate_reg[DESC_BARRIER];
  assign candidate_tag = candidate_reg[DESC_TAG+:TAG_WIDTH];
  assign candidate_exposures = candidate_reg[DESC_EXPOSURES+:EXP_WIDTH];
  assign candidate_format = candidate_reg[DESC_FORMAT+:FORMAT_WIDTH];
  assign candidate_temporal = candidate_reg[DESC_TEMPORAL];
  assign candidate_policy = candidate_reg[DESC_POLICY];
  assign candidate_set = candidate_reg[DESC_SET+:SET_INDEX_WIDTH];
  assign candidate_width = candidate_reg[DESC_WIDTH_FIELD+:DIM_WIDTH];
  assign candidate_height = candidate_reg[DESC_HEIGHT+:DIM_WIDTH];
  assign candidate_raw_stride = candidate_reg[DESC_RAW_STRIDE+:STRIDE_WIDTH];
  assign candidate_out_stride = candidate_reg[DESC_OUT_STRIDE+:STRIDE_WIDTH];
  assign candidate_prev_base = candidate_reg[DESC_PREV+:ADDR_WIDTH];
  assign candidate_out_base = candidate_reg[DESC_OUT+:ADDR_WIDTH];
  assign candidate_exp_base = candidate_reg[DESC_EXP+:EXPOSURES*ADDR_WIDTH];

endmodule
