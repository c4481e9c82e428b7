// In-order retirement of write bursts and job ends.
module csw_write_retire #(
    parameter PENDING_DEPTH = 32,
    parameter JOB_DEPTH = 8,
    parameter SUMMARY_WIDTH = 1
) (
    input wire clk,
    input wire rst_n,

    // ISSUE ORDER
    input  wire                     push_valid,
    input  wire                     push_job_end,
    input  wire [SUMMARY_WIDTH-1:0] push_summary,
    output wire                     push_ready,
    output wire                     summary_ready,

    // WRITE RESPONSES
    input  wire [1:0] bresp,
    input  wire       bvalid,
    output wire       bready,

    // RETIREMENT
    output wire                     retire_now,
    output wire                     retire_valid,
    output wire                     retire_write_error,
    output wire [SUMMARY_WIDTH-1:0] retire_summary
);

  localparam [1:0] RESPONSE_OKAY = 2'b00;
  localparam PENDING_BURST = 1'b0;
  localparam PENDING_JOB_END = 1'b1;

  // PENDING QUEUE
  wire                               pending_valid;
  wire                               pending_head;
  wire                               pending_pop;
  wire [$clog2(PENDING_DEPTH+1)-1:0] pending_level;

  csw_fifo #(
      .WIDTH(1),
      .DEPTH(PENDING_DEPTH)
  ) u_pending_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_job_end ? PENDING_JOB_END : PENDING_BURST),
      .pop_valid(pending_valid),
      .pop_ready(pending_pop),
      .pop_data(pending_head),
      .count(pending_level)
  );

  // JOB SUMMARIES
  wire                           summary_valid;
  wire [      SUMMARY_WIDTH-1:0] summary_head;
  wire [$clog2(JOB_DEPTH+1)-1:0] summary_level;

  csw_fifo #(
      .WIDTH(SUMMARY_WIDTH),
      .DEPTH(JOB_DEPTH)
  ) u_summary_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid && push_job_end),
      .push_ready(summary_ready),
      .push_data(push_summary),
      .pop_valid(summary_valid),
      .pop_ready(retire_now),
      .pop_data(summary_head),
      .count(summary_level)
  );

  // WRITE RESPONSES
  reg  write_error_reg;
  wire head_burst = pending_valid && (pending_head == PENDING_BURST);
  wire b_fire = bvalid && bready;

  assign bready      = head_burst && rst_n;
  assign retire_now  = pending_valid && (pending_head == PENDING_JOB_END) && summary_valid;
  assign pending_pop = b_fire || retire_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_error_reg <= 1'b0;
    end else if (retire_now) begin
      write_error_reg <= 1'b0;
    end else if (b_fire && (bresp != RESPONSE_OKAY)) begin
      write_error_reg <= 1'b1;
    end
  end

  // RETIREMENT
  reg                     retire_valid_reg;
  reg                     retire_write_error_reg;
  reg [SUMMARY_WIDTH-1:0] retire_summary_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
    end else begin
      retire_valid_reg <= retire_now;
    end
  end

  always @(posedge clk) begin
    if (retire_now) begin
      retire_write_error_reg <= write_error_reg;
      retire_summary_reg     <= summary_head;
    end
  end

  assign retire_valid       = retire_valid_reg && rst_n;
  assign retire_write_error = retire_write_error_reg;
  assign retire_summary     = retire_summary_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_retire = &{1'b0, pending_level, summary_level};
  // verilator lint_on UNUSEDSIGNAL

endmodule
