`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    parameter PRIV_BINS = 256,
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

  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / 64;
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam WATCHDOG_CYCLES = 400000;
  localparam DISPATCH_LIMIT = 24;

  // REGISTER OFFSETS
  localparam [11:0] ID = 12'h000;
  localparam [11:0] VERSION = 12'h004;
  localparam [11:0] CAPS0 = 12'h008;
  localparam [11:0] CAPS1 = 12'h00C;
  localparam [11:0] IRQ_ENABLE = 12'h010;
  localparam [11:0] STATUS = 12'h014;
  localparam [11:0] ERROR = 12'h018;
  localparam [11:0] SWEEP_PERIOD = 12'h01C;
  localparam [11:0] DESC_CTRL = 12'h100;
  localparam [11:0] DESC_SRC_LO = 12'h104;
  localparam [11:0] DESC_SRC_HI = 12'h108;
  localparam [11:0] DESC_STRIDE = 12'h10C;
  localparam [11:0] DESC_ROI = 12'h110;
  localparam [11:0] DESC_DST_LO = 12'h114;
  localparam [11:0] DESC_DST_HI = 12'h118;
  localparam [11:0] DESC_BINS = 12'h11C;
  localparam [11:0] DESC_OFFSET = 12'h120;
  localparam [11:0] DESC_TILES = 12'h124;
  localparam [11:0] DESC_TILE_SIZE = 12'h128;
  localparam [11:0] DESC_PAIR0 = 12'h140;
  localparam [11:0] DESC_PUSH = 12'h180;
  localparam [11:0] DONE_HEAD = 12'h200;
  localparam [11:0] DONE_POP = 12'h204;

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
  wire        job_mode;
  wire [ 1:0] job_format;
  wire        job_private;
  wire [39:0] job_src_base;
  wire [23:0] job_src_stride;
  wire [15:0] job_width;
  wire [15:0] job_height;
  wire [39:0] job_dst_base;
  wire [ 3:0] job_shift;
  wire [15:0] job_offset;
  wire [12:0] job_bins;
  wire [12:0] job_tiles_x;
  wire [12:0] job_tiles_y;
  wire [15:0] job_tile_width;
  wire [15:0] job_tile_height;
  wire [ 3:0] job_pairs;
  wire [47:0] job_k1;
  wire [47:0] job_k2;
  wire [12:0] job_value_bins;
  wire [23:0] job_sweep_period;
  reg  [ 3:0] unit_ready = 4'hF;
  reg         bins_init_done = 0;
  reg         private_init_done = 0;
  reg         set_release = 0;
  reg         set_release_id = 0;
  reg         retire_valid = 0;
  reg         retire_read_error = 0;
  reg         retire_write_error = 0;
  reg         retire_overflow = 0;

  csw_regs #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_BINS(PRIV_BINS)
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
      .job_mode(job_mode),
      .job_format(job_format),
      .job_private(job_private),
      .job_src_base(job_src_base),
      .job_src_stride(job_src_stride),
      .job_width(job_width),
      .job_height(job_height),
      .job_dst_base(job_dst_base),
      .job_shift(job_shift),
      .job_offset(job_offset),
      .job_bins(job_bins),
      .job_tiles_x(job_tiles_x),
      .job_tiles_y(job_tiles_y),
      .job_tile_width(job_tile_width),
      .job_tile_height(job_tile_height),
      .job_pairs(job_pairs),
      .job_k1(job_k1),
      .job_k2(job_k2),
      .job_value_bins(job_value_bins),
      .job_sweep_period(job_sweep_period),
      .fetch_job_ready(unit_ready[0]),
      .index_job_ready(unit_ready[1]),
      .private_job_ready(unit_ready[2]),
      .out_job_ready(unit_ready[3]),
      .bins_init_done(bins_init_done),
      .private_init_done(private_init_done),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_overflow(retire_overflow)
  );

  // ERRORS AND WATCHDOG
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------

  typedef struct {
    bit        mode;
    bit [1:0]  format;
    bit [3:0]  shift;
    bit [2:0]  pairs_m1;
    bit [7:0]  tag;
    bit [39:0] src;
    bit [23:0] stride;
    bit [15:0] width;
    bit [15:0] height;
    bit [39:0] dst;
    bit [12:0] bin_count;
    bit [15:0] offset;
    bit [12:0] tiles_x;
    bit [12:0] tiles_y;
    bit [15:0] tile_width;
    bit [15:0] tile_height;
    bit [5:0]  k1[8];
    bit [5:0]  k2[8];
  } desc_t;

  typedef struct {
    bit [7:0] tag;
    bit private_path;
    bit config_error;
    bit read_error;
    bit write_error;
    bit overflow;
  } record_t;

  desc_t     shadow;
  bit [ 1:0] model_irq_enable;
  bit [23:0] model_sweep;
  bit [ 4:0] model_error;
  desc_t     model_queue[$];
  record_t   model_pending[$];
  record_t   model_done[$];
  bit [ 1:0] model_set_busy;
  bit        model_next_set;
  bit        model_irq;
  int        dispatch_count;
  int        retire_count;
  int        stall_cycles;

  function automatic void model_reset();
    shadow = '{default: 0};
    model_irq_enable = 0;
    model_sweep = 0;
    model_error = 0;
    model_queue.delete();
    model_pending.delete();
    model_done.delete();
    model_set_busy = 0;
    model_next_set = 0;
    model_irq = 0;
    stall_cycles = 0;
  endfunction

  // Descriptor checks as the interface specification states them.
  function automatic void expect_job(input desc_t d, output bit bad, output bit private_path,
                                     output int value_bins);
    int pixel_bytes;
    int n;
    int p;
    longint tiles;
    pixel_bytes = (d.format == 0) ? 1 : 2;
    bad = 0;
    if (d.width == 0 || d.height == 0) bad = 1;
    if ((d.src % pixel_bytes) != 0 || (d.stride % pixel_bytes) != 0) bad = 1;
    if ((d.dst % BUS_BYTES) != 0) bad = 1;
    n = d.width;
    p = d.pairs_m1 + 1;
    tiles = longint'(d.tiles_x) * longint'(d.tiles_y);
    if (d.mode == 0) begin
      if (d.bin_count == 0 || d.tiles_x == 0 || d.tiles_y == 0 || d.tile_width == 0 ||
          d.tile_height == 0)
        bad = 1;
      if (tiles * longint'(d.bin_count) > SHARED_BINS) bad = 1;
    end else begin
      if (d.width != d.height || (n % 2) != 0 || n < 4 || n > 64) bad = 1;
      for (int j = 0; j < p; j++) begin
        if (d.k1[j] >= n || d.k2[j] >= n) bad = 1;
      end
    end
    if (bad) begin
      value_bins = 0;
      private_path = 0;
    end else if (d.mode == 0) begin
      value_bins = int'(tiles) * d.bin_count;
      private_path = (tiles == 1) && (d.bin_count <= PRIV_BINS);
    end else begin
      value_bins = p * (n / 2);
      private_path = (value_bins <= PRIV_BINS);
    end
  endfunction

  function automatic bit [31:0] byte_merge(input bit [31:0] old_word, input bit [31:0] new_word,
                                           input bit [3:0] strobe);
    bit [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[i*8+:8] = strobe[i] ? new_word[i*8+:8] : old_word[i*8+:8];
    end
    return result;
  endfunction

  function automatic bit [4:0] model_desc_count();
    return 5'(model_queue.size());
  endfunction

  function automatic bit model_irq_condition();
    return (model_irq_enable[0] && model_done.size() != 0) ||
        (model_irq_enable[1] && model_error != 0);
  endfunction

  function automatic bit [31:0] record_word(input record_t r);
    return {16'd0, r.tag, 2'd0, r.overflow, r.write_error, r.read_error, r.config_error,
            r.private_path, 1'b1};
  endfunction

  // Expected read: mapped flag in bit 32.
  function automatic bit [32:0] model_read(input bit [11:0] addr);
    bit [31:0] value;
    bit mapped;
    mapped = 1;
    value = 0;
    case ({addr[11:2], 2'b00})
      ID: value = 32'h4353_5748;
      VERSION: value = 32'h0001_0000;
      CAPS0: value = {8'd0, 8'(WORDS_PER_BEAT), 8'(BANKS), 8'(LANES)};
      CAPS1: value = {16'(PRIV_BINS), 16'(SHARED_BINS)};
      IRQ_ENABLE: value = {30'd0, model_irq_enable};
      STATUS:
      value = {
        7'd0,
        model_irq,
        3'd0,
        5'(model_done.size()),
        3'd0,
        model_desc_count(),
        5'd0,
        model_queue.size() == 16,
        model_pending.size() != 0,
        bins_init_done && private_init_done
      };
      ERROR: value = {27'd0, model_error};
      SWEEP_PERIOD: value = {8'd0, model_sweep};
      DESC_CTRL:
      value = {
        8'd0, shadow.tag, 5'd0, shadow.pairs_m1, shadow.shift, shadow.format, 1'b0, shadow.mode
      };
      DESC_SRC_LO: value = shadow.src[31:0];
      DESC_SRC_HI: value = {24'd0, shadow.src[39:32]};
      DESC_STRIDE: value = {8'd0, shadow.stride};
      DESC_ROI: value = {shadow.height, shadow.width};
      DESC_DST_LO: value = shadow.dst[31:0];
      DESC_DST_HI: value = {24'd0, shadow.dst[39:32]};
      DESC_BINS: value = {19'd0, shadow.bin_count};
      DESC_OFFSET: value = {16'd0, shadow.offset};
      DESC_TILES: value = {3'd0, shadow.tiles_y, 3'd0, shadow.tiles_x};
      DESC_TILE_SIZE: value = {shadow.tile_height, shadow.tile_width};
      DESC_PUSH, DONE_POP: value = 0;
      DONE_HEAD: value = (model_done.size() != 0) ? record_word(model_done[0]) : 32'd0;
      default: begin
        if (addr >= DESC_PAIR0 && addr < DESC_PAIR0 + 32) begin
          value = {18'd0, shadow.k2[addr[4:2]], 2'd0, shadow.k1[addr[4:2]]};
        end else begin
          mapped = 0;
        end
      end
    endcase
    return {mapped, value};
  endfunction

  // Register write effect, returns the mapped flag. Error clears are
  // returned separately so they can be ordered against sets.
  function automatic bit model_write(input bit [11:0] addr, input bit [31:0] data,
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
      SWEEP_PERIOD: model_sweep = merged[23:0];
      ERROR: clear = data[4:0] & {5{strobe[0]}};
      DESC_CTRL: begin
        shadow.mode = merged[0];
        shadow.format = merged[3:2];
        shadow.shift = merged[7:4];
        shadow.pairs_m1 = merged[10:8];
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
      DESC_BINS: shadow.bin_count = merged[12:0];
      DESC_OFFSET: shadow.offset = merged[15:0];
      DESC_TILES: begin
        shadow.tiles_x = merged[12:0];
        shadow.tiles_y = merged[28:16];
      end
      DESC_TILE_SIZE: begin
        shadow.tile_width  = merged[15:0];
        shadow.tile_height = merged[31:16];
      end
      DESC_PUSH: push = (strobe != 0);
      DONE_POP: pop = (strobe != 0);
      default: begin
        if (addr >= DESC_PAIR0 && addr < DESC_PAIR0 + 32) begin
          shadow.k1[addr[4:2]] = merged[5:0];
          shadow.k2[addr[4:2]] = merged[13:8];
        end
      end
    endcase
    return old[32];
  endfunction

  // ---------------------------------------------------------------------
  // CYCLE MONITOR
  // Inputs change at the falling edge. One step later the monitor knows
  // every event of the next rising edge and applies it to the model in the
  // order the specification gives for requests that meet.
  // ---------------------------------------------------------------------

  csw_register_unit_driver driver;
  csw_write_monitor writes;
  bit        read_snapshot_due = 0;
  bit [11:0] read_addr;
  bit        write_effect_expected = 0;
  bit        disable_liveness = 0;

  // Write that the unit performs at the coming edge
  bit [11:0] fire_address;
  bit [31:0] fire_data;
  bit [ 3:0] fire_strobe;

  function automatic void check_job_fields(input desc_t d, input bit [23:0] sweep);
    bit bad;
    bit private_path;
    int value_bins;
    expect_job(d, bad, private_path, value_bins);
    if (job_empty !== bad) fail($sformatf("job_empty %0b, expected %0b (tag %0d)", job_empty, bad, d.tag));
    if (job_private !== private_path)
      fail($sformatf("job_private %0b, expected %0b (tag %0d)", job_private, private_path, d.tag));
    if (job_value_bins !== 13'(value_bins))
      fail($sformatf("job_value_bins %0d, expected %0d (tag %0d)", job_value_bins, value_bins, d.tag));
    if (job_mode !== d.mode || job_format !== d.format || job_shift !== d.shift ||
        job_pairs !== 4'(d.pairs_m1 + 1) || job_src_base !== d.src || job_src_stride !== d.stride ||
        job_width !== d.width || job_height !== d.height || job_dst_base !== d.dst ||
        job_bins !== d.bin_count || job_offset !== d.offset || job_tiles_x !== d.tiles_x ||
        job_tiles_y !== d.tiles_y || job_tile_width !== d.tile_width ||
        job_tile_height !== d.tile_height || job_sweep_period !== sweep)
      fail($sformatf("job fields differ from the pushed descriptor (tag %0d)", d.tag));
    for (int j = 0; j < 8; j++) begin
      if (job_k1[j*6+:6] !== d.k1[j] || job_k2[j*6+:6] !== d.k2[j])
        fail($sformatf("job pair %0d differs (tag %0d)", j, d.tag));
    end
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
      bit [23:0] sweep_before;

      // Interrupt, one cycle behind its condition.
      if (irq !== model_irq) fail($sformatf("irq %0b, expected %0b", irq, model_irq));

      // Read snapshot: the state after the edge that accepted AR.
      if (read_snapshot_due) begin
        driver.read_expected = model_read(read_addr);
        driver.read_expected_valid = 1;
        read_snapshot_due = 0;
      end

      model_irq = model_irq_condition();

      // Events of the coming edge.
      push = 0;
      pop = 0;
      clear = 0;
      set = 0;
      sweep_before = model_sweep;
      if (dut.write_fire && writes.perform(fire_address, fire_data, fire_strobe)) begin
        if (model_write(fire_address, fire_data, fire_strobe, push, pop, clear))
          writes.expect_response(OKAY);
        else writes.expect_response(SLVERR);
      end
      queue_was_full = (model_queue.size() == 16);
      done_before = model_done.size();

      dispatch_allowed = (model_queue.size() != 0) && bins_init_done && private_init_done &&
          (unit_ready == 4'hF) && !model_set_busy[model_next_set] &&
          (model_pending.size() + model_done.size() < 16);

      if (set_release) begin
        if (!model_set_busy[set_release_id]) fail("testbench released a free set");
        model_set_busy[set_release_id] = 0;
      end

      if (job_push) begin
        desc_t d;
        record_t r;
        bit bad;
        bit private_path;
        int value_bins;
        if (!dispatch_allowed) fail("job_push while dispatch is not allowed");
        if (model_queue.size() == 0) begin
          fail("job_push with an empty queue");
        end else begin
          d = model_queue.pop_front();
          check_job_fields(d, sweep_before);
          expect_job(d, bad, private_path, value_bins);
          r = '{tag: d.tag, private_path: private_path, config_error: bad, default: 0};
          model_pending.push_back(r);
          model_set_busy[model_next_set] = 1;
          model_next_set = !model_next_set;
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
          r.overflow = retire_overflow;
          set[1] = r.config_error;
          set[2] = r.read_error;
          set[3] = r.write_error;
          set[4] = r.overflow;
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
    bit [1:0] resp;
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

  task automatic read_value(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    driver.read_expect(addr, data, resp);
  endtask

  // ---------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------

  function automatic desc_t good_histogram(input bit [7:0] tag);
    desc_t d;
    d = '{default: 0};
    d.tag = tag;
    d.format = $urandom_range(0, 3);
    d.src = {$urandom, $urandom} & 40'hFF_FFFF_FFFE;
    d.stride = $urandom & 24'hFFFFFE;
    d.width = $urandom_range(1, 512);
    d.height = $urandom_range(1, 512);
    d.dst = ({$urandom, $urandom} & 40'hFF_FFFF_FFFF) & ~40'(BUS_BYTES - 1);
    d.shift = $urandom;
    d.offset = $urandom;
    d.tiles_x = $urandom_range(1, 4);
    d.tiles_y = $urandom_range(1, 4);
    d.bin_count = $urandom_range(1, SHARED_BINS / (d.tiles_x * d.tiles_y));
    d.tile_width = $urandom_range(1, 200);
    d.tile_height = $urandom_range(1, 200);
    return d;
  endfunction

  function automatic desc_t good_spectral(input bit [7:0] tag);
    desc_t d;
    int n;
    d = good_histogram(tag);
    d.mode = 1;
    n = 2 * $urandom_range(2, 32);
    d.width = n;
    d.height = n;
    d.pairs_m1 = $urandom_range(0, 7);
    for (int j = 0; j < 8; j++) begin
      d.k1[j] = $urandom_range(0, n - 1);
      d.k2[j] = $urandom_range(0, n - 1);
    end
    return d;
  endfunction

  function automatic desc_t random_desc(input bit [7:0] tag);
    desc_t d;
    d = ($urandom_range(0, 2) == 0) ? good_spectral(tag) : good_histogram(tag);
    case ($urandom_range(0, 12))
      0: d.width = 0;
      1: d.height = 0;
      2: d.src[0] = 1;
      3: d.stride[0] = 1;
      4: d.dst[$urandom_range(0, $clog2(BUS_BYTES) - 1)] = 1;
      5: d.bin_count = $urandom_range(0, 1) ? 0 : $urandom;
      6: d.tiles_x = $urandom;
      7: d.tile_height = 0;
      8: d.k1[$urandom_range(0, 7)] = $urandom;
      9: d.width = d.width + 2;
      default: ;
    endcase
    return d;
  endfunction

  task automatic load_desc(input desc_t d);
    write_check(DESC_CTRL, {8'd0, d.tag, 5'd0, d.pairs_m1, d.shift, d.format, 1'b0, d.mode});
    write_check(DESC_SRC_LO, d.src[31:0]);
    write_check(DESC_SRC_HI, {24'd0, d.src[39:32]});
    write_check(DESC_STRIDE, {8'd0, d.stride});
    write_check(DESC_ROI, {d.height, d.width});
    write_check(DESC_DST_LO, d.dst[31:0]);
    write_check(DESC_DST_HI, {24'd0, d.dst[39:32]});
    write_check(DESC_BINS, {19'd0, d.bin_count});
    write_check(DESC_OFFSET, {16'd0, d.offset});
    write_check(DESC_TILES, {3'd0, d.tiles_y, 3'd0, d.tiles_x});
    write_check(DESC_TILE_SIZE, {d.tile_height, d.tile_width});
    for (int j = 0; j < 8; j++) begin
      write_check(DESC_PAIR0 + 12'(4 * j), {18'd0, d.k2[j], 2'd0, d.k1[j]});
    end
  endtask

  task automatic push_desc(input desc_t d);
    load_desc(d);
    write_check(DESC_PUSH, $urandom, 4'(1 << $urandom_range(0, 3)));
  endtask

  // ---------------------------------------------------------------------
  // DOWNSTREAM MODEL
  // Releases sets and retires jobs in dispatch order after random delays.
  // ---------------------------------------------------------------------

  bit auto_release = 1;
  bit auto_retire = 1;
  bit random_ready = 0;
  int flag_percent = 10;
  int job_delay_max = 40;
  bit in_flight_set[$];
  int unreleased = 0;
  int unretired = 0;
  int release_timer = 0;
  int retire_timer = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      in_flight_set.delete();
      unreleased = 0;
      unretired = 0;
      set_release = 0;
      retire_valid = 0;
    end else begin
      set_release = 0;
      retire_valid = 0;
      retire_read_error = 0;
      retire_write_error = 0;
      retire_overflow = 0;
      if (auto_release && in_flight_set.size() != 0) begin
        if (release_timer == 0) begin
          set_release = 1;
          set_release_id = in_flight_set.pop_front();
          unretired++;
          release_timer = $urandom_range(0, job_delay_max);
        end else begin
          release_timer--;
        end
      end
      if (auto_retire && unretired != 0) begin
        if (retire_timer == 0) begin
          retire_valid = 1;
          retire_read_error = ($urandom_range(1, 100) <= flag_percent);
          retire_write_error = ($urandom_range(1, 100) <= flag_percent);
          retire_overflow = ($urandom_range(1, 100) <= flag_percent);
          unretired--;
          retire_timer = $urandom_range(0, job_delay_max);
        end else begin
          retire_timer--;
        end
      end
      if (random_ready) unit_ready = $urandom;
    end
  end

  // Sets in flight follow job_push, seen just before the edge.
  always @(negedge clk) begin
    #0.2;
    if (rst_n && job_push) in_flight_set.push_back(dut.dispatch_set_reg);
  end

  // ---------------------------------------------------------------------
  // SCENARIOS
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

  // Records are popped when every completion entry is held, so a long
  // queue can drain.
  task automatic drain(input int limit = 5000, input bit auto_pop = 1);
    int n;
    n = 0;
    while ((model_queue.size() != 0 || model_pending.size() != 0) && n < limit) begin
      if (auto_pop && model_done.size() != 0 && model_pending.size() + model_done.size() == 16)
        pop_all();
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail("jobs did not drain");
  endtask

  task automatic pop_all();
    bit [31:0] head;
    while (model_done.size() != 0) begin
      read_check(DONE_HEAD);
      write_check(DONE_POP, 1, 4'h1);
    end
    read_check(DONE_HEAD);
  endtask

  task automatic read_all();
    read_check(ID);
    read_check(VERSION);
    read_check(CAPS0);
    read_check(CAPS1);
    read_check(IRQ_ENABLE);
    read_check(STATUS);
    read_check(ERROR);
    read_check(SWEEP_PERIOD);
    for (int a = DESC_CTRL; a <= DESC_TILE_SIZE; a += 4) read_check(12'(a));
    for (int j = 0; j < 8; j++) read_check(DESC_PAIR0 + 12'(4 * j));
    read_check(DESC_PUSH);
    read_check(DONE_HEAD);
    read_check(DONE_POP);
  endtask

  function automatic bit [11:0] unmapped_addr();
    bit [11:0] a;
    bit [32:0] r;
    do begin
      a = $urandom;
      r = model_read(a);
    end while (r[32]);
    return a;
  endfunction

  task automatic scenario_access();
    bit [11:0] rw_regs[] = '{IRQ_ENABLE, SWEEP_PERIOD, DESC_CTRL, DESC_SRC_LO, DESC_SRC_HI,
        DESC_STRIDE, DESC_ROI, DESC_DST_LO, DESC_DST_HI, DESC_BINS, DESC_OFFSET, DESC_TILES,
        DESC_TILE_SIZE, DESC_PAIR0, 12'h144, 12'h148, 12'h14C, 12'h150, 12'h154, 12'h158,
        12'h15C};
    bit [11:0] ro_regs[] = '{ID, VERSION, CAPS0, CAPS1, STATUS, DONE_HEAD};
    bit [11:0] fixed_unmapped[] = '{12'h020, 12'h0FC, 12'h12C, 12'h13C, 12'h160, 12'h17C,
        12'h184, 12'h1FC, 12'h208, 12'hFFC};
    disable_liveness = 1;
    read_all();
    repeat (300) begin
      write_check(rw_regs[$urandom_range(0, rw_regs.size() - 1)], $urandom, 4'($urandom));
      if ($urandom_range(0, 3) == 0) read_check(rw_regs[$urandom_range(0, rw_regs.size() - 1)]);
    end
    read_all();
    foreach (ro_regs[i]) write_check(ro_regs[i], $urandom, 4'hF);
    foreach (fixed_unmapped[i]) begin
      write_check(fixed_unmapped[i], $urandom, 4'hF);
      read_check(fixed_unmapped[i]);
    end
    repeat (60) begin
      write_check(unmapped_addr(), $urandom, 4'($urandom));
      read_check(unmapped_addr());
    end
    // Unaligned byte addresses decode to their word.
    write_check(DESC_BINS + 12'd2, 32'h0000_0ABC, 4'h3);
    read_check(DESC_BINS + 12'd1);
    read_all();
  endtask

  task automatic scenario_queue();
    bit [31:0] status;
    disable_liveness = 0;
    bins_init_done = 0;
    private_init_done = 0;
    for (int i = 0; i < 16; i++) begin
      push_desc(random_desc(8'(i)));
      read_check(STATUS);
    end
    push_desc(good_histogram(8'd99));
    read_check(STATUS);
    read_check(ERROR);
    write_check(ERROR, 32'h1, 4'h1);
    read_check(ERROR);
    write_check(DESC_PUSH, 0, 4'h0);
    read_check(STATUS);
    bins_init_done = 1;
    wait_cycles(30);
    read_check(STATUS);
    private_init_done = 1;
    drain();
    pop_all();
    read_status_expect_idle();
    // Pushes and dispatch racing.
    repeat (40) begin
      push_desc(random_desc(8'($urandom)));
      if ($urandom_range(0, 3) == 0) pop_all();
    end
    drain();
    pop_all();
  endtask

  task automatic read_status_expect_idle();
    read_check(STATUS);
  endtask

  task automatic scenario_dispatch();
    int dispatches_before;
    bins_init_done = 1;
    private_init_done = 1;
    disable_liveness = 0;
    // Each ready alone holds dispatch.
    for (int r = 0; r < 4; r++) begin
      unit_ready = 4'hF & ~(4'b1 << r);
      dispatches_before = dispatch_count;
      repeat (3) push_desc(good_histogram(8'($urandom)));
      wait_cycles(60);
      if (dispatch_count != dispatches_before) fail($sformatf("dispatch with ready %0d low", r));
      unit_ready = 4'hF;
      drain();
    end
    // Init done, each half.
    for (int r = 0; r < 2; r++) begin
      bins_init_done = (r == 1);
      private_init_done = (r == 0);
      dispatches_before = dispatch_count;
      push_desc(good_histogram(8'($urandom)));
      wait_cycles(60);
      if (dispatch_count != dispatches_before) fail("dispatch dispatches_before init done");
      bins_init_done = 1;
      private_init_done = 1;
      drain();
    end
    pop_all();
    // Set release: two jobs take both sets, a third waits.
    auto_release = 0;
    dispatches_before = dispatch_count;
    repeat (3) push_desc(good_histogram(8'($urandom)));
    wait_cycles(80);
    if (dispatch_count != dispatches_before + 2) fail("set gating: expected two dispatches");
    auto_release = 1;
    drain();
    pop_all();
    // Completion entries: sixteen jobs unpopped hold dispatch.
    dispatches_before = dispatch_count;
    repeat (16) push_desc(random_desc(8'($urandom)));
    drain(5000, 0);
    repeat (3) push_desc(good_spectral(8'($urandom)));
    wait_cycles(80);
    if (dispatch_count != dispatches_before + 16) fail("completion gating: expected sixteen dispatches");
    read_check(STATUS);
    write_check(DONE_POP, 1, 4'h2);
    wait_cycles(40);
    if (dispatch_count != dispatches_before + 17) fail("completion gating: expected one more dispatch");
    pop_all();
    drain();
    pop_all();
    // Random readies.
    random_ready = 1;
    repeat (30) push_desc(random_desc(8'($urandom)));
    drain(20000);
    random_ready = 0;
    unit_ready = 4'hF;
    pop_all();
  endtask

  task automatic scenario_check();
    desc_t d;
    int bins_limit;
    bins_init_done = 1;
    private_init_done = 1;
    disable_liveness = 0;
    flag_percent = 0;
    // Each rule alone.
    for (int rule = 0; rule < 24; rule++) begin
      d = (rule >= 14) ? good_spectral(8'(rule)) : good_histogram(8'(rule));
      case (rule)
        0: d.width = 0;
        1: d.height = 0;
        2: begin
          d.format = 1;
          d.src[0] = 1;
        end
        3: begin
          d.format = 3;
          d.stride[0] = 1;
        end
        4: begin
          d.format = 0;
          d.src[0] = 1;
          d.stride[0] = 1;
        end
        5: d.dst[0] = 1;
        6: d.dst[$clog2(BUS_BYTES)-1] = 1;
        7: d.bin_count = 0;
        8: d.tiles_x = 0;
        9: d.tiles_y = 0;
        10: d.tile_width = 0;
        11: d.tile_height = 0;
        12: begin
          d.tiles_x = 1;
          d.tiles_y = 1;
          d.bin_count = SHARED_BINS;
        end
        13: begin
          d.tiles_x = 1;
          d.tiles_y = 1;
          d.bin_count = SHARED_BINS + 1;
        end
        14: d.height = d.width + 2;
        15: begin
          d.width = 5;
          d.height = 5;
        end
        16: begin
          d.width = 2;
          d.height = 2;
        end
        17: begin
          d.width = 66;
          d.height = 66;
        end
        18: begin
          d.width = 64;
          d.height = 64;
          d.pairs_m1 = 7;
          d.k1[7] = 63;
          d.k2[7] = 63;
        end
        19: begin
          d.pairs_m1 = 7;
          d.k1[7] = d.width;
        end
        20: begin
          d.pairs_m1 = 2;
          d.k2[2] = d.width;
        end
        21: begin
          d.pairs_m1 = 2;
          d.k1[3] = 63;
        end
        22: begin
          d.width = 4;
          d.height = 4;
          d.pairs_m1 = 0;
          d.k1[0] = 3;
          d.k2[0] = 4;
        end
        default: begin
          d.width = 4;
          d.height = 4;
          d.pairs_m1 = 0;
          d.k1[0] = 3;
          d.k2[0] = 3;
        end
      endcase
      push_desc(d);
    end
    drain();
    pop_all();
    // Grids at and beyond the shared bins.
    for (int g = 0; g < 24; g++) begin
      d = good_histogram(8'(100 + g));
      d.tiles_x = 13'(1 << $urandom_range(0, $clog2(SHARED_BINS)));
      d.tiles_y = 13'(1 << $urandom_range(0, $clog2(SHARED_BINS)));
      if (d.tiles_x * d.tiles_y > SHARED_BINS) d.tiles_y = 1;
      bins_limit = SHARED_BINS / (d.tiles_x * d.tiles_y);
      case (g % 4)
        0: d.bin_count = 13'(bins_limit);
        1: d.bin_count = 13'(bins_limit + 1);
        2: d.bin_count = 13'(bins_limit == 1 ? 1 : bins_limit - 1);
        default: d.bin_count = 13'(PRIV_BINS + g % 2);
      endcase
      if (g % 8 == 7) begin
        d.tiles_x = 13'h1FFF;
        d.tiles_y = 13'h1FFF;
        d.bin_count = 13'h1FFF;
      end
      if (g % 8 == 6) begin
        d.tiles_x = 13'(SHARED_BINS);
        d.tiles_y = 1;
        d.bin_count = 2;
      end
      push_desc(d);
      if (g % 8 == 0) begin
        drain();
        pop_all();
      end
    end
    drain();
    pop_all();
    // Private limits for spectral jobs.
    for (int n = 4; n <= 64; n += 2) begin
      d = good_spectral(8'(n));
      d.width = 16'(n);
      d.height = 16'(n);
      d.pairs_m1 = 3'($urandom_range(0, 7));
      for (int j = 0; j < 8; j++) begin
        d.k1[j] = 6'($urandom_range(0, n - 1));
        d.k2[j] = 6'($urandom_range(0, n - 1));
      end
      push_desc(d);
      if (n % 16 == 0) begin
        drain();
        pop_all();
      end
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
  // monitor counts the cycles where both land on the same edge.
  int race_w1c = 0;
  int race_pop = 0;
  int race_push = 0;

  always @(negedge clk) begin
    #0.15;
    if (rst_n && dut.write_fire) begin
      if (fire_address == ERROR && retire_valid && fire_data[1] && fire_strobe[0]) race_w1c++;
      if (fire_address == DONE_POP && retire_valid && fire_strobe != 0) race_pop++;
      if (fire_address == DESC_PUSH && job_push && fire_strobe != 0) race_push++;
    end
  end

  // Retire the oldest released job in the coming cycle.
  task automatic retire_now();
    while (unretired == 0) @(negedge clk);
    #0.01;
    retire_valid = 1;
    retire_read_error = 0;
    retire_write_error = 0;
    retire_overflow = 0;
    unretired--;
  endtask

  task automatic scenario_done();
    bins_init_done = 1;
    private_init_done = 1;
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
    // W1C of CONFIG against the retirement of an empty job. Short channel
    // delays keep the write within the swept window.
    driver.valid_delay_max = 0;
    driver.ready_delay_max = 0;
    driver.write_order = 0;
    auto_retire = 0;
    flag_percent = 0;
    for (int delay = 0; delay < 10; delay++) begin
      desc_t d;
      d = good_histogram(8'(delay + 10));
      d.width = 0;
      push_desc(d);
      while (unretired == 0) @(negedge clk);
      write_check(ERROR, 32'h1F, 4'h1);
      fork
        write_check(ERROR, 32'h2, 4'h1);
        begin
          wait_cycles(delay);
          retire_now();
        end
      join
      wait_cycles(2);
      read_check(ERROR);
      pop_all();
    end
    // Pop against retirement with one record waiting.
    for (int delay = 0; delay < 10; delay++) begin
      repeat (2) push_desc(good_histogram(8'(delay + 40)));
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
      pop_all();
    end
    // Pop with no record waiting, against the first retirement.
    for (int delay = 0; delay < 8; delay++) begin
      push_desc(good_histogram(8'(delay + 60)));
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
    // Push against dispatch.
    for (int delay = 0; delay < 10; delay++) begin
      unit_ready = 4'h7;
      push_desc(good_histogram(8'(delay + 80)));
      load_desc(good_spectral(8'(delay + 90)));
      wait_cycles(30);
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
    // Push into a full queue against dispatch.
    for (int delay = 0; delay < 10; delay++) begin
      unit_ready = 4'h7;
      repeat (16) push_desc(good_histogram(8'(delay)));
      wait_cycles(30);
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
    // Interrupt enables.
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
    $display("races on one edge: W1C %0d, pop %0d, push %0d", race_w1c, race_pop, race_push);
    if (race_w1c == 0) fail("W1C and retirement never met on one edge");
    if (race_pop == 0) fail("pop and retirement never met on one edge");
    if (race_push == 0) fail("push and dispatch never met on one edge");
  endtask

  task automatic scenario_reset();
    bit [1:0] resp;
    bins_init_done = 1;
    private_init_done = 1;
    disable_liveness = 0;
    // Reset with jobs queued, in flight and records waiting.
    auto_retire = 1;
    repeat (6) push_desc(random_desc(8'($urandom)));
    unit_ready = 4'h0;
    repeat (3) push_desc(random_desc(8'($urandom)));
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    reset_dut(3);
    unit_ready = 4'hF;
    read_all();
    // Reset in the middle of writes and reads, at each phase.
    for (int phase = 0; phase < 6; phase++) begin
      fork
        begin
          bit [1:0] r;
          bit [31:0] data;
          if (phase % 2 == 0) driver.write(DESC_BINS, $urandom, 4'hF, r);
          else driver.read_expect(STATUS, data, r);
        end
        begin
          wait_cycles(phase / 2 + 1);
        end
      join_any
      disable fork;
      reset_dut(1 + phase % 2);
      driver.read_expected_valid = 0;
      // Access in the first cycle after reset: valid is already high at the
      // first edge with rst_n high.
      bus.awaddr = SWEEP_PERIOD;
      bus.awvalid = 1;
      bus.wdata = 32'h00AB_CDEF;
      bus.wstrb = 4'hF;
      bus.wvalid = 1;
      bus.araddr = ID;
      bus.arvalid = 1;
      #0.5;
      if (!bus.awready || !bus.wready || !bus.arready)
        fail("slave not ready in the first cycle after reset");
      @(negedge clk);
      bus.awvalid = 0;
      bus.wvalid = 0;
      bus.arvalid = 0;
      while (!bus.rvalid) @(negedge clk);
      if (bus.rdata !== 32'h4353_5748 || bus.rresp !== OKAY) fail("first read after reset");
      bus.rready = 1;
      @(negedge clk);
      bus.rready = 0;
      driver.read_expected_valid = 0;
      while (!bus.bvalid) @(negedge clk);
      if (bus.bresp !== OKAY) fail("first write after reset");
      bus.bready = 1;
      @(negedge clk);
      bus.bready = 0;
      read_check(SWEEP_PERIOD);
      push_desc(good_histogram(8'(phase)));
      drain();
      pop_all();
      read_all();
    end
  endtask

  task automatic scenario_random();
    bins_init_done = 1;
    private_init_done = 1;
    disable_liveness = 0;
    random_ready = 1;
    flag_percent = 15;
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    write_check(SWEEP_PERIOD, $urandom, 4'hF);
    repeat (400) begin
      case ($urandom_range(0, 9))
        0, 1, 2, 3: push_desc(random_desc(8'($urandom)));
        4: write_check(DESC_PUSH, 1, 4'hF);
        5: pop_all();
        6: write_check(ERROR, $urandom, 4'($urandom));
        7: read_check(STATUS);
        8: write_check(SWEEP_PERIOD, $urandom, 4'($urandom));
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
    words = '{{8'd0, d.tag, 5'd0, d.pairs_m1, d.shift, d.format, 1'b0, d.mode}, d.src[31:0],
              {24'd0, d.src[39:32]}, {8'd0, d.stride}, {d.height, d.width}, d.dst[31:0],
              {24'd0, d.dst[39:32]}, {19'd0, d.bin_count}, {16'd0, d.offset},
              {3'd0, d.tiles_y, 3'd0, d.tiles_x}, {d.tile_height, d.tile_width}};
    foreach (words[i]) begin
      address.push_back(DESC_CTRL + 12'(4 * i));
      data.push_back(words[i]);
      strobe.push_back(4'hF);
    end
    for (int j = 0; j < 8; j++) begin
      address.push_back(DESC_PAIR0 + 12'(4 * j));
      data.push_back({18'd0, d.k2[j], 2'd0, d.k1[j]});
      strobe.push_back(4'hF);
    end
    address.push_back(DESC_PUSH);
    data.push_back($urandom);
    strobe.push_back(4'(1 << $urandom_range(0, 3)));
  endtask

  task automatic scenario_overlap();
    bit [11:0] rw_regs[$] = '{IRQ_ENABLE, SWEEP_PERIOD, DESC_CTRL, DESC_SRC_LO, DESC_SRC_HI,
        DESC_STRIDE, DESC_ROI, DESC_DST_LO, DESC_DST_HI, DESC_BINS, DESC_OFFSET, DESC_TILES,
        DESC_TILE_SIZE, DESC_PAIR0, 12'h144, 12'h15C};
    bit [11:0] other_regs[$] = '{ID, STATUS, ERROR, DESC_PUSH, DONE_HEAD, DONE_POP, 12'h020,
        12'h12C, 12'h184, 12'hFFC};
    bins_init_done = 1;
    private_init_done = 1;
    disable_liveness = 0;
    flag_percent = 10;

    driver.hold_sweep(writes, '{IRQ_ENABLE}, 32'h3);

    // Random streams: descriptors with their push, one word written over
    // and over, and any mix of words, with reads beside them
    for (int phase = 0; phase < 4; phase++) begin
      driver.stream_phase(phase);
      repeat (40) begin
        bit [11:0] address[$];
        bit [31:0] data[$];
        bit [3:0] strobe[$];
        bit [1:0] response[$];
        if ($urandom_range(0, 2) == 0) desc_stream(random_desc(8'($urandom)), address, data, strobe);
        else register_stream(rw_regs, other_regs, address, data, strobe);
        driver.stream_with_reads(address, data, strobe, '{STATUS, ERROR}, response);
        if (model_done.size() > 8) pop_all();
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
    $display("scenario %0d: %0d dispatches, %0d retirements, %0d errors", SCENARIO, dispatch_count,
             retire_count, errors);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
