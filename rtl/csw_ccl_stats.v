// Blob statistics: one record per label, chain commits, gathers and emits with forwarding.
`include "csw_ccl_defs.vh"

module csw_ccl_stats #(
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,

    // COMMANDS
    input  wire                                    cmd_valid,
    output wire                                    cmd_ready,
    input  wire [     `CSW_CCL_CMD_KIND_WIDTH-1:0] cmd_kind,
    input  wire [              $clog2(LABELS)-1:0] cmd_label,
    input  wire                                    cmd_fresh,
    input  wire [        `CSW_CCL_COORD_WIDTH-1:0] cmd_row,
    input  wire [     `CSW_CCL_ROW_AREA_WIDTH-1:0] cmd_area,
    input  wire [        `CSW_CCL_COORD_WIDTH-1:0] cmd_xmin,
    input  wire [        `CSW_CCL_COORD_WIDTH-1:0] cmd_xmax,
    input  wire [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] cmd_sum_x,
    input  wire [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] cmd_sum_x2,
    input  wire [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] cmd_sum_value,
    input  wire                                    cmd_read_error,
    input  wire                                    cmd_label_overflow,

    // RECORDS
    output wire                                rec_valid,
    input  wire                                rec_ready,
    output wire                                rec_marker,
    output wire                                rec_read_error,
    output wire                                rec_label_overflow,
    output wire [     `CSW_CCL_AREA_WIDTH-1:0] rec_area,
    output wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_xmin,
    output wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_xmax,
    output wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_ymin,
    output wire [    `CSW_CCL_COORD_WIDTH-1:0] rec_ymax,
    output wire [    `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_x,
    output wire [    `CSW_CCL_SUM_X_WIDTH-1:0] rec_sum_y,
    output wire [   `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_x2,
    output wire [   `CSW_CCL_SUM_X2_WIDTH-1:0] rec_sum_y2,
    output wire [   `CSW_CCL_SUM_XY_WIDTH-1:0] rec_sum_xy,
    output wire [`CSW_CCL_SUM_VALUE_WIDTH-1:0] rec_sum_value
);

  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam KIND_WIDTH = `CSW_CCL_CMD_KIND_WIDTH;
  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam ROW_AREA_WIDTH = `CSW_CCL_ROW_AREA_WIDTH;
  localparam ROW_SUM_X_WIDTH = `CSW_CCL_ROW_SUM_X_WIDTH;
  localparam ROW_SUM_X2_WIDTH = `CSW_CCL_ROW_SUM_X2_WIDTH;
  localparam ROW_SUM_VALUE_WIDTH = `CSW_CCL_ROW_SUM_VALUE_WIDTH;
  localparam Y_AREA_WIDTH = COORD_WIDTH + ROW_AREA_WIDTH;
  localparam Y2_AREA_WIDTH = 2 * COORD_WIDTH + ROW_AREA_WIDTH;
  localparam Y_SUM_X_WIDTH = COORD_WIDTH + ROW_SUM_X_WIDTH;

  // RECORD LAYOUT
  localparam AREA_WIDTH = `CSW_CCL_AREA_WIDTH;
  localparam SUM_X_WIDTH = `CSW_CCL_SUM_X_WIDTH;
  localparam SUM_Y_WIDTH = `CSW_CCL_SUM_X_WIDTH;
  localparam SUM_X2_WIDTH = `CSW_CCL_SUM_X2_WIDTH;
  localparam SUM_Y2_WIDTH = `CSW_CCL_SUM_X2_WIDTH;
  localparam SUM_XY_WIDTH = `CSW_CCL_SUM_XY_WIDTH;
  localparam SUM_VALUE_WIDTH = `CSW_CCL_SUM_VALUE_WIDTH;
  localparam AREA_LSB = 0;
  localparam XMIN_LSB = AREA_LSB + AREA_WIDTH;
  localparam XMAX_LSB = XMIN_LSB + COORD_WIDTH;
  localparam YMIN_LSB = XMAX_LSB + COORD_WIDTH;
  localparam YMAX_LSB = YMIN_LSB + COORD_WIDTH;
  localparam SUM_X_LSB = YMAX_LSB + COORD_WIDTH;
  localparam SUM_Y_LSB = SUM_X_LSB + SUM_X_WIDTH;
  localparam SUM_X2_LSB = SUM_Y_LSB + SUM_Y_WIDTH;
  localparam SUM_Y2_LSB = SUM_X2_LSB + SUM_X2_WIDTH;
  localparam SUM_XY_LSB = SUM_Y2_LSB + SUM_Y2_WIDTH;
  localparam SUM_VALUE_LSB = SUM_XY_LSB + SUM_XY_WIDTH;
  localparam RECORD_WIDTH = SUM_VALUE_LSB + SUM_VALUE_WIDTH;  // 329

  // A record with no pixel: empty sums and an inverted bounding box, so that
  // merging it into any record leaves that record unchanged.
  localparam [RECORD_WIDTH-1:0] COORD_ONES = {
    {(RECORD_WIDTH - COORD_WIDTH) {1'b0}}, {COORD_WIDTH{1'b1}}
  };
  localparam [RECORD_WIDTH-1:0] EMPTY_RECORD = (COORD_ONES << XMIN_LSB) | (COORD_ONES << YMIN_LSB);

  // OUTPUT BUFFER
  // Every emit or marker in the pipeline holds a buffer entry from acceptance
  // on, so a stalled output never overflows. Depth 8 covers the five pipeline
  // stages and keeps one command a cycle while rec_ready is high.
  localparam OUTPUT_DEPTH = 8;
  localparam RESERVED_WIDTH = $clog2(OUTPUT_DEPTH + 1);
  localparam OUTPUT_WIDTH = 3 + RECORD_WIDTH;

  // FIELD-WISE MERGE
  function [COORD_WIDTH-1:0] coord_min;
    input [COORD_WIDTH-1:0] a;
    input [COORD_WIDTH-1:0] b;
    coord_min = (b < a) ? b : a;
  endfunction

  function [COORD_WIDTH-1:0] coord_max;
    input [COORD_WIDTH-1:0] a;
    input [COORD_WIDTH-1:0] b;
    coord_max = (b > a) ? b : a;
  endfunction

  function [RECORD_WIDTH-1:0] merge_record;
    input [RECORD_WIDTH-1:0] a;
    input [RECORD_WIDTH-1:0] b;
    begin
      merge_record[AREA_LSB+:AREA_WIDTH] = a[AREA_LSB+:AREA_WIDTH] + b[AREA_LSB+:AREA_WIDTH];
      merge_record[XMIN_LSB+:COORD_WIDTH] =
          coord_min(a[XMIN_LSB+:COORD_WIDTH], b[XMIN_LSB+:COORD_WIDTH]);
      merge_record[XMAX_LSB+:COORD_WIDTH] =
          coord_max(a[XMAX_LSB+:COORD_WIDTH], b[XMAX_LSB+:COORD_WIDTH]);
      merge_record[YMIN_LSB+:COORD_WIDTH] =
          coord_min(a[YMIN_LSB+:COORD_WIDTH], b[YMIN_LSB+:COORD_WIDTH]);
      merge_record[YMAX_LSB+:COORD_WIDTH] =
          coord_max(a[YMAX_LSB+:COORD_WIDTH], b[YMAX_LSB+:COORD_WIDTH]);
      merge_record[SUM_X_LSB+:SUM_X_WIDTH] = a[SUM_X_LSB+:SUM_X_WIDTH] + b[SUM_X_LSB+:SUM_X_WIDTH];
      merge_record[SUM_Y_LSB+:SUM_Y_WIDTH] = a[SUM_Y_LSB+:SUM_Y_WIDTH] + b[SUM_Y_LSB+:SUM_Y_WIDTH];
      merge_record[SUM_X2_LSB+:SUM_X2_WIDTH] = a[SUM_X2_LSB+:SUM_X2_WIDTH] +
          b[SUM_X2_LSB+:SUM_X2_WIDTH];
      merge_record[SUM_Y2_LSB+:SUM_Y2_WIDTH] = a[SUM_Y2_LSB+:SUM_Y2_WIDTH] +
          b[SUM_Y2_LSB+:SUM_Y2_WIDTH];
      merge_record[SUM_XY_LSB+:SUM_XY_WIDTH] = a[SUM_XY_LSB+:SUM_XY_WIDTH] +
          b[SUM_XY_LSB+:SUM_XY_WIDTH];
      merge_record[SUM_VALUE_LSB+:SUM_VALUE_WIDTH] = a[SUM_VALUE_LSB+:SUM_VALUE_WIDTH] +
          b[SUM_VALUE_LSB+:SUM_VALUE_WIDTH];
    end
  endfunction

  // ACCEPTANCE AND CREDIT
  reg [RESERVED_WIDTH-1:0] reserved_reg;
  reg [RESERVED_WIDTH-1:0] reserved_next;
  reg cmd_ready_reg;

  wire cmd_fire = cmd_valid && cmd_ready_reg;
  wire cmd_has_output = (cmd_kind == `CSW_CCL_CMD_EMIT) || (cmd_kind == `CSW_CCL_CMD_MARKER);
  wire rec_fire = rec_valid && rec_ready;

  assign cmd_ready = cmd_ready_reg;

  always @* begin
    reserved_next = reserved_reg;
    if (cmd_fire && cmd_has_output && !rec_fire) begin
      reserved_next = reserved_reg + 1'b1;
    end else if (rec_fire && !(cmd_fire && cmd_has_output)) begin
      reserved_next = reserved_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg  <= {RESERVED_WIDTH{1'b0}};
      cmd_ready_reg <= 1'b0;
    end else begin
      reserved_reg  <= reserved_next;
      cmd_ready_reg <= (reserved_next < OUTPUT_DEPTH[RESERVED_WIDTH-1:0]);
    end
  end

  // STAGE 1: COMMAND REGISTER
  reg                           s1_valid_reg;
  reg [         KIND_WIDTH-1:0] s1_kind_reg;
  reg [        LABEL_WIDTH-1:0] s1_label_reg;
  reg                           s1_fresh_reg;
  reg [                    1:0] s1_flags_reg;
  reg [        COORD_WIDTH-1:0] s1_row_reg;
  reg [     ROW_AREA_WIDTH-1:0] s1_area_reg;
  reg [        COORD_WIDTH-1:0] s1_xmin_reg;
  reg [        COORD_WIDTH-1:0] s1_xmax_reg;
  reg [    ROW_SUM_X_WIDTH-1:0] s1_sum_x_reg;
  reg [   ROW_SUM_X2_WIDTH-1:0] s1_sum_x2_reg;
  reg [ROW_SUM_VALUE_WIDTH-1:0] s1_sum_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= cmd_fire;
    end
  end

  always @(posedge clk) begin
    if (cmd_fire) begin
      s1_kind_reg <= cmd_kind;
      s1_label_reg <= cmd_label;
      s1_fresh_reg <= cmd_fresh;
      s1_flags_reg <= {cmd_read_error, cmd_label_overflow};
      s1_row_reg <= cmd_row;
      s1_area_reg <= cmd_area;
      s1_xmin_reg <= cmd_xmin;
      s1_xmax_reg <= cmd_xmax;
      s1_sum_x_reg <= cmd_sum_x;
      s1_sum_x2_reg <= cmd_sum_x2;
      s1_sum_value_reg <= cmd_sum_value;
    end
  end

  // ROW TERMS
  // The products need only the command, so they run beside the record read
  // and land with it in the forward stage.
  wire [ Y_AREA_WIDTH-1:0] term_y_area;
  wire [Y2_AREA_WIDTH-1:0] term_y2_area;
  wire [Y_SUM_X_WIDTH-1:0] term_y_sum_x;

  csw_ccl_stats_terms u_terms (
      .clk(clk),
      .row(s1_row_reg),
      .area(s1_area_reg),
      .sum_x(s1_sum_x_reg),
      .y_area(term_y_area),
      .y2_area(term_y2_area),
      .y_sum_x(term_y_sum_x)
  );

  // STAGE 2: RECORD READ
  reg                           s2_valid_reg;
  reg [         KIND_WIDTH-1:0] s2_kind_reg;
  reg [        LABEL_WIDTH-1:0] s2_label_reg;
  reg                           s2_fresh_reg;
  reg [                    1:0] s2_flags_reg;
  reg [        COORD_WIDTH-1:0] s2_row_reg;
  reg [     ROW_AREA_WIDTH-1:0] s2_area_reg;
  reg [        COORD_WIDTH-1:0] s2_xmin_reg;
  reg [        COORD_WIDTH-1:0] s2_xmax_reg;
  reg [    ROW_SUM_X_WIDTH-1:0] s2_sum_x_reg;
  reg [   ROW_SUM_X2_WIDTH-1:0] s2_sum_x2_reg;
  reg [ROW_SUM_VALUE_WIDTH-1:0] s2_sum_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_kind_reg <= s1_kind_reg;
    s2_label_reg <= s1_label_reg;
    s2_fresh_reg <= s1_fresh_reg;
    s2_flags_reg <= s1_flags_reg;
    s2_row_reg <= s1_row_reg;
    s2_area_reg <= s1_area_reg;
    s2_xmin_reg <= s1_xmin_reg;
    s2_xmax_reg <= s1_xmax_reg;
    s2_sum_x_reg <= s1_sum_x_reg;
    s2_sum_x2_reg <= s1_sum_x2_reg;
    s2_sum_value_reg <= s1_sum_value_reg;
  end

  wire s2_reads = s2_valid_reg && (s2_kind_reg != `CSW_CCL_CMD_MARKER) &&
      !(s2_kind_reg == `CSW_CCL_CMD_COMMIT && s2_fresh_reg);

  // STAGE 3: FORWARD MATCH
  reg s3_valid_reg;
  reg s3_reads_reg;
  reg [KIND_WIDTH-1:0] s3_kind_reg;
  reg [LABEL_WIDTH-1:0] s3_label_reg;
  reg [1:0] s3_flags_reg;
  reg [COORD_WIDTH-1:0] s3_row_reg;
  reg [ROW_AREA_WIDTH-1:0] s3_area_reg;
  reg [COORD_WIDTH-1:0] s3_xmin_reg;
  reg [COORD_WIDTH-1:0] s3_xmax_reg;
  reg [ROW_SUM_X_WIDTH-1:0] s3_sum_x_reg;
  reg [ROW_SUM_X2_WIDTH-1:0] s3_sum_x2_reg;
  reg [ROW_SUM_VALUE_WIDTH-1:0] s3_sum_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_reads_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      s3_reads_reg <= s2_reads;
    end
  end

  always @(posedge clk) begin
    s3_kind_reg <= s2_kind_reg;
    s3_label_reg <= s2_label_reg;
    s3_flags_reg <= s2_flags_reg;
    s3_row_reg <= s2_row_reg;
    s3_area_reg <= s2_area_reg;
    s3_xmin_reg <= s2_xmin_reg;
    s3_xmax_reg <= s2_xmax_reg;
    s3_sum_x_reg <= s2_sum_x_reg;
    s3_sum_x2_reg <= s2_sum_x2_reg;
    s3_sum_value_reg <= s2_sum_value_reg;
  end

  // RECORD STORE
  wire [RECORD_WIDTH-1:0] stored_record;
  reg                     write_valid_reg;
  reg  [ LABEL_WIDTH-1:0] write_address_reg;
  reg  [ LABEL_WIDTH-1:0] write_label_reg;
  reg  [RECORD_WIDTH-1:0] write_record_reg;

  csw_ram_1r1w #(
      .WIDTH(RECORD_WIDTH),
      .DEPTH(LABELS)
  ) u_records (
      .clk(clk),
      .rd_en(s2_reads),
      .rd_addr(s2_label_reg),
      .rd_data(stored_record),
      .wr_en(write_valid_reg),
      .wr_addr(write_address_reg),
      .wr_data(write_record_reg),
      .wr_mask({RECORD_WIDTH{1'b1}})
  );

  // A read sees only writes of earlier cycles, so the four commits just ahead
  // of a command are forwarded: the nearest at stage Q, the next three from the
  // write register and its two history registers.
  reg p_valid_reg;
  reg p_commit_reg;
  reg [LABEL_WIDTH-1:0] p_label_reg;
  reg q_valid_reg;
  reg q_commit_reg;
  reg [LABEL_WIDTH-1:0] q_label_reg;
  reg history1_valid_reg;
  reg [LABEL_WIDTH-1:0] history1_label_reg;
  reg [RECORD_WIDTH-1:0] history1_record_reg;
  reg [RECORD_WIDTH-1:0] history2_record_reg;

  wire match_adjacent = s3_reads_reg && p_valid_reg && p_commit_reg &&
      (p_label_reg == s3_label_reg);
  wire match_write = s3_reads_reg && q_valid_reg && q_commit_reg && (q_label_reg == s3_label_reg);
  wire match_history1 = s3_reads_reg && write_valid_reg && (write_label_reg == s3_label_reg);
  wire match_history2 = s3_reads_reg && history1_valid_reg && (history1_label_reg == s3_label_reg);

  // STAGE P: FORWARD AND DELTA
  reg p_adjacent_reg;
  reg p_from_write_reg;
  reg p_from_history1_reg;
  reg p_from_history2_reg;
  reg p_from_none_reg;
  reg [KIND_WIDTH-1:0] p_kind_reg;
  reg [1:0] p_flags_reg;
  reg [COORD_WIDTH-1:0] p_row_reg;
  reg [ROW_AREA_WIDTH-1:0] p_area_reg;
  reg [COORD_WIDTH-1:0] p_xmin_reg;
  reg [COORD_WIDTH-1:0] p_xmax_reg;
  reg [ROW_SUM_X_WIDTH-1:0] p_sum_x_reg;
  reg [ROW_SUM_X2_WIDTH-1:0] p_sum_x2_reg;
  reg [ROW_SUM_VALUE_WIDTH-1:0] p_sum_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg <= 1'b0;
      p_commit_reg <= 1'b0;
      p_adjacent_reg <= 1'b0;
      p_from_write_reg <= 1'b0;
      p_from_history1_reg <= 1'b0;
      p_from_history2_reg <= 1'b0;
      p_from_none_reg <= 1'b0;
    end else begin
      p_valid_reg <= s3_valid_reg;
      p_commit_reg <= s3_valid_reg && (s3_kind_reg == `CSW_CCL_CMD_COMMIT);
      p_adjacent_reg <= match_adjacent;
      p_from_write_reg <= match_write;
      p_from_history1_reg <= match_history1 && !match_write;
      p_from_history2_reg <= match_history2 && !match_history1 && !match_write;
      p_from_none_reg <= s3_valid_reg && !s3_reads_reg;
    end
  end

  always @(posedge clk) begin
    p_kind_reg <= s3_kind_reg;
    p_label_reg <= s3_label_reg;
    p_flags_reg <= s3_flags_reg;
    p_row_reg <= s3_row_reg;
    p_area_reg <= s3_area_reg;
    p_xmin_reg <= s3_xmin_reg;
    p_xmax_reg <= s3_xmax_reg;
    p_sum_x_reg <= s3_sum_x_reg;
    p_sum_x2_reg <= s3_sum_x2_reg;
    p_sum_value_reg <= s3_sum_value_reg;
  end

  wire                    p_from_ram = !p_from_write_reg && !p_from_history1_reg &&
      !p_from_history2_reg && !p_from_none_reg;
  wire [RECORD_WIDTH-1:0] p_old_record = ({RECORD_WIDTH{p_from_write_reg}} & write_record_reg) |
      ({RECORD_WIDTH{p_from_history1_reg}} & history1_record_reg) |
      ({RECORD_WIDTH{p_from_history2_reg}} & history2_record_reg) |
      ({RECORD_WIDTH{p_from_none_reg}} & EMPTY_RECORD) |
      ({RECORD_WIDTH{p_from_ram}} & stored_record);

  reg [RECORD_WIDTH-1:0] p_delta;

  always @* begin
    p_delta = EMPTY_RECORD;
    if (p_commit_reg) begin
      p_delta[AREA_LSB+:AREA_WIDTH] = {{(AREA_WIDTH - ROW_AREA_WIDTH) {1'b0}}, p_area_reg};
      p_delta[XMIN_LSB+:COORD_WIDTH] = p_xmin_reg;
      p_delta[XMAX_LSB+:COORD_WIDTH] = p_xmax_reg;
      p_delta[YMIN_LSB+:COORD_WIDTH] = p_row_reg;
      p_delta[YMAX_LSB+:COORD_WIDTH] = p_row_reg;
      p_delta[SUM_X_LSB+:SUM_X_WIDTH] = {{(SUM_X_WIDTH - ROW_SUM_X_WIDTH) {1'b0}}, p_sum_x_reg};
      p_delta[SUM_Y_LSB+:SUM_Y_WIDTH] = {{(SUM_Y_WIDTH - Y_AREA_WIDTH) {1'b0}}, term_y_area};
      p_delta[SUM_X2_LSB+:SUM_X2_WIDTH] = {
        {(SUM_X2_WIDTH - ROW_SUM_X2_WIDTH) {1'b0}}, p_sum_x2_reg
      };
      p_delta[SUM_Y2_LSB+:SUM_Y2_WIDTH] = {{(SUM_Y2_WIDTH - Y2_AREA_WIDTH) {1'b0}}, term_y2_area};
      p_delta[SUM_XY_LSB+:SUM_XY_WIDTH] = {{(SUM_XY_WIDTH - Y_SUM_X_WIDTH) {1'b0}}, term_y_sum_x};
      p_delta[SUM_VALUE_LSB+:SUM_VALUE_WIDTH] = {
        {(SUM_VALUE_WIDTH - ROW_SUM_VALUE_WIDTH) {1'b0}}, p_sum_value_reg
      };
    end
  end

  // STAGE Q: MERGE AND ACCUMULATE
  // A command right behind a commit of its own label takes that commit's
  // result from the write register. The accumulator is then empty, because the
  // commit cleared it, so the second operand is the command's own delta.
  reg                    q_adjacent_reg;
  reg [  KIND_WIDTH-1:0] q_kind_reg;
  reg [             1:0] q_flags_reg;
  reg [RECORD_WIDTH-1:0] q_partial_reg;
  reg [RECORD_WIDTH-1:0] q_delta_reg;
  reg [RECORD_WIDTH-1:0] accumulator_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg <= 1'b0;
      q_commit_reg <= 1'b0;
      q_adjacent_reg <= 1'b0;
    end else begin
      q_valid_reg <= p_valid_reg;
      q_commit_reg <= p_commit_reg;
      q_adjacent_reg <= p_adjacent_reg;
    end
  end

  always @(posedge clk) begin
    q_kind_reg <= p_kind_reg;
    q_label_reg <= p_label_reg;
    q_flags_reg <= p_flags_reg;
    q_partial_reg <= merge_record(p_old_record, p_delta);
    q_delta_reg <= p_delta;
  end

  wire [RECORD_WIDTH-1:0] q_first = q_adjacent_reg ? write_record_reg : q_partial_reg;
  wire [RECORD_WIDTH-1:0] q_second = q_adjacent_reg ? q_delta_reg : accumulator_reg;
  wire [RECORD_WIDTH-1:0] q_sum = merge_record(q_first, q_second);
  wire                    q_gather = q_valid_reg && (q_kind_reg == `CSW_CCL_CMD_GATHER);
  wire                    q_emit = q_valid_reg && (q_kind_reg == `CSW_CCL_CMD_EMIT);
  wire                    q_marker = q_valid_reg && (q_kind_reg == `CSW_CCL_CMD_MARKER);

  always @(posedge clk) begin
    if (!rst_n) begin
      accumulator_reg <= EMPTY_RECORD;
    end else if (q_gather) begin
      accumulator_reg <= q_sum;
    end else if (q_commit_reg || q_marker) begin
      accumulator_reg <= EMPTY_RECORD;
    end
  end

  // WRITE AND HISTORY
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      history1_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= q_commit_reg;
      history1_valid_reg <= write_valid_reg;
    end
  end

  // The RAM addresses drive every macro, so they load every cycle and have no
  // enable multiplexer behind that load (the read address is the s2 label).
  // The forwarding compares take a copy of the write label that loads only
  // with a commit, so synthesis keeps it apart from the loaded address.
  always @(posedge clk) begin
    if (q_commit_reg) begin
      write_label_reg  <= q_label_reg;
      write_record_reg <= q_sum;
    end
    write_address_reg   <= q_label_reg;
    history1_label_reg  <= write_label_reg;
    history1_record_reg <= write_record_reg;
    history2_record_reg <= history1_record_reg;
  end

  // OUTPUT BUFFER
  // The credits keep the FIFO from overflowing, so its level and push_ready
  // are only watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      output_push_ready;
  wire [RESERVED_WIDTH-1:0] output_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  OUTPUT_WIDTH-1:0] output_data;
  wire [  RECORD_WIDTH-1:0] output_record;

  csw_fifo #(
      .WIDTH(OUTPUT_WIDTH),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(q_emit || q_marker),
      .push_ready(output_push_ready),
      .push_data({q_marker, q_flags_reg, q_marker ? {RECORD_WIDTH{1'b0}} : q_first}),
      .pop_valid(rec_valid),
      .pop_ready(rec_ready),
      .pop_data(output_data),
      .count(output_count)
  );

  assign rec_marker = output_data[OUTPUT_WIDTH-1];
  assign rec_read_error = output_data[OUTPUT_WIDTH-2];
  assign rec_label_overflow = output_data[OUTPUT_WIDTH-3];
  assign output_record = output_data[RECORD_WIDTH-1:0];
  assign rec_area = output_record[AREA_LSB+:AREA_WIDTH];
  assign rec_xmin = output_record[XMIN_LSB+:COORD_WIDTH];
  assign rec_xmax = output_record[XMAX_LSB+:COORD_WIDTH];
  assign rec_ymin = output_record[YMIN_LSB+:COORD_WIDTH];
  assign rec_ymax = output_record[YMAX_LSB+:COORD_WIDTH];
  assign rec_sum_x = output_record[SUM_X_LSB+:SUM_X_WIDTH];
  assign rec_sum_y = output_record[SUM_Y_LSB+:SUM_Y_WIDTH];
  assign rec_sum_x2 = output_record[SUM_X2_LSB+:SUM_X2_WIDTH];
  assign rec_sum_y2 = output_record[SUM_Y2_LSB+:SUM_Y2_WIDTH];
  assign rec_sum_xy = output_record[SUM_XY_LSB+:SUM_XY_WIDTH];
  assign rec_sum_value = output_record[SUM_VALUE_LSB+:SUM_VALUE_WIDTH];

endmodule
