// Read data, dispatch, completion and interrupt properties of csw_regs.
module csw_regs_checker (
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
    input wire        job_private,
    input wire [12:0] job_value_bins,
    input wire [39:0] job_src_base,
    input wire [39:0] job_dst_base,
    input wire        fetch_job_ready,
    input wire        index_job_ready,
    input wire        private_job_ready,
    input wire        out_job_ready,
    input wire        bins_init_done,
    input wire        private_init_done,
    input wire        candidate_valid,
    input wire        check_done,
    input wire [ 1:0] set_busy,
    input wire        dispatch_set,
    input wire        set_release,
    input wire        set_release_id,

    // QUEUES
    input wire [4:0] queue_count,
    input wire       entry_free,
    input wire [4:0] done_count,
    input wire       busy,
    input wire       retire_valid
);

  // RESET
  assert_push_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_push)
  else $error("csw_regs: job_push high in reset");

  // READ DATA
  assert_slverr_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0)
  else $error("csw_regs: SLVERR with read data");

  // DISPATCH
  assert_push_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> fetch_job_ready && index_job_ready && private_job_ready && out_job_ready &&
      bins_init_done && private_init_done)
  else $error("csw_regs: job_push without every unit ready");

  assert_push_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !set_busy[dispatch_set])
  else $error("csw_regs: job_push into a busy set");

  assert_push_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> entry_free)
  else $error("csw_regs: job_push with every completion entry held");

  assert_push_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> candidate_valid && check_done && queue_count != 5'd0)
  else $error("csw_regs: job_push without a checked descriptor");

  assert_empty_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push && job_empty |-> !job_private && job_value_bins == 13'd0)
  else $error("csw_regs: empty job with a path or bins");

  assert_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_valid && check_done && !job_push |=> $stable(job_empty) &&
      $stable(job_private) && $stable(job_value_bins) && $stable(job_src_base) &&
      $stable(job_dst_base))
  else $error("csw_regs: job context changed before dispatch");

  assert_release_busy_set :
  assert property (@(posedge clk) disable iff (!rst_n) set_release |-> set_busy[set_release_id])
  else $error("csw_regs: release of a free set");

  // QUEUES
  assert_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done_count <= 5'd16)
  else $error("csw_regs: completion queue over 16");

  assert_retire_pending :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> busy)
  else $error("csw_regs: retirement with no job in flight");

  // INTERRUPT
  assert_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq_condition |=> irq)
  else $error("csw_regs: irq missed its condition");

  assert_irq_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_condition |=> !irq)
  else $error("csw_regs: irq without its condition");

endmodule
