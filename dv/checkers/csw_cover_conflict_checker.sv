// Cover points on merges, replays and bank queue pressure inside the conflict unit.
module csw_cover_conflict_checker #(
    parameter LANES = 16,
    parameter BANKS = 16,
    parameter QUEUE_DEPTH = 8,
    parameter FREE_WIDTH = 4,
    parameter BANK_INDEX_WIDTH = $clog2(BANKS)
) (
    input wire clk,
    input wire rst_n,

    // STAGE A
    input wire                   a_valid,
    input wire                   a_free,
    input wire                   a_marker,
    input wire [      LANES-1:0] a_lanes,
    input wire [    2*LANES-1:0] a_side,
    input wire [LANES*LANES-1:0] same_group,
    input wire [      LANES-1:0] a_head,

    // STAGE C
    input wire                              c_valid_reg,
    input wire                              c_marker_reg,
    input wire                              c_done,
    input wire [                 LANES-1:0] c_left,
    input wire [LANES*BANK_INDEX_WIDTH-1:0] c_bank_reg,
    input wire                              marker_room,

    // BANK QUEUES
    input wire [BANKS*FREE_WIDTH-1:0] queue_count,
    input wire [BANKS*FREE_WIDTH-1:0] queue_free,
    input wire [           BANKS-1:0] bank_valid,
    input wire [           BANKS-1:0] bank_ready
);

  localparam SIZE_BINS = 5;
  localparam REPLAY_BINS = 4;
  localparam HOLD_BINS = 3;

  // HOLD REASONS
  localparam HOLD_NONE = 0;
  localparam HOLD_PORTS = 1;  // the queue had space but not for this rank
  localparam HOLD_FULL = 2;  // the queue had no space at all

  // BIN NUMBERS
  function automatic int size_bin(input int size);
    if (size <= 1) return 0;
    if (size == 2) return 1;
    if (size <= 4) return 2;
    if (size <= 8) return 3;
    return 4;
  endfunction

  function automatic int replay_bin(input int cycles);
    if (cycles <= 1) return cycles;
    if (cycles <= 3) return 2;
    return 3;
  endfunction

  // MERGE GROUPS OF A BEAT
  // Measured where the beat leaves stage A, since the compare is only held there.
  wire a_beat = rst_n && a_valid && a_free && !a_marker;
  int largest_group;
  int groups;
  int side_merged;
  int lanes_in_beat;

  always_comb begin : groups_of_beat
    int size;

    size = 0;
    largest_group = 0;
    groups = 0;
    side_merged = 0;
    lanes_in_beat = 0;
    for (int head = 0; head < LANES; head++) begin
      lanes_in_beat += a_lanes[head];
      if (a_head[head]) begin
        size = 1;
        for (int other = head + 1; other < LANES; other++) begin
          size += same_group[head*LANES+other];
        end
        groups++;
        if (size > largest_group) largest_group = size;
        if (a_side[2*head+:2] != 2'b00 && size > 1) side_merged++;
      end
    end
  end

  // REPLAY CYCLES OF A BEAT
  int replay_count;
  wire c_beat_done = rst_n && c_valid_reg && !c_marker_reg && c_done;
  wire c_beat_stalled = c_valid_reg && !c_marker_reg && !c_done;

  always_ff @(posedge clk) begin
    if (!rst_n || c_beat_done) begin
      replay_count <= 0;
    end else if (c_beat_stalled) begin
      replay_count <= replay_count + 1;
    end
  end

  // HELD LANES
  // A lane left over is held by a full queue when its bank had no space in the cycle, and
  // otherwise by the push ports or the space the lanes below it took.
  int hold_reason;
  logic queue_full;
  logic ready_low_waiting;
  logic marker_waiting;

  always_comb begin : held_lanes
    int bank;

    bank = 0;
    hold_reason = HOLD_NONE;
    if (c_valid_reg && !c_marker_reg) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bank = int'(c_bank_reg[lane*BANK_INDEX_WIDTH+:BANK_INDEX_WIDTH]);
        if (c_left[lane]) begin
          if (queue_free[bank*FREE_WIDTH+:FREE_WIDTH] == '0) begin
            hold_reason = HOLD_FULL;
          end else if (hold_reason == HOLD_NONE) begin
            hold_reason = HOLD_PORTS;
          end
        end
      end
    end

    queue_full = 1'b0;
    for (int queue = 0; queue < BANKS; queue++) begin
      if (queue_count[queue*FREE_WIDTH+:FREE_WIDTH] == QUEUE_DEPTH[FREE_WIDTH-1:0]) begin
        queue_full = 1'b1;
      end
    end
    ready_low_waiting = |(bank_valid & ~bank_ready);
    marker_waiting = c_valid_reg && c_marker_reg && !marker_room;
  end

  // COVERGROUPS
  covergroup merge_cg with function sample (int largest, int distinct, int side_groups);
    largest_cp: coverpoint largest {
      bins one = {1};
      bins two = {2};
      bins three_to_four = {[3 : 4]};
      bins five_to_eight = {[5 : 8]};
      bins nine_to_sixteen = {[9 : 16]};
    }
    distinct_cp: coverpoint distinct {
      bins one = {1};
      bins two = {2};
      bins three_to_four = {[3 : 4]};
      bins five_to_eight = {[5 : 8]};
      bins nine_to_sixteen = {[9 : 16]};
    }
    side_cp: coverpoint side_groups {
      bins none = {0};
      bins one_class = {1};
      bins both_classes = {2};
    }
    largest_side_cross: cross largest_cp, side_cp;
  endgroup

  covergroup replay_cg with function sample (int cycles);
    cycles_cp: coverpoint cycles {
      bins none = {0};
      bins one = {1};
      bins two_to_three = {[2 : 3]};
      bins four_or_more = {[4 : $]};
    }
  endgroup

  covergroup queue_cg with function sample (
      bit full, int reason, bit ready_low, bit marker_blocked);
    full_cp: coverpoint full;
    reason_cp: coverpoint reason {
      bins none = {HOLD_NONE};
      bins ports = {HOLD_PORTS};
      bins full_queue = {HOLD_FULL};
    }
    ready_low_cp: coverpoint ready_low;
    marker_cp: coverpoint marker_blocked;
    full_reason_cross: cross full_cp, reason_cp;
  endgroup

  merge_cg merge_cov = new();
  replay_cg replay_cov = new();
  queue_cg queue_cov = new();

  // RACE EVENTS
  queue_full_seen :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  lane_held_by_full_queue :
  cover property (@(posedge clk) disable iff (!rst_n) hold_reason == HOLD_FULL);
  lane_held_by_ports :
  cover property (@(posedge clk) disable iff (!rst_n) hold_reason == HOLD_PORTS);
  bank_ready_low_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) ready_low_waiting);
  marker_waiting_for_room :
  cover property (@(posedge clk) disable iff (!rst_n) marker_waiting);
  side_lanes_merged :
  cover property (@(posedge clk) disable iff (!rst_n) a_beat && side_merged > 0);
  sixteen_lane_group :
  cover property (@(posedge clk) disable iff (!rst_n) a_beat && largest_group == LANES);

  // HIT COUNTS
  // Counted here as well because the simulator prints no covergroup report.
  int largest_hits[SIZE_BINS];
  int distinct_hits[SIZE_BINS];
  int side_hits[3];
  int replay_hits[REPLAY_BINS];
  int full_cycles;
  int hold_hits[HOLD_BINS];
  int ready_low_cycles;
  int marker_wait_cycles;
  int beats;

  always_ff @(posedge clk) begin
    if (a_beat && lanes_in_beat > 0) begin
      merge_cov.sample(largest_group, groups, side_merged);
      largest_hits[size_bin(largest_group)] <= largest_hits[size_bin(largest_group)] + 1;
      distinct_hits[size_bin(groups)] <= distinct_hits[size_bin(groups)] + 1;
      side_hits[side_merged] <= side_hits[side_merged] + 1;
      beats <= beats + 1;
    end

    if (c_beat_done) begin
      replay_cov.sample(replay_count);
      replay_hits[replay_bin(replay_count)] <= replay_hits[replay_bin(replay_count)] + 1;
    end

    if (rst_n) begin
      queue_cov.sample(queue_full, hold_reason, ready_low_waiting, marker_waiting);
      full_cycles <= full_cycles + int'(queue_full);
      hold_hits[hold_reason] <= hold_hits[hold_reason] + 1;
      ready_low_cycles <= ready_low_cycles + int'(ready_low_waiting);
      marker_wait_cycles <= marker_wait_cycles + int'(marker_waiting);
    end
  end

  // REPORT
  final begin
    $display("CSW_COVER %m beats %0d", beats);
    $display("CSW_COVER %m largest_group 1:%0d 2:%0d 3-4:%0d 5-8:%0d 9-16:%0d", largest_hits[0],
             largest_hits[1], largest_hits[2], largest_hits[3], largest_hits[4]);
    $display("CSW_COVER %m distinct_bins 1:%0d 2:%0d 3-4:%0d 5-8:%0d 9-16:%0d", distinct_hits[0],
             distinct_hits[1], distinct_hits[2], distinct_hits[3], distinct_hits[4]);
    $display("CSW_COVER %m side_classes_merged 0:%0d 1:%0d 2:%0d", side_hits[0], side_hits[1],
             side_hits[2]);
    $display("CSW_COVER %m replay_cycles 0:%0d 1:%0d 2-3:%0d 4+:%0d", replay_hits[0],
             replay_hits[1], replay_hits[2], replay_hits[3]);
    $display("CSW_COVER %m queue_full %0d", full_cycles);
    $display("CSW_COVER %m lane_held ports:%0d full_queue:%0d", hold_hits[HOLD_PORTS],
             hold_hits[HOLD_FULL]);
    $display("CSW_COVER %m bank_ready_low_waiting %0d", ready_low_cycles);
    $display("CSW_COVER %m marker_waiting %0d", marker_wait_cycles);
  end

endmodule
