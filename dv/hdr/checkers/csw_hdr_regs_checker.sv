// Channel, dispatch, lock, queue, error and interrupt properties of csw_hdr_regs.
module csw_hdr_regs_checker #(
    parameter PARAM_SETS = 4,
    parameter LOCK_WIDTH = 5,
    parameter SET_WIDTH  = 780
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        irq,
    input wire        irq_condition,

    // DISPATCH
    input wire        job_push,
    input wire        job_bad,
    input wire [ 2:0] job_exposures,
    input wire [ 2:0] job_format,
    input wire [15:0] job_width,
    input wire [15:0] job_height,
    input wire [23:0] job_raw_stride,
    input wire [23:0] job_out_stride,
    input wire [39:0] job_out_base,
    input wire        fetch_job_ready,
    input wire        out_job_ready,
    input wire        candidate_valid,
    input wire        candidate_barrier,

    // QUEUES, LOCKS AND ERRORS
    input wire                            push_request,
    input wire                            push_accept,
    input wire                            push_dropped,
    input wire [                     3:0] queue_count,
    input wire                            entry_free,
    input wire [                     3:0] done_count,
    input wire                            busy,
    input wire                            retire_valid,
    input wire                            retire_accept,
    input wire [                     1:0] push_set,
    input wire [                     1:0] retire_set,
    input wire [PARAM_SETS*LOCK_WIDTH-1:0] lock_counts,
    input wire [ PARAM_SETS*SET_WIDTH-1:0] param_sets,
    input wire                            locked_write,
    input wire [                     4:0] error_reg,
    input wire                            error_write
);

  localparam [LOCK_WIDTH-1:0] LOCK_MAX = 16;
  localparam BLEND_OFFSET = 636;
  localparam BLEND_WIDTH = 9;
  localparam BLEND_ENTRIES = 16;

  // RESET
  assert_push_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_push)
  else $error("csw_hdr_regs: job_push high in reset");

  assert_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("csw_hdr_regs: irq high in reset");

  // CHANNEL HOLDS
  assert_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("csw_hdr_regs: write response dropped or changed before bready");

  assert_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
      $stable(s_axil_rresp))
  else $error("csw_hdr_regs: read response dropped or changed before rready");

  // Write halves taken and not yet answered, and the read address taken
  // since the last read response. The next write's halves can be taken while
  // a write response waits, so the write halves are counted.
  reg [1:0] aw_taken;
  reg [1:0] w_taken;
  reg       ar_taken;
  reg       b_waiting;

  wire      b_offered = s_axil_bvalid && !b_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken  <= 2'd0;
      w_taken   <= 2'd0;
      ar_taken  <= 1'b0;
      b_waiting <= 1'b0;
    end else begin
      aw_taken  <= aw_taken + (s_axil_awvalid && s_axil_awready) - b_offered;
      w_taken   <= w_taken + (s_axil_wvalid && s_axil_wready) - b_offered;
      b_waiting <= s_axil_bvalid && !s_axil_bready;
      if (s_axil_rvalid && s_axil_rready) ar_taken <= s_axil_arvalid && s_axil_arready;
      else if (s_axil_arvalid && s_axil_arready) ar_taken <= 1'b1;
    end
  end

  assert_b_after_address_and_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_offered |-> $past(aw_taken) != 2'd0 && $past(w_taken) != 2'd0)
  else $error("csw_hdr_regs: write response before both address and data");

  assert_r_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(s_axil_rvalid) |-> $past(ar_taken))
  else $error("csw_hdr_regs: read response without an address");

  assert_slverr_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0)
  else $error("csw_hdr_regs: SLVERR with read data");

  // DISPATCH
  assert_push_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> fetch_job_ready && out_job_ready && entry_free && candidate_valid &&
      queue_count != 4'd0)
  else $error("csw_hdr_regs: job_push without both units ready, a free entry and a candidate");

  assert_barrier_alone :
  assert property (@(posedge clk) disable iff (!rst_n) job_push && candidate_barrier |-> !busy)
  else $error("csw_hdr_regs: barrier job dispatched while a job is in flight");

  assert_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |=> !job_push)
  else $error("csw_hdr_regs: job_push high for two cycles");

  assert_push_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push && !job_bad |-> job_exposures != 3'd0 && job_exposures <= 3'd4 &&
      job_format <= 3'd3 && job_width != 16'd0 && job_width[3:0] == 4'd0 &&
      job_height != 16'd0 && job_out_base[7:0] == 8'd0 && job_raw_stride[7:0] == 8'd0 &&
      job_out_stride[7:0] == 8'd0 && job_raw_stride >= {7'd0, job_width, 1'b0} &&
      job_out_stride >= {6'd0, job_width, 2'b00})
  else $error("csw_hdr_regs: a bad descriptor dispatched as a good job");

  assert_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_valid && !job_push |=> $stable(job_bad) && $stable(job_width) &&
      $stable(job_height) && $stable(job_out_base) && $stable(candidate_barrier))
  else $error("csw_hdr_regs: job context changed before dispatch");

  // QUEUES
  assert_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'd8)
  else $error("csw_hdr_regs: descriptor queue over 8");

  assert_full_push_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request && queue_count == 4'd8 |-> push_dropped && !push_accept)
  else $error("csw_hdr_regs: push into a full queue was taken");

  assert_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done_count <= 4'd8)
  else $error("csw_hdr_regs: completion queue over 8");

  assert_retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> busy)
  else $error("csw_hdr_regs: retirement with no job in flight");

  // LOCKS
  genvar set_index;
  generate
    for (set_index = 0; set_index < PARAM_SETS; set_index = set_index + 1) begin : g_set
      wire [LOCK_WIDTH-1:0] count = lock_counts[set_index*LOCK_WIDTH+:LOCK_WIDTH];
      wire [SET_WIDTH-1:0] bits = param_sets[set_index*SET_WIDTH+:SET_WIDTH];
      wire raise = push_accept && (push_set == set_index);
      wire lower = retire_accept && (retire_set == set_index);

      assert_lock_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= LOCK_MAX)
      else $error("csw_hdr_regs: lock count of set %0d above 16", set_index);

      assert_lock_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(raise && !lower && count == LOCK_MAX) && !(lower && !raise && count == 0))
      else $error("csw_hdr_regs: lock count of set %0d wraps", set_index);

      // The count of the next cycle, from this cycle's push and retirement
      reg [LOCK_WIDTH-1:0] count_expected;
      reg count_known;

      always @(posedge clk) begin
        count_known <= rst_n;
        count_expected <= count + {{(LOCK_WIDTH - 1) {1'b0}}, raise} -
            {{(LOCK_WIDTH - 1) {1'b0}}, lower};
      end

      assert_lock_step :
      assert property (@(posedge clk) disable iff (!rst_n) count_known |-> count == count_expected)
      else $error("csw_hdr_regs: lock count of set %0d moved without a push or retirement",
                  set_index);

      // The set as it was in the previous cycle, and whether it was locked
      reg [SET_WIDTH-1:0] bits_before;
      reg locked_before;

      always @(posedge clk) begin
        bits_before   <= bits;
        locked_before <= rst_n && (count != 0);
      end

      assert_locked_stable :
      assert property (@(posedge clk) disable iff (!rst_n) locked_before |-> bits == bits_before)
      else $error("csw_hdr_regs: locked set %0d changed", set_index);

      for (genvar entry = 0; entry < BLEND_ENTRIES; entry = entry + 1) begin : g_blend
        assert_blend_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
            bits[BLEND_OFFSET+entry*BLEND_WIDTH+:BLEND_WIDTH] <= 9'd256)
        else $error("csw_hdr_regs: blend entry above 256 in set %0d", set_index);
      end
    end
  endgenerate

  assert_locked_write_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) locked_write |=> s_axil_bresp == 2'b10)
  else $error("csw_hdr_regs: write to a locked set answered OKAY");

  // ERRORS
  assert_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      !error_write |=> (error_reg & $past(error_reg)) == $past(error_reg))
  else $error("csw_hdr_regs: an ERROR bit cleared without a write");

  assert_locked_error :
  assert property (@(posedge clk) disable iff (!rst_n) locked_write |=> error_reg[4])
  else $error("csw_hdr_regs: write to a locked set left ERROR.LOCKED clear");

  // INTERRUPT
  assert_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq_condition |=> irq)
  else $error("csw_hdr_regs: irq missed its condition");

  assert_irq_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_condition |=> !irq)
  else $error("csw_hdr_regs: irq without its condition");

  // COVER
  cover_push_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && job_push);

  cover_barrier_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      candidate_valid && candidate_barrier && busy && entry_free && fetch_job_ready &&
      out_job_ready);

  cover_locked_write_retire :
  cover property (@(posedge clk) disable iff (!rst_n) locked_write && retire_accept);

  cover_w1c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) error_write && retire_valid);

  // Address and data of the channels travel for waveforms only.
  wire unused_inputs = &{1'b0, s_axil_awaddr, s_axil_wdata, s_axil_wstrb, s_axil_araddr};

endmodule
