// Assertions on the fetch unit's handshakes, context FIFOs and read walk.
module csw_fetch_checker #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  job_push,
    input wire                  job_ready,
    input wire [          39:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire [           2:0] m_axi_arsize,
    input wire [           1:0] m_axi_arburst,
    input wire                  m_axi_arlock,
    input wire [           3:0] m_axi_arcache,
    input wire [           2:0] m_axi_arprot,
    input wire [           3:0] m_axi_arqos,
    input wire [           3:0] m_axi_arid,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire                  m_axi_rlast,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire                  grp_valid,
    input wire                  grp_ready,
    input wire                  grp_marker,
    input wire                  grp_read_error,
    input wire [LANES*16-1:0]   grp_pixels,
    input wire [   LANES-1:0]   grp_lane_valid,
    input wire [          15:0] grp_row,
    input wire [          15:0] grp_column,
    input wire [           5:0] outstanding,
    input wire                  hold,
    input wire                  ar_load,
    input wire                  ar_context_valid,
    input wire                  ar_context_pop,
    input wire                  r_context_valid,
    input wire                  r_context_pop,
    input wire                  w0_valid,
    input wire                  w1_valid,
    input wire                  ar_loading,
    input wire                  r_draining_by_count
);

  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam [2:0] BUS_SIZE = $clog2(BUS_BYTES);

  wire [LANES*16+2*LANES+34:0] grp_payload =
      {grp_marker, grp_read_error, grp_pixels, grp_lane_valid, grp_row, grp_column, 1'b0};
  wire [47:0] ar_payload = {m_axi_araddr, m_axi_arlen};
  wire [8:0] burst_bytes_end = {1'b0, m_axi_araddr[7:0]} + ({1'b0, m_axi_arlen} + 9'd1) * BUS_BYTES;

  // HANDSHAKES
  ar_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(ar_payload));

  grp_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_ready |=> grp_valid && $stable(grp_payload));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axi_arvalid && !m_axi_rready && !grp_valid);

  // CONTEXT FIFOS
  context_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);

  ar_context_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ar_context_pop |-> ar_context_valid);

  r_context_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) r_context_pop |-> r_context_valid);

  // WALKERS
  // A counted drain needs beats of the job the address walker is issuing, so the
  // address walker never loads a new job during one. Its load state has no abandon path.
  no_load_during_counted_drain :
  assert property (@(posedge clk) disable iff (!rst_n) r_draining_by_count |-> !ar_loading);

  // READ BURSTS
  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arburst == 2'b01 && m_axi_arsize == BUS_SIZE && !m_axi_arlock &&
          m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_arqos == 4'b0000 &&
          m_axi_arid == 4'd0);

  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_araddr % BUS_BYTES) == 0);

  ar_inside_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (burst_bytes_end <= 9'd256));

  outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 6'd32);

  outstanding_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rlast |-> outstanding != 6'd0);

  load_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> outstanding < 6'd32);

  no_load_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !ar_load);

  // PIXEL GROUPS
  marker_without_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && grp_marker |-> grp_lane_valid == {LANES{1'b0}});

  error_only_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid && grp_read_error |-> grp_marker);

  lanes_low_and_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker |-> grp_lane_valid[0] &&
          ((grp_lane_valid & (grp_lane_valid + 1'b1)) == {LANES{1'b0}}));

  column_on_group_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid |-> (grp_column % LANES) == 0);

  // WINDOW
  window_fills_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid |-> w0_valid);

endmodule
