// Write master: burst split, data beats and write responses in job order.
`include "csw_defs.vh"

module csw_out_write #(
    parameter AXI_DATA_WIDTH = 256
) (
    input wire clk,
    input wire rst_n,

    // JOBS
    input  wire                        job_valid,
    output wire                        job_ready,
    input  wire [ `CSW_ADDR_WIDTH-1:0] job_dst_base,
    input  wire [`CSW_COUNT_WIDTH-1:0] job_beats,

    // BEATS
    input  wire                         beat_valid,
    output wire                         beat_ready,
    input  wire [   AXI_DATA_WIDTH-1:0] beat_data,
    input  wire [AXI_DATA_WIDTH/64-1:0] beat_mask,

    // AXI WRITE
    output wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_awid,
    output wire [  `CSW_ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awlock,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire [                  3:0] m_axi_awqos,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [   AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output wire [ AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,

    // JOB WRITES DONE
    output wire done_valid,
    input  wire done_ready,
    output wire done_write_error
);

  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam BYTE_SHIFT = $clog2(BUS_BYTES);
  localparam BURST_BEATS = `CSW_BURST_BOUNDARY / BUS_BYTES;
  localparam BOUNDARY_SHIFT = $clog2(`CSW_BURST_BOUNDARY);
  localparam BEAT_INDEX_WIDTH = BOUNDARY_SHIFT - BYTE_SHIFT;
  localparam LENGTH_WIDTH = BEAT_INDEX_WIDTH + 1;
  localparam COUNT_WIDTH = `CSW_COUNT_WIDTH;
  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam JOB_DEPTH = 2;
  localparam BURST_DEPTH = 4;
  localparam RESPONSE_DEPTH = 32;  // outstanding bursts
  localparam DONE_DEPTH = 4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] RESPONSE_OKAY = 2'b00;

  // QUEUE LEVELS
  wire [     $clog2(JOB_DEPTH+1)-1:0] job_level;
  wire [   $clog2(BURST_DEPTH+1)-1:0] burst_level;
  wire [$clog2(RESPONSE_DEPTH+1)-1:0] response_level;
  wire [    $clog2(DONE_DEPTH+1)-1:0] done_level;

  // JOB QUEUE
  wire                                queue_valid;
  wire                                queue_pop;
  wire [              ADDR_WIDTH-1:0] queue_dst_base;
  wire [             COUNT_WIDTH-1:0] queue_beats;

  csw_fifo #(
      .WIDTH(ADDR_WIDTH + COUNT_WIDTH),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_valid),
      .push_ready(job_ready),
      .push_data({job_dst_base, job_beats}),
      .pop_valid(queue_valid),
      .pop_ready(queue_pop),
      .pop_data({queue_dst_base, queue_beats}),
      .count(job_level)
  );

  // BURST SPLIT
  reg walk_active_reg;
  reg [ADDR_WIDTH-1:0] walk_addr_reg;
  reg [ADDR_WIDTH-BOUNDARY_SHIFT-1:0] walk_next_reg;  // boundary after walk_addr_reg
  reg [COUNT_WIDTH-1:0] walk_beats_reg;
  reg awvalid_reg;
  reg [ADDR_WIDTH-1:0] awaddr_reg;
  reg [7:0] awlen_reg;

  wire burst_push_ready;
  wire response_push_ready;
  wire [BEAT_INDEX_WIDTH-1:0] walk_beat_index = walk_addr_reg[BOUNDARY_SHIFT-1:BYTE_SHIFT];
  wire [LENGTH_WIDTH-1:0] boundary_beats = BURST_BEATS[LENGTH_WIDTH-1:0] - {1'b0, walk_beat_index};
  wire walk_short = walk_beats_reg <= {{(COUNT_WIDTH - LENGTH_WIDTH) {1'b0}}, boundary_beats};
  wire [    LENGTH_WIDTH-1:0] burst_beats = walk_short ? walk_beats_reg[LENGTH_WIDTH-1:0] :
      boundary_beats;
  wire [7:0] burst_len = {{(8 - LENGTH_WIDTH) {1'b0}}, burst_beats} - 8'd1;
  wire                        burst_load = walk_active_reg && (!awvalid_reg || m_axi_awready) &&
      burst_push_ready && response_push_ready;

  assign queue_pop = queue_valid && !walk_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_active_reg <= 1'b0;
      awvalid_reg     <= 1'b0;
    end else begin
      if (queue_pop) begin
        walk_active_reg <= 1'b1;
      end else if (burst_load && walk_short) begin
        walk_active_reg <= 1'b0;
      end
      if (burst_load) begin
        awvalid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
    end
  end

  // Every burst but a job's last ends at a boundary, so the next address is
  // the boundary after the current one. It is formed ahead, so that the
  // address handshake only selects it.
  always @(posedge clk) begin
    if (queue_pop) begin
      walk_addr_reg  <= queue_dst_base;
      walk_next_reg  <= queue_dst_base[ADDR_WIDTH-1:BOUNDARY_SHIFT] + 1'b1;
      walk_beats_reg <= queue_beats;
    end else if (burst_load) begin
      walk_addr_reg  <= {walk_next_reg, {BOUNDARY_SHIFT{1'b0}}};
      walk_next_reg  <= walk_next_reg + 1'b1;
      walk_beats_reg <= walk_beats_reg - {{(COUNT_WIDTH - LENGTH_WIDTH) {1'b0}}, burst_beats};
    end
    if (burst_load) begin
      awaddr_reg <= walk_addr_reg;
      awlen_reg  <= burst_len;
    end
  end

  assign m_axi_awid    = {`CSW_AXI_ID_WIDTH{1'b0}};
  assign m_axi_awaddr  = awaddr_reg;
  assign m_axi_awlen   = awlen_reg;
  assign m_axi_awsize  = BYTE_SHIFT[2:0];
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = `CSW_AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_awvalid = awvalid_reg && rst_n;

  // The AXI valid and ready outputs are gated with the reset, so that they are
  // low from the first cycle of a reset and not only after its first edge.

  // BURSTS TO THE DATA CHANNEL
  // A burst enters both queues when it is loaded into the address register,
  // so its first data beat can go out with its address but never before.
  wire       burst_valid;
  wire       burst_pop;
  wire [7:0] burst_head_len;

  csw_fifo #(
      .WIDTH(8),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(burst_load),
      .push_ready(burst_push_ready),
      .push_data(burst_len),
      .pop_valid(burst_valid),
      .pop_ready(burst_pop),
      .pop_data(burst_head_len),
      .count(burst_level)
  );

  // DATA BEATS
  reg  [7:0] beat_index_reg;
  wire       wlast = (beat_index_reg == burst_head_len);
  wire       w_fire = m_axi_wvalid && m_axi_wready;

  assign m_axi_wvalid = beat_valid && burst_valid && rst_n;
  assign m_axi_wdata  = beat_data;
  assign m_axi_wlast  = wlast;
  assign beat_ready   = burst_valid && m_axi_wready;
  assign burst_pop    = w_fire && wlast;

  genvar word;
  generate
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin : g_strobe
      assign m_axi_wstrb[word*8+:8] = {8{beat_mask[word]}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index_reg <= 8'd0;
    end else if (w_fire) begin
      beat_index_reg <= wlast ? 8'd0 : beat_index_reg + 8'd1;
    end
  end

  // WRITE RESPONSES
  wire response_valid;
  wire response_job_last;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  reg  write_error_reg;
  wire response_error = (m_axi_bresp != RESPONSE_OKAY);
  wire done_push_ready;

  csw_fifo #(
      .WIDTH(1),
      .DEPTH(RESPONSE_DEPTH)
  ) u_response_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(burst_load),
      .push_ready(response_push_ready),
      .push_data(walk_short),
      .pop_valid(response_valid),
      .pop_ready(b_fire),
      .pop_data(response_job_last),
      .count(response_level)
  );

  assign m_axi_bready = done_push_ready && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_error_reg <= 1'b0;
    end else if (b_fire) begin
      write_error_reg <= response_job_last ? 1'b0 : (write_error_reg || response_error);
    end
  end

  // JOBS WRITTEN
  csw_fifo #(
      .WIDTH(1),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(b_fire && response_job_last),
      .push_ready(done_push_ready),
      .push_data(write_error_reg || response_error),
      .pop_valid(done_valid),
      .pop_ready(done_ready),
      .pop_data(done_write_error),
      .count(done_level)
  );

  // Every write uses ID 0, and a response always follows a burst already sent, so the
  // response FIFO's valid and the FIFO levels are not needed.
  // verilator lint_off UNUSED
  wire unused_write = |{m_axi_bid, response_valid, job_level, burst_level, response_level, done_level};
  // verilator lint_on UNUSED

endmodule
