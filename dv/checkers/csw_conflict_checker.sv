// Assertions on the conflict unit's streams, bank queues and set bits.
`include "csw_defs.vh"

module csw_conflict_checker #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    parameter BIN_INDEX_WIDTH = $clog2(SHARED_BINS),
    parameter BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS),
    parameter UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES),
    parameter MERGE_WIDTH = UPDATE_WIDTH + $clog2(LANES),
    parameter QUEUE_DEPTH = 8,
    parameter FREE_WIDTH = 4
) (
    input wire clk,
    input wire rst_n,

    // ACCUMULATE UPDATES
    input wire                             acc_valid,
    input wire                             acc_ready,
    input wire                             acc_marker,
    input wire                             acc_read_error,
    input wire [                LANES-1:0] acc_lane_valid,
    input wire [              2*LANES-1:0] acc_side,
    input wire [LANES*BIN_INDEX_WIDTH-1:0] acc_bin,
    input wire [   LANES*UPDATE_WIDTH-1:0] acc_weight,

    // BANK QUEUES
    input wire [                BANKS-1:0] bank_valid,
    input wire [                BANKS-1:0] bank_ready,
    input wire [                BANKS-1:0] bank_marker,
    input wire [                BANKS-1:0] bank_read_error,
    input wire [                BANKS-1:0] bank_set,
    input wire [BANKS*BANK_ADDR_WIDTH-1:0] bank_addr,
    input wire [    BANKS*MERGE_WIDTH-1:0] bank_weight,

    // SIDE BINS
    input wire [              1:0] side_valid,
    input wire                     side_set,
    input wire [2*MERGE_WIDTH-1:0] side_weight,

    // INTERNAL
    input wire [BANKS*FREE_WIDTH-1:0] queue_count,
    input wire [BANKS*FREE_WIDTH-1:0] queue_free,
    input wire                        c_marker_push,
    input wire                        set_reg,

    // STAGE C SLOTS
    input wire b_valid_reg,
    input wire c_valid_reg,
    input wire c_waiting_reg,
    input wire c_done
);

  localparam PUSH_PORTS = (LANES < 4) ? LANES : 4;

  // INPUT HANDSHAKE
  // Hold checks compare with a registered copy of the payload rather than $stable.
  localparam INPUT_WIDTH = 2 + 3 * LANES + LANES * BIN_INDEX_WIDTH + LANES * UPDATE_WIDTH;
  wire [INPUT_WIDTH-1:0] acc_payload = {
    acc_marker, acc_read_error, acc_lane_valid, acc_side, acc_bin, acc_weight
  };
  reg [INPUT_WIDTH-1:0] acc_payload_reg;
  reg acc_waiting_reg;

  always @(posedge clk) begin
    acc_payload_reg <= acc_payload;
    acc_waiting_reg <= rst_n && acc_valid && !acc_ready;
  end

  acc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_waiting_reg |-> acc_valid && acc_payload == acc_payload_reg);

  acc_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && acc_marker |-> acc_lane_valid == {LANES{1'b0}});

  acc_read_error_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid && acc_read_error |-> acc_marker);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      acc_one_side :
      assert property (@(posedge clk) disable iff (!rst_n)
          acc_valid && acc_lane_valid[lane] |-> acc_side[2*lane+:2] != 2'b11);
    end
  endgenerate

  // RESET
  // A reset edge leaves every stream idle in the next cycle.
  reset_idle :
  assert property (@(posedge clk)
      !rst_n |=> !acc_ready && bank_valid == {BANKS{1'b0}} && side_valid == 2'b00);

  // STAGE C SLOTS
  // Stage B advances on registered slot state, so the waiting slot must hold its beat until the
  // beat in front of it leaves.
  waiting_behind_active :
  assert property (@(posedge clk) disable iff (!rst_n) c_waiting_reg |-> c_valid_reg);

  waiting_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_waiting_reg && !c_done |=> c_waiting_reg && c_valid_reg);

  waiting_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n) c_waiting_reg && c_done |=> c_valid_reg);

  b_held_behind_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_reg && c_waiting_reg |=> b_valid_reg);

  // SIDE UPDATES
  side_set_current :
  assert property (@(posedge clk) disable iff (!rst_n) side_valid != 2'b00 |-> side_set == $past(
      set_reg
  ));

  side_underflow_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_valid[`CSW_SIDE_UNDERFLOW] |-> side_weight[0+:MERGE_WIDTH] != {MERGE_WIDTH{1'b0}});

  side_overflow_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_valid[`CSW_SIDE_OVERFLOW] |->
      side_weight[MERGE_WIDTH+:MERGE_WIDTH] != {MERGE_WIDTH{1'b0}});

  // SET BIT PER BANK
  // The set of the entry at a bank's head flips after each marker the bank pops.
  reg [BANKS-1:0] expected_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_set_reg <= {BANKS{1'b0}};
    end else begin
      expected_set_reg <= expected_set_reg ^ (bank_valid & bank_ready & bank_marker);
    end
  end

  // BANK QUEUES
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [FREE_WIDTH-1:0] count = queue_count[bank*FREE_WIDTH+:FREE_WIDTH];
      wire [FREE_WIDTH-1:0] free = queue_free[bank*FREE_WIDTH+:FREE_WIDTH];
      wire [BANK_ADDR_WIDTH+MERGE_WIDTH+2:0] payload = {
        bank_marker[bank],
        bank_read_error[bank],
        bank_set[bank],
        bank_addr[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
        bank_weight[bank*MERGE_WIDTH+:MERGE_WIDTH]
      };

      reg [BANK_ADDR_WIDTH+MERGE_WIDTH+2:0] payload_reg;
      reg waiting_reg;

      always @(posedge clk) begin
        payload_reg <= payload;
        waiting_reg <= rst_n && bank_valid[bank] && !bank_ready[bank];
      end

      bank_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_reg |-> bank_valid[bank] && payload == payload_reg);

      // An undriven or unreset input of a queue shows here first.
      bank_state_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
          {count, free, bank_valid[bank], bank_ready[bank]}
      ));

      // A queue takes at most PUSH_PORTS lane entries or one marker a cycle.
      reg [FREE_WIDTH:0] count_reg;
      reg                pop_reg;

      always @(posedge clk) begin
        count_reg <= {1'b0, count};
        pop_reg   <= bank_valid[bank] && bank_ready[bank];
      end

      bank_push_bound :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) |-> {1'b0, count} + pop_reg <= count_reg + PUSH_PORTS);

      bank_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) count <= QUEUE_DEPTH);

      bank_free_bound :
      assert property (@(posedge clk) disable iff (!rst_n) free <= QUEUE_DEPTH);

      bank_valid_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_valid[bank] == (count != {FREE_WIDTH{1'b0}}));

      // A marker needs room in every queue, so each queue takes it.
      bank_marker_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          c_marker_push |-> free != {FREE_WIDTH{1'b0}});

      bank_set_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_valid[bank] |-> bank_set[bank] == expected_set_reg[bank]);

      bank_read_error_on_marker :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_valid[bank] && bank_read_error[bank] |-> bank_marker[bank]);

      bank_weight_nonzero :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_valid[bank] && !bank_marker[bank] |->
          bank_weight[bank*MERGE_WIDTH+:MERGE_WIDTH] != {MERGE_WIDTH{1'b0}});
    end
  endgenerate

endmodule
