// Assertions on the statistics unit's streams, output credit and accumulator.
`include "csw_ccl_defs.vh"

module csw_ccl_stats_checker #(
    parameter LABELS = 1024,
    parameter OUTPUT_DEPTH = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      cmd_valid,
    input wire                      cmd_ready,
    input wire [               1:0] cmd_kind,
    input wire [$clog2(LABELS)-1:0] cmd_label,
    input wire                      cmd_fresh,
    input wire [             134:0] cmd_payload,
    input wire                      cmd_read_error,
    input wire                      cmd_label_overflow,
    input wire                      rec_valid,
    input wire                      rec_ready,
    input wire                      rec_marker,
    input wire                      rec_read_error,
    input wire                      rec_label_overflow,
    input wire [             328:0] rec_record,
    // internal
    input wire [               3:0] reserved,
    input wire [               3:0] buffered,
    input wire [               4:0] outputs_in_flight,
    input wire                      output_push,
    input wire                      output_push_ready,
    input wire                      merge_marker,
    input wire                      merge_commit,
    input wire                      merge_adjacent,
    input wire                      accumulator_empty,
    input wire [               2:0] forward_select,
    input wire                      merge_gather
);

  localparam [1:0] KIND_EMIT = `CSW_CCL_CMD_EMIT;
  localparam [1:0] KIND_MARKER = `CSW_CCL_CMD_MARKER;
  localparam ORDER_DEPTH = 16;  // outputs accepted and not yet sent stay within OUTPUT_DEPTH

  wire cmd_fire = cmd_valid && cmd_ready;
  wire rec_fire = rec_valid && rec_ready;
  wire cmd_has_output = (cmd_kind == KIND_EMIT) || (cmd_kind == KIND_MARKER);

  // HANDSHAKES
  // Each |=> antecedent holds the sampled reset too, because disable iff sees the
  // current one, and an attempt started at the one edge of a one-cycle reset
  // pulse would otherwise be checked against the reset state.
  cmd_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cmd_valid && !cmd_ready |=> cmd_valid &&
      $stable(
      {cmd_kind, cmd_label, cmd_fresh, cmd_payload, cmd_read_error, cmd_label_overflow}
  ))
  else $error("csw_ccl_stats: command changed while held");

  rec_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rec_valid && !rec_ready |=> rec_valid &&
      $stable(
      {rec_marker, rec_read_error, rec_label_overflow, rec_record}
  ))
  else $error("csw_ccl_stats: record changed while held");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !cmd_ready && !rec_valid)
  else $error("csw_ccl_stats: ready or valid in reset");

  // OUTPUT CREDIT
  // Every emit or marker holds one buffer entry from its acceptance until it leaves.
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= OUTPUT_DEPTH)
  else $error("csw_ccl_stats: %0d entries reserved", reserved);

  ready_only_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> reserved < OUTPUT_DEPTH)
  else $error("csw_ccl_stats: cmd_ready with every buffer entry reserved");

  credit_matches_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, reserved} == {1'b0, buffered} + outputs_in_flight)
  else
    $error(
        "csw_ccl_stats: %0d reserved, %0d buffered and %0d in flight",
        reserved,
        buffered,
        outputs_in_flight
    );

  push_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) output_push |-> output_push_ready)
  else $error("csw_ccl_stats: output buffer full at a push");

  // OUTPUT ORDER
  // The kind and flags of each accepted emit or marker, in order, against what leaves.
  reg     [2:0] order_entry      [0:ORDER_DEPTH-1];
  integer       order_head;
  integer       order_tail;
  integer       order_count;
  longint       accepted_outputs;
  longint       sent_outputs;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head <= 0;
      order_tail <= 0;
      order_count <= 0;
      accepted_outputs <= 0;
      sent_outputs <= 0;
    end else begin
      if (cmd_fire && cmd_has_output) begin
        order_entry[order_tail] <= {cmd_kind == KIND_MARKER, cmd_read_error, cmd_label_overflow};
        order_tail <= (order_tail + 1) % ORDER_DEPTH;
        accepted_outputs <= accepted_outputs + 1;
      end
      if (rec_fire) begin
        order_head   <= (order_head + 1) % ORDER_DEPTH;
        sent_outputs <= sent_outputs + 1;
      end
      order_count <= order_count + (cmd_fire && cmd_has_output ? 1 : 0) - (rec_fire ? 1 : 0);
    end
  end

  no_output_from_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> order_count > 0 && accepted_outputs > sent_outputs)
  else $error("csw_ccl_stats: output with no emit or marker accepted before it");

  output_kind_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && order_count > 0 |-> rec_marker == order_entry[order_head][2])
  else $error("csw_ccl_stats: a marker and a record left out of order");

  marker_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_marker && order_count > 0 |->
      {rec_read_error, rec_label_overflow} == order_entry[order_head][1:0])
  else $error("csw_ccl_stats: marker flags changed on the way");

  order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= OUTPUT_DEPTH)
  else $error("csw_ccl_stats: %0d outputs pending", order_count);

  // ACCUMULATOR
  accumulator_clear_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && merge_marker |=> accumulator_empty)
  else $error("csw_ccl_stats: accumulator not cleared by a marker");

  accumulator_clear_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && merge_commit |=> accumulator_empty)
  else $error("csw_ccl_stats: accumulator not cleared by a commit");

  // The adjacent path adds the command's delta in place of the accumulator.
  accumulator_empty_behind_commit :
  assert property (@(posedge clk) disable iff (!rst_n) merge_adjacent |-> accumulator_empty)
  else $error("csw_ccl_stats: adjacent forward with a non-empty accumulator");

  // COVER POINTS
  // Each forward source, the adjacent one for a gather, and a full credit count.
  cover_forward_adjacent_commit :
  cover property (@(posedge clk) disable iff (!rst_n) merge_adjacent && merge_commit);

  cover_forward_adjacent_gather :
  cover property (@(posedge clk) disable iff (!rst_n) merge_adjacent && merge_gather);

  cover_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n) forward_select[0]);

  cover_forward_history1 :
  cover property (@(posedge clk) disable iff (!rst_n) forward_select[1]);

  cover_forward_history2 :
  cover property (@(posedge clk) disable iff (!rst_n) forward_select[2]);

  cover_credit_full :
  cover property (@(posedge clk) disable iff (!rst_n) reserved == OUTPUT_DEPTH && !cmd_ready);

endmodule
