package csw_tb_env_pkg;
  import csw_model_pkg::*;
  import csw_register_pkg::*;
  import csw_tb_pkg::*;

  // Completion of a direct job, see completion_bound
  localparam int COMPLETION_FIXED = 40;
  localparam int HELD_AFTER_FETCH = 18;  // index 5, private 8, conflict 5

  class csw_env;
    bit small_build;
    csw_model model;
    csw_memory memory;
    csw_scoreboard scoreboard;
    csw_register_driver registers;
    csw_axi_memory axi;
    virtual csw_axil_if axil_vif;
    string cases_dir = "dv/tests/cases";

    longint unsigned next_source = 64'h00_1000_0000;
    longint unsigned next_destination = 64'h80_0000_0000;
    int next_tag = 1;
    int outstanding_limit = 16;
    int stall_limit = 400000;
    int measure_failures = 0;
    bit [1:0] irq_enable = 0;

    function new(bit small_build, virtual csw_axil_if axil_vif, virtual csw_axi_if axi_vif);
      this.small_build = small_build;
      this.axil_vif = axil_vif;
      model = new(small_build);
      memory = new();
      scoreboard = new(model, memory);
      registers = new(axil_vif);
      axi = new(axi_vif, memory, scoreboard, model.bus_bytes);
    endfunction

    // ADDRESS ALLOCATION
    function longint unsigned allocate_source(longint unsigned bytes, int alignment, int offset);
      longint unsigned base = next_source;
      base = base - base % 256 + 256 + offset;
      next_source = base + bytes + 256 + $urandom_range(0, 3) * 256;
      return base;
    endfunction

    function longint unsigned allocate_destination(int words);
      longint unsigned base = next_destination;
      next_destination = base + 8 * words + 256 + $urandom_range(0, 7) * model.bus_bytes;
      next_destination -= next_destination % model.bus_bytes;
      return base;
    endfunction

    // Fill every beat of every row with random bytes
    function void fill_random(csw_job job);
      for (int row = 0; row < job.height; row++) begin
        longint unsigned first = model.row_address(job, row);
        longint unsigned last = first + job.width * job.pixel_bytes() - 1;
        first -= first % model.bus_bytes;
        last = last - last % model.bus_bytes + model.bus_bytes;
        for (longint unsigned address = first; address < last; address += 4) begin
          bit [31:0] value = $urandom();
          for (int i = 0; i < 4; i++) memory.write_byte(address + i, value[8*i+:8]);
        end
      end
    endfunction

    function void fill_flat(csw_job job, int value);
      fill_random(job);
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          longint unsigned address = model.row_address(job, row) + column * job.pixel_bytes();
          memory.write_byte(address, value[7:0]);
          if (job.pixel_bytes() == 2) memory.write_byte(address + 1, value[15:8]);
        end
      end
    endfunction

    // Source and destination for a job whose shape is set
    function void place(csw_job job, int offset);
      longint unsigned bytes;
      if (job.stride == 0) job.set_stride_from_pad();
      bytes = longint'(job.stride) * job.height + job.width * job.pixel_bytes() + 64;
      job.source = allocate_source(bytes, job.pixel_bytes(), offset);
      job.destination = allocate_destination(model.word_count(job) + 4);
      if (job.tag == 0) begin
        job.tag = next_tag[7:0];
        next_tag++;
      end
    endfunction

    function csw_job random_histogram();
      csw_job job = new();
      if (!job.randomize()) csw_log::error("descriptor randomize failed");
      job.limit_bins(model.shared_bins);
      job.tag = 0;
      job.set_stride_from_pad();
      place(job, $urandom_range(0, 63) & ~(job.pixel_bytes() - 1));
      fill_random(job);
      return job;
    endfunction

    function csw_job histogram(int format, int width, int height, int bin_count, int tiles_x,
                               int tiles_y, int tile_width, int tile_height, int shift,
                               int offset);
      csw_job job = new();
      job.mode = 0;
      job.format = format;
      job.width = width;
      job.height = height;
      job.value_bins = bin_count;
      job.tiles_x = tiles_x;
      job.tiles_y = tiles_y;
      job.tile_width = tile_width;
      job.tile_height = tile_height;
      job.shift = shift;
      job.offset = offset;
      job.stride_pad = 0;
      job.stride = 0;
      return job;
    endfunction

    // DESCRIPTOR PUSH
    task write_descriptor(csw_job job);
      int addresses[$] = '{'h100, 'h104, 'h108, 'h10C, 'h110, 'h114, 'h118, 'h11C, 'h120, 'h124,
                           'h128};
      foreach (addresses[i]) registers.write_okay(addresses[i], job.register_value(addresses[i]));
      if (job.mode == 1) begin
        for (int pair = 0; pair < MAX_PAIRS; pair++) begin
          registers.write_okay('h140 + 4 * pair, job.register_value('h140 + 4 * pair));
        end
      end
    endtask

    task push(csw_job job);
      write_descriptor(job);
      scoreboard.add_job(job);
      registers.write_okay(REG_DESC_PUSH, 1);
    endtask

    task read_status(output bit [31:0] status);
      registers.read_okay(REG_STATUS, status);
    endtask

    task pop_record();
      bit [31:0] record;
      registers.read_okay(REG_DONE_HEAD, record);
      if (!record[RECORD_VALID]) csw_log::error($sformatf("DONE_HEAD %h without VALID", record));
      scoreboard.check_record(record);
      registers.write_okay(REG_DONE_POP, 1);
    endtask

    // Push jobs while the queue has room, pop records as they retire
    task run_jobs(csw_job jobs[$]);
      int pushed = 0;
      int popped = 0;
      longint quiet_since = axi.cycle;
      while (popped < jobs.size()) begin
        bit [31:0] status;
        read_status(status);
        scoreboard.coverage.queue_cg.sample(status[12:8], 0);
        if (irq_enable == 0 && status[24]) csw_log::error($sformatf("STATUS.IRQ set with IRQ_ENABLE 0, STATUS %h", status));
        if (status[20:16] > 0) begin
          for (int i = 0; i < status[20:16]; i++) begin
            pop_record();
            popped++;
          end
          quiet_since = axi.cycle;
          continue;
        end
        if (pushed < jobs.size() && pushed - popped < outstanding_limit && !status[2]) begin
          push(jobs[pushed]);
          pushed++;
          quiet_since = axi.cycle;
          continue;
        end
        if (axi.cycle - quiet_since > stall_limit) begin
          csw_log::error($sformatf("no record for %0d cycles, %0d of %0d jobs done, status %h",
                                   stall_limit, popped, jobs.size(), status));
          return;
        end
        repeat ($urandom_range(5, 40)) @(posedge axil_vif.clk);
      end
    endtask

    task check_idle();
      bit [31:0] status;
      bit [31:0] error_bits;
      bit [31:0] record;
      // INIT_DONE is due at most 300 cycles after reset
      read_status(status);
      while (!status[0] && axi.cycle - axi.reset_release_cycle < 300) begin
        repeat (10) @(posedge axil_vif.clk);
        read_status(status);
      end
      if (!status[0] || status[1] || status[12:8] != 0 || status[20:16] != 0) begin
        csw_log::error($sformatf("STATUS %h at the end, expected INIT_DONE alone", status));
      end
      registers.read_okay(REG_DONE_HEAD, record);
      if (record != 0) csw_log::error($sformatf("DONE_HEAD %h with no record waiting", record));
      scoreboard.check_all_traffic_seen();
      registers.read_okay(REG_ERROR, error_bits);
      if (error_bits[4:0] != scoreboard.expected_error_bits()) begin
        csw_log::error($sformatf("ERROR %h, expected %h", error_bits,
                                 scoreboard.expected_error_bits()));
      end
      registers.write_okay(REG_ERROR, 32'h1F);
      registers.read_okay(REG_ERROR, error_bits);
      if (error_bits != 0) csw_log::error($sformatf("ERROR %h after clearing", error_bits));
    endtask

    // TESTS
    task test_registers();
      bit [31:0] value;
      bit [1:0] response;
      registers.read_okay(REG_ID, value);
      if (value != 32'h4353_5748) csw_log::error($sformatf("ID %h", value));
      registers.read_okay(REG_VERSION, value);
      if (value != 32'h0001_0000) csw_log::error($sformatf("VERSION %h", value));
      registers.read_okay(REG_CAPS0, value);
      if (value != {8'd0, 8'(model.words_per_beat), 8'(model.banks), 8'(model.lanes)}) begin
        csw_log::error($sformatf("CAPS0 %h", value));
      end
      registers.read_okay(REG_CAPS1, value);
      if (value != {16'(model.priv_bins), 16'(model.shared_bins)}) begin
        csw_log::error($sformatf("CAPS1 %h", value));
      end

      registers.read('h030, value, response);
      if (response != RESP_SLVERR || value != 0) begin
        csw_log::error($sformatf("unmapped read answered %0d data %h", response, value));
      end
      registers.write('h034, 32'hFFFF_FFFF, 4'hF, response);
      if (response != RESP_SLVERR) csw_log::error($sformatf("unmapped write answered %0d", response));

      registers.write(REG_ID, 32'h0, 4'hF, response);
      registers.read_okay(REG_ID, value);
      if (response != RESP_OKAY || value != 32'h4353_5748) csw_log::error("ID changed by a write");

      registers.read_okay(REG_DESC_PUSH, value);
      if (value != 0) csw_log::error($sformatf("DESC_PUSH reads %h", value));

      // Byte strobes and reserved bits
      registers.write_okay('h10C, 32'hFFFF_FFFF);
      registers.read_okay('h10C, value);
      if (value != 32'h00FF_FFFF) csw_log::error($sformatf("DESC_STRIDE reads %h", value));
      registers.write('h10C, 32'h1234_5678, 4'b0010, response);
      registers.read_okay('h10C, value);
      if (value != 32'h00FF_56FF) csw_log::error($sformatf("DESC_STRIDE after strobe %h", value));
      registers.write_okay('h10C, 0);
      registers.write_okay(REG_SWEEP_PERIOD, 32'hFFFF_FFFF);
      registers.read_okay(REG_SWEEP_PERIOD, value);
      if (value != 32'h00FF_FFFF) csw_log::error($sformatf("SWEEP_PERIOD reads %h", value));
      registers.write_okay(REG_SWEEP_PERIOD, 0);

      // Address bits 1:0 are ignored
      registers.write('h122, 32'h0000_BEEF, 4'hF, response);
      registers.read('h121, value, response);
      if (value != 32'h0000_BEEF) csw_log::error($sformatf("DESC_OFFSET by byte address reads %h", value));
      registers.write_okay('h120, 0);

      // A read and a write at the same time
      for (int i = 0; i < 8; i++) begin
        bit [31:0] written = $urandom();
        bit [31:0] seen;
        bit [1:0] write_response;
        bit [1:0] read_response;
        registers.write_okay('h104, 32'h1234_0000 + i);
        fork
          registers.write('h104, written, 4'hF, write_response);
          begin
            repeat ($urandom_range(0, 3)) @(posedge axil_vif.clk);
            registers.read(REG_ID, seen, read_response);
          end
        join
        if (write_response != RESP_OKAY || read_response != RESP_OKAY || seen != 32'h4353_5748) begin
          csw_log::error($sformatf("concurrent access answered %0d/%0d, ID %h", write_response,
                                   read_response, seen));
        end
        registers.read_okay('h104, seen);
        if (seen != written) csw_log::error($sformatf("DESC_SRC_LO %h after concurrent write of %h", seen, written));
      end
      registers.write_okay('h104, 0);

      // Pop of an empty completion queue
      registers.write_okay(REG_DONE_POP, 1);
      check_idle();
    endtask

    task test_hist_random(int count);
      csw_job jobs[$];
      for (int i = 0; i < count; i++) jobs.push_back(random_histogram());
      run_jobs(jobs);
    endtask

    task test_hist_offsets();
      csw_job jobs[$];
      for (int format = 0; format < 4; format++) begin
        int pixel_bytes = (format == 0) ? 1 : 2;
        for (int offset = 0; offset < model.bus_bytes; offset += pixel_bytes) begin
          csw_job job = histogram(format, $urandom_range(1, 80), $urandom_range(1, 3),
                                  $urandom_range(16, model.priv_bins + 40), 1, 1, 1, 1,
                                  $urandom_range(0, 8), $urandom_range(0, 20));
          job.stride = pixel_bytes * (job.width + $urandom_range(0, 9));
          place(job, offset);
          fill_random(job);
          jobs.push_back(job);
        end
      end
      run_jobs(jobs);
    endtask

    task test_hist_tiles();
      csw_job jobs[$];
      int widths[6] = '{1, 2, 3, 15, 16, 17};
      foreach (widths[i]) begin
        for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
          int tiles_x = $urandom_range(1, 6);
          int tiles_y = $urandom_range(1, 4);
          int tile_height = $urandom_range(1, 3);
          int bin_count = $urandom_range(1, model.shared_bins / (tiles_x * tiles_y));
          int width = widths[i] * tiles_x + $urandom_range(0, 2 * widths[i] + 1);
          int height = tile_height * tiles_y + $urandom_range(0, 3);
          csw_job job;
          if (repeat_index == 2) width = widths[i] * (tiles_x - 1) + 1;
          if (bin_count > 64) bin_count = $urandom_range(1, 64);
          job = histogram($urandom_range(0, 3), width, height, bin_count, tiles_x, tiles_y,
                          widths[i], tile_height, $urandom_range(0, 6), $urandom_range(0, 10));
          place(job, 0);
          fill_random(job);
          jobs.push_back(job);
        end
      end
      run_jobs(jobs);
    endtask

    task test_hist_full_bins();
      csw_job jobs[$];
      csw_job job;
      int grid_bins = model.shared_bins / 16;
      job = histogram(2, 96, 16, model.shared_bins, 1, 1, 1, 1, 0, 0);
      place(job, 0);
      fill_random(job);
      jobs.push_back(job);
      job = histogram(0, 64, 8, model.shared_bins, 1, 1, 1, 1, 0, 0);
      place(job, 0);
      fill_random(job);
      jobs.push_back(job);
      job = histogram(0, 70, 18, grid_bins, 4, 4, 16, 4, 0, 0);
      place(job, 0);
      fill_random(job);
      jobs.push_back(job);
      job = histogram(2, 64, 16, grid_bins, 4, 4, 16, 4, 4, 0);
      place(job, 0);
      fill_random(job);
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    task test_hist_flat();
      csw_job jobs[$];
      int flat_value = 1234;
      csw_job job;
      job = histogram(2, 128, 32, model.priv_bins, 1, 1, 1, 1, 4, 0);
      place(job, 0);
      fill_flat(job, flat_value);
      jobs.push_back(job);
      job = histogram(2, 128, 32, model.shared_bins, 1, 1, 1, 1, 0, 0);
      place(job, 0);
      fill_flat(job, flat_value);
      jobs.push_back(job);
      job = histogram(0, 100, 20, 16, 2, 2, 50, 10, 4, 0);
      place(job, 0);
      fill_flat(job, 77);
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    task test_hist_private();
      csw_job jobs[$];
      for (int i = 0; i < 8; i++) begin
        csw_job job = histogram(i % 4, $urandom_range(16, 160), $urandom_range(1, 24),
                                model.priv_bins, 1, 1, 1, 1, (i % 4) * 2, 0);
        if (i == 7) job.value_bins = 1;
        place(job, $urandom_range(0, 7) * 2);
        fill_random(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    // Private jobs under frequent sweeps, some with one hot bin
    task test_hist_sweep();
      csw_job jobs[$];
      int periods[4] = '{16, 37, 100, 250};
      foreach (periods[p]) begin
        registers.write_okay(REG_SWEEP_PERIOD, periods[p]);
        jobs.delete();
        for (int i = 0; i < 4; i++) begin
          csw_job job = histogram(i % 4, $urandom_range(64, 200), $urandom_range(4, 24),
                                  model.priv_bins, 1, 1, 1, 1, (i % 4) * 2, 0);
          place(job, 0);
          if (i % 2 == 0) fill_random(job);
          else fill_flat(job, $urandom_range(0, 255) << ((i % 4) * 2));
          jobs.push_back(job);
        end
        run_jobs(jobs);
      end
      registers.write_okay(REG_SWEEP_PERIOD, 0);
    endtask

    // Same-bin updates spaced 1 to 12 beats apart, and a beat of distinct bins in one bank
    task test_hist_hazard();
      csw_job jobs[$];
      int lanes_per_beat = model.bus_bytes / 2;
      for (int spacing = 1; spacing <= 12; spacing++) begin
        for (int path = 0; path < 2; path++) begin
          csw_job job = histogram(3, lanes_per_beat * 24, 2,
                                  path ? model.priv_bins : model.shared_bins, 1, 1, 1, 1, 0, 0);
          int hot = $urandom_range(0, model.priv_bins - 1);
          place(job, 0);
          fill_random(job);
          for (int row = 0; row < job.height; row++) begin
            for (int column = 0; column < job.width; column++) begin
              longint unsigned address = model.row_address(job, row) + 2 * column;
              int beat = column / lanes_per_beat;
              int value = (beat % spacing == 0) ? hot : $urandom_range(0, job.value_bins - 1);
              memory.write_byte(address, value[7:0]);
              memory.write_byte(address + 1, value[15:8]);
            end
          end
          jobs.push_back(job);
        end
      end
      for (int i = 0; i < 6; i++) begin
        csw_job job = histogram(3, lanes_per_beat * 32, 3, model.shared_bins, 1, 1, 1, 1, 0, 0);
        int base = $urandom_range(0, model.banks - 1);
        place(job, 0);
        for (int row = 0; row < job.height; row++) begin
          for (int column = 0; column < job.width; column++) begin
            longint unsigned address = model.row_address(job, row) + 2 * column;
            int value = (base + model.banks * ((column + row) % lanes_per_beat)) % model.shared_bins;
            memory.write_byte(address, value[7:0]);
            memory.write_byte(address + 1, value[15:8]);
          end
        end
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    // One bin passes the private flush threshold; stride 0 repeats one flat row
    task test_hot_bin();
      csw_job jobs[$];
      csw_job job = histogram(0, 4096, 1100, model.priv_bins, 1, 1, 1, 1, 0, 0);
      job.stride = 0;
      place(job, 0);
      fill_flat(job, 200);
      jobs.push_back(job);
      registers.write_okay(REG_SWEEP_PERIOD, 333);
      stall_limit = 3000000;
      axi.set_random(0);
      run_jobs(jobs);
      registers.write_okay(REG_SWEEP_PERIOD, 0);
    endtask

    // Bin set swaps while the write channel is slow
    task test_write_stall();
      csw_job jobs[$];
      axi.aw_ready_percent = 10;
      axi.w_ready_percent = 10;
      axi.write_latency_min = 50;
      axi.write_latency_max = 300;
      for (int i = 0; i < 10; i++) jobs.push_back((i % 4 == 3) ? random_spectral() : random_histogram());
      run_jobs(jobs);
    endtask

    // Rows that wrap past the top of the 40-bit address space
    task test_hist_wrap();
      csw_job jobs[$];
      for (int i = 0; i < 4; i++) begin
        csw_job job = histogram(i, 100 + 7 * i, 6, 64, 2, 1, 50, 1, 2, 0);
        job.stride = 200 * job.pixel_bytes();
        place(job, 0);
        job.source = ((64'd1 << 40) - 3 * job.stride - 38 * i) & ADDR_MASK;
        fill_random(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    // WIDE ROWS AND LARGE IMAGES
    // Kind 0 spreads the pixel values over the private bins, kind 1 over every
    // shared bin, and kind 2 over a 4x2 tile grid across the row.
    function csw_job wide_histogram(int format, int width, int height, int kind);
      csw_job job = histogram(format, width, height, model.priv_bins, 1, 1, 1, 1, 0,
                              $urandom_range(0, 20));
      int shift;
      if (kind == 1) job.value_bins = model.shared_bins;
      if (kind == 2) begin
        job.value_bins = model.shared_bins / 8;
        job.tiles_x = 4;
        job.tiles_y = 2;
        job.tile_width = (width < 4) ? 1 : width / 4;
        job.tile_height = 1;
      end
      shift = job.pixel_bits() - $clog2(job.value_bins);
      job.shift = (shift > 0) ? shift : 0;
      return job;
    endfunction

    // Jobs that read one filled region, each at its own source offset and stride
    function csw_job wide_job(longint unsigned region, int format, int width, int height,
                              int offset, int pad, int kind);
      csw_job job = wide_histogram(format, width, height, kind);
      job.stride = (width + pad) * job.pixel_bytes();
      job.source = region + offset;
      job.destination = allocate_destination(model.word_count(job) + 4);
      job.tag = next_tag[7:0];
      next_tag++;
      return job;
    endfunction

    function void fill_bytes(longint unsigned base, longint unsigned bytes);
      for (longint unsigned address = base; address < base + bytes; address += 4) begin
        bit [31:0] value = $urandom();
        for (int i = 0; i < 4; i++) memory.write_byte(address + i, value[8*i+:8]);
      end
    endfunction

    // Random pixels alone, for ROIs whose beats would not fit the memory model
    function void fill_pixels(csw_job job);
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          longint unsigned address = model.row_address(job, row) + column * job.pixel_bytes();
          bit [15:0] value = $urandom();
          memory.write_byte(address, value[7:0]);
          if (job.pixel_bytes() == 2) memory.write_byte(address + 1, value[15:8]);
        end
      end
    endfunction

    // Rows of up to 65,535 pixels on both sides of the 16-bit width whose last
    // byte lies 2^17 bytes past the start of its first beat, a tall thin ROI and
    // a large image. The wide rows share one region of random bytes.
    task test_hist_wide_rows();
      csw_job jobs[$];
      csw_job job;
      int top_16 = model.bus_bytes - 2;
      int top_8 = model.bus_bytes - 1;
      int edge_width = (131076 - model.bus_bytes) / 2;
      int large_height = small_build ? 12 : 48;
      int large_stride = 4102;
      longint unsigned region_bytes = 3 * 2 * (65535 + 40) + 2 * model.bus_bytes;
      longint unsigned region = allocate_source(region_bytes, 1, 0);
      fill_bytes(region, region_bytes);
      $display("CSW_INFO wide rows: 16-bit edge at width %0d, offset %0d", edge_width, top_16);

      // 8-bit rows
      jobs.push_back(wide_job(region, 0, 65535, 2, 0, 0, 0));
      jobs.push_back(wide_job(region, 0, 65535, 3, 1, 40, 1));
      jobs.push_back(wide_job(region, 0, 65535, 3, top_8, 0, 2));
      jobs.push_back(wide_job(region, 0, 65535, 2, top_8, 24, 0));
      jobs.push_back(wide_job(region, 0, edge_width, 2, top_8, 0, 1));

      // 16-bit rows below the edge, every row at the same offset or an earlier one
      jobs.push_back(wide_job(region, 3, 65535, 2, 0, 1, 0));
      jobs.push_back(wide_job(region, 2, 65535, 3, 2, 1, 2));
      jobs.push_back(wide_job(region, 3, edge_width - 1, 3, top_16, 0, 0));
      jobs.push_back(wide_job(region, 1, edge_width - 1, 2, top_16, 16, 1));

      // Tall thin ROI, each row one byte further into the bus than the last
      job = wide_histogram(0, 1, 65535, 0);
      job.stride = model.bus_bytes + 1;
      place(job, top_8);
      fill_pixels(job);
      jobs.push_back(job);

      // 16-bit rows at and past the edge. With a stride of exactly the row bytes,
      // the second row of a 65,535-pixel ROI starts at the top offset.
      jobs.push_back(wide_job(region, 3, 65535, 2, 0, 0, 0));
      jobs.push_back(wide_job(region, 2, 65535, 3, 2, 24, 2));
      jobs.push_back(wide_job(region, 3, edge_width, 2, top_16, 0, 1));
      jobs.push_back(wide_job(region, 3, edge_width, 3, top_16, 16, 0));
      jobs.push_back(wide_job(region, 2, edge_width + 1, 2, top_16, 0, 2));
      jobs.push_back(wide_job(region, 3, edge_width + 1, 2, top_16, 40, 0));
      jobs.push_back(wide_job(region, 3, 65535, 2, 4, 8, 1));
      jobs.push_back(wide_job(region, 3, 65535, 3, top_16, 0, 1));
      jobs.push_back(wide_job(region, 3, 65535, 3, top_16, 40, 0));

      // Large image whose rows overlap, so that it fits the memory model
      job = wide_histogram(2, 65535, large_height, 0);
      job.stride = large_stride;
      job.source = region + 2;
      job.destination = allocate_destination(model.word_count(job) + 4);
      job.tag = next_tag[7:0];
      next_tag++;
      jobs.push_back(job);

      stall_limit = 1000000;
      run_jobs(jobs);
      stall_limit = 400000;
    endtask

    // Descriptor registers keep their values, so one field and a push make a new job
    task test_descriptor_reuse();
      csw_job first = histogram(2, 80, 5, 100, 1, 1, 1, 1, 3, 10);
      place(first, 6);
      fill_random(first);
      write_descriptor(first);
      scoreboard.add_job(first);
      registers.write_okay(REG_DESC_PUSH, 1);
      for (int i = 0; i < 3; i++) begin
        csw_job again = new();
        again.mode = first.mode;
        again.format = first.format;
        again.shift = first.shift;
        again.tag = first.tag;
        again.width = first.width;
        again.height = first.height;
        again.stride = first.stride;
        again.source = first.source;
        again.value_bins = first.value_bins;
        again.offset = first.offset;
        again.tiles_x = first.tiles_x;
        again.tiles_y = first.tiles_y;
        again.tile_width = first.tile_width;
        again.tile_height = first.tile_height;
        again.destination = allocate_destination(model.word_count(first) + 4);
        registers.write_okay('h114, again.destination[31:0]);
        registers.write_okay('h118, again.destination[39:32]);
        scoreboard.add_job(again);
        registers.write_okay(REG_DESC_PUSH, 32'h0100_0000);
      end
      begin
        csw_job none[$];
        int popped = 0;
        while (popped < 4) begin
          bit [31:0] status;
          read_status(status);
          if (status[20:16] > 0) begin
            pop_record();
            popped++;
          end else repeat (20) @(posedge axil_vif.clk);
        end
      end
    endtask

    // SPECTRAL CASES
    task load_case(string path, ref csw_job jobs[$]);
      int file;
      int n;
      int format;
      int pair_count;
      int pixels[];
      int k1[$];
      int k2[$];
      real re[$];
      real im[$];
      string header;
      file = $fopen(path, "r");
      if (file == 0) begin
        csw_log::error($sformatf("case file %s missing", path));
        return;
      end
      void'($fgets(header, file));
      if ($fscanf(file, "%d %d %d", n, format, pair_count) != 3) begin
        csw_log::error($sformatf("case file %s has no size line", path));
        $fclose(file);
        return;
      end
      pixels = new[n * n];
      foreach (pixels[i]) begin
        if ($fscanf(file, "%d", pixels[i]) != 1) begin
          csw_log::error($sformatf("case file %s ends inside its block", path));
          $fclose(file);
          return;
        end
      end
      for (int i = 0; i < pair_count; i++) begin
        int a;
        int b;
        real x;
        real y;
        if ($fscanf(file, "%d %d %f %f", a, b, x, y) != 4) begin
          csw_log::error($sformatf("case file %s ends inside its pairs", path));
          $fclose(file);
          return;
        end
        k1.push_back(a);
        k2.push_back(b);
        re.push_back(x);
        im.push_back(y);
      end
      $fclose(file);

      for (int first = 0; first < pair_count; first += MAX_PAIRS) begin
        csw_job job = new();
        int used = pair_count - first;
        if (used > MAX_PAIRS) used = MAX_PAIRS;
        job.mode = 1;
        job.format = format;
        job.width = n;
        job.height = n;
        job.pairs_m1 = used - 1;
        job.stride = (n + $urandom_range(0, 3)) * job.pixel_bytes();
        job.index = scoreboard.jobs.size() + jobs.size();
        for (int j = 0; j < used; j++) begin
          job.k1[j] = k1[first+j];
          job.k2[j] = k2[first+j];
          scoreboard.reference_real[job.index][j] = re[first+j];
          scoreboard.reference_imaginary[job.index][j] = im[first+j];
        end
        place(job, $urandom_range(0, 15) * job.pixel_bytes());
        write_block(job, pixels);
        jobs.push_back(job);
      end
    endtask

    // Upper container bits are random because the block ignores them
    function void write_block(csw_job job, int pixels[]);
      fill_random(job);
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          longint unsigned address = model.row_address(job, row) + column * job.pixel_bytes();
          bit [15:0] value = pixels[row*job.width+column];
          if (job.pixel_bytes() == 1) begin
            memory.write_byte(address, value[7:0]);
          end else begin
            bit [15:0] noise = $urandom();
            noise = noise & ~16'((1 << job.pixel_bits()) - 1);
            value = value | noise;
            memory.write_byte(address, value[7:0]);
            memory.write_byte(address + 1, value[15:8]);
          end
        end
      end
    endfunction

    task test_spectral(string kind, int n_min, int n_max);
      csw_job jobs[$];
      for (int n = n_min; n <= n_max; n += 2) begin
        string path = $sformatf("%s/spectral_%s_n%02d.txt", cases_dir, kind, n);
        if (kind == "maximum" && !(n == 4 || n == 6 || n == 62 || n == 64)) continue;
        load_case(path, jobs);
      end
      if (jobs.size() == 0) csw_log::error("no spectral jobs loaded");
      run_jobs(jobs);
      $display("CSW_INFO spectral %s: %0d jobs, worst bound margin %f", kind, jobs.size(),
               scoreboard.worst_margin);
    endtask

    // Model outputs against the case spectra, with no job sent to the design
    task test_model_spectral();
      csw_job jobs[$];
      for (int n = 4; n <= 64; n += 2) begin
        load_case($sformatf("%s/spectral_random_n%02d.txt", cases_dir, n), jobs);
      end
      foreach (jobs[i]) begin
        longint words[$];
        model.predict(jobs[i], memory, words);
        foreach (words[w]) begin
          for (int b = 0; b < 8; b++) memory.write_byte(jobs[i].destination + 8 * w + b, words[w][8*b+:8]);
        end
        scoreboard.jobs.push_back(jobs[i]);
        scoreboard.check_spectrum_bound(jobs[i]);
      end
      scoreboard.jobs.delete();
      $display("CSW_INFO model: %0d spectral jobs, worst bound margin %f", jobs.size(),
               scoreboard.worst_margin);
    endtask

    function csw_job random_spectral();
      csw_job job = new();
      int n = 2 * $urandom_range(2, 32);
      job.mode = 1;
      job.format = $urandom_range(0, 3);
      job.width = n;
      job.height = n;
      job.pairs_m1 = $urandom_range(0, 7);
      // Unused pairs hold values a used pair could not
      for (int j = 0; j < MAX_PAIRS; j++) begin
        job.k1[j] = (j <= job.pairs_m1) ? $urandom_range(0, n - 1) : $urandom_range(n, 63);
        job.k2[j] = (j <= job.pairs_m1) ? $urandom_range(0, n - 1) : $urandom_range(0, 63);
      end
      job.stride = n * job.pixel_bytes();
      place(job, $urandom_range(0, 7) * job.pixel_bytes());
      fill_random(job);
      return job;
    endfunction

    // Twenty jobs of every kind back to back, each record taken on its interrupt
    task test_mixed();
      csw_job jobs[$];
      int bad = $urandom_range(3, 16);
      int kinds[string];
      for (int i = 0; i < 20; i++) begin
        csw_job job;
        int format = (i % 2) ? 3 : 0;
        case (i % 5)
          0: job = histogram(format, $urandom_range(16, 240), $urandom_range(1, 12),
                             $urandom_range(2, model.priv_bins), 1, 1, 1, 1, $urandom_range(0, 8),
                             $urandom_range(0, 20));
          1: job = random_spectral();
          2: job = histogram(format, $urandom_range(16, 240), $urandom_range(1, 12),
                             $urandom_range(model.priv_bins + 1, model.shared_bins), 1, 1, 1, 1,
                             $urandom_range(0, 4), 0);
          3: job = histogram(format, $urandom_range(40, 240), $urandom_range(4, 12), 16,
                             $urandom_range(2, 4), $urandom_range(1, 3), $urandom_range(8, 40),
                             $urandom_range(1, 3), $urandom_range(0, 8), 0);
          default: job = random_histogram();
        endcase
        if (job.destination == 0) begin
          job.stride = job.width * job.pixel_bytes() + $urandom_range(0, 8) * job.pixel_bytes();
          place(job, $urandom_range(0, 15) * job.pixel_bytes());
          fill_random(job);
        end
        if (i == bad) begin
          job.width = 0;
          job.destination = 0;
        end
        if (!model.descriptor_ok(job)) kinds["bad"]++;
        else if (job.mode == 1) kinds["spectral"]++;
        else if (job.tiles_x * job.tiles_y > 1) kinds["tiled"]++;
        else if (model.uses_private(job)) kinds["private"]++;
        else kinds["direct"]++;
        kinds[(job.format == 0) ? "8-bit" : "16-bit"]++;
        jobs.push_back(job);
      end
      foreach (kinds[name]) $display("CSW_INFO mixed: %0d %s", kinds[name], name);
      if (kinds.size() != 7 || kinds["bad"] != 1) csw_log::error("mixed jobs miss a kind");
      run_jobs_on_irq(jobs);
    endtask

    // Push while there is room and pop every record when irq rises. Records that
    // retire while an earlier one is still waiting share its interrupt.
    task run_jobs_on_irq(csw_job jobs[$]);
      int pushed = 0;
      int popped = 0;
      int shared = 0;
      int falls_at_pop = -1;
      int rises_before = axi.irq_rises;
      longint quiet_since = axi.cycle;
      registers.write_okay(REG_IRQ_ENABLE, 1);
      irq_enable = 1;
      while (popped < jobs.size()) begin
        bit [31:0] status;
        if (axil_vif.irq) begin
          read_status(status);
          if (status[20:16] == 0) csw_log::error($sformatf("irq high with no record, STATUS %h", status));
          for (int i = 0; i < status[20:16]; i++) begin
            if (axi.irq_falls == falls_at_pop) shared++;
            pop_record();
            falls_at_pop = axi.irq_falls;
            popped++;
          end
          // irq follows DONE_COUNT a cycle late
          repeat (2) @(posedge axil_vif.clk);
          quiet_since = axi.cycle;
          continue;
        end
        if (pushed < jobs.size() && pushed - popped < outstanding_limit) begin
          read_status(status);
          if (!status[2]) begin
            push(jobs[pushed]);
            pushed++;
            quiet_since = axi.cycle;
            continue;
          end
        end
        if (axi.cycle - quiet_since > stall_limit) begin
          csw_log::error($sformatf("no interrupt for %0d cycles, %0d of %0d jobs done",
                                   stall_limit, popped, jobs.size()));
          break;
        end
        @(posedge axil_vif.clk);
      end
      repeat (4) @(posedge axil_vif.clk);
      $display("CSW_INFO %0d records, %0d interrupts, %0d records shared an interrupt", popped,
               axi.irq_rises - rises_before, shared);
      if (axi.irq_rises - rises_before != popped - shared) begin
        csw_log::error($sformatf("%0d interrupts for %0d records of which %0d shared one",
                                 axi.irq_rises - rises_before, popped, shared));
      end
      if (axil_vif.irq) csw_log::error("irq high with every record popped");
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
    endtask

    task test_bad_descriptors();
      csw_job jobs[$];
      csw_job job;
      for (int kind = 0; kind < 10; kind++) begin
        job = histogram(1, 16, 4, 32, 1, 1, 1, 1, 0, 0);
        place(job, 0);
        case (kind)
          0: job.height = 0;
          1: job.source += 1;
          2: job.stride += 1;
          3: job.destination += 8;
          4: job.value_bins = 0;
          5: job.tile_height = 0;
          6: begin
            job.tiles_x = 2;
            job.tiles_y = 2;
            job.value_bins = model.shared_bins / 4 + 1;
          end
          default: ;
        endcase
        if (kind >= 7) begin
          job = random_spectral();
          if (kind == 7) job.height = job.width - 2;
          if (kind == 8) job.k1[job.pairs_m1] = job.width;
          if (kind == 9) begin
            job.width = 66;
            job.height = 66;
          end
        end
        jobs.push_back(job);
        jobs.push_back(random_histogram());
      end
      run_jobs(jobs);

      // Interrupt from the sticky CONFIG bit alone
      begin
        bit [31:0] status;
        registers.write_okay(REG_IRQ_ENABLE, 2);
        irq_enable = 2;
        read_status(status);
        if (!status[24] || axil_vif.irq !== 1) csw_log::error($sformatf("no irq with ERROR.CONFIG set, STATUS %h", status));
        registers.write_okay(REG_ERROR, 32'h2);
        read_status(status);
        if (status[24] || axil_vif.irq !== 0) csw_log::error($sformatf("irq stays after ERROR is cleared, STATUS %h", status));
        registers.write_okay(REG_IRQ_ENABLE, 0);
        irq_enable = 0;
        scoreboard.error_base = scoreboard.retired;
      end
    endtask

    task test_read_error();
      csw_job jobs[$];
      for (int i = 0; i < 9; i++) begin
        csw_job job = (i % 2) ? random_spectral() : random_histogram();
        csw_job after = random_histogram();
        int beats = model.read_beat_count(job);
        if (model.descriptor_ok(job) && beats > 0) begin
          case (i % 3)
            0: job.read_error_beat = 0;
            1: job.read_error_beat = beats - 1;
            default: job.read_error_beat = $urandom_range(0, beats - 1);
          endcase
        end
        jobs.push_back(job);
        jobs.push_back(after);
      end
      run_jobs(jobs);
    endtask

    task test_write_error();
      csw_job jobs[$];
      for (int i = 0; i < 8; i++) begin
        csw_job job = random_histogram();
        job.write_error = (i % 3 == 0);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    task test_queue_overflow();
      csw_job jobs[$];
      bit [31:0] status;
      bit [31:0] error_bits;
      // Big first jobs keep the queue from draining while it is filled
      for (int i = 0; i < 20; i++) begin
        csw_job job = histogram(0, (i < 2) ? 1024 : 64, (i < 2) ? 128 : 2, 16, 1, 1, 1, 1, 4, 0);
        place(job, 0);
        fill_random(job);
        jobs.push_back(job);
      end
      for (int i = 0; i < 20; i++) push(jobs[i]);
      read_status(status);
      registers.read_okay(REG_ERROR, error_bits);
      $display("CSW_INFO after 20 pushes STATUS %h ERROR %h", status, error_bits);
      scoreboard.coverage.queue_cg.sample(status[12:8], error_bits[0]);
      if (!status[2] || status[12:8] != 16) begin
        csw_log::error($sformatf("STATUS %h after 20 pushes, expected DESC_FULL and DESC_COUNT 16", status));
      end
      if (!error_bits[0]) begin
        csw_log::error("no QUEUE_OVERFLOW after 20 pushes behind a long job");
        return;
      end

      // Dropped pushes are those past a full queue; drain and match by tag
      begin
        int popped = 0;
        longint quiet_since = axi.cycle;
        int expected_jobs = 0;
        csw_job kept[$];
        bit [31:0] record;
        while (axi.cycle - quiet_since < 200000) begin
          read_status(status);
          if (status[20:16] > 0) begin
            registers.read_okay(REG_DONE_HEAD, record);
            while (scoreboard.retired < scoreboard.jobs.size() &&
                   scoreboard.jobs[scoreboard.retired].tag != record[15:8]) begin
              scoreboard.retired++;
            end
            scoreboard.check_words(scoreboard.jobs[scoreboard.retired]);
            scoreboard.retired++;
            registers.write_okay(REG_DONE_POP, 1);
            popped++;
            quiet_since = axi.cycle;
          end else if (!status[1] && status[12:8] == 0) begin
            break;
          end
          repeat (20) @(posedge axil_vif.clk);
        end
        $display("CSW_INFO %0d of 20 pushes ran", popped);
        if (popped < 16 || popped == 20) csw_log::error($sformatf("%0d of 20 pushes ran", popped));
      end
      registers.write_okay(REG_ERROR, 32'h1);
    endtask

    // MEASUREMENTS
    // With latency_listed set, a latency above the target that stays within it gets a message
    // of its own, so that a listed miss never hides a lost interrupt or a larger latency.
    task measure_job(csw_job job, string name, real target, bit latency_too, int latency_target,
                     int latency_listed = 0);
      csw_job jobs[$];
      real throughput;
      longint latency;
      name = {small_build ? "small-" : "large-", name};
      jobs.push_back(job);
      axi.clear_measurement();
      run_jobs(jobs);
      throughput = pixels_per_cycle(job);
      if (target > 0.0) begin
        $display("CSW_MEASURE %s %.2f target %.1f", name, throughput, target);
        if (throughput < target) begin
          csw_log::error($sformatf("%s %.2f pixels/cycle below %.1f", name, throughput, target));
          measure_failures++;
        end
      end
      if (!latency_too) return;
      if (axi.irq_rise_cycle < 0 || axi.last_beat_cycle < 0) begin
        $display("CSW_MEASURE %s-latency none target %0d", name, latency_target);
        csw_log::error($sformatf("%s raised no interrupt after its last pixel beat", name));
        measure_failures++;
        return;
      end
      latency = axi.irq_rise_cycle - axi.last_beat_cycle;
      $display("CSW_MEASURE %s-latency %0d target %0d", name, latency, latency_target);
      if (latency <= latency_target) return;
      measure_failures++;
      if (latency <= latency_listed) begin
        csw_log::error($sformatf("%s completion latency above %0d but within %0d: %0d cycles", name,
                                 latency_target, latency_listed, latency));
      end else if (latency_listed > 0) begin
        csw_log::error($sformatf("%s completion latency %0d beyond the listed %0d", name, latency,
                                 latency_listed));
      end else begin
        csw_log::error($sformatf("%s completion latency %0d above %0d", name, latency,
                                 latency_target));
      end
    endtask

    // Pixels over the cycles from the first to the last pixel beat of the last job run
    function real pixels_per_cycle(csw_job job);
      return real'(longint'(job.width) * job.height) /
          real'(axi.last_beat_cycle - axi.first_beat_cycle + 1);
    endfunction

    // Lane beats that can sit between the fetch output register and the admission stage of the
    // conflict unit when the last pixel beat is accepted. Fetch holds its output group and at
    // most three more groups of 8-bit pixels (two of wider ones), each issued once per pair.
    function int held_beats(csw_job job);
      int pairs = job.mode ? job.pairs_m1 + 1 : 1;
      int groups = (job.format == 0) ? 4 : 3;
      return pairs * groups + HELD_AFTER_FETCH;
    endfunction

    // Each held beat can take LANES admission cycles when its lanes hit distinct bins of one bank
    function int completion_bound(csw_job job);
      return COMPLETION_FIXED + model.output_beats(job) + axi.write_latency_max +
          model.lanes * held_beats(job);
    endfunction

    function void write_pixel(csw_job job, int row, int column, int value);
      longint unsigned address = model.row_address(job, row) + column * job.pixel_bytes();
      memory.write_byte(address, value[7:0]);
      if (job.pixel_bytes() == 2) memory.write_byte(address + 1, value[15:8]);
    endfunction

    // Every group's lanes on distinct bins of bank 0
    function void fill_one_bank(csw_job job);
      fill_random(job);
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          write_pixel(job, row, column, model.banks * ((column + row) % model.lanes));
        end
      end
    endfunction

    // Group g of the 256-pixel-wide frame on distinct bins of bank 5g mod 16
    function void fill_bank_walk(csw_job job);
      fill_random(job);
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          int group = (256 * row + column) / 16;
          write_pixel(job, row, column, ((5 * group) % 512 + 16 * (column % 16)) % 512);
        end
      end
    endfunction

    // N 64, 8 pairs, 8-bit pixels on bus-aligned rows
    function csw_job spectral_n64(int k1[8], int k2[8]);
      csw_job job = new();
      job.mode = 1;
      job.format = 0;
      job.width = 64;
      job.height = 64;
      job.pairs_m1 = 7;
      for (int j = 0; j < 8; j++) begin
        job.k1[j] = k1[j];
        job.k2[j] = k2[j];
      end
      job.stride = 64;
      place(job, 0);
      fill_random(job);
      return job;
    endfunction

    task test_measure();
      real pixel_target = small_build ? 3.8 : 15.5;
      real wide_target = small_build ? 2.5 : 10.0;
      int private_shift = small_build ? 6 : 4;
      int sweep = small_build ? 700 : 4096;
      csw_job job;
      axi.set_random(0);
      registers.write_okay(REG_IRQ_ENABLE, 1);
      irq_enable = 1;

      // Random pixels over every value bin
      job = frame(model.priv_bins, private_shift);
      fill_random(job);
      check_private_words(job, "random-priv-bins");
      measure_job(job, "random-priv-bins", pixel_target, 1, 400);

      job = frame(model.priv_bins, 6);
      fill_flat(job, 2048);
      measure_job(job, "flat-frame", pixel_target, 0, 0);

      // Rows that start 5 bytes into a beat take one more beat each
      job = histogram(0, 256, 256, model.priv_bins, 1, 1, 1, 1, small_build ? 2 : 0, 0);
      job.stride = 512;
      place(job, 5);
      fill_random(job);
      measure_job(job, "unaligned-8bit", pixel_target, 0, 0);

      job = frame(model.shared_bins, small_build ? 2 : 0);
      fill_random(job);
      measure_job(job, "random-shared-bins", wide_target, 0, 0);

      registers.write_okay(REG_SWEEP_PERIOD, sweep);
      job = frame(model.priv_bins, private_shift);
      fill_random(job);
      measure_job(job, "random-priv-bins-sweep", pixel_target, 0, 0);

      // The small build misses its target at a 600-cycle sweep and is held to
      // the figure listed for that period instead.
      if (small_build) begin
        registers.write_okay(REG_SWEEP_PERIOD, 600);
        job = frame(model.priv_bins, private_shift);
        fill_random(job);
        measure_listed(job, "random-priv-bins-sweep-600", 3.78);
      end
      registers.write_okay(REG_SWEEP_PERIOD, 0);
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
    endtask

    // Throughput of a listed miss against its listed figure
    task measure_listed(csw_job job, string name, real figure);
      real throughput;
      measure_job(job, name, 0.0, 0, 0);
      name = {small_build ? "small-" : "large-", name};
      throughput = pixels_per_cycle(job);
      $display("CSW_MEASURE %s %.3f listed %.2f", name, throughput, figure);
      if (throughput < figure) begin
        csw_log::error($sformatf("%s %.3f pixels/cycle below the listed %.2f", name, throughput,
                                 figure));
        measure_failures++;
      end
    endtask

    // Every lane must reach every private word, so that the end flush has a
    // full dirty vector. The lane of a pixel is its ROI column mod LANES, and
    // a word holds bins 2w and 2w + 1. Threshold flushes cannot clear a word
    // here, because no lane gets 2^22 pixels.
    function void check_private_words(csw_job job, string name);
      bit reached[][];
      int missing = 0;
      reached = new[model.lanes];
      foreach (reached[lane]) reached[lane] = new[model.priv_bins / 2];

      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          int difference = model.pixel_value(job, memory, column, row) - int'(job.offset);
          int bin = difference >> job.shift;
          if (difference >= 0 && bin < job.value_bins) reached[column % model.lanes][bin / 2] = 1;
        end
      end

      foreach (reached[lane, word]) if (!reached[lane][word]) missing++;
      $display("CSW_INFO %s: %0d of %0d private words reached over %0d lanes", name,
               model.lanes * model.priv_bins / 2 - missing, model.lanes * model.priv_bins / 2,
               model.lanes);
      if (missing != 0) begin
        csw_log::error($sformatf("%s leaves %0d private words clean", name, missing));
      end
    endfunction

    // Kept apart from the throughput figures so that a latency miss of the
    // full spectral job is reported on its own. Pairs (0,8) put the four lanes of
    // a small-build group on distinct bins of one bank for every pair.
    task test_measure_spectral();
      csw_job job;
      int k1[8];
      int k2[8];
      axi.set_random(0);
      registers.write_okay(REG_IRQ_ENABLE, 1);
      irq_enable = 1;

      for (int j = 0; j < 8; j++) begin
        k1[j] = j + 1;
        k2[j] = 3 * j;
      end
      job = spectral_n64(k1, k2);
      measure_job(job, "spectral-n64-p8", 0.0, 1, 400, small_build ? completion_bound(job) : 0);

      for (int j = 0; j < 8; j++) begin
        k1[j] = 0;
        k2[j] = 8;
      end
      job = spectral_n64(k1, k2);
      measure_job(job, "spectral-n64-p8-one-bank", 0.0, 1, 400,
                  small_build ? completion_bound(job) : 0);
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
    endtask

    task test_measure_direct();
      csw_job job;
      int k1[8];
      int k2[8];
      axi.set_random(0);
      registers.write_okay(REG_IRQ_ENABLE, 1);
      irq_enable = 1;

      job = frame(model.shared_bins, 0);
      fill_random(job);
      measure_job(job, "random-shared-bins", 0.0, 1, completion_bound(job));

      // Every group takes LANES admission cycles, so the pipeline is full at the last beat.
      // These shapes gave the longest latency beyond B + L of the one-bank jobs we ran.
      job = histogram(0, 255, small_build ? 8 : 4, small_build ? 128 : 257, 1, 1, 1, 1, 0, 0);
      job.stride = 1024;
      place(job, 1);
      fill_one_bank(job);
      measure_job(job, "one-bank-8bit", 0.0, 1, completion_bound(job));

      if (!small_build) begin
        job = histogram(3, 256, 16, 512, 2, 1, 65535, 65535, 0, 0);
        job.stride = 512;
        place(job, 0);
        fill_bank_walk(job);
        measure_job(job, "bank-walk", 0.0, 1, completion_bound(job));
      end

      // Only the small build sends spectral jobs to the shared bins. Rows of 34
      // 8-bit pixels starting 6 bytes into a beat gave the longest drain of the
      // jobs without bank conflicts.
      if (small_build) begin
        for (int j = 0; j < 8; j++) begin
          k1[j] = 0;
          k2[j] = 8;
        end
        job = spectral_n64(k1, k2);
        measure_job(job, "spectral-n64-p8-one-bank", 0.0, 1, completion_bound(job));

        job = new();
        job.mode = 1;
        job.format = 0;
        job.width = 34;
        job.height = 34;
        job.pairs_m1 = 7;
        for (int j = 0; j < 8; j++) begin
          job.k1[j] = j + 1;
          job.k2[j] = 3 * j;
        end
        job.stride = 256;
        place(job, 6);
        fill_random(job);
        measure_job(job, "spectral-n34-p8", 0.0, 1, completion_bound(job));
      end
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
    endtask

    // 256x256 12-bit frame with bus-aligned rows
    function csw_job frame(int bin_count, int shift);
      csw_job job = histogram(2, 256, 256, bin_count, 1, 1, 1, 1, shift, 0);
      job.stride = 512;
      place(job, 0);
      return job;
    endfunction
  endclass

endpackage
