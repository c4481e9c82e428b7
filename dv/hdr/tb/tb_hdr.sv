`timescale 1ns / 1ps

module tb_hdr;
  import csw_register_pkg::*;
  import csw_axi_memory_pkg::*;
  import csw_hdr_tb_pkg::*;
  import csw_hdr_scene_tests_pkg::*;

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
  assign axi.irq   = axil.irq;

  // DESIGN
  csw_hdr #(
      .LANES(8),
      .AXI_DATA_WIDTH(256),
      .MAX_WIDTH(4096),
      .MAX_HEIGHT(4096),
      .EXPOSURES(4),
      .PARAM_SETS(4)
  ) dut (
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
      $display("CSW_INFO reads outstanding %0d, writes outstanding %0d, %0d of %0d jobs retired",
               env.axi.reads_outstanding, env.axi.writes_outstanding, env.scoreboard.retired,
               env.scoreboard.jobs.size());
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // Slave outputs and irq from the first edge that samples reset low
  logic reset_seen = 0;
  always @(negedge clk) begin
    if (!rst_n && reset_seen) begin
      if (axil.awready !== 0 || axil.wready !== 0 || axil.bvalid !== 0 || axil.arready !== 0 ||
          axil.rvalid !== 0 || axil.irq !== 0) begin
        csw_log::error("register slave ready, valid or irq high in reset");
      end
    end
    reset_seen <= !rst_n;
  end

  longint release_cycle = -1;  // first cycle with rst_n high, before an edge samples it
  longint slave_ready_cycle = -1;

  always @(negedge clk) begin
    if (!rst_n) begin
      slave_ready_cycle = -1;
    end else if ((axil.awready || axil.arready) && slave_ready_cycle < 0) begin
      slave_ready_cycle = cycles;
    end
  end

  csw_hdr_env env;
  string test_name;

  // RESET
  // Register traffic stops before reset, and a write and a read are offered
  // through it unless quiet.
  task automatic reset_block(int length, bit quiet = 0);
    env.popping = 0;
    env.irq_done_only = 0;
    while (env.pop_busy) @(posedge clk);
    env.bus_get();
    @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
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
    env.forget_jobs();
    env.forget_state();
    env.registers.idle();
    env.axi.set_ready(100, 0, 100, 100, 0);
    rst_n <= 1;
    release_cycle = cycles + 1;
    env.bus_put();
  endtask

  // A write and a read in the first cycle after reset, reset values, then good jobs
  task automatic after_reset(int jobs);
    bit [31:0] status;
    bit [31:0] value;
    bit [1:0] write_response;
    bit [1:0] read_response;
    env.registers.random_order = 0;
    fork
      env.registers.write(REG_IRQ_ENABLE, 32'h1, 4'hF, write_response, 1);
      env.registers.read(REG_STATUS, status, read_response, 1);
    join
    env.registers.random_order = 1;
    if (write_response != RESP_OKAY || read_response != RESP_OKAY) begin
      csw_log::error($sformatf("first-cycle write and read answered %0d and %0d", write_response,
                               read_response));
    end
    // Ready may already be high in the cycle before the edge that samples rst_n
    // high, so the first access completes at that edge or at the next one.
    if (slave_ready_cycle < release_cycle || slave_ready_cycle > release_cycle + 1) begin
      csw_log::error($sformatf("register slave first ready %0d cycles after rst_n rose",
                               slave_ready_cycle - release_cycle));
    end
    if ((status & 32'h010F_0FF6) != 0) csw_log::error($sformatf("STATUS %h after reset", status));
    env.expect_register(REG_IRQ_ENABLE, 1, "IRQ_ENABLE after reset");
    env.irq_done_only = 1;
    env.expect_register(REG_ERROR, 0, "ERROR after reset");
    env.expect_register(REG_DONE_HEAD, 0, "DONE_HEAD after reset");
    for (int address = REG_DESC_CTRL; address <= REG_DESC_OUT_HI; address += 4) begin
      env.expect_register(address, 0, $sformatf("register %h after reset", address));
    end
    for (int s = 0; s < PARAM_SETS; s++) begin
      env.expect_register(REG_SET + SET_WINDOW * s, 0, $sformatf("GAIN0 of set %0d after reset", s));
      env.expect_register(REG_SET + SET_WINDOW * s + 'h7C, 0, $sformatf("BLEND7 of set %0d after reset", s));
    end
    env.popping = 1;

    env.configure_all(1);
    env.set_backpressure(1);
    for (int i = 0; i < jobs; i++) env.submit(env.random_desc(256, 6));
    env.wait_idle(1000000);
    env.check_quiet(0);
  endtask

  task automatic test_reset();
    env.configure_all(1);
    for (int round = 0; round < 5; round++) begin
      int waited = 0;
      env.set_backpressure(1);
      if (round % 2 == 1) env.axi.set_ready(100, 0, 20, 30, 50);
      for (int i = 0; i < 3; i++) env.submit(env.new_desc(4, 1, 256, 16, 1, i));
      if (round % 2 == 0) begin
        repeat ($urandom_range(0, 300)) @(posedge clk);
        while (env.axi.reads_outstanding == 0 && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
        $display("CSW_INFO reset with %0d read bursts outstanding", env.axi.reads_outstanding);
        if (env.axi.reads_outstanding == 0) csw_log::error("no reads in flight at reset");
        env.coverage.event_cg.sample(EVENT_RESET_READS);
      end else begin
        while (env.axi.writes_outstanding == 0 && waited < 200000) begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(0, 40)) @(posedge clk);
        while (env.axi.writes_outstanding == 0 && waited < 200000) begin
          @(posedge clk);
          waited++;
        end
        $display("CSW_INFO reset with %0d write bursts outstanding", env.axi.writes_outstanding);
        if (env.axi.writes_outstanding == 0) csw_log::error("no writes in flight at reset");
        env.coverage.event_cg.sample(EVENT_RESET_WRITES);
      end
      reset_block($urandom_range(1, 8), round == 4);
      after_reset(2);
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    env = new(axil, axi);
    env.scoreboard.verbose = $test$plusargs("VERBOSE");
    env.registers.idle();
    fork
      env.axi.run();
    join_none
    repeat (16) @(posedge clk);
    rst_n <= 1;
    release_cycle = cycles + 1;
    @(posedge clk);
    env.start(test_name != "registers");

    $display("CSW_INFO test %s", test_name);
    case (test_name)
      "registers": env.test_registers();
      "smoke": env.test_smoke();
      "random": env.test_random(16);
      "mixed": env.test_mixed();
      "queue-overflow": env.test_queue_overflow();
      "bad-descriptor": env.test_bad_descriptor();
      "locked-set": env.test_locked_set();
      "read-error": env.test_read_error(12);
      "read-error-long": env.test_read_error(60);
      "read-error-follow": env.test_read_error_follow(30);
      "read-error-edges": env.test_read_error_edges();
      "read-error-backlog": env.test_read_error_backlog();
      "write-error": env.test_write_error();
      "unmapped": env.test_unmapped();
      "reset": test_reset();
      "alternate": env.test_alternate();
      "widths": env.test_widths();
      "barrier": env.test_barrier();
      "scene-static": scene_static(env);
      "scene-noise": scene_noise(env);
      "scene-moving": scene_moving(env);
      "measure-e2": env.test_measure_e2();
      "measure-e3t": env.test_measure_e3t();
      "measure-e4t": env.test_measure_e4t();
      "measure-latency": env.test_measure_latency(256);
      default: csw_log::error($sformatf("unknown test %s", test_name));
    endcase
    env.wait_idle(1000000);
    $display("CSW_INFO %0d jobs, %0d records, %0d words checked, %0d cycles, %0d read and %0d write bursts, peak %0d reads outstanding, %0d rready stalls, %0d read issue stalls",
             env.scoreboard.jobs.size(), env.scoreboard.records_checked,
             env.scoreboard.words_checked, cycles,
             env.axi.read_bursts, env.axi.write_bursts, env.axi.peak_reads,
             env.axi.rready_stalls, env.scoreboard.ring_stalls);
    env.coverage.report();
    if (csw_log::errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", csw_log::errors);
    end
    $finish;
  end

endmodule
