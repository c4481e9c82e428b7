module csw_hdr_out_checker #(
    parameter LANES = 8,
    parameter AXI_DATA_WIDTH = 256
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_push,
    input wire                      job_ready,
    input wire                      res_valid,
    input wire                      res_ready,
    input wire                      res_marker,
    input wire                      res_read_error,
    input wire [     LANES*32-1:0]  res_words,
    input wire [              11:0] res_row,
    input wire [              11:0] res_column,
    input wire                      res_last,
    input wire                      context_valid,
    input wire                      context_pop,
    input wire                      in_valid,
    input wire                      group_fire,
    input wire                      beat_push_ready,
    input wire                      beat_valid,
    input wire                      close_now,
    input wire                      address_push_ready,
    input wire                      length_valid,
    input wire                      length_push_ready,
    input wire                      marker_fire,
    input wire                      open_valid,
    input wire                      retire_now,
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
    input wire                      retire_valid
);

  localparam MAX_OUTSTANDING = 32;
  localparam TRACK = 64;  // bursts and job ends followed by the reference counters

  wire [47:0] aw_payload = {m_axi_awaddr, m_axi_awlen};
  wire [AXI_DATA_WIDTH:0] w_payload = {m_axi_wlast, m_axi_wdata};
  wire [LANES*32+26:0] res_payload = {res_marker, res_read_error, res_words, res_row, res_column, res_last};
  wire [9:0] burst_end = {2'b00, m_axi_awaddr[7:0]} + ({2'b00, m_axi_awlen} + 10'd1) * 10'd32;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // REFERENCE COUNTERS
  reg [7:0] lengths[0:TRACK-1];
  integer aw_count;
  integer w_burst_count;  // bursts whose first beat has gone out
  integer w_beat;
  integer b_count;
  integer closes;
  integer ends[0:TRACK-1];  // bursts closed up to and including each job
  integer end_head;
  integer end_tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_burst_count <= 0;
      w_beat <= 0;
      b_count <= 0;
      closes <= 0;
      end_head <= 0;
      end_tail <= 0;
    end else begin
      if (aw_fire) begin
        lengths[aw_count%TRACK] <= m_axi_awlen;
        aw_count <= aw_count + 1;
      end
      if (w_fire) begin
        w_beat <= m_axi_wlast ? 0 : w_beat + 1;
        if (m_axi_wlast) w_burst_count <= w_burst_count + 1;
      end
      if (b_fire) b_count <= b_count + 1;
      if (close_now) closes <= closes + 1;
      if (marker_fire) begin
        ends[end_tail%TRACK] <= closes;
        end_tail <= end_tail + 1;
      end
      if (retire_now) end_head <= end_head + 1;
    end
  end

  // BUILD
  data_width_256 :
  assert property (@(posedge clk) AXI_DATA_WIDTH == 256 && LANES == 8);

  // HANDSHAKES
  res_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && res_valid && !res_ready |=> res_valid && $stable(res_payload));

  aw_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(aw_payload));

  w_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(w_payload));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !retire_valid && !res_ready && !job_ready);

  // BURSTS
  burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen <= 8'd7 && m_axi_awaddr[4:0] == 5'd0 && burst_end <= 10'd256);

  // The first beat of a burst never goes out before its address is valid
  address_before_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && w_beat == 0 |-> aw_count > w_burst_count ||
      aw_count == w_burst_count && m_axi_awvalid);

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && aw_count > w_burst_count |->
      m_axi_wlast == (w_beat == lengths[w_burst_count%TRACK]));

  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= MAX_OUTSTANDING);

  response_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_count < aw_count);

  // QUEUES
  context_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);

  context_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) context_pop |-> context_valid);

  group_has_context :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> context_valid);

  beat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) group_fire |-> beat_push_ready);

  address_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) close_now |-> address_push_ready);

  length_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> length_push_ready);

  // A burst whose address went out has all its beats queued
  length_has_beats :
  assert property (@(posedge clk) disable iff (!rst_n) length_valid |-> beat_valid);

  marker_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) marker_fire |-> !open_valid && !close_now);

  // RETIREMENT
  // A job retires in order, after the response to every burst closed before its marker
  retire_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_now |-> end_tail > end_head && b_count == ends[end_head%TRACK]);

  jobs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) end_tail - end_head <= 8);

  // COVER
  cover_full_burst :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd7);

  cover_odd_burst :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && !m_axi_awlen[0]);

  cover_marker_closes :
  cover property (@(posedge clk) disable iff (!rst_n) close_now && !group_fire);

  cover_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) aw_count - b_count == MAX_OUTSTANDING);

endmodule
