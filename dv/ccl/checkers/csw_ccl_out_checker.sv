// Assertions on the record output's handshakes, bursts, queues and retirement.
module csw_ccl_out_checker #(
    parameter AXI_DATA_WIDTH = 256
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_push,
    input wire                      job_ready,
    input wire [               3:0] jobs,
    input wire                      rec_valid,
    input wire                      rec_ready,
    input wire                      context_valid,
    input wire                      context_pop,
    input wire                      in_valid,
    input wire                      in_marker,
    input wire                      open_valid,
    input wire                      close_now,
    input wire                      record_fire,
    input wire                      record_push_ready,
    input wire                      burst_valid,
    input wire                      record_valid,
    input wire                      pending_push,
    input wire                      pending_push_ready,
    input wire                      marker_fire,
    input wire                      summary_push_ready,
    input wire [              39:0] m_axi_awaddr,
    input wire [               7:0] m_axi_awlen,
    input wire                      m_axi_awvalid,
    input wire                      m_axi_awready,
    input wire [AXI_DATA_WIDTH-1:0] m_axi_wdata,
    input wire                      m_axi_wlast,
    input wire                      m_axi_wvalid,
    input wire                      m_axi_wready,
    input wire                      m_axi_bvalid,
    input wire                      m_axi_bready,
    input wire                      retire_now,
    input wire                      retire_valid,
    input wire                      retire_capacity,
    input wire [              23:0] retire_found,
    input wire [              23:0] retire_written,
    input wire [              23:0] retire_filtered
);

  wire [47:0] aw_payload = {m_axi_awaddr, m_axi_awlen};
  wire [AXI_DATA_WIDTH:0] w_payload = {m_axi_wlast, m_axi_wdata};
  wire [8:0] burst_end = {1'b0, m_axi_awaddr[7:0]} + ({1'b0, m_axi_awlen} + 9'd1) * 9'd32;

  // BUILD
  data_width_256 :
  assert property (@(posedge clk) AXI_DATA_WIDTH == 256);

  // HANDSHAKES
  aw_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(aw_payload));

  w_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(w_payload));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !retire_valid && !rec_ready && !job_ready);

  // BURSTS
  // Whole records, from a record boundary, within one 256-byte block
  burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen[0] && m_axi_awlen <= 8'd7 && m_axi_awaddr[5:0] == 6'd0 &&
      burst_end <= 9'd256);

  // Beats go out only for a burst whose address is loaded, and only with data
  beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> burst_valid && record_valid);

  // QUEUES
  context_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);

  context_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) context_pop |-> context_valid);

  record_has_context :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> context_valid);

  jobs_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) jobs <= 4'd8);

  record_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) record_fire |-> record_push_ready);

  pending_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pending_push |-> pending_push_ready);

  summary_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) marker_fire |-> summary_push_ready);

  // A job's marker leaves no open burst behind, and a close and a marker
  // never meet in the retirement queue.
  marker_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) marker_fire |-> !open_valid && !close_now);

  // RETIREMENT
  retire_counts_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> {1'b0, retire_found} >= {1'b0, retire_filtered} + {1'b0, retire_written} &&
      (retire_capacity || retire_found == retire_filtered + retire_written));

  retire_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) retire_now |-> jobs != 4'd0);

  // COVER
  cover_grouped_burst :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && m_axi_awlen == 8'd7);

  cover_marker_waits :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_marker && open_valid);

  cover_response_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready);

endmodule
