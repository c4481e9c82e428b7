package csw_ccl_tb_env_pkg;
  import csw_ccl_model_pkg::*;
  import csw_ccl_masks_pkg::*;
  import csw_register_pkg::*;
  import csw_ccl_tb_pkg::*;

  class csw_ccl_env;
    csw_ccl_memory memory;
    csw_ccl_scoreboard scoreboard;
    csw_register_driver registers;
    csw_ccl_axi_memory axi;
    virtual csw_axil_if axil_vif;

    longint unsigned next_source = 64'h00_1000_0000;
    longint unsigned next_destination = 64'h40_0000_0000;
    int next_tag = 1;
    int outstanding_limit = 16;
    longint stall_limit = 400000;
    bit [1:0] irq_enable = 0;
    int retirement_checks = 0;
    bit [31:0] staged[int];  // descriptor registers as last written

    function new(virtual csw_axil_if axil_vif, virtual csw_axi_if axi_vif);
      this.axil_vif = axil_vif;
      memory = new();
      scoreboard = new();
      registers = new(axil_vif);
      axi = new(axi_vif, memory, scoreboard);
      forget_staged();
    endfunction

    function void forget_staged();
      for (int i = 0; i < DESCRIPTOR_REGISTERS; i++) staged[REG_DESC_CTRL+4*i] = 0;
    endfunction

    // PLACEMENT
    function void place(csw_ccl_job job, int offset, int pad);
      longint unsigned bytes;
      longint unsigned records;
      job.stride = 24'(job.width * job.pixel_bytes() + pad * job.pixel_bytes());
      bytes = longint'(job.stride) * job.height + longint'(job.width) * job.pixel_bytes();
      job.source = next_source - next_source % 256 + 256 + offset;
      next_source = job.source + bytes + 256 + $urandom_range(0, 3) * 256;
      records = (longint'(job.width) * job.height + 1) / 2 + 1;
      job.destination = next_destination;
      next_destination += records * RECORD_BYTES + 256 + $urandom_range(0, 3) * RECORD_BYTES;
      if (job.tag == 0) begin
        job.tag  = next_tag[7:0];
        next_tag = (next_tag % 255) + 1;
      end
    endfunction

    function csw_ccl_job new_job(int format, bit connect8, int width, int height, string name);
      csw_ccl_job job = new();
      job.format = 2'(format);
      job.connect8 = connect8;
      job.width = 16'(width);
      job.height = 16'(height);
      job.name = name;
      return job;
    endfunction

    // IMAGES
    // Pick a window that leaves values both inside and outside it
    function void random_window(csw_ccl_job job);
      int unsigned top = job.value_mask();
      int unsigned lo;
      int unsigned hi;
      case ($urandom_range(
          0, 3
      ))
        0: begin
          lo = 1 + $urandom_range(0, top / 2);
          hi = top;
        end
        1: begin
          lo = 0;
          hi = $urandom_range(0, top - 1);
        end
        default: begin
          lo = 1 + $urandom_range(0, top - 2);
          hi = lo + $urandom_range(0, top - 1 - lo);
        end
      endcase
      job.lo = 16'(lo);
      job.hi = 16'(hi);
    endfunction

    function int unsigned inside_value(csw_ccl_job job);
      int unsigned choice = $urandom_range(0, 9);
      if (choice == 0) return job.lo;
      if (choice == 1) return job.hi;
      return job.lo + $urandom_range(0, job.hi - job.lo);
    endfunction

    function int unsigned outside_value(csw_ccl_job job);
      int unsigned top = job.value_mask();
      bit below = (job.lo > 0) && (job.hi >= top || $urandom_range(0, 1));
      if (below) return ($urandom_range(0, 3) == 0) ? job.lo - 1 : $urandom_range(0, job.lo - 1);
      return ($urandom_range(0, 3) == 0) ? job.hi + 1 : $urandom_range(job.hi + 1, top);
    endfunction

    // Values from a mask, inside the window on foreground and outside it elsewhere
    function void set_mask(csw_ccl_job job, bit fg[]);
      random_window(job);
      job.value = new[fg.size()];
      foreach (fg[i]) job.value[i] = fg[i] ? inside_value(job) : outside_value(job);
    endfunction

    // Write the image, with random bytes around every row and above the format's bits
    function void write_image(csw_ccl_job job);
      int pixel_bytes = job.pixel_bytes();
      for (int row = 0; row < job.height; row++) begin
        longint unsigned first = job.row_address(row);
        memory.fill_random(first, first + longint'(job.width) * pixel_bytes - 1);
      end
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          longint unsigned address = job.row_address(row) + longint'(column) * pixel_bytes;
          int unsigned value = job.value[row*job.width+column];
          if (pixel_bytes == 1) begin
            memory.write_byte(address, value[7:0]);
          end else begin
            bit [15:0] container = 16'($urandom());
            container &= ~16'(job.value_mask());
            container |= 16'(value);
            memory.write_byte(address, container[7:0]);
            memory.write_byte(address + 1, container[15:8]);
          end
        end
      end
      // Rows may overlap, so the model takes the values back from memory
      for (int row = 0; row < job.height; row++) begin
        for (int column = 0; column < job.width; column++) begin
          longint unsigned address = job.row_address(row) + longint'(column) * pixel_bytes;
          int unsigned value = memory.read_byte(address);
          if (pixel_bytes == 2) value |= int'(memory.read_byte(address + 1)) << 8;
          job.value[row*job.width+column] = value & job.value_mask();
        end
      end
    endfunction

    function csw_ccl_mask_t typical_mask(int width, int height, int ellipses, int seed);
      csw_ccl_image_t image = typical(width, height, ellipses, seed);
      csw_ccl_mask_t  mask = new[image.size()];
      foreach (image[i]) mask[i] = image[i] >= 128;
      return mask;
    endfunction

    function csw_ccl_job mask_job(int format, bit connect8, int width, int height, bit fg[],
                                  string name);
      csw_ccl_job job = new_job(format, connect8, width, height, name);
      place(job, $urandom_range(0, 31) & ~(job.pixel_bytes() - 1), $urandom_range(0, 20));
      set_mask(job, fg);
      write_image(job);
      return job;
    endfunction

    // Random blobs of random sizes over a sparse background
    function void random_blobs(int width, int height, int density, output bit fg[]);
      fg = new[width * height];
      foreach (fg[i]) fg[i] = ($urandom_range(0, 99) < density / 4);
      for (int blob = 0; blob < (width * height * density) / 800 + 1; blob++) begin
        int center_x = $urandom_range(0, width - 1);
        int center_y = $urandom_range(0, height - 1);
        int radius_x = $urandom_range(0, 6);
        int radius_y = $urandom_range(0, 6);
        for (int y = center_y - radius_y; y <= center_y + radius_y; y++) begin
          for (int x = center_x - radius_x; x <= center_x + radius_x; x++) begin
            if (x >= 0 && x < width && y >= 0 && y < height && $urandom_range(0, 9) < 8) begin
              fg[y*width+x] = 1;
            end
          end
        end
      end
    endfunction

    // A format or connectivity of -1 is drawn at random
    function csw_ccl_job random_job(int format = -1, int connect8 = -1);
      csw_ccl_job job;
      int width;
      int height;
      bit fg[];
      if (format < 0) format = $urandom_range(0, 3);
      if (connect8 < 0) connect8 = $urandom_range(0, 1);
      case ($urandom_range(
          0, 9
      ))
        0: width = $urandom_range(1, 16);
        1, 2: width = $urandom_range(200, 700);
        default: width = $urandom_range(17, 199);
      endcase
      height = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 4) : $urandom_range(5, 40);
      job = new_job(format, connect8[0], width, height, "random");
      place(job, $urandom_range(0, 63) & ~(job.pixel_bytes() - 1), ($urandom_range(0, 2
            ) == 0) ? 0 : $urandom_range(1, 40));
      // Rows that overlap, or one row read height times
      if ($urandom_range(0, 11) == 0)
        job.stride = 24'(job.pixel_bytes() * $urandom_range(0, width - 1));
      // Raw random values against a random window, or shaped blobs
      if ($urandom_range(0, 3) == 0) begin
        int unsigned top = job.value_mask();
        job.lo = 16'($urandom_range(0, top));
        job.hi = 16'($urandom_range(0, 1) ? top : $urandom_range(job.lo, top));
        if ($urandom_range(0, 9) == 0) job.hi = 16'($urandom_range(0, 16'hFFFF));
        if ($urandom_range(0, 19) == 0) begin
          job.lo = 16'($urandom_range(1, 16'hFFFF));
          job.hi = 16'($urandom_range(0, job.lo - 1));
        end
        job.value = new[width * height];
        foreach (job.value[i]) job.value[i] = $urandom() & top;
      end else begin
        random_blobs(width, height, $urandom_range(5, 60), fg);
        random_window(job);
        set_mask(job, fg);
      end
      if ($urandom_range(0, 4) == 0) job.min_area = 25'($urandom_range(0, 12));
      if ($urandom_range(0, 6) == 0) job.capacity = 24'($urandom_range(0, 20));
      write_image(job);
      return job;
    endfunction

    // DESCRIPTOR PUSH
    task write_descriptor(csw_ccl_job job, bit full = 0);
      for (int i = 0; i < DESCRIPTOR_REGISTERS; i++) begin
        int address = REG_DESC_CTRL + 4 * i;
        bit [31:0] value = job.register_value(address);
        if (full || staged[address] != value) begin
          registers.write_okay(address, value);
          staged[address] = value;
        end
      end
    endtask

    task push(csw_ccl_job job);
      bit [1:0] response;
      write_descriptor(job, $urandom_range(0, 3) == 0);
      scoreboard.add_job(job);
      registers.write(REG_DESC_PUSH, $urandom(), 4'($urandom_range(1, 15)), response);
      if (response != RESP_OKAY) csw_log::error($sformatf("push answered %0d", response));
    endtask

    task read_status(output bit [31:0] status);
      registers.read_okay(REG_STATUS, status);
    endtask

    task pop_record();
      bit [31:0] head;
      bit [31:0] found;
      bit [31:0] written;
      bit [31:0] filtered;
      registers.read_okay(REG_DONE_HEAD, head);
      registers.read_okay(REG_DONE_FOUND, found);
      registers.read_okay(REG_DONE_WRITTEN, written);
      registers.read_okay(REG_DONE_FILTERED, filtered);
      if (!head[RECORD_VALID]) csw_log::error($sformatf("DONE_HEAD %h without VALID", head));
      scoreboard.check_record(head, found, written, filtered);
      registers.write_okay(REG_DONE_POP, 1);
    endtask

    // STATUS against the pushes and pops so far. Every field comes from one edge,
    // so BUSY is exact even though dispatch is not seen at the ports.
    function void check_status(bit [31:0] status, string when);
      int pushed = scoreboard.jobs.size() - scoreboard.epoch_base;
      int popped = scoreboard.retired - scoreboard.epoch_base;
      int queued = desc_count(status);
      int waiting = done_count(status);
      int running = pushed - queued - popped - waiting;
      if ((status & ~32'h010F_0F07) != 0 || queued > 8 || waiting > 8 ||
          status[STATUS_DESC_FULL] != (queued == 8) || running < 0 ||
          pushed - queued - popped > 8 || status[STATUS_BUSY] != (running > 0)) begin
        csw_log::error(
            $sformatf("STATUS %h %s, with %0d pushed and %0d popped", status, when, pushed, popped
            ));
      end
    endfunction

    // ERROR between two STATUS reads: it holds the bits of every job retired by the
    // first read and none of a job retired after the second
    task check_after_retirement();
      bit [31:0] status_before;
      bit [31:0] status_after;
      bit [31:0] error_bits;
      bit [4:0] lowest;
      bit [4:0] highest;
      int done_before;
      int done_after;
      retirement_checks++;
      read_status(status_before);
      registers.read_okay(REG_ERROR, error_bits);
      read_status(status_after);
      check_status(status_before, "after a retirement");
      check_status(status_after, "after a retirement");
      done_before = done_count(status_before);
      done_after  = done_count(status_after);
      if (done_after < done_before) begin
        csw_log::error($sformatf(
                           "DONE_COUNT fell from %0d to %0d with no pop", done_before, done_after));
      end
      lowest  = scoreboard.error_bits_through(scoreboard.retired + done_before);
      highest = scoreboard.error_bits_through(scoreboard.retired + done_after);
      if ((lowest & ~error_bits[4:0]) != 0 || (error_bits & ~32'(highest)) != 0) begin
        csw_log::error($sformatf(
                           "ERROR %h after %0d retirements, expected %h to %h",
                           error_bits,
                           scoreboard.retired - scoreboard.epoch_base,
                           lowest,
                           highest
                           ));
      end
      // irq follows its causes by one cycle, so the second read must show them
      if ((irq_enable[1] && lowest != 0) || (irq_enable[0] && done_before > 0)) begin
        if (!status_after[STATUS_IRQ]) begin
          csw_log::error($sformatf(
                             "STATUS %h without IRQ, ERROR %h, IRQ_ENABLE %0d",
                             status_after,
                             error_bits,
                             irq_enable
                             ));
        end
      end
      if (irq_enable == 2 && highest == 0 && status_before[STATUS_IRQ]) begin
        csw_log::error($sformatf("STATUS %h with IRQ and no ERROR bit", status_before));
      end
      scoreboard.coverage.error_cg.sample(error_bits[4:0]);
    endtask

    task wait_done_count(int count);
      bit [31:0] status;
      longint started = axi.cycle;
      int waiting = 0;
      while (waiting < count && axi.cycle - started < stall_limit) begin
        read_status(status);
        waiting = done_count(status);
      end
      if (waiting < count) begin
        csw_log::error($sformatf("DONE_COUNT %0d, expected %0d", waiting, count));
      end
    endtask

    task wait_desc_count(int count);
      bit [31:0] status;
      longint started = axi.cycle;
      int queued = -1;
      while (queued != count && axi.cycle - started < 2000) begin
        read_status(status);
        queued = desc_count(status);
      end
      if (queued != count) begin
        csw_log::error($sformatf("DESC_COUNT %0d, expected %0d", queued, count));
      end
    endtask

    // A push whose outcome is known, because nothing can be dispatched meanwhile
    task exact_push(csw_ccl_job job, bit kept);
      bit [31:0] status_before;
      bit [31:0] status_after;
      bit [31:0] error_bits;
      bit [1:0] response;
      int queued_before;
      int queued_after;
      write_descriptor(job);
      read_status(status_before);
      scoreboard.add_job(job);
      registers.write(REG_DESC_PUSH, $urandom(), 4'($urandom_range(1, 15)), response);
      registers.read_okay(REG_ERROR, error_bits);
      read_status(status_after);
      queued_before = desc_count(status_before);
      queued_after  = desc_count(status_after);
      if (response != RESP_OKAY) csw_log::error($sformatf("push answered %0d", response));
      if (kept) begin
        if (error_bits[0] != scoreboard.queue_overflow_expected ||
            queued_after != queued_before + 1) begin
          csw_log::error($sformatf(
                             "push onto %0d queued: ERROR %h, DESC_COUNT %0d",
                             queued_before,
                             error_bits,
                             queued_after
                             ));
        end
      end else begin
        scoreboard.remove_last_job();
        scoreboard.queue_overflow_expected = 1;
        scoreboard.coverage.event_cg.sample(EVENT_QUEUE_OVERFLOW, error_bits[4:0]);
        if (!error_bits[0] || queued_after != 8 || queued_before != 8) begin
          csw_log::error($sformatf(
                             "push onto %0d queued: ERROR %h, DESC_COUNT %0d, expected a drop",
                             queued_before,
                             error_bits,
                             queued_after
                             ));
        end
      end
      check_status(status_after, "after a push");
    endtask

    // Eight jobs retire and stay unpopped, so every completion entry is held and
    // dispatch stops. Eight pushes then fill the queue and the next extra are dropped.
    // One pop lets one job through, so one push fits again.
    task overflow_queue(int extra);
      csw_ccl_job holders[$];
      bit fg[];
      bit [31:0] error_bits;
      wait_init_done();
      for (int i = 0; i < 8; i++) begin
        random_blobs(32, 4, 30, fg);
        holders.push_back(mask_job(i % 4, i % 2, 32, 4, fg, "holder"));
        push(holders[i]);
      end
      wait_done_count(8);
      wait_desc_count(0);
      for (int i = 0; i < 8 + extra; i++) begin
        random_blobs(48, 6, 30, fg);
        exact_push(mask_job($urandom_range(0, 3), $urandom_range(0, 1), 48, 6, fg, "queued"),
                   i < 8);
        // A cleared bit must stay clear until the next drop
        if (i >= 8 && i % 2 == 1) begin
          registers.write_okay(REG_ERROR, 1);
          scoreboard.queue_overflow_expected = 0;
          registers.read_okay(REG_ERROR, error_bits);
          if (error_bits[0]) csw_log::error("QUEUE_OVERFLOW stays set after its W1C");
        end
      end
      pop_record();
      check_after_retirement();
      wait_desc_count(7);
      random_blobs(48, 6, 30, fg);
      exact_push(mask_job(0, 1, 48, 6, fg, "queued after a pop"), 1);
      exact_push(mask_job(0, 1, 48, 6, fg, "dropped after a pop"), 0);
      drain(7 + 9);
    endtask

    // Push while the queue has room, pop records as they retire
    task run_jobs(csw_ccl_job jobs[$]);
      int pushed = 0;
      int popped = 0;
      longint quiet_since = axi.cycle;
      while (popped < jobs.size()) begin
        bit [31:0] status;
        read_status(status);
        if (irq_enable == 0 && status[STATUS_IRQ]) begin
          csw_log::error($sformatf("STATUS.IRQ set with IRQ_ENABLE 0, STATUS %h", status));
        end
        if (done_count(status) > 0) begin
          for (int i = 0; i < done_count(status); i++) begin
            pop_record();
            popped++;
            check_after_retirement();
          end
          quiet_since = axi.cycle;
          continue;
        end
        if (pushed < jobs.size() && pushed - popped < outstanding_limit &&
            !status[STATUS_DESC_FULL]) begin
          push(jobs[pushed]);
          pushed++;
          quiet_since = axi.cycle;
          continue;
        end
        if (axi.cycle - quiet_since > stall_limit) begin
          csw_log::error($sformatf(
                             "no record for %0d cycles, %0d of %0d jobs done, STATUS %h",
                             stall_limit,
                             popped,
                             jobs.size(),
                             status
                             ));
          return;
        end
        repeat ($urandom_range(5, 40)) @(posedge axil_vif.clk);
      end
    endtask

    task run_one(csw_ccl_job job);
      csw_ccl_job jobs[$];
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    task wait_init_done();
      bit [31:0] status;
      int polls = 0;
      do begin
        read_status(status);
        polls++;
      end while (!status[STATUS_INIT_DONE] && polls < 400);
      if (!status[STATUS_INIT_DONE]) csw_log::error("INIT_DONE never set");
    endtask

    task check_idle();
      bit [31:0] status;
      bit [31:0] error_bits;
      bit [31:0] value;
      wait_init_done();
      read_status(status);
      if (status[STATUS_BUSY] || desc_count(
              status
          ) != 0 || done_count(
              status
          ) != 0 || status[STATUS_DESC_FULL]) begin
        csw_log::error($sformatf("STATUS %h at the end, expected INIT_DONE alone", status));
      end
      registers.read_okay(REG_DONE_HEAD, value);
      if (value != 0) csw_log::error($sformatf("DONE_HEAD %h with no record waiting", value));
      registers.expect_value(REG_DONE_FOUND, 0, "DONE_FOUND with no record waiting");
      registers.expect_value(REG_DONE_WRITTEN, 0, "DONE_WRITTEN with no record waiting");
      registers.expect_value(REG_DONE_FILTERED, 0, "DONE_FILTERED with no record waiting");
      scoreboard.check_all_traffic_seen();
      registers.read_okay(REG_ERROR, error_bits);
      if (error_bits != 32'(scoreboard.error_bits_through(scoreboard.retired))) begin
        csw_log::error(
            $sformatf(
            "ERROR %h, expected %h", error_bits, scoreboard.error_bits_through(scoreboard.retired)
            ));
      end
      registers.write_okay(REG_ERROR, 32'h1F);
      registers.read_okay(REG_ERROR, error_bits);
      if (error_bits != 0) csw_log::error($sformatf("ERROR %h after clearing", error_bits));
    endtask

    // REGISTERS
    task test_registers();
      bit [31:0] value;
      bit [1:0] response;
      int unmapped[$] = '{'h01C, 'h020, 'h0FC, 'h128, 'h17C, 'h184, 'h1FC, 'h214, 'h400, 'hFFC};
      int rw_addresses[$] = '{
          REG_IRQ_ENABLE,
          REG_DESC_CTRL,
          REG_DESC_SRC_LO,
          REG_DESC_SRC_HI,
          REG_DESC_STRIDE,
          REG_DESC_ROI,
          REG_DESC_DST_LO,
          REG_DESC_DST_HI,
          REG_DESC_WINDOW,
          REG_DESC_MIN_AREA,
          REG_DESC_CAPACITY
      };
      bit [31:0] rw_masks[$] = '{
          32'h0000_0003,
          32'h00FF_000D,
          32'hFFFF_FFFF,
          32'h0000_00FF,
          32'h00FF_FFFF,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'h0000_00FF,
          32'hFFFF_FFFF,
          32'h01FF_FFFF,
          32'h00FF_FFFF
      };
      int ro_addresses[$] = '{
          REG_ID,
          REG_VERSION,
          REG_CAPS0,
          REG_CAPS1,
          REG_STATUS,
          REG_DONE_HEAD,
          REG_DONE_FOUND,
          REG_DONE_WRITTEN,
          REG_DONE_FILTERED
      };

      // Identification
      registers.expect_value(REG_ID, 32'h4353_434C, "ID");
      registers.expect_value(REG_VERSION, 32'h0001_0000, "VERSION");
      registers.expect_value(REG_CAPS0, {8'd0, 8'(LANES), 16'(LABELS)}, "CAPS0");
      registers.expect_value(REG_CAPS1, {16'(MAX_HEIGHT), 16'(MAX_WIDTH)}, "CAPS1");

      // Reset values
      foreach (rw_addresses[i]) begin
        registers.expect_value(rw_addresses[i], 0, $sformatf(
                               "register %h after reset", rw_addresses[i]));
      end
      registers.expect_value(REG_ERROR, 0, "ERROR after reset");
      registers.expect_value(REG_DONE_HEAD, 0, "DONE_HEAD after reset");
      registers.expect_value(REG_DONE_FOUND, 0, "DONE_FOUND after reset");
      registers.expect_value(REG_DONE_WRITTEN, 0, "DONE_WRITTEN after reset");
      registers.expect_value(REG_DONE_FILTERED, 0, "DONE_FILTERED after reset");
      registers.expect_value(REG_DESC_PUSH, 0, "DESC_PUSH");
      registers.expect_value(REG_DONE_POP, 0, "DONE_POP");
      wait_init_done();
      registers.expect_value(REG_STATUS, 32'h0000_0001, "STATUS once the pool is filled");

      // Reserved bits, byte strobes and address bits 1:0
      foreach (rw_addresses[i]) begin
        int address = rw_addresses[i];
        bit [31:0] pattern = $urandom();
        bit [3:0] strobe = 4'($urandom_range(1, 14));
        bit [31:0] expected = pattern & rw_masks[i];
        registers.write_okay(address, 32'hFFFF_FFFF);
        registers.expect_value(address, rw_masks[i], $sformatf("register %h after ones", address));
        registers.write_okay(address, 0);
        registers.expect_value(address, 0, $sformatf("register %h after zeros", address));
        registers.write(address + $urandom_range(0, 3), pattern, 4'hF, response);
        registers.read(address + $urandom_range(0, 3), value, response);
        if (value != expected) begin
          csw_log::error(
              $sformatf("register %h reads %h after %h by byte address", address, value, pattern));
        end
        registers.write(address, ~pattern, strobe, response);
        for (int b = 0; b < 4; b++) if (strobe[b]) expected[8*b+:8] = ~pattern[8*b+:8];
        expected &= rw_masks[i];
        registers.expect_value(address, expected, $sformatf(
                               "register %h after strobe %b", address, strobe));
        registers.write_okay(address, 0);
      end
      forget_staged();

      // Read-only registers ignore writes and answer OKAY
      foreach (ro_addresses[i]) begin
        bit [31:0] old_value;
        registers.read_okay(ro_addresses[i], old_value);
        registers.write(ro_addresses[i], 32'hFFFF_FFFF, 4'hF, response);
        if (response != RESP_OKAY) begin
          csw_log::error($sformatf(
                             "write to read-only %h answered %0d", ro_addresses[i], response));
        end
        registers.expect_value(ro_addresses[i], old_value, $sformatf(
                               "read-only %h after a write", ro_addresses[i]));
      end

      // ERROR is write-one-to-clear and starts clear
      registers.write_okay(REG_ERROR, 32'hFFFF_FFFF);
      registers.expect_value(REG_ERROR, 0, "ERROR after a write of ones");

      // Unmapped addresses answer SLVERR with data 0 and change nothing
      foreach (unmapped[i]) begin
        registers.read(unmapped[i], value, response);
        if (response != RESP_SLVERR || value != 0) begin
          csw_log::error(
              $sformatf("unmapped read %h answered %0d data %h", unmapped[i], response, value));
        end
        registers.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, response);
        if (response != RESP_SLVERR) begin
          csw_log::error($sformatf("unmapped write %h answered %0d", unmapped[i], response));
        end
      end
      foreach (rw_addresses[i]) begin
        registers.expect_value(rw_addresses[i], 0, $sformatf(
                               "register %h after unmapped writes", rw_addresses[i]));
      end
      registers.expect_value(REG_STATUS, 32'h0000_0001, "STATUS after unmapped writes");

      // A push or pop with no strobe does nothing, and a pop of an empty queue is ignored
      registers.write(REG_DESC_PUSH, 32'hFFFF_FFFF, 4'h0, response);
      registers.write(REG_DONE_POP, 32'hFFFF_FFFF, 4'hF, response);
      repeat (40) @(posedge axil_vif.clk);
      registers.expect_value(REG_STATUS, 32'h0000_0001, "STATUS after an empty push and pop");
      registers.expect_value(REG_ERROR, 0, "ERROR after an empty push and pop");

      // A read beside a write, in every order
      for (int i = 0; i < 12; i++) begin
        bit [31:0] written = $urandom();
        bit [31:0] seen;
        bit [ 1:0] write_response;
        bit [ 1:0] read_response;
        fork
          registers.write(REG_DESC_SRC_LO, written, 4'hF, write_response);
          begin
            repeat ($urandom_range(0, 3)) @(posedge axil_vif.clk);
            registers.read(REG_ID, seen, read_response);
          end
        join
        if (write_response != RESP_OKAY || read_response != RESP_OKAY || seen != 32'h4353_434C)
        begin
          csw_log::error(
              $sformatf(
              "concurrent access answered %0d/%0d, ID %h", write_response, read_response, seen));
        end
        registers.expect_value(REG_DESC_SRC_LO, written, "DESC_SRC_LO after a concurrent write");
      end
      registers.write_okay(REG_DESC_SRC_LO, 0);

      // The interrupt from ERROR alone
      irq_on_error();
      check_idle();
    endtask

    // A bad descriptor sets ERROR.CONFIG, which raises irq while ERROR is enabled
    task irq_on_error();
      bit [31:0] status;
      csw_ccl_job job = new_job(0, 0, 0, 1, "irq");
      place(job, 0, 0);
      run_one(job);
      registers.write_okay(REG_IRQ_ENABLE, 2);
      irq_enable = 2;
      read_status(status);
      if (!status[STATUS_IRQ] || axil_vif.irq !== 1) begin
        csw_log::error($sformatf("no irq with ERROR.CONFIG set, STATUS %h", status));
      end
      registers.write_okay(REG_ERROR, 32'h2);
      read_status(status);
      if (status[STATUS_IRQ] || axil_vif.irq !== 0) begin
        csw_log::error($sformatf("irq stays after ERROR is cleared, STATUS %h", status));
      end
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
      scoreboard.error_base = scoreboard.retired;
    endtask

    // SMOKE
    task test_smoke();
      csw_ccl_job jobs[$];
      bit fg[];
      fg = new[1];
      fg[0] = 1;
      jobs.push_back(mask_job(0, 0, 1, 1, fg, "one pixel"));
      fg = c1_mask();
      jobs.push_back(mask_job(0, 1, 13, 4, fg, "c1 mask"));
      random_blobs(40, 12, 30, fg);
      jobs.push_back(mask_job(3, 0, 40, 12, fg, "random blobs"));
      run_jobs(jobs);
    endtask

    task test_random(int count);
      csw_ccl_job jobs[$];
      for (int i = 0; i < count; i++) jobs.push_back(random_job());
      run_jobs(jobs);
    endtask

    // NAMED MASKS
    task test_masks();
      csw_ccl_job jobs[$];
      bit fg[];
      fg = typical_mask(256, 160, 24, $urandom());
      jobs.push_back(mask_job(0, 1, 256, 160, fg, "typical"));
      jobs.push_back(mask_job(2, 0, 256, 160, fg, "typical"));
      for (int phase = 0; phase < 2; phase++) begin
        for (int connect8 = 0; connect8 < 2; connect8++) begin
          fg = checkerboard(67, 23, phase);
          jobs.push_back(mask_job(connect8 ? 1 : 0, connect8, 67, 23, fg, "checkerboard"));
        end
      end
      for (int vertical = 0; vertical < 2; vertical++) begin
        fg = stripes(90, 30, 2 + vertical, vertical);
        jobs.push_back(mask_job(0, vertical, 90, 30, fg, "stripes"));
      end
      fg = comb(120, 40, 12, 3, 6);
      jobs.push_back(mask_job(3, 0, 120, 40, fg, "comb"));
      jobs.push_back(mask_job(0, 1, 120, 40, fg, "comb"));
      fg = rings(64, 10);
      jobs.push_back(mask_job(0, 0, 64, 64, fg, "rings"));
      jobs.push_back(mask_job(2, 1, 64, 64, fg, "rings"));
      fg = spiral(48);
      jobs.push_back(mask_job(0, 0, 48, 48, fg, "spiral"));
      jobs.push_back(mask_job(1, 1, 48, 48, fg, "spiral"));
      fg = u_shape(40, 30, 4);
      jobs.push_back(mask_job(0, 0, 40, 30, fg, "u shape"));
      fg = c1_mask();
      jobs.push_back(mask_job(0, 1, 13, 4, fg, "c1 mask"));
      jobs.push_back(mask_job(0, 0, 13, 4, fg, "c1 mask"));

      // Independent pixels near the percolation density give many unions a row
      for (int i = 0; i < 8; i++) begin
        int width = $urandom_range(24, 300);
        int height = $urandom_range(8, 60);
        fg = random(width, height, 35 + 5 * (i % 5), $urandom());
        jobs.push_back(mask_job(i % 4, i % 2, width, height, fg, "random pixels"));
      end
      fg = rings(256, 64);
      jobs.push_back(mask_job(0, 0, 256, 256, fg, "deep rings"));
      fg = spiral(200);
      jobs.push_back(mask_job(0, 1, 200, 200, fg, "large spiral"));
      fg = comb(1024, 20, 200, 2, 3);
      jobs.push_back(mask_job(0, 0, 1024, 20, fg, "fine comb"));
      run_jobs(jobs);
    endtask

    // SIZES
    task test_sizes();
      csw_ccl_job jobs[$];
      bit fg[];
      random_blobs(4096, 3, 30, fg);
      jobs.push_back(mask_job(0, 1, 4096, 3, fg, "width 4096"));
      random_blobs(4096, 2, 20, fg);
      jobs.push_back(mask_job(3, 0, 4096, 2, fg, "width 4096"));
      random_blobs(3, 4096, 40, fg);
      jobs.push_back(mask_job(0, 1, 3, 4096, fg, "height 4096"));
      random_blobs(5, 4096, 30, fg);
      jobs.push_back(mask_job(2, 0, 5, 4096, fg, "height 4096"));
      for (int i = 0; i < 2; i++) begin
        fg = new[1];
        fg[0] = i[0];
        jobs.push_back(mask_job(i * 3, i, 1, 1, fg, "1 x 1"));
      end
      fg = new[300 * 120];
      foreach (fg[i]) fg[i] = 1;
      jobs.push_back(mask_job(3, 0, 300, 120, fg, "full ROI"));
      jobs.push_back(mask_job(0, 1, 300, 120, fg, "full ROI"));
      fg = new[4096];
      foreach (fg[i]) fg[i] = 1;
      jobs.push_back(mask_job(0, 0, 4096, 1, fg, "full row"));
      jobs.push_back(mask_job(0, 0, 1, 4096, fg, "full column"));

      run_jobs(jobs);

      // Rows past the top of the address space continue from address 0. The two
      // jobs share memory, so each one is written just before it runs.
      for (int format = 0; format < 4; format += 3) begin
        csw_ccl_job job = new_job(format, 1, 100, 12, "address wrap");
        random_blobs(100, 12, 30, fg);
        job.stride = 24'(128 * job.pixel_bytes());
        job.source = (64'd1 << ADDR_BITS) - 5 * longint'(job.stride) + 6 * format;
        place_destination(job);
        set_mask(job, fg);
        write_image(job);
        run_one(job);
      end
    endtask

    // FILTER AND CAPACITY
    task test_filter();
      csw_ccl_job jobs[$];
      bit fg[];
      for (int i = 0; i < 12; i++) begin
        csw_ccl_job job;
        random_blobs(96, 24, 20, fg);
        job = new_job(i % 4, i % 2, 96, 24, "filter");
        place(job, 0, $urandom_range(0, 8));
        set_mask(job, fg);
        case (i % 6)
          0: job.min_area = 25'($urandom_range(2, 8));
          1: job.capacity = 0;
          2: job.capacity = 24'($urandom_range(1, 4));
          3: begin
            job.min_area = 25'($urandom_range(2, 30));
            job.capacity = 24'($urandom_range(1, 6));
          end
          4: job.min_area = 25'h1FF_FFFF;
          default: job.min_area = 1;
        endcase
        write_image(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);

      // Capacity exactly met and one short
      begin
        csw_ccl_job job;
        int kept;
        jobs.delete();
        random_blobs(64, 16, 20, fg);
        job = mask_job(0, 1, 64, 16, fg, "capacity probe");
        scoreboard.run_model(job);
        kept = int'(job.model.found_count - job.model.filtered_count);
        for (int delta = 0; delta < 2; delta++) begin
          csw_ccl_job copy = new_job(0, 1, 64, 16, "capacity");
          copy.source = job.source;
          copy.stride = job.stride;
          copy.value = job.value;
          copy.lo = job.lo;
          copy.hi = job.hi;
          place_destination(copy);
          copy.capacity = 24'(kept - delta);
          jobs.push_back(copy);
        end
        run_jobs(jobs);
      end

      axi.set_random(0);
      capacity_in_burst();
      axi.set_random(1);
      capacity_in_burst();
    endtask

    // Bars of one to three rows that all end on the last row, so their records
    // leave together after the last row and a capacity can cut a burst short
    task capacity_in_burst();
      csw_ccl_job jobs[$];
      bit fg[];
      int capacities[$] = '{1, 2, 3, 5, 6, 7, 9, 31, 33};
      fg = new[66 * 3];
      for (int x = 0; x < 66; x += 2) begin
        for (int y = 2 - (x / 2) % 3; y < 3; y++) fg[y*66+x] = 1;
      end
      foreach (capacities[i]) begin
        csw_ccl_job job = mask_job(i % 4, i % 2, 66, 3, fg, "capacity inside a burst");
        job.capacity = 24'(capacities[i]);
        if (i % 3 == 2) job.min_area = 2;
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    function void place_destination(csw_ccl_job job);
      longint unsigned records = (longint'(job.width) * job.height + 1) / 2 + 1;
      job.destination = next_destination;
      next_destination += records * RECORD_BYTES + 256;
      job.tag  = next_tag[7:0];
      next_tag = (next_tag % 255) + 1;
    endfunction

    // CAPACITY CUT INSIDE A FOUR-RECORD BURST
    // Bars three rows tall stand at every fourth column with a single pixel of the
    // last row between each two, so every blob ends on the last row and leaves in
    // the final pass. The single pixels are filtered. With awready high one cycle in
    // 64 and wready always high, a burst cannot close while the one ahead waits for
    // its address handshake, so the kept records gather in the open burst up to the
    // end of their 256-byte block and records 8 to 11 leave as one burst. Capacities
    // 10, 11 and 12 end on its second, third and fourth record.
    function csw_ccl_mask_t bars_and_dots(int bars);
      csw_ccl_mask_t fg = new[4 * bars * 3];
      for (int k = 0; k < bars; k++) begin
        for (int y = 0; y < 3; y++) fg[y*4*bars+4*k] = 1;
        fg[2*4*bars+4*k+2] = 1;
      end
      return fg;
    endfunction

    // Output base on a 256-byte boundary, so that record 4m starts a block
    function void place_on_block(csw_ccl_job job);
      place_destination(job);
      job.destination = (job.destination + BURST_BOUNDARY - 1) & ~longint'(BURST_BOUNDARY - 1);
    endfunction

    function csw_ccl_job copy_image(csw_ccl_job job, string name);
      csw_ccl_job copy = new_job(job.format, job.connect8, job.width, job.height, name);
      copy.source = job.source;
      copy.stride = job.stride;
      copy.value = job.value;
      copy.lo = job.lo;
      copy.hi = job.hi;
      copy.min_area = job.min_area;
      return copy;
    endfunction

    task test_capacity_burst();
      int bars = 16;
      int cut_first = 8;  // first record of the burst that is cut
      int width = 4 * bars;
      bit fg[];
      fg = bars_and_dots(bars);
      for (int round = 0; round < 2; round++) begin
        csw_ccl_job jobs[$];
        csw_ccl_job image;
        // Fixed latencies first, then random latencies, read backpressure and
        // write response gaps
        axi.set_random(round);
        axi.aw_ready_every = 64;
        axi.w_ready_every = 1;
        image = mask_job(round ? 3 : 0, round, width, 3, fg, "bars");
        image.min_area = 2;
        for (int capacity = cut_first + 1; capacity <= cut_first + 4; capacity++) begin
          csw_ccl_job job;
          if (capacity == cut_first + 1) begin
            job = copy_image(image, "bursts uncut");
          end else begin
            job = copy_image(image, $sformatf(
                             "cut after record %0d of a burst", capacity - cut_first));
            job.capacity = 24'(capacity);
          end
          place_on_block(job);
          jobs.push_back(job);
        end
        foreach (jobs[i]) run_burst_job(jobs[i], bars, cut_first);
      end
      axi.aw_ready_every = 0;
      axi.w_ready_every = 0;
      axi.set_random(1);
    endtask

    // One job alone, with every byte past its capacity watched on the bus and in memory
    task run_burst_job(csw_ccl_job job, int bars, int cut_first);
      longint unsigned guard_first;
      longint unsigned guard_last;
      bit [255:0] guard[longint unsigned];
      int written;
      int first;
      bit cut = job.capacity < bars;
      string shape = "";

      written = cut ? int'(job.capacity) : bars;
      guard_first = job.destination + longint'(written) * RECORD_BYTES;
      guard_last = job.destination + longint'(bars + 4) * RECORD_BYTES - 1;
      memory.fill_random(guard_first, guard_last);
      for (
          longint unsigned address = guard_first; address <= guard_last; address += BUS_BYTES
      ) begin
        guard[address] = memory.read_beat(address);
      end
      begin
        csw_ccl_region_t region;
        region.first  = guard_first;
        region.last   = guard_last;
        region.reason = {"the bytes past the capacity of ", job.describe()};
        scoreboard.forbidden.push_back(region);
      end
      run_one(job);

      // Model against the mask
      if (job.model.found_count != 2 * bars || job.model.filtered_count != bars ||
          job.model.written_count != written || job.model.capacity_flag != cut) begin
        csw_log::error($sformatf(
                           "the model gives found %0d filtered %0d written %0d capacity %0d for %s",
                           job.model.found_count,
                           job.model.filtered_count,
                           job.model.written_count,
                           job.model.capacity_flag,
                           job.describe()
                           ));
      end

      // Records in memory against the bars, and nothing past them
      for (int k = 0; k < written; k++) begin
        csw_ccl_blob_t bar;
        logic [63:0] words[8];
        bit [255:0] expected;
        longint unsigned column = 4 * k;
        bar.area = 3;
        bar.xmin = column;
        bar.xmax = column;
        bar.ymin = 0;
        bar.ymax = 2;
        bar.sum_x = 3 * column;
        bar.sum_y = 3;
        bar.sum_x2 = 3 * column * column;
        bar.sum_y2 = 5;
        bar.sum_xy = 3 * column;
        bar.sum_value = 0;
        for (int y = 0; y < 3; y++) bar.sum_value += job.value[y*job.width+column];
        csw_ccl_model::pack_record(bar, words);
        for (int half = 0; half < 2; half++) begin
          longint unsigned address = job.destination + k * RECORD_BYTES + half * BUS_BYTES;
          for (int i = 0; i < 4; i++) expected[64*i+:64] = words[4*half+i];
          if (memory.read_beat(address) != expected) begin
            csw_log::error($sformatf(
                               "record %0d half %0d of %s is %h, expected the bar at column %0d",
                               k,
                               half,
                               job.describe(),
                               memory.read_beat(address),
                               column
                               ));
          end
        end
      end
      foreach (guard[address]) begin
        if (memory.read_beat(address) != guard[address]) begin
          csw_log::error($sformatf("beat %h past the capacity of %s was written", address,
                                   job.describe()));
        end
      end

      // The burst that holds record cut_first starts there and, uncut, holds four
      first = 0;
      foreach (job.bursts[i]) begin
        shape = {shape, $sformatf(" %0d", job.bursts[i])};
        if (first == cut_first) begin
          if (cut && (i != job.bursts.size() - 1 || job.bursts[i] != written - cut_first)) begin
            csw_log::error($sformatf("burst at record %0d of %0d records, not the last of %0d",
                                     first, job.bursts[i], written - cut_first));
          end
          if (!cut && job.bursts[i] != 4) begin
            csw_log::error($sformatf("burst at record %0d of %0d records, expected 4", first,
                                     job.bursts[i]));
          end
        end
        if (first < cut_first && first + job.bursts[i] > cut_first) begin
          csw_log::error($sformatf("burst at record %0d of %0d records spans record %0d", first,
                                   job.bursts[i], cut_first));
        end
        first += job.bursts[i];
      end
      if (first != written) begin
        csw_log::error($sformatf("%0d records in bursts, expected %0d", first, written));
      end
      $display("CSW_INFO %s: records by burst%s", job.describe(), shape);
    endtask

    // FULL FRAME OF ONE BLOB
    // Every pixel of a 4,096 x 4,096 ROI is 0xFFFF, the top of its window, so each
    // record field takes the largest value a job can give it. The record is read
    // from memory and compared field by field with the closed-form sums.
    task test_full_frame();
      csw_ccl_job job = new_job(3, 0, MAX_WIDTH, MAX_HEIGHT, "full frame");
      longint unsigned side = MAX_WIDTH;
      longint unsigned line_sum = side * (side - 1) / 2;
      longint unsigned line_squares = (side - 1) * side * (2 * side - 1) / 6;
      longint unsigned values[$];
      int words_of[$];
      int lows[$];
      int widths[$];
      string names[$];
      bit [63:0] used[8];
      bit [63:0] words[8];
      logic [63:0] model_words[8];
      bit [255:0] beat;
      csw_ccl_blob_t blob;
      longint saved_limit = stall_limit;
      longint started;

      place(job, 2 * $urandom_range(0, 15), 32);
      job.lo = 16'hFFFF;
      job.hi = 16'hFFFF;
      job.value = new[side * side];
      foreach (job.value[i]) job.value[i] = 16'hFFFF;
      for (int row = 0; row < job.height; row++) begin
        longint unsigned first = job.row_address(row);
        longint unsigned last = first + 2 * side - 1;
        memory.fill_random(first, last);
        for (longint unsigned address = first & ~longint'(BUS_BYTES - 1); address <= last;
             address += BUS_BYTES) begin
          bit [31:0] strobe = 0;
          for (int i = 0; i < BUS_BYTES; i++) begin
            strobe[i] = address + i >= first && address + i <= last;
          end
          memory.write_beat(address, '1, strobe);
        end
      end

      // Closed forms, and the spec's word and bit of each field
      blob.area = side * side;
      blob.xmin = 0;
      blob.xmax = side - 1;
      blob.ymin = 0;
      blob.ymax = side - 1;
      blob.sum_x = side * line_sum;
      blob.sum_y = side * line_sum;
      blob.sum_x2 = side * line_squares;
      blob.sum_y2 = side * line_squares;
      blob.sum_xy = line_sum * line_sum;
      blob.sum_value = side * side * 64'hFFFF;
      add_field(names, words_of, lows, widths, values, "area", 0, 0, 25, blob.area);
      add_field(names, words_of, lows, widths, values, "xmin", 1, 0, 12, blob.xmin);
      add_field(names, words_of, lows, widths, values, "xmax", 1, 16, 12, blob.xmax);
      add_field(names, words_of, lows, widths, values, "ymin", 1, 32, 12, blob.ymin);
      add_field(names, words_of, lows, widths, values, "ymax", 1, 48, 12, blob.ymax);
      add_field(names, words_of, lows, widths, values, "sum x", 2, 0, 36, blob.sum_x);
      add_field(names, words_of, lows, widths, values, "sum y", 3, 0, 36, blob.sum_y);
      add_field(names, words_of, lows, widths, values, "sum x^2", 4, 0, 48, blob.sum_x2);
      add_field(names, words_of, lows, widths, values, "sum y^2", 5, 0, 48, blob.sum_y2);
      add_field(names, words_of, lows, widths, values, "sum xy", 6, 0, 48, blob.sum_xy);
      add_field(names, words_of, lows, widths, values, "sum of values", 7, 0, 40,
                blob.sum_value);

      axi.set_random(0);
      stall_limit = 4000000;
      started = axi.cycle;
      run_one(job);
      stall_limit = saved_limit;
      $display("CSW_INFO full frame retired %0d cycles after its push", axi.cycle - started);

      // Model against the closed forms
      if (job.model.found_count != 1 || job.model.written_count != 1 ||
          job.model.filtered_count != 0 || job.model.capacity_flag ||
          job.model.label_overflow || !csw_ccl_model::blob_equal(job.model.written[0], blob)) begin
        csw_log::error($sformatf("the model gives %0d records, the first %s, expected %s",
                                 job.model.written_count,
                                 (job.model.written_count > 0) ?
                                     csw_ccl_model::blob_to_string(job.model.written[0]) : "none",
                                 csw_ccl_model::blob_to_string(blob)));
      end

      // The record in memory, field by field
      beat = memory.read_beat(job.destination);
      for (int i = 0; i < 4; i++) words[i] = beat[64*i+:64];
      beat = memory.read_beat(job.destination + BUS_BYTES);
      for (int i = 0; i < 4; i++) words[4+i] = beat[64*i+:64];
      foreach (used[i]) used[i] = 0;
      foreach (names[f]) begin
        bit [63:0] mask = (64'd1 << widths[f]) - 1;
        bit [63:0] seen = (words[words_of[f]] >> lows[f]) & mask;
        int top = -1;
        used[words_of[f]] |= mask << lows[f];
        for (int b = 0; b < widths[f]; b++) if (values[f][b]) top = b;
        if (values[f] > mask) begin
          csw_log::error($sformatf("%s %0d does not fit its %0d bits", names[f], values[f],
                                   widths[f]));
        end
        if (seen != values[f]) begin
          csw_log::error($sformatf("%s in word %0d bits %0d..%0d is %0d, expected %0d", names[f],
                                   words_of[f], lows[f] + widths[f] - 1, lows[f], seen,
                                   values[f]));
        end
        $display("CSW_INFO %s %0d, highest bit %0d of %0d", names[f], values[f], top,
                 widths[f] - 1);
      end
      foreach (words[i]) begin
        if ((words[i] & ~used[i]) != 0) begin
          csw_log::error($sformatf("word %0d is %h, with bits outside its fields", i, words[i]));
        end
      end
      csw_ccl_model::pack_record(blob, model_words);
      foreach (words[i]) begin
        if (words[i] != model_words[i]) begin
          csw_log::error($sformatf("word %0d is %h, the packed closed forms %h", i, words[i],
                                   model_words[i]));
        end
      end
      axi.set_random(1);
    endtask

    function void add_field(ref string names[$], ref int words_of[$], ref int lows[$],
                            ref int widths[$], ref longint unsigned values[$], input string name,
                            input int word, input int low, input int width,
                            input longint unsigned value);
      names.push_back(name);
      words_of.push_back(word);
      lows.push_back(low);
      widths.push_back(width);
      values.push_back(value);
    endfunction

    // ERRORS, EACH FOLLOWED BY A CLEAN JOB
    task test_bad_descriptor();
      csw_ccl_job jobs[$];
      for (int kind = 0; kind < 9; kind++) begin
        csw_ccl_job job = random_job();
        job.name = "bad";
        case (kind)
          0: job.width = 0;
          1: job.width = MAX_WIDTH + 1 + $urandom_range(0, 60000);
          2: job.height = 0;
          3: job.height = MAX_HEIGHT + 1 + $urandom_range(0, 60000);
          4: begin
            job.format = 2'($urandom_range(1, 3));
            job.source |= 1;
          end
          5: begin
            job.format = 2'($urandom_range(1, 3));
            job.stride |= 1;
          end
          6: job.destination += 64'($urandom_range(1, 63));
          7: job.destination += 32;
          default: begin
            job.width  = 0;
            job.height = 0;
          end
        endcase
        jobs.push_back(job);
        jobs.push_back(random_job());
      end
      run_jobs(jobs);
      irq_on_error();
    endtask

    task test_queue_overflow();
      csw_ccl_job jobs[$];
      overflow_queue(6);
      jobs.push_back(random_job());
      run_jobs(jobs);
    endtask

    // Pop every record of jobs already pushed
    task drain(int count);
      int popped = 0;
      longint quiet_since = axi.cycle;
      while (popped < count && axi.cycle - quiet_since < stall_limit) begin
        bit [31:0] status;
        read_status(status);
        for (int i = 0; i < done_count(status); i++) begin
          pop_record();
          popped++;
          check_after_retirement();
          quiet_since = axi.cycle;
        end
        repeat (20) @(posedge axil_vif.clk);
      end
      if (popped < count) csw_log::error($sformatf("%0d of %0d records popped", popped, count));
    endtask

    task test_read_error();
      csw_ccl_job jobs[$];
      for (int i = 0; i < 10; i++) begin
        csw_ccl_job job = random_job();
        int beats = 0;
        int row;
        int row_beat = 0;
        for (int y = 0; y < job.height; y++) beats += job.row_beats(y);
        // Mid-row where a row has several beats, otherwise anywhere
        row = $urandom_range(0, job.height - 1);
        for (int y = 0; y < row; y++) row_beat += job.row_beats(y);
        case (i % 5)
          0: job.read_error_beat = 0;
          1: job.read_error_beat = beats - 1;
          default: begin
            job.read_error_beat = row_beat + $urandom_range(0, job.row_beats(row) - 1);
            if (job.row_beats(row) > 2) begin
              job.read_error_beat = row_beat + $urandom_range(1, job.row_beats(row) - 2);
            end
          end
        endcase
        job.name = "read error";
        jobs.push_back(job);
        jobs.push_back(random_job());
      end
      run_jobs(jobs);
    endtask

    task test_write_error();
      csw_ccl_job jobs[$];
      bit fg[];
      for (int i = 0; i < 8; i++) begin
        csw_ccl_job job;
        random_blobs(80, 30, 25, fg);
        job = mask_job(i % 4, i % 2, 80, 30, fg, "write error");
        scoreboard.run_model(job);
        if (job.model.written_count > 0) begin
          job.write_error_record = (i % 2) ? 0 : $urandom_range(0, job.model.written_count - 1);
        end
        jobs.push_back(job);
        jobs.push_back(random_job());
      end
      run_jobs(jobs);
    endtask

    // A 4,096-wide checkerboard in 4-connectivity runs out of labels in row 0
    task test_label_overflow();
      csw_ccl_job jobs[$];
      bit fg[];
      axi.set_random(1);
      fg = checkerboard(4096, 4, 0);
      jobs.push_back(mask_job(0, 0, 4096, 4, fg, "overflow checkerboard"));
      jobs.push_back(random_job());
      fg = checkerboard(2048, 2, 0);
      jobs.push_back(mask_job(0, 0, 2048, 2, fg, "pool-size checkerboard"));
      jobs.push_back(random_job());
      fg = checkerboard(2050, 2, 0);
      jobs.push_back(mask_job(0, 0, 2050, 2, fg, "checkerboard one label short"));
      jobs.push_back(random_job());

      // A job that ends with every label live, right ahead of one that needs them all
      for (int i = 0; i < 2; i++) begin
        fg = checkerboard(2048, 1, 0);
        jobs.push_back(mask_job(0, 0, 2048, 1, fg, "full pool at the end"));
        fg = checkerboard(2048, 2, 0);
        jobs.push_back(mask_job(0, 0, 2048, 2, fg, "pool-size checkerboard"));
      end
      // Blobs first, then a checkerboard of 1,200 runs a row: the overflow comes in
      // row 2, after some blobs are written, and once more behind a read error in row 3
      random_blobs(2400, 6, 8, fg);
      for (int y = 2; y < 6; y++) for (int x = 0; x < 2400; x++) fg[y*2400+x] = x[0] ^ y[0];
      jobs.push_back(mask_job(0, 0, 2400, 6, fg, "late overflow"));
      jobs.push_back(mask_job(3, 0, 2400, 6, fg, "late overflow and read error"));
      jobs[$].read_error_beat = 3 * jobs[$].row_beats(0) + 20;
      jobs.push_back(mask_job(3, 0, 2400, 6, fg, "read error before overflow"));
      jobs[$].read_error_beat = jobs[$].row_beats(0) + 20;
      jobs.push_back(random_job());
      run_jobs(jobs);
      foreach (jobs[i]) begin
        if (jobs[i].name == "overflow checkerboard" || jobs[i].name == "checkerboard one label short"
            || jobs[i].name == "late overflow") begin
          if (!jobs[i].model.label_overflow) begin
            csw_log::error($sformatf("the model finds no overflow in %s", jobs[i].describe()));
          end
        end
        if (jobs[i].name == "pool-size checkerboard" && jobs[i].model.label_overflow) begin
          csw_log::error($sformatf("the model finds an overflow in %s", jobs[i].describe()));
        end
        if (jobs[i].good && jobs[i].model.label_overflow) begin
          $display("CSW_INFO %s: overflow after %0d blobs", jobs[i].describe(),
                   jobs[i].model.found_count);
        end
      end

      // Wide random masks near the three-row label bound, where the step order
      // alone decides whether the pool runs out
      jobs.delete();
      for (int i = 0; i < 6; i++) begin
        int width = $urandom_range(3000, 4096);
        fg = random(width, $urandom_range(3, 8), 40 + 5 * (i % 3), $urandom());
        jobs.push_back(mask_job(
                       i % 2 ? 3 : 0, i % 2, width, fg.size() / width, fg, "near the label bound"));
      end
      run_jobs(jobs);
      foreach (jobs[i]) begin
        $display("CSW_INFO %s: %0d blobs, peak live %0d, overflow %0d", jobs[i].describe(),
                 jobs[i].model.found_count, jobs[i].model.peak_live, jobs[i].model.label_overflow);
      end

      // The same pairs back to back with no backpressure
      axi.set_random(0);
      jobs.delete();
      for (int i = 0; i < 2; i++) begin
        fg = checkerboard(2048, 1, 0);
        jobs.push_back(mask_job(0, 0, 2048, 1, fg, "full pool at the end"));
        fg = checkerboard(2048, 2, 0);
        jobs.push_back(mask_job(0, 0, 2048, 2, fg, "pool-size checkerboard"));
      end
      run_jobs(jobs);
      foreach (jobs[i]) begin
        if (jobs[i].model.label_overflow) begin
          csw_log::error($sformatf("the model finds an overflow in %s", jobs[i].describe()));
        end
      end
    endtask

    // Every error case, each followed by a clean job, with ERROR and STATUS
    // compared after every retirement and never cleared in between
    task test_errors();
      csw_ccl_job jobs[$];
      csw_ccl_job job;
      bit fg[];
      bit [31:0] value;
      bit [31:0] error_bits;
      bit [1:0] response;
      int address;
      axi.set_random(1);
      registers.write_okay(REG_IRQ_ENABLE, 2);
      irq_enable = 2;

      // Bad descriptor
      job = random_job();
      job.name = "bad";
      job.destination += 32;
      jobs.push_back(job);
      jobs.push_back(random_job());
      run_jobs(jobs);
      expect_error_bit(1, "a bad descriptor");

      // Full queue
      overflow_queue(1);
      jobs.delete();
      jobs.push_back(random_job());
      run_jobs(jobs);
      expect_error_bit(0, "a full queue");

      // Read error in the middle of a row
      random_blobs(600, 12, 30, fg);
      job = mask_job(3, 1, 600, 12, fg, "read error mid-row");
      job.read_error_beat = job.row_beats(0) + job.row_beats(1) + job.row_beats(2) +
          job.row_beats(3) / 2;
      jobs.delete();
      jobs.push_back(job);
      jobs.push_back(random_job());
      run_jobs(jobs);
      expect_error_bit(2, "a read error");

      // Write error
      random_blobs(80, 30, 25, fg);
      job = mask_job(1, 0, 80, 30, fg, "write error");
      scoreboard.run_model(job);
      if (job.model.written_count == 0) csw_log::error("write error job writes no record");
      job.write_error_record = $urandom_range(0, job.model.written_count - 1);
      jobs.delete();
      jobs.push_back(job);
      jobs.push_back(random_job());
      run_jobs(jobs);
      expect_error_bit(3, "a write error");

      // Label overflow
      fg = checkerboard(4096, 4, 0);
      jobs.delete();
      jobs.push_back(mask_job(0, 0, 4096, 4, fg, "overflow checkerboard"));
      jobs.push_back(random_job());
      run_jobs(jobs);
      expect_error_bit(4, "a label overflow");

      // Unmapped register, which sets no ERROR bit
      address = $urandom_range('h214, 'hFFC) & ~3;
      registers.read(address, value, response);
      if (response != RESP_SLVERR || value != 0) begin
        csw_log::error($sformatf(
                           "unmapped read %h answered %0d data %h", address, response, value));
      end
      registers.write('h128, $urandom(), 4'hF, response);
      if (response != RESP_SLVERR) begin
        csw_log::error($sformatf("unmapped write 128 answered %0d", response));
      end
      registers.read_okay(REG_ERROR, error_bits);
      scoreboard.coverage.event_cg.sample(EVENT_UNMAPPED_READ, error_bits[4:0]);
      scoreboard.coverage.event_cg.sample(EVENT_UNMAPPED_WRITE, error_bits[4:0]);
      jobs.delete();
      jobs.push_back(random_job());
      run_jobs(jobs);
      registers.expect_value(REG_ERROR, 32'h1F, "ERROR after every error case");

      // Each bit clears alone
      for (int bit_index = 0; bit_index < 5; bit_index++) begin
        registers.write_okay(REG_ERROR, 32'(1) << bit_index);
        registers.expect_value(REG_ERROR, 32'h1F & ~((32'd2 << bit_index) - 1), $sformatf(
                               "ERROR after clearing bit %0d", bit_index));
      end
      scoreboard.error_base = scoreboard.retired;
      scoreboard.queue_overflow_expected = 0;
      repeat (2) @(posedge axil_vif.clk);
      if (axil_vif.irq !== 0) csw_log::error("irq high with every ERROR bit clear");
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
    endtask

    task expect_error_bit(int bit_index, string cause);
      bit [31:0] error_bits;
      registers.read_okay(REG_ERROR, error_bits);
      if (!error_bits[bit_index]) begin
        csw_log::error($sformatf("ERROR %h after %s and a clean job", error_bits, cause));
      end
    endtask

    task test_unmapped();
      csw_ccl_job jobs[$];
      for (int i = 0; i < 6; i++) begin
        bit [31:0] value;
        bit [1:0] response;
        int address = $urandom_range('h214, 'hFFC) & ~3;
        if (i % 2) begin
          registers.read(address, value, response);
          scoreboard.coverage.event_cg.sample(EVENT_UNMAPPED_READ, 0);
          if (response != RESP_SLVERR || value != 0) begin
            csw_log::error($sformatf(
                               "unmapped read %h answered %0d data %h", address, response, value));
          end
        end else begin
          scoreboard.coverage.event_cg.sample(EVENT_UNMAPPED_WRITE, 0);
          registers.write(address, $urandom(), 4'hF, response);
          if (response != RESP_SLVERR) begin
            csw_log::error($sformatf("unmapped write %h answered %0d", address, response));
          end
        end
        jobs.delete();
        jobs.push_back(random_job());
        run_jobs(jobs);
      end
    endtask

    // CORNER CASES
    // Row 0 holds 1,000 single pixels in its right half and row 1 holds 1,024 single
    // pixels left of them, so every class of row 0 is still live while row 1 takes
    // fresh labels, and the 25th of them finds the pool of 1,024 exhausted.
    function csw_ccl_mask_t second_row_overflow_mask();
      csw_ccl_mask_t fg = new[4096 * 2];
      for (int i = 0; i < 1000; i++) fg[2096+2*i] = 1;
      for (int i = 0; i < 1024; i++) fg[4096+2*i] = 1;
      return fg;
    endfunction

    // Row 0 holds a comb of teeth single pixels and then isolated single pixels, and
    // row 1 one run under the comb, so row 1 joins teeth classes and completes the
    // isolated ones.
    function csw_ccl_mask_t union_row_mask(int teeth, int isolated);
      csw_ccl_mask_t fg = new[1400 * 2];
      for (int i = 0; i < teeth; i++) fg[2*i] = 1;
      for (int i = 0; i < isolated; i++) fg[700+2*i] = 1;
      for (int x = 0; x <= 2 * (teeth - 1); x++) fg[1400+x] = 1;
      return fg;
    endfunction

    task clear_errors();
      registers.write_okay(REG_ERROR, 32'h1F);
      scoreboard.error_base = scoreboard.retired;
      scoreboard.queue_overflow_expected = 0;
    endtask

    function int unmapped_address();
      case ($urandom_range(0, 3))
        0: return $urandom_range('h01C, 'h0FC) & ~3;
        1: return $urandom_range('h128, 'h17C) & ~3;
        2: return $urandom_range('h184, 'h1FC) & ~3;
        default: return $urandom_range('h214, 'hFFC) & ~3;
      endcase
    endfunction

    // One error bit set alone, then an unmapped read and write, which answer
    // SLVERR and leave ERROR as it was
    task unmapped_with_error(csw_ccl_job job, int bit_index, string cause);
      bit [31:0] set_bits;
      bit [31:0] kept_bits;
      bit [31:0] value;
      bit [1:0] response;
      int address;
      clear_errors();
      run_one(job);
      registers.read_okay(REG_ERROR, set_bits);
      if (set_bits != 32'(1) << bit_index) begin
        csw_log::error($sformatf("ERROR %h after %s alone", set_bits, cause));
      end
      address = unmapped_address();
      registers.read(address, value, response);
      if (response != RESP_SLVERR || value != 0) begin
        csw_log::error($sformatf(
                           "unmapped read %h answered %0d data %h", address, response, value));
      end
      scoreboard.coverage.event_cg.sample(EVENT_UNMAPPED_READ, set_bits[4:0]);
      address = unmapped_address();
      registers.write(address, $urandom(), 4'hF, response);
      if (response != RESP_SLVERR) begin
        csw_log::error($sformatf("unmapped write %h answered %0d", address, response));
      end
      scoreboard.coverage.event_cg.sample(EVENT_UNMAPPED_WRITE, set_bits[4:0]);
      registers.read_okay(REG_ERROR, kept_bits);
      if (kept_bits != set_bits) begin
        csw_log::error($sformatf(
                           "ERROR %h after unmapped accesses, was %h after %s", kept_bits, set_bits, cause
                           ));
      end
    endtask

    task test_corners();
      csw_ccl_job jobs[$];
      csw_ccl_job job;
      bit fg[];
      int teeth[6] = '{300, 300, 300, 300, 2, 4};
      int isolated[6] = '{0, 1, 4, 300, 300, 300};
      axi.set_random(1);

      // Label overflow in row 1 in both connectivities, once behind a read error in
      // row 1 that comes after the overflowing step
      fg = second_row_overflow_mask();
      jobs.push_back(mask_job(0, 0, 4096, 2, fg, "overflow in row 1"));
      jobs.push_back(mask_job(2, 1, 4096, 2, fg, "overflow in row 1"));
      job = mask_job(0, 1, 4096, 2, fg, "overflow in row 1 and read error");
      job.read_error_beat = job.row_beats(0) + 40;
      jobs.push_back(job);
      jobs.push_back(random_job());
      run_jobs(jobs);
      for (int i = 0; i < 3; i++) begin
        if (jobs[i].model.overflow_row != 1 || !jobs[i].model.label_overflow) begin
          csw_log::error($sformatf("the model puts the overflow of %s in row %0d",
                                       jobs[i].describe(), jobs[i].model.overflow_row));
        end
      end
      if (jobs[2].error_kind() != KIND_READ_OVERFLOW) begin
        csw_log::error($sformatf("%s ended as kind %0d", jobs[2].describe(),
                                     jobs[2].error_kind()));
      end

      // Rows of 256 unions or more with few to many completions, and rows of 256
      // completions with one or a few unions
      jobs.delete();
      foreach (teeth[i]) begin
        fg = union_row_mask(teeth[i], isolated[i]);
        jobs.push_back(mask_job(i % 4, i % 2, 1400, 2, fg, "unions in one row"));
      end
      run_jobs(jobs);
      foreach (jobs[i]) begin
        if (jobs[i].model.unions[1] != teeth[i] - 1 ||
            jobs[i].model.completions[1] != isolated[i]) begin
          csw_log::error($sformatf("the model finds %0d unions and %0d completions in row 1 of %s",
                                       jobs[i].model.unions[1], jobs[i].model.completions[1],
                                       jobs[i].describe()));
        end
      end

      // Capacity 0 with nothing found and with every blob filtered, and a capacity
      // met exactly while some blobs are filtered
      jobs.delete();
      fg = new[64 * 8];
      job = mask_job(1, 0, 64, 8, fg, "capacity 0, empty mask");
      job.capacity = 0;
      jobs.push_back(job);
      random_blobs(64, 8, 30, fg);
      job = mask_job(0, 1, 64, 8, fg, "capacity 0, all filtered");
      job.capacity = 0;
      job.min_area = 25'h1FF_FFFF;
      jobs.push_back(job);
      for (int attempt = 0; attempt < 20; attempt++) begin
        int kept;
        random_blobs(64, 16, 30, fg);
        job = mask_job(3, attempt % 2, 64, 16, fg, "capacity met, some filtered");
        job.min_area = 3;
        scoreboard.run_model(job);
        kept = int'(job.model.found_count - job.model.filtered_count);
        if (kept > 0 && job.model.filtered_count > 0) begin
          job.capacity = 24'(kept);
          break;
        end
      end
      jobs.push_back(job);
      run_jobs(jobs);
      if (jobs[0].model.found_count != 0 || jobs[1].model.found_count == 0 ||
          jobs[1].model.filtered_count != jobs[1].model.found_count ||
          jobs[2].model.filtered_count == 0 ||
          jobs[2].model.found_count - jobs[2].model.filtered_count != jobs[2].capacity) begin
        csw_log::error("a capacity job missed its case");
      end

      // Unmapped accesses while each job error bit is set alone
      job = random_job();
      job.destination += 32;
      unmapped_with_error(job, 1, "a bad descriptor");
      random_blobs(300, 10, 30, fg);
      job = mask_job(1, 1, 300, 10, fg, "read error");
      job.read_error_beat = job.row_beats(0) * 4 + 1;
      unmapped_with_error(job, 2, "a read error");
      random_blobs(80, 30, 25, fg);
      job = mask_job(2, 0, 80, 30, fg, "write error");
      scoreboard.run_model(job);
      if (job.model.written_count == 0) csw_log::error("write error job writes no record");
      job.write_error_record = $urandom_range(0, job.model.written_count - 1);
      unmapped_with_error(job, 3, "a write error");
      fg = checkerboard(4096, 1, 0);
      unmapped_with_error(mask_job(0, 0, 4096, 1, fg, "overflow checkerboard"), 4,
                          "a label overflow");
      clear_errors();
    endtask

    // BACK TO BACK
    // Every format in both connectivities, under random backpressure
    task test_mixed();
      csw_ccl_job jobs[$];
      bit fg[];
      for (int i = 0; i < 20; i++) begin
        int format = i % 4;
        bit connect8 = (i / 4) % 2;
        case (i % 5)
          0: begin
            fg = typical_mask(200, 48, 6, $urandom());
            jobs.push_back(mask_job(format, connect8, 200, 48, fg, "typical"));
          end
          1: begin
            fg = checkerboard(60, 12, i % 2);
            jobs.push_back(mask_job(format, connect8, 60, 12, fg, "checkerboard"));
          end
          default: jobs.push_back(random_job(format, connect8));
        endcase
      end
      axi.set_random(1);
      run_jobs_on_irq(jobs);
    endtask

    // Push while there is room and pop every record when irq rises. Records that
    // retire while another waits share its interrupt, so irq may rise fewer times
    // than there are records, never more, and it may fall only when a pop empties
    // the completion queue.
    task run_jobs_on_irq(csw_ccl_job jobs[$]);
      int pushed = 0;
      int popped = 0;
      int rises_before = axi.irq_rises;
      int episodes = 0;
      longint pop_cycles[$];
      longint quiet_since = axi.cycle;
      axi.irq_fall_cycles.delete();
      registers.write_okay(REG_IRQ_ENABLE, 1);
      irq_enable = 1;
      while (popped < jobs.size()) begin
        bit [31:0] status;
        if (axil_vif.irq) begin
          read_status(status);
          if (done_count(status) == 0 || !status[STATUS_IRQ]) begin
            csw_log::error($sformatf("irq high, STATUS %h", status));
          end
          // Pop until STATUS shows an empty queue, which ends this interrupt
          episodes++;
          while (done_count(
              status
          ) > 0) begin
            for (int i = 0; i < done_count(status); i++) begin
              pop_record();
              pop_cycles.push_back(axi.cycle);
              popped++;
              check_after_retirement();
            end
            read_status(status);
          end
          // irq follows DONE_COUNT one cycle late
          repeat (2) @(posedge axil_vif.clk);
          quiet_since = axi.cycle;
          continue;
        end
        if (pushed < jobs.size() && pushed - popped < outstanding_limit) begin
          read_status(status);
          if (!status[STATUS_DESC_FULL]) begin
            push(jobs[pushed]);
            pushed++;
            quiet_since = axi.cycle;
            continue;
          end
        end
        if (axi.cycle - quiet_since > stall_limit) begin
          csw_log::error(
              $sformatf(
              "no interrupt for %0d cycles, %0d of %0d jobs done", stall_limit, popped, jobs.size()
              ));
          break;
        end
        @(posedge axil_vif.clk);
      end
      repeat (4) @(posedge axil_vif.clk);
      $display("CSW_INFO %0d records, %0d interrupts, %0d falls, %0d records shared one", popped,
               axi.irq_rises - rises_before, axi.irq_fall_cycles.size(), popped - episodes);
      // A pop that empties the queue while a job retires can make irq fall and
      // rise inside one service, so only a range is exact
      if (axi.irq_rises - rises_before < episodes) begin
        csw_log::error(
            $sformatf("%0d interrupts for %0d services", axi.irq_rises - rises_before, episodes));
      end
      if (axi.irq_rises - rises_before > popped) begin
        csw_log::error($sformatf(
                           "%0d interrupts for %0d records", axi.irq_rises - rises_before, popped));
      end
      foreach (axi.irq_fall_cycles[i]) begin
        bit near_pop = 0;
        foreach (pop_cycles[j]) begin
          if (axi.irq_fall_cycles[i] >= pop_cycles[j] - 4 && axi.irq_fall_cycles[i] <= pop_cycles[j] + 4) begin
            near_pop = 1;
          end
        end
        if (!near_pop) begin
          csw_log::error($sformatf(
                             "irq fell at cycle %0d with no pop near it", axi.irq_fall_cycles[i]));
        end
      end
      if (axil_vif.irq) csw_log::error("irq high with every record popped");
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
    endtask

    // MEASUREMENTS
    // Cycles run from the first read address handshake to the retirement, both
    // counted. DONE_COUNT rises one cycle before irq does.
    task measure_job(csw_ccl_job job, string name, real target, bit latency_too);
      real throughput;
      longint cycles;
      longint latency;
      axi.set_random(0);
      stall_limit = 2000000;
      registers.write_okay(REG_IRQ_ENABLE, 1);
      irq_enable = 1;
      axi.clear_measurement();
      run_one(job);
      registers.write_okay(REG_IRQ_ENABLE, 0);
      irq_enable = 0;
      if (axi.irq_rise_cycle < 0 || axi.first_ar_cycle < 0) begin
        csw_log::error($sformatf("%s: no read or no interrupt seen", name));
        return;
      end
      cycles = axi.irq_rise_cycle - 1 - axi.first_ar_cycle + 1;
      throughput = real'(longint'(job.width) * job.height) / real'(cycles);
      $display("CSW_MEASURE ccl-%s %.3f pixels/cycle over %0d cycles target %.1f", name,
               throughput, cycles, target);
      if (throughput < target) begin
        csw_log::error($sformatf("%s %.3f pixels/cycle below %.1f", name, throughput, target));
      end
      if (latency_too) begin
        latency = axi.irq_rise_cycle - 1 - axi.last_beat_cycle;
        $display("CSW_MEASURE ccl-%s-completion %0d cycles target 400", name, latency);
        if (latency > 400) begin
          csw_log::error(
              $sformatf(
              "%s completion %0d cycles after the last pixel beat, above 400", name, latency));
        end
      end
    endtask

    task test_measure_typical();
      for (int seed = 1; seed <= 3; seed++) begin
        csw_ccl_job job;
        job = new_job(0, 1, 1024, 1024, "typical mask");
        place(job, 0, 0);
        job.lo = 128;
        job.hi = 255;
        job.value = typical(1024, 1024, 200, seed);
        write_image(job);
        scoreboard.sample_rows = 1;
        measure_job(job, $sformatf("typical-seed%0d", seed), 14.0, 1);
        $display("CSW_INFO typical mask seed %0d: %0d blobs, %0d runs in the busiest row", seed,
                 job.model.found_count, max_of(job.model.runs));
      end
    endtask

    task test_measure_checkerboard();
      bit fg[];
      for (int connect8 = 0; connect8 < 2; connect8++) begin
        csw_ccl_job job;
        fg  = checkerboard(512, 512, 0);
        job = new_job(0, connect8, 512, 512, "checkerboard");
        place(job, 0, 0);
        job.lo = 128;
        job.hi = 255;
        job.value = new[fg.size()];
        foreach (fg[i]) job.value[i] = fg[i] ? 255 : 0;
        write_image(job);
        measure_job(job, connect8 ? "checkerboard-8" : "checkerboard-4", 0.9, 0);
      end
    endtask

    function int max_of(int unsigned values[]);
      int result = 0;
      foreach (values[i]) if (values[i] > result) result = values[i];
      return result;
    endfunction
  endclass

endpackage
