`timescale 1ns / 1ps

module tb;
  import csw_model_pkg::*;
  import csw_tb_pkg::*;
  import csw_tb_env_pkg::*;

`ifdef CSW_SMALL
  localparam bit SMALL = 1;
  localparam int DATA_WIDTH = 64;
`else
  localparam bit SMALL = 0;
  localparam int DATA_WIDTH = 256;
`endif

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  longint unsigned cycles = 0;
  longint unsigned max_cycles = 3000000;

  always #1.302 clk = ~clk;

  always @(posedge clk) cycles <= cycles + 1;

  csw_axil_if axil (.clk(clk));
  csw_axi_if axi (.clk(clk));

  assign axi.rst_n = rst_n;
  assign axi.irq = axil.irq;

  // DESIGN
`ifdef CSW_SMALL
  csw_hist_small dut (
`else
  csw_hist_large dut (
`endif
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
      .m_axi_rdata(axi.rdata[DATA_WIDTH-1:0]),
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
      .m_axi_wdata(axi.wdata[DATA_WIDTH-1:0]),
      .m_axi_wstrb(axi.wstrb[DATA_WIDTH/8-1:0]),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .irq(axil.irq)
  );

`ifdef CSW_SMALL
  assign axi.wdata[255:DATA_WIDTH] = '0;
  assign axi.wstrb[31:DATA_WIDTH/8] = '0;
`endif

  // WATCHDOG
  always @(posedge clk) begin
    if (cycles > max_cycles) begin
      $display("CSW_ERROR watchdog: %0d cycles", cycles);
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // Register slave outputs in reset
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
  // Cycle stamps of handshakes and irq edges, for the reset and race tests
  longint write_done_cycle = -1;
  logic [11:0] write_done_address = 0;
  longint b_cycle = -1;
  longint wlast_cycle = -1;
  longint first_read_cycle = -1;
  longint rready_stalls = 0;
  longint irq_edges[$];
  logic [11:0] aw_address = 0;
  bit aw_seen = 0;
  bit w_seen = 0;
  logic irq_previous = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      aw_seen = 0;
      w_seen = 0;
      first_read_cycle = -1;
    end else begin
      if (axil.awvalid && axil.awready) begin
        aw_seen = 1;
        aw_address = axil.awaddr;
      end
      if (axil.wvalid && axil.wready) w_seen = 1;
      if (aw_seen && w_seen) begin
        write_done_cycle = cycles;
        write_done_address = aw_address;
        aw_seen = 0;
        w_seen = 0;
      end
      if (axi.bvalid && axi.bready) b_cycle = cycles;
      if (axi.wvalid && axi.wready && axi.wlast) wlast_cycle = cycles;
      if (axi.arvalid && first_read_cycle < 0) first_read_cycle = cycles;
      if (axi.rvalid && !axi.rready) rready_stalls++;
      if (axil.irq !== irq_previous) irq_edges.push_back(cycles);
    end
    irq_previous = axil.irq;
  end

  csw_env env;
  string test_name;

  task automatic reset_block(int length);
    @(posedge clk);
    rst_n <= 0;
    repeat (length) @(posedge clk);
    rst_n <= 1;
  endtask

  // Reset with jobs in flight, then a push in the first cycle after reset
  task automatic test_reset();
    csw_job job;
    csw_job fresh[$];
    bit [1:0] response;
    bit [31:0] value;
    env.axi.set_random(1);
    for (int i = 0; i < 4; i++) begin
      job = env.histogram(i % 4, 200, 40, 64, 1, 1, 1, 1, 2, 0);
      env.place(job, 0);
      env.fill_random(job);
      env.push(job);
    end
    repeat (600) @(posedge clk);
    $display("CSW_INFO reset with %0d read bursts, %0d write bursts and %0d responses outstanding",
             env.axi.pending_reads.size() + env.axi.r_active, env.axi.pending_writes.size(),
             env.axi.responses.size());
    if (env.axi.pending_reads.size() + env.axi.r_active == 0) csw_log::error("no reads in flight at reset");
    rst_n <= 0;
    repeat (6) @(posedge clk);
    env.scoreboard.forget_all();

    // Descriptor registers are 0 after reset, so this push is a bad descriptor
    job = new();
    env.scoreboard.add_job(job);
    env.registers.random_order = 0;
    @(posedge clk);
    rst_n <= 1;
    env.registers.write(REG_DESC_PUSH, 1, 4'hF, response, 1);
    env.registers.random_order = 1;
    if (response != RESP_OKAY) csw_log::error("push in the first cycle after reset not OKAY");
    env.registers.read_okay('h100, value);
    if (value != 0) csw_log::error($sformatf("DESC_CTRL %h after reset, expected 0", value));
    begin
      bit [31:0] status;
      int polls = 0;
      do begin
        env.read_status(status);
        polls++;
      end while (status[20:16] == 0 && polls < 200);
      env.pop_record();
    end
    for (int i = 0; i < 6; i++) fresh.push_back(env.random_histogram());
    env.run_jobs(fresh);

    // Second reset while results are being written
    for (int i = 0; i < 3; i++) begin
      job = env.histogram(0, 64, 4, env.model.shared_bins, 1, 1, 1, 1, 0, 0);
      env.place(job, 0);
      env.fill_random(job);
      env.push(job);
    end
    begin
      int waited = 0;
      while (env.axi.pending_writes.size() + env.axi.responses.size() == 0 && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
    end
    $display("CSW_INFO reset with %0d write bursts and %0d responses outstanding",
             env.axi.pending_writes.size(), env.axi.responses.size());
    if (env.axi.pending_writes.size() + env.axi.responses.size() == 0) begin
      csw_log::error("no writes in flight at reset");
    end
    reset_block(4);
    env.scoreboard.forget_all();
    fresh.delete();
    for (int i = 0; i < 6; i++) fresh.push_back(env.random_histogram());
    env.run_jobs(fresh);
  endtask

  // RESET IN EACH PHASE

  // Reset, offering a register write and read from its second cycle on
  task automatic reset_offered(int length);
    @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
    axil.awaddr <= REG_IRQ_ENABLE;
    axil.wdata <= 32'h3;
    axil.wstrb <= 4'hF;
    axil.awvalid <= 1;
    axil.wvalid <= 1;
    axil.bready <= 1;
    axil.araddr <= REG_ID;
    axil.arvalid <= 1;
    axil.rready <= 1;
    repeat (length) @(posedge clk);
    env.scoreboard.forget_all();
    env.registers.idle();
    rst_n <= 1;
  endtask

  function automatic csw_job full_bins_job();
    csw_job job = env.histogram(3, 256, 4, env.model.shared_bins, 1, 1, 1, 1,
                                SMALL ? 6 : 4, 0);
    env.place(job, 0);
    env.fill_random(job);
    return job;
  endfunction

  function automatic csw_job private_job(int format);
    csw_job job = env.histogram(format, 256, 24, env.model.priv_bins, 1, 1, 1, 1,
                                (format == 0) ? (SMALL ? 2 : 0) : (SMALL ? 6 : 4), 0);
    env.place(job, 0);
    env.fill_random(job);
    return job;
  endfunction

  task automatic wait_record(int limit);
    bit [31:0] status;
    int polls = 0;
    do begin
      env.read_status(status);
      polls++;
    end while (status[20:16] == 0 && polls < limit);
    if (status[20:16] == 0) csw_log::error($sformatf("no record after %0d polls, STATUS %h", polls, status));
  endtask

  // Called in the cycle rst_n is released: a register write and read in the
  // first cycle, a push with a good descriptor, INIT_DONE, then exact jobs
  task automatic after_reset();
    csw_job first;
    csw_job fresh[$];
    bit [31:0] status;
    bit [31:0] value;
    bit [1:0] write_response;
    bit [1:0] read_response;
    longint release_cycle = cycles + 1;
    longint started;
    longint last_clear = -1;
    first = env.random_histogram();
    env.registers.random_order = 0;
    fork
      env.registers.write('h100, first.register_value('h100), 4'hF, write_response, 1);
      env.registers.read(REG_STATUS, status, read_response, 1);
    join
    env.registers.random_order = 1;
    if (write_response != RESP_OKAY || read_response != RESP_OKAY) begin
      csw_log::error($sformatf("first-cycle write and read answered %0d and %0d", write_response,
                               read_response));
    end
    if ((status & 32'h011F_1F06) != 0) csw_log::error($sformatf("STATUS %h right after reset", status));
    env.push(first);

    // INIT_DONE at most 300 cycles after release, and no read before it
    do begin
      started = cycles;
      env.read_status(status);
      if (!status[0]) last_clear = started;
    end while (!status[0] && cycles - release_cycle < 400);
    $display("CSW_INFO INIT_DONE clear at cycle %0d after reset, set by %0d", last_clear - release_cycle,
             started - release_cycle);
    if (!status[0] || last_clear - release_cycle > 300) begin
      csw_log::error($sformatf("INIT_DONE still clear %0d cycles after reset", last_clear - release_cycle));
    end
    if (first_read_cycle >= 0 && first_read_cycle < last_clear) begin
      csw_log::error($sformatf("read issued %0d cycles after reset, before INIT_DONE",
                               first_read_cycle - release_cycle));
    end

    // Nothing written during reset was kept
    env.registers.read_okay(REG_IRQ_ENABLE, value);
    if (value != 0) csw_log::error($sformatf("IRQ_ENABLE %h after reset", value));
    env.registers.read_okay(REG_ERROR, value);
    if (value != 0) csw_log::error($sformatf("ERROR %h after reset", value));
    env.registers.read_okay(REG_SWEEP_PERIOD, value);
    if (value != 0) csw_log::error($sformatf("SWEEP_PERIOD %h after reset", value));

    wait_record(2000);
    env.pop_record();
    fresh.push_back(full_bins_job());
    fresh.push_back(private_job(0));
    fresh.push_back(env.random_spectral());
    for (int i = 0; i < 3; i++) fresh.push_back(env.random_histogram());
    env.run_jobs(fresh);
  endtask

  task automatic test_reset_reads();
    for (int round = 0; round < 3; round++) begin
      csw_job job = env.histogram(0, 2048, 48, env.model.shared_bins, 1, 1, 1, 1, 0, 0);
      longint stalls_before;
      int wanted = $urandom_range(100, 2000);
      int waited = 0;
      env.axi.set_random(1);
      env.axi.read_gap_percent = 0;
      env.axi.read_latency_max = 40;
      env.place(job, 0);
      env.fill_random(job);
      env.push(job);
      stalls_before = rready_stalls;
      do begin
        @(negedge clk);
        waited++;
      end while (!(rready_stalls - stalls_before > wanted && axi.rvalid && !axi.rready) && waited < 400000);
      $display("CSW_INFO reset with rready low, %0d stall cycles, %0d read bursts outstanding",
               rready_stalls - stalls_before, env.axi.pending_reads.size() + env.axi.r_active);
      if (!(axi.rvalid && !axi.rready)) csw_log::error("no rready backpressure at reset");
      if (env.axi.pending_reads.size() + env.axi.r_active == 0) csw_log::error("no reads in flight at reset");
      reset_offered(4);
      env.axi.set_random(1);
      after_reset();
    end
  endtask

  // Direct jobs over every shared bin, with a slow write channel behind them
  task automatic test_reset_replay();
    for (int round = 0; round < 3; round++) begin
      csw_job jobs[3];
      longint beats_before = env.axi.beats_accepted;
      longint threshold;
      int waited = 0;
      env.axi.set_random(1);
      env.axi.aw_ready_percent = 10;
      env.axi.w_ready_percent = 10;
      foreach (jobs[i]) begin
        jobs[i] = env.histogram(3, 512, 16, env.model.shared_bins, 1, 1, 1, 1, SMALL ? 6 : 4, 0);
        env.place(jobs[i], 0);
        env.fill_random(jobs[i]);
        env.push(jobs[i]);
      end
      threshold = env.model.read_beat_count(jobs[0]) +
          $urandom_range(1, env.model.read_beat_count(jobs[1]) - 1);
      while (env.axi.beats_accepted - beats_before < threshold && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      $display("CSW_INFO reset after %0d pixel beats, %0d write bursts waiting, %0d rready stalls",
               env.axi.beats_accepted - beats_before, env.axi.pending_writes.size(), rready_stalls);
      if (env.axi.beats_accepted - beats_before < threshold) csw_log::error("second direct job never reached");
      reset_offered(4);
      env.axi.set_random(1);
      after_reset();
    end
  endtask

  // Reset shortly after the last pixel beat of a private job
  task automatic test_reset_flush();
    for (int round = 0; round < 4; round++) begin
      csw_job job = private_job((round % 2) ? 0 : 2);
      longint beats_before = env.axi.beats_accepted;
      int beats = env.model.read_beat_count(job);
      int delay = $urandom_range(0, 24);
      int waited = 0;
      env.axi.set_random(1);
      env.push(job);
      while (env.axi.beats_accepted - beats_before < beats && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      repeat (delay) @(posedge clk);
      $display("CSW_INFO reset %0d cycles after the last of %0d pixel beats, %0d write bursts seen",
               delay, env.axi.beats_accepted - beats_before, env.axi.job_bursts_seen.exists(job.index) ?
               env.axi.job_bursts_seen[job.index] : 0);
      if (env.axi.beats_accepted - beats_before < beats) csw_log::error("private job never read to its end");
      reset_offered(4);
      after_reset();
    end
  endtask

  // Reset during readout with awready or wready held low
  task automatic test_reset_readout();
    for (int round = 0; round < 3; round++) begin
      csw_job job = full_bins_job();
      int waited = 0;
      int hold = $urandom_range(5, 200);
      env.axi.set_random(1);
      env.axi.aw_ready_percent = (round == 1) ? 50 : 0;
      env.axi.w_ready_percent = 0;
      env.push(job);
      while (!(axi.awvalid || axi.wvalid) && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      repeat (hold) @(posedge clk);
      $display("CSW_INFO reset %0d cycles into a stalled readout, awvalid %0d wvalid %0d", hold,
               axi.awvalid, axi.wvalid);
      if (!(axi.awvalid || axi.wvalid)) csw_log::error("readout never started");
      reset_offered(4);
      env.axi.set_random(1);
      after_reset();
    end
  endtask

  // A second reset while the bins are being cleared after the first
  task automatic test_reset_init();
    for (int round = 0; round < 3; round++) begin
      csw_job job = full_bins_job();
      int hold = $urandom_range(4, 100);
      longint release_cycle;
      bit [31:0] status;
      bit [1:0] response;
      env.axi.set_random(1);
      env.push(job);
      env.push(private_job(2));
      repeat ($urandom_range(200, 2000)) @(posedge clk);
      reset_offered(4);
      release_cycle = cycles + 1;
      env.registers.read(REG_STATUS, status, response, 1);
      if (status[0]) csw_log::error("INIT_DONE set right after reset");
      while (cycles + 1 - release_cycle < hold) @(posedge clk);
      $display("CSW_INFO second reset %0d cycles after the first", cycles + 1 - release_cycle);
      reset_offered(4);
      after_reset();
    end
  endtask

  initial begin
    static bit small_build = SMALL;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hist-random";
    if (test_name == "spectral-random" || test_name == "hot-bin") max_cycles = 12000000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    env = new(small_build, axil, axi);
    void'($value$plusargs("CASES=%s", env.cases_dir));
    env.registers.idle();
    env.axi.set_random(1);
    env.registers.random_order = 1;
    fork
      env.axi.run();
    join_none
    repeat (16) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    $display("CSW_INFO test %s, %s build", test_name, SMALL ? "small" : "large");
    case (test_name)
      "registers": env.test_registers();
      "hist-random": env.test_hist_random(40);
      "hist-offsets": env.test_hist_offsets();
      "hist-tiles": env.test_hist_tiles();
      "hist-full-bins": env.test_hist_full_bins();
      "hist-flat": env.test_hist_flat();
      "hist-private": env.test_hist_private();
      "spectral-random": env.test_spectral("random", 4, 64);
      "spectral-maximum": env.test_spectral("maximum", 4, 64);
      "mixed": env.test_mixed();
      "hist-sweep": env.test_hist_sweep();
      "hist-wrap": env.test_hist_wrap();
      "descriptor-reuse": env.test_descriptor_reuse();
      "hist-hazard": env.test_hist_hazard();
      "hot-bin": env.test_hot_bin();
      "write-stall": env.test_write_stall();
      "bad-descriptors": env.test_bad_descriptors();
      "read-error": env.test_read_error();
      "write-error": env.test_write_error();
      "queue-overflow": env.test_queue_overflow();
      "measure": env.test_measure();
      "measure-spectral": env.test_measure_spectral();
      "model-spectral": env.test_model_spectral();
      "reset": test_reset();
      "reset-reads": test_reset_reads();
      "reset-replay": test_reset_replay();
      "reset-flush": test_reset_flush();
      "reset-readout": test_reset_readout();
      "reset-init": test_reset_init();
      default: csw_log::error($sformatf("unknown test %s", test_name));
    endcase
    if (test_name != "queue-overflow" && test_name != "model-spectral") env.check_idle();

    $display("CSW_INFO %0d jobs, %0d cycles, %0d errors", env.scoreboard.jobs.size(), cycles,
             csw_log::errors);
    if (csw_log::errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", csw_log::errors);
    end
    $finish;
  end

endmodule
