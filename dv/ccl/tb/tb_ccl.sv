`timescale 1ns / 1ps

module tb_ccl;
  import csw_ccl_model_pkg::*;
  import csw_ccl_masks_pkg::*;
  import csw_register_pkg::*;
  import csw_ccl_tb_pkg::*;
  import csw_ccl_tb_env_pkg::*;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  longint unsigned cycles = 0;
  longint unsigned max_cycles = 2000000;

  always #1.302 clk = ~clk;

  always @(posedge clk) cycles <= cycles + 1;

  csw_axil_if axil (.clk(clk));
  csw_axi_if axi (.clk(clk));

  assign axi.rst_n = rst_n;
  assign axi.irq   = axil.irq;

  // DESIGN
  csw_ccl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .m_axi_arid(axi.arid),
      .m_axi_araddr(axi.araddr),
      .m_axi_arlen(axi.arlen),
      .m_axi_arsize(axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock(axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot(axi.arprot),
      .m_axi_arqos(axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid(axi.rid),
      .m_axi_rdata(axi.rdata),
      .m_axi_rresp(axi.rresp),
      .m_axi_rlast(axi.rlast),
      .m_axi_rvalid(axi.rvalid),
      .m_axi_rready(axi.rready),
      .m_axi_awid(axi.awid),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock(axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot(axi.awprot),
      .m_axi_awqos(axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .irq(axil.irq)
  );

  // WATCHDOG
  always @(posedge clk) begin
    if (cycles > max_cycles) begin
      $display("CSW_ERROR watchdog: %0d cycles", cycles);
      $display(
          "CSW_INFO slave awvalid %0d awready %0d wvalid %0d wready %0d bvalid %0d arvalid %0d arready %0d rvalid %0d",
          axil.awvalid, axil.awready, axil.wvalid, axil.wready, axil.bvalid, axil.arvalid,
          axil.arready, axil.rvalid);
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // Register slave outputs from the first edge that samples reset low
  logic reset_seen = 0;
  always @(negedge clk) begin
    if (!rst_n && reset_seen) begin
      if (axil.awready !== 0 || axil.wready !== 0 || axil.bvalid !== 0 || axil.arready !== 0 ||
          axil.rvalid !== 0) begin
        csw_log::error("register slave ready or valid high in reset");
      end
    end
    reset_seen <= !rst_n;
  end

  // PORT EVENTS
  longint release_cycle = -1;  // first cycle with rst_n high, before an edge samples it
  longint first_read_cycle = -1;
  longint slave_ready_cycle = -1;

  always @(negedge clk) begin
    if (!rst_n) begin
      first_read_cycle  = -1;
      slave_ready_cycle = -1;
    end else begin
      if (axi.arvalid && first_read_cycle < 0) first_read_cycle = cycles;
      if ((axil.awready || axil.arready) && slave_ready_cycle < 0) slave_ready_cycle = cycles;
    end
  end

  csw_ccl_env env;
  string test_name;

  // Records of the jobs lost to a reset, as they were when it asserted
  bit [255:0] lost_beats[longint unsigned];

  // Hold reset for length cycles, offering a register write and read from its
  // second cycle unless quiet. From the first edge that samples rst_n low, no
  // burst may touch what the lost jobs would have read or written.
  task automatic reset_block(int length, bit quiet = 0);
    @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
    for (int i = env.scoreboard.retired; i < env.scoreboard.jobs.size(); i++) begin
      csw_ccl_job lost = env.scoreboard.jobs[i];
      env.scoreboard.forbid_lost_job(lost);
      for (int record = 0; record < lost.record_count(); record++) begin
        for (int half = 0; half < 2; half++) begin
          longint unsigned address = lost.destination + record * RECORD_BYTES + half * BUS_BYTES;
          lost_beats[address] = env.memory.read_beat(address);
        end
      end
    end
    if (!quiet) begin
      axil.awaddr  <= 12'(REG_IRQ_ENABLE);
      axil.wdata   <= 32'h3;
      axil.wstrb   <= 4'hF;
      axil.awvalid <= 1;
      axil.wvalid  <= 1;
      axil.bready  <= 1;
      axil.araddr  <= 12'(REG_ID);
      axil.arvalid <= 1;
      axil.rready  <= 1;
    end
    repeat (length) @(posedge clk);
    env.scoreboard.forget_all();
    env.forget_staged();
    env.irq_enable = 0;
    env.registers.idle();
    rst_n <= 1;
    release_cycle = cycles + 1;
  endtask

  // Called in the cycle rst_n is released: a write and a read at once, a push
  // before INIT_DONE, reset values, then exact jobs
  task automatic after_reset(int clean_jobs);
    csw_ccl_job first;
    csw_ccl_job fresh[$];
    bit [31:0] status;
    bit [31:0] value;
    bit [1:0] write_response;
    bit [1:0] read_response;
    longint started;
    longint last_clear = -1;
    first = env.random_job();
    env.registers.random_order = 0;
    fork
      env.registers.write(REG_DESC_CTRL, first.register_value(REG_DESC_CTRL), 4'hF, write_response,
                          1);
      env.registers.read(REG_STATUS, status, read_response, 1);
    join
    env.registers.random_order = 1;
    env.staged[REG_DESC_CTRL]  = first.register_value(REG_DESC_CTRL);
    if (write_response != RESP_OKAY || read_response != RESP_OKAY) begin
      csw_log::error(
          $sformatf("first-cycle write and read answered %0d and %0d", write_response, read_response
          ));
    end
    // Ready may already be high in the cycle before the edge that samples rst_n
    // high, so the first access completes at that edge or at the next one.
    if (slave_ready_cycle < release_cycle || slave_ready_cycle > release_cycle + 1) begin
      csw_log::error($sformatf(
                         "register slave first ready %0d cycles after rst_n rose",
                         slave_ready_cycle - release_cycle
                         ));
    end
    if ((status & 32'h010F_0F06) != 0) begin
      csw_log::error($sformatf("STATUS %h right after reset", status));
    end

    // Nothing written during reset was kept
    env.registers.expect_value(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    env.registers.expect_value(REG_ERROR, 0, "ERROR after reset");
    env.registers.expect_value(REG_DONE_HEAD, 0, "DONE_HEAD after reset");
    for (int address = REG_DESC_SRC_LO; address <= REG_DESC_CAPACITY; address += 4) begin
      env.registers.read_okay(address, value);
      if (value != 0)
        csw_log::error($sformatf("register %h is %h after reset", address, value));
    end
    env.push(first);

    // INIT_DONE within LABELS + 64 cycles, and no read before it
    do begin
      started = cycles;
      env.read_status(status);
      if (!status[STATUS_INIT_DONE]) last_clear = started;
    end while (!status[STATUS_INIT_DONE] && cycles - release_cycle < LABELS + 200);
    $display("CSW_INFO INIT_DONE clear %0d cycles after reset, set by %0d",
             last_clear - release_cycle, started - release_cycle);
    if (!status[STATUS_INIT_DONE] || last_clear - release_cycle > LABELS + 64) begin
      csw_log::error(
          $sformatf("INIT_DONE still clear %0d cycles after reset", last_clear - release_cycle));
    end
    if (first_read_cycle >= 0 && first_read_cycle < last_clear) begin
      csw_log::error(
          $sformatf(
          "read issued %0d cycles after reset, before INIT_DONE", first_read_cycle - release_cycle
          ));
    end

    env.drain(1);
    for (int i = 0; i < clean_jobs; i++) fresh.push_back(env.random_job());
    env.run_jobs(fresh);
  endtask

  task automatic check_lost_records();
    foreach (lost_beats[address]) begin
      if (env.memory.read_beat(address) != lost_beats[address]) begin
        csw_log::error($sformatf(
                           "record beat %h of a job lost to reset changed after it", address));
      end
    end
    $display("CSW_INFO %0d record beats and %0d regions of lost jobs watched", lost_beats.size(),
             env.scoreboard.forbidden.size());
  endtask

  // Reset with reads in flight, then with writes in flight, the last two rounds
  // with no register access during reset
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      csw_ccl_job job;
      bit fg[];
      int waited = 0;
      env.axi.set_random(1);
      if (round % 2 == 0) begin
        for (int i = 0; i < 3; i++) begin
          csw_ccl_job long_job;
          random_blobs_job(long_job, 400, 48);
          env.push(long_job);
        end
        while (env.axi.pending_reads.size() + env.axi.r_active == 0 && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(0, 400)) @(posedge clk);
        while (env.axi.pending_reads.size() + env.axi.r_active == 0 && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
        $display("CSW_INFO reset with %0d read bursts outstanding",
                 env.axi.pending_reads.size() + env.axi.r_active);
        if (env.axi.pending_reads.size() + env.axi.r_active == 0) begin
          csw_log::error("no reads in flight at reset");
        end
      end else begin
        env.axi.aw_ready_percent = 20;
        env.axi.w_ready_percent  = 30;
        for (int i = 0; i < 3; i++) begin
          fg  = checkerboard(128, 16, i % 2);
          job = env.mask_job(0, 0, 128, 16, fg, "reset checkerboard");
          env.push(job);
        end
        while (env.axi.pending_writes.size() + env.axi.responses.size() == 0 && waited < 100000)
        begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(0, 100)) @(posedge clk);
        while (env.axi.pending_writes.size() + env.axi.responses.size() == 0 && waited < 100000)
        begin
          @(posedge clk);
          waited++;
        end
        $display("CSW_INFO reset with %0d write bursts and %0d responses outstanding",
                 env.axi.pending_writes.size(), env.axi.responses.size());
        if (env.axi.pending_writes.size() + env.axi.responses.size() == 0) begin
          csw_log::error("no writes in flight at reset");
        end
      end
      if (round >= 4) begin
        env.scoreboard.coverage.event_cg.sample(EVENT_RESET_QUIET, 0);
      end else begin
        env.scoreboard.coverage.event_cg.sample(round % 2 ? EVENT_RESET_WRITES : EVENT_RESET_READS,
                                                0);
      end
      reset_block($urandom_range(1, 8), round >= 4);
      env.axi.set_random(1);
      after_reset(3);
    end

    // Reset again while the label pool is being filled
    reset_block(2);
    repeat ($urandom_range(10, 600)) @(posedge clk);
    reset_block(1);
    after_reset(2);
    check_lost_records();
  endtask

  task automatic random_blobs_job(output csw_ccl_job job, input int width, input int height);
    bit fg[];
    env.random_blobs(width, height, 25, fg);
    job =
        env.mask_job($urandom_range(0, 3), $urandom_range(0, 1), width, height, fg, "reset blobs");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    env = new(axil, axi);
    env.registers.idle();
    env.axi.set_random(1);
    env.registers.random_order = 1;
    fork
      env.axi.run();
    join_none
    repeat (16) @(posedge clk);
    rst_n <= 1;
    release_cycle = cycles + 1;
    @(posedge clk);

    $display("CSW_INFO test %s", test_name);
    case (test_name)
      "registers": env.test_registers();
      "smoke": env.test_smoke();
      "random": env.test_random(40);
      "masks": env.test_masks();
      "mixed": env.test_mixed();
      "sizes": env.test_sizes();
      "filter": env.test_filter();
      "bad-descriptor": env.test_bad_descriptor();
      "queue-overflow": env.test_queue_overflow();
      "read-error": env.test_read_error();
      "write-error": env.test_write_error();
      "label-overflow": env.test_label_overflow();
      "unmapped": env.test_unmapped();
      "errors": env.test_errors();
      "corners": env.test_corners();
      "capacity-burst": env.test_capacity_burst();
      "full-frame": begin
        // About a million cycles of pixels
        if (max_cycles < 6000000) max_cycles = 6000000;
        env.test_full_frame();
      end
      "reset": test_reset();
      "measure-typical": env.test_measure_typical();
      "measure-checkerboard": env.test_measure_checkerboard();
      default: csw_log::error($sformatf("unknown test %s", test_name));
    endcase
    env.check_idle();
    $display("CSW_INFO STATUS and ERROR compared after %0d retirements, %0d regions forbidden",
             env.retirement_checks, env.scoreboard.forbidden.size());
    $display("CSW_INFO %0d blobs found, %0d records written, jobs:%s", env.scoreboard.records_found,
             env.scoreboard.records_written, env.scoreboard.kinds_summary());
    $display(
        "CSW_INFO %0d jobs, %0d cycles, %0d read and %0d write bursts, %0d rready stalls, %0d errors",
        env.scoreboard.jobs.size(), cycles, env.axi.read_bursts, env.axi.write_bursts,
        env.axi.rready_stalls, csw_log::errors);
    if (csw_log::errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", csw_log::errors);
    end
    $finish;
  end

endmodule
