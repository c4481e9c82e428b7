package csw_axi_memory_pkg;
  import csw_register_pkg::*;

  localparam bit [1:0] AXI_OKAY = 2'b00;
  localparam bit [1:0] AXI_SLVERR = 2'b10;
  localparam bit [1:0] AXI_INCR = 2'b01;
  localparam int AXI_BUS_BYTES = 32;

  // SPARSE MEMORY
  class csw_sparse_memory;
    bit [255:0] beats[longint unsigned];
    longint unsigned address_mask = (64'd1 << 40) - 1;

    function longint unsigned index(longint unsigned address);
      return (address & address_mask) / AXI_BUS_BYTES;
    endfunction

    function bit [255:0] read_beat(longint unsigned address);
      longint unsigned key = index(address);
      if (beats.exists(key)) return beats[key];
      return '0;
    endfunction

    function void write_beat(longint unsigned address, bit [255:0] data, bit [31:0] strobe);
      longint unsigned key = index(address);
      bit [255:0] old = read_beat(address);
      for (int i = 0; i < AXI_BUS_BYTES; i++) if (strobe[i]) old[8*i+:8] = data[8*i+:8];
      beats[key] = old;
    endfunction

    function byte unsigned read8(longint unsigned address);
      bit [255:0] beat = read_beat(address);
      return beat[8*(address%AXI_BUS_BYTES)+:8];
    endfunction

    function void write8(longint unsigned address, byte unsigned value);
      longint unsigned key = index(address);
      bit [255:0] beat = read_beat(address);
      beat[8*(address%AXI_BUS_BYTES)+:8] = value;
      beats[key] = beat;
    endfunction

    function int unsigned read16(longint unsigned address);
      return {read8(address + 1), read8(address)};
    endfunction

    function int unsigned read32(longint unsigned address);
      return {read8(address + 3), read8(address + 2), read8(address + 1), read8(address)};
    endfunction

    function void write16(longint unsigned address, int unsigned value);
      write8(address, value[7:0]);
      write8(address + 1, value[15:8]);
    endfunction

    function void write32(longint unsigned address, int unsigned value);
      for (int i = 0; i < 4; i++) write8(address + i, value[8*i+:8]);
    endfunction

    function void fill_random(longint unsigned first, longint unsigned bytes);
      for (longint unsigned address = first - first % AXI_BUS_BYTES; address < first + bytes;
           address += AXI_BUS_BYTES) begin
        bit [255:0] data;
        for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom();
        beats[index(address)] = data;
      end
    endfunction

    function void clear();
      beats.delete();
    endfunction
  endclass

  // BURSTS AND OBSERVERS
  typedef struct {
    longint unsigned address;
    int beats;
    int index;  // order of acceptance on its channel, from 0
    longint cycle;  // clock edge of the address handshake
    int idle_cycles;  // cycles before the request with no read request and room below max_reads
  } csw_axi_burst_t;

  // A scoreboard extends this and registers with add_observer. Every call
  // happens at the clock edge of the handshake it reports.
  class csw_axi_observer;
    virtual function void read_burst(csw_axi_burst_t burst);
    endfunction
    virtual function void read_beat(csw_axi_burst_t burst, int beat, bit [1:0] response,
                                    longint cycle);
    endfunction
    virtual function void write_burst(csw_axi_burst_t burst);
    endfunction
    virtual function void write_beat(csw_axi_burst_t burst, int beat, bit [255:0] data,
                                     bit [31:0] strobe, longint cycle);
    endfunction
    virtual function void write_response(csw_axi_burst_t burst, bit [1:0] response,
                                         longint cycle);
    endfunction
  endclass

  typedef struct {
    longint unsigned address;
    int beat;
    int skip;  // matching bursts to let through first
  } csw_axi_failure_t;

  typedef struct {
    csw_axi_burst_t burst;
    longint ready_cycle;
    int fail_beat;
  } csw_axi_read_t;

  typedef struct {
    csw_axi_burst_t burst;
    int bytes;
    bit fail;
  } csw_axi_write_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strobe;
    bit last;
  } csw_axi_beat_t;

  typedef struct {
    csw_axi_burst_t burst;
    longint ready_cycle;
    bit fail;
  } csw_axi_response_t;

  // AXI4 MEMORY SLAVE
  class csw_axi_memory;
    virtual csw_axi_if vif;
    csw_sparse_memory memory;
    csw_axi_observer observers[$];
    string name = "memory";

    // Protocol expectations
    int boundary = 4096;
    int max_reads = 0;  // outstanding read bursts allowed, 0 for no limit
    int max_writes = 0;
    bit check_fields = 0;
    bit [3:0] expect_id = 0;
    bit [2:0] expect_size = 3'd5;
    bit [3:0] expect_cache = 4'b0011;
    bit [2:0] expect_prot = 0;
    bit [3:0] expect_qos = 0;
    bit aw_before_w = 1;  // awvalid no later than the first wvalid of its burst

    // Latency and backpressure
    int read_latency_min = 120;
    int read_latency_max = 120;
    int write_latency_min = 120;
    int write_latency_max = 120;
    int ar_ready_percent = 100;
    int r_gap_percent = 0;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int b_gap_percent = 0;

    // Error injection
    csw_axi_failure_t read_failures[$];
    csw_axi_failure_t write_failures[$];

    // State
    longint cycle = 0;
    csw_axi_read_t reads[$];
    bit r_active = 0;
    csw_axi_read_t r_burst;
    int r_beat = 0;
    bit r_valid = 0;
    bit [1:0] r_response;
    csw_axi_write_t writes[$];
    csw_axi_beat_t write_beats[$];
    int w_beat = 0;
    csw_axi_response_t responses[$];
    bit b_valid = 0;
    int aw_handshakes = 0;
    int w_bursts_started = 0;
    int w_side_beat = 0;
    bit was_in_reset = 0;

    // Payloads held from the cycle before
    bit ar_held = 0;
    bit aw_held = 0;
    bit w_held = 0;
    bit [68:0] ar_request;
    bit [68:0] aw_request;
    bit [288:0] w_request;

    // Counts
    longint read_bursts = 0;
    longint write_bursts = 0;
    longint read_beats = 0;
    longint write_beats_seen = 0;
    longint rready_stalls = 0;
    longint first_ar_cycle = -1;
    longint last_r_cycle = -1;
    int reads_outstanding = 0;
    int writes_outstanding = 0;
    int peak_reads = 0;
    int ar_idle = 0;
    longint outstanding_sum = 0;  // read bursts outstanding, summed over cycles

    function new(virtual csw_axi_if vif, csw_sparse_memory memory = null);
      this.vif = vif;
      if (memory == null) this.memory = new();
      else this.memory = memory;
    endfunction

    function void add_observer(csw_axi_observer observer);
      observers.push_back(observer);
    endfunction

    function void set_fixed_latency(int read_cycles, int write_cycles);
      read_latency_min  = read_cycles;
      read_latency_max  = read_cycles;
      write_latency_min = write_cycles;
      write_latency_max = write_cycles;
    endfunction

    function void set_ready(int ar_percent, int r_gap, int aw_percent, int w_percent, int b_gap);
      ar_ready_percent = ar_percent;
      r_gap_percent = r_gap;
      aw_ready_percent = aw_percent;
      w_ready_percent = w_percent;
      b_gap_percent = b_gap;
    endfunction

    // Beat is counted from 0 in the burst; skip lets that many bursts at the address pass first
    function void fail_read(longint unsigned address, int beat, int skip = 0);
      csw_axi_failure_t failure;
      failure.address = address;
      failure.beat = beat;
      failure.skip = skip;
      read_failures.push_back(failure);
    endfunction

    function void fail_write(longint unsigned address, int skip = 0);
      csw_axi_failure_t failure;
      failure.address = address;
      failure.beat = 0;
      failure.skip = skip;
      write_failures.push_back(failure);
    endfunction

    function bit idle();
      return reads.size() == 0 && !r_active && writes.size() == 0 && write_beats.size() == 0 &&
          responses.size() == 0 && !b_valid;
    endfunction

    function void drop_all();
      reads.delete();
      r_active = 0;
      r_valid = 0;
      writes.delete();
      write_beats.delete();
      w_beat = 0;
      responses.delete();
      b_valid = 0;
      aw_handshakes = 0;
      w_bursts_started = 0;
      w_side_beat = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
      read_failures.delete();
      write_failures.delete();
    endfunction

    function bit chance(int percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    function int take_failure(ref csw_axi_failure_t failures[$], longint unsigned address);
      foreach (failures[i]) begin
        if (failures[i].address == address) begin
          int beat = failures[i].beat;
          if (failures[i].skip > 0) begin
            failures[i].skip--;
            return -1;
          end
          failures.delete(i);
          return beat;
        end
      end
      return -1;
    endfunction

    function void check_request(string channel, bit [3:0] id, bit [39:0] address,
                                bit [7:0] length, bit [2:0] size, bit [1:0] burst, bit lock,
                                bit [3:0] cache, bit [2:0] prot, bit [3:0] qos);
      longint unsigned bytes = longint'(1) << size;
      longint unsigned last_byte = longint'(address) + (longint'(length) + 1) * bytes - 1;
      if (burst != AXI_INCR) begin
        csw_log::error($sformatf("%s %s %h burst type %0d, not INCR", name, channel, address, burst));
      end
      if (bytes > AXI_BUS_BYTES) begin
        csw_log::error($sformatf("%s %s %h size %0d wider than the bus", name, channel, address,
                                 size));
      end
      if (address % bytes != 0) begin
        csw_log::error($sformatf("%s %s %h not aligned to its size", name, channel, address));
      end
      if (longint'(address) / boundary != last_byte / boundary) begin
        csw_log::error($sformatf("%s %s %h len %0d crosses a %0d-byte boundary", name, channel,
                                 address, length + 1, boundary));
      end
      if (check_fields && (id != expect_id || size != expect_size || lock != 0 ||
                           cache != expect_cache || prot != expect_prot || qos != expect_qos)) begin
        csw_log::error($sformatf("%s %s %h id %0d size %0d lock %0d cache %b prot %0d qos %0d",
                                 name, channel, address, id, size, lock, cache, prot, qos));
      end
    endfunction

    task run();
      forever begin
        bit reset_now;
        bit ar_fire;
        bit r_fire;
        bit aw_fire;
        bit w_fire;
        bit b_fire;
        bit [68:0] ar_now;
        bit [68:0] aw_now;
        csw_axi_beat_t beat;

        // SAMPLE BEFORE THE EDGE
        @(negedge vif.clk);
        reset_now = !vif.rst_n;
        ar_fire = vif.arvalid && vif.arready;
        r_fire = vif.rvalid && vif.rready;
        aw_fire = vif.awvalid && vif.awready;
        w_fire = vif.wvalid && vif.wready;
        b_fire = vif.bvalid && vif.bready;
        ar_now = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock,
                  vif.arcache, vif.arprot, vif.arqos};
        aw_now = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock,
                  vif.awcache, vif.awprot, vif.awqos};
        beat.data = vif.wdata;
        beat.strobe = vif.wstrb;
        beat.last = vif.wlast;

        if (reset_now && was_in_reset) begin
          if (vif.arvalid !== 0 || vif.rready !== 0 || vif.awvalid !== 0 || vif.wvalid !== 0 ||
              vif.bready !== 0) begin
            csw_log::error($sformatf("%s master valid or ready high in reset", name));
          end
        end
        if (reset_now) begin
          ar_held = 0;
          aw_held = 0;
          w_held  = 0;
        end else begin
          if (ar_held && (!vif.arvalid || ar_now != ar_request)) begin
            csw_log::error($sformatf("%s read request changed before arready", name));
          end
          if (aw_held && (!vif.awvalid || aw_now != aw_request)) begin
            csw_log::error($sformatf("%s write request changed before awready", name));
          end
          if (w_held && (!vif.wvalid || {vif.wlast, vif.wstrb, vif.wdata} != w_request)) begin
            csw_log::error($sformatf("%s write beat changed before wready", name));
          end
          ar_held = vif.arvalid && !vif.arready;
          aw_held = vif.awvalid && !vif.awready;
          w_held = vif.wvalid && !vif.wready;
          ar_request = ar_now;
          aw_request = aw_now;
          w_request = {vif.wlast, vif.wstrb, vif.wdata};
          if (vif.rvalid && !vif.rready) rready_stalls++;
          if (!vif.arvalid && (max_reads == 0 || reads_outstanding < max_reads)) ar_idle++;
          if (aw_before_w && vif.wvalid && w_side_beat == 0 &&
              w_bursts_started + 1 > aw_handshakes + vif.awvalid) begin
            csw_log::error($sformatf("%s write data ahead of its burst address", name));
          end
        end
        was_in_reset = reset_now;

        @(posedge vif.clk);
        cycle++;
        outstanding_sum += reads_outstanding;

        if (reset_now) begin
          drop_all();
          vif.arready <= 0;
          vif.rvalid  <= 0;
          vif.rlast   <= 0;
          vif.awready <= 0;
          vif.wready  <= 0;
          vif.bvalid  <= 0;
          continue;
        end

        // READ ADDRESS
        if (ar_fire) begin
          csw_axi_read_t read;
          check_request("read", ar_now[68:65], ar_now[64:25], ar_now[24:17], ar_now[16:14],
                        ar_now[13:12], ar_now[11], ar_now[10:7], ar_now[6:4], ar_now[3:0]);
          read.burst.address = ar_now[64:25];
          read.burst.beats = int'(ar_now[24:17]) + 1;
          read.burst.index = int'(read_bursts);
          read.burst.cycle = cycle;
          read.burst.idle_cycles = ar_idle;
          ar_idle = 0;
          read.ready_cycle = cycle + $urandom_range(read_latency_min, read_latency_max);
          read.fail_beat = take_failure(read_failures, read.burst.address);
          if (first_ar_cycle < 0) first_ar_cycle = cycle;
          read_bursts++;
          reads_outstanding++;
          if (reads_outstanding > peak_reads) peak_reads = reads_outstanding;
          if (max_reads > 0 && reads_outstanding > max_reads) begin
            csw_log::error($sformatf("%s %0d read bursts outstanding", name, reads_outstanding));
          end
          reads.push_back(read);
          foreach (observers[i]) observers[i].read_burst(read.burst);
        end

        // READ DATA
        if (r_fire) begin
          foreach (observers[i]) observers[i].read_beat(r_burst.burst, r_beat, r_response, cycle);
          last_r_cycle = cycle;
          read_beats++;
          r_valid = 0;
          r_beat++;
          if (r_beat == r_burst.burst.beats) begin
            r_active = 0;
            reads_outstanding--;
          end
        end

        // WRITE ADDRESS
        if (aw_fire) begin
          csw_axi_write_t write;
          check_request("write", aw_now[68:65], aw_now[64:25], aw_now[24:17], aw_now[16:14],
                        aw_now[13:12], aw_now[11], aw_now[10:7], aw_now[6:4], aw_now[3:0]);
          write.burst.address = aw_now[64:25];
          write.burst.beats = int'(aw_now[24:17]) + 1;
          write.burst.index = int'(write_bursts);
          write.burst.cycle = cycle;
          write.burst.idle_cycles = 0;
          write.bytes = 1 << aw_now[16:14];
          write.fail = take_failure(write_failures, write.burst.address) >= 0;
          write_bursts++;
          aw_handshakes++;
          writes_outstanding++;
          if (max_writes > 0 && writes_outstanding > max_writes) begin
            csw_log::error($sformatf("%s %0d write bursts outstanding", name, writes_outstanding));
          end
          writes.push_back(write);
          foreach (observers[i]) observers[i].write_burst(write.burst);
        end

        // WRITE DATA
        if (w_fire) begin
          write_beats.push_back(beat);
          write_beats_seen++;
          if (w_side_beat == 0) w_bursts_started++;
          w_side_beat = beat.last ? 0 : w_side_beat + 1;
        end
        while (write_beats.size() > 0 && writes.size() > 0) begin
          csw_axi_beat_t next = write_beats.pop_front();
          csw_axi_write_t write = writes[0];
          longint unsigned address = write.burst.address + w_beat * AXI_BUS_BYTES;
          bit [31:0] lanes = '0;
          for (int i = 0; i < write.bytes; i++) lanes[(address+i)%AXI_BUS_BYTES] = 1;
          if ((next.strobe & ~lanes) != 0) begin
            csw_log::error($sformatf("%s write strobe %h outside the lanes of beat %0d at %h",
                                     name, next.strobe, w_beat, write.burst.address));
          end
          if (next.last != (w_beat == write.burst.beats - 1)) begin
            csw_log::error($sformatf("%s wlast %0d on beat %0d of a %0d-beat burst at %h", name,
                                     next.last, w_beat, write.burst.beats, write.burst.address));
          end
          memory.write_beat(address, next.data, next.strobe & lanes);
          foreach (observers[i]) begin
            observers[i].write_beat(write.burst, w_beat, next.data, next.strobe, cycle);
          end
          w_beat++;
          if (w_beat == write.burst.beats) begin
            csw_axi_response_t response;
            response.burst = write.burst;
            response.ready_cycle = cycle + $urandom_range(write_latency_min, write_latency_max);
            response.fail = write.fail;
            responses.push_back(response);
            void'(writes.pop_front());
            w_beat = 0;
          end
        end

        // WRITE RESPONSE
        if (b_fire) begin
          csw_axi_response_t done = responses.pop_front();
          foreach (observers[i]) begin
            observers[i].write_response(done.burst, done.fail ? AXI_SLVERR : AXI_OKAY, cycle);
          end
          writes_outstanding--;
          b_valid = 0;
        end

        // DRIVE FOR THE NEXT EDGE
        vif.arready <= chance(ar_ready_percent);
        vif.awready <= chance(aw_ready_percent);
        vif.wready  <= chance(w_ready_percent);

        if (!r_valid) begin
          if (!r_active && reads.size() > 0 && reads[0].ready_cycle <= cycle + 1) begin
            r_burst  = reads.pop_front();
            r_active = 1;
            r_beat   = 0;
          end
          if (r_active && !chance(r_gap_percent)) begin
            bit failed = (r_beat == r_burst.fail_beat);
            bit [255:0] data = memory.read_beat(r_burst.burst.address + r_beat * AXI_BUS_BYTES);
            if (failed) for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom();
            r_response = failed ? AXI_SLVERR : AXI_OKAY;
            vif.rdata <= data;
            vif.rresp <= r_response;
            vif.rlast <= (r_beat == r_burst.burst.beats - 1);
            vif.rid   <= expect_id;
            r_valid = 1;
          end
        end
        vif.rvalid <= r_valid;

        if (!b_valid && responses.size() > 0 && responses[0].ready_cycle <= cycle + 1 &&
            !chance(b_gap_percent)) begin
          vif.bresp <= responses[0].fail ? AXI_SLVERR : AXI_OKAY;
          vif.bid   <= expect_id;
          b_valid = 1;
        end
        vif.bvalid <= b_valid;
      end
    endtask
  endclass

endpackage
