// One bank of the shared bins: two bin sets with a forwarding read-modify-write pipeline.
`include "csw_defs.vh"

module csw_bins_bank #(
    parameter BANK_BINS = 256,
    parameter WEIGHT_WIDTH = 32,
    parameter BIN_WIDTH = `CSW_BIN_WIDTH
) (
    input wire clk,
    input wire rst_n,

    // INIT CLEAR
    input wire                         init_clear,
    input wire [$clog2(BANK_BINS)-1:0] init_addr,

    // ACCUMULATE
    input wire                         in_valid,
    input wire                         in_marker,
    input wire                         in_read_error,
    input wire                         in_set,
    input wire [$clog2(BANK_BINS)-1:0] in_addr,
    input wire [     WEIGHT_WIDTH-1:0] in_weight,

    // READOUT WITH CLEAR
    input  wire                         readout_valid,
    input  wire                         readout_set,
    input  wire [$clog2(BANK_BINS)-1:0] readout_addr,
    output wire [        BIN_WIDTH-1:0] readout_data,

    // RETIREMENT AND FLAGS
    output wire retire_valid,
    output wire retire_set,
    output wire retire_read_error,
    output wire clamp_valid,
    output wire clamp_set
);

  localparam ADDR_WIDTH = $clog2(BANK_BINS);
  localparam SUM_WIDTH = BIN_WIDTH + 1;
  localparam [BIN_WIDTH-1:0] BIN_MAX = {1'b0, {(BIN_WIDTH - 1) {1'b1}}};
  localparam [BIN_WIDTH-1:0] BIN_MIN = {1'b1, {(BIN_WIDTH - 1) {1'b0}}};
  localparam LOW_WIDTH = BIN_WIDTH / 3;
  localparam MIDDLE_WIDTH = BIN_WIDTH / 3;
  localparam UPPER_WIDTH = SUM_WIDTH - LOW_WIDTH;
  localparam HIGH_WIDTH = UPPER_WIDTH - MIDDLE_WIDTH;

  // STAGE 1, RAM READ
  reg                     read_valid_reg;
  reg                     read_marker_reg;
  reg                     read_error_reg;
  reg                     read_set_reg;
  reg  [  ADDR_WIDTH-1:0] read_addr_reg;
  reg  [WEIGHT_WIDTH-1:0] read_weight_reg;

  // STAGE 2, RAM ACCESS
  reg                     access_valid_reg;
  reg                     access_marker_reg;
  reg                     access_error_reg;
  reg                     access_set_reg;
  reg  [  ADDR_WIDTH-1:0] access_addr_reg;
  reg  [WEIGHT_WIDTH-1:0] access_weight_reg;

  // STAGE 3, ADD
  reg                     add_valid_reg;
  reg                     add_marker_reg;
  reg                     add_error_reg;
  reg                     add_set_reg;
  reg  [  ADDR_WIDTH-1:0] add_addr_reg;
  reg  [WEIGHT_WIDTH-1:0] add_weight_reg;
  reg  [  MIDDLE_WIDTH:0] add_middle_carried_reg;  // middle weight part plus one
  reg  [  HIGH_WIDTH-1:0] add_high_carried_reg;  // high weight part plus one
  reg                     add_take_sum_reg;  // hit one ahead, unclamped
  reg                     add_take_limit_reg;  // hit one ahead, clamped
  reg                     add_far_hit_reg;  // hit two or three ahead only
  reg  [             1:0] add_take_ram_reg;  // no hit, per set
  reg  [   BIN_WIDTH-1:0] add_far_value_reg;

  // STAGE 4, RAM WRITE
  reg                     write_valid_reg;
  reg                     write_marker_reg;
  reg                     write_error_reg;
  reg                     write_set_reg;
  reg  [  ADDR_WIDTH-1:0] write_addr_reg;
  reg  [   BIN_WIDTH-1:0] write_sum_reg;  // unclamped
  reg                     write_clamp_reg;
  reg                     write_negative_reg;

  // LAST WRITE
  reg                     last_valid_reg;
  reg                     last_set_reg;
  reg  [  ADDR_WIDTH-1:0] last_addr_reg;
  reg  [   BIN_WIDTH-1:0] last_value_reg;

  // READOUT
  reg                     readout_set_reg;
  reg                     readout_set_late_reg;

  wire [   BIN_WIDTH-1:0] ram_rd_data                                            [0:1];

  wire                    read_update = read_valid_reg && !read_marker_reg;
  wire                    access_update = access_valid_reg && !access_marker_reg;
  wire                    add_update = add_valid_reg && !add_marker_reg;
  wire                    write_update = write_valid_reg && !write_marker_reg;

  // PIPELINE CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg   <= 1'b0;
      access_valid_reg <= 1'b0;
      add_valid_reg    <= 1'b0;
      write_valid_reg  <= 1'b0;
      last_valid_reg   <= 1'b0;
    end else begin
      read_valid_reg   <= in_valid;
      access_valid_reg <= read_valid_reg;
      add_valid_reg    <= access_valid_reg;
      write_valid_reg  <= add_valid_reg;
      last_valid_reg   <= write_update;
    end
  end

  // WRITE-SIDE CLAMP
  // The add stage registers the unclamped sum and its overflow, and the
  // clamp is applied here. This keeps the clamp out of the one-cycle
  // forwarding loop, where its select would follow the carry out.
  wire [BIN_WIDTH-1:0] write_limit = write_negative_reg ? BIN_MIN : BIN_MAX;
  wire [BIN_WIDTH-1:0] write_value = write_clamp_reg ? write_limit : write_sum_reg;

  // UPPER WEIGHT PARTS
  // The weight is wider than the low part in both builds.
  wire [UPPER_WIDTH-1:0] access_weight_upper = {
    {(SUM_WIDTH - WEIGHT_WIDTH) {access_weight_reg[WEIGHT_WIDTH-1]}},
    access_weight_reg[WEIGHT_WIDTH-1:LOW_WIDTH]
  };

  // PIPELINE DATA
  always @(posedge clk) begin
    read_marker_reg   <= in_marker;
    read_error_reg    <= in_read_error;
    read_set_reg      <= in_set;
    read_addr_reg     <= in_addr;
    read_weight_reg   <= in_weight;

    access_marker_reg <= read_marker_reg;
    access_error_reg  <= read_error_reg;
    access_set_reg    <= read_set_reg;
    access_addr_reg   <= read_addr_reg;
    access_weight_reg <= read_weight_reg;

    add_marker_reg    <= access_marker_reg;
    add_error_reg     <= access_error_reg;
    add_set_reg       <= access_set_reg;
    add_addr_reg      <= access_addr_reg;
    add_weight_reg    <= access_weight_reg;

    write_marker_reg  <= add_marker_reg;
    write_error_reg   <= add_error_reg;
    write_set_reg     <= add_set_reg;
    write_addr_reg    <= add_addr_reg;

    last_set_reg      <= write_set_reg;
    last_addr_reg     <= write_addr_reg;
    last_value_reg    <= write_value;
  end

  always @(posedge clk) begin
    add_middle_carried_reg <= {1'b0, access_weight_upper[MIDDLE_WIDTH-1:0]} +
        {{MIDDLE_WIDTH{1'b0}}, 1'b1};
    add_high_carried_reg <= access_weight_upper[UPPER_WIDTH-1:MIDDLE_WIDTH] +
        {{(HIGH_WIDTH - 1) {1'b0}}, 1'b1};
  end

  // FORWARDING SELECT
  // The RAM read of an update misses the writes of the three updates ahead
  // of it. The nearest one is still in the add stage, so only its hit is
  // kept, split by whether its sum clamps. The other two have their values,
  // and the younger of them is picked here, a cycle ahead of the add. Every
  // operand select is registered one-hot, so the add stage starts from an
  // AND-OR of registers.
  wire near_hit = add_update && access_update && (add_set_reg == access_set_reg) &&
      (add_addr_reg == access_addr_reg);
  wire middle_hit = write_update && access_update && (write_set_reg == access_set_reg) &&
      (write_addr_reg == access_addr_reg);
  wire far_hit = last_valid_reg && access_update && (last_set_reg == access_set_reg) &&
      (last_addr_reg == access_addr_reg);
  wire ram_hit = !near_hit && !middle_hit && !far_hit;

  // OPERAND SELECT
  wire [BIN_WIDTH-1:0] write_limit_forward = {
    write_negative_reg, {(BIN_WIDTH - 1) {!write_negative_reg}}
  };
  wire [BIN_WIDTH-1:0] add_operand = ({BIN_WIDTH{add_take_sum_reg}} & write_sum_reg) |
      ({BIN_WIDTH{add_take_limit_reg}} & write_limit_forward) |
      ({BIN_WIDTH{add_far_hit_reg}} & add_far_value_reg) |
      ({BIN_WIDTH{add_take_ram_reg[0]}} & ram_rd_data[0]) |
      ({BIN_WIDTH{add_take_ram_reg[1]}} & ram_rd_data[1]);
  wire [SUM_WIDTH-1:0] add_weight_wide = {
    {(SUM_WIDTH - WEIGHT_WIDTH) {add_weight_reg[WEIGHT_WIDTH-1]}}, add_weight_reg
  };

  // CARRY-SELECT ADD
  // The sum is split into a low, a middle and a high part. The low part
  // ripples while the other two are added for both carries, and the carry
  // out of each part picks the next. The loop then holds a third of the
  // 49-bit carry chain. The weights for a carry in are formed a stage early,
  // and the carries pick by AND-OR rather than a select. Both keep synthesis
  // from sharing one adder behind a select of its operands, which rebuilds
  // the full chain.
  wire [LOW_WIDTH:0] add_low = {1'b0, add_operand[LOW_WIDTH-1:0]} +
      {1'b0, add_weight_wide[LOW_WIDTH-1:0]};
  wire add_low_carry = add_low[LOW_WIDTH];

  wire [MIDDLE_WIDTH-1:0] add_operand_middle = add_operand[LOW_WIDTH+:MIDDLE_WIDTH];
  wire [MIDDLE_WIDTH:0] add_middle_carry_clear = {1'b0, add_operand_middle} +
      {1'b0, add_weight_wide[LOW_WIDTH+:MIDDLE_WIDTH]};
  wire [MIDDLE_WIDTH:0] add_middle_carry_set = {1'b0, add_operand_middle} + add_middle_carried_reg;
  wire [MIDDLE_WIDTH-1:0] add_middle =
      ({MIDDLE_WIDTH{add_low_carry}} & add_middle_carry_set[MIDDLE_WIDTH-1:0]) |
      ({MIDDLE_WIDTH{!add_low_carry}} & add_middle_carry_clear[MIDDLE_WIDTH-1:0]);
  wire add_middle_carry = add_middle_carry_clear[MIDDLE_WIDTH] ||
      (add_low_carry && add_middle_carry_set[MIDDLE_WIDTH]);

  wire [HIGH_WIDTH-1:0] add_operand_high = {
    add_operand[BIN_WIDTH-1], add_operand[BIN_WIDTH-1:LOW_WIDTH+MIDDLE_WIDTH]
  };
  wire [HIGH_WIDTH-1:0] add_high_carry_clear = add_operand_high +
      add_weight_wide[SUM_WIDTH-1:LOW_WIDTH+MIDDLE_WIDTH];
  wire [HIGH_WIDTH-1:0] add_high_carry_set = add_operand_high + add_high_carried_reg;
  wire [HIGH_WIDTH-1:0] add_high = ({HIGH_WIDTH{add_middle_carry}} & add_high_carry_set) |
      ({HIGH_WIDTH{!add_middle_carry}} & add_high_carry_clear);

  wire [SUM_WIDTH-1:0] add_sum = {add_high, add_middle, add_low[LOW_WIDTH-1:0]};
  wire add_clamp = (add_sum[SUM_WIDTH-1] != add_sum[SUM_WIDTH-2]);

  // FORWARDING REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      add_take_sum_reg <= 1'b0;
      add_far_hit_reg  <= 1'b0;
    end else begin
      add_take_sum_reg <= near_hit && !add_clamp;
      add_far_hit_reg  <= !near_hit && (middle_hit || far_hit);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      add_take_limit_reg <= 1'b0;
      add_take_ram_reg   <= 2'b00;
    end else begin
      add_take_limit_reg <= near_hit && add_clamp;
      add_take_ram_reg   <= {ram_hit && access_set_reg, ram_hit && !access_set_reg};
    end
  end

  always @(posedge clk) begin
    add_far_value_reg <= middle_hit ? write_value : last_value_reg;
  end

  always @(posedge clk) begin
    write_sum_reg      <= add_sum[BIN_WIDTH-1:0];
    write_negative_reg <= add_sum[SUM_WIDTH-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_clamp_reg <= 1'b0;
    end else begin
      write_clamp_reg <= add_update && add_clamp;
    end
  end

  // READOUT SET
  always @(posedge clk) begin
    readout_set_reg      <= readout_set;
    readout_set_late_reg <= readout_set_reg;
  end

  assign readout_data = ram_rd_data[readout_set_late_reg];

  // BIN SETS
  // Accumulation and readout never address the same set, so each port
  // takes whichever of them names its set.
  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire set_readout = readout_valid && (readout_set == set);
      wire set_accumulate_read = read_update && (read_set_reg == set);
      wire set_accumulate_write = write_update && (write_set_reg == set);
      wire ram_rd_en = set_readout || set_accumulate_read;
      wire [ADDR_WIDTH-1:0] ram_rd_addr = set_readout ? readout_addr : read_addr_reg;
      wire ram_wr_en = init_clear || set_readout || set_accumulate_write;
      wire [ADDR_WIDTH-1:0] ram_wr_addr = init_clear ? init_addr :
          set_readout ? readout_addr : write_addr_reg;
      wire [ BIN_WIDTH-1:0] ram_wr_data = set_accumulate_write && !init_clear && !set_readout ?
          write_value : {BIN_WIDTH{1'b0}};

      csw_ram_1r1w #(
          .WIDTH(BIN_WIDTH),
          .DEPTH(BANK_BINS)
      ) u_ram (
          .clk(clk),
          .rd_en(ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_data[set]),
          .wr_en(ram_wr_en),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data),
          .wr_mask({BIN_WIDTH{1'b1}})
      );
    end
  endgenerate

  // RETIREMENT AND FLAGS
  assign retire_valid      = write_valid_reg && write_marker_reg;
  assign retire_set        = write_set_reg;
  assign retire_read_error = write_error_reg;
  assign clamp_valid       = write_clamp_reg;
  assign clamp_set         = write_set_reg;

endmodule
