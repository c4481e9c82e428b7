// Per-lane private bins with threshold, sweep and end-of-job flushes.
`include "csw_defs.vh"

module csw_private #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096,
    parameter PRIV_BINS = 256,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    parameter PRIV_THRESHOLD_LOG2 = `CSW_PRIV_THRESHOLD_LOG2,
    parameter WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH,
    parameter BIN_INDEX_WIDTH = $clog2(SHARED_BINS),
    parameter UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES)
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                        job_push,
    input  wire                        job_private,
    input  wire [`CSW_SWEEP_WIDTH-1:0] job_sweep_period,
    output wire                        job_ready,
    output wire                        init_done,

    // LANE UPDATES IN
    input  wire                             upd_valid,
    output wire                             upd_ready,
    input  wire                             upd_marker,
    input  wire                             upd_read_error,
    input  wire [                LANES-1:0] upd_lane_valid,
    input  wire [              2*LANES-1:0] upd_side,
    input  wire [LANES*BIN_INDEX_WIDTH-1:0] upd_bin,
    input  wire [   LANES*WEIGHT_WIDTH-1:0] upd_weight,

    // ACCUMULATE UPDATES OUT
    output wire                             acc_valid,
    input  wire                             acc_ready,
    output wire                             acc_marker,
    output wire                             acc_read_error,
    output wire [                LANES-1:0] acc_lane_valid,
    output wire [              2*LANES-1:0] acc_side,
    output wire [LANES*BIN_INDEX_WIDTH-1:0] acc_bin,
    output wire [   LANES*UPDATE_WIDTH-1:0] acc_weight
);

  localparam VALUE_WIDTH = PRIV_WIDTH;
  localparam SWEEP_WIDTH = `CSW_SWEEP_WIDTH;
  localparam WORDS = PRIV_BINS / 2;
  localparam WORD_INDEX_WIDTH = $clog2(WORDS);
  localparam CONTEXT_DEPTH = 2;
  localparam CONTEXT_WIDTH = 1 + SWEEP_WIDTH;
  localparam OUT_DEPTH = 8;
  localparam OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam STAGES = 5;
  localparam LANE_OUT_WIDTH = 1 + 2 + BIN_INDEX_WIDTH + UPDATE_WIDTH;
  localparam OUT_WIDTH = 2 + LANES * LANE_OUT_WIDTH;
  localparam FLOP_ARRAY_BITS = 4096;
  localparam OUT_PARTS = (OUT_WIDTH * OUT_DEPTH + FLOP_ARRAY_BITS - 1) / FLOP_ARRAY_BITS;
  localparam OUT_PART_WIDTH = (OUT_WIDTH + OUT_PARTS - 1) / OUT_PARTS;

  // OP KINDS
  localparam [1:0] OP_DIRECT = 2'd0;
  localparam [1:0] OP_PIXEL = 2'd1;
  localparam [1:0] OP_FLUSH = 2'd2;
  localparam [1:0] OP_MARKER = 2'd3;

  // JOB CONTEXT FIFO
  // The FIFO level and the output push_ready are only watched by the bound
  // checker, the credits keep the output FIFO from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(CONTEXT_DEPTH+1)-1:0] context_count;
  wire                               out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               context_valid;
  wire                               context_pop;
  wire [          CONTEXT_WIDTH-1:0] context_data;
  wire                               context_private = context_data[SWEEP_WIDTH];
  wire [            SWEEP_WIDTH-1:0] context_period = context_data[SWEEP_WIDTH-1:0];

  csw_fifo #(
      .WIDTH(CONTEXT_WIDTH),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_ready(job_ready),
      .push_data({job_private, job_sweep_period}),
      .pop_valid(context_valid),
      .pop_ready(context_pop),
      .pop_data(context_data),
      .count(context_count)
  );

  // CLEAR AFTER RESET
  reg                        init_busy_reg;
  reg [WORD_INDEX_WIDTH-1:0] init_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_word_reg <= {WORD_INDEX_WIDTH{1'b0}};
    end else if (init_busy_reg) begin
      init_word_reg <= init_word_reg + 1'b1;
      if (init_word_reg == WORDS[WORD_INDEX_WIDTH-1:0] - 1'b1) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_reg;

  // FLUSH STATE
  reg [WORDS-1:0] dirty_reg;
  reg [WORDS-1:0] end_remaining_reg;
  reg end_active_reg;
  reg [WORDS-1:0] sweep_remaining_reg;
  reg [SWEEP_WIDTH-1:0] sweep_count_reg;

  wire [WORDS-1:0] flush_vector = end_active_reg ? end_remaining_reg : sweep_remaining_reg;
  wire flush_any = |flush_vector;
  wire sweep_any = |sweep_remaining_reg;

  // lowest pending word
  reg [WORD_INDEX_WIDTH-1:0] flush_word;
  integer word_index;

  always @(*) begin
    flush_word = {WORD_INDEX_WIDTH{1'b0}};
    for (word_index = WORDS - 1; word_index >= 0; word_index = word_index - 1) begin
      if (flush_vector[word_index]) begin
        flush_word = word_index[WORD_INDEX_WIDTH-1:0];
      end
    end
  end

  wire    [          WORDS-1:0] flush_onehot = {{(WORDS - 1) {1'b0}}, 1'b1} << flush_word;

  // OUTPUT CREDITS
  // Every op in flight holds one entry of the output FIFO, so the pipeline
  // never has to stall after issue.
  reg     [         STAGES-1:0] stage_valid_reg;
  wire    [OUT_COUNT_WIDTH-1:0] out_count;
  reg     [OUT_COUNT_WIDTH-1:0] in_flight;
  integer                       stage_index;

  always @(*) begin
    in_flight = {OUT_COUNT_WIDTH{1'b0}};
    for (stage_index = 0; stage_index < STAGES; stage_index = stage_index + 1) begin
      in_flight = in_flight + {{(OUT_COUNT_WIDTH - 1) {1'b0}}, stage_valid_reg[stage_index]};
    end
  end

  wire credit_ok = ({1'b0, out_count} + {1'b0, in_flight}) < OUT_DEPTH;

  // OP SELECT
  wire beat_present = upd_valid && context_valid && init_done;
  wire private_marker = beat_present && upd_marker && context_private;
  wire end_start = !end_active_reg && private_marker;
  wire issue_end_flush = end_active_reg && flush_any && credit_ok;
  wire issue_end_marker = end_active_reg && !flush_any && credit_ok;
  wire sweep_slot = !end_active_reg && !private_marker && sweep_any && context_valid &&
      context_private && init_done;
  wire issue_sweep_flush = sweep_slot && credit_ok;
  wire issue_beat = !end_active_reg && !private_marker && !sweep_slot && beat_present && credit_ok;

  wire issue_valid = issue_end_flush || issue_end_marker || issue_sweep_flush || issue_beat;
  wire issue_flush = issue_end_flush || issue_sweep_flush;
  reg [1:0] issue_kind;

  always @(*) begin
    if (issue_flush) begin
      issue_kind = OP_FLUSH;
    end else if (issue_end_marker || upd_marker) begin
      issue_kind = OP_MARKER;
    end else if (context_private) begin
      issue_kind = OP_PIXEL;
    end else begin
      issue_kind = OP_DIRECT;
    end
  end

  wire issue_pixel = issue_beat && !upd_marker && context_private;

  assign upd_ready   = issue_beat || issue_end_marker;
  assign context_pop = upd_ready && upd_marker;

  // PRIVATE LANES OF THE BEAT
  wire [LANES-1:0] lane_private;
  wire [WORDS-1:0] lane_mark[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mark
      assign lane_private[lane] = issue_pixel && upd_lane_valid[lane] &&
          (upd_side[2*lane+:2] == 2'b00);
      assign lane_mark[lane] = lane_private[lane] ?
          ({{(WORDS - 1) {1'b0}}, 1'b1} << upd_bin[lane*BIN_INDEX_WIDTH+1+:WORD_INDEX_WIDTH]) :
          {WORDS{1'b0}};
    end
  endgenerate

  reg [WORDS-1:0] dirty_set;
  integer mark_lane;

  always @(*) begin
    dirty_set = {WORDS{1'b0}};
    for (mark_lane = 0; mark_lane < LANES; mark_lane = mark_lane + 1) begin
      dirty_set = dirty_set | lane_mark[mark_lane];
    end
  end

  // DIRTY VECTOR, END FLUSH AND SWEEP
  // Marks and clears both take effect at issue, where ops are in order, so a
  // younger mark always follows an older clear. The end flush therefore does
  // not wait for the pipeline to empty.
  wire sweep_expired = (sweep_count_reg + 1'b1 >= context_period);
  wire sweep_running = context_valid && context_private && !end_active_reg &&
      (context_period != {SWEEP_WIDTH{1'b0}}) && init_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      dirty_reg <= {WORDS{1'b0}};
      end_remaining_reg <= {WORDS{1'b0}};
      end_active_reg <= 1'b0;
      sweep_remaining_reg <= {WORDS{1'b0}};
      sweep_count_reg <= {SWEEP_WIDTH{1'b0}};
    end else begin
      dirty_reg <= (dirty_reg & ~(issue_flush ? flush_onehot : {WORDS{1'b0}})) | dirty_set;

      if (end_start) begin
        end_active_reg <= 1'b1;
        end_remaining_reg <= dirty_reg;
      end else if (issue_end_flush) begin
        end_remaining_reg <= end_remaining_reg & ~flush_onehot;
      end else if (issue_end_marker) begin
        end_active_reg <= 1'b0;
      end

      if (end_start || context_pop) begin
        sweep_remaining_reg <= {WORDS{1'b0}};
      end else if (issue_sweep_flush) begin
        sweep_remaining_reg <= sweep_remaining_reg & ~flush_onehot;
      end else if (sweep_running && sweep_expired && !sweep_any) begin
        sweep_remaining_reg <= dirty_reg;
      end

      if (context_pop || !sweep_running) begin
        sweep_count_reg <= {SWEEP_WIDTH{1'b0}};
      end else if (sweep_expired) begin
        if (!sweep_any) begin
          sweep_count_reg <= {SWEEP_WIDTH{1'b0}};
        end
      end else begin
        sweep_count_reg <= sweep_count_reg + 1'b1;
      end
    end
  end

  // LANES
  wire [LANES*VALUE_WIDTH-1:0] flush_low;
  wire [LANES*VALUE_WIDTH-1:0] flush_high;
  wire [            LANES-1:0] lane_crossed;
  wire [LANES*VALUE_WIDTH-1:0] lane_crossed_value;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      csw_private_lane #(
          .PRIV_BINS(PRIV_BINS),
          .PRIV_WIDTH(PRIV_WIDTH),
          .PRIV_THRESHOLD_LOG2(PRIV_THRESHOLD_LOG2),
          .WEIGHT_WIDTH(WEIGHT_WIDTH),
          .WORD_INDEX_WIDTH(WORD_INDEX_WIDTH)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .init_valid(init_busy_reg),
          .init_word(init_word_reg),
          .issue_pixel(lane_private[lane]),
          .issue_flush(issue_flush),
          .issue_word(issue_flush ? flush_word : upd_bin[lane*BIN_INDEX_WIDTH+1+:WORD_INDEX_WIDTH]),
          .issue_half(upd_bin[lane*BIN_INDEX_WIDTH]),
          .issue_weight(upd_weight[lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]),
          .flush_low(flush_low[lane*VALUE_WIDTH+:VALUE_WIDTH]),
          .flush_high(flush_high[lane*VALUE_WIDTH+:VALUE_WIDTH]),
          .out_crossed(lane_crossed[lane]),
          .out_value(lane_crossed_value[lane*VALUE_WIDTH+:VALUE_WIDTH])
      );
    end
  endgenerate

  // WORD FLUSH SUMS
  wire [UPDATE_WIDTH-1:0] sum_low;
  wire [UPDATE_WIDTH-1:0] sum_high;

  csw_private_tree #(
      .LANES(LANES),
      .IN_WIDTH(VALUE_WIDTH),
      .OUT_WIDTH(UPDATE_WIDTH)
  ) u_tree_low (
      .clk(clk),
      .in_values(flush_low),
      .sum(sum_low)
  );

  csw_private_tree #(
      .LANES(LANES),
      .IN_WIDTH(VALUE_WIDTH),
      .OUT_WIDTH(UPDATE_WIDTH)
  ) u_tree_high (
      .clk(clk),
      .in_values(flush_high),
      .sum(sum_high)
  );

  // OP PIPELINE
  reg [                      1:0] kind_reg      [0:STAGES-1];
  reg                             read_error_reg[0:STAGES-1];
  reg [     WORD_INDEX_WIDTH-1:0] word_reg      [0:STAGES-1];
  reg [                LANES-1:0] lane_valid_reg[0:STAGES-1];
  reg [              2*LANES-1:0] side_reg      [0:STAGES-1];
  reg [LANES*BIN_INDEX_WIDTH-1:0] bin_reg       [0:STAGES-1];
  reg [   LANES*WEIGHT_WIDTH-1:0] weight_reg    [0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], issue_valid};
    end
  end

  always @(posedge clk) begin
    kind_reg[0] <= issue_kind;
    read_error_reg[0] <= upd_read_error && upd_marker;
    word_reg[0] <= flush_word;
    lane_valid_reg[0] <= upd_lane_valid;
    side_reg[0] <= upd_side;
    bin_reg[0] <= upd_bin;
    weight_reg[0] <= upd_weight;
    for (stage_index = 1; stage_index < STAGES; stage_index = stage_index + 1) begin
      kind_reg[stage_index] <= kind_reg[stage_index-1];
      read_error_reg[stage_index] <= read_error_reg[stage_index-1];
      word_reg[stage_index] <= word_reg[stage_index-1];
      lane_valid_reg[stage_index] <= lane_valid_reg[stage_index-1];
      side_reg[stage_index] <= side_reg[stage_index-1];
      bin_reg[stage_index] <= bin_reg[stage_index-1];
      weight_reg[stage_index] <= weight_reg[stage_index-1];
    end
  end

  // OUTPUT BEAT AT STAGE 5
  localparam LAST = STAGES - 1;
  wire [1:0] out_kind = kind_reg[LAST];
  wire out_op_valid = stage_valid_reg[LAST];
  reg [LANES-1:0] beat_lane_valid;
  reg [2*LANES-1:0] beat_side;
  reg [LANES*BIN_INDEX_WIDTH-1:0] beat_bin;
  reg [LANES*UPDATE_WIDTH-1:0] beat_weight;
  integer out_lane;

  always @(*) begin
    beat_lane_valid = {LANES{1'b0}};
    beat_side = {(2 * LANES) {1'b0}};
    beat_bin = bin_reg[LAST];
    beat_weight = {(LANES * UPDATE_WIDTH) {1'b0}};
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      beat_weight[out_lane*UPDATE_WIDTH+:UPDATE_WIDTH] = {
        {(UPDATE_WIDTH - WEIGHT_WIDTH) {weight_reg[LAST][out_lane*WEIGHT_WIDTH+WEIGHT_WIDTH-1]}},
        weight_reg[LAST][out_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]
      };
    end
    case (out_kind)
      OP_DIRECT: begin
        beat_lane_valid = lane_valid_reg[LAST];
        beat_side = side_reg[LAST];
      end
      OP_PIXEL: begin
        for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
          if (lane_valid_reg[LAST][out_lane] && side_reg[LAST][2*out_lane+:2] != 2'b00) begin
            beat_lane_valid[out_lane] = 1'b1;
            beat_side[2*out_lane+:2]  = side_reg[LAST][2*out_lane+:2];
          end else if (lane_crossed[out_lane]) begin
            beat_lane_valid[out_lane] = 1'b1;
            beat_weight[out_lane*UPDATE_WIDTH+:UPDATE_WIDTH] = {
              {(UPDATE_WIDTH - VALUE_WIDTH) {lane_crossed_value[out_lane*VALUE_WIDTH+VALUE_WIDTH-1]}},
              lane_crossed_value[out_lane*VALUE_WIDTH+:VALUE_WIDTH]
            };
          end
        end
      end
      OP_FLUSH: begin
        beat_lane_valid[0] = (sum_low != {UPDATE_WIDTH{1'b0}});
        beat_lane_valid[1] = (sum_high != {UPDATE_WIDTH{1'b0}});
        beat_bin[0+:BIN_INDEX_WIDTH] = {
          {(BIN_INDEX_WIDTH - WORD_INDEX_WIDTH - 1) {1'b0}}, word_reg[LAST], 1'b0
        };
        beat_bin[BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] = {
          {(BIN_INDEX_WIDTH - WORD_INDEX_WIDTH - 1) {1'b0}}, word_reg[LAST], 1'b1
        };
        beat_weight[0+:UPDATE_WIDTH] = sum_low;
        beat_weight[UPDATE_WIDTH+:UPDATE_WIDTH] = sum_high;
      end
      default: begin
      end
    endcase
  end

  wire out_marker = (out_kind == OP_MARKER);
  wire out_push = out_op_valid && (out_marker || (beat_lane_valid != {LANES{1'b0}}));

  // OUTPUT FIFO
  // The entry is split over several FIFOs that move together, to keep each
  // flop array within the 4,096 bits that synthesis takes as flops.
  wire [OUT_WIDTH-1:0] out_data;
  wire [OUT_WIDTH-1:0] out_push_data = {
    out_marker,
    out_marker && read_error_reg[LAST],
    beat_lane_valid,
    beat_side,
    beat_bin,
    beat_weight
  };

  genvar part;
  generate
    for (part = 0; part < OUT_PARTS; part = part + 1) begin : g_out
      localparam PART_LOW = part * OUT_PART_WIDTH;
      localparam PART_WIDTH = (part == OUT_PARTS - 1) ? OUT_WIDTH - PART_LOW : OUT_PART_WIDTH;
      if (part == 0) begin : g_lead
        csw_fifo #(
            .WIDTH(PART_WIDTH),
            .DEPTH(OUT_DEPTH)
        ) u_out (
            .clk(clk),
            .rst_n(rst_n),
            .push_valid(out_push),
            .push_ready(out_push_ready),
            .push_data(out_push_data[PART_LOW+:PART_WIDTH]),
            .pop_valid(acc_valid),
            .pop_ready(acc_ready),
            .pop_data(out_data[PART_LOW+:PART_WIDTH]),
            .count(out_count)
        );
      end else begin : g_follow
        // same level as the lead part at all times
        /* verilator lint_off UNUSEDSIGNAL */
        wire                       follow_push_ready;
        wire                       follow_pop_valid;
        wire [OUT_COUNT_WIDTH-1:0] follow_count;
        /* verilator lint_on UNUSEDSIGNAL */

        csw_fifo #(
            .WIDTH(PART_WIDTH),
            .DEPTH(OUT_DEPTH)
        ) u_out (
            .clk(clk),
            .rst_n(rst_n),
            .push_valid(out_push),
            .push_ready(follow_push_ready),
            .push_data(out_push_data[PART_LOW+:PART_WIDTH]),
            .pop_valid(follow_pop_valid),
            .pop_ready(acc_ready),
            .pop_data(out_data[PART_LOW+:PART_WIDTH]),
            .count(follow_count)
        );
      end
    end
  endgenerate

  assign {acc_marker, acc_read_error, acc_lane_valid, acc_side, acc_bin, acc_weight} = out_data;

endmodule
