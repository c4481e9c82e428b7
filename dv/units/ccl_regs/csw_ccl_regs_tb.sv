`timescale 1ns / 1ps

module tb #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter MAX_WIDTH = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter LABELS = 1024,
    parameter SCENARIO = 0
) ();
  import csw_register_pkg::*;

  localparam SCENARIO_ACCESS = 0;
  localparam SCENARIO_QUEUE = 1;
  localparam SCENARIO_DISPATCH = 2;
  localparam SCENARIO_CHECK = 3;
  localparam SCENARIO_DONE = 4;
  localparam SCENARIO_RESET = 5;
  localparam SCENARIO_RANDOM = 6;
  localparam SCENARIO_OVERLAP = 7;

  localparam QUEUE_DEPTH = 8;
  localparam DONE_DEPTH = 8;
  localparam WATCHDOG_CYCLES = 400000;
  localparam DISPATCH_LIMIT = 4;

  // REGISTER OFFSETS
  localparam [11:0] ID = 12'h000;
  localparam [11:0] VERSION = 12'h004;
  localparam [11:0] CAPS0 = 12'h008;
  localparam [11:0] CAPS1 = 12'h00C;
  localparam [11:0] IRQ_ENABLE = 12'h010;
  localparam [11:0] STATUS = 12'h014;
  localparam [11:0] ERROR = 12'h018;
  localparam [11:0] DESC_CTRL = 12'h100;
  localparam [11:0] DESC_SRC_LO = 12'h104;
  localparam [11:0] DESC_SRC_HI = 12'h108;
  localparam [11:0] DESC_STRIDE = 12'h10C;
  localparam [11:0] DESC_ROI = 12'h110;
  localparam [11:0] DESC_DST_LO = 12'h114;
  localparam [11:0] DESC_DST_HI = 12'h118;
  localparam [11:0] DESC_WINDOW = 12'h11C;
  localparam [11:0] DESC_MIN_AREA = 12'h120;
  localparam [11:0] DESC_CAPACITY = 12'h124;
  localparam [11:0] DESC_PUSH = 12'h180;
  localparam [11:0] DONE_HEAD = 12'h200;
  localparam [11:0] DONE_POP = 12'h204;
  localparam [11:0] DONE_FOUND = 12'h208;
  localparam [11:0] DONE_WRITTEN = 12'h20C;
  localparam [11:0] DONE_FILTERED = 12'h210;

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.3 clk = !clk;

  // DUT SIGNALS
  csw_axil_if bus (.clk(clk));
  wire        irq;

  wire        job_push;
  wire        job_empty;
  wire [ 1:0] job_format;
  wire [39:0] job_src_base;
  wire [23:0] job_src_stride;
  wire [15:0] job_width;
  wire [15:0] job_height;
  wire        job_connect8;
  wire [15:0] job_window_lo;
  wire [15:0] job_window_hi;
  wire [24:0] job_min_area;
  wire [23:0] job_capacity;
  wire [39:0] job_dst_base;
  reg  [ 3:0] unit_ready = 4'hF;
  reg         labels_init_done = 0;
  reg         retire_valid = 0;
  reg         retire_read_error = 0;
  reg         retire_write_error = 0;
  reg         retire_label_overflow = 0;
  reg         retire_capacity = 0;
  reg  [23:0] retire_found = 0;
  reg  [23:0] retire_written = 0;
  reg  [23:0] retire_filtered = 0;

  csw_ccl_regs #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .LABELS(LABELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(bus.awaddr),
      .s_axil_awprot(bus.awprot),
      .s_axil_awvalid(bus.awvalid),
      .s_axil_awready(bus.awready),
      .s_axil_wdata(bus.wdata),
      .s_axil_wstrb(bus.wstrb),
      .s_axil_wvalid(bus.wvalid),
      .s_axil_wready(bus.wready),
      .s_axil_bresp(bus.bresp),
      .s_axil_bvalid(bus.bvalid),
      .s_axil_bready(bus.bready),
      .s_axil_araddr(bus.araddr),
      .s_axil_arprot(bus.arprot),
      .s_axil_arvalid(bus.arvalid),
      .s_axil_arready(bus.arready),
      .s_axil_rdata(bus.rdata),
      .s_axil_rresp(bus.rresp),
      .s_axil_rvalid(bus.rvalid),
      .s_axil_rready(bus.rready),
      .irq(irq),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_format(job_format),
      .job_src_base(job_src_base),
      .job_src_stride(job_src_stride),
      .job_width(job_width),
      .job_height(job_height),
      .job_connect8(job_connect8),
      .job_window_lo(job_window_lo),
      .job_window_hi(job_window_hi),
      .job_min_area(job_min_area),
      .job_capacity(job_capacity),
      .job_dst_base(job_dst_base),
      .fetch_job_ready(unit_ready[0]),
      .runs_job_ready(unit_ready[1]),
      .walk_job_ready(unit_ready[2]),
      .out_job_ready(unit_ready[3]),
      .labels_init_done(labels_init_done),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_label_overflow(retire_label_overflow),
      .retire_capacity(retire_capacity),
      .retire_found(retire_found),
      .retire_written(retire_written),
      .retire_filtered(retire_filtered)
  );

  // ERRORS AND WATCHDOG
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("CSW_ERROR watchdog expired at cycle %0d", cycle);
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------

  typedef struct {
    bit        connect8;
    bit [1:0]  format;
    bit [7:0]  tag;
    bit [39:0] src;
    bit [23:0] stride;
    bit [15:0] width;
    bit [15:0] height;
    bit [39:0] dst;
    bit [15:0] lo;
    bit [15:0] hi;
    bit [24:0] min_area;
    bit [23:0] capacity;
  } desc_t;

  typedef struct {
    bit [7:0]  tag;
    bit        config_error;
    bit        read_error;
    bit        write_error;
    bit        label_overflow;
    bit        capacity;
    bit [23:0] found;
    bit [23:0] written;
    bit [23:0] filtered;
  } record_t;

  desc_t     shadow;
  bit [ 1:0] model_irq_enable;
  bit [ 4:0] model_error;
  desc_t     model_queue[$];
  record_t   model_pending[$];
  record_t   model_done[$];
  bit        model_irq;
  int        dispatch_count;
  int        retire_count;
  int        stall_cycles;

  function automatic void model_reset();
    shadow = '{default: 0};
    model_irq_enable = 0;
    model_error = 0;
    model_queue.delete();
    model_pending.delete();
    model_done.delete();
    model_irq = 0;
    stall_cycles = 0;
  endfunction

  // DESCRIPTOR CHECK
  function automatic bit expect_bad(input desc_t d);
    int pixel_bytes;
    pixel_bytes = (d.format == 0) ? 1 : 2;
    if (d.width == 0 || d.width > MAX_WIDTH || d.height == 0 || d.height > MAX_HEIGHT) return 1;
    if ((d.src % pixel_bytes) != 0 || (d.stride % pixel_bytes) != 0) return 1;
    if ((d.dst % 64) != 0) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] byte_merge(input bit [31:0] old_word, input bit [31:0] new_word,
                                           input bit [3:0] strobe);
    bit [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[i*8+:8] = strobe[i] ? new_word[i*8+:8] : old_word[i*8+:8];
    end
    return result;
  endfunction

  function automatic bit model_irq_condition();
    return (model_irq_enable[0] && model_done.size() != 0) ||
        (model_irq_enable[1] && model_error != 0);
  endfunction

  function automatic bit [31:0] head_word(input record_t r);
    return {
      16'd0,
      r.tag,
      1'b0,
      r.capacity,
      r.label_overflow,
      r.write_error,
      r.read_error,
      r.config_error,
      1'b0,
      1'b1
    };
  endfunction

  // Expected read, with the mapped flag in bit 32.
  function automatic bit [32:0] model_read(input bit [11:0] addr);
    bit [31:0] value;
    bit mapped;
    bit waiting;
    mapped = 1;
    value = 0;
    waiting = (model_done.size() != 0);
    case ({addr[11:2], 2'b00})
      ID: value = 32'h4353_434C;
      VERSION: value = 32'h0001_0000;
      CAPS0: value = {8'd0, 8'(LANES), 16'(LABELS)};
      CAPS1: value = {16'(MAX_HEIGHT), 16'(MAX_WIDTH)};
      IRQ_ENABLE: value = {30'd0, model_irq_enable};
      STATUS:
      value = {
        7'd0,
        model_irq,
        4'd0,
        4'(model_done.size()),
        4'd0,
        4'(model_queue.size()),
        5'd0,
        model_queue.size() == QUEUE_DEPTH,
        model_pending.size() != 0,
        labels_init_done
      };
      ERROR: value = {27'd0, model_error};
      DESC_CTRL: value = {8'd0, shadow.tag, 12'd0, shadow.format, 1'b0, shadow.connect8};
      DESC_SRC_LO: value = shadow.src[31:0];
      DESC_SRC_HI: value = {24'd0, shadow.src[39:32]};
      DESC_STRIDE: value = {8'd0, shadow.stride};
      DESC_ROI: value = {shadow.height, shadow.width};
      DESC_DST_LO: value = shadow.dst[31:0];
      DESC_DST_HI: value = {24'd0, shadow.dst[39:32]};
      DESC_WINDOW: value = {shadow.hi, shadow.lo};
      DESC_MIN_AREA: value = {7'd0, shadow.min_area};
      DESC_CAPACITY: value = {8'd0, shadow.capacity};
      DESC_PUSH, DONE_POP: value = 0;
      DONE_HEAD: value = waiting ? head_word(model_done[0]) : 32'd0;
      DONE_FOUND: value = waiting ? {8'd0, model_done[0].found} : 32'd0;
      DONE_WRITTEN: value = waiting ? {8'd0, model_done[0].written} : 32'd0;
      DONE_FILTERED: value = waiting ? {8'd0, model_done[0].filtered} : 32'd0;
      default: mapped = 0;
    endcase
    return {mapped, value};
  endfunction

  // Register write effect. Push, pop and the W1C mask are returned so that
  // the monitor orders them against the other events of the edge.
  function automatic void model_write(input bit [11:0] addr, input bit [31:0] data,
                                      input bit [3:0] strobe, output bit push, output bit pop,
                                      output bit [4:0] clear);
    bit [32:0] old;
    bit [31:0] merged;
    old = model_read(addr);
    merged = byte_merge(old[31:0], data, strobe);
    push = 0;
    pop = 0;
    clear = 0;
    case ({addr[11:2], 2'b00})
      IRQ_ENABLE: model_irq_enable = merged[1:0];
      ERROR: clear = data[4:0] & {5{strobe[0]}};
      DESC_CTRL: begin
        shadow.connect8 = merged[0];
        shadow.format = merged[3:2];
        shadow.tag = merged[23:16];
      end
      DESC_SRC_LO: shadow.src[31:0] = merged;
      DESC_SRC_HI: shadow.src[39:32] = merged[7:0];
      DESC_STRIDE: shadow.stride = merged[23:0];
      DESC_ROI: begin
        shadow.width  = merged[15:0];
        shadow.height = merged[31:16];
      end
      DESC_DST_LO: shadow.dst[31:0] = merged;
      DESC_DST_HI: shadow.dst[39:32] = merged[7:0];
      DESC_WINDOW: begin
        shadow.lo = merged[15:0];
        shadow.hi = merged[31:16];
      end
      DESC_MIN_AREA: shadow.min_area = merged[24:0];
      DESC_CAPACITY: shadow.capacity = merged[23:0];
      DESC_PUSH: push = (strobe != 0);
      DONE_POP: pop = (strobe != 0);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // CYCLE MONITOR
  // Inputs change at the falling edge. Shortly after it the monitor knows
  // every event of the next rising edge and applies them to the model in
  // the order that holds where requests meet.
  // ---------------------------------------------------------------------

  csw_register_unit_driver driver;
  csw_write_monitor writes;
  bit        read_snapshot_due = 0;
  bit [11:0] read_addr;
  bit        disable_liveness = 0;

  function automatic void check_job_fields(input desc_t d);
    bit bad;
    bad = expect_bad(d);
    if (job_empty !== bad)
      fail($sformatf("job_empty %0b, expected %0b (tag %0d)", job_empty, bad, d.tag));
    if (job_connect8 !== d.connect8 || job_format !== d.format || job_src_base !== d.src ||
        job_src_stride !== d.stride || job_width !== d.width || job_height !== d.height ||
        job_dst_base !== d.dst || job_window_lo !== d.lo || job_window_hi !== d.hi ||
        job_min_area !== d.min_area || job_capacity !== d.capacity)
      fail($sformatf("job fields differ from the pushed descriptor (tag %0d)", d.tag));
  endfunction

  bit dispatch_allowed;
  always @(negedge clk) begin
    #0.1;
    if (!rst_n) begin
      if (bus.awready || bus.wready || bus.bvalid || bus.arready || bus.rvalid || job_push)
        fail("a ready or valid output is high in reset");
      model_reset();
      read_snapshot_due = 0;
      writes.clear();
    end else begin
      bit push;
      bit pop;
      bit [4:0] clear;
      bit [4:0] set;
      bit queue_was_full;
      int done_before;

      // Interrupt, one cycle behind its condition
      if (irq !== model_irq) fail($sformatf("irq %0b, expected %0b", irq, model_irq));

      // Read snapshot, the state after the edge that accepted AR
      if (read_snapshot_due) begin
        driver.read_expected = model_read(read_addr);
        driver.read_expected_valid = 1;
        read_snapshot_due = 0;
      end

      model_irq = model_irq_condition();

      // Events of the coming edge
      push = 0;
      pop = 0;
      clear = 0;
      set = 0;
      if (dut.write_fire) begin
        bit [11:0] address;
        bit [31:0] data;
        bit [ 3:0] strobe;
        bit [32:0] old;
        if (writes.perform(address, data, strobe)) begin
          old = model_read(address);
          writes.expect_response(old[32] ? OKAY : SLVERR);
          model_write(address, data, strobe, push, pop, clear);
        end
      end
      queue_was_full = (model_queue.size() == QUEUE_DEPTH);
      done_before = model_done.size();

      dispatch_allowed = (model_queue.size() != 0) && labels_init_done && (unit_ready == 4'hF) &&
          (model_pending.size() + model_done.size() < DONE_DEPTH);

      if (job_push) begin
        desc_t   d;
        record_t r;
        if (!dispatch_allowed) fail("job_push while dispatch is not allowed");
        if (model_queue.size() == 0) begin
          fail("job_push with an empty queue");
        end else begin
          d = model_queue.pop_front();
          check_job_fields(d);
          r = '{tag: d.tag, config_error: expect_bad(d), default: 0};
          model_pending.push_back(r);
        end
        dispatch_count++;
        stall_cycles = 0;
      end else if (dispatch_allowed && !disable_liveness) begin
        stall_cycles++;
        if (stall_cycles > DISPATCH_LIMIT) begin
          fail("dispatch allowed but not taken");
          stall_cycles = 0;
        end
      end else begin
        stall_cycles = 0;
      end

      if (push) begin
        if (queue_was_full) set[0] = 1;
        else model_queue.push_back(shadow);
      end

      if (retire_valid) begin
        record_t r;
        if (model_pending.size() == 0) begin
          fail("testbench retired with nothing pending");
        end else begin
          r = model_pending.pop_front();
          r.read_error = retire_read_error;
          r.write_error = retire_write_error;
          r.label_overflow = retire_label_overflow;
          r.capacity = retire_capacity;
          r.found = retire_found;
          r.written = retire_written;
          r.filtered = retire_filtered;
          set[1] = r.config_error;
          set[2] = r.read_error;
          set[3] = r.write_error;
          set[4] = r.label_overflow;
          model_done.push_back(r);
          retire_count++;
        end
      end

      if (pop && done_before != 0) void'(model_done.pop_front());

      model_error = (model_error & ~clear) | set;

      if (bus.arvalid && bus.arready) begin
        read_addr = bus.araddr;
        read_snapshot_due = 1;
      end
      writes.sample();
    end
  end

  // ---------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------

  task automatic write_check(input bit [11:0] addr, input bit [31:0] data,
                             input bit [3:0] strobe = 4'hF);
    bit [ 1:0] resp;
    bit [32:0] expected;
    expected = model_read(addr);
    driver.write(addr, data, strobe, resp);
    if (resp !== (expected[32] ? OKAY : SLVERR))
      fail($sformatf("write 0x%03x: resp %0d, expected mapped %0b", addr, resp, expected[32]));
  endtask

  task automatic read_check(input bit [11:0] addr);
    bit [31:0] data;
    bit [ 1:0] resp;
    driver.read_expect(addr, data, resp);
  endtask

  // ---------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------

  function automatic desc_t good_desc(input bit [7:0] tag);
    desc_t d;
    d = '{default: 0};
    d.tag = tag;
    d.connect8 = 1'($urandom);
    d.format = 2'($urandom);
    d.src = {8'($urandom), 32'($urandom)};
    d.stride = 24'($urandom);
    if (d.format != 0) begin
      d.src[0] = 0;
      d.stride[0] = 0;
    end
    d.width = 16'($urandom_range(1, MAX_WIDTH));
    d.height = 16'($urandom_range(1, MAX_HEIGHT));
    d.dst = {8'($urandom), 32'($urandom)} & ~40'h3F;
    d.lo = 16'($urandom);
    d.hi = 16'($urandom);
    d.min_area = 25'($urandom);
    d.capacity = 24'($urandom);
    return d;
  endfunction

  function automatic desc_t random_desc(input bit [7:0] tag);
    desc_t d;
    d = good_desc(tag);
    case ($urandom_range(0, 11))
      0: d.width = 0;
      1: d.height = 0;
      2: d.width = 16'(MAX_WIDTH + $urandom_range(1, 3));
      3: d.height = 16'($urandom_range(MAX_HEIGHT + 1, 65535));
      4: begin
        d.format = 2'($urandom_range(1, 3));
        d.src[0] = 1;
      end
      5: begin
        d.format = 2'($urandom_range(1, 3));
        d.stride[0] = 1;
      end
      6: d.dst[$urandom_range(0, 5)] = 1;
      default: ;
    endcase
    return d;
  endfunction

  task automatic load_desc(input desc_t d);
    write_check(DESC_CTRL, {8'($urandom), d.tag, 12'($urandom), d.format, 1'($urandom), d.connect8});
    write_check(DESC_SRC_LO, d.src[31:0]);
    write_check(DESC_SRC_HI, {24'($urandom), d.src[39:32]});
    write_check(DESC_STRIDE, {8'($urandom), d.stride});
    write_check(DESC_ROI, {d.height, d.width});
    write_check(DESC_DST_LO, d.dst[31:0]);
    write_check(DESC_DST_HI, {24'd0, d.dst[39:32]});
    write_check(DESC_WINDOW, {d.hi, d.lo});
    write_check(DESC_MIN_AREA, {7'($urandom), d.min_area});
    write_check(DESC_CAPACITY, {8'd0, d.capacity});
  endtask

  task automatic push_desc(input desc_t d);
    load_desc(d);
    write_check(DESC_PUSH, $urandom, 4'(1 << $urandom_range(0, 3)));
  endtask

  // ---------------------------------------------------------------------
  // DOWNSTREAM MODEL
  // Retires jobs in dispatch order after random delays, with random flags
  // and counts, and raises INIT_DONE some cycles after reset.
  // ---------------------------------------------------------------------

  bit auto_retire = 1;
  bit random_ready = 0;
  bit auto_init = 1;
  int init_delay = 20;
  int flag_percent = 10;
  int job_delay_max = 40;
  int unretired = 0;
  int retire_timer = 0;
  int init_timer = 0;

  task automatic drive_retire();
    retire_valid = 1;
    retire_read_error = ($urandom_range(1, 100) <= flag_percent);
    retire_write_error = ($urandom_range(1, 100) <= flag_percent);
    retire_label_overflow = ($urandom_range(1, 100) <= flag_percent);
    retire_capacity = ($urandom_range(1, 100) <= flag_percent);
    retire_found = 24'($urandom);
    retire_written = 24'($urandom);
    retire_filtered = 24'($urandom);
    unretired--;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      unretired = 0;
      retire_valid = 0;
      init_timer = 0;
      if (auto_init) labels_init_done = 0;
    end else begin
      retire_valid = 0;
      retire_read_error = 1'($urandom);
      retire_write_error = 1'($urandom);
      retire_label_overflow = 1'($urandom);
      retire_capacity = 1'($urandom);
      retire_found = 24'($urandom);
      if (auto_retire && unretired != 0) begin
        if (retire_timer == 0) begin
          drive_retire();
          retire_timer = $urandom_range(0, job_delay_max);
        end else begin
          retire_timer--;
        end
      end
      if (random_ready) unit_ready = 4'($urandom);
      if (auto_init && !labels_init_done) begin
        if (init_timer >= init_delay) labels_init_done = 1;
        init_timer++;
      end
    end
  end

  // Jobs in flight follow job_push, seen just before the edge.
  always @(negedge clk) begin
    #0.2;
    if (rst_n && job_push) unretired++;
  end

  // ---------------------------------------------------------------------
  // SHARED STEPS
  // ---------------------------------------------------------------------

  task automatic reset_dut(input int cycles = 4);
    @(negedge clk);
    rst_n = 0;
    driver.idle();
    driver.read_expected_valid = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pop_all();
    while (model_done.size() != 0) begin
      read_check(DONE_HEAD);
      read_check(DONE_FOUND);
      read_check(DONE_WRITTEN);
      read_check(DONE_FILTERED);
      write_check(DONE_POP, 1, 4'h1);
    end
    read_check(DONE_HEAD);
  endtask

  // Records are popped when every completion entry is held, so a long
  // queue drains.
  task automatic drain(input int limit = 5000, input bit auto_pop = 1);
    int n;
    n = 0;
    while ((model_queue.size() != 0 || model_pending.size() != 0) && n < limit) begin
      if (auto_pop && model_done.size() != 0 &&
          model_pending.size() + model_done.size() == DONE_DEPTH)
        pop_all();
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail("jobs did not drain");
  endtask

  task automatic read_all();
    read_check(ID);
    read_check(VERSION);
    read_check(CAPS0);
    read_check(CAPS1);
    read_check(IRQ_ENABLE);
    read_check(STATUS);
    read_check(ERROR);
    for (int a = DESC_CTRL; a <= DESC_CAPACITY; a += 4) read_check(12'(a));
    read_check(DESC_PUSH);
    read_check(DONE_HEAD);
    read_check(DONE_POP);
    read_check(DONE_FOUND);
    read_check(DONE_WRITTEN);
    read_check(DONE_FILTERED);
  endtask

  function automatic bit [11:0] unmapped_addr();
    bit [11:0] a;
    bit [32:0] r;
    do begin
      a = 12'($urandom);
      r = model_read(a);
    end while (r[32]);
    return a;
  endfunction

  // ---------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------

  task automatic scenario_access();
    bit [11:0] rw_regs[] = '{IRQ_ENABLE, DESC_CTRL, DESC_SRC_LO, DESC_SRC_HI, DESC_STRIDE,
        DESC_ROI, DESC_DST_LO, DESC_DST_HI, DESC_WINDOW, DESC_MIN_AREA, DESC_CAPACITY};
    bit [11:0] ro_regs[] = '{ID, VERSION, CAPS0, CAPS1, STATUS, DONE_HEAD, DONE_FOUND,
        DONE_WRITTEN, DONE_FILTERED};
    bit [11:0] fixed_unmapped[] = '{12'h01C, 12'h020, 12'h0FC, 12'h128, 12'h17C, 12'h184,
        12'h1FC, 12'h214, 12'h300, 12'hFFC};
    disable_liveness = 1;
    auto_init = 0;
    labels_init_done = 0;
    read_all();
    repeat (300) begin
      write_check(rw_regs[$urandom_range(0, rw_regs.size() - 1)], $urandom, 4'($urandom));
      if ($urandom_range(0, 3) == 0) read_check(rw_regs[$urandom_range(0, rw_regs.size() - 1)]);
    end
    read_all();
    foreach (rw_regs[i]) begin
      write_check(rw_regs[i], 32'hFFFF_FFFF, 4'hF);
      read_check(rw_regs[i]);
      write_check(rw_regs[i], 32'h0, 4'hF);
      read_check(rw_regs[i]);
    end
    foreach (ro_regs[i]) write_check(ro_regs[i], $urandom, 4'hF);
    foreach (fixed_unmapped[i]) begin
      write_check(fixed_unmapped[i], $urandom, 4'hF);
      read_check(fixed_unmapped[i]);
    end
    repeat (60) begin
      write_check(unmapped_addr(), $urandom, 4'($urandom));
      read_check(unmapped_addr());
    end
    // Byte addresses decode to their word
    write_check(DESC_WINDOW + 12'd2, 32'h0000_0ABC, 4'h3);
    read_check(DESC_WINDOW + 12'd1);
    // Write-only words with no strobe do nothing
    write_check(DESC_PUSH, 32'hFFFF_FFFF, 4'h0);
    write_check(DONE_POP, 32'hFFFF_FFFF, 4'h0);
    read_check(STATUS);
    labels_init_done = 1;
    read_check(STATUS);
    read_all();
  endtask

  task automatic scenario_queue();
    disable_liveness = 0;
    auto_init = 0;
    labels_init_done = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      push_desc(random_desc(8'(i)));
      read_check(STATUS);
    end
    push_desc(good_desc(8'd99));
    read_check(STATUS);
    read_check(ERROR);
    write_check(ERROR, 32'h1, 4'h1);
    read_check(ERROR);
    write_check(DESC_PUSH, 0, 4'h0);
    read_check(STATUS);
    labels_init_done = 1;
    drain();
    pop_all();
    read_check(STATUS);
    // Descriptor registers keep their values after a push
    push_desc(good_desc(8'd7));
    repeat (3) write_check(DESC_PUSH, 1, 4'h8);
    read_all();
    drain();
    pop_all();
    // Pushes racing dispatch
    repeat (40) begin
      push_desc(random_desc(8'($urandom)));
      if ($urandom_range(0, 3) == 0) pop_all();
    end
    drain();
    pop_all();
  endtask

  task automatic scenario_dispatch();
    int dispatches_before;
    labels_init_done = 1;
    disable_liveness = 0;
    // Each ready alone holds dispatch
    for (int r = 0; r < 4; r++) begin
      unit_ready = 4'hF & ~(4'b1 << r);
      dispatches_before = dispatch_count;
      repeat (3) push_desc(good_desc(8'($urandom)));
      wait_cycles(40);
      if (dispatch_count != dispatches_before) fail($sformatf("dispatch with ready %0d low", r));
      unit_ready = 4'hF;
      drain();
    end
    pop_all();
    // INIT_DONE holds dispatch
    auto_init = 0;
    labels_init_done = 0;
    dispatches_before = dispatch_count;
    repeat (2) push_desc(good_desc(8'($urandom)));
    wait_cycles(40);
    if (dispatch_count != dispatches_before) fail("dispatch before INIT_DONE");
    labels_init_done = 1;
    drain();
    pop_all();
    // Completion entries: eight jobs unpopped hold dispatch
    dispatches_before = dispatch_count;
    repeat (DONE_DEPTH) push_desc(random_desc(8'($urandom)));
    drain(5000, 0);
    repeat (3) push_desc(good_desc(8'($urandom)));
    wait_cycles(60);
    if (dispatch_count != dispatches_before + DONE_DEPTH)
      fail("completion gating: expected eight dispatches");
    read_check(STATUS);
    write_check(DONE_POP, 1, 4'h2);
    wait_cycles(20);
    if (dispatch_count != dispatches_before + DONE_DEPTH + 1)
      fail("completion gating: expected one more dispatch");
    pop_all();
    drain();
    pop_all();
    // Back-to-back dispatch with a full queue and every unit ready
    auto_retire = 0;
    unit_ready = 4'h0;
    repeat (QUEUE_DEPTH) push_desc(good_desc(8'($urandom)));
    dispatches_before = dispatch_count;
    unit_ready = 4'hF;
    wait_cycles(2 * QUEUE_DEPTH + 4);
    if (dispatch_count != dispatches_before + QUEUE_DEPTH)
      fail("a full queue did not dispatch in two cycles a job");
    auto_retire = 1;
    drain();
    pop_all();
    // Random readies
    random_ready = 1;
    repeat (30) push_desc(random_desc(8'($urandom)));
    drain(20000);
    random_ready = 0;
    unit_ready = 4'hF;
    pop_all();
  endtask

  task automatic scenario_check();
    desc_t d;
    labels_init_done = 1;
    disable_liveness = 0;
    flag_percent = 0;
    // Each rule alone, with its legal neighbour
    for (int rule = 0; rule < 22; rule++) begin
      d = good_desc(8'(rule));
      case (rule)
        0: d.width = 0;
        1: d.height = 0;
        2: d.width = 16'(MAX_WIDTH);
        3: d.width = 16'(MAX_WIDTH + 1);
        4: d.height = 16'(MAX_HEIGHT);
        5: d.height = 16'(MAX_HEIGHT + 1);
        6: d.width = 16'hFFFF;
        7: d.height = 16'hFFFF;
        8: d.width = 1;
        9: d.height = 1;
        10: begin
          d.format = 0;
          d.src[0] = 1;
          d.stride[0] = 1;
        end
        11: begin
          d.format = 1;
          d.src[0] = 1;
        end
        12: begin
          d.format = 2;
          d.stride[0] = 1;
        end
        13: begin
          d.format = 3;
          d.src[0] = 1;
          d.stride[0] = 1;
        end
        14: begin
          d.format = 3;
          d.src[1] = 1;
          d.stride[1] = 1;
        end
        15: d.dst[0] = 1;
        16: d.dst[5] = 1;
        17: d.dst[6] = 1;
        18: d.dst = 40'hFF_FFFF_FFC0;
        19: begin
          d.lo = 16'hFFFF;
          d.hi = 16'h0000;
        end
        20: begin
          d.capacity = 0;
          d.min_area = 25'h1FF_FFFF;
        end
        default: begin
          d.src = 40'hFF_FFFF_FFFE;
          d.stride = 24'hFF_FFFE;
        end
      endcase
      push_desc(d);
    end
    drain();
    pop_all();
    repeat (150) begin
      push_desc(random_desc(8'($urandom)));
      if ($urandom_range(0, 7) == 0) begin
        drain();
        pop_all();
      end
    end
    drain();
    pop_all();
  endtask

  // Requests that meet: each race is swept over a range of delays and the
  // edges where both land are counted, before the monitor applies them.
  int race_w1c = 0;
  int race_pop = 0;
  int race_push = 0;
  int race_full_push = 0;
  int race_read_write = 0;

  always @(negedge clk) begin
    #0.05;
    if (rst_n && dut.write_fire) begin
      bit [11:0] address;
      bit [31:0] data;
      bit [ 3:0] strobe;
      void'(writes.peek(address, data, strobe));
      if (address[11:2] == ERROR[11:2] && retire_valid && strobe[0] &&
          |(data[4:1] & {retire_label_overflow, retire_write_error, retire_read_error,
                         model_pending.size() != 0 && model_pending[0].config_error}))
        race_w1c++;
      if (address[11:2] == DONE_POP[11:2] && retire_valid && strobe != 0) race_pop++;
      if (address[11:2] == DESC_PUSH[11:2] && job_push && strobe != 0) begin
        race_push++;
        if (model_queue.size() == QUEUE_DEPTH) race_full_push++;
      end
      if (bus.arvalid && bus.arready && address[11:2] == bus.araddr[11:2]) race_read_write++;
    end
  end

  // Retire the oldest dispatched job at the coming edge.
  task automatic retire_now();
    while (unretired == 0) @(negedge clk);
    #0.01;
    drive_retire();
  endtask

  task automatic scenario_done();
    labels_init_done = 1;
    disable_liveness = 0;
    flag_percent = 30;
    job_delay_max = 6;
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    repeat (12) push_desc(random_desc(8'($urandom)));
    drain();
    read_check(STATUS);
    pop_all();
    write_check(ERROR, 32'h1F, 4'h1);
    read_check(ERROR);
    read_check(STATUS);
    // W1C of an ERROR bit against the retirement that sets it again. Short
    // channel delays keep the write within the swept window.
    driver.valid_delay_max = 0;
    driver.ready_delay_max = 0;
    driver.write_order = 0;
    auto_retire = 0;
    flag_percent = 100;
    for (int delay = 0; delay < 10; delay++) begin
      desc_t d;
      d = good_desc(8'(delay + 10));
      d.width = 0;
      push_desc(d);
      while (unretired == 0) @(negedge clk);
      write_check(ERROR, 32'h1F, 4'h1);
      fork
        write_check(ERROR, 32'h1E, 4'h1);
        begin
          wait_cycles(delay);
          retire_now();
        end
      join
      wait_cycles(2);
      read_check(ERROR);
      pop_all();
    end
    flag_percent = 0;
    // Pop against retirement with one record waiting
    for (int delay = 0; delay < 10; delay++) begin
      repeat (2) push_desc(good_desc(8'(delay + 40)));
      while (unretired < 2) @(negedge clk);
      retire_now();
      wait_cycles(2);
      fork
        write_check(DONE_POP, 1, 4'h1);
        begin
          wait_cycles(delay);
          retire_now();
        end
      join
      wait_cycles(2);
      read_check(STATUS);
      read_check(DONE_HEAD);
      read_check(DONE_FOUND);
      pop_all();
    end
    // Pop with no record waiting, against the first retirement
    for (int delay = 0; delay < 8; delay++) begin
      push_desc(good_desc(8'(delay + 60)));
      while (unretired == 0) @(negedge clk);
      fork
        write_check(DONE_POP, 1, 4'h1);
        begin
          wait_cycles(delay);
          retire_now();
        end
      join
      wait_cycles(2);
      read_check(STATUS);
      pop_all();
    end
    auto_retire = 1;
    drain();
    pop_all();
    // Push against dispatch
    for (int delay = 0; delay < 10; delay++) begin
      unit_ready = 4'h7;
      push_desc(good_desc(8'(delay + 80)));
      load_desc(good_desc(8'(delay + 90)));
      wait_cycles(10);
      fork
        write_check(DESC_PUSH, 1, 4'h1);
        begin
          wait_cycles(delay);
          #0.01;
          unit_ready = 4'hF;
        end
      join
      drain();
      pop_all();
    end
    // Push into a full queue against dispatch
    for (int delay = 0; delay < 10; delay++) begin
      unit_ready = 4'h7;
      repeat (QUEUE_DEPTH) push_desc(good_desc(8'(delay)));
      wait_cycles(10);
      fork
        write_check(DESC_PUSH, 1, 4'h1);
        begin
          wait_cycles(delay);
          #0.01;
          unit_ready = 4'hF;
        end
      join
      drain();
      pop_all();
      read_check(ERROR);
      write_check(ERROR, 32'h1F, 4'h1);
    end
    // Read and write of one register
    for (int delay = 0; delay < 8; delay++) begin
      fork
        write_check(IRQ_ENABLE, 32'(delay), 4'h1);
        begin
          wait_cycles(delay);
          read_check(IRQ_ENABLE);
        end
      join
      fork
        write_check(DESC_CAPACITY, $urandom, 4'hF);
        begin
          wait_cycles(delay);
          read_check(DESC_CAPACITY);
        end
      join
    end
    // Interrupt enables
    driver.valid_delay_max = 2;
    driver.ready_delay_max = 2;
    driver.write_order = -1;
    flag_percent = 30;
    for (int e = 0; e < 4; e++) begin
      write_check(IRQ_ENABLE, 32'(e), 4'h1);
      push_desc(random_desc(8'(e)));
      drain();
      wait_cycles(3);
      read_check(STATUS);
      pop_all();
      write_check(ERROR, 32'h1F, 4'h1);
      wait_cycles(3);
      read_check(STATUS);
    end
    $display("races on one edge: W1C %0d, pop %0d, push %0d, full push %0d, read and write %0d",
             race_w1c, race_pop, race_push, race_full_push, race_read_write);
    if (race_w1c == 0) fail("W1C and retirement never met on one edge");
    if (race_pop == 0) fail("pop and retirement never met on one edge");
    if (race_push == 0) fail("push and dispatch never met on one edge");
    if (race_full_push == 0) fail("push into a full queue and dispatch never met on one edge");
    if (race_read_write == 0) fail("read and write of one register never met on one edge");
  endtask

  // Access in the first cycle after reset: valid is already high at the
  // first edge with rst_n high.
  task automatic first_cycle_access();
    bus.awaddr = IRQ_ENABLE;
    bus.awvalid = 1;
    bus.wdata = 32'h0000_0003;
    bus.wstrb = 4'hF;
    bus.wvalid = 1;
    bus.araddr = ID;
    bus.arvalid = 1;
    #0.5;
    if (!bus.awready || !bus.wready || !bus.arready) fail("slave not ready in the first cycle after reset");
    @(negedge clk);
    bus.awvalid = 0;
    bus.wvalid = 0;
    bus.arvalid = 0;
    while (!bus.rvalid) @(negedge clk);
    if (bus.rdata !== 32'h4353_434C || bus.rresp !== OKAY) fail("first read after reset");
    bus.rready = 1;
    @(negedge clk);
    bus.rready = 0;
    driver.read_expected_valid = 0;
    while (!bus.bvalid) @(negedge clk);
    if (bus.bresp !== OKAY) fail("first write after reset");
    bus.bready = 1;
    @(negedge clk);
    bus.bready = 0;
    read_check(IRQ_ENABLE);
  endtask

  task automatic scenario_reset();
    disable_liveness = 0;
    auto_init = 1;
    init_delay = LABELS + 32;
    // Reset with jobs queued, in flight and records waiting
    wait_cycles(init_delay + 2);
    repeat (6) push_desc(random_desc(8'($urandom)));
    unit_ready = 4'h0;
    repeat (3) push_desc(random_desc(8'($urandom)));
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    reset_dut(3);
    unit_ready = 4'hF;
    read_all();
    // Descriptors queued before INIT_DONE start after it
    push_desc(good_desc(8'd1));
    read_check(STATUS);
    drain(init_delay + 5000);
    pop_all();
    // Reset in the middle of writes, reads and retirements, at each phase
    init_delay = 12;
    for (int phase = 0; phase < 8; phase++) begin
      repeat (3) push_desc(random_desc(8'($urandom)));
      fork
        begin
          bit [ 1:0] r;
          bit [31:0] data;
          if (phase % 2 == 0) driver.write(DESC_WINDOW, $urandom, 4'hF, r);
          else driver.read_expect(STATUS, data, r);
        end
        begin
          wait_cycles(phase / 2 + 1);
        end
      join_any
      disable fork;
      reset_dut(1 + phase % 2);
      driver.read_expected_valid = 0;
      first_cycle_access();
      read_all();
      push_desc(good_desc(8'(phase)));
      drain();
      pop_all();
    end
    // Push in the first cycle after reset
    reset_dut(2);
    bus.awaddr = DESC_PUSH;
    bus.awvalid = 1;
    bus.wdata = 32'h1;
    bus.wstrb = 4'h1;
    bus.wvalid = 1;
    @(negedge clk);
    bus.awvalid = 0;
    bus.wvalid = 0;
    while (!bus.bvalid) @(negedge clk);
    bus.bready = 1;
    @(negedge clk);
    bus.bready = 0;
    read_check(STATUS);
    drain();
    pop_all();
    read_all();
  endtask

  task automatic scenario_random();
    labels_init_done = 1;
    disable_liveness = 0;
    random_ready = 1;
    flag_percent = 15;
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    repeat (400) begin
      case ($urandom_range(0, 9))
        0, 1, 2, 3: push_desc(random_desc(8'($urandom)));
        4: write_check(DESC_PUSH, 1, 4'hF);
        5: pop_all();
        6: write_check(ERROR, $urandom, 4'($urandom));
        7: read_check(STATUS);
        8: write_check(IRQ_ENABLE, $urandom, 4'($urandom));
        default: begin
          write_check(DONE_POP, 1, 4'($urandom));
          read_check(DONE_HEAD);
        end
      endcase
    end
    random_ready = 0;
    unit_ready = 4'hF;
    drain(40000);
    pop_all();
    read_all();
  endtask

  task automatic desc_stream(input desc_t d, inout bit [11:0] address[$], inout bit [31:0] data[$],
                             inout bit [3:0] strobe[$]);
    bit [31:0] words[$];
    words = '{{8'($urandom), d.tag, 12'($urandom), d.format, 1'($urandom), d.connect8},
              d.src[31:0], {24'($urandom), d.src[39:32]}, {8'($urandom), d.stride},
              {d.height, d.width}, d.dst[31:0], {24'd0, d.dst[39:32]}, {d.hi, d.lo},
              {7'($urandom), d.min_area}, {8'd0, d.capacity}};
    foreach (words[i]) begin
      address.push_back(DESC_CTRL + 12'(4 * i));
      data.push_back(words[i]);
      strobe.push_back(4'hF);
    end
    address.push_back(DESC_PUSH);
    data.push_back($urandom);
    strobe.push_back(4'(1 << $urandom_range(0, 3)));
  endtask

  task automatic scenario_overlap();
    bit [11:0] rw_regs[$] = '{IRQ_ENABLE, DESC_CTRL, DESC_SRC_LO, DESC_SRC_HI, DESC_STRIDE,
        DESC_ROI, DESC_DST_LO, DESC_DST_HI, DESC_WINDOW, DESC_MIN_AREA, DESC_CAPACITY};
    bit [11:0] other_regs[$] = '{ID, STATUS, ERROR, DESC_PUSH, DONE_HEAD, DONE_POP, DONE_FOUND,
        12'h01C, 12'h128, 12'h184, 12'hFFC};
    labels_init_done = 1;
    disable_liveness = 0;
    flag_percent = 10;

    driver.hold_sweep(writes, '{IRQ_ENABLE}, 32'h3);

    // Random streams: descriptors with their push, one word written over
    // and over, and any mix of words, with reads beside them
    for (int phase = 0; phase < 4; phase++) begin
      driver.stream_phase(phase);
      repeat (50) begin
        bit [11:0] address[$];
        bit [31:0] data[$];
        bit [3:0] strobe[$];
        bit [1:0] response[$];
        if ($urandom_range(0, 2) == 0) desc_stream(random_desc(8'($urandom)), address, data, strobe);
        else register_stream(rw_regs, other_regs, address, data, strobe);
        driver.stream_with_reads(address, data, strobe, '{STATUS, ERROR}, response);
        if (model_done.size() > DONE_DEPTH / 2) pop_all();
      end
      drain();
      pop_all();
      write_check(ERROR, 32'h1F, 4'h1);
    end
    read_all();
    writes.check_overlap();
  endtask

  // MAIN
  initial begin
    driver = new(bus);
    writes = new(bus);
    driver.idle();
    model_reset();
    dispatch_count = 0;
    retire_count = 0;
    reset_dut(5);
    case (SCENARIO)
      SCENARIO_ACCESS: scenario_access();
      SCENARIO_QUEUE: scenario_queue();
      SCENARIO_DISPATCH: scenario_dispatch();
      SCENARIO_CHECK: scenario_check();
      SCENARIO_DONE: scenario_done();
      SCENARIO_RESET: scenario_reset();
      SCENARIO_OVERLAP: scenario_overlap();
      default: scenario_random();
    endcase
    wait_cycles(10);
    errors += csw_log::errors;
    $display("scenario %0d: %0d dispatches, %0d retirements, %0d errors", SCENARIO,
             dispatch_count, retire_count, errors);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
