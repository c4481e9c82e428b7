// Conflict unit at two lanes, two banks and eight bins, with a ghost account per job and bin.
`include "csw_defs.vh"

module csw_conflict_formal #(
    parameter LANES = 2,
    parameter SHARED_BINS = 8,
    parameter BANKS = 2,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    parameter ACCOUNT_WIDTH = 26,
    parameter JOB_WIDTH = 3,
    // bits 0 to 3 skid, B, C and side accounts, 4 ledger, 5 bank queues, 6 total
    parameter CHECK_ACCOUNT = 127,
    parameter CHECK_ORDER = 1
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire                                 acc_valid,
    input wire                                 acc_marker,
    input wire                                 acc_read_error,
    input wire [                    LANES-1:0] acc_lane_valid,
    input wire [                  2*LANES-1:0] acc_side,
    input wire [LANES*$clog2(SHARED_BINS)-1:0] acc_bin,
    input wire [LANES*(PRIV_WIDTH+$clog2(LANES))-1:0] acc_weight,
    input wire [                    BANKS-1:0] bank_ready,
    input wire                                 watch_set,
    input wire [                          3:0] watch_account
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_INDEX_WIDTH = $clog2(BANKS);
  localparam BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS);
  localparam UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES);
  localparam MERGE_WIDTH = UPDATE_WIDTH + $clog2(LANES);
  localparam INPUT_WIDTH = 2 + 3 * LANES + LANES * BIN_INDEX_WIDTH + LANES * UPDATE_WIDTH;
  localparam ENTRY_WIDTH = 3 + BANK_ADDR_WIDTH + MERGE_WIDTH;
  localparam QUEUE_DEPTH = 8;
  localparam SLOT_WIDTH = 3;
  localparam FREE_WIDTH = 4;
  localparam UNDERFLOW_ACCOUNT = SHARED_BINS;
  localparam OVERFLOW_ACCOUNT = SHARED_BINS + 1;

  // UNIT UNDER PROOF
  wire                             acc_ready;
  wire [                BANKS-1:0] bank_valid;
  wire [                BANKS-1:0] bank_marker;
  wire [                BANKS-1:0] bank_read_error;
  wire [                BANKS-1:0] bank_set;
  wire [BANKS*BANK_ADDR_WIDTH-1:0] bank_addr;
  wire [    BANKS*MERGE_WIDTH-1:0] bank_weight;
  wire [                      1:0] side_valid;
  wire                             side_set;
  wire [        2*MERGE_WIDTH-1:0] side_weight;

  csw_conflict #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_WIDTH(PRIV_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight)
  );

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
`define CSW_FORMAL_FAIL
`else
`define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // RESET
  reg started_reg = 1'b0;
  reg watch_set_reg;
  reg [3:0] watch_account_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_set_reg <= watch_set;
    watch_account_reg <= watch_account;
  end

  wire checking = rst_n && started_reg;

`ifdef FORMAL
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end
`endif

  // INPUT RULES
  // A lane carries at most one side bit. The watched job and account are fixed for the run.
  reg lanes_legal;
  integer rule_lane;

  always @(*) begin
    lanes_legal = 1'b1;
    for (rule_lane = 0; rule_lane < LANES; rule_lane = rule_lane + 1) begin
      if (acc_side[2*rule_lane+:2] == 2'b11) begin
        lanes_legal = 1'b0;
      end
    end
  end

  assume_lanes : assume property (@(posedge clk) lanes_legal) `CSW_FORMAL_FAIL;
  assume_watch : assume property (@(posedge clk) !started_reg ||
      (watch_set == watch_set_reg && watch_account == watch_account_reg)) `CSW_FORMAL_FAIL;

  // HANDSHAKES
  wire acc_fire = acc_valid && acc_ready;
  wire [BANKS-1:0] bank_fire = bank_valid & bank_ready;

  // ACCOUNT HELPERS
  function [3:0] account_of;
    input [1:0] side;
    input [BIN_INDEX_WIDTH-1:0] bin;
    begin
      if (side[`CSW_SIDE_UNDERFLOW]) begin
        account_of = UNDERFLOW_ACCOUNT;
      end else if (side[`CSW_SIDE_OVERFLOW]) begin
        account_of = OVERFLOW_ACCOUNT;
      end else begin
        account_of = bin;
      end
    end
  endfunction

  function [ACCOUNT_WIDTH-1:0] widen_update;
    input [UPDATE_WIDTH-1:0] weight;
    begin
      widen_update = $signed(weight);
    end
  endfunction

  function [ACCOUNT_WIDTH-1:0] widen_merge;
    input [MERGE_WIDTH-1:0] weight;
    begin
      widen_merge = $signed(weight);
    end
  endfunction

  // JOB COUNTS
  // Jobs are counted at the input, at stage C (markers pushed into the queues) and at each
  // bank output (markers popped).
  reg [JOB_WIDTH-1:0] jobs_in_reg;
  reg [JOB_WIDTH-1:0] jobs_pushed_reg;
  reg [JOB_WIDTH-1:0] jobs_popped_reg[0:BANKS-1];
  integer count_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_in_reg <= {JOB_WIDTH{1'b0}};
      jobs_pushed_reg <= {JOB_WIDTH{1'b0}};
      for (count_bank = 0; count_bank < BANKS; count_bank = count_bank + 1) begin
        jobs_popped_reg[count_bank] <= {JOB_WIDTH{1'b0}};
      end
    end else begin
      jobs_in_reg <= jobs_in_reg + (acc_fire && acc_marker);
      jobs_pushed_reg <= jobs_pushed_reg + dut.c_marker_push;
      for (count_bank = 0; count_bank < BANKS; count_bank = count_bank + 1) begin
        jobs_popped_reg[count_bank] <= jobs_popped_reg[count_bank] +
            (bank_fire[count_bank] && bank_marker[count_bank]);
      end
    end
  end

  // WATCHED ACCOUNT
  // The balance adds the weights of the watched set and account that enter on acc_*, in
  // the set of the job after the markers already accepted, and takes off those that leave
  // on bank_* and side_* with the same set bit.
  reg [ACCOUNT_WIDTH-1:0] balance_reg;
  reg [ACCOUNT_WIDTH-1:0] balance_next;
  integer flow_lane;
  integer flow_bank;
  integer flow_class;

  always @(*) begin
    balance_next = balance_reg;
    if (acc_fire && !acc_marker && jobs_in_reg[0] == watch_set_reg) begin
      for (flow_lane = 0; flow_lane < LANES; flow_lane = flow_lane + 1) begin
        if (acc_lane_valid[flow_lane] &&
            account_of(acc_side[2*flow_lane+:2],
                       acc_bin[flow_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]) == watch_account_reg) begin
          balance_next = balance_next + widen_update(acc_weight[flow_lane*UPDATE_WIDTH+:UPDATE_WIDTH]);
        end
      end
    end
    for (flow_bank = 0; flow_bank < BANKS; flow_bank = flow_bank + 1) begin
      if (bank_fire[flow_bank] && !bank_marker[flow_bank] && bank_set[flow_bank] == watch_set_reg &&
          {bank_addr[flow_bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
           flow_bank[BANK_INDEX_WIDTH-1:0]} == watch_account_reg) begin
        balance_next = balance_next - widen_merge(bank_weight[flow_bank*MERGE_WIDTH+:MERGE_WIDTH]);
      end
    end
    for (flow_class = 0; flow_class < 2; flow_class = flow_class + 1) begin
      if (side_valid[flow_class] && side_set == watch_set_reg &&
          UNDERFLOW_ACCOUNT + flow_class == watch_account_reg) begin
        balance_next = balance_next - widen_merge(side_weight[flow_class*MERGE_WIDTH+:MERGE_WIDTH]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      balance_reg <= {ACCOUNT_WIDTH{1'b0}};
    end else begin
      balance_reg <= balance_next;
    end
  end

  // HELD IN THE UNIT
  // Jobs of the stages, oldest first: the stage C beat being admitted, the stage C beat
  // waiting behind it, stage B, the skid main and spare entries.
  wire c_marker_held = dut.c_valid_reg && dut.c_marker_reg;
  wire wait_marker_held = dut.c_waiting_reg && dut.wait_marker_reg;
  wire b_marker_held = dut.b_valid_reg && dut.b_marker_reg;
  wire main_valid = dut.u_input.main_valid_reg;
  wire spare_valid = dut.u_input.spare_valid_reg;
  wire [INPUT_WIDTH-1:0] main_data = dut.u_input.main_data_reg;
  wire [INPUT_WIDTH-1:0] spare_data = dut.u_input.spare_data_reg;
  wire main_marker_held = main_valid && main_data[INPUT_WIDTH-1];
  wire spare_marker_held = spare_valid && spare_data[INPUT_WIDTH-1];
  wire [JOB_WIDTH-1:0] c_job = jobs_pushed_reg;
  wire [JOB_WIDTH-1:0] wait_job = c_job + c_marker_held;
  wire [JOB_WIDTH-1:0] b_job = wait_job + wait_marker_held;
  wire [JOB_WIDTH-1:0] main_job = b_job + b_marker_held;
  wire [JOB_WIDTH-1:0] spare_job = main_job + main_marker_held;
  wire [JOB_WIDTH-1:0] input_job = spare_job + spare_marker_held;

  // stage C slots, the one being admitted and the waiting one
  wire [LANES*MERGE_WIDTH-1:0] c_weight = dut.c_weight;
  wire [LANES*BANK_ADDR_WIDTH-1:0] c_addr = dut.c_addr;
  wire [2*LANES-1:0] c_side_lane = dut.c_side_lane;
  wire wait_slot = !dut.c_slot_reg;
  wire [LANES*MERGE_WIDTH-1:0] wait_weight =
      dut.slot_weight_reg[wait_slot*LANES*MERGE_WIDTH+:LANES*MERGE_WIDTH];
  wire [LANES*BANK_ADDR_WIDTH-1:0] wait_addr =
      dut.slot_addr_reg[wait_slot*LANES*BANK_ADDR_WIDTH+:LANES*BANK_ADDR_WIDTH];
  wire [2*LANES-1:0] wait_side_lane = dut.slot_side_lane_reg[wait_slot*2*LANES+:2*LANES];

  // queue state by bank number
  wire [SLOT_WIDTH-1:0] queue_head[0:BANKS-1];
  wire [SLOT_WIDTH-1:0] queue_tail[0:BANKS-1];
  wire [FREE_WIDTH-1:0] queue_count[0:BANKS-1];
  wire [ENTRY_WIDTH-1:0] queue_storage[0:BANKS-1][0:QUEUE_DEPTH-1];

  genvar queue;
  genvar slot;
  generate
    for (queue = 0; queue < BANKS; queue = queue + 1) begin : g_queue
      assign queue_head[queue] = dut.g_queue[queue].u_queue.head_reg;
      assign queue_tail[queue] = dut.g_queue[queue].u_queue.tail_reg;
      assign queue_count[queue] = dut.g_queue[queue].u_queue.count_reg;
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_slot
        assign queue_storage[queue][slot] = dut.g_queue[queue].u_queue.storage[slot];
      end
    end
  endgenerate

  reg [ACCOUNT_WIDTH-1:0] held;
  reg [ACCOUNT_WIDTH-1:0] held_skid;
  reg [ACCOUNT_WIDTH-1:0] held_b;
  reg [ACCOUNT_WIDTH-1:0] held_c;
  reg [ACCOUNT_WIDTH-1:0] held_side;
  reg [ACCOUNT_WIDTH-1:0] held_queue;
  reg [BANKS*ACCOUNT_WIDTH-1:0] held_bank;  // per bank queue
  reg [FREE_WIDTH-1:0] queue_markers[0:BANKS-1];
  reg [ENTRY_WIDTH-1:0] slot_entry;
  reg [SLOT_WIDTH-1:0] slot_age;
  integer held_lane;
  integer held_bank_index;
  integer held_slot;
  integer held_class;

  function [ACCOUNT_WIDTH-1:0] skid_sum;
    input [INPUT_WIDTH-1:0] data;
    input [3:0] account;
    integer lane;
    reg [LANES-1:0] lane_valid;
    reg [2*LANES-1:0] side;
    reg [LANES*BIN_INDEX_WIDTH-1:0] bin;
    reg [LANES*UPDATE_WIDTH-1:0] weight;
    begin
      lane_valid = data[INPUT_WIDTH-3-:LANES];
      side = data[INPUT_WIDTH-3-LANES-:2*LANES];
      bin = data[LANES*UPDATE_WIDTH+:LANES*BIN_INDEX_WIDTH];
      weight = data[LANES*UPDATE_WIDTH-1:0];
      skid_sum = {ACCOUNT_WIDTH{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (!data[INPUT_WIDTH-1] && lane_valid[lane] &&
            account_of(side[2*lane+:2], bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]) == account) begin
          skid_sum = skid_sum + widen_update(weight[lane*UPDATE_WIDTH+:UPDATE_WIDTH]);
        end
      end
    end
  endfunction

  always @(*) begin
    held_skid = {ACCOUNT_WIDTH{1'b0}};
    held_b = {ACCOUNT_WIDTH{1'b0}};
    held_c = {ACCOUNT_WIDTH{1'b0}};
    held_side = {ACCOUNT_WIDTH{1'b0}};
    held_queue = {ACCOUNT_WIDTH{1'b0}};

    // skid buffer
    if (main_valid && main_job[0] == watch_set_reg) begin
      held_skid = held_skid + skid_sum(main_data, watch_account_reg);
    end
    if (spare_valid && spare_job[0] == watch_set_reg) begin
      held_skid = held_skid + skid_sum(spare_data, watch_account_reg);
    end

    // stage B heads, as carry-save pairs
    if (dut.b_valid_reg && b_job[0] == watch_set_reg) begin
      for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
        if (dut.b_head_reg[held_lane] &&
            account_of(dut.b_side_reg[2*held_lane+:2],
                       dut.b_bin_reg[held_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]) == watch_account_reg) begin
          held_b = held_b + widen_merge(dut.b_sum_reg[held_lane*MERGE_WIDTH+:MERGE_WIDTH] +
                                    dut.b_carry_reg[held_lane*MERGE_WIDTH+:MERGE_WIDTH]);
        end
      end
    end

    // stage C lanes not yet admitted, and its side lanes
    if (dut.c_valid_reg && c_job[0] == watch_set_reg) begin
      for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
        if (dut.c_remaining_reg[held_lane] &&
            {c_addr[held_lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
             dut.c_bank_reg[held_lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH]} == watch_account_reg) begin
          held_c = held_c + widen_merge(c_weight[held_lane*MERGE_WIDTH+:MERGE_WIDTH]);
        end
        for (held_class = 0; held_class < 2; held_class = held_class + 1) begin
          if (!dut.c_marker_reg && c_side_lane[2*held_lane+held_class] &&
              UNDERFLOW_ACCOUNT + held_class == watch_account_reg) begin
            held_c = held_c + widen_merge(c_weight[held_lane*MERGE_WIDTH+:MERGE_WIDTH]);
          end
        end
      end
    end

    // stage C waiting beat, all its kept lanes and side lanes
    if (dut.c_waiting_reg && wait_job[0] == watch_set_reg) begin
      for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
        if (dut.wait_keep_reg[held_lane] &&
            {wait_addr[held_lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
             dut.wait_bank_reg[held_lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH]} == watch_account_reg) begin
          held_c = held_c + widen_merge(wait_weight[held_lane*MERGE_WIDTH+:MERGE_WIDTH]);
        end
        for (held_class = 0; held_class < 2; held_class = held_class + 1) begin
          if (!dut.wait_marker_reg && wait_side_lane[2*held_lane+held_class] &&
              UNDERFLOW_ACCOUNT + held_class == watch_account_reg) begin
            held_c = held_c + widen_merge(wait_weight[held_lane*MERGE_WIDTH+:MERGE_WIDTH]);
          end
        end
      end
    end

    // side outputs of this cycle
    for (held_class = 0; held_class < 2; held_class = held_class + 1) begin
      if (side_valid[held_class] && side_set == watch_set_reg &&
          UNDERFLOW_ACCOUNT + held_class == watch_account_reg) begin
        held_side = held_side + widen_merge(side_weight[held_class*MERGE_WIDTH+:MERGE_WIDTH]);
      end
    end

    // bank queues
    for (held_bank_index = 0; held_bank_index < BANKS; held_bank_index = held_bank_index + 1) begin
      queue_markers[held_bank_index] = {FREE_WIDTH{1'b0}};
      held_bank[held_bank_index*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] = {ACCOUNT_WIDTH{1'b0}};
      for (held_slot = 0; held_slot < QUEUE_DEPTH; held_slot = held_slot + 1) begin
        slot_entry = queue_storage[held_bank_index][held_slot];
        slot_age = held_slot[SLOT_WIDTH-1:0] - queue_head[held_bank_index];
        if ({1'b0, slot_age} < queue_count[held_bank_index]) begin
          if (slot_entry[ENTRY_WIDTH-1]) begin
            queue_markers[held_bank_index] = queue_markers[held_bank_index] + 1'b1;
          end else if (slot_entry[ENTRY_WIDTH-3] == watch_set_reg &&
                       {slot_entry[MERGE_WIDTH+:BANK_ADDR_WIDTH],
                        held_bank_index[BANK_INDEX_WIDTH-1:0]} == watch_account_reg) begin
            held_bank[held_bank_index*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] =
                held_bank[held_bank_index*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] + widen_merge(slot_entry[0+:MERGE_WIDTH]);
          end
        end
      end
    end
    for (held_bank_index = 0; held_bank_index < BANKS; held_bank_index = held_bank_index + 1) begin
      held_queue = held_queue + held_bank[held_bank_index*ACCOUNT_WIDTH+:ACCOUNT_WIDTH];
    end
    held = held_skid + held_b + held_c + held_side + held_queue;
  end

  // STAGE ACCOUNTS
  // The same balance kept per stage from the transfers between stages, so that each stage
  // can be checked on its own: skid buffer, stage B, stage C, side output, bank queues.
  reg [ACCOUNT_WIDTH-1:0] entering;
  reg [ACCOUNT_WIDTH-1:0] into_b;
  reg [ACCOUNT_WIDTH-1:0] into_c;
  reg [ACCOUNT_WIDTH-1:0] admitted;
  reg [ACCOUNT_WIDTH-1:0] side_issued;
  reg [ACCOUNT_WIDTH-1:0] side_left;
  reg [ACCOUNT_WIDTH-1:0] skid_balance_reg;
  reg [ACCOUNT_WIDTH-1:0] b_balance_reg;
  reg [ACCOUNT_WIDTH-1:0] c_balance_reg;
  reg [ACCOUNT_WIDTH-1:0] side_balance_reg;
  reg [BANKS*ACCOUNT_WIDTH-1:0] admitted_bank;
  reg [BANKS*ACCOUNT_WIDTH-1:0] popped_bank;
  reg [BANKS*ACCOUNT_WIDTH-1:0] queue_balance_reg;  // per bank
  integer transfer_lane;
  integer transfer_bank;
  integer transfer_class;
  integer balance_bank;

  always @(*) begin
    entering = {ACCOUNT_WIDTH{1'b0}};
    if (acc_fire && input_job[0] == watch_set_reg) begin
      entering = skid_sum({acc_marker, acc_read_error, acc_lane_valid, acc_side, acc_bin, acc_weight},
                          watch_account_reg);
    end

    into_b = {ACCOUNT_WIDTH{1'b0}};
    if (dut.b_free && main_valid && main_job[0] == watch_set_reg) begin
      into_b = skid_sum(main_data, watch_account_reg);
    end

    into_c = {ACCOUNT_WIDTH{1'b0}};
    if (dut.b_take) begin
      into_c = held_b;
    end

    admitted = {ACCOUNT_WIDTH{1'b0}};
    admitted_bank = {BANKS * ACCOUNT_WIDTH{1'b0}};
    side_issued = {ACCOUNT_WIDTH{1'b0}};
    if (dut.c_valid_reg && c_job[0] == watch_set_reg) begin
      for (transfer_lane = 0; transfer_lane < LANES; transfer_lane = transfer_lane + 1) begin
        if (dut.c_admit[transfer_lane] &&
            {c_addr[transfer_lane*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
             dut.c_bank_reg[transfer_lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH]} == watch_account_reg) begin
          admitted = admitted + widen_merge(c_weight[transfer_lane*MERGE_WIDTH+:MERGE_WIDTH]);
          for (transfer_bank = 0; transfer_bank < BANKS; transfer_bank = transfer_bank + 1) begin
            if (dut.c_bank_reg[transfer_lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH] == transfer_bank) begin
              admitted_bank[transfer_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] =
                  admitted_bank[transfer_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] +
                  widen_merge(c_weight[transfer_lane*MERGE_WIDTH+:MERGE_WIDTH]);
            end
          end
        end
      end
      for (transfer_lane = 0; transfer_lane < LANES; transfer_lane = transfer_lane + 1) begin
        for (transfer_class = 0; transfer_class < 2; transfer_class = transfer_class + 1) begin
          if (dut.c_done && !dut.c_marker_reg && c_side_lane[2*transfer_lane+transfer_class] &&
              UNDERFLOW_ACCOUNT + transfer_class == watch_account_reg) begin
            side_issued = side_issued + widen_merge(c_weight[transfer_lane*MERGE_WIDTH+:MERGE_WIDTH]);
          end
        end
      end
    end

    popped_bank = {BANKS * ACCOUNT_WIDTH{1'b0}};
    for (transfer_bank = 0; transfer_bank < BANKS; transfer_bank = transfer_bank + 1) begin
      if (bank_fire[transfer_bank] && !bank_marker[transfer_bank] && bank_set[transfer_bank] == watch_set_reg &&
          {bank_addr[transfer_bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
           transfer_bank[BANK_INDEX_WIDTH-1:0]} == watch_account_reg) begin
        popped_bank[transfer_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] =
            widen_merge(bank_weight[transfer_bank*MERGE_WIDTH+:MERGE_WIDTH]);
      end
    end
    side_left = held_side;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_balance_reg <= {ACCOUNT_WIDTH{1'b0}};
      b_balance_reg <= {ACCOUNT_WIDTH{1'b0}};
      c_balance_reg <= {ACCOUNT_WIDTH{1'b0}};
      side_balance_reg <= {ACCOUNT_WIDTH{1'b0}};
      queue_balance_reg <= {BANKS * ACCOUNT_WIDTH{1'b0}};
    end else begin
      skid_balance_reg <= skid_balance_reg + entering - into_b;
      b_balance_reg <= b_balance_reg + into_b - into_c;
      c_balance_reg <= c_balance_reg + into_c - admitted - side_issued;
      side_balance_reg <= side_balance_reg + side_issued - side_left;
      for (balance_bank = 0; balance_bank < BANKS; balance_bank = balance_bank + 1) begin
        queue_balance_reg[balance_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] <=
            queue_balance_reg[balance_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] +
            admitted_bank[balance_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] -
            popped_bank[balance_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH];
      end
    end
  end

  // The stage balances add up to the watched balance, so with every stage account the total
  // follows.
  reg [ACCOUNT_WIDTH-1:0] ledger;
  integer ledger_bank;

  always @(*) begin
    ledger = skid_balance_reg + b_balance_reg + c_balance_reg + side_balance_reg;
    for (ledger_bank = 0; ledger_bank < BANKS; ledger_bank = ledger_bank + 1) begin
      ledger = ledger + queue_balance_reg[ledger_bank*ACCOUNT_WIDTH+:ACCOUNT_WIDTH];
    end
  end

  // SUPPORTING INVARIANTS
  // Stage contents that the accounts rely on, stated so that induction can close.
  reg stages_consistent;
  integer support_lane;
  integer support_other;
  integer support_class;

  always @(*) begin
    stages_consistent = 1'b1;
    if (!main_valid && spare_valid) begin
      stages_consistent = 1'b0;
    end
    if (b_marker_held && dut.b_head_reg != {LANES{1'b0}}) begin
      stages_consistent = 1'b0;
    end
    if (!dut.c_valid_reg && (dut.c_remaining_reg != {LANES{1'b0}} || dut.c_waiting_reg)) begin
      stages_consistent = 1'b0;
    end
    if (c_marker_held && (dut.c_remaining_reg != {LANES{1'b0}} || c_side_lane != {2 * LANES{1'b0}})) begin
      stages_consistent = 1'b0;
    end
    if (wait_marker_held && (dut.wait_keep_reg != {LANES{1'b0}} || wait_side_lane != {2 * LANES{1'b0}})) begin
      stages_consistent = 1'b0;
    end
    for (support_lane = 0; support_lane < LANES; support_lane = support_lane + 1) begin
      if ((main_valid && main_data[INPUT_WIDTH-3-LANES-2*(LANES-1-support_lane)-:2] == 2'b11) ||
          (spare_valid && spare_data[INPUT_WIDTH-3-LANES-2*(LANES-1-support_lane)-:2] == 2'b11)) begin
        stages_consistent = 1'b0;
      end
      if (dut.b_valid_reg && dut.b_side_reg[2*support_lane+:2] == 2'b11) begin
        stages_consistent = 1'b0;
      end
      if (dut.c_valid_reg && c_side_lane[2*support_lane+:2] == 2'b11) begin
        stages_consistent = 1'b0;
      end
      if (dut.c_waiting_reg && wait_side_lane[2*support_lane+:2] == 2'b11) begin
        stages_consistent = 1'b0;
      end
      if (dut.c_remaining_reg[support_lane] && c_side_lane[2*support_lane+:2] != 2'b00) begin
        stages_consistent = 1'b0;
      end
      if (dut.c_waiting_reg && dut.wait_keep_reg[support_lane] &&
          wait_side_lane[2*support_lane+:2] != 2'b00) begin
        stages_consistent = 1'b0;
      end
      for (support_other = 0; support_other < support_lane; support_other = support_other + 1) begin
        for (support_class = 0; support_class < 2; support_class = support_class + 1) begin
          if (dut.b_valid_reg && dut.b_head_reg[support_lane] && dut.b_head_reg[support_other] &&
              dut.b_side_reg[2*support_lane+support_class] &&
              dut.b_side_reg[2*support_other+support_class]) begin
            stages_consistent = 1'b0;
          end
          if (dut.c_valid_reg && c_side_lane[2*support_lane+support_class] &&
              c_side_lane[2*support_other+support_class]) begin
            stages_consistent = 1'b0;
          end
          if (dut.c_waiting_reg && wait_side_lane[2*support_lane+support_class] &&
              wait_side_lane[2*support_other+support_class]) begin
            stages_consistent = 1'b0;
          end
        end
      end
    end
  end

  // Queue pointers agree with the count, and the set bits of the queued entries change only
  // after a marker, from the set of the bank's next job up to the set bit of stage C.
  reg queues_consistent;
  reg [ENTRY_WIDTH-1:0] support_entry;
  reg support_set;
  reg [SLOT_WIDTH-1:0] support_entry_age;
  reg [SLOT_WIDTH-1:0] support_other_age;
  integer support_other_slot;
  integer support_bank;
  integer support_slot_index;

  always @(*) begin
    queues_consistent = (dut.set_reg == jobs_pushed_reg[0]);
    for (support_bank = 0; support_bank < BANKS; support_bank = support_bank + 1) begin
      if (queue_count[support_bank] > QUEUE_DEPTH ||
          queue_tail[support_bank] != queue_head[support_bank] + queue_count[support_bank][SLOT_WIDTH-1:0]) begin
        queues_consistent = 1'b0;
      end
      for (support_slot_index = 0; support_slot_index < QUEUE_DEPTH; support_slot_index = support_slot_index + 1) begin
        support_entry = queue_storage[support_bank][support_slot_index];
        support_entry_age = support_slot_index[SLOT_WIDTH-1:0] - queue_head[support_bank];
        support_set = jobs_popped_reg[support_bank][0];
        for (support_other_slot = 0; support_other_slot < QUEUE_DEPTH;
             support_other_slot = support_other_slot + 1) begin
          support_other_age = support_other_slot[SLOT_WIDTH-1:0] - queue_head[support_bank];
          if (support_other_age < support_entry_age &&
              queue_storage[support_bank][support_other_slot][ENTRY_WIDTH-1]) begin
            support_set = !support_set;
          end
        end
        if ({1'b0, support_entry_age} < queue_count[support_bank] &&
            (support_entry[ENTRY_WIDTH-3] != support_set ||
             (support_entry[ENTRY_WIDTH-1] && support_entry[0+:MERGE_WIDTH] != {MERGE_WIDTH{1'b0}}))) begin
          queues_consistent = 1'b0;
        end
      end
      support_set = jobs_popped_reg[support_bank][0] ^ queue_markers[support_bank][0];
      if (support_set != dut.set_reg) begin
        queues_consistent = 1'b0;
      end
    end
  end

  assert_stages : assert property (@(posedge clk) !checking || stages_consistent) `CSW_FORMAL_FAIL;
  assert_queues : assert property (@(posedge clk) !checking || queues_consistent) `CSW_FORMAL_FAIL;

  // CONSERVATION
  generate
    if (CHECK_ACCOUNT[0]) begin : g_skid_account
      assert_skid_account : assert property (@(posedge clk) !checking || skid_balance_reg == held_skid) `CSW_FORMAL_FAIL;
    end
    if (CHECK_ACCOUNT[1]) begin : g_b_account
      assert_b_account : assert property (@(posedge clk) !checking || b_balance_reg == held_b) `CSW_FORMAL_FAIL;
    end
    if (CHECK_ACCOUNT[2]) begin : g_c_account
      assert_c_account : assert property (@(posedge clk) !checking || c_balance_reg == held_c) `CSW_FORMAL_FAIL;
    end
    if (CHECK_ACCOUNT[3]) begin : g_side_account
      assert_side_account : assert property (@(posedge clk) !checking || side_balance_reg == held_side) `CSW_FORMAL_FAIL;
    end
    if (CHECK_ACCOUNT[4]) begin : g_ledger
      assert_ledger : assert property (@(posedge clk) !checking || balance_reg == ledger) `CSW_FORMAL_FAIL;
    end
    if (CHECK_ACCOUNT[5]) begin : g_queue_account
      for (queue = 0; queue < BANKS; queue = queue + 1) begin : g_bank
        assert_queue_account : assert property (@(posedge clk) !checking ||
            queue_balance_reg[queue*ACCOUNT_WIDTH+:ACCOUNT_WIDTH] == held_bank[queue*ACCOUNT_WIDTH+:ACCOUNT_WIDTH]) `CSW_FORMAL_FAIL;
      end
    end
    if (CHECK_ACCOUNT[6]) begin : g_total
      assert_conserved : assert property (@(posedge clk) !checking || balance_reg == held) `CSW_FORMAL_FAIL;
    end
  endgenerate

  // ORDER
  // Every bank has popped or still holds exactly the markers pushed at stage C, so a marker
  // enters every queue in the same cycle. An entry leaving a bank carries the set of the job
  // after the markers that bank has popped, and so does a marker.
  reg markers_aligned;
  integer order_bank;

  always @(*) begin
    markers_aligned = 1'b1;
    for (order_bank = 0; order_bank < BANKS; order_bank = order_bank + 1) begin
      if (jobs_popped_reg[order_bank] + queue_markers[order_bank][JOB_WIDTH-1:0] != jobs_pushed_reg) begin
        markers_aligned = 1'b0;
      end
    end
  end

  reg sets_ordered;

  always @(*) begin
    sets_ordered = 1'b1;
    for (order_bank = 0; order_bank < BANKS; order_bank = order_bank + 1) begin
      if (bank_valid[order_bank] && bank_set[order_bank] != jobs_popped_reg[order_bank][0]) begin
        sets_ordered = 1'b0;
      end
    end
    if (side_valid != 2'b00 && side_set != jobs_pushed_reg[0]) begin
      sets_ordered = 1'b0;
    end
  end

  generate
    if (CHECK_ORDER != 0) begin : g_order
      assert_markers_aligned : assert property (@(posedge clk) !checking || markers_aligned) `CSW_FORMAL_FAIL;
      assert_set_order : assert property (@(posedge clk) !checking || sets_ordered) `CSW_FORMAL_FAIL;
      assert_jobs_in_flight : assert property (@(posedge clk) !checking || input_job == jobs_in_reg) `CSW_FORMAL_FAIL;
    end
  endgenerate

endmodule
