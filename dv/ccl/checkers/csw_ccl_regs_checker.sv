// Read data, dispatch, queue, completion and interrupt properties of csw_ccl_regs.
module csw_ccl_regs_checker (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        irq,
    input wire        irq_condition,

    // DISPATCH
    input wire        job_push,
    input wire        job_empty,
    input wire [39:0] job_src_base,
    input wire [39:0] job_dst_base,
    input wire [15:0] job_width,
    input wire [15:0] job_height,
    input wire [ 1:0] job_format,
    input wire        fetch_job_ready,
    input wire        runs_job_ready,
    input wire        walk_job_ready,
    input wire        out_job_ready,
    input wire        labels_init_done,
    input wire        candidate_valid,

    // QUEUES AND ERRORS
    input wire       push_request,
    input wire       push_dropped,
    input wire [3:0] queue_count,
    input wire       entry_free,
    input wire [3:0] done_count,
    input wire       busy,
    input wire       retire_valid,
    input wire [4:0] error_reg,
    input wire       error_write
);

  // RESET
  assert_push_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_push)
  else $error("csw_ccl_regs: job_push high in reset");

  // READ DATA
  assert_slverr_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0)
  else $error("csw_ccl_regs: SLVERR with read data");

  // DISPATCH
  assert_push_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> fetch_job_ready && runs_job_ready && walk_job_ready && out_job_ready &&
      labels_init_done && entry_free)
  else $error("csw_ccl_regs: job_push without every unit ready, INIT_DONE and a free entry");

  assert_push_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> candidate_valid && queue_count != 4'd0)
  else $error("csw_ccl_regs: job_push without a queued descriptor");

  assert_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |=> !job_push)
  else $error("csw_ccl_regs: job_push high for two cycles");

  assert_push_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push && !job_empty |-> job_width != 16'd0 && job_height != 16'd0 &&
      job_dst_base[5:0] == 6'd0 && (job_format == 2'd0 || (!job_src_base[0])))
  else $error("csw_ccl_regs: a bad descriptor dispatched as a full job");

  assert_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_valid && !job_push |=> $stable(job_empty) && $stable(job_src_base) &&
      $stable(job_dst_base) && $stable(job_width) && $stable(job_height))
  else $error("csw_ccl_regs: job context changed before dispatch");

  // QUEUES
  assert_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'd8)
  else $error("csw_ccl_regs: descriptor queue over 8");

  assert_full_push_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request && queue_count == 4'd8 |-> push_dropped ##1 queue_count >= 4'd7)
  else $error("csw_ccl_regs: push into a full queue was taken");

  assert_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done_count <= 4'd8)
  else $error("csw_ccl_regs: completion queue over 8");

  assert_retire_pending :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> busy)
  else $error("csw_ccl_regs: retirement with no job in flight");

  // ERRORS
  assert_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      !error_write |=> (error_reg & $past(error_reg)) == $past(error_reg))
  else $error("csw_ccl_regs: an ERROR bit cleared without a write");

  // INTERRUPT
  assert_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq_condition |=> irq)
  else $error("csw_ccl_regs: irq missed its condition");

  assert_irq_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_condition |=> !irq)
  else $error("csw_ccl_regs: irq without its condition");

  // COVER
  cover_push_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && job_push);

  cover_full_push_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_request && job_push && queue_count == 4'd8);

  cover_w1c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) error_write && retire_valid);

endmodule
