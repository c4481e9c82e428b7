// Private bin unit at two lanes and eight bins with narrow values, and a ghost balance of one bin.
`include "csw_defs.vh"

module csw_private_formal #(
    parameter LANES = 2,
    parameter SHARED_BINS = 16,
    parameter PRIV_BINS = 8,
    parameter PRIV_WIDTH = 3,
    parameter PRIV_THRESHOLD_LOG2 = 1,
    parameter WEIGHT_WIDTH = 2,
    parameter BALANCE_WIDTH = 3,
    parameter PROGRESS_BOUND = 16,
    // bit 0 supporting invariants, 1 balance and races, 2 jobs and progress,
    // 3 supporting invariants assumed
    parameter CHECK = 7,
    // with bit 1: bit 0 lane accounts and races, 1 pipeline, 2 tree, 3 FIFO, 4 ledger,
    // 5 total, 6 flows at issue and output, 7 flows assumed
    parameter ACCOUNT_CHECK = 127
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire                                 job_push,
    input wire                                 job_private,
    input wire [         `CSW_SWEEP_WIDTH-1:0] job_sweep_period,
    input wire                                 upd_valid,
    input wire                                 upd_marker,
    input wire                                 upd_read_error,
    input wire [                    LANES-1:0] upd_lane_valid,
    input wire [                  2*LANES-1:0] upd_side,
    input wire [LANES*$clog2(SHARED_BINS)-1:0] upd_bin,
    input wire [       LANES*WEIGHT_WIDTH-1:0] upd_weight,
    input wire                                 acc_ready,
    input wire                                 watch_start,
    input wire [                          3:0] watch_bin
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES);
  localparam VALUE_WIDTH = PRIV_WIDTH;
  localparam THRESHOLD_BIT = PRIV_THRESHOLD_LOG2;
  localparam PARTIAL_WIDTH = VALUE_WIDTH + 2;
  localparam WORDS = PRIV_BINS / 2;
  localparam WORD_INDEX_WIDTH = $clog2(WORDS);
  localparam PRIV_INDEX_WIDTH = $clog2(PRIV_BINS);
  localparam STAGES = 5;
  localparam OUT_DEPTH = 8;
  localparam OUT_POINTER_WIDTH = 3;
  localparam MARKER_COUNT_WIDTH = 5;
  localparam TIMER_WIDTH = 6;
  localparam SIDES = 2;
  localparam ACCOUNTS = PRIV_BINS + SIDES;
  localparam OUT_WIDTH = 2 + LANES * (1 + 2 + BIN_INDEX_WIDTH + UPDATE_WIDTH);
  localparam CHECK_SUPPORT = CHECK[0];
  localparam CHECK_BALANCE = CHECK[1];
  localparam CHECK_JOBS = CHECK[2];
  localparam ASSUME_SUPPORT = CHECK[3];
  localparam CHECK_LANES = CHECK_BALANCE && ACCOUNT_CHECK[0];
  localparam CHECK_PIPE = CHECK_BALANCE && ACCOUNT_CHECK[1];
  localparam CHECK_TREE = CHECK_BALANCE && ACCOUNT_CHECK[2];
  localparam CHECK_FIFO = CHECK_BALANCE && ACCOUNT_CHECK[3];
  localparam CHECK_LEDGER = CHECK_BALANCE && ACCOUNT_CHECK[4];
  localparam CHECK_TOTAL = CHECK_BALANCE && ACCOUNT_CHECK[5];
  localparam CHECK_FLOWS = CHECK_BALANCE && ACCOUNT_CHECK[6];
  localparam ASSUME_FLOWS = CHECK_BALANCE && ACCOUNT_CHECK[7];

  localparam [1:0] OP_DIRECT = 2'd0;
  localparam [1:0] OP_PIXEL = 2'd1;
  localparam [1:0] OP_FLUSH = 2'd2;
  localparam [1:0] OP_MARKER = 2'd3;
  localparam [VALUE_WIDTH-1:0] NEGATIVE_LIMIT = {VALUE_WIDTH{1'b1}} << THRESHOLD_BIT;

  // A value kept in a private bin lies in (-2^T, 2^T).
  function automatic bit kept_range(input [VALUE_WIDTH-1:0] value);
    kept_range = value[VALUE_WIDTH-1] == value[THRESHOLD_BIT] && value != NEGATIVE_LIMIT;
  endfunction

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
      .PRIV_BINS(PRIV_BINS),
      .PRIV_WIDTH(PRIV_WIDTH),
      .PRIV_THRESHOLD_LOG2(PRIV_THRESHOLD_LOG2),
      .WEIGHT_WIDTH(WEIGHT_WIDTH)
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

  wire checking = rst_n && started_reg;

  // HANDSHAKES
  wire upd_fire = upd_valid && upd_ready;
  wire upd_data_fire = upd_fire && !upd_marker;
  wire upd_marker_fire = upd_fire && upd_marker;
  wire acc_fire = acc_valid && acc_ready;
  wire acc_data_fire = acc_fire && !acc_marker;
  wire acc_marker_fire = acc_fire && acc_marker;

  // INPUT RULES
  // Weights are free over their narrow range. Bins stay inside the private
  // range, as the index unit guarantees for private jobs, and direct jobs are
  // held to the same bins so that one balance covers both paths.
  localparam HOLD_WIDTH = 2 + LANES + 2 * LANES + LANES * BIN_INDEX_WIDTH + LANES * WEIGHT_WIDTH;

  wire                  upd_stable;
  wire                  upd_held;
  wire [HOLD_WIDTH-1:0] upd_held_payload;

  csw_formal_hold #(
      .WIDTH(HOLD_WIDTH)
  ) u_upd_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(upd_valid),
      .ready(upd_ready),
      .payload({upd_marker, upd_read_error, upd_lane_valid, upd_side, upd_bin, upd_weight}),
      .stable(upd_stable),
      .held_reg(upd_held),
      .payload_reg(upd_held_payload)
  );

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
    end
  end

  wire job_legal = !job_push || (job_ready && job_sweep_period < 4);

  // The watched bin is picked freely and then fixed, so every bin is proved.
  reg [3:0] watch_bin_reg;

  always @(posedge clk) begin
    watch_bin_reg <= watch_bin;
  end

  wire watch_legal = watch_bin < ACCOUNTS && (!started_reg || watch_bin == watch_bin_reg);
  wire watch_private = watch_bin < PRIV_BINS;
  wire [WORD_INDEX_WIDTH-1:0] watch_word = watch_bin[WORD_INDEX_WIDTH:1];
  wire watch_half = watch_bin[0];

  assume_upd_stable : assume property (@(posedge clk) !rst_n || upd_stable) `CSW_FORMAL_FAIL;
  assume_lanes : assume property (@(posedge clk) lanes_legal) `CSW_FORMAL_FAIL;
  assume_job : assume property (@(posedge clk) job_legal) `CSW_FORMAL_FAIL;
  assume_watch : assume property (@(posedge clk) watch_legal) `CSW_FORMAL_FAIL;

  // LANES THAT COUNT TO THE WATCHED BIN
  wire [          LANES-1:0] upd_watched;
  wire [          LANES-1:0] acc_watched;
  wire [   STAGES*LANES-1:0] stage_watched;
  wire [OUT_DEPTH*LANES-1:0] slot_watched;
  wire [          LANES-1:0] beat_watched;

  genvar watch_lane;
  genvar watch_place;
  generate
    for (watch_lane = 0; watch_lane < LANES; watch_lane = watch_lane + 1) begin : g_watch
      csw_private_formal_match #(
          .PRIV_BINS(PRIV_BINS),
          .BIN_INDEX_WIDTH(BIN_INDEX_WIDTH)
      ) u_upd (
          .side(upd_side[2*watch_lane+:2]),
          .bin(upd_bin[watch_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]),
          .watch_bin(watch_bin),
          .match(upd_watched[watch_lane])
      );

      csw_private_formal_match #(
          .PRIV_BINS(PRIV_BINS),
          .BIN_INDEX_WIDTH(BIN_INDEX_WIDTH)
      ) u_beat (
          .side(dut.beat_side[2*watch_lane+:2]),
          .bin(dut.beat_bin[watch_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]),
          .watch_bin(watch_bin),
          .match(beat_watched[watch_lane])
      );

      csw_private_formal_match #(
          .PRIV_BINS(PRIV_BINS),
          .BIN_INDEX_WIDTH(BIN_INDEX_WIDTH)
      ) u_acc (
          .side(acc_side[2*watch_lane+:2]),
          .bin(acc_bin[watch_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]),
          .watch_bin(watch_bin),
          .match(acc_watched[watch_lane])
      );

      for (watch_place = 0; watch_place < STAGES; watch_place = watch_place + 1) begin : g_stage
        csw_private_formal_match #(
            .PRIV_BINS(PRIV_BINS),
            .BIN_INDEX_WIDTH(BIN_INDEX_WIDTH)
        ) u_match (
            .side(dut.side_reg[watch_place][2*watch_lane+:2]),
            .bin(dut.bin_reg[watch_place][watch_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]),
            .watch_bin(watch_bin),
            .match(stage_watched[watch_place*LANES+watch_lane])
        );
      end

      for (watch_place = 0; watch_place < OUT_DEPTH; watch_place = watch_place + 1) begin : g_slot
        wire [OUT_WIDTH-1:0] entry = dut.g_out[0].g_lead.u_out.storage[watch_place];
        wire [2*LANES-1:0] entry_side = entry[LANES*(BIN_INDEX_WIDTH+UPDATE_WIDTH)+:2*LANES];
        wire [LANES*BIN_INDEX_WIDTH-1:0] entry_bin = entry[LANES*UPDATE_WIDTH+:LANES*BIN_INDEX_WIDTH];

        csw_private_formal_match #(
            .PRIV_BINS(PRIV_BINS),
            .BIN_INDEX_WIDTH(BIN_INDEX_WIDTH)
        ) u_match (
            .side(entry_side[2*watch_lane+:2]),
            .bin(entry_bin[watch_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH]),
            .watch_bin(watch_bin),
            .match(slot_watched[watch_place*LANES+watch_lane])
        );
      end
    end
  endgenerate

  // BALANCE OF THE WATCHED BIN
  // Weights accepted on upd_* minus weights taken from acc_*, modulo
  // 2^BALANCE_WIDTH. A single lost or doubled value lies in -4 to 3 at the
  // harness widths, so it always changes the balance.
  reg     [BALANCE_WIDTH-1:0] balance_reg;
  reg     [BALANCE_WIDTH-1:0] entered_now;
  reg     [BALANCE_WIDTH-1:0] left_now;
  integer                     move_lane;

  always @(*) begin
    entered_now = {BALANCE_WIDTH{1'b0}};
    left_now = {BALANCE_WIDTH{1'b0}};
    for (move_lane = 0; move_lane < LANES; move_lane = move_lane + 1) begin
      if (upd_data_fire && upd_lane_valid[move_lane] && upd_watched[move_lane]) begin
        entered_now = entered_now + BALANCE_WIDTH'($signed(upd_weight[move_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]));
      end
      if (acc_data_fire && acc_lane_valid[move_lane] && acc_watched[move_lane]) begin
        left_now = left_now + BALANCE_WIDTH'($signed(acc_weight[move_lane*UPDATE_WIDTH+:UPDATE_WIDTH]));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      balance_reg <= {BALANCE_WIDTH{1'b0}};
    end else begin
      balance_reg <= balance_reg + entered_now - left_now;
    end
  end

  // LANE PIPELINES
  // Per bin, what a lane holds: the array with the write of stage 3 applied,
  // pixel weights at stages 1 and 2, threshold flush values at stages 3 to 5
  // and a word flush read at stage 3.
  wire [BALANCE_WIDTH-1:0] lane_held      [0:LANES-1];
  wire [        LANES-1:0] lane_range_ok;
  wire [        LANES-1:0] lane_init_ok;
  wire [        LANES-1:0] lane_quiet;
  wire [        LANES-1:0] lane_aligned;
  wire [        LANES-1:0] lane_forward_ok;
  wire [        LANES-1:0] lane_read_ok;
  wire [        LANES-1:0] lane_flush_range_ok;
  wire [BALANCE_WIDTH-1:0] lane_flush_out [0:LANES-1];
  wire [BALANCE_WIDTH-1:0] lane_crossed_out [0:LANES-1];

  // The lane keeps no op fields at stage 5, so they are taken from the unit pipeline.
  wire [LANES-1:0] lane_pixel5;
  wire [LANES-1:0] lane_flush5;
  wire [LANES-1:0] lane_half5;
  wire [WORD_INDEX_WIDTH-1:0] lane_word5[0:LANES-1];

  genvar lane;
  genvar bin;
  genvar step;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [WORDS-1:0] word_range_ok;
      wire [WORDS-1:0] word_init_ok;
      wire [2*VALUE_WIDTH-1:0] effective[0:WORDS-1];

      // stage flags and fields of the unit pipeline for this lane
      wire [STAGES-1:0] stage_pixel;
      wire [STAGES-1:0] stage_flush;
      wire [WORD_INDEX_WIDTH-1:0] stage_word[0:STAGES-1];
      wire [STAGES-1:0] stage_half;

      for (step = 0; step < STAGES; step = step + 1) begin : g_stage
        assign stage_pixel[step] = dut.stage_valid_reg[step] && dut.kind_reg[step] == OP_PIXEL &&
            dut.lane_valid_reg[step][lane] && dut.side_reg[step][2*lane+:2] == 2'b00;
        assign stage_flush[step] = dut.stage_valid_reg[step] && dut.kind_reg[step] == OP_FLUSH;
        assign stage_word[step] = stage_flush[step] ? dut.word_reg[step] :
            dut.bin_reg[step][lane*BIN_INDEX_WIDTH+1+:WORD_INDEX_WIDTH];
        assign stage_half[step] = dut.bin_reg[step][lane*BIN_INDEX_WIDTH];
      end

      assign lane_pixel5[lane] = stage_pixel[4];
      assign lane_flush5[lane] = stage_flush[4];
      assign lane_half5[lane] = stage_half[4];
      assign lane_word5[lane] = stage_word[4];

      // the lane stages follow the unit stages
      assign lane_aligned[lane] =
          dut.g_lane[lane].u_lane.pixel1_reg == stage_pixel[0] &&
          dut.g_lane[lane].u_lane.pixel2_reg == stage_pixel[1] &&
          dut.g_lane[lane].u_lane.pixel3_reg == stage_pixel[2] &&
          dut.g_lane[lane].u_lane.pixel4_reg == stage_pixel[3] &&
          dut.g_lane[lane].u_lane.flush1_reg == stage_flush[0] &&
          dut.g_lane[lane].u_lane.flush2_reg == stage_flush[1] &&
          dut.g_lane[lane].u_lane.flush3_reg == stage_flush[2] &&
          dut.g_lane[lane].u_lane.flush4_reg == stage_flush[3] &&
          (!stage_pixel[0] && !stage_flush[0] || dut.g_lane[lane].u_lane.word1_reg == stage_word[0]) &&
          (!stage_pixel[1] && !stage_flush[1] || dut.g_lane[lane].u_lane.word2_reg == stage_word[1]) &&
          (!stage_pixel[2] && !stage_flush[2] || dut.g_lane[lane].u_lane.word3_reg == stage_word[2]) &&
          (!stage_pixel[3] && !stage_flush[3] || dut.g_lane[lane].u_lane.word4_reg == stage_word[3]) &&
          (!stage_pixel[0] || dut.g_lane[lane].u_lane.half1_reg == stage_half[0]) &&
          (!stage_pixel[1] || dut.g_lane[lane].u_lane.half2_reg == stage_half[1]) &&
          (!stage_pixel[2] || dut.g_lane[lane].u_lane.half3_reg == stage_half[2]) &&
          (!stage_pixel[3] || dut.g_lane[lane].u_lane.half4_reg == stage_half[3]) &&
          (!stage_pixel[0] || dut.g_lane[lane].u_lane.weight1_reg ==
              dut.weight_reg[0][lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]) &&
          (!stage_pixel[1] || dut.g_lane[lane].u_lane.weight2_reg ==
              dut.weight_reg[1][lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]) &&
          (!dut.g_lane[lane].u_lane.crossed3_reg || stage_pixel[2]) &&
          (!dut.g_lane[lane].u_lane.crossed4_reg || stage_pixel[3]) &&
          (!dut.g_lane[lane].u_lane.crossed5_reg || stage_pixel[4]);

      assign lane_quiet[lane] =
          !dut.g_lane[lane].u_lane.pixel1_reg && !dut.g_lane[lane].u_lane.flush1_reg &&
          !dut.g_lane[lane].u_lane.pixel2_reg && !dut.g_lane[lane].u_lane.flush2_reg &&
          !dut.g_lane[lane].u_lane.pixel3_reg && !dut.g_lane[lane].u_lane.flush3_reg &&
          !dut.g_lane[lane].u_lane.pixel4_reg && !dut.g_lane[lane].u_lane.flush4_reg &&
          !dut.g_lane[lane].u_lane.crossed3_reg && !dut.g_lane[lane].u_lane.crossed4_reg &&
          !dut.g_lane[lane].u_lane.crossed5_reg;

      // array words with the write of stage 3 applied
      for (bin = 0; bin < WORDS; bin = bin + 1) begin : g_word
        wire [2*VALUE_WIDTH-1:0] stored = dut.g_lane[lane].u_lane.u_ram.g_flops.storage[bin];
        wire write3 = dut.g_lane[lane].u_lane.word3_reg == bin;
        wire pixel3 = dut.g_lane[lane].u_lane.pixel3_reg && write3;
        wire flush3 = dut.g_lane[lane].u_lane.flush3_reg && write3;
        wire half3 = dut.g_lane[lane].u_lane.half3_reg;
        wire [VALUE_WIDTH-1:0] value3 = dut.g_lane[lane].u_lane.value3_reg;

        assign effective[bin][0+:VALUE_WIDTH] = flush3 ? {VALUE_WIDTH{1'b0}} :
            (pixel3 && !half3) ? value3 : stored[0+:VALUE_WIDTH];
        assign effective[bin][VALUE_WIDTH+:VALUE_WIDTH] = flush3 ? {VALUE_WIDTH{1'b0}} :
            (pixel3 && half3) ? value3 : stored[VALUE_WIDTH+:VALUE_WIDTH];
        assign word_range_ok[bin] = kept_range(stored[0+:VALUE_WIDTH]) &&
            kept_range(stored[VALUE_WIDTH+:VALUE_WIDTH]);
        assign word_init_ok[bin] = (bin >= dut.init_word_reg) || (stored == 0);
      end

      // the watched bin in this lane
      wire pixel1_hit = dut.g_lane[lane].u_lane.pixel1_reg &&
          {dut.g_lane[lane].u_lane.word1_reg, dut.g_lane[lane].u_lane.half1_reg} == watch_bin;
      wire pixel2_hit = dut.g_lane[lane].u_lane.pixel2_reg &&
          {dut.g_lane[lane].u_lane.word2_reg, dut.g_lane[lane].u_lane.half2_reg} == watch_bin;
      wire flush3_hit = watch_private && dut.g_lane[lane].u_lane.flush3_reg &&
          dut.g_lane[lane].u_lane.word3_reg == watch_word;
      wire crossed3_hit = dut.g_lane[lane].u_lane.crossed3_reg &&
          {dut.g_lane[lane].u_lane.word3_reg, dut.g_lane[lane].u_lane.half3_reg} == watch_bin;
      wire crossed4_hit = dut.g_lane[lane].u_lane.crossed4_reg &&
          {dut.g_lane[lane].u_lane.word4_reg, dut.g_lane[lane].u_lane.half4_reg} == watch_bin;
      wire crossed5_hit = dut.g_lane[lane].u_lane.crossed5_reg &&
          {stage_word[4], stage_half[4]} == watch_bin;
      reg [2*VALUE_WIDTH-1:0] watch_effective;
      integer watch_index;

      always @(*) begin
        watch_effective = effective[0];
        for (watch_index = 1; watch_index < WORDS; watch_index = watch_index + 1) begin
          if (watch_word == watch_index) begin
            watch_effective = effective[watch_index];
          end
        end
      end

      wire [VALUE_WIDTH-1:0] watch_value = watch_half ? watch_effective[VALUE_WIDTH+:VALUE_WIDTH] :
          watch_effective[0+:VALUE_WIDTH];
      wire [VALUE_WIDTH-1:0] flush_read = watch_half ? dut.g_lane[lane].u_lane.flush_high3_reg :
          dut.g_lane[lane].u_lane.flush_low3_reg;

      assign lane_held[lane] = (watch_private ? BALANCE_WIDTH'($signed(watch_value)) : 0) +
          (pixel1_hit ? BALANCE_WIDTH'($signed(dut.g_lane[lane].u_lane.weight1_reg)) : 0) +
          (pixel2_hit ? BALANCE_WIDTH'($signed(dut.g_lane[lane].u_lane.weight2_reg)) : 0) +
          (crossed3_hit ? BALANCE_WIDTH'($signed(dut.g_lane[lane].u_lane.crossed_value3_reg)) : 0) +
          (crossed4_hit ? BALANCE_WIDTH'($signed(dut.g_lane[lane].u_lane.crossed_value4_reg)) : 0) +
          (crossed5_hit ? BALANCE_WIDTH'($signed(dut.g_lane[lane].u_lane.crossed_value5_reg)) : 0) +
          (flush3_hit ? BALANCE_WIDTH'($signed(flush_read)) : 0);

      assign lane_flush_out[lane] = flush3_hit ? BALANCE_WIDTH'($signed(flush_read)) : 0;
      assign lane_crossed_out[lane] = crossed5_hit ?
          BALANCE_WIDTH'($signed(dut.g_lane[lane].u_lane.crossed_value5_reg)) : 0;

      // RAM reads in flight
      // The read of stage 1 left out the write of the op now at stage 4, and
      // the read of stage 2 also the write of the op now at stage 5. With
      // those writes applied, each equals the array word as it stands.
      wire [WORD_INDEX_WIDTH-1:0] word1 = dut.g_lane[lane].u_lane.word1_reg;
      wire [WORD_INDEX_WIDTH-1:0] word2 = dut.g_lane[lane].u_lane.word2_reg;
      wire [WORD_INDEX_WIDTH-1:0] word4 = dut.g_lane[lane].u_lane.word4_reg;
      wire [WORD_INDEX_WIDTH-1:0] word5 = stage_word[4];
      wire pixel4 = dut.g_lane[lane].u_lane.pixel4_reg;
      wire pixel5 = stage_pixel[4];
      wire flush4 = dut.g_lane[lane].u_lane.flush4_reg;
      wire flush5 = stage_flush[4];
      wire half4 = dut.g_lane[lane].u_lane.half4_reg;
      wire half5 = stage_half[4];
      wire [VALUE_WIDTH-1:0] value4 = dut.g_lane[lane].u_lane.value4_reg;
      wire [VALUE_WIDTH-1:0] value5 = dut.g_lane[lane].u_lane.value5_reg;
      wire [2*VALUE_WIDTH-1:0] read1 = dut.g_lane[lane].u_lane.u_ram.g_flops.read_reg;
      wire [2*VALUE_WIDTH-1:0] read2 = dut.g_lane[lane].u_lane.u_ram.g_flops.rd_data_reg;
      reg [2*VALUE_WIDTH-1:0] read1_now;
      reg [2*VALUE_WIDTH-1:0] read2_now;

      always @(*) begin
        read1_now = read1;
        if (flush4 && word4 == word1) begin
          read1_now = {(2 * VALUE_WIDTH) {1'b0}};
        end else if (pixel4 && word4 == word1) begin
          if (half4) begin
            read1_now[VALUE_WIDTH+:VALUE_WIDTH] = value4;
          end else begin
            read1_now[0+:VALUE_WIDTH] = value4;
          end
        end
        read2_now = read2;
        if (flush5 && word5 == word2) begin
          read2_now = {(2 * VALUE_WIDTH) {1'b0}};
        end else if (pixel5 && word5 == word2) begin
          if (half5) begin
            read2_now[VALUE_WIDTH+:VALUE_WIDTH] = value5;
          end else begin
            read2_now[0+:VALUE_WIDTH] = value5;
          end
        end
        if (flush4 && word4 == word2) begin
          read2_now = {(2 * VALUE_WIDTH) {1'b0}};
        end else if (pixel4 && word4 == word2) begin
          if (half4) begin
            read2_now[VALUE_WIDTH+:VALUE_WIDTH] = value4;
          end else begin
            read2_now[0+:VALUE_WIDTH] = value4;
          end
        end
      end

      wire reading1 = dut.g_lane[lane].u_lane.pixel1_reg || dut.g_lane[lane].u_lane.flush1_reg;
      assign lane_read_ok[lane] =
          (!reading1 || read1_now == dut.g_lane[lane].u_lane.u_ram.g_flops.storage[word1]) &&
          (!(dut.g_lane[lane].u_lane.pixel2_reg || dut.g_lane[lane].u_lane.flush2_reg) ||
           read2_now == dut.g_lane[lane].u_lane.u_ram.g_flops.storage[word2]);

      // the read of stage 2, after forwarding, is the array word as it stands
      wire reading2 = dut.g_lane[lane].u_lane.pixel2_reg || dut.g_lane[lane].u_lane.flush2_reg;
      reg [2*VALUE_WIDTH-1:0] effective2;
      integer word_index;

      always @(*) begin
        effective2 = effective[0];
        for (word_index = 1; word_index < WORDS; word_index = word_index + 1) begin
          if (word2 == word_index) begin
            effective2 = effective[word_index];
          end
        end
      end

      assign lane_forward_ok[lane] = !reading2 ||
          ({dut.g_lane[lane].u_lane.current_high, dut.g_lane[lane].u_lane.current_low} == effective2);

      // values in flight to the array stay in range
      assign lane_range_ok[lane] = (&word_range_ok) &&
          (!dut.g_lane[lane].u_lane.pixel3_reg || kept_range(dut.g_lane[lane].u_lane.value3_reg)) &&
          (!dut.g_lane[lane].u_lane.pixel4_reg || kept_range(dut.g_lane[lane].u_lane.value4_reg)) &&
          (!stage_pixel[4] || kept_range(dut.g_lane[lane].u_lane.value5_reg));
      assign lane_flush_range_ok[lane] = !dut.g_lane[lane].u_lane.flush3_reg ||
          (kept_range(dut.g_lane[lane].u_lane.flush_low3_reg) &&
           kept_range(dut.g_lane[lane].u_lane.flush_high3_reg));
      assign lane_init_ok[lane] = &word_init_ok;
    end
  endgenerate

  // VALUES HELD IN THE OP PIPELINE, FLUSH TREE AND OUTPUT FIFO
  reg     [    BALANCE_WIDTH-1:0] held_pipe;
  reg     [    BALANCE_WIDTH-1:0] held_tree;
  reg     [    BALANCE_WIDTH-1:0] held_fifo;
  reg     [OUT_POINTER_WIDTH-1:0] slot_age;
  reg     [        OUT_WIDTH-1:0] slot_entry;
  reg                             slot_marker;
  reg     [            LANES-1:0] slot_lane_valid;
  reg     [   LANES*UPDATE_WIDTH-1:0] slot_weight;
  integer                         held_lane;
  integer                         stage;
  integer                         slot;

  always @(*) begin
    // direct updates and side lanes in flight
    held_pipe = {BALANCE_WIDTH{1'b0}};
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
        if (dut.stage_valid_reg[stage] && dut.lane_valid_reg[stage][held_lane] &&
            (dut.kind_reg[stage] == OP_DIRECT ||
             (dut.kind_reg[stage] == OP_PIXEL && dut.side_reg[stage][2*held_lane+:2] != 2'b00)) &&
            stage_watched[stage*LANES+held_lane]) begin
          held_pipe = held_pipe +
              BALANCE_WIDTH'($signed(dut.weight_reg[stage][held_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]));
        end
      end
    end

    // word flush sums at stages 4 and 5
    held_tree = {BALANCE_WIDTH{1'b0}};
    if (watch_private && dut.stage_valid_reg[3] && dut.kind_reg[3] == OP_FLUSH &&
        dut.word_reg[3] == watch_word) begin
      held_tree = held_tree + BALANCE_WIDTH'($signed(watch_half ? dut.u_tree_high.partial_reg[0] :
                                                                  dut.u_tree_low.partial_reg[0]));
    end
    if (watch_private && dut.stage_valid_reg[4] && dut.kind_reg[4] == OP_FLUSH &&
        dut.word_reg[4] == watch_word) begin
      held_tree = held_tree +
          BALANCE_WIDTH'($signed(watch_half ? dut.u_tree_high.sum_reg : dut.u_tree_low.sum_reg));
    end

    // output FIFO entries
    held_fifo = {BALANCE_WIDTH{1'b0}};
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      slot_age = slot[OUT_POINTER_WIDTH-1:0] - dut.g_out[0].g_lead.u_out.head_reg;
      slot_entry = dut.g_out[0].g_lead.u_out.storage[slot];
      slot_marker = slot_entry[OUT_WIDTH-1];
      slot_lane_valid = slot_entry[OUT_WIDTH-3-:LANES];
      slot_weight = slot_entry[LANES*UPDATE_WIDTH-1:0];
      if (slot_age < dut.g_out[0].g_lead.u_out.count_reg && !slot_marker) begin
        for (held_lane = 0; held_lane < LANES; held_lane = held_lane + 1) begin
          if (slot_lane_valid[held_lane] && slot_watched[slot*LANES+held_lane]) begin
            held_fifo = held_fifo +
                BALANCE_WIDTH'($signed(slot_weight[held_lane*UPDATE_WIDTH+:UPDATE_WIDTH]));
          end
        end
      end
    end
  end

  wire [BALANCE_WIDTH-1:0] held = lane_held[0] + lane_held[1] + held_pipe + held_tree + held_fifo;

  // ACCOUNTS BY PLACE
  // Each place keeps a ghost account, moved by what enters and leaves it:
  // lanes (pixel weights in, word flush reads and threshold flushes out), op
  // pipeline (direct and side lanes), flush tree, output FIFO.
  reg [BALANCE_WIDTH-1:0] lane_in       [0:LANES-1];
  reg [BALANCE_WIDTH-1:0] lane_to_tree  [0:LANES-1];
  reg [BALANCE_WIDTH-1:0] lane_to_out   [0:LANES-1];
  reg [BALANCE_WIDTH-1:0] pipe_in;
  reg [BALANCE_WIDTH-1:0] pipe_out;
  reg [BALANCE_WIDTH-1:0] tree_out;
  reg [BALANCE_WIDTH-1:0] fifo_in;
  reg [BALANCE_WIDTH-1:0] lane_account_reg [0:LANES-1];
  reg [BALANCE_WIDTH-1:0] pipe_account_reg;
  reg [BALANCE_WIDTH-1:0] tree_account_reg;
  reg [BALANCE_WIDTH-1:0] fifo_account_reg;
  integer                 flow_lane;

  always @(*) begin
    pipe_in = {BALANCE_WIDTH{1'b0}};
    pipe_out = {BALANCE_WIDTH{1'b0}};
    fifo_in = {BALANCE_WIDTH{1'b0}};
    tree_out = {BALANCE_WIDTH{1'b0}};
    for (flow_lane = 0; flow_lane < LANES; flow_lane = flow_lane + 1) begin
      lane_in[flow_lane] = (dut.lane_private[flow_lane] && upd_watched[flow_lane]) ?
          BALANCE_WIDTH'($signed(upd_weight[flow_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH])) :
          {BALANCE_WIDTH{1'b0}};
      lane_to_tree[flow_lane] = lane_flush_out[flow_lane];
      lane_to_out[flow_lane] = lane_crossed_out[flow_lane];
      if (dut.issue_beat && !upd_marker && upd_lane_valid[flow_lane] && upd_watched[flow_lane] &&
          (!dut.context_private || upd_side[2*flow_lane+:2] != 2'b00)) begin
        pipe_in = pipe_in + BALANCE_WIDTH'($signed(upd_weight[flow_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]));
      end
      if (dut.stage_valid_reg[STAGES-1] && dut.lane_valid_reg[STAGES-1][flow_lane] &&
          (dut.kind_reg[STAGES-1] == OP_DIRECT ||
           (dut.kind_reg[STAGES-1] == OP_PIXEL &&
            dut.side_reg[STAGES-1][2*flow_lane+:2] != 2'b00)) &&
          stage_watched[(STAGES-1)*LANES+flow_lane]) begin
        pipe_out = pipe_out +
            BALANCE_WIDTH'($signed(dut.weight_reg[STAGES-1][flow_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]));
      end
      if (dut.out_push && !dut.out_marker && dut.beat_lane_valid[flow_lane] && beat_watched[flow_lane]) begin
        fifo_in = fifo_in +
            BALANCE_WIDTH'($signed(dut.beat_weight[flow_lane*UPDATE_WIDTH+:UPDATE_WIDTH]));
      end
    end
    if (watch_private && dut.stage_valid_reg[4] && dut.kind_reg[4] == OP_FLUSH &&
        dut.word_reg[4] == watch_word) begin
      tree_out = BALANCE_WIDTH'($signed(watch_half ? dut.u_tree_high.sum_reg : dut.u_tree_low.sum_reg));
    end
  end

  always @(posedge clk) begin
    for (flow_lane = 0; flow_lane < LANES; flow_lane = flow_lane + 1) begin
      if (!rst_n) begin
        lane_account_reg[flow_lane] <= {BALANCE_WIDTH{1'b0}};
      end else begin
        lane_account_reg[flow_lane] <= lane_account_reg[flow_lane] + lane_in[flow_lane] -
            lane_to_tree[flow_lane] - lane_to_out[flow_lane];
      end
    end
    if (!rst_n) begin
      pipe_account_reg <= {BALANCE_WIDTH{1'b0}};
      tree_account_reg <= {BALANCE_WIDTH{1'b0}};
      fifo_account_reg <= {BALANCE_WIDTH{1'b0}};
    end else begin
      pipe_account_reg <= pipe_account_reg + pipe_in - pipe_out;
      tree_account_reg <= tree_account_reg + lane_to_tree[0] + lane_to_tree[1] - tree_out;
      fifo_account_reg <= fifo_account_reg + fifo_in - left_now;
    end
  end

  wire accounts_zero = lane_account_reg[0] == 0 && lane_account_reg[1] == 0 &&
      pipe_account_reg == 0 && tree_account_reg == 0 && fifo_account_reg == 0;
  wire lanes_balanced = lane_account_reg[0] == lane_held[0] &&
      lane_account_reg[1] == lane_held[1];
  wire ledger_balanced = balance_reg == lane_account_reg[0] + lane_account_reg[1] +
      pipe_account_reg + tree_account_reg + fifo_account_reg;

  wire conserved = (balance_reg == held);
  wire balance_zero = (balance_reg == {BALANCE_WIDTH{1'b0}});

  // FIFO LEVEL AND CREDITS
  wire [OUT_POINTER_WIDTH-1:0] out_used =
      dut.g_out[0].g_lead.u_out.tail_reg - dut.g_out[0].g_lead.u_out.head_reg;
  wire [3:0] stages_busy = dut.stage_valid_reg[0] + dut.stage_valid_reg[1] +
      dut.stage_valid_reg[2] + dut.stage_valid_reg[3] + dut.stage_valid_reg[4];

  // SUPPORTING INVARIANTS
  // Proved on their own, and taken as assumptions where the balance is proved.
  wire [PARTIAL_WIDTH-1:0] partial_low = dut.u_tree_low.partial_reg[0];
  wire [PARTIAL_WIDTH-1:0] partial_high = dut.u_tree_high.partial_reg[0];
  wire tree_busy = dut.stage_valid_reg[3] && dut.kind_reg[3] == OP_FLUSH;

  wire support_init = init_done || (!dut.end_active_reg && dut.stage_valid_reg == 0 &&
      dut.g_out[0].g_lead.u_out.count_reg == 0 && (&lane_quiet) && (&lane_init_ok));
  wire support_aligned = &lane_aligned;
  wire support_reads = (&lane_read_ok) && (&lane_forward_ok);
  wire support_range = !init_done || (&lane_range_ok);
  wire support_flush_range = (&lane_flush_range_ok) && (!tree_busy ||
      (partial_low[PARTIAL_WIDTH-1] == partial_low[UPDATE_WIDTH-1] &&
       partial_high[PARTIAL_WIDTH-1] == partial_high[UPDATE_WIDTH-1]));
  wire support_fifo = dut.g_out[0].g_lead.u_out.count_reg <= OUT_DEPTH &&
      out_used == dut.g_out[0].g_lead.u_out.count_reg[OUT_POINTER_WIDTH-1:0] &&
      dut.g_out[0].g_lead.u_out.count_reg + stages_busy <= OUT_DEPTH;
  wire support_end = !dut.end_active_reg || (upd_held && upd_held_payload[HOLD_WIDTH-1]);
  wire support_all = support_init && support_aligned && support_reads && support_range &&
      support_flush_range && support_fifo && support_end;

  assert_init_quiet : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_init) `CSW_FORMAL_FAIL;
  assert_aligned : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_aligned) `CSW_FORMAL_FAIL;
  assert_reads : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_reads) `CSW_FORMAL_FAIL;
  assert_range : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_range) `CSW_FORMAL_FAIL;
  assert_flush_range : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_flush_range) `CSW_FORMAL_FAIL;
  assert_fifo : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_fifo) `CSW_FORMAL_FAIL;
  assert_end_held : assert property (@(posedge clk) !CHECK_SUPPORT || !checking ||
      support_end) `CSW_FORMAL_FAIL;

`ifdef FORMAL
  always @(*) begin
    if (ASSUME_SUPPORT && checking) begin
      assume (support_all);
    end
  end
`endif

  // ACCOUNTS AND CONSERVATION
  assert_init_balance : assert property (@(posedge clk) !CHECK_TOTAL || !checking || init_done ||
      balance_zero) `CSW_FORMAL_FAIL;
  assert_lane_accounts : assert property (@(posedge clk) !CHECK_LANES || !checking ||
      (init_done ? lanes_balanced : accounts_zero)) `CSW_FORMAL_FAIL;
  assert_pipe_account : assert property (@(posedge clk) !CHECK_PIPE || !checking ||
      pipe_account_reg == held_pipe) `CSW_FORMAL_FAIL;
  assert_tree_account : assert property (@(posedge clk) !CHECK_TREE || !checking ||
      tree_account_reg == held_tree) `CSW_FORMAL_FAIL;
  assert_fifo_account : assert property (@(posedge clk) !CHECK_FIFO || !checking ||
      fifo_account_reg == held_fifo) `CSW_FORMAL_FAIL;
  // what the beat accepted brings equals what enters the lanes and the op
  // pipeline, and what is pushed equals what leaves stage 5
  wire issue_flow = (entered_now == lane_in[0] + lane_in[1] + pipe_in);
  wire output_flow = (fifo_in == lane_to_out[0] + lane_to_out[1] + pipe_out + tree_out);

  assert_issue_flow : assert property (@(posedge clk) !CHECK_FLOWS || !checking ||
      issue_flow) `CSW_FORMAL_FAIL;
  assert_output_flow : assert property (@(posedge clk) !CHECK_FLOWS || !checking ||
      output_flow) `CSW_FORMAL_FAIL;

  // the flows, proved in their own task, taken as given for the ledger
`ifdef FORMAL
  always @(*) begin
    if (ASSUME_FLOWS && checking) begin
      assume (issue_flow && output_flow);
    end
  end
`endif
  assert_ledger : assert property (@(posedge clk) !CHECK_LEDGER || !checking ||
      ledger_balanced) `CSW_FORMAL_FAIL;
  assert_conserved : assert property (@(posedge clk) !CHECK_TOTAL || !checking || !init_done ||
      conserved) `CSW_FORMAL_FAIL;

  // FLUSH RACES
  // A word flush and a pixel op on the same word, one to three stages apart in
  // either order. The youngest write of a half ahead of the op at stage 2 is
  // the one it must see.
  wire [LANES-1:0] race_seen;
  wire [LANES-1:0] hot_crossing;

  // sweep flushes by stage
  reg [STAGES-1:0] sweep_stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_stage_reg <= {STAGES{1'b0}};
    end else begin
      sweep_stage_reg <= {sweep_stage_reg[STAGES-2:0], dut.issue_sweep_flush};
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_race
      wire [1:0] pixel_ahead;
      wire [1:0] flush_ahead;
      wire       pixel2 = dut.g_lane[lane].u_lane.pixel2_reg;
      wire       flush2 = dut.g_lane[lane].u_lane.flush2_reg;
      wire [WORD_INDEX_WIDTH-1:0] word2 = dut.g_lane[lane].u_lane.word2_reg;
      wire       half2 = dut.g_lane[lane].u_lane.half2_reg;

      // nearest op ahead on the same word, by stage
      wire       hit3 = dut.g_lane[lane].u_lane.word3_reg == word2 &&
          (dut.g_lane[lane].u_lane.pixel3_reg || dut.g_lane[lane].u_lane.flush3_reg);
      wire       hit4 = dut.g_lane[lane].u_lane.word4_reg == word2 &&
          (dut.g_lane[lane].u_lane.pixel4_reg || dut.g_lane[lane].u_lane.flush4_reg);
      wire       hit5 = lane_word5[lane] == word2 && (lane_pixel5[lane] || lane_flush5[lane]);

      // pixel op behind a word flush: it starts again from 0
      wire after_flush1 = pixel2 && hit3 && dut.g_lane[lane].u_lane.flush3_reg;
      wire after_flush2 = pixel2 && !hit3 && hit4 && dut.g_lane[lane].u_lane.flush4_reg;
      wire after_flush3 = pixel2 && !hit3 && !hit4 && hit5 && lane_flush5[lane];

      // word flush behind a pixel op: it takes the value the pixel op wrote
      wire before_flush1 = flush2 && hit3 && dut.g_lane[lane].u_lane.pixel3_reg;
      wire before_flush2 = flush2 && !hit3 && hit4 && dut.g_lane[lane].u_lane.pixel4_reg;
      wire before_flush3 = flush2 && !hit3 && !hit4 && hit5 && lane_pixel5[lane];
      wire [VALUE_WIDTH-1:0] read3 = dut.g_lane[lane].u_lane.half3_reg ?
          dut.g_lane[lane].u_lane.current_high : dut.g_lane[lane].u_lane.current_low;
      wire [VALUE_WIDTH-1:0] read4 = dut.g_lane[lane].u_lane.half4_reg ?
          dut.g_lane[lane].u_lane.current_high : dut.g_lane[lane].u_lane.current_low;
      wire [VALUE_WIDTH-1:0] read5 = lane_half5[lane] ?
          dut.g_lane[lane].u_lane.current_high : dut.g_lane[lane].u_lane.current_low;

      assert_race_flush_pixel : assert property (@(posedge clk) !CHECK_LANES || !checking ||
          !(after_flush1 || after_flush2 || after_flush3) ||
          dut.g_lane[lane].u_lane.current == {VALUE_WIDTH{1'b0}}) `CSW_FORMAL_FAIL;
      assert_race_pixel_flush_1 : assert property (@(posedge clk) !CHECK_LANES || !checking ||
          !before_flush1 || read3 == dut.g_lane[lane].u_lane.value3_reg) `CSW_FORMAL_FAIL;
      assert_race_pixel_flush_2 : assert property (@(posedge clk) !CHECK_LANES || !checking ||
          !before_flush2 || read4 == dut.g_lane[lane].u_lane.value4_reg) `CSW_FORMAL_FAIL;
      assert_race_pixel_flush_3 : assert property (@(posedge clk) !CHECK_LANES || !checking ||
          !before_flush3 || read5 == dut.g_lane[lane].u_lane.value5_reg) `CSW_FORMAL_FAIL;

      // a threshold crossing at stage 2 next to a sweep flush of its word
      wire crossing2 = pixel2 && dut.g_lane[lane].u_lane.crossed;
      wire sweep_near = (sweep_stage_reg[0] && dut.g_lane[lane].u_lane.word1_reg == word2) ||
          (sweep_stage_reg[2] && dut.g_lane[lane].u_lane.word3_reg == word2) ||
          (sweep_stage_reg[3] && dut.g_lane[lane].u_lane.word4_reg == word2) ||
          (sweep_stage_reg[4] && lane_word5[lane] == word2);

      assign race_seen[lane] = crossing2 && sweep_near;
      assign hot_crossing[lane] = crossing2 && (dut.sweep_remaining_reg != {WORDS{1'b0}});
    end
  endgenerate

  // WHOLE JOB AT ITS MARKER
  // One marker, picked freely by watch_start, is watched. From its acceptance
  // on, the weights still owed are counted down as they leave, and none may be
  // owed when it leaves.
  reg [MARKER_COUNT_WIDTH-1:0] markers_in_reg;
  reg [MARKER_COUNT_WIDTH-1:0] markers_out_reg;
  reg                          watch_armed_reg;
  reg [MARKER_COUNT_WIDTH-1:0] watch_index_reg;
  reg [     BALANCE_WIDTH-1:0] owed_reg;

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
      end else if (acc_marker_fire && markers_out_reg == watch_index_reg) begin
        watch_armed_reg <= 1'b0;
      end
    end
    if (!watch_armed_reg) begin
      owed_reg <= balance_reg - left_now;
    end else begin
      owed_reg <= owed_reg - left_now;
    end
  end

  wire watched_leaves = watch_armed_reg && acc_marker_fire && markers_out_reg == watch_index_reg;
  wire [MARKER_COUNT_WIDTH-1:0] markers_inside = markers_in_reg - markers_out_reg;

  assert_job_complete : assert property (@(posedge clk) !CHECK_JOBS || !checking || !watched_leaves ||
      owed_reg == {BALANCE_WIDTH{1'b0}}) `CSW_FORMAL_FAIL;
  assert_marker_empty : assert property (@(posedge clk) !CHECK_JOBS || !checking || !acc_valid ||
      !acc_marker || acc_lane_valid == {LANES{1'b0}}) `CSW_FORMAL_FAIL;
  assert_marker_order : assert property (@(posedge clk) !CHECK_JOBS || !checking ||
      markers_inside <= OUT_DEPTH) `CSW_FORMAL_FAIL;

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

  assert_progress : assert property (@(posedge clk) !CHECK_JOBS || !checking ||
      wait_reg < PROGRESS_BOUND) `CSW_FORMAL_FAIL;

  // REACHED STATES
  // A threshold crossing races a sweep flush of its word, then the end flush
  // runs and the marker that closes it leaves.
  reg                          race_reg;
  reg                          race_end_reg;
  reg                          race_marker_reg;
  reg [MARKER_COUNT_WIDTH-1:0] race_marker_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      race_reg <= 1'b0;
      race_end_reg <= 1'b0;
      race_marker_reg <= 1'b0;
    end else begin
      if (|race_seen) begin
        race_reg <= 1'b1;
      end
      if (race_reg && dut.issue_end_flush) begin
        race_end_reg <= 1'b1;
      end
      if (race_end_reg && !race_marker_reg && dut.issue_end_marker) begin
        race_marker_reg <= 1'b1;
        race_marker_index_reg <= markers_in_reg;
      end
    end
  end

`ifndef FORMAL
  // reached states, counted in simulation
  integer reached_crossing = 0;
  integer reached_hot_sweep = 0;
  integer reached_sweep_race = 0;
  integer reached_race_end = 0;
  integer longest_wait = 0;

  always @(posedge clk) begin
    if (checking) begin
      reached_crossing <= reached_crossing + (|dut.lane_crossed);
      reached_hot_sweep <= reached_hot_sweep + (|hot_crossing);
      reached_sweep_race <= reached_sweep_race + (|race_seen);
      reached_race_end <= reached_race_end + (race_marker_reg && acc_marker_fire &&
          markers_out_reg == race_marker_index_reg);
      if (wait_reg > longest_wait) begin
        longest_wait <= wait_reg;
      end
    end
  end
`endif

  cover_crossing : cover property (@(posedge clk) checking && (|dut.lane_crossed));
  cover_hot_sweep : cover property (@(posedge clk) checking && (|hot_crossing));
  cover_sweep_race : cover property (@(posedge clk) checking && (|race_seen));
  cover_race_end_flush : cover property (@(posedge clk) checking && race_end_reg);
  cover_race_end : cover property (@(posedge clk) checking && race_marker_reg && acc_marker_fire &&
      markers_out_reg == race_marker_index_reg);

endmodule

// A lane counts to its private bin, or to a side bin numbered after them.
module csw_private_formal_match #(
    parameter PRIV_BINS = 8,
    parameter BIN_INDEX_WIDTH = 4
) (
    input  wire [                1:0] side,
    input  wire [BIN_INDEX_WIDTH-1:0] bin,
    input  wire [                3:0] watch_bin,
    output wire                       match
);

  assign match = side[`CSW_SIDE_UNDERFLOW] ? (watch_bin == PRIV_BINS) :
      side[`CSW_SIDE_OVERFLOW] ? (watch_bin == PRIV_BINS + 1) :
      (watch_bin == bin[$clog2(PRIV_BINS)-1:0]);

endmodule
