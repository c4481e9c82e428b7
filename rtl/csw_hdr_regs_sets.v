// HDR parameter set registers and their lock counts.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_regs_sets #(
    parameter PARAM_SETS = 4,
    parameter LOCK_WIDTH = 5
) (
    input wire clk,
    input wire rst_n,

    // SET WRITE
    input  wire                            write_fire,
    input  wire [`CSW_AXIL_ADDR_WIDTH-3:0] write_addr,
    input  wire [`CSW_AXIL_DATA_WIDTH-1:0] write_data,
    input  wire [                     3:0] write_strb,
    output wire                            write_hit,
    output wire                            write_locked,

    // SET READ
    input  wire [`CSW_AXIL_ADDR_WIDTH-3:0] read_addr,
    output wire                            read_hit,
    output wire [`CSW_AXIL_DATA_WIDTH-1:0] read_data,

    // LOCKS
    input  wire                                raise,
    input  wire [`CSW_HDR_SET_INDEX_WIDTH-1:0] raise_set,
    input  wire                                lower,
    input  wire [`CSW_HDR_SET_INDEX_WIDTH-1:0] lower_set,
    output wire [   PARAM_SETS*LOCK_WIDTH-1:0] lock_counts,
    output wire [              PARAM_SETS-1:0] set_locked,

    output wire [PARAM_SETS*`CSW_HDR_SET_WIDTH-1:0] param_sets
);

  localparam DATA_WIDTH = `CSW_AXIL_DATA_WIDTH;
  localparam WORD_ADDR_WIDTH = `CSW_AXIL_ADDR_WIDTH - 2;
  localparam SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam WORDS = 32;
  localparam WORD_INDEX_WIDTH = 5;

  // FIELD WIDTHS
  localparam GAIN_WIDTH = `CSW_HDR_GAIN_WIDTH;
  localparam BLACK_WIDTH = `CSW_HDR_BLACK_WIDTH;
  localparam KNEE_WIDTH = `CSW_HDR_KNEE_WIDTH;
  localparam SLOPE_WIDTH = `CSW_HDR_SLOPE_WIDTH;
  localparam BASE_WIDTH = `CSW_HDR_BASE_WIDTH;
  localparam SHIFT_WIDTH = `CSW_HDR_SHIFT_WIDTH;
  localparam SAT_WIDTH = `CSW_HDR_SAT_WIDTH;
  localparam MSHIFT_WIDTH = `CSW_HDR_MSHIFT_WIDTH;
  localparam BLEND_WIDTH = `CSW_HDR_BLEND_WIDTH;
  localparam [BLEND_WIDTH-1:0] BLEND_MAX = `CSW_HDR_ALPHA_ONE;

  // WORDS OF A SET WINDOW
  localparam GAINS = 4;
  localparam BLACK_WORDS = 8;
  localparam PAIRS = 3;
  localparam MSHIFT_WORDS = 3;
  localparam BLEND_WORDS = 8;
  localparam WORD_GAIN = 0;
  localparam WORD_BLACK = 4;
  localparam WORD_KNEE = 12;
  localparam WORD_GHOST = 15;
  localparam WORD_SAT = 18;
  localparam WORD_TEMPORAL = 19;
  localparam WORD_MSHIFT = 20;
  localparam WORD_UNMAPPED = 23;
  localparam WORD_BLEND = 24;

  // Upper fields of the packed words
  localparam FIELD_SLOPE = 16;
  localparam FIELD_SHIFT = 24;
  localparam FIELD_BLEND_HIGH = 16;

  // ADDRESS DECODE
  // The windows fill word addresses 0x100 to 0x17F, one every 32 words.
  localparam [2:0] WINDOWS_CODE = 3'b010;
  wire write_in_windows = (write_addr[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-3] == WINDOWS_CODE);
  wire [INDEX_WIDTH-1:0] write_set = write_addr[WORD_INDEX_WIDTH+:INDEX_WIDTH];
  wire [WORD_INDEX_WIDTH-1:0] write_word = write_addr[WORD_INDEX_WIDTH-1:0];
  wire read_in_windows = (read_addr[WORD_ADDR_WIDTH-1:WORD_ADDR_WIDTH-3] == WINDOWS_CODE);
  wire [INDEX_WIDTH-1:0] read_set = read_addr[WORD_INDEX_WIDTH+:INDEX_WIDTH];
  wire [WORD_INDEX_WIDTH-1:0] read_word = read_addr[WORD_INDEX_WIDTH-1:0];

  localparam [INDEX_WIDTH:0] SET_LIMIT = PARAM_SETS[INDEX_WIDTH:0];
  wire write_set_present = ({1'b0, write_set} < SET_LIMIT);
  wire read_set_present = ({1'b0, read_set} < SET_LIMIT);

  assign write_hit = write_in_windows && write_set_present && (write_word != WORD_UNMAPPED);
  assign read_hit  = read_in_windows && read_set_present && (read_word != WORD_UNMAPPED);

  // A write is judged against the count before its edge, so a retirement in
  // the same cycle still refuses it.
  wire [PARAM_SETS-1:0] write_set_locked;
  assign write_locked = write_hit && (write_set_locked != {PARAM_SETS{1'b0}});

  wire set_update = write_fire && write_hit && !write_locked;
  wire [WORDS-1:0] word_select = {{(WORDS - 1) {1'b0}}, set_update} << write_word;

  // WORD VIEWS
  wire [PARAM_SETS*WORDS*DATA_WIDTH-1:0] set_words;

  // WRITE MERGE
  // Only the addressed bytes change, and a blend entry above 256 is stored
  // as 256.
  wire [DATA_WIDTH-1:0] old_word = set_words[{write_set, write_word}*DATA_WIDTH+:DATA_WIDTH];
  wire [DATA_WIDTH-1:0] merged;

  csw_byte_merge #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_merge (
      .old_word(old_word),
      .new_word(write_data),
      .strobe(write_strb),
      .merged_word(merged)
  );

  wire [BLEND_WIDTH-1:0] blend_low = (merged[BLEND_WIDTH-1:0] > BLEND_MAX) ? BLEND_MAX :
      merged[BLEND_WIDTH-1:0];
  wire [BLEND_WIDTH-1:0] blend_high_raw = merged[FIELD_BLEND_HIGH+:BLEND_WIDTH];
  wire [BLEND_WIDTH-1:0] blend_high = (blend_high_raw > BLEND_MAX) ? BLEND_MAX : blend_high_raw;

  // SETS
  genvar set_index;
  genvar entry;
  generate
    for (set_index = 0; set_index < PARAM_SETS; set_index = set_index + 1) begin : g_set
      localparam [INDEX_WIDTH-1:0] SET_CODE = set_index;
      localparam FIRST_WORD = set_index * WORDS;
      reg [SET_WIDTH-1:0] set_reg;
      wire [WORDS-1:0] select = (write_set == SET_CODE) ? word_select : {WORDS{1'b0}};
      integer index;

      // Field updates
      always @(posedge clk) begin
        if (!rst_n) begin
          set_reg <= {SET_WIDTH{1'b0}};
        end else begin
          for (index = 0; index < GAINS; index = index + 1) begin
            if (select[WORD_GAIN+index]) begin
              set_reg[`CSW_HDR_SET_GAIN+index*GAIN_WIDTH+:GAIN_WIDTH] <= merged[GAIN_WIDTH-1:0];
            end
          end
          for (index = 0; index < BLACK_WORDS; index = index + 1) begin
            if (select[WORD_BLACK+index]) begin
              set_reg[`CSW_HDR_SET_BLACK+index*2*BLACK_WIDTH+:2*BLACK_WIDTH] <= merged;
            end
          end
          for (index = 0; index < PAIRS; index = index + 1) begin
            if (select[WORD_KNEE+index]) begin
              set_reg[`CSW_HDR_SET_KNEE+index*KNEE_WIDTH+:KNEE_WIDTH] <= merged[KNEE_WIDTH-1:0];
              set_reg[`CSW_HDR_SET_SLOPE+index*SLOPE_WIDTH+:SLOPE_WIDTH] <=
                  merged[FIELD_SLOPE+:SLOPE_WIDTH];
            end
            if (select[WORD_GHOST+index]) begin
              set_reg[`CSW_HDR_SET_BASE+index*BASE_WIDTH+:BASE_WIDTH] <= merged[BASE_WIDTH-1:0];
              set_reg[`CSW_HDR_SET_SHIFT+index*SHIFT_WIDTH+:SHIFT_WIDTH] <=
                  merged[FIELD_SHIFT+:SHIFT_WIDTH];
            end
          end
          if (select[WORD_SAT]) begin
            set_reg[`CSW_HDR_SET_SAT+:SAT_WIDTH] <= merged[SAT_WIDTH-1:0];
          end
          if (select[WORD_TEMPORAL]) begin
            set_reg[`CSW_HDR_SET_DIFF_SHIFT+:SHIFT_WIDTH] <= merged[SHIFT_WIDTH-1:0];
          end
          for (index = 0; index < MSHIFT_WORDS; index = index + 1) begin
            if (select[WORD_MSHIFT+index]) begin
              set_reg[`CSW_HDR_SET_MSHIFT+index*8*MSHIFT_WIDTH+:8*MSHIFT_WIDTH] <= merged;
            end
          end
          for (index = 0; index < BLEND_WORDS; index = index + 1) begin
            if (select[WORD_BLEND+index]) begin
              set_reg[`CSW_HDR_SET_BLEND+index*2*BLEND_WIDTH+:2*BLEND_WIDTH] <= {
                blend_high, blend_low
              };
            end
          end
        end
      end

      assign param_sets[set_index*SET_WIDTH+:SET_WIDTH] = set_reg;

      // Register words
      for (entry = 0; entry < GAINS; entry = entry + 1) begin : g_gain
        assign set_words[(FIRST_WORD+WORD_GAIN+entry)*DATA_WIDTH+:DATA_WIDTH] = {
          {(DATA_WIDTH - GAIN_WIDTH) {1'b0}},
          set_reg[`CSW_HDR_SET_GAIN+entry*GAIN_WIDTH+:GAIN_WIDTH]
        };
      end
      for (entry = 0; entry < BLACK_WORDS; entry = entry + 1) begin : g_black
        assign set_words[(FIRST_WORD+WORD_BLACK+entry)*DATA_WIDTH+:DATA_WIDTH] =
            set_reg[`CSW_HDR_SET_BLACK+entry*2*BLACK_WIDTH+:2*BLACK_WIDTH];
      end
      for (entry = 0; entry < PAIRS; entry = entry + 1) begin : g_pair
        assign set_words[(FIRST_WORD+WORD_KNEE+entry)*DATA_WIDTH+:DATA_WIDTH] = {
          set_reg[`CSW_HDR_SET_SLOPE+entry*SLOPE_WIDTH+:SLOPE_WIDTH],
          set_reg[`CSW_HDR_SET_KNEE+entry*KNEE_WIDTH+:KNEE_WIDTH]
        };
        assign set_words[(FIRST_WORD+WORD_GHOST+entry)*DATA_WIDTH+:DATA_WIDTH] = {
          {(DATA_WIDTH - BASE_WIDTH - SHIFT_WIDTH) {1'b0}},
          set_reg[`CSW_HDR_SET_SHIFT+entry*SHIFT_WIDTH+:SHIFT_WIDTH],
          set_reg[`CSW_HDR_SET_BASE+entry*BASE_WIDTH+:BASE_WIDTH]
        };
      end
      assign set_words[(FIRST_WORD+WORD_SAT)*DATA_WIDTH+:DATA_WIDTH] = {
        {(DATA_WIDTH - SAT_WIDTH) {1'b0}}, set_reg[`CSW_HDR_SET_SAT+:SAT_WIDTH]
      };
      assign set_words[(FIRST_WORD+WORD_TEMPORAL)*DATA_WIDTH+:DATA_WIDTH] = {
        {(DATA_WIDTH - SHIFT_WIDTH) {1'b0}}, set_reg[`CSW_HDR_SET_DIFF_SHIFT+:SHIFT_WIDTH]
      };
      for (entry = 0; entry < MSHIFT_WORDS; entry = entry + 1) begin : g_mshift
        assign set_words[(FIRST_WORD+WORD_MSHIFT+entry)*DATA_WIDTH+:DATA_WIDTH] =
            set_reg[`CSW_HDR_SET_MSHIFT+entry*8*MSHIFT_WIDTH+:8*MSHIFT_WIDTH];
      end
      assign set_words[(FIRST_WORD+WORD_UNMAPPED)*DATA_WIDTH+:DATA_WIDTH] = {DATA_WIDTH{1'b0}};
      for (entry = 0; entry < BLEND_WORDS; entry = entry + 1) begin : g_blend
        assign set_words[(FIRST_WORD+WORD_BLEND+entry)*DATA_WIDTH+:DATA_WIDTH] = {
          {(FIELD_BLEND_HIGH - BLEND_WIDTH) {1'b0}},
          set_reg[`CSW_HDR_SET_BLEND+(2*entry+1)*BLEND_WIDTH+:BLEND_WIDTH],
          {(FIELD_BLEND_HIGH - BLEND_WIDTH) {1'b0}},
          set_reg[`CSW_HDR_SET_BLEND+2*entry*BLEND_WIDTH+:BLEND_WIDTH]
        };
      end

      // Lock count
      // At most eight queued and eight dispatched jobs name a set, so the
      // count never passes 16.
      reg [LOCK_WIDTH-1:0] lock_count_reg;
      wire raise_here = raise && (raise_set == SET_CODE);
      wire lower_here = lower && (lower_set == SET_CODE);

      always @(posedge clk) begin
        if (!rst_n) begin
          lock_count_reg <= {LOCK_WIDTH{1'b0}};
        end else if (raise_here && !lower_here) begin
          lock_count_reg <= lock_count_reg + 1'b1;
        end else if (lower_here && !raise_here) begin
          lock_count_reg <= lock_count_reg - 1'b1;
        end
      end

      assign lock_counts[set_index*LOCK_WIDTH+:LOCK_WIDTH] = lock_count_reg;
      assign set_locked[set_index] = (lock_count_reg != {LOCK_WIDTH{1'b0}});
      assign write_set_locked[set_index] = set_locked[set_index] && (write_set == SET_CODE);
    end
  endgenerate

  // READ DATA
  assign read_data = read_hit ? set_words[{read_set, read_word}*DATA_WIDTH+:DATA_WIDTH] :
      {DATA_WIDTH{1'b0}};

endmodule
