// Equal-bin merge of a lane beat, bank shuffle into per-bank queues, and side-bin routing.
`include "csw_defs.vh"

module csw_conflict #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    // derived widths, never overridden
    parameter BIN_INDEX_WIDTH = $clog2(SHARED_BINS),
    parameter BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS),
    parameter UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES),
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
  // Ranks a queue takes in one cycle. Four keep the random-bin rate and halve the write
  // crossbar against the full depth.
  localparam PUSH_PORTS = (LANES < 4) ? LANES : 4;
  localparam RANK_WIDTH = $clog2(LANES);
  localparam PAYLOAD_WIDTH = BANK_ADDR_WIDTH + MERGE_WIDTH;
  localparam ENTRY_WIDTH = 3 + PAYLOAD_WIDTH;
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
  // Lane i gathers itself and every later lane of its group in a tree of 3:2 compressors
  // (six levels for 16 operands). The carry-propagate add waits for the next stage.
  wire [LANES*MERGE_WIDTH-1:0] a_sum;
  wire [LANES*MERGE_WIDTH-1:0] a_carry;

  genvar sum_lane;
  genvar sum_other;
  generate
    for (sum_lane = 0; sum_lane < LANES; sum_lane = sum_lane + 1) begin : g_sum
      wire [(LANES-sum_lane)*MERGE_WIDTH-1:0] operands;

      assign operands[0+:MERGE_WIDTH] = {
        {(MERGE_WIDTH - UPDATE_WIDTH) {a_weight[sum_lane*UPDATE_WIDTH+UPDATE_WIDTH-1]}},
        a_weight[sum_lane*UPDATE_WIDTH+:UPDATE_WIDTH]
      };
      for (sum_other = sum_lane + 1; sum_other < LANES; sum_other = sum_other + 1) begin : g_other
        assign operands[(sum_other-sum_lane)*MERGE_WIDTH+:MERGE_WIDTH] =
            {MERGE_WIDTH{same_group[sum_lane*LANES+sum_other]}} & {
          {(MERGE_WIDTH - UPDATE_WIDTH) {a_weight[sum_other*UPDATE_WIDTH+UPDATE_WIDTH-1]}},
          a_weight[sum_other*UPDATE_WIDTH+:UPDATE_WIDTH]
        };
      end

      csw_conflict_tree #(
          .OPERANDS(LANES - sum_lane),
          .WIDTH(MERGE_WIDTH)
      ) u_tree (
          .operands(operands),
          .sum(a_sum[sum_lane*MERGE_WIDTH+:MERGE_WIDTH]),
          .carry(a_carry[sum_lane*MERGE_WIDTH+:MERGE_WIDTH])
      );
    end
  endgenerate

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
  // A sum of 0 is found from the carry-save pair without the carry chain: the pair adds to 0
  // exactly when each bit of sum XOR carry equals the OR of the bit below.
  reg [     LANES*MERGE_WIDTH-1:0] b_merged;
  reg [                 LANES-1:0] b_zero;
  reg [                 LANES-1:0] b_keep;
  reg [               2*LANES-1:0] b_side_lane;  // bit 2*lane+class
  reg [ LANES*BANK_ADDR_WIDTH-1:0] b_addr;
  reg [LANES*BANK_INDEX_WIDTH-1:0] b_bank;
  reg [           MERGE_WIDTH-1:0] lane_sum;
  reg [           MERGE_WIDTH-1:0] lane_carry;

  always @* begin : merge
    integer lane;

    b_keep = {LANES{1'b0}};
    b_side_lane = {2 * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_sum = b_sum_reg[lane*MERGE_WIDTH+:MERGE_WIDTH];
      lane_carry = b_carry_reg[lane*MERGE_WIDTH+:MERGE_WIDTH];
      b_merged[lane*MERGE_WIDTH+:MERGE_WIDTH] = lane_sum + lane_carry;
      b_zero[lane] = ((lane_sum ^ lane_carry) == {lane_sum[MERGE_WIDTH-2:0] | lane_carry[MERGE_WIDTH-2:0], 1'b0});
      b_bank[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] =
          b_bin_reg[lane*BIN_INDEX_WIDTH+:BANK_INDEX_WIDTH];
      b_addr[lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] =
          b_bin_reg[lane*BIN_INDEX_WIDTH+BANK_INDEX_WIDTH+:BANK_ADDR_WIDTH];

      // zero sums are dropped
      if (b_head_reg[lane] && !b_zero[lane]) begin
        b_keep[lane] = (b_side_reg[2*lane+:2] == SIDE_NONE);
        b_side_lane[2*lane+:2] = b_side_reg[2*lane+:2];
      end
    end
  end

  // STAGE C
  // The admission loop reads narrow registers (valid, marker, remaining lanes and banks), and
  // only these take the beat-leaves decision as their enable. The wide payload sits in two
  // slots, one for the beat being admitted and one for the beat behind it, each loaded from
  // stage B whenever it is empty. Stage B therefore advances on registered state alone.
  reg                                c_valid_reg;
  reg                                c_waiting_reg;  // other slot holds the next beat
  reg                                c_slot_reg;  // slot of the beat being admitted
  reg                                c_marker_reg;
  reg                                c_read_error_reg;
  reg  [                  LANES-1:0] c_remaining_reg;
  reg  [ LANES*BANK_INDEX_WIDTH-1:0] c_bank_reg;
  reg  [                  LANES-1:0] c_left;
  reg  [                  LANES-1:0] c_admit;
  wire                               c_done;
  wire                               c_free = !c_valid_reg || c_done;
  wire                               b_take = b_valid_reg && !c_waiting_reg;

  // waiting beat
  reg                                wait_marker_reg;
  reg                                wait_read_error_reg;
  reg  [                  LANES-1:0] wait_keep_reg;
  reg  [ LANES*BANK_INDEX_WIDTH-1:0] wait_bank_reg;

  // payload slots
  reg  [    2*LANES*MERGE_WIDTH-1:0] slot_weight_reg;
  reg  [2*LANES*BANK_ADDR_WIDTH-1:0] slot_addr_reg;
  reg  [                4*LANES-1:0] slot_side_lane_reg;
  wire [                        1:0] slot_open;

  assign b_free = !(b_valid_reg && c_waiting_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg     <= 1'b0;
      c_waiting_reg   <= 1'b0;
      c_slot_reg      <= 1'b0;
      c_remaining_reg <= {LANES{1'b0}};
    end else if (!c_valid_reg) begin
      c_valid_reg     <= b_take;
      c_remaining_reg <= b_take ? b_keep : {LANES{1'b0}};
    end else if (c_done) begin
      c_valid_reg     <= c_waiting_reg || b_take;
      c_waiting_reg   <= 1'b0;
      c_slot_reg      <= !c_slot_reg;
      c_remaining_reg <= c_waiting_reg ? wait_keep_reg : (b_take ? b_keep : {LANES{1'b0}});
    end else begin
      c_waiting_reg   <= c_waiting_reg || b_take;
      c_remaining_reg <= c_left;
    end
  end

  always @(posedge clk) begin
    if (c_free) begin
      c_marker_reg     <= c_waiting_reg ? wait_marker_reg : b_marker_reg;
      c_read_error_reg <= c_waiting_reg ? wait_read_error_reg : b_read_error_reg;
      c_bank_reg       <= c_waiting_reg ? wait_bank_reg : b_bank;
    end
  end

  always @(posedge clk) begin
    if (!c_waiting_reg) begin
      wait_marker_reg     <= b_marker_reg;
      wait_read_error_reg <= b_read_error_reg;
      wait_keep_reg       <= b_keep;
      wait_bank_reg       <= b_bank;
    end
  end

  assign slot_open[0] = c_slot_reg ? !c_waiting_reg : !c_valid_reg;
  assign slot_open[1] = c_slot_reg ? !c_valid_reg : !c_waiting_reg;

  always @(posedge clk) begin : slots
    integer slot;

    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (slot_open[slot]) begin
        slot_weight_reg[slot*LANES*MERGE_WIDTH+:LANES*MERGE_WIDTH]       <= b_merged;
        slot_addr_reg[slot*LANES*BANK_ADDR_WIDTH+:LANES*BANK_ADDR_WIDTH] <= b_addr;
        slot_side_lane_reg[slot*2*LANES+:2*LANES]                        <= b_side_lane;
      end
    end
  end

  wire [    LANES*MERGE_WIDTH-1:0] c_weight = slot_weight_reg[c_slot_reg*LANES*MERGE_WIDTH+:LANES*MERGE_WIDTH];
  wire [LANES*BANK_ADDR_WIDTH-1:0] c_addr =
      slot_addr_reg[c_slot_reg*LANES*BANK_ADDR_WIDTH+:LANES*BANK_ADDR_WIDTH];
  wire [2*LANES-1:0] c_side_lane = slot_side_lane_reg[c_slot_reg*2*LANES+:2*LANES];

  // Bit l*LANES+k, k < l: lanes k and l go to one bank.
  reg [LANES*LANES-1:0] c_below;

  always @* begin : bank_match
    integer lane;
    integer other;

    c_below = {LANES * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (other = 0; other < lane; other = other + 1) begin
        c_below[lane*LANES+other] = (c_bank_reg[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] ==
                                     c_bank_reg[other*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH]);
      end
    end
  end

  // RANKS
  // A lane's rank is the number of remaining lanes below it that go to its bank, so the lanes
  // of one bank hold ranks 0, 1, 2 and so on.
  reg [LANES*RANK_WIDTH-1:0] c_rank;
  reg [      RANK_WIDTH-1:0] rank;

  always @* begin : ranks
    integer lane;
    integer other;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rank = {RANK_WIDTH{1'b0}};
      for (other = 0; other < lane; other = other + 1) begin
        rank = rank + {{(RANK_WIDTH - 1) {1'b0}}, c_remaining_reg[other] && c_below[lane*LANES+other]};
      end
      c_rank[lane*RANK_WIDTH+:RANK_WIDTH] = rank;
    end
  end

  // Bit (b*PUSH_PORTS+r)*LANES+l: lane l holds rank r of bank b. Lane l has at most l lanes
  // below it, so the terms with l < r are left out and the crossbar loses those inputs.
  reg [BANKS*PUSH_PORTS*LANES-1:0] rank_lanes;

  always @* begin : rank_select
    integer bank;
    integer port;
    integer lane;

    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (port = 0; port < PUSH_PORTS; port = port + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          rank_lanes[(bank*PUSH_PORTS+port)*LANES+lane] = (lane >= port) && c_remaining_reg[lane] &&
              (c_bank_reg[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] == bank[BANK_INDEX_WIDTH-1:0]) &&
              (c_rank[lane*RANK_WIDTH+:RANK_WIDTH] == port[RANK_WIDTH-1:0]);
        end
      end
    end
  end

  // ADMISSION
  // A queue takes its ranks below its space, and the rank equal to the space when the bank
  // pops in the same cycle. Lanes not taken stay and try again in the next cycle.
  wire [BANKS*PUSH_PORTS-1:0] rank_taken;
  wire [           BANKS-1:0] queue_marker_room;
  // Space and occupancy are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*FREE_WIDTH-1:0] queue_free;
  wire [BANKS*FREE_WIDTH-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        marker_room = &queue_marker_room;
  wire                        c_marker_push;

  always @* begin : admission
    integer lane;
    integer slot;

    c_admit = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (slot = 0; slot < BANKS * PUSH_PORTS; slot = slot + 1) begin
        c_admit[lane] = c_admit[lane] || (rank_lanes[slot*LANES+lane] && rank_taken[slot]);
      end
    end
    c_left = c_remaining_reg & ~c_admit;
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
  // Each side class has one group, so at most one lane of each class is selected.
  reg [              1:0] side_valid_reg;
  reg                     side_set_reg;
  reg [2*MERGE_WIDTH-1:0] side_weight_reg;
  reg [              1:0] c_side_valid;
  reg [2*MERGE_WIDTH-1:0] c_side_weight;

  always @* begin : side_select
    integer lane;
    integer side_class;

    c_side_valid  = 2'b00;
    c_side_weight = {2 * MERGE_WIDTH{1'b0}};
    for (side_class = 0; side_class < 2; side_class = side_class + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        c_side_valid[side_class] = c_side_valid[side_class] || c_side_lane[2*lane+side_class];
        c_side_weight[side_class*MERGE_WIDTH+:MERGE_WIDTH] =
            c_side_weight[side_class*MERGE_WIDTH+:MERGE_WIDTH] |
            ({MERGE_WIDTH{c_side_lane[2*lane+side_class]}} &
             c_weight[lane*MERGE_WIDTH+:MERGE_WIDTH]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 2'b00;
    end else begin
      side_valid_reg <= (c_done && !c_marker_reg) ? c_side_valid : 2'b00;
    end
  end

  always @(posedge clk) begin
    side_set_reg    <= set_reg;
    side_weight_reg <= c_side_weight;
  end

  assign side_valid  = side_valid_reg;
  assign side_set    = side_set_reg;
  assign side_weight = side_weight_reg;

  // BANK QUEUES
  reg [LANES*PAYLOAD_WIDTH-1:0] lane_payload;

  always @* begin : payloads
    integer lane;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_payload[lane*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = {
        c_addr[lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH], c_weight[lane*MERGE_WIDTH+:MERGE_WIDTH]
      };
    end
  end

  genvar queue;
  generate
    for (queue = 0; queue < BANKS; queue = queue + 1) begin : g_queue
      wire [ENTRY_WIDTH-1:0] entry;

      csw_conflict_queue #(
          .LANES(LANES),
          .PAYLOAD_WIDTH(PAYLOAD_WIDTH),
          .PORTS(PUSH_PORTS),
          .DEPTH(QUEUE_DEPTH),
          .SLOT_WIDTH(SLOT_WIDTH),
          .FREE_WIDTH(FREE_WIDTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .rank_lanes(rank_lanes[queue*PUSH_PORTS*LANES+:PUSH_PORTS*LANES]),
          .lane_payload(lane_payload),
          .push_set(set_reg),
          .rank_taken(rank_taken[queue*PUSH_PORTS+:PUSH_PORTS]),
          .push_marker(c_marker_push),
          .marker_read_error(c_read_error_reg),
          .marker_room(queue_marker_room[queue]),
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
