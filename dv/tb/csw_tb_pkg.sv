package csw_tb_pkg;
  import csw_model_pkg::*;
  import csw_register_pkg::*;

  // REGISTER OFFSETS
  localparam int REG_ID = 'h000;
  localparam int REG_VERSION = 'h004;
  localparam int REG_CAPS0 = 'h008;
  localparam int REG_CAPS1 = 'h00C;
  localparam int REG_IRQ_ENABLE = 'h010;
  localparam int REG_STATUS = 'h014;
  localparam int REG_ERROR = 'h018;
  localparam int REG_SWEEP_PERIOD = 'h01C;
  localparam int REG_DESC_PUSH = 'h180;
  localparam int REG_DONE_HEAD = 'h200;
  localparam int REG_DONE_POP = 'h204;

  // COVERAGE SEEN AT THE PORTS
  class csw_coverage;
    covergroup job_cg with function sample (
        bit mode, bit [1:0] format, bit private_path, bit config_error, bit read_error,
        bit write_error, int offset, int tiles);
      mode_cp: coverpoint mode;
      format_cp: coverpoint format;
      path_cp: coverpoint private_path;
      config_cp: coverpoint config_error;
      read_error_cp: coverpoint read_error;
      write_error_cp: coverpoint write_error;
      offset_cp: coverpoint offset {bins offsets[] = {[0 : 31]};}
      tiles_cp: coverpoint tiles {
        bins one = {1};
        bins several = {[2 : 16]};
        bins many = {[17 : 4096]};
      }
      mode_path_cross: cross mode_cp, path_cp;
      format_mode_cross: cross format_cp, mode_cp;
    endgroup

    covergroup burst_cg with function sample (bit write, int beats, bit partial_strobe);
      write_cp: coverpoint write;
      beats_cp: coverpoint beats {
        bins single = {1};
        bins short_burst = {[2 : 7]};
        bins eight = {8};
        bins long_burst = {[9 : 32]};
      }
      partial_cp: coverpoint partial_strobe;
      write_beats_cross: cross write_cp, beats_cp;
    endgroup

    covergroup queue_cg with function sample (int queued, bit overflow);
      queued_cp: coverpoint queued {
        bins empty = {0};
        bins some = {[1 : 15]};
        bins full = {16};
      }
      overflow_cp: coverpoint overflow;
    endgroup

    function new();
      job_cg = new();
      burst_cg = new();
      queue_cg = new();
    endfunction
  endclass

  // SCOREBOARD
  class csw_scoreboard;
    csw_model model;
    csw_memory memory;
    csw_job jobs[$];
    csw_burst_t expected_reads[$];
    csw_burst_t expected_writes[$];
    int write_bursts_total[int];
    int write_bursts_answered[int];
    int retired = 0;
    int error_base = 0;
    bit check_spectra = 1;
    real worst_margin = 1.0e30;
    csw_coverage coverage = new();

    // Spectral references from the case files, per job and pair
    real reference_real[int][MAX_PAIRS];
    real reference_imaginary[int][MAX_PAIRS];

    function new(csw_model model, csw_memory memory);
      this.model = model;
      this.memory = memory;
    endfunction

    function void add_job(csw_job job);
      csw_burst_t writes[$];
      job.index = jobs.size();
      jobs.push_back(job);
      model.read_bursts(job, expected_reads);
      model.write_bursts(job, writes);
      write_bursts_total[job.index] = writes.size();
      write_bursts_answered[job.index] = 0;
      foreach (writes[i]) expected_writes.push_back(writes[i]);
    endfunction

    function void forget_all();
      expected_reads.delete();
      expected_writes.delete();
      retired = jobs.size();
      error_base = jobs.size();
    endfunction

    function int match_read(longint unsigned address, int beats);
      while (expected_reads.size() > 0) begin
        csw_burst_t head = expected_reads[0];
        if (head.address == address && head.beats == beats) begin
          void'(expected_reads.pop_front());
          return head.job;
        end
        if (jobs[head.job].read_error_beat >= 0) begin
          void'(expected_reads.pop_front());
          continue;
        end
        csw_log::error($sformatf("read burst %h len %0d, expected %h len %0d (job %0d)", address,
                                 beats, head.address, head.beats, head.job));
        void'(expected_reads.pop_front());
        return head.job;
      end
      csw_log::error($sformatf("unexpected read burst %h len %0d", address, beats));
      return -1;
    endfunction

    function bit match_write(longint unsigned address, int beats, output csw_burst_t burst);
      if (expected_writes.size() == 0) begin
        csw_log::error($sformatf("unexpected write burst %h len %0d", address, beats));
        return 0;
      end
      burst = expected_writes.pop_front();
      if (burst.address != address || burst.beats != beats) begin
        csw_log::error($sformatf("write burst %h len %0d, expected %h len %0d (job %0d)", address,
                                 beats, burst.address, burst.beats, burst.job));
      end
      return 1;
    endfunction

    function void check_record(bit [31:0] record);
      csw_job job;
      bit [31:0] expected;
      if (retired >= jobs.size()) begin
        csw_log::error($sformatf("record %h with no job outstanding", record));
        return;
      end
      job = jobs[retired];
      retired++;
      expected = model.expected_record(job);
      if (record != expected) begin
        csw_log::error($sformatf("record %h, expected %h for %s", record, expected,
                                 job.describe()));
      end
      if (write_bursts_answered[job.index] != write_bursts_total[job.index]) begin
        csw_log::error($sformatf("record of job %0d before its last write response (%0d of %0d)",
                                 job.index, write_bursts_answered[job.index],
                                 write_bursts_total[job.index]));
      end
      check_words(job);
      coverage.job_cg.sample(job.mode, job.format, record[RECORD_PRIVATE],
                             record[RECORD_CONFIG_ERROR], record[RECORD_READ_ERROR],
                             record[RECORD_WRITE_ERROR], int'(job.source % model.bus_bytes),
                             job.tiles_x * job.tiles_y);
    endfunction

    function void check_words(csw_job job);
      longint expected[$];
      int mismatches = 0;
      longint total = 0;
      model.predict(job, memory, expected);
      foreach (expected[i]) begin
        longint unsigned address = job.destination + 8 * i;
        longint actual = memory.read_word(address);
        total += actual;
        if (!memory.word_written(address)) begin
          if (mismatches < 4) csw_log::error($sformatf("job %0d word %0d not written", job.index, i));
          mismatches++;
        end else if (actual != expected[i]) begin
          if (mismatches < 4) begin
            csw_log::error($sformatf("job %0d word %0d is %0d, expected %0d (%s)", job.index, i,
                                     actual, expected[i], job.describe()));
          end
          mismatches++;
        end
      end
      if (mismatches > 0) csw_log::error($sformatf("job %0d: %0d words differ", job.index, mismatches));

      if (job.mode == 0 && expected.size() > 0 && job.read_error_beat < 0) begin
        if (total != longint'(job.width) * job.height) begin
          csw_log::error($sformatf("job %0d bins sum to %0d, not %0d pixels", job.index, total,
                                   longint'(job.width) * job.height));
        end
      end

      if (job.mode == 1 && expected.size() > 0 && reference_real.exists(job.index)) begin
        check_spectrum_bound(job);
      end
    endfunction

    // Each output within 2^-17 * sum |Y(p)| + 1/16 of the double-precision DFT
    function void check_spectrum_bound(csw_job job);
      int half = job.width / 2;
      int pairs = job.pairs_m1 + 1;
      for (int j = 0; j < pairs; j++) begin
        real magnitude_sum = 0.0;
        real bound;
        real seen_real;
        real seen_imaginary;
        real error_real;
        real error_imaginary;
        for (int p = 0; p < half; p++) begin
          longint bin = memory.read_word(job.destination + 8 * (j * half + p));
          magnitude_sum += (bin < 0) ? -bin : bin;
        end
        bound = magnitude_sum / 131072.0 + 1.0 / 16.0;
        seen_real = real'(longint'(memory.read_word(job.destination + 8 * (pairs * half + 2 * j)))) / 16.0;
        seen_imaginary =
            real'(longint'(memory.read_word(job.destination + 8 * (pairs * half + 2 * j + 1)))) / 16.0;
        error_real = seen_real - reference_real[job.index][j];
        error_imaginary = seen_imaginary - reference_imaginary[job.index][j];
        if (error_real < 0) error_real = -error_real;
        if (error_imaginary < 0) error_imaginary = -error_imaginary;
        if (bound - error_real < worst_margin) worst_margin = bound - error_real;
        if (bound - error_imaginary < worst_margin) worst_margin = bound - error_imaginary;
        if (error_real > bound || error_imaginary > bound) begin
          csw_log::error($sformatf(
                         "job %0d N %0d pair (%0d,%0d): output (%f, %f), DFT (%f, %f), bound %f",
                         job.index, job.width, job.k1[j], job.k2[j], seen_real, seen_imaginary,
                         reference_real[job.index][j], reference_imaginary[job.index][j], bound));
        end
      end
    endfunction

    function void check_all_traffic_seen();
      foreach (expected_reads[i]) begin
        if (jobs[expected_reads[i].job].read_error_beat < 0) begin
          csw_log::error($sformatf("read burst %h of job %0d never issued", expected_reads[i].address,
                                   expected_reads[i].job));
          break;
        end
      end
      if (expected_writes.size() > 0) begin
        csw_log::error($sformatf("write burst %h of job %0d never issued", expected_writes[0].address,
                                 expected_writes[0].job));
      end
    endfunction

    function bit [4:0] expected_error_bits();
      bit [31:0] all = 0;
      for (int i = error_base; i < retired; i++) all |= model.expected_record(jobs[i]);
      return all[RECORD_BIN_OVERFLOW:RECORD_CONFIG_ERROR] << 1;
    endfunction
  endclass

  // AXI4 MEMORY SLAVE
  typedef struct {
    longint unsigned address;
    int beats;
    int job;
    longint ready_cycle;
  } csw_read_burst_t;

  typedef struct {
    csw_burst_t burst;
    int job_burst;
  } csw_write_burst_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strobe;
    bit last;
  } csw_write_beat_t;

  typedef struct {
    bit [1:0] response;
    int job;
    longint ready_cycle;
  } csw_response_t;

  class csw_axi_memory;
    virtual csw_axi_if vif;
    csw_memory memory;
    csw_scoreboard scoreboard;
    int bus_bytes;

    // Knobs
    int read_latency_min = 120;
    int read_latency_max = 120;
    int read_gap_percent = 0;
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int write_latency_min = 120;
    int write_latency_max = 120;
    int read_outstanding_limit = 64;

    // State
    longint cycle = 0;
    csw_read_burst_t pending_reads[$];
    bit r_active = 0;
    csw_read_burst_t r_burst;
    int r_beat = 0;
    bit r_valid = 0;
    int job_beats_served[int];
    bit job_read_failed[int];
    bit r_failed = 0;
    bit ar_waiting = 0;
    longint ar_issue_cycle = 0;
    longint read_failure_cycle = 0;
    csw_write_burst_t pending_writes[$];
    csw_write_beat_t write_beats[$];
    int w_beat = 0;
    int job_bursts_seen[int];
    csw_response_t responses[$];
    bit b_valid = 0;
    int aw_handshakes = 0;
    int w_bursts_done = 0;
    int w_side_beat = 0;
    int w_side_bursts = 0;
    bit was_in_reset = 0;

    // Measurement
    longint first_beat_cycle = -1;
    longint last_beat_cycle = -1;
    longint beats_accepted = 0;
    longint irq_rise_cycle = -1;
    longint reset_release_cycle = 0;
    bit irq_last = 0;
    int irq_rises = 0;
    int irq_falls = 0;

    function new(virtual csw_axi_if vif, csw_memory memory, csw_scoreboard scoreboard,
                 int bus_bytes);
      this.vif = vif;
      this.memory = memory;
      this.scoreboard = scoreboard;
      this.bus_bytes = bus_bytes;
    endfunction

    function void set_random(bit enable);
      if (enable) begin
        read_latency_min = 4;
        read_latency_max = 150;
        read_gap_percent = 25;
        ar_ready_percent = 60;
        aw_ready_percent = 50;
        w_ready_percent = 60;
        write_latency_min = 1;
        write_latency_max = 60;
      end else begin
        read_latency_min = 120;
        read_latency_max = 120;
        read_gap_percent = 0;
        ar_ready_percent = 100;
        aw_ready_percent = 100;
        w_ready_percent = 100;
        write_latency_min = 120;
        write_latency_max = 120;
      end
    endfunction

    function void clear_measurement();
      first_beat_cycle = -1;
      last_beat_cycle = -1;
      beats_accepted = 0;
      irq_rise_cycle = -1;
    endfunction

    function void drop_all();
      pending_reads.delete();
      r_active = 0;
      r_valid = 0;
      pending_writes.delete();
      write_beats.delete();
      w_beat = 0;
      responses.delete();
      b_valid = 0;
      aw_handshakes = 0;
      w_bursts_done = 0;
      w_side_beat = 0;
      w_side_bursts = 0;
    endfunction

    function bit chance(int percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    function void check_address_fields(string channel, bit [3:0] id, bit [39:0] address,
                                       bit [7:0] length, bit [2:0] size, bit [1:0] burst,
                                       bit lock, bit [3:0] cache, bit [2:0] prot,
                                       bit [3:0] qos);
      int size_expected = $clog2(bus_bytes);
      longint unsigned last_byte = address + (length + 1) * bus_bytes - 1;
      if (id != 0 || size != size_expected || burst != 2'b01 || lock != 0 || cache != 4'b0011 ||
          prot != 0 || qos != 0) begin
        csw_log::error($sformatf("%s %h fields id %0d size %0d burst %0d lock %0d cache %b prot %0d qos %0d",
                                 channel, address, id, size, burst, lock, cache, prot, qos));
      end
      if (address % bus_bytes != 0) csw_log::error($sformatf("%s %h not bus aligned", channel, address));
      if (address / BURST_BOUNDARY != last_byte / BURST_BOUNDARY) begin
        csw_log::error($sformatf("%s %h len %0d crosses a 256-byte boundary", channel, address,
                                 length + 1));
      end
    endfunction

    function bit [255:0] beat_data(longint unsigned address);
      bit [255:0] data = 0;
      for (int i = 0; i < bus_bytes; i++) data[8*i+:8] = memory.read_byte(address + i);
      return data;
    endfunction

    task run();
      forever begin
        bit reset_now;
        bit ar_fire;
        bit r_fire;
        bit aw_fire;
        bit w_fire;
        bit b_fire;
        bit irq_now;
        bit [39:0] ar_address;
        bit [7:0] ar_length;
        bit [39:0] aw_address;
        bit [7:0] aw_length;
        csw_write_beat_t beat;

        @(negedge vif.clk);
        reset_now = !vif.rst_n;
        ar_fire = vif.arvalid && vif.arready;
        r_fire = vif.rvalid && vif.rready;
        aw_fire = vif.awvalid && vif.awready;
        w_fire = vif.wvalid && vif.wready;
        b_fire = vif.bvalid && vif.bready;
        irq_now = vif.irq;
        ar_address = vif.araddr;
        ar_length = vif.arlen;
        aw_address = vif.awaddr;
        aw_length = vif.awlen;
        beat.data = vif.wdata;
        beat.strobe = vif.wstrb;
        beat.last = vif.wlast;

        if (reset_now && was_in_reset) begin
          if (vif.arvalid !== 0 || vif.rready !== 0 || vif.awvalid !== 0 || vif.wvalid !== 0 ||
              vif.bready !== 0) begin
            csw_log::error("memory master valid or ready high in reset");
          end
        end
        if (!reset_now && vif.arvalid && !ar_waiting) begin
          ar_waiting = 1;
          ar_issue_cycle = cycle;
        end
        if (!reset_now) begin
          if (vif.wvalid && w_side_beat == 0 && w_side_bursts + 1 > aw_handshakes + vif.awvalid) begin
            csw_log::error("write data ahead of its burst address");
          end
          if (irq_now && !irq_last) begin
            irq_rise_cycle = cycle;
            irq_rises++;
          end
          if (!irq_now && irq_last) irq_falls++;
        end
        irq_last = irq_now;
        was_in_reset = reset_now;

        @(posedge vif.clk);
        cycle++;

        if (reset_now) begin
          drop_all();
          ar_waiting = 0;
          reset_release_cycle = cycle + 1;
          vif.arready <= 0;
          vif.rvalid <= 0;
          vif.rlast <= 0;
          vif.awready <= 0;
          vif.wready <= 0;
          vif.bvalid <= 0;
          continue;
        end

        // READ ADDRESS
        if (ar_fire) begin
          csw_read_burst_t burst;
          longint issued = ar_issue_cycle;
          ar_waiting = 0;
          check_address_fields("read", vif.arid, ar_address, ar_length, vif.arsize, vif.arburst,
                               vif.arlock, vif.arcache, vif.arprot, vif.arqos);
          burst.address = ar_address;
          burst.beats = ar_length + 1;
          burst.job = scoreboard.match_read(ar_address, ar_length + 1);
          burst.ready_cycle = cycle + $urandom_range(read_latency_min, read_latency_max);
          scoreboard.coverage.burst_cg.sample(0, burst.beats, 0);
          if (pending_reads.size() + r_active >= 32) begin
            csw_log::error("more than 32 read bursts outstanding");
          end
          foreach (pending_reads[i]) begin
            if (pending_reads[i].job != burst.job && pending_reads[i].job >= 0 &&
                job_read_failed.exists(pending_reads[i].job) && issued > read_failure_cycle) begin
              csw_log::error($sformatf("job %0d read %h issued %0d cycles after job %0d's read error, before its beats arrived",
                                       burst.job, ar_address, issued - read_failure_cycle, pending_reads[i].job));
            end
          end
          if (r_active && r_burst.job != burst.job && r_burst.job >= 0 &&
              job_read_failed.exists(r_burst.job) && issued > read_failure_cycle) begin
            csw_log::error($sformatf("job %0d read %h issued %0d cycles after job %0d's read error, before its beats arrived",
                                     burst.job, ar_address, issued - read_failure_cycle, r_burst.job));
          end
          pending_reads.push_back(burst);
        end

        // READ DATA
        // A failed job counts from the cycle its error beat is accepted
        if (r_fire) begin
          if (r_failed && r_burst.job >= 0 && !job_read_failed.exists(r_burst.job)) begin
            job_read_failed[r_burst.job] = 1;
            read_failure_cycle = cycle;
          end
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          beats_accepted++;
          r_valid = 0;
          r_beat++;
          if (r_beat == r_burst.beats) r_active = 0;
        end

        // WRITE ADDRESS
        if (aw_fire) begin
          csw_write_burst_t burst;
          check_address_fields("write", vif.awid, aw_address, aw_length, vif.awsize, vif.awburst,
                               vif.awlock, vif.awcache, vif.awprot, vif.awqos);
          aw_handshakes++;
          if (scoreboard.match_write(aw_address, aw_length + 1, burst.burst)) begin
            if (!job_bursts_seen.exists(burst.burst.job)) job_bursts_seen[burst.burst.job] = 0;
            burst.job_burst = job_bursts_seen[burst.burst.job]++;
          end else begin
            burst.burst.address = aw_address;
            burst.burst.beats = aw_length + 1;
            burst.burst.job = -1;
            burst.burst.region_end = 0;
            burst.job_burst = 0;
          end
          pending_writes.push_back(burst);
        end

        // WRITE DATA
        if (w_fire) begin
          write_beats.push_back(beat);
          w_side_beat++;
          if (beat.last) begin
            w_side_beat = 0;
            w_side_bursts++;
          end
        end
        while (write_beats.size() > 0 && pending_writes.size() > 0) begin
          csw_write_beat_t next = write_beats.pop_front();
          csw_write_burst_t burst = pending_writes[0];
          longint unsigned address = burst.burst.address + w_beat * bus_bytes;
          bit last_expected = (w_beat == burst.burst.beats - 1);
          for (int i = 0; i < bus_bytes; i++) begin
            bit expected_strobe = (address + i) < burst.burst.region_end;
            if (next.strobe[i] != expected_strobe) begin
              csw_log::error($sformatf("write byte %h strobe %0d, expected %0d", address + i,
                                       next.strobe[i], expected_strobe));
            end
            if (next.strobe[i]) memory.write_byte(address + i, next.data[8*i+:8]);
          end
          if (next.last != last_expected) begin
            csw_log::error($sformatf("write beat %h wlast %0d, expected %0d", address, next.last,
                                     last_expected));
          end
          w_beat++;
          if (w_beat == burst.burst.beats) scoreboard.coverage.burst_cg.sample(1, burst.burst.beats, next.strobe[bus_bytes-1] == 0);
          if (w_beat == burst.burst.beats) begin
            csw_response_t response;
            response.job = burst.burst.job;
            response.response = RESP_OKAY;
            if (burst.burst.job >= 0 && scoreboard.jobs[burst.burst.job].write_error &&
                burst.job_burst == 0) begin
              response.response = RESP_SLVERR;
            end
            response.ready_cycle = cycle + $urandom_range(write_latency_min, write_latency_max);
            responses.push_back(response);
            void'(pending_writes.pop_front());
            w_beat = 0;
            w_bursts_done++;
          end
        end

        // WRITE RESPONSE
        if (b_fire) begin
          csw_response_t done = responses.pop_front();
          if (done.job >= 0) scoreboard.write_bursts_answered[done.job]++;
          b_valid = 0;
        end

        // DRIVE
        vif.arready <= chance(ar_ready_percent);
        vif.awready <= chance(aw_ready_percent);
        vif.wready <= chance(w_ready_percent);

        if (!r_valid) begin
          if (!r_active && pending_reads.size() > 0 && pending_reads[0].ready_cycle <= cycle) begin
            r_burst = pending_reads.pop_front();
            r_active = 1;
            r_beat = 0;
          end
          if (r_active && !chance(read_gap_percent)) begin
            longint unsigned address = r_burst.address + r_beat * bus_bytes;
            bit failed = 0;
            if (r_burst.job >= 0) begin
              int served;
              if (!job_beats_served.exists(r_burst.job)) job_beats_served[r_burst.job] = 0;
              served = job_beats_served[r_burst.job]++;
              if (scoreboard.jobs[r_burst.job].read_error_beat == served) failed = 1;
            end
            vif.rdata <= beat_data(address);
            vif.rresp <= failed ? RESP_SLVERR : RESP_OKAY;
            r_failed = failed;
            vif.rlast <= (r_beat == r_burst.beats - 1);
            vif.rid <= 0;
            r_valid = 1;
          end
        end
        vif.rvalid <= r_valid;

        if (!b_valid && responses.size() > 0 && responses[0].ready_cycle <= cycle) begin
          vif.bresp <= responses[0].response;
          vif.bid <= 0;
          b_valid = 1;
        end
        vif.bvalid <= b_valid;
      end
    endtask
  endclass

endpackage
