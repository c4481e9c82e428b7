`include "csw_defs.vh"

module csw_index_checker #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 job_push,
    input wire                                 job_ready,
    input wire                                 grp_valid,
    input wire                                 grp_ready,
    input wire                                 grp_marker,
    input wire                                 grp_read_error,
    input wire [   LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels,
    input wire [                    LANES-1:0] grp_lane_valid,
    input wire [           `CSW_DIM_WIDTH-1:0] grp_row,
    input wire [           `CSW_DIM_WIDTH-1:0] grp_column,
    input wire                                 upd_valid,
    input wire                                 upd_ready,
    input wire                                 upd_marker,
    input wire                                 upd_read_error,
    input wire [                    LANES-1:0] upd_lane_valid,
    input wire [                  2*LANES-1:0] upd_side,
    input wire [LANES*$clog2(SHARED_BINS)-1:0] upd_bin,
    input wire [  LANES*`CSW_WEIGHT_WIDTH-1:0] upd_weight,
    input wire                                 ctx_valid,
    input wire                                 ctx_pop,
    input wire [                          1:0] ctx_count,
    input wire [                          1:0] state_reg,
    input wire                                 setup_busy,
    input wire                                 setup_start,
    input wire                                 s1_data,
    input wire                                 s2_data,
    input wire                                 s3_data,
    input wire                                 cfg_spectral_reg,
    input wire                                 run_empty_reg,
    input wire [   $clog2(`CSW_MAX_PAIRS)-1:0] pair_reg,
    input wire [   $clog2(`CSW_MAX_PAIRS)-1:0] cfg_last_pair_reg
);

  localparam STATE_IDLE = 2'd0;
  localparam STATE_SETUP = 2'd1;
  localparam STATE_RUN = 2'd2;
  localparam WEIGHT_WIDTH = `CSW_WEIGHT_WIDTH;

  wire [2*LANES-1:0] side_pairs = upd_side;
  wire [  LANES-1:0] side_lo;
  wire [  LANES-1:0] side_hi;
  wire [  LANES-1:0] weight_min;
  wire [  LANES-1:0] side_weight_bad;
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      assign side_lo[l] = side_pairs[2*l];
      assign side_hi[l] = side_pairs[2*l+1];
      assign weight_min[l] = (upd_weight[l*WEIGHT_WIDTH+:WEIGHT_WIDTH] ==
                              {1'b1, {(WEIGHT_WIDTH - 1) {1'b0}}});
      assign side_weight_bad[l] = (side_pairs[2*l] || side_pairs[2*l+1]) &&
          (upd_weight[l*WEIGHT_WIDTH+:WEIGHT_WIDTH] != {{(WEIGHT_WIDTH - 1) {1'b0}}, 1'b1});
    end
  endgenerate

  // HANDSHAKES
  upd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && !upd_ready |=> upd_valid);
  upd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && !upd_ready |=> $stable(
      {upd_marker, upd_read_error, upd_lane_valid, upd_side, upd_bin, upd_weight}
  ));
  grp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid && !grp_ready |=> grp_valid);
  grp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid && !grp_ready |=> $stable(
      {grp_marker, grp_read_error, grp_pixels, grp_lane_valid, grp_row, grp_column}
  ));

  // CONTEXT FIFO
  ctx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);
  ctx_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pop |-> ctx_valid);
  ctx_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_count <= 2'd2);
  ctx_ready_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready == (ctx_count != 2'd2));

  // JOB CONTROL
  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != 2'd3);
  state_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != STATE_IDLE |-> ctx_valid);
  ready_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) grp_ready |-> state_reg == STATE_RUN);
  setup_only_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup_busy |-> state_reg == STATE_SETUP);
  setup_on_empty_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_start |-> !s1_data && !s2_data && !s3_data);
  pop_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_pop |-> grp_valid && grp_ready && grp_marker);
  pair_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == STATE_RUN && cfg_spectral_reg && !run_empty_reg |-> pair_reg <= cfg_last_pair_reg);
  pair_zero_histogram :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == STATE_RUN && (!cfg_spectral_reg || run_empty_reg) |-> pair_reg == 0);

  // OUTPUT BEATS
  marker_no_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && upd_marker |-> upd_lane_valid == 0);
  read_error_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && upd_read_error |-> upd_marker);
  side_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> (side_lo & side_hi) == 0);
  side_on_valid_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid |-> ((side_lo | side_hi) & ~upd_lane_valid) == 0);
  weight_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> weight_min == 0);
  side_weight_one :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> side_weight_bad == 0);

endmodule
