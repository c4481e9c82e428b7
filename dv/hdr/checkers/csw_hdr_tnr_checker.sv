// Assertions on the denoise unit's handshakes, line buffers, drain and result order.
module csw_hdr_tnr_checker #(
    parameter LANES = 8,
    parameter GROUP_WIDTH = 9,
    parameter FIFO_DEPTH = 16
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          mrg_valid,
    input wire                          mrg_ready,
    input wire                          mrg_marker,
    input wire                          mrg_read_error,
    input wire [          LANES*24-1:0] mrg_value,
    input wire [           LANES*4-1:0] mrg_flags,
    input wire [          LANES*24-1:0] mrg_prev,
    input wire [                  11:0] mrg_row,
    input wire [                  11:0] mrg_column,
    input wire                          mrg_first,
    input wire                          mrg_last,
    input wire                          mrg_temporal,
    input wire [                   1:0] mrg_set,
    input wire                          res_valid,
    input wire                          res_ready,
    input wire                          res_marker,
    input wire                          res_read_error,
    input wire [          LANES*32-1:0] res_words,
    input wire [                  11:0] res_row,
    input wire [                  11:0] res_column,
    input wire                          res_last,
    input wire                          spare_pending,
    input wire                          drain_active,
    input wire                          marker_pending,
    input wire                          accept_marker,
    input wire                          drain_needed,
    input wire                          step_drain,
    input wire                          issue_spare,
    input wire                          issue_marker,
    input wire                          step_emit,
    input wire [       GROUP_WIDTH-1:0] last_group,
    input wire [$clog2(FIFO_DEPTH+1)-1:0] reserved,
    input wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    input wire                          push,
    input wire                          push_ready,
    input wire                          ram_valid,
    input wire                          ram_read,
    input wire                          ram_write,
    input wire                          even_write,
    input wire                          odd_write,
    input wire                          centre_write
);

  localparam COUNT_WIDTH = 16;

  wire mrg_fire = mrg_valid && mrg_ready;
  wire res_fire = res_valid && res_ready;

  wire [LANES*52+31:0] mrg_payload = {
    mrg_marker,
    mrg_read_error,
    mrg_value,
    mrg_flags,
    mrg_prev,
    mrg_row,
    mrg_column,
    mrg_first,
    mrg_last,
    mrg_temporal,
    mrg_set
  };
  wire [LANES*32+26:0] res_payload = {
    res_marker, res_read_error, res_words, res_row, res_column, res_last
  };

  // HANDSHAKES
  mrg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_valid && !mrg_ready |=> mrg_valid && $stable(mrg_payload))
  else $error("csw_hdr_tnr: merged group withdrawn or changed before it was taken");

  res_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(res_payload))
  else $error("csw_hdr_tnr: result withdrawn or changed before it was taken");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mrg_ready)
  else $error("csw_hdr_tnr: input ready in reset");

  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> !res_valid)
  else $error("csw_hdr_tnr: result valid after a reset edge");

  // DRAIN AND SPARE STEPS
  no_input_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_pending || drain_active || marker_pending |-> !mrg_ready)
  else $error("csw_hdr_tnr: input taken during a drain or spare step");

  // Groups emitted by the drain, its spare step included, counted from the marker
  reg [GROUP_WIDTH:0] drain_emitted_reg;

  always @(posedge clk) begin
    if (!rst_n || accept_marker) begin
      drain_emitted_reg <= {(GROUP_WIDTH + 1) {1'b0}};
    end else if ((step_drain || (issue_spare && marker_pending)) && step_emit) begin
      drain_emitted_reg <= drain_emitted_reg + 1'b1;
    end
  end

  drain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_marker |-> drain_emitted_reg == {1'b0, last_group} + 1'b1)
  else $error("csw_hdr_tnr: drain emitted %0d groups, the row has %0d", drain_emitted_reg,
              last_group + 1);

  error_marker_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_marker && mrg_read_error |-> !drain_needed)
  else $error("csw_hdr_tnr: drain started after a read error");

  // A marker without a read error closes a whole frame
  reg row_closed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_closed_reg <= 1'b1;
    end else if (mrg_fire) begin
      row_closed_reg <= mrg_marker || mrg_last;
    end
  end

  whole_frame_before_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_fire && mrg_marker && !mrg_read_error |-> row_closed_reg)
  else $error("csw_hdr_tnr: marker without a read error after a partial row");

  // LINE BUFFERS
  // Every RAM has one read and one write port used at one column group; a
  // write always comes with the read of the same word, which returns the row
  // that the write replaces.
  write_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_read && ram_valid)
  else $error("csw_hdr_tnr: line buffer written without the read of its old row");

  centre_with_q :
  assert property (@(posedge clk) disable iff (!rst_n)
      centre_write |-> (even_write || odd_write))
  else $error("csw_hdr_tnr: centre row written without its q row");

  q_write_at_step :
  assert property (@(posedge clk) disable iff (!rst_n) even_write || odd_write |-> centre_write)
  else $error("csw_hdr_tnr: q row written outside an incoming step");

  // OUTPUT FIFO
  fifo_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("csw_hdr_tnr: result pushed into a full FIFO");

  reserve_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved <= FIFO_DEPTH && fifo_count <= reserved)
  else $error("csw_hdr_tnr: %0d entries reserved with %0d held", reserved, fifo_count);

  // MARKERS AND RESULT ORDER
  reg [COUNT_WIDTH-1:0] markers_in_reg;
  reg [COUNT_WIDTH-1:0] markers_out_reg;
  reg [           11:0] next_row_reg;
  reg [           11:0] next_column_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      markers_in_reg  <= {COUNT_WIDTH{1'b0}};
      markers_out_reg <= {COUNT_WIDTH{1'b0}};
      next_row_reg    <= 12'd0;
      next_column_reg <= 12'd0;
    end else begin
      if (mrg_fire && mrg_marker) begin
        markers_in_reg <= markers_in_reg + 1'b1;
      end
      if (res_fire && res_marker) begin
        markers_out_reg <= markers_out_reg + 1'b1;
        next_row_reg    <= 12'd0;
        next_column_reg <= 12'd0;
      end else if (res_fire && res_last) begin
        next_row_reg    <= next_row_reg + 1'b1;
        next_column_reg <= 12'd0;
      end else if (res_fire) begin
        next_column_reg <= next_column_reg + LANES[11:0];
      end
    end
  end

  marker_follows_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_marker |-> markers_out_reg != markers_in_reg)
  else $error("csw_hdr_tnr: marker out without a marker in");

  raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_marker |-> res_row == next_row_reg && res_column == next_column_reg)
  else $error("csw_hdr_tnr: result row %0d column %0d, expected row %0d column %0d", res_row,
              res_column, next_row_reg, next_column_reg);

  marker_ends_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_marker && !res_read_error |-> next_column_reg == 12'd0)
  else $error("csw_hdr_tnr: marker in the middle of a row of a job without a read error");

  // COVER
  cover_drain_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) issue_marker ##1 mrg_fire && !mrg_marker);

  cover_error_mid_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_fire && res_marker && res_read_error && next_column_reg != 12'd0);

  cover_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) reserved == FIFO_DEPTH);

endmodule
