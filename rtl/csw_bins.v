// Shared bin store: banked bin sets, side bins, drain flags, readout with clear and init.
`include "csw_defs.vh"

module csw_bins #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    parameter BIN_WIDTH = `CSW_BIN_WIDTH
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // BANK QUEUES
    input  wire [                             BANKS-1:0] bank_valid,
    output wire [                             BANKS-1:0] bank_ready,
    input  wire [                             BANKS-1:0] bank_marker,
    input  wire [                             BANKS-1:0] bank_read_error,
    input  wire [                             BANKS-1:0] bank_set,
    input  wire [   BANKS*$clog2(SHARED_BINS/BANKS)-1:0] bank_addr,
    input  wire [BANKS*(PRIV_WIDTH+2*$clog2(LANES))-1:0] bank_weight,

    // SIDE BINS
    input wire [                               1:0] side_valid,
    input wire                                      side_set,
    input wire [2*(PRIV_WIDTH+2*$clog2(LANES))-1:0] side_weight,

    // SET STATE
    output wire [1:0] set_drained,
    output wire [1:0] set_overflow,
    output wire [1:0] set_read_error,
    input  wire       set_release,
    input  wire       set_release_id,

    // READOUT
    input  wire                                                  rd_valid,
    input  wire                                                  rd_set,
    input  wire                                                  rd_side,
    input  wire [                       $clog2(SHARED_BINS)-1:0] rd_bin,
    output wire                                                  rd_data_valid,
    output wire [(AXI_DATA_WIDTH/`CSW_WORD_WIDTH)*BIN_WIDTH-1:0] rd_data
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_BINS = SHARED_BINS / BANKS;
  localparam BANK_ADDR_WIDTH = $clog2(BANK_BINS);
  localparam BANK_SELECT_WIDTH = $clog2(BANKS);
  localparam MERGE_WIDTH = PRIV_WIDTH + 2 * $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam GROUPS = BANKS / WORDS_PER_BEAT;
  localparam GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam SUM_WIDTH = BIN_WIDTH + 1;
  localparam LOW_WIDTH = BIN_WIDTH / 3;
  localparam MIDDLE_WIDTH = BIN_WIDTH / 3;
  localparam UPPER_WIDTH = SUM_WIDTH - LOW_WIDTH;
  localparam HIGH_WIDTH = UPPER_WIDTH - MIDDLE_WIDTH;
  localparam [BIN_WIDTH-1:0] BIN_MAX = {1'b0, {(BIN_WIDTH - 1) {1'b1}}};
  localparam [BIN_WIDTH-1:0] BIN_MIN = {1'b1, {(BIN_WIDTH - 1) {1'b0}}};

  // INIT CLEAR
  reg [BANK_ADDR_WIDTH-1:0] init_addr_reg;
  reg                       init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_addr_reg <= {BANK_ADDR_WIDTH{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == BANK_BINS[BANK_ADDR_WIDTH-1:0] - 1'b1) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done  = init_done_reg;
  assign bank_ready = {BANKS{init_done_reg}};

  // READOUT REQUEST
  reg                       readout_valid_reg;
  reg                       readout_set_reg;
  reg                       readout_side_reg;
  reg [BIN_INDEX_WIDTH-1:0] readout_bin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      readout_valid_reg <= 1'b0;
    end else begin
      readout_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    readout_set_reg  <= rd_set;
    readout_side_reg <= rd_side;
    readout_bin_reg  <= rd_bin;
  end

  wire                       readout_bins = readout_valid_reg && !readout_side_reg;
  wire                       readout_sides = readout_valid_reg && readout_side_reg;
  wire [BANK_ADDR_WIDTH-1:0] readout_addr = readout_bin_reg[BIN_INDEX_WIDTH-1:BANK_SELECT_WIDTH];
  wire [    GROUP_WIDTH-1:0] readout_group;

  generate
    if (GROUPS > 1) begin : g_group
      assign readout_group = readout_bin_reg[BANK_SELECT_WIDTH-1:BANK_SELECT_WIDTH-GROUP_WIDTH];
    end else begin : g_single_group
      assign readout_group = 1'b0;
    end
  endgenerate

  // BANKS
  wire [          BANKS-1:0] retire_valid;
  wire [          BANKS-1:0] retire_set;
  wire [          BANKS-1:0] retire_read_error;
  wire [          BANKS-1:0] clamp_valid;
  wire [          BANKS-1:0] clamp_set;
  wire [BANKS*BIN_WIDTH-1:0] bank_readout_data;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam integer GROUP = bank / WORDS_PER_BEAT;

      wire bank_selected = readout_bins && (readout_group == GROUP[GROUP_WIDTH-1:0]);

      csw_bins_bank #(
          .BANK_BINS(BANK_BINS),
          .WEIGHT_WIDTH(MERGE_WIDTH),
          .BIN_WIDTH(BIN_WIDTH)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .init_clear(!init_done_reg),
          .init_addr(init_addr_reg),
          .in_valid(bank_valid[bank] && init_done_reg),
          .in_marker(bank_marker[bank]),
          .in_read_error(bank_read_error[bank]),
          .in_set(bank_set[bank]),
          .in_addr(bank_addr[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH]),
          .in_weight(bank_weight[bank*MERGE_WIDTH+:MERGE_WIDTH]),
          .readout_valid(bank_selected),
          .readout_set(readout_set_reg),
          .readout_addr(readout_addr),
          .readout_data(bank_readout_data[bank*BIN_WIDTH+:BIN_WIDTH]),
          .retire_valid(retire_valid[bank]),
          .retire_set(retire_set[bank]),
          .retire_read_error(retire_read_error[bank]),
          .clamp_valid(clamp_valid[bank]),
          .clamp_set(clamp_set[bank])
      );
    end
  endgenerate

  // SIDE BIN INPUT
  reg [              1:0] side_valid_reg;
  reg                     side_set_reg;
  reg [2*MERGE_WIDTH-1:0] side_weight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 2'b00;
    end else begin
      side_valid_reg <= side_valid;
    end
  end

  always @(posedge clk) begin
    side_set_reg    <= side_set;
    side_weight_reg <= side_weight;
  end

  // CARRIED SIDE WEIGHTS
  // The weight parts for a carry in are formed on arrival, a cycle ahead of
  // the add, because the side bins have no earlier stage to form them in.
  reg [MIDDLE_WIDTH:0] side_middle_carried_reg[0:1];  // middle weight part plus one
  reg [HIGH_WIDTH-1:0] side_high_carried_reg[0:1];  // high weight part plus one

  wire [2*UPPER_WIDTH-1:0] side_weight_upper = {
    {(SUM_WIDTH - MERGE_WIDTH) {side_weight[2*MERGE_WIDTH-1]}},
    side_weight[2*MERGE_WIDTH-1:MERGE_WIDTH+LOW_WIDTH],
    {(SUM_WIDTH - MERGE_WIDTH) {side_weight[MERGE_WIDTH-1]}},
    side_weight[MERGE_WIDTH-1:LOW_WIDTH]
  };

  always @(posedge clk) begin
    side_middle_carried_reg[0] <= {1'b0, side_weight_upper[0+:MIDDLE_WIDTH]} +
        {{MIDDLE_WIDTH{1'b0}}, 1'b1};
    side_middle_carried_reg[1] <= {1'b0, side_weight_upper[UPPER_WIDTH+:MIDDLE_WIDTH]} +
        {{MIDDLE_WIDTH{1'b0}}, 1'b1};
    side_high_carried_reg[0] <= side_weight_upper[UPPER_WIDTH-1:MIDDLE_WIDTH] +
        {{(HIGH_WIDTH - 1) {1'b0}}, 1'b1};
    side_high_carried_reg[1] <= side_weight_upper[2*UPPER_WIDTH-1:UPPER_WIDTH+MIDDLE_WIDTH] +
        {{(HIGH_WIDTH - 1) {1'b0}}, 1'b1};
  end

  // SIDE BINS
  // Index set*2 + side: underflow and overflow of set 0, then of set 1.
  // A request for bin 0 reads both side bins on a wide bus, and a one-word
  // bus reads side bin k at bin k.
  wire [4*BIN_WIDTH-1:0] side_bins;
  wire [            3:0] side_clamp;
  wire [            1:0] side_hit;

  assign side_hit[0] = readout_sides && (readout_bin_reg == {BIN_INDEX_WIDTH{1'b0}});
  assign side_hit[1] = readout_sides && (readout_bin_reg == ((WORDS_PER_BEAT > 1) ? 0 : 1));

  genvar side_index;
  generate
    for (side_index = 0; side_index < 4; side_index = side_index + 1) begin : g_side
      localparam SIDE = side_index % 2;
      localparam integer SET = side_index / 2;

      reg [BIN_WIDTH-1:0] value_reg;
      wire update = side_valid_reg[SIDE] && (side_set_reg == SET[0]);
      wire cleared = side_hit[SIDE] && (readout_set_reg == SET[0]);
      wire [SUM_WIDTH-1:0] weight = {
        {(SUM_WIDTH - MERGE_WIDTH) {side_weight_reg[SIDE*MERGE_WIDTH+MERGE_WIDTH-1]}},
        side_weight_reg[SIDE*MERGE_WIDTH+:MERGE_WIDTH]
      };

      // CARRY-SELECT ADD
      // The bin and its clamp form a one-cycle loop, so the add is split as
      // in the banks. The carries pick by AND-OR, which keeps synthesis from
      // merging the two sums of a part back into one chain.
      wire [LOW_WIDTH:0] low = {1'b0, value_reg[LOW_WIDTH-1:0]} + {1'b0, weight[LOW_WIDTH-1:0]};
      wire low_carry = low[LOW_WIDTH];

      wire [MIDDLE_WIDTH-1:0] value_middle = value_reg[LOW_WIDTH+:MIDDLE_WIDTH];
      wire [MIDDLE_WIDTH:0] middle_carry_clear = {1'b0, value_middle} +
          {1'b0, weight[LOW_WIDTH+:MIDDLE_WIDTH]};
      wire [MIDDLE_WIDTH:0] middle_carry_set = {1'b0, value_middle} + side_middle_carried_reg[SIDE];
      wire [MIDDLE_WIDTH-1:0] middle =
          ({MIDDLE_WIDTH{low_carry}} & middle_carry_set[MIDDLE_WIDTH-1:0]) |
          ({MIDDLE_WIDTH{!low_carry}} & middle_carry_clear[MIDDLE_WIDTH-1:0]);
      wire middle_carry = middle_carry_clear[MIDDLE_WIDTH] ||
          (low_carry && middle_carry_set[MIDDLE_WIDTH]);

      wire [HIGH_WIDTH-1:0] value_high = {
        value_reg[BIN_WIDTH-1], value_reg[BIN_WIDTH-1:LOW_WIDTH+MIDDLE_WIDTH]
      };
      wire [HIGH_WIDTH-1:0] high_carry_clear = value_high +
          weight[SUM_WIDTH-1:LOW_WIDTH+MIDDLE_WIDTH];
      wire [HIGH_WIDTH-1:0] high_carry_set = value_high + side_high_carried_reg[SIDE];
      wire [HIGH_WIDTH-1:0] high = ({HIGH_WIDTH{middle_carry}} & high_carry_set) |
          ({HIGH_WIDTH{!middle_carry}} & high_carry_clear);

      wire [SUM_WIDTH-1:0] sum = {high, middle, low[LOW_WIDTH-1:0]};
      wire clamp = (sum[SUM_WIDTH-1] != sum[SUM_WIDTH-2]);

      always @(posedge clk) begin
        if (!init_done_reg || cleared) begin
          value_reg <= {BIN_WIDTH{1'b0}};
        end else if (update) begin
          value_reg <= !clamp ? sum[BIN_WIDTH-1:0] : sum[SUM_WIDTH-1] ? BIN_MIN : BIN_MAX;
        end
      end

      assign side_bins[side_index*BIN_WIDTH+:BIN_WIDTH] = value_reg;
      assign side_clamp[side_index] = update && clamp;
    end
  endgenerate

  // SIDE READOUT
  wire [BIN_WIDTH-1:0] side_underflow = readout_set_reg ? side_bins[2*BIN_WIDTH+:BIN_WIDTH] :
      side_bins[0+:BIN_WIDTH];
  wire [BIN_WIDTH-1:0] side_overflow = readout_set_reg ? side_bins[3*BIN_WIDTH+:BIN_WIDTH] :
      side_bins[BIN_WIDTH+:BIN_WIDTH];
  reg [BIN_WIDTH-1:0] side_read_reg[0:1];

  always @(posedge clk) begin
    if (WORDS_PER_BEAT > 1) begin
      side_read_reg[0] <= side_hit[0] ? side_underflow : {BIN_WIDTH{1'b0}};
      side_read_reg[1] <= side_hit[1] ? side_overflow : {BIN_WIDTH{1'b0}};
    end else begin
      side_read_reg[0] <= side_hit[0] ? side_underflow :
          side_hit[1] ? side_overflow : {BIN_WIDTH{1'b0}};
      side_read_reg[1] <= {BIN_WIDTH{1'b0}};
    end
  end

  // READOUT PIPELINE
  reg [            1:0] readout_valid_delay_reg;
  reg [            1:0] readout_side_delay_reg;
  reg [GROUP_WIDTH-1:0] readout_group_delay_reg [0:1];
  reg [  BIN_WIDTH-1:0] side_late_reg           [0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      readout_valid_delay_reg <= 2'b00;
    end else begin
      readout_valid_delay_reg <= {readout_valid_delay_reg[0], readout_valid_reg};
    end
  end

  always @(posedge clk) begin
    readout_side_delay_reg     <= {readout_side_delay_reg[0], readout_side_reg};
    readout_group_delay_reg[0] <= readout_group;
    readout_group_delay_reg[1] <= readout_group_delay_reg[0];
    side_late_reg[0]           <= side_read_reg[0];
    side_late_reg[1]           <= side_read_reg[1];
  end

  // READ DATA
  wire [WORDS_PER_BEAT*BIN_WIDTH-1:0] value_data;
  wire [WORDS_PER_BEAT*BIN_WIDTH-1:0] side_data;

  genvar word;
  generate
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin : g_word
      wire [GROUPS*BIN_WIDTH-1:0] group_data;
      genvar group;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group_data
        assign group_data[group*BIN_WIDTH+:BIN_WIDTH] =
            bank_readout_data[(group*WORDS_PER_BEAT+word)*BIN_WIDTH+:BIN_WIDTH];
      end
      assign value_data[word*BIN_WIDTH+:BIN_WIDTH] =
          group_data[readout_group_delay_reg[1]*BIN_WIDTH+:BIN_WIDTH];
      if (word < 2) begin : g_side_word
        assign side_data[word*BIN_WIDTH+:BIN_WIDTH] = side_late_reg[word];
      end else begin : g_zero_word
        assign side_data[word*BIN_WIDTH+:BIN_WIDTH] = {BIN_WIDTH{1'b0}};
      end
    end
  endgenerate

  assign rd_data_valid = readout_valid_delay_reg[1];
  assign rd_data = readout_side_delay_reg[1] ? side_data : value_data;

  // SET STATE
  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set_state
      reg  [BANKS-1:0] done_reg;  // banks that retired the set's marker
      reg              drained_reg;
      reg              overflow_reg;
      reg              read_error_reg;
      wire             released = set_release && (set_release_id == set);
      wire [BANKS-1:0] set_retire = retire_valid & (set ? retire_set : ~retire_set);
      wire             set_error = |(set_retire & retire_read_error);
      wire             bank_clamp = |(clamp_valid & (set ? clamp_set : ~clamp_set));
      wire             side_bin_clamp = |side_clamp[2*set+:2];

      // One register per set and block, so that no vector is written from
      // two processes.
      always @(posedge clk) begin
        if (!rst_n || released) begin
          done_reg       <= {BANKS{1'b0}};
          drained_reg    <= 1'b0;
          overflow_reg   <= 1'b0;
          read_error_reg <= 1'b0;
        end else begin
          done_reg       <= done_reg | set_retire;
          drained_reg    <= &done_reg;
          overflow_reg   <= overflow_reg || bank_clamp || side_bin_clamp;
          read_error_reg <= read_error_reg || set_error;
        end
      end

      assign set_drained[set]    = drained_reg;
      assign set_overflow[set]   = overflow_reg;
      assign set_read_error[set] = read_error_reg;
    end
  endgenerate

endmodule
