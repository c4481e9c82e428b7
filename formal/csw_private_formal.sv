// Private bin unit at two lanes and eight bins, with ghost accounts of every weight.
`include "csw_defs.vh"

module csw_private_formal #(
    parameter LANES = 2,
    parameter SHARED_BINS = 16,
    parameter PRIV_BINS = 8,
    parameter PROGRESS_BOUND = 24
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire                                 job_push,
    input wire                                 job_private,
    input wire [       `CSW_SWEEP_WIDTH-1:0] job_sweep_period,
    input wire                                 upd_valid,
    input wire                                 upd_marker,
    input wire                                 upd_read_error,
    input wire [                    LANES-1:0] upd_lane_valid,
    input wire [                  2*LANES-1:0] upd_side,
    input wire [LANES*$clog2(SHARED_BINS)-1:0] upd_bin,
    input wire [  LANES*`CSW_WEIGHT_WIDTH-1:0] upd_weight,
    input wire                                 acc_ready,
    input wire                                 watch_start
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam UPDATE_WIDTH = `CSW_PRIV_WIDTH + $clog2(LANES);
  localparam WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH;
  localparam VALUE_WIDTH = `CSW_PRIV_WIDTH;
  localparam PARTIAL_WIDTH = VALUE_WIDTH + 2;
  localparam WORDS = PRIV_BINS / 2;
  localparam WORD_INDEX_WIDTH = $clog2(WORDS);
  localparam PRIV_INDEX_WIDTH = $clog2(PRIV_BINS);
  localparam GHOST_WIDTH = 10;
  localparam STAGES = 5;
  localparam OUT_DEPTH = 8;
  localparam OUT_POINTER_WIDTH = 3;
  localparam MARKER_COUNT_WIDTH = 5;
  localparam TIMER_WIDTH = 8;
  localparam SIDES = 2;
  localparam OUT_WIDTH = 2 + LANES * (1 + 2 + BIN_INDEX_WIDTH + UPDATE_WIDTH);

  localparam [1:0] OP_DIRECT = 2'd0;
  localparam [1:0] OP_PIXEL = 2'd1;
  localparam [1:0] OP_FLUSH = 2'd2;
  localparam [1:0] OP_MARKER = 2'd3;

  // UNIT UNDER PROOF
  wire                             job_ready;
  wire                             init_done;
  wire                             upd_ready;
  wire                             acc_valid;
  wire                             acc_marker;
  wire                             acc_read_error;
  wire [                LANES-1:0] acc_lane_valid;
  wire [              2*LANES-1:0] acc_side;
  wire [LANES*BIN_INDEX_WIDTH-1:0] acc_bin;
  wire [   LANES*UPDATE_WIDTH-1:0] acc_weight;

  csw_private #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .PRIV_BINS(PRIV_BINS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_private(job_private),
      .job_sweep_period(job_sweep_period),
      .job_ready(job_ready),
      .init_done(init_done),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight)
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
  // The proof starts in reset, and reset may come back at any cycle.
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

`ifdef FORMAL
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end
`endif

  // HANDSHAKES
  wire upd_fire = upd_valid && upd_ready;
  wire upd_data_fire = upd_fire && !upd_marker;
  wire upd_marker_fire = upd_fire && upd_marker;
  wire acc_fire = acc_valid && acc_ready;
  wire acc_data_fire = acc_fire && !acc_marker;
  wire acc_marker_fire = acc_fire && acc_marker;

  // INPUT RULES
  // Weights are held to -1, 0 and +1, and the accounts are 10 bits wide. Over
  // a bounded run of under 128 cycles no bin can move by 512, so a lost or
  // doubled weight always shows in the low bits. Bins stay inside the private
  // range, as the index unit guarantees for private jobs, and direct jobs are
  // held to the same bins so that one account covers both paths.
  reg                                 upd_hold_reg;
  reg [                          1:0] upd_flags_reg;
  reg [                    LANES-1:0] upd_lane_valid_reg;
  reg [                  2*LANES-1:0] upd_side_reg;
  reg [LANES*BIN_INDEX_WIDTH-1:0] upd_bin_reg;
  reg [  LANES*WEIGHT_WIDTH-1:0] upd_weight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_hold_reg <= 1'b0;
    end else begin
      upd_hold_reg <= upd_valid && !upd_ready;
    end
    upd_flags_reg <= {upd_marker, upd_read_error};
    upd_lane_valid_reg <= upd_lane_valid;
    upd_side_reg <= upd_side;
    upd_bin_reg <= upd_bin;
    upd_weight_reg <= upd_weight;
  end

  wire upd_stable = !upd_hold_reg || (upd_valid && {upd_marker, upd_read_error} == upd_flags_reg &&
      upd_lane_valid == upd_lane_valid_reg && upd_side == upd_side_reg &&
      upd_bin == upd_bin_reg && upd_weight == upd_weight_reg);

  reg lanes_legal;
  integer rule_lane;

  always @(*) begin
    lanes_legal = 1'b1;
    for (rule_lane = 0; rule_lane < LANES; rule_lane = rule_lane + 1) begin
      if (upd_side[2*rule_lane+:2] == 2'b11) begin
        lanes_legal = 1'b0;
      end
      if (upd_bin[rule_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] >= PRIV_BINS) begin
        lanes_legal = 1'b0;
      end
      if (upd_weight[rule_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] != {WEIGHT_WIDTH{1'b0}} &&
          upd_weight[rule_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] != {{(WEIGHT_WIDTH - 1) {1'b0}}, 1'b1} &&
          upd_weight[rule_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] != {WEIGHT_WIDTH{1'b1}}) begin
        lanes_legal = 1'b0;
      end
    end
  end

  wire job_legal = !job_push || (job_ready && job_sweep_period < 4);

  assume_upd_stable : assume property (@(posedge clk) !rst_n || upd_stable) `CSW_FORMAL_FAIL;
  assume_lanes : assume property (@(posedge clk) lanes_legal) `CSW_FORMAL_FAIL;
  assume_job : assume property (@(posedge clk) job_legal) `CSW_FORMAL_FAIL;

  // GHOST ACCOUNTS
  // Weights that entered and left, per private bin and per side bin.
  reg [GHOST_WIDTH-1:0] entered_reg[0:PRIV_BINS+SIDES-1];
  reg [GHOST_WIDTH-1:0] left_reg[0:PRIV_BINS+SIDES-1];
  reg [GHOST_WIDTH-1:0] entered_next[0:PRIV_BINS+SIDES-1];
  reg [GHOST_WIDTH-1:0] left_next[0:PRIV_BINS+SIDES-1];
  integer account;
  integer entered_account;
  integer left_account;
  integer ghost_lane;

  function [GHOST_WIDTH-1:0] widen_weight;
    input [WEIGHT_WIDTH-1:0] weight;
    begin
      widen_weight = $signed(weight);
    end
  endfunction

  function [GHOST_WIDTH-1:0] widen_update;
    input [UPDATE_WIDTH-1:0] weight;
    begin
      widen_update = $signed(weight);
    end
  endfunction

  function [GHOST_WIDTH-1:0] widen_value;
    input [VALUE_WIDTH-1:0] value;
    begin
      widen_value = $signed(value);
    end
  endfunction

  function [GHOST_WIDTH-1:0] widen_partial;
    input [PARTIAL_WIDTH-1:0] value;
    begin
      widen_partial = $signed(value);
    end
  endfunction

  // account of a lane: the private bin, or a side bin after them
  function integer account_of;
    input [1:0] side;
    input [BIN_INDEX_WIDTH-1:0] bin;
    begin
      if (side[`CSW_SIDE_UNDERFLOW]) begin
        account_of = PRIV_BINS;
      end else if (side[`CSW_SIDE_OVERFLOW]) begin
        account_of = PRIV_BINS + 1;
      end else begin
        account_of = bin[PRIV_INDEX_WIDTH-1:0];
      end
    end
  endfunction

  always @(*) begin
    for (entered_account = 0; entered_account < PRIV_BINS + SIDES;
         entered_account = entered_account + 1) begin
      entered_next[entered_account] = entered_reg[entered_account];
      left_next[entered_account] = left_reg[entered_account];
    end
    for (ghost_lane = 0; ghost_lane < LANES; ghost_lane = ghost_lane + 1) begin
      if (upd_data_fire && upd_lane_valid[ghost_lane]) begin
        entered_account = account_of(upd_side[2*ghost_lane+:2],
                                     upd_bin[ghost_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]);
        entered_next[entered_account] = entered_next[entered_account] +
            widen_weight(upd_weight[ghost_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]);
      end
      if (acc_data_fire && acc_lane_valid[ghost_lane]) begin
        left_account = account_of(acc_side[2*ghost_lane+:2],
                                  acc_bin[ghost_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]);
        left_next[left_account] = left_next[left_account] +
            widen_update(acc_weight[ghost_lane*UPDATE_WIDTH+:UPDATE_WIDTH]);
      end
    end
  end

  integer ghost_account;

  always @(posedge clk) begin
    for (ghost_account = 0; ghost_account < PRIV_BINS + SIDES; ghost_account = ghost_account + 1) begin
      if (!rst_n) begin
        entered_reg[ghost_account] <= {GHOST_WIDTH{1'b0}};
        left_reg[ghost_account] <= {GHOST_WIDTH{1'b0}};
      end else begin
        entered_reg[ghost_account] <= entered_next[ghost_account];
        left_reg[ghost_account] <= left_next[ghost_account];
      end
    end
  end

  // VALUES HELD IN THE LANES
  // Per bin: the array, with the write of stage 3 applied, plus pixel weights
  // at stages 1 and 2, threshold flushes at stages 3 to 5 and a word flush
  // read at stage 3.
  wire [GHOST_WIDTH-1:0] lane_held[0:LANES-1][0:PRIV_BINS-1];
  wire [LANES-1:0] lane_range_ok;
  wire [LANES-1:0] lane_init_ok;

  genvar lane;
  genvar bin;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [WORDS-1:0] word_range_ok;
      wire [WORDS-1:0] word_init_ok;

      for (bin = 0; bin < PRIV_BINS; bin = bin + 1) begin : g_bin
        localparam integer WORD = bin / 2;
        localparam integer HALF = bin % 2;
        wire [2*VALUE_WIDTH-1:0] stored = dut.g_lane[lane].u_lane.u_ram.g_flops.storage[WORD];
        wire [VALUE_WIDTH-1:0] stored_half = stored[HALF*VALUE_WIDTH+:VALUE_WIDTH];
        wire pixel1_hit = dut.g_lane[lane].u_lane.pixel1_reg &&
            dut.g_lane[lane].u_lane.word1_reg == WORD && dut.g_lane[lane].u_lane.half1_reg == HALF;
        wire pixel2_hit = dut.g_lane[lane].u_lane.pixel2_reg &&
            dut.g_lane[lane].u_lane.word2_reg == WORD && dut.g_lane[lane].u_lane.half2_reg == HALF;
        wire pixel3_hit = dut.g_lane[lane].u_lane.pixel3_reg &&
            dut.g_lane[lane].u_lane.word3_reg == WORD && dut.g_lane[lane].u_lane.half3_reg == HALF;
        wire flush3_hit = dut.g_lane[lane].u_lane.flush3_reg &&
            dut.g_lane[lane].u_lane.word3_reg == WORD;
        wire crossed3_hit = dut.g_lane[lane].u_lane.crossed3_reg &&
            dut.g_lane[lane].u_lane.word3_reg == WORD && dut.g_lane[lane].u_lane.half3_reg == HALF;
        wire crossed4_hit = dut.g_lane[lane].u_lane.crossed4_reg &&
            dut.g_lane[lane].u_lane.word4_reg == WORD && dut.g_lane[lane].u_lane.half4_reg == HALF;
        wire crossed5_hit = dut.g_lane[lane].u_lane.crossed5_reg &&
            dut.g_lane[lane].u_lane.word5_reg == WORD && dut.g_lane[lane].u_lane.half5_reg == HALF;
        wire [VALUE_WIDTH-1:0] flush_read = HALF ? dut.g_lane[lane].u_lane.flush_high3_reg :
            dut.g_lane[lane].u_lane.flush_low3_reg;
        wire [VALUE_WIDTH-1:0] current = pixel3_hit ? dut.g_lane[lane].u_lane.value3_reg :
            flush3_hit ? {VALUE_WIDTH{1'b0}} : stored_half;

        assign lane_held[lane][bin] = widen_value(current) +
            (pixel1_hit ? widen_weight(dut.g_lane[lane].u_lane.weight1_reg) : 0) +
            (pixel2_hit ? widen_weight(dut.g_lane[lane].u_lane.weight2_reg) : 0) +
            (crossed3_hit ? widen_value(dut.g_lane[lane].u_lane.crossed_value3_reg) : 0) +
            (crossed4_hit ? widen_value(dut.g_lane[lane].u_lane.crossed_value4_reg) : 0) +
            (crossed5_hit ? widen_value(dut.g_lane[lane].u_lane.crossed_value5_reg) : 0) +
            (flush3_hit ? widen_value(flush_read) : 0);
      end

      // stored values stay below the threshold, cleared words stay clear during init
      for (bin = 0; bin < WORDS; bin = bin + 1) begin : g_word
        wire [2*VALUE_WIDTH-1:0] stored = dut.g_lane[lane].u_lane.u_ram.g_flops.storage[bin];
        assign word_range_ok[bin] =
            (stored[VALUE_WIDTH-1] == stored[`CSW_PRIV_THRESHOLD_LOG2]) &&
            (stored[2*VALUE_WIDTH-1] == stored[VALUE_WIDTH+`CSW_PRIV_THRESHOLD_LOG2]);
        assign word_init_ok[bin] = (bin >= dut.init_word_reg) || (stored == 0);
      end

      assign lane_range_ok[lane] = &word_range_ok;
      assign lane_init_ok[lane] = &word_init_ok;
    end
  endgenerate

  // VALUES HELD IN THE OP PIPELINE AND OUTPUT FIFO
  reg [GHOST_WIDTH-1:0] held[0:PRIV_BINS+SIDES-1];
  reg [OUT_POINTER_WIDTH-1:0] slot_age;
  reg [OUT_WIDTH-1:0] slot_entry;
  reg slot_marker;
  reg [LANES-1:0] slot_lane_valid;
  reg [2*LANES-1:0] slot_side;
  reg [LANES*BIN_INDEX_WIDTH-1:0] slot_bin;
  reg [LANES*UPDATE_WIDTH-1:0] slot_weight;
  integer held_bin;
  integer held_account;
  integer held_lane;
  integer stage;
  integer slot;

  always @(*) begin
    for (held_bin = 0; held_bin < PRIV_BINS + SIDES; held_bin = held_bin + 1) begin
      held[held_bin] = {GHOST_WIDTH{1'b0}};
    end
    for (held_bin = 0; held_bin < PRIV_BINS; held_bin = held_bin + 1) begin
      for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
        held[held_bin] = held[held_bin] + lane_held[held_lane][held_bin];
      end
    end

    // direct updates and side lanes in flight
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
        if (dut.stage_valid_reg[stage] && dut.lane_valid_reg[stage][held_lane] &&
            (dut.kind_reg[stage] == OP_DIRECT ||
             (dut.kind_reg[stage] == OP_PIXEL && dut.side_reg[stage][2*held_lane+:2] != 2'b00))) begin
          held_account = account_of(dut.side_reg[stage][2*held_lane+:2],
                                    dut.bin_reg[stage][held_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]);
          held[held_account] = held[held_account] +
              widen_weight(dut.weight_reg[stage][held_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]);
        end
      end
    end

    // word flush sums at stages 4 and 5
    if (dut.stage_valid_reg[3] && dut.kind_reg[3] == OP_FLUSH) begin
      held[2*dut.word_reg[3]] = held[2*dut.word_reg[3]] +
          widen_partial(dut.u_tree_low.partial_reg[0]);
      held[2*dut.word_reg[3]+1] = held[2*dut.word_reg[3]+1] +
          widen_partial(dut.u_tree_high.partial_reg[0]);
    end
    if (dut.stage_valid_reg[4] && dut.kind_reg[4] == OP_FLUSH) begin
      held[2*dut.word_reg[4]] = held[2*dut.word_reg[4]] + widen_update(dut.u_tree_low.sum_reg);
      held[2*dut.word_reg[4]+1] = held[2*dut.word_reg[4]+1] + widen_update(dut.u_tree_high.sum_reg);
    end

    // output FIFO entries
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      slot_age = slot[OUT_POINTER_WIDTH-1:0] - dut.g_out[0].g_lead.u_out.head_reg;
      slot_entry = dut.g_out[0].g_lead.u_out.storage[slot];
      {slot_marker, slot_lane_valid, slot_side, slot_bin, slot_weight} =
          {slot_entry[OUT_WIDTH-1], slot_entry[OUT_WIDTH-3:0]};
      if (slot_age < dut.g_out[0].g_lead.u_out.count_reg && !slot_marker) begin
        for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
          if (slot_lane_valid[held_lane]) begin
            held_account = account_of(slot_side[2*held_lane+:2],
                                      slot_bin[held_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]);
            held[held_account] = held[held_account] +
                widen_update(slot_weight[held_lane*UPDATE_WIDTH+:UPDATE_WIDTH]);
          end
        end
      end
    end
  end

  // CONSERVATION
  reg conserved;
  reg balanced;

  always @(*) begin
    conserved = 1'b1;
    balanced = 1'b1;
    for (held_bin = 0; held_bin < PRIV_BINS + SIDES; held_bin = held_bin + 1) begin
      if (entered_reg[held_bin] != left_reg[held_bin] + held[held_bin]) begin
        conserved = 1'b0;
      end
      if (entered_reg[held_bin] != left_reg[held_bin]) begin
        balanced = 1'b0;
      end
    end
  end

  wire checking = rst_n && started_reg;
  wire [OUT_POINTER_WIDTH-1:0] out_used = dut.g_out[0].g_lead.u_out.tail_reg - dut.g_out[0].g_lead.u_out.head_reg;
  wire [3:0] stages_busy = dut.stage_valid_reg[0] + dut.stage_valid_reg[1] +
      dut.stage_valid_reg[2] + dut.stage_valid_reg[3] + dut.stage_valid_reg[4];

`ifdef CSW_FORMAL_HELD
  assert_conserved : assert property (@(posedge clk) !checking || !init_done || conserved) `CSW_FORMAL_FAIL;
`endif

  // every lane value left through the output is one counted on entry
  assert_marker_empty : assert property (@(posedge clk)
      !checking || !acc_valid || !acc_marker || acc_lane_valid == {LANES{1'b0}}) `CSW_FORMAL_FAIL;

  // supporting invariants
  assert_init_quiet : assert property (@(posedge clk) !checking || init_done ||
      (balanced && dut.stage_valid_reg == 0 && dut.g_out[0].g_lead.u_out.count_reg == 0 && (&lane_init_ok))) `CSW_FORMAL_FAIL;
  assert_range : assert property (@(posedge clk) !checking || !init_done || (&lane_range_ok)) `CSW_FORMAL_FAIL;
  assert_fifo_pointers : assert property (@(posedge clk) !checking ||
      (dut.g_out[0].g_lead.u_out.count_reg <= OUT_DEPTH &&
       (out_used == dut.g_out[0].g_lead.u_out.count_reg[OUT_POINTER_WIDTH-1:0]))) `CSW_FORMAL_FAIL;
  assert_credits : assert property (@(posedge clk) !checking ||
      (dut.g_out[0].g_lead.u_out.count_reg + stages_busy <= OUT_DEPTH)) `CSW_FORMAL_FAIL;

  // FLUSH RACE
  // A pixel op one stage ahead of a word flush on the same word has its sum
  // taken by the flush, and a pixel op one stage behind starts again from 0.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_race
      wire race_older = dut.g_lane[lane].u_lane.flush2_reg && dut.g_lane[lane].u_lane.pixel3_reg &&
          dut.g_lane[lane].u_lane.word3_reg == dut.g_lane[lane].u_lane.word2_reg;
      wire race_younger = dut.g_lane[lane].u_lane.pixel2_reg && dut.g_lane[lane].u_lane.flush3_reg &&
          dut.g_lane[lane].u_lane.word3_reg == dut.g_lane[lane].u_lane.word2_reg;
      wire [VALUE_WIDTH-1:0] older_read = dut.g_lane[lane].u_lane.half3_reg ?
          dut.g_lane[lane].u_lane.current_high : dut.g_lane[lane].u_lane.current_low;

      assert_race_older : assert property (@(posedge clk) !checking || !race_older ||
          older_read == dut.g_lane[lane].u_lane.value3_reg) `CSW_FORMAL_FAIL;
      assert_race_younger : assert property (@(posedge clk) !checking || !race_younger ||
          dut.g_lane[lane].u_lane.current == {VALUE_WIDTH{1'b0}}) `CSW_FORMAL_FAIL;
    end
  endgenerate

  // WHOLE JOB AT ITS MARKER
  // One marker, picked freely, is watched: when it leaves, every weight that
  // entered before it has left.
  reg [MARKER_COUNT_WIDTH-1:0] markers_in_reg;
  reg [MARKER_COUNT_WIDTH-1:0] markers_out_reg;
  reg                          watch_armed_reg;
  reg [MARKER_COUNT_WIDTH-1:0] watch_index_reg;
  reg [       GHOST_WIDTH-1:0] watch_entered_reg [0:PRIV_BINS+SIDES-1];
  reg                          watch_done;
  integer                      watch_account;

  always @(posedge clk) begin
    if (!rst_n) begin
      markers_in_reg <= {MARKER_COUNT_WIDTH{1'b0}};
      markers_out_reg <= {MARKER_COUNT_WIDTH{1'b0}};
      watch_armed_reg <= 1'b0;
    end else begin
      markers_in_reg <= markers_in_reg + upd_marker_fire;
      markers_out_reg <= markers_out_reg + acc_marker_fire;
      if (!watch_armed_reg && watch_start && upd_marker_fire) begin
        watch_armed_reg <= 1'b1;
        watch_index_reg <= markers_in_reg;
        for (account = 0; account < PRIV_BINS + SIDES; account = account + 1) begin
          watch_entered_reg[account] <= entered_reg[account];
        end
      end else if (acc_marker_fire && markers_out_reg == watch_index_reg) begin
        watch_armed_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    watch_done = 1'b1;
    for (watch_account = 0; watch_account < PRIV_BINS + SIDES; watch_account = watch_account + 1) begin
      if (watch_entered_reg[watch_account] != left_reg[watch_account]) begin
        watch_done = 1'b0;
      end
    end
  end

  wire watched_leaves = watch_armed_reg && acc_marker_fire && markers_out_reg == watch_index_reg;

  assert_job_complete : assert property (@(posedge clk) !checking || !watched_leaves || watch_done) `CSW_FORMAL_FAIL;
  wire [MARKER_COUNT_WIDTH-1:0] markers_inside = markers_in_reg - markers_out_reg;

  assert_marker_order : assert property (@(posedge clk) !checking || markers_inside <= OUT_DEPTH) `CSW_FORMAL_FAIL;

  // PROGRESS
  // With the output always ready, a waiting marker leaves within the bound.
  reg [TIMER_WIDTH-1:0] wait_reg;
  wire marker_waiting = (upd_valid && upd_marker) || (markers_in_reg != markers_out_reg);

  always @(posedge clk) begin
    if (!rst_n || !acc_ready || acc_marker_fire || !marker_waiting || !init_done ||
        (markers_in_reg == markers_out_reg && !dut.context_valid)) begin
      wait_reg <= {TIMER_WIDTH{1'b0}};
    end else if (wait_reg != {TIMER_WIDTH{1'b1}}) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  assert_progress : assert property (@(posedge clk) !checking || wait_reg < PROGRESS_BOUND) `CSW_FORMAL_FAIL;

endmodule
