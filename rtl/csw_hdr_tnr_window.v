// Line buffers of the denoise unit and the column sums of its 3x3 window.
`include "csw_hdr_defs.vh"

module csw_hdr_tnr_window #(
    parameter LANES = 8,
    parameter MAX_WIDTH = 4096,
    parameter SIDE_WIDTH = 1
) (
    input wire clk,
    input wire rst_n,

    // STEPS
    input wire                                                          in_valid,
    input wire                                                          in_read,
    input wire                                                          in_write,
    input wire                                                          in_write_both,
    input wire                                                          in_parity,
    input wire [                           $clog2(MAX_WIDTH/LANES)-1:0] in_group,
    input wire [                            LANES*`CSW_HDR_Q_WIDTH-1:0] in_q,
    input wire [LANES*(2*`CSW_HDR_VALUE_WIDTH+`CSW_HDR_FLAG_WIDTH)-1:0] in_centre,
    input wire                                                          in_left_repeat,
    input wire                                                          in_right_repeat,
    input wire [                                        SIDE_WIDTH-1:0] in_side,

    // CENTRE GROUP
    output wire                                                          out_valid,
    output wire [                    (LANES+2)*(`CSW_HDR_Q_WIDTH+2)-1:0] out_columns,
    output wire [LANES*(2*`CSW_HDR_VALUE_WIDTH+`CSW_HDR_FLAG_WIDTH)-1:0] out_centre,
    output wire [                                        SIDE_WIDTH-1:0] out_side
);

  localparam Q_WIDTH = `CSW_HDR_Q_WIDTH;
  localparam SUM_WIDTH = Q_WIDTH + 2;  // three rows of q
  localparam GROUPS = MAX_WIDTH / LANES;
  localparam ROW_WIDTH = LANES * Q_WIDTH;
  localparam CENTRE_WIDTH = LANES * (2 * `CSW_HDR_VALUE_WIDTH + `CSW_HDR_FLAG_WIDTH);

  // LINE BUFFERS
  // Incoming row y writes its q over row y - 2 in buffer y mod 2, and row 0
  // goes to both, which repeats the top edge. The read of the same word in
  // the same cycle still returns the row above.
  wire [ROW_WIDTH-1:0] even_rd_data;
  wire [ROW_WIDTH-1:0] odd_rd_data;
  wire [CENTRE_WIDTH-1:0] centre_rd_data;
  wire read = in_valid && in_read;
  wire write = in_valid && in_write;
  wire even_write = write && (in_write_both || !in_parity);
  wire odd_write = write && (in_write_both || in_parity);

  csw_ram_1r1w #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(GROUPS)
  ) u_even_rows (
      .clk(clk),
      .rd_en(read),
      .rd_addr(in_group),
      .rd_data(even_rd_data),
      .wr_en(even_write),
      .wr_addr(in_group),
      .wr_data(in_q),
      .wr_mask({ROW_WIDTH{1'b1}})
  );

  csw_ram_1r1w #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(GROUPS)
  ) u_odd_rows (
      .clk(clk),
      .rd_en(read),
      .rd_addr(in_group),
      .rd_data(odd_rd_data),
      .wr_en(odd_write),
      .wr_addr(in_group),
      .wr_data(in_q),
      .wr_mask({ROW_WIDTH{1'b1}})
  );

  csw_ram_1r1w #(
      .WIDTH(CENTRE_WIDTH),
      .DEPTH(GROUPS)
  ) u_centre_row (
      .clk(clk),
      .rd_en(read),
      .rd_addr(in_group),
      .rd_data(centre_rd_data),
      .wr_en(write),
      .wr_addr(in_group),
      .wr_data(in_centre),
      .wr_mask({CENTRE_WIDTH{1'b1}})
  );

  // READ LATENCY
  reg                  wait_valid_reg;
  reg                  wait_parity_reg;
  reg                  wait_drain_reg;
  reg                  wait_left_repeat_reg;
  reg                  wait_right_repeat_reg;
  reg [ ROW_WIDTH-1:0] wait_q_reg;
  reg [SIDE_WIDTH-1:0] wait_side_reg;
  reg                  sum_valid_reg;
  reg                  sum_parity_reg;
  reg                  sum_drain_reg;
  reg                  sum_left_repeat_reg;
  reg                  sum_right_repeat_reg;
  reg [ ROW_WIDTH-1:0] sum_q_reg;
  reg [SIDE_WIDTH-1:0] sum_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      wait_valid_reg <= in_valid;
      sum_valid_reg  <= wait_valid_reg;
    end
  end

  always @(posedge clk) begin
    wait_parity_reg       <= in_parity;
    wait_drain_reg        <= in_read && !in_write;
    wait_left_repeat_reg  <= in_left_repeat;
    wait_right_repeat_reg <= in_right_repeat;
    wait_q_reg            <= in_q;
    wait_side_reg         <= in_side;
    sum_parity_reg        <= wait_parity_reg;
    sum_drain_reg         <= wait_drain_reg;
    sum_left_repeat_reg   <= wait_left_repeat_reg;
    sum_right_repeat_reg  <= wait_right_repeat_reg;
    sum_q_reg             <= wait_q_reg;
    sum_side_reg          <= wait_side_reg;
  end

  // COLUMN SUMS
  // The drain has no incoming row, so the last row stands in below itself.
  wire [ROW_WIDTH-1:0] top_row = sum_parity_reg ? odd_rd_data : even_rd_data;
  wire [ROW_WIDTH-1:0] middle_row = sum_parity_reg ? even_rd_data : odd_rd_data;
  wire [ROW_WIDTH-1:0] bottom_row = sum_drain_reg ? middle_row : sum_q_reg;
  wire [LANES*SUM_WIDTH-1:0] column_sum;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_column
      assign column_sum[lane*SUM_WIDTH+:SUM_WIDTH] =
          {2'b00, top_row[lane*Q_WIDTH+:Q_WIDTH]} +
          {2'b00, middle_row[lane*Q_WIDTH+:Q_WIDTH]} +
          {2'b00, bottom_row[lane*Q_WIDTH+:Q_WIDTH]};
    end
  endgenerate

  // WINDOW REGISTERS
  // Every step shifts one group in. The group emitted is the one before the
  // newest, with the last column of the group before it on its left.
  reg [LANES*SUM_WIDTH-1:0] newest_sum_reg;
  reg [LANES*SUM_WIDTH-1:0] centre_sum_reg;
  reg [      SUM_WIDTH-1:0] left_sum_reg;
  reg [   CENTRE_WIDTH-1:0] newest_data_reg;
  reg [   CENTRE_WIDTH-1:0] centre_data_reg;
  reg                       centre_valid_reg;
  reg                       centre_left_repeat_reg;
  reg                       centre_right_repeat_reg;
  reg [     SIDE_WIDTH-1:0] centre_side_reg;

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      newest_sum_reg  <= column_sum;
      centre_sum_reg  <= newest_sum_reg;
      left_sum_reg    <= centre_sum_reg[(LANES-1)*SUM_WIDTH+:SUM_WIDTH];
      newest_data_reg <= centre_rd_data;
      centre_data_reg <= newest_data_reg;
    end
    centre_left_repeat_reg  <= sum_left_repeat_reg;
    centre_right_repeat_reg <= sum_right_repeat_reg;
    centre_side_reg         <= sum_side_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      centre_valid_reg <= 1'b0;
    end else begin
      centre_valid_reg <= sum_valid_reg;
    end
  end

  // EDGE REPEAT
  wire [SUM_WIDTH-1:0] left_column = centre_left_repeat_reg ? centre_sum_reg[SUM_WIDTH-1:0] :
      left_sum_reg;
  wire [SUM_WIDTH-1:0] right_column = centre_right_repeat_reg ?
      centre_sum_reg[(LANES-1)*SUM_WIDTH+:SUM_WIDTH] : newest_sum_reg[SUM_WIDTH-1:0];

  assign out_valid   = centre_valid_reg;
  assign out_columns = {right_column, centre_sum_reg, left_column};
  assign out_centre  = centre_data_reg;
  assign out_side    = centre_side_reg;

endmodule
