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
