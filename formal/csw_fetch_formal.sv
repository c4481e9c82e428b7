// Fetch unit at two lanes and a 64-bit bus, reading from a tagged in-order memory.
`include "csw_defs.vh"

module csw_fetch_formal #(
    parameter LANES = 2,
    parameter AXI_DATA_WIDTH = 64,
    parameter BURSTS = 4,
    parameter WIDTH_MAX = 15,
    parameter HEIGHT_MAX = 3,
    parameter CHECK = 7,  // 1 walk, 2 burst issue, 4 groups and markers
    parameter CHECK_STRICT = 0
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire       job_push,
    input wire       job_empty,
    input wire [1:0] job_format,
    input wire [5:0] job_offset,
    input wire [6:0] job_stride,
    input wire [3:0] job_width,
    input wire [1:0] job_height,
    input wire       ar_ready_free,
    input wire       r_valid_free,
    input wire       r_error_free,
    input wire       grp_ready,

    output wire job_ready
);

  localparam TAG_WIDTH = 3;
  localparam REGION_LSB = 10;
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam COUNT_WIDTH = $clog2(BURSTS + 1);
  localparam LENGTH_WIDTH = 8;

  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_RUN = 3'd2;
  localparam [2:0] R_DRAIN_WALK = 3'd4;
  localparam [2:0] R_DRAIN_COUNT = 3'd5;

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
`define CSW_FORMAL_FAIL
`else
`define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // JOB TAGS
  // Every job reads from its own 1 KiB region, whose number is the job's place in the push
  // order, modulo 8. A burst's tag is therefore its address bits 12:10.
  reg [TAG_WIDTH-1:0] push_tag_reg;
  wire job_fire = job_push && job_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_tag_reg <= {TAG_WIDTH{1'b0}};
    end else if (job_fire) begin
      push_tag_reg <= push_tag_reg + 1'b1;
    end
  end

  wire [`CSW_ADDR_WIDTH-1:0] job_base = {
    {(`CSW_ADDR_WIDTH - REGION_LSB - TAG_WIDTH) {1'b0}},
    push_tag_reg,
    {(REGION_LSB - 6) {1'b0}},
    job_offset
  };

  // UNIT UNDER PROOF
  wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_arid;
  wire [  `CSW_ADDR_WIDTH-1:0] m_axi_araddr;
  wire [                  7:0] m_axi_arlen;
  wire [                  2:0] m_axi_arsize;
  wire [                  1:0] m_axi_arburst;
  wire                         m_axi_arlock;
  wire [                  3:0] m_axi_arcache;
  wire [                  2:0] m_axi_arprot;
  wire [                  3:0] m_axi_arqos;
  wire                         m_axi_arvalid;
  wire                         m_axi_arready;
  wire [   AXI_DATA_WIDTH-1:0] m_axi_rdata;
  wire [                  1:0] m_axi_rresp;
  wire                         m_axi_rlast;
  wire                         m_axi_rvalid;
  wire                         m_axi_rready;

  wire                              grp_valid;
  wire                              grp_marker;
  wire                              grp_read_error;
  wire [LANES*`CSW_PIXEL_WIDTH-1:0] grp_pixels;
  wire [                 LANES-1:0] grp_lane_valid;
  wire [        `CSW_DIM_WIDTH-1:0] grp_row;
  wire [        `CSW_DIM_WIDTH-1:0] grp_column;

  csw_fetch #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_format(job_format),
      .job_src_base(job_base),
      .job_src_stride({{(`CSW_STRIDE_WIDTH - 7) {1'b0}}, job_stride}),
      .job_width({{(`CSW_DIM_WIDTH - 4) {1'b0}}, job_width}),
      .job_height({{(`CSW_DIM_WIDTH - 2) {1'b0}}, job_height}),
      .job_ready(job_ready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid({`CSW_AXI_ID_WIDTH{1'b0}}),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_marker(grp_marker),
      .grp_read_error(grp_read_error),
      .grp_pixels(grp_pixels),
      .grp_lane_valid(grp_lane_valid),
      .grp_row(grp_row),
      .grp_column(grp_column)
  );

  // RESET
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire checking = rst_n && started_reg;

`ifdef FORMAL
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end
`endif

  // INPUT RULES
  // A job is pushed only while the unit is ready and out of reset. A job that is not empty
  // has 1 to WIDTH_MAX pixels a row and 1 to HEIGHT_MAX rows, so it fits in its region.
  wire inputs_legal = !job_push || (rst_n && job_ready && (job_empty ||
      (job_width != 4'd0 && job_width <= WIDTH_MAX && job_height != 2'd0 &&
       job_height <= HEIGHT_MAX)));

  assume_inputs : assume property (@(posedge clk) !checking || inputs_legal) `CSW_FORMAL_FAIL;

  // MEMORY
  // Bursts are queued in issue order and answered in that order, with free gaps and a free
  // response per beat. A beat offered is held with its response until it is taken. Every
  // byte of a beat holds the burst's tag in bits 2:0 and the error bit in bit 3.
  reg [    TAG_WIDTH-1:0] burst_tag_reg   [0:BURSTS-1];
  reg [ LENGTH_WIDTH-1:0] burst_length_reg[0:BURSTS-1];
  reg [  COUNT_WIDTH-1:0] burst_count_reg;
  reg [ LENGTH_WIDTH-1:0] beat_reg;
  reg                     offer_held_reg;
  reg                     offer_error_reg;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire [TAG_WIDTH-1:0] ar_tag = m_axi_araddr[REGION_LSB+:TAG_WIDTH];
  wire beat_ready = (burst_count_reg != {COUNT_WIDTH{1'b0}});
  wire r_error = offer_held_reg ? offer_error_reg : r_error_free;
  wire [TAG_WIDTH-1:0] head_tag = burst_tag_reg[0];
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_last_fire = r_fire && m_axi_rlast;

  assign m_axi_arready = ar_ready_free && (burst_count_reg != BURSTS[COUNT_WIDTH-1:0]);
  assign m_axi_rvalid = beat_ready && (offer_held_reg || r_valid_free);
  assign m_axi_rresp = r_error ? 2'b10 : 2'b00;
  assign m_axi_rlast = (beat_reg == burst_length_reg[0]);
  assign m_axi_rdata = {BUS_BYTES{4'b0000, r_error, head_tag}};

  integer slot;
  wire [COUNT_WIDTH-1:0] burst_count_after = burst_count_reg - {{(COUNT_WIDTH - 1) {1'b0}}, r_last_fire};

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_count_reg <= {COUNT_WIDTH{1'b0}};
      beat_reg <= {LENGTH_WIDTH{1'b0}};
      offer_held_reg <= 1'b0;
    end else begin
      burst_count_reg <= burst_count_after + {{(COUNT_WIDTH - 1) {1'b0}}, ar_fire};
      if (r_fire) begin
        beat_reg <= m_axi_rlast ? {LENGTH_WIDTH{1'b0}} : beat_reg + 1'b1;
      end
      offer_held_reg <= m_axi_rvalid && !m_axi_rready;
    end
    offer_error_reg <= r_error;

    for (slot = 0; slot < BURSTS; slot = slot + 1) begin
      if (ar_fire && slot == burst_count_after) begin
        burst_tag_reg[slot] <= ar_tag;
        burst_length_reg[slot] <= m_axi_arlen;
      end else if (r_last_fire && slot < BURSTS - 1) begin
        burst_tag_reg[slot] <= burst_tag_reg[slot+1];
        burst_length_reg[slot] <= burst_length_reg[slot+1];
      end
    end
  end

  // JOBS OF THE TWO WALKERS AND THE OUTPUT
  // Each counts the jobs it has started. The job it is on carries the tag one below.
  reg  [TAG_WIDTH-1:0] r_started_reg;
  reg  [TAG_WIDTH-1:0] out_done_reg;
  wire [TAG_WIDTH-1:0] r_job = r_started_reg - 1'b1;
  wire                 marker_fire = grp_valid && grp_ready && grp_marker;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_started_reg <= {TAG_WIDTH{1'b0}};
      out_done_reg  <= {TAG_WIDTH{1'b0}};
    end else begin
      if (dut.r_context_pop) begin
        r_started_reg <= r_started_reg + 1'b1;
      end
      if (marker_fire) begin
        out_done_reg <= out_done_reg + 1'b1;
      end
    end
  end

  // Jobs that took an error beat, and jobs that dropped beats in either drain, by tag
  reg [(1<<TAG_WIDTH)-1:0] job_failed_reg;
  reg [(1<<TAG_WIDTH)-1:0] job_walked_reg;
  reg [(1<<TAG_WIDTH)-1:0] job_counted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_failed_reg <= {(1 << TAG_WIDTH) {1'b0}};
      job_walked_reg <= {(1 << TAG_WIDTH) {1'b0}};
      job_counted_reg <= {(1 << TAG_WIDTH) {1'b0}};
    end else begin
      if (job_fire) begin
        job_failed_reg[push_tag_reg] <= 1'b0;
        job_walked_reg[push_tag_reg] <= 1'b0;
        job_counted_reg[push_tag_reg] <= 1'b0;
      end
      if (r_fire && r_error) begin
        job_failed_reg[head_tag] <= 1'b1;
      end
      if (r_fire && dut.r_state_reg == R_DRAIN_WALK) begin
        job_walked_reg[head_tag] <= 1'b1;
      end
      if (r_fire && dut.r_state_reg == R_DRAIN_COUNT) begin
        job_counted_reg[head_tag] <= 1'b1;
      end
    end
  end

  // Bursts of failed jobs and of the data walker's job still in memory
  reg failed_waiting;
  reg own_waiting;

  always @(*) begin
    failed_waiting = 1'b0;
    own_waiting = 1'b0;
    for (slot = 0; slot < BURSTS; slot = slot + 1) begin
      if (slot < burst_count_reg) begin
        if (job_failed_reg[burst_tag_reg[slot]]) begin
          failed_waiting = 1'b1;
        end
        if (burst_tag_reg[slot] == r_job) begin
          own_waiting = 1'b1;
        end
      end
    end
  end

  // A burst first shown on the address channel, not one held for arready, and whether an
  // error beat was taken in the cycle that loaded it
  reg ar_shown_reg;
  reg error_taken_reg;

  always @(posedge clk) begin
    ar_shown_reg <= rst_n && m_axi_arvalid && !m_axi_arready;
    error_taken_reg <= rst_n && r_fire && r_error;
  end

  wire ar_new = m_axi_arvalid && !ar_shown_reg;

  // GROUP CONTENTS
  reg group_bytes_ok;
  integer lane;

  always @(*) begin
    group_bytes_ok = 1'b1;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (grp_lane_valid[lane] &&
          grp_pixels[lane*`CSW_PIXEL_WIDTH+:4] != {1'b0, out_done_reg}) begin
        group_bytes_ok = 1'b0;
      end
    end
  end

  // PROPERTIES
  generate
    if (CHECK & 1) begin : g_walk
      // A beat taken, whether kept or dropped, belongs to the job of the data walker.
      assert_beat_job : assert property (@(posedge clk) !checking || !r_fire ||
          head_tag == r_job) `CSW_FORMAL_FAIL;
      // Between jobs the data walker has taken every beat of the last one.
      assert_job_closed : assert property (@(posedge clk) !checking ||
          dut.r_state_reg != R_IDLE || !own_waiting) `CSW_FORMAL_FAIL;
    end

    if (CHECK & 2) begin : g_issue
      // A burst loaded after the cycle of an error beat waits for the failed job's last
      // beat, and a failed job loads no further bursts.
      assert_issue_after_error : assert property (@(posedge clk) !checking || !ar_new ||
          error_taken_reg || (!failed_waiting && !job_failed_reg[ar_tag])) `CSW_FORMAL_FAIL;
    end

    if (CHECK & 4) begin : g_groups
      // A group holds only pixels of the job not yet marked, from beats without an error,
      // and the marker flags exactly the jobs that took an error beat.
      assert_group_job : assert property (@(posedge clk) !checking || !grp_valid ||
          grp_marker || group_bytes_ok) `CSW_FORMAL_FAIL;
      assert_marker_error : assert property (@(posedge clk) !checking || !grp_valid ||
          !grp_marker || grp_read_error == job_failed_reg[out_done_reg]) `CSW_FORMAL_FAIL;
    end

    // No burst at all is shown after the error beat while the failed job has beats to
    // come, unless it was shown before.
    if (CHECK_STRICT) begin : g_strict
      assert_issue_strict : assert property (@(posedge clk) !checking || !ar_new ||
          !failed_waiting) `CSW_FORMAL_FAIL;
    end
  endgenerate

  // REACH
  cover_drain_count : cover property (@(posedge clk) checking &&
      dut.r_state_reg == R_DRAIN_COUNT && r_fire);
  cover_drain_walk : cover property (@(posedge clk) checking &&
      dut.r_state_reg == R_DRAIN_WALK && r_fire);
  cover_after_walk : cover property (@(posedge clk) checking && r_fire &&
      dut.r_state_reg == R_RUN && job_walked_reg[r_job-1'b1]);
  cover_after_count : cover property (@(posedge clk) checking && r_fire &&
      dut.r_state_reg == R_RUN && job_counted_reg[r_job-1'b1]);
  cover_error_marker : cover property (@(posedge clk) checking && marker_fire &&
      grp_read_error);

endmodule
