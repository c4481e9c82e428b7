// Assertions on csw_private handshakes, FIFOs and flush invariants.
`include "csw_defs.vh"

module csw_private_checker #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096,
    parameter PRIV_BINS = 256,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH,
    parameter WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH,
    parameter BIN_INDEX_WIDTH = $clog2(SHARED_BINS),
    parameter UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES),
    parameter WORDS = PRIV_BINS / 2,
    parameter OUT_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // PORTS
    input wire                               job_push,
    input wire                               job_ready,
    input wire                               init_done,
    input wire                               upd_valid,
    input wire                               upd_ready,
    input wire                               upd_marker,
    input wire                               upd_read_error,
    input wire [                  LANES-1:0] upd_lane_valid,
    input wire [                2*LANES-1:0] upd_side,
    input wire [  LANES*BIN_INDEX_WIDTH-1:0] upd_bin,
    input wire [     LANES*WEIGHT_WIDTH-1:0] upd_weight,
    input wire                               acc_valid,
    input wire                               acc_ready,
    input wire                               acc_marker,
    input wire                               acc_read_error,
    input wire [                  LANES-1:0] acc_lane_valid,
    input wire [                2*LANES-1:0] acc_side,
    input wire [  LANES*BIN_INDEX_WIDTH-1:0] acc_bin,
    input wire [     LANES*UPDATE_WIDTH-1:0] acc_weight,

    // INTERNALS
    input wire                           context_valid,
    input wire                           context_pop,
    input wire                           context_private,
    input wire                           out_push,
    input wire                           out_push_ready,
    input wire [$clog2(OUT_DEPTH+1)-1:0] out_count,
    input wire [$clog2(OUT_DEPTH+1)-1:0] in_flight,
    input wire                           issue_end_marker,
    input wire                           issue_sweep_flush,
    input wire                           issue_pixel,
    input wire                           end_active_reg,
    input wire [              WORDS-1:0] end_remaining_reg,
    input wire [              WORDS-1:0] sweep_remaining_reg,
    input wire [              WORDS-1:0] dirty_reg
);

  localparam PRIV_INDEX_WIDTH = $clog2(PRIV_BINS);

  // OUTPUT HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid && !acc_ready |=> acc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid && !acc_ready |=> $stable(
      {acc_marker, acc_read_error, acc_lane_valid, acc_side, acc_bin, acc_weight}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid && acc_marker |-> acc_lane_valid == {LANES{1'b0}});
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid && !acc_marker |-> !acc_read_error);

  // INPUT HANDSHAKE, FROM CSW_INDEX
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && !upd_ready |=> upd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && !upd_ready |=> $stable(
      {upd_marker, upd_read_error, upd_lane_valid, upd_side, upd_bin, upd_weight}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !upd_ready);
  assert property (@(posedge clk) disable iff (!rst_n) upd_ready |-> context_valid);

  // CONTEXT FIFO
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);
  assert property (@(posedge clk) disable iff (!rst_n) context_pop |-> context_valid);

  // OUTPUT FIFO AND CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) out_count + in_flight <= OUT_DEPTH);

  // FLUSH INVARIANTS
  // The marker leaves a private job only with every word flushed.
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_end_marker |-> end_remaining_reg == {WORDS{1'b0}} && dirty_reg == {WORDS{1'b0}});
  assert property (@(posedge clk) disable iff (!rst_n) issue_sweep_flush |-> !end_active_reg);
  assert property (@(posedge clk) disable iff (!rst_n)
    end_active_reg |-> sweep_remaining_reg == {WORDS{1'b0}});
  assert property (@(posedge clk) disable iff (!rst_n)
    (end_remaining_reg & ~dirty_reg) == {WORDS{1'b0}});
  assert property (@(posedge clk) disable iff (!rst_n) issue_pixel |-> context_private);

  // MARKER PROGRESS
  // While acc_ready stays high, a waiting marker leaves within an end flush of
  // every word, the op pipeline and a full output FIFO.
  localparam PROGRESS_BOUND = WORDS + 2 * OUT_DEPTH;

  reg     [15:0] markers_inside;
  integer        marker_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      markers_inside <= 16'd0;
      marker_wait <= 0;
    end else begin
      markers_inside <= markers_inside + (upd_valid && upd_ready && upd_marker) -
          (acc_valid && acc_ready && acc_marker);
      if (!acc_ready || (acc_valid && acc_marker) || !init_done ||
          !((upd_valid && upd_marker) || markers_inside != 16'd0) ||
          (markers_inside == 16'd0 && !context_valid)) begin
        marker_wait <= 0;
      end else begin
        marker_wait <= marker_wait + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) marker_wait < PROGRESS_BOUND);

  // PRIVATE BINS STAY INSIDE THE ARRAY, THRESHOLD FLUSHES REACH 2^22
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n)
        issue_pixel && upd_lane_valid[lane] && upd_side[2*lane+:2] == 2'b00 |->
          upd_bin[lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH] < PRIV_BINS);
      assert property (@(posedge clk) disable iff (!rst_n)
        upd_valid && upd_lane_valid[lane] |-> upd_side[2*lane+:2] != 2'b11);
    end
  endgenerate

endmodule
