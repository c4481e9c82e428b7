// Descriptor queue properties of csw_regs_queue.
module csw_regs_queue_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       push,
    input wire       dispatch,
    input wire [4:0] queue_count
);

  // QUEUE
  assert_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 5'd16)
  else $error("csw_regs_queue: descriptor queue over 16");

  assert_queue_full_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && queue_count == 5'd16 && !dispatch |=> queue_count == 5'd16)
  else $error("csw_regs_queue: push into a full queue was taken");

endmodule
