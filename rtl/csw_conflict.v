// Equal-bin merge of a lane beat, bank shuffle into per-bank queues, and side-bin routing.
`include "csw_defs.vh"

module csw_conflict #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    // derived widths, never overridden
    parameter BIN_INDEX_WIDTH = $clog2(SHARED_BINS),
    parameter BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS),
    parameter UPDATE_WIDTH = `CSW_PRIV_WIDTH + $clog2(LANES),
    parameter MERGE_WIDTH = UPDATE_WIDTH + $clog2(LANES)
) (
    input wire clk,
    input wire rst_n,

    // ACCUMULATE UPDATES
    input  wire                             acc_valid,
    output wire                             acc_ready,
    input  wire                             acc_marker,
    input  wire                             acc_read_error,
    input  wire [                LANES-1:0] acc_lane_valid,
    input  wire [              2*LANES-1:0] acc_side,
    input  wire [LANES*BIN_INDEX_WIDTH-1:0] acc_bin,
    input  wire [   LANES*UPDATE_WIDTH-1:0] acc_weight,

    // BANK QUEUES
    output wire [                BANKS-1:0] bank_valid,
    input  wire [                BANKS-1:0] bank_ready,
    output wire [                BANKS-1:0] bank_marker,
    output wire [                BANKS-1:0] bank_read_error,
    output wire [                BANKS-1:0] bank_set,
    output wire [BANKS*BANK_ADDR_WIDTH-1:0] bank_addr,
    output wire [    BANKS*MERGE_WIDTH-1:0] bank_weight,

    // SIDE BINS
    output wire [              1:0] side_valid,
    output wire                     side_set,
    output wire [2*MERGE_WIDTH-1:0] side_weight
);

  localparam BANK_INDEX_WIDTH = $clog2(BANKS);
  localparam QUEUE_DEPTH = 8;
  localparam SLOT_WIDTH = 3;
  localparam FREE_WIDTH = 4;
  localparam RANK_WIDTH = ($clog2(LANES) + 1 > SLOT_WIDTH) ? $clog2(LANES) + 1 : SLOT_WIDTH;
  localparam WAIT_WIDTH = ($clog2(LANES + 1) > FREE_WIDTH) ? $clog2(LANES + 1) : FREE_WIDTH;
  localparam ENTRY_WIDTH = 3 + BANK_ADDR_WIDTH + MERGE_WIDTH;
  localparam INPUT_WIDTH = 2 + 3 * LANES + LANES * BIN_INDEX_WIDTH + LANES * UPDATE_WIDTH;
  localparam SIDE_NONE = 2'b00;

  // entry fields
  localparam ENTRY_MARKER = ENTRY_WIDTH - 1;
  localparam ENTRY_READ_ERROR = ENTRY_WIDTH - 2;
  localparam ENTRY_SET = ENTRY_WIDTH - 3;


  // INPUT SKID
  // Ready comes from a register so that the replay decision never reaches the upstream unit.
  reg                    open_reg;
  wire                   input_ready;
  wire                   a_valid;
  wire [INPUT_WIDTH-1:0] a_data;
  wire                   a_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else begin
      open_reg <= 1'b1;
    end
  end

  assign acc_ready = open_reg && input_ready;

  csw_skid #(
      .WIDTH(INPUT_WIDTH)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(acc_valid && open_reg),
      .s_ready(input_ready),
      .s_data({acc_marker, acc_read_error, acc_lane_valid, acc_side, acc_bin, acc_weight}),
      .m_valid(a_valid),
      .m_ready(a_free),
      .m_data(a_data)
  );

  wire                             a_marker = a_data[INPUT_WIDTH-1];
  wire                             a_read_error = a_data[INPUT_WIDTH-2];
  wire [                LANES-1:0] a_lane_valid = a_data[INPUT_WIDTH-3-:LANES];
  wire [              2*LANES-1:0] a_side = a_data[INPUT_WIDTH-3-LANES-:2*LANES];
  wire [LANES*BIN_INDEX_WIDTH-1:0] a_bin = a_data[LANES*UPDATE_WIDTH+:LANES*BIN_INDEX_WIDTH];
  wire [   LANES*UPDATE_WIDTH-1:0] a_weight = a_data[LANES*UPDATE_WIDTH-1:0];

  // A marker beat carries no lanes.
  wire [                LANES-1:0] a_lanes = a_marker ? {LANES{1'b0}} : a_lane_valid;

  // ALL-PAIRS COMPARE
  // Bit i*LANES+j, i < j: lanes i and j fall in one group.
  reg  [          LANES*LANES-1:0] same_group;
  reg  [                LANES-1:0] a_head;

  always @* begin : compare
    integer lane;
    integer other;

    same_group = {LANES * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (other = lane + 1; other < LANES; other = other + 1) begin
        same_group[lane*LANES+other] = a_lanes[lane] && a_lanes[other] &&
            (a_side[2*lane+:2] == a_side[2*other+:2]) &&
            ((a_side[2*lane+:2] != SIDE_NONE) ||
             (a_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] ==
              a_bin[other*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]));
      end
    end
  end

  always @* begin : head
    integer lane;
    integer other;

    a_head = a_lanes;
    for (other = 0; other < LANES; other = other + 1) begin
      for (lane = 0; lane < other; lane = lane + 1) begin
        if (same_group[lane*LANES+other]) begin
          a_head[other] = 1'b0;
        end
      end
    end
  end

  // CARRY-SAVE SUMS
  // Lane i gathers itself and every later lane of its group. The chain of 3:2 compressors
  // is one full adder deep per lane, and the carry-propagate add waits for the next stage.
  reg [LANES*MERGE_WIDTH-1:0] a_sum;
  reg [LANES*MERGE_WIDTH-1:0] a_carry;
  reg [      MERGE_WIDTH-1:0] partial_sum;
  reg [      MERGE_WIDTH-1:0] partial_carry;
  reg [      MERGE_WIDTH-1:0] operand;
  reg [      MERGE_WIDTH-2:0] majority;  // the top carry falls off

  always @* begin : carry_save
    integer lane;
    integer other;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      partial_sum = {
        {(MERGE_WIDTH - UPDATE_WIDTH) {a_weight[lane*UPDATE_WIDTH+UPDATE_WIDTH-1]}},
        a_weight[lane*UPDATE_WIDTH+:UPDATE_WIDTH]
      };
      partial_carry = {MERGE_WIDTH{1'b0}};
      for (other = lane + 1; other < LANES; other = other + 1) begin
        operand = same_group[lane*LANES+other] ?
            {{(MERGE_WIDTH - UPDATE_WIDTH) {a_weight[other*UPDATE_WIDTH+UPDATE_WIDTH-1]}},
             a_weight[other*UPDATE_WIDTH+:UPDATE_WIDTH]} : {MERGE_WIDTH{1'b0}};
        majority = (partial_sum[MERGE_WIDTH-2:0] & partial_carry[MERGE_WIDTH-2:0]) |
            (partial_sum[MERGE_WIDTH-2:0] & operand[MERGE_WIDTH-2:0]) |
            (partial_carry[MERGE_WIDTH-2:0] & operand[MERGE_WIDTH-2:0]);
        partial_sum = partial_sum ^ partial_carry ^ operand;
        partial_carry = {majority, 1'b0};
      end
      a_sum[lane*MERGE_WIDTH+:MERGE_WIDTH]   = partial_sum;
      a_carry[lane*MERGE_WIDTH+:MERGE_WIDTH] = partial_carry;
    end
  end

  // STAGE B
  reg                              b_valid_reg;
  reg                              b_marker_reg;
  reg                              b_read_error_reg;
  reg  [                LANES-1:0] b_head_reg;
  reg  [              2*LANES-1:0] b_side_reg;
  reg  [LANES*BIN_INDEX_WIDTH-1:0] b_bin_reg;
  reg  [    LANES*MERGE_WIDTH-1:0] b_sum_reg;
  reg  [    LANES*MERGE_WIDTH-1:0] b_carry_reg;
  wire                             b_free;

  assign a_free = b_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_free) begin
      b_valid_reg <= a_valid;
    end
  end

  always @(posedge clk) begin
    if (b_free) begin
      b_marker_reg     <= a_marker;
      b_read_error_reg <= a_read_error;
      b_head_reg       <= a_head;
      b_side_reg       <= a_side;
      b_bin_reg        <= a_bin;
      b_sum_reg        <= a_sum;
      b_carry_reg      <= a_carry;
    end
  end

  // MERGED SUMS AND BANKS
  reg [     LANES*MERGE_WIDTH-1:0] b_merged;
  reg [                 LANES-1:0] b_keep;
  reg [                       1:0] b_side_valid;
  reg [         2*MERGE_WIDTH-1:0] b_side_weight;
  reg [ LANES*BANK_ADDR_WIDTH-1:0] b_addr;
  reg [LANES*BANK_INDEX_WIDTH-1:0] b_bank;
  reg [           LANES*LANES-1:0] b_below;
  reg [           MERGE_WIDTH-1:0] merged;

  always @* begin : merge
    integer lane;

    b_keep = {LANES{1'b0}};
    b_side_valid = 2'b00;
    b_side_weight = {2 * MERGE_WIDTH{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      merged = b_sum_reg[lane*MERGE_WIDTH+:MERGE_WIDTH] + b_carry_reg[lane*MERGE_WIDTH+:MERGE_WIDTH];
      b_merged[lane*MERGE_WIDTH+:MERGE_WIDTH] = merged;
      b_bank[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] =
          b_bin_reg[lane*BIN_INDEX_WIDTH+:BANK_INDEX_WIDTH];
      b_addr[lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] =
          b_bin_reg[lane*BIN_INDEX_WIDTH+BANK_INDEX_WIDTH+:BANK_ADDR_WIDTH];

      // zero sums are dropped
      if (b_head_reg[lane] && (merged != {MERGE_WIDTH{1'b0}})) begin
        if (b_side_reg[2*lane+:2] == SIDE_NONE) begin
          b_keep[lane] = 1'b1;
        end
        if (b_side_reg[2*lane+`CSW_SIDE_UNDERFLOW]) begin
          b_side_valid[`CSW_SIDE_UNDERFLOW] = 1'b1;
          b_side_weight[0+:MERGE_WIDTH] = merged;
        end
        if (b_side_reg[2*lane+`CSW_SIDE_OVERFLOW]) begin
          b_side_valid[`CSW_SIDE_OVERFLOW] = 1'b1;
          b_side_weight[MERGE_WIDTH+:MERGE_WIDTH] = merged;
        end
      end
    end
  end

  // Bit l*LANES+k, k < l: lanes k and l go to one bank.
  always @* begin : bank_match
    integer lane;
    integer other;

    b_below = {LANES * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (other = 0; other < lane; other = other + 1) begin
        b_below[lane*LANES+other] = (b_bin_reg[lane*BIN_INDEX_WIDTH+:BANK_INDEX_WIDTH] ==
                                     b_bin_reg[other*BIN_INDEX_WIDTH+:BANK_INDEX_WIDTH]);
      end
    end
  end

  // STAGE C
  reg                               c_valid_reg;
  reg                               c_marker_reg;
  reg                               c_read_error_reg;
  reg  [                 LANES-1:0] c_remaining_reg;
  reg  [     LANES*MERGE_WIDTH-1:0] c_weight_reg;
  reg  [ LANES*BANK_ADDR_WIDTH-1:0] c_addr_reg;
  reg  [LANES*BANK_INDEX_WIDTH-1:0] c_bank_reg;
  reg  [           LANES*LANES-1:0] c_below_reg;
  reg  [                       1:0] c_side_valid_reg;
  reg  [         2*MERGE_WIDTH-1:0] c_side_weight_reg;
  reg  [                 LANES-1:0] c_admit;
  reg  [                 LANES-1:0] c_left;
  wire                              c_done;
  wire                              c_free = !c_valid_reg || c_done;

  assign b_free = !b_valid_reg || c_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg     <= 1'b0;
      c_remaining_reg <= {LANES{1'b0}};
    end else if (c_free) begin
      c_valid_reg     <= b_valid_reg;
      c_remaining_reg <= b_valid_reg ? b_keep : {LANES{1'b0}};
    end else begin
      c_remaining_reg <= c_left;
    end
  end

  always @(posedge clk) begin
    if (c_free) begin
      c_marker_reg      <= b_marker_reg;
      c_read_error_reg  <= b_read_error_reg;
      c_weight_reg      <= b_merged;
      c_addr_reg        <= b_addr;
      c_bank_reg        <= b_bank;
      c_below_reg       <= b_below;
      c_side_valid_reg  <= b_side_valid;
      c_side_weight_reg <= b_side_weight;
    end
  end

  // ADMISSION
  // A lane goes in when fewer remaining lanes below it share its bank than its queue has
  // room for. Lanes of one bank are admitted in lane order, so their ranks are consecutive
  // from 0 and pick consecutive slots from the queue tail.
  wire [BANKS*FREE_WIDTH-1:0] queue_free;
  // Occupancy is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*FREE_WIDTH-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [LANES*SLOT_WIDTH-1:0] c_rank;
  reg  [      RANK_WIDTH-1:0] rank;
  reg  [      FREE_WIDTH-1:0] lane_free;
  reg                         marker_room;
  wire                        c_marker_push;

  always @* begin : admission
    integer lane;
    integer other;

    c_admit = {LANES{1'b0}};
    c_rank  = {LANES * SLOT_WIDTH{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rank = {RANK_WIDTH{1'b0}};
      for (other = 0; other < lane; other = other + 1) begin
        rank = rank + {{(RANK_WIDTH - 1) {1'b0}}, c_remaining_reg[other] && c_below_reg[lane*LANES+other]};
      end
      lane_free = queue_free[c_bank_reg[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH]*FREE_WIDTH+:FREE_WIDTH];
      c_rank[lane*SLOT_WIDTH+:SLOT_WIDTH] = rank[SLOT_WIDTH-1:0];
      if (c_valid_reg && !c_marker_reg && c_remaining_reg[lane] &&
          ({{FREE_WIDTH{1'b0}}, rank} < {{RANK_WIDTH{1'b0}}, lane_free})) begin
        c_admit[lane] = 1'b1;
      end
    end
    c_left = c_remaining_reg & ~c_admit;
  end

  // PUSH COUNTS
  // A bank takes all of its waiting lanes or as many as fit. Counting the lanes from registers
  // keeps the count off the admission path from bank_ready.
  reg [BANKS*FREE_WIDTH-1:0] bank_pushes;

  always @* begin : push_counts
    integer bank;
    integer lane;
    reg [WAIT_WIDTH-1:0] waiting;
    reg [FREE_WIDTH-1:0] space;

    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      waiting = {WAIT_WIDTH{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        waiting = waiting + {{(WAIT_WIDTH - 1) {1'b0}}, c_remaining_reg[lane] &&
            (c_bank_reg[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] == bank[BANK_INDEX_WIDTH-1:0])};
      end
      space = queue_free[bank*FREE_WIDTH+:FREE_WIDTH];
      if (!c_valid_reg || c_marker_reg) begin
        bank_pushes[bank*FREE_WIDTH+:FREE_WIDTH] = {FREE_WIDTH{1'b0}};
      end else if ({{FREE_WIDTH{1'b0}}, waiting} < {{WAIT_WIDTH{1'b0}}, space}) begin
        bank_pushes[bank*FREE_WIDTH+:FREE_WIDTH] = waiting[FREE_WIDTH-1:0];
      end else begin
        bank_pushes[bank*FREE_WIDTH+:FREE_WIDTH] = space;
      end
    end
  end

  always @* begin : marker_room_check
    integer bank;

    marker_room = 1'b1;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (queue_free[bank*FREE_WIDTH+:FREE_WIDTH] == {FREE_WIDTH{1'b0}}) begin
        marker_room = 1'b0;
      end
    end
  end

  assign c_marker_push = c_valid_reg && c_marker_reg && marker_room;
  assign c_done = c_valid_reg && (c_marker_reg ? marker_room : (c_left == {LANES{1'b0}}));

  // SET TRACKING
  reg set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      set_reg <= 1'b0;
    end else if (c_marker_push) begin
      set_reg <= !set_reg;
    end
  end

  // SIDE OUTPUTS
  // A beat's side updates leave with the beat, so they reach the bins ahead of its marker.
  reg [              1:0] side_valid_reg;
  reg                     side_set_reg;
  reg [2*MERGE_WIDTH-1:0] side_weight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 2'b00;
    end else begin
      side_valid_reg <= (c_done && !c_marker_reg) ? c_side_valid_reg : 2'b00;
    end
  end

  always @(posedge clk) begin
    side_set_reg    <= set_reg;
    side_weight_reg <= c_side_weight_reg;
  end

  assign side_valid  = side_valid_reg;
  assign side_set    = side_set_reg;
  assign side_weight = side_weight_reg;

  // BANK QUEUES
  reg [LANES*ENTRY_WIDTH-1:0] lane_entry;
  reg [      ENTRY_WIDTH-1:0] marker_entry;

  always @* begin : entries
    integer lane;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_entry[lane*ENTRY_WIDTH+:ENTRY_WIDTH] = {
        1'b0,
        1'b0,
        set_reg,
        c_addr_reg[lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
        c_weight_reg[lane*MERGE_WIDTH+:MERGE_WIDTH]
      };
    end
    marker_entry = {1'b1, c_read_error_reg, set_reg, {(BANK_ADDR_WIDTH + MERGE_WIDTH) {1'b0}}};
  end

  genvar queue;
  generate
    for (queue = 0; queue < BANKS; queue = queue + 1) begin : g_queue
      localparam [BANK_INDEX_WIDTH-1:0] BANK_ID = queue;
      wire [LANES-1:0] push_lanes;
      wire [ENTRY_WIDTH-1:0] entry;
      genvar position;

      for (position = 0; position < LANES; position = position + 1) begin : g_lane
        assign push_lanes[position] = c_admit[position] &&
            (c_bank_reg[position*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] == BANK_ID);
      end

      csw_conflict_queue #(
          .LANES(LANES),
          .ENTRY_WIDTH(ENTRY_WIDTH),
          .DEPTH(QUEUE_DEPTH),
          .SLOT_WIDTH(SLOT_WIDTH),
          .FREE_WIDTH(FREE_WIDTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_lanes(push_lanes),
          .push_rank(c_rank),
          .push_data(lane_entry),
          .push_total(bank_pushes[queue*FREE_WIDTH+:FREE_WIDTH]),
          .push_marker(c_marker_push),
          .marker_data(marker_entry),
          .free(queue_free[queue*FREE_WIDTH+:FREE_WIDTH]),
          .count(queue_count[queue*FREE_WIDTH+:FREE_WIDTH]),
          .pop_valid(bank_valid[queue]),
          .pop_ready(bank_ready[queue]),
          .pop_data(entry)
      );

      assign bank_marker[queue] = entry[ENTRY_MARKER];
      assign bank_read_error[queue] = entry[ENTRY_READ_ERROR];
      assign bank_set[queue] = entry[ENTRY_SET];
      assign bank_addr[queue*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] =
          entry[MERGE_WIDTH+:BANK_ADDR_WIDTH];
      assign bank_weight[queue*MERGE_WIDTH+:MERGE_WIDTH] = entry[0+:MERGE_WIDTH];
    end
  endgenerate

endmodule
