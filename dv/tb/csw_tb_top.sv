`timescale 1ns / 1ps

module tb;
  import csw_model_pkg::*;
  import csw_register_pkg::*;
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
      $display("CSW_INFO slave awvalid %0d awready %0d wvalid %0d wready %0d bvalid %0d arvalid %0d arready %0d rvalid %0d",
               axil.awvalid, axil.awready, axil.wvalid, axil.wready, axil.bvalid, axil.arvalid,
               axil.arready, axil.rvalid);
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

  // RACES AT THE REGISTER SLAVE
  // The retirement cycle is not visible at the ports, so each try places an
  // access at a varied distance from the job's last write response, and the
  // irq waveform shows on which side of the retirement it landed. A try that
  // shows a pulse of k cycles places the retirement k cycles after the access,
  // which gives the distance at which the two meet.

  function automatic csw_job small_job(bit write_error);
    csw_job job = env.histogram(1, 16, 2, 4, 1, 1, 1, 1, 6, 0);
    env.place(job, 0);
    env.fill_random(job);
    job.write_error = write_error;
    return job;
  endfunction

  task automatic wait_write_last(longint last_seen);
    int waited = 0;
    while (wlast_cycle == last_seen && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (wlast_cycle == last_seen) csw_log::error("job wrote nothing");
  endtask

  // Edges since the access: none is held, fall then rise is a pulse, a fall alone is cleared
  function automatic int irq_outcome(output int width);
    width = 0;
    if (irq_edges.size() == 0) return 0;
    if (irq_edges.size() == 2) begin
      width = int'(irq_edges[1] - irq_edges[0]);
      return 1;
    end
    if (irq_edges.size() == 1) return 2;
    return 3;
  endfunction

  // Distance at which access and retirement meet, from the pulse tries
  function automatic int meeting_distance(int distances[$], int outcomes[$], int widths[$]);
    int votes[int];
    int best = -1000;
    foreach (outcomes[i]) if (outcomes[i] == 1) votes[distances[i] + widths[i]]++;
    foreach (votes[d]) if (best == -1000 || votes[d] > votes[best]) best = d;
    if (votes.size() > 1) begin
      foreach (votes[d]) $display("CSW_INFO meeting distance %0d from %0d pulses", d, votes[d]);
      csw_log::error("pulse tries disagree on where the access meets the retirement");
    end
    return best;
  endfunction

  // W1C of ERROR.WRITE around the retirement of a job whose record sets it again
  task automatic test_race_w1c();
    int distances[$];
    int outcomes[$];
    int widths[$];
    int meet;
    int met = 0;
    bit [31:0] value;
    env.axi.set_random(1);
    env.axi.aw_ready_percent = 100;
    env.axi.w_ready_percent = 100;
    env.axi.write_latency_min = 20;
    env.axi.write_latency_max = 20;
    env.push(small_job(1));
    wait_record(2000);
    env.pop_record();
    env.registers.write_okay(REG_IRQ_ENABLE, 2);
    env.irq_enable = 2;
    for (int attempt = 0; attempt < 120; attempt++) begin
      csw_job job = small_job(1);
      longint last_seen = wlast_cycle;
      int width;
      int outcome;
      // The bit must be set before each try
      env.registers.read_okay(REG_ERROR, value);
      if (!value[3]) begin
        env.push(small_job(1));
        wait_record(2000);
        env.pop_record();
        last_seen = wlast_cycle;
      end
      env.push(job);
      wait_write_last(last_seen);
      repeat ($urandom_range(12, 30)) @(posedge clk);
      irq_edges.delete();
      env.registers.write_okay(REG_ERROR, 32'h8);
      distances.push_back(int'(write_done_cycle - b_cycle));
      wait_record(2000);
      repeat (8) @(posedge clk);
      env.registers.read_okay(REG_ERROR, value);
      outcome = irq_outcome(width);
      // A response still due at the W1C leaves b_cycle at the previous job
      if (b_cycle < write_done_cycle - 200) outcome = 3;
      distances[$] = int'(write_done_cycle - b_cycle);
      outcomes.push_back(outcome);
      widths.push_back(width);
      if (outcome == 3) csw_log::error($sformatf("irq edges %p after a W1C", irq_edges));
      if (value[3] != (outcome != 2)) begin
        csw_log::error($sformatf("ERROR %h after a W1C whose irq showed outcome %0d", value, outcome));
      end
      env.pop_record();
    end
    meet = meeting_distance(distances, outcomes, widths);
    foreach (outcomes[i]) begin
      if (distances[i] == meet) met++;
      if (outcomes[i] == 2 && distances[i] <= meet) begin
        csw_log::error($sformatf("W1C %0d cycles after the response, in or before the retirement, cleared the bit",
                                 distances[i]));
      end
      if (outcomes[i] == 0 && distances[i] != meet) begin
        csw_log::error($sformatf("bit held through a W1C %0d cycles after the response, meeting at %0d",
                                 distances[i], meet));
      end
    end
    $display("CSW_INFO W1C race: meeting distance %0d, met %0d of %0d tries", meet, met,
             outcomes.size());
    if (met == 0) csw_log::error("no W1C landed in the retirement cycle");
    env.registers.write_okay(REG_IRQ_ENABLE, 0);
    env.irq_enable = 0;
    env.registers.write_okay(REG_ERROR, 32'h1F);
    env.scoreboard.error_base = env.scoreboard.retired;
  endtask

  // DONE_POP around the retirement of the job behind the visible record
  task automatic test_race_pop();
    int distances[$];
    int outcomes[$];
    int widths[$];
    int meet;
    int met = 0;
    bit [31:0] status;
    bit [31:0] record;
    env.axi.set_random(1);
    env.axi.aw_ready_percent = 100;
    env.axi.w_ready_percent = 100;
    env.axi.write_latency_min = 20;
    env.axi.write_latency_max = 20;
    env.registers.write_okay(REG_IRQ_ENABLE, 1);
    env.irq_enable = 1;
    env.push(small_job(0));
    wait_record(2000);
    env.registers.read_okay(REG_DONE_HEAD, record);
    env.scoreboard.check_record(record);
    for (int attempt = 0; attempt < 120; attempt++) begin
      csw_job job = small_job(0);
      longint last_seen = wlast_cycle;
      int width;
      int outcome;
      env.push(job);
      wait_write_last(last_seen);
      repeat ($urandom_range(12, 30)) @(posedge clk);
      irq_edges.delete();
      env.registers.write_okay(REG_DONE_POP, 1);
      repeat (60) @(posedge clk);
      env.read_status(status);
      outcome = irq_outcome(width);
      if (b_cycle < write_done_cycle - 200) outcome = 3;
      distances.push_back(int'(write_done_cycle - b_cycle));
      outcomes.push_back(outcome);
      widths.push_back(width);
      if (outcome == 2 || outcome == 3) csw_log::error($sformatf("irq edges %p after a pop", irq_edges));
      if (status[20:16] != 1) begin
        csw_log::error($sformatf("STATUS %h after a pop %0d cycles after the response, expected one record",
                                 status, distances[$]));
      end
      env.registers.read_okay(REG_DONE_HEAD, record);
      env.scoreboard.check_record(record);
    end
    env.registers.write_okay(REG_DONE_POP, 1);
    meet = meeting_distance(distances, outcomes, widths);
    foreach (outcomes[i]) begin
      if (distances[i] == meet) met++;
      if (outcomes[i] == 0 && distances[i] < meet) begin
        csw_log::error($sformatf("no irq pulse for a pop %0d cycles after the response, meeting at %0d",
                                 distances[i], meet));
      end
    end
    $display("CSW_INFO pop race: meeting distance %0d, met %0d of %0d tries", meet, met,
             outcomes.size());
    if (met == 0) csw_log::error("no pop landed in the retirement cycle");
    env.registers.write_okay(REG_IRQ_ENABLE, 0);
    env.irq_enable = 0;
  endtask

  // A push near the first dispatch after reset, behind one queued descriptor
  // or a full queue. Dispatch waits for INIT_DONE, so the push can be placed
  // to the cycle. The empty head job retires at once and marks the dispatch
  // on irq.
  task automatic test_race_push();
    int distances[$];
    int fulls[$];
    int dropped[$];
    int reference = -1;
    int last_dropped = -1000;
    int first_kept = 1000;
    int met = 0;
    for (int attempt = 0; attempt < 90; attempt++) begin
      bit full;
      int offset;
      int queued;
      longint release_cycle;
      longint target;
      csw_job race_job = small_job(0);
      csw_job empty;
      bit [31:0] status;
      bit [31:0] error_bits;
      bit [1:0] response;
      int polls = 0;
      int distance;
      full = attempt % 2;
      offset = -40 + (attempt / 2) % 44;
      queued = full ? 16 : 1;
      reset_offered(4);
      release_cycle = cycles + 1;
      env.registers.random_order = 0;
      env.registers.write(REG_IRQ_ENABLE, 1, 4'hF, response, 1);
      env.irq_enable = 1;
      irq_edges.delete();

      // Empty descriptors ahead, with the race job staged except for its size
      for (int address = 'h100; address <= 'h128; address += 4) begin
        if (address != 'h110) env.registers.write_okay(address, race_job.register_value(address));
      end
      for (int i = 0; i < queued; i++) begin
        empty = new();
        empty.tag = race_job.tag;
        empty.mode = race_job.mode;
        empty.width = 0;
        env.scoreboard.add_job(empty);
        env.registers.write_okay(REG_DESC_PUSH, 1);
      end
      env.registers.write_okay('h110, race_job.register_value('h110));
      env.scoreboard.add_job(race_job);
      if (attempt > 0) begin
        target = release_cycle + reference + offset - 2;
        while (longint'(cycles) < target) @(posedge clk);
        env.registers.write_okay(REG_DESC_PUSH, 1);
      end
      env.registers.random_order = 1;
      while (polls < 400) begin
        env.read_status(status);
        polls++;
        if (!status[1] && status[12:8] == 0 && status[20:16] >= queued) break;
      end
      if (irq_edges.size() == 0) begin
        csw_log::error("no irq after the first dispatch");
        continue;
      end
      if (attempt == 0) begin
        reference = int'(irq_edges[0] - release_cycle);
        $display("CSW_INFO first irq %0d cycles after reset", reference);
        continue;
      end
      distance = int'(write_done_cycle - irq_edges[0]);
      if (write_done_cycle - release_cycle < 200 && reference > 200) begin
        // The staging writes ran past the target cycle
        continue;
      end
      env.registers.read_okay(REG_ERROR, error_bits);
      distances.push_back(distance);
      fulls.push_back(full);
      dropped.push_back(error_bits[0]);
      if (!full && error_bits[0]) csw_log::error($sformatf("push %0d cycles from the first irq dropped behind one descriptor", distance));
      // Sixteen unpopped records hold every completion entry
      if (status[20:16] != ((queued + !error_bits[0] > 16) ? 16 : queued + !error_bits[0])) begin
        csw_log::error($sformatf("%0d records for %0d queued and a push that was %s", status[20:16],
                                 queued, error_bits[0] ? "dropped" : "kept"));
      end
      if (full && error_bits[0] && distance > last_dropped) last_dropped = distance;
      if (full && !error_bits[0] && distance < first_kept) first_kept = distance;
      for (int i = 0; i < status[20:16]; i++) env.pop_record();
      if (queued + !error_bits[0] > 16) begin
        wait_record(2000);
        env.pop_record();
      end
    end
    foreach (distances[i]) if (!fulls[i] && distances[i] == last_dropped) met++;
    $display("CSW_INFO full queue: pushes dropped up to %0d cycles from the first irq, kept from %0d",
             last_dropped, first_kept);
    $display("CSW_INFO %0d pushes behind one descriptor in the dispatch cycle", met);
    if (last_dropped >= first_kept) csw_log::error("full-queue pushes dropped after one was kept");
    if (last_dropped + 1 != first_kept) csw_log::error("the dispatch cycle was not found by the full-queue pushes");
    if (met == 0) csw_log::error("no push met a dispatch");
    // The last try's error bits are those of its records
    env.scoreboard.forget_all();
    reset_offered(4);
    after_reset();
  endtask

  initial begin
    static bit small_build = SMALL;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hist-random";
    if (test_name == "spectral-random" || test_name == "hot-bin") max_cycles = 12000000;
    if (test_name == "hist-wide-rows") max_cycles = 12000000;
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
      "one-job": env.test_hist_random(1);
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
      "hist-wide-rows": env.test_hist_wide_rows();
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
      "measure-direct": env.test_measure_direct();
      "model-spectral": env.test_model_spectral();
      "reset": test_reset();
      "reset-reads": test_reset_reads();
      "reset-replay": test_reset_replay();
      "reset-flush": test_reset_flush();
      "reset-readout": test_reset_readout();
      "reset-init": test_reset_init();
      "race-w1c": test_race_w1c();
      "race-pop": test_race_pop();
      "race-push": test_race_push();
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
