// Assertions on the output unit's handshakes, queues and readout rules.
`include "csw_defs.vh"

module csw_out_checker #(
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           job_push,
    input logic                           job_ready,
    input logic [                    1:0] set_drained,
    input logic                           set_release,
    input logic                           set_release_id,
    input logic                           rd_valid,
    input logic                           rd_set,
    input logic                           rd_side,
    input logic [$clog2(SHARED_BINS)-1:0] rd_bin,
    input logic                           rd_data_valid,
    input logic [    `CSW_ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [                    7:0] m_axi_awlen,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic [     AXI_DATA_WIDTH-1:0] m_axi_wdata,
    input logic [   AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic                           retire_valid,
    input logic [                    2:0] context_count,
    input logic [                    2:0] pending_count,
    input logic [                    2:0] state,
    input logic                           beat_push,
    input logic                           beat_push_ready,
    input logic [                    3:0] beat_count,
    input logic [                    3:0] inflight,
    input logic                           retire_fire,
    input logic                           done_valid,
    input logic                           issue_group,
    input logic                           pack_valid
);

  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam LATENCY = `CSW_READOUT_LATENCY;
  localparam BEAT_DEPTH = 8;
  localparam CONTEXT_DEPTH = 4;

  // JOB CONTEXT
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);
  assert property (@(posedge clk) disable iff (!rst_n) context_count <= CONTEXT_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= context_count);
  assert property (@(posedge clk) disable iff (!rst_n) retire_fire |-> context_count != 0);
  assert property (@(posedge clk) disable iff (!rst_n) state <= 3'd6);

  // READOUT
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> set_drained[rd_set]);
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (rd_bin % WORDS_PER_BEAT) == 0);
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_side |-> rd_bin < 2);
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##LATENCY rd_data_valid);
  assert property (@(posedge clk) disable iff (!rst_n) set_release |-> set_drained[set_release_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   set_release && rd_valid |-> rd_set != set_release_id);

  // BEAT BUFFER AND CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) inflight + beat_count <= BEAT_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= LATENCY + 1);
  assert property (@(posedge clk) disable iff (!rst_n) pack_valid && !issue_group |-> inflight != 0);

  // WRITE ADDRESS
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> (m_axi_awaddr % BUS_BYTES) == 0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> (m_axi_awaddr % `CSW_BURST_BOUNDARY) +
                   (m_axi_awlen + 1) * BUS_BYTES <= `CSW_BURST_BOUNDARY);

  // WRITE DATA
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // WRITE RESPONSE AND RETIREMENT
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> context_count < CONTEXT_DEPTH + 1);
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> context_count != 0);

endmodule
