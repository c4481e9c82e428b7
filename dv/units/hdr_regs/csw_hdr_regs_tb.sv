`timescale 1ns / 1ps

module tb #(
    parameter LANES = 8,
    parameter MAX_WIDTH = 4096,
    parameter MAX_HEIGHT = 4096,
    parameter EXPOSURES = 4,
    parameter PARAM_SETS = 4,
    parameter SCENARIO = 0
) ();
  import csw_register_pkg::*;

  localparam SCENARIO_ACCESS = 0;
  localparam SCENARIO_QUEUE = 1;
  localparam SCENARIO_DISPATCH = 2;
  localparam SCENARIO_CHECK = 3;
  localparam SCENARIO_LOCK = 4;
  localparam SCENARIO_DONE = 5;
  localparam SCENARIO_RESET = 6;
  localparam SCENARIO_RANDOM = 7;
  localparam SCENARIO_OVERLAP = 8;

  localparam QUEUE_DEPTH = 8;
  localparam DONE_DEPTH = 8;
  localparam WATCHDOG_CYCLES = 600000;
  localparam DISPATCH_LIMIT = 4;
  localparam SET_BITS = 780;
  localparam SET_WORDS = 32;

  // REGISTER OFFSETS
  localparam [11:0] ID = 12'h000;
  localparam [11:0] VERSION = 12'h004;
  localparam [11:0] CAPS0 = 12'h008;
  localparam [11:0] CAPS1 = 12'h00C;
  localparam [11:0] IRQ_ENABLE = 12'h010;
  localparam [11:0] STATUS = 12'h014;
  localparam [11:0] ERROR = 12'h018;
  localparam [11:0] DESC_CTRL = 12'h100;
  localparam [11:0] DESC_SIZE = 12'h104;
  localparam [11:0] DESC_RAW_STRIDE = 12'h108;
  localparam [11:0] DESC_OUT_STRIDE = 12'h10C;
  localparam [11:0] DESC_EXP_LO0 = 12'h110;
  localparam [11:0] DESC_PREV_LO = 12'h130;
  localparam [11:0] DESC_PREV_HI = 12'h134;
  localparam [11:0] DESC_OUT_LO = 12'h138;
  localparam [11:0] DESC_OUT_HI = 12'h13C;
  localparam [11:0] DESC_PUSH = 12'h180;
  localparam [11:0] DONE_HEAD = 12'h200;
  localparam [11:0] DONE_POP = 12'h204;
  localparam [11:0] DONE_GHOST = 12'h208;
  localparam [11:0] DONE_CLIPPED = 12'h20C;
  localparam [11:0] DONE_MOTION = 12'h210;
  localparam [11:0] SET_BASE = 12'h400;
  localparam [11:0] SET_STEP = 12'h080;

  // Set window offsets
  localparam [6:0] GAIN0 = 7'h00;
  localparam [6:0] BLACK_A0 = 7'h10;
  localparam [6:0] KNEE0 = 7'h30;
  localparam [6:0] GHOST0 = 7'h3C;
  localparam [6:0] SATURATION = 7'h48;
  localparam [6:0] TEMPORAL = 7'h4C;
  localparam [6:0] MOTION_SHIFT0 = 7'h50;
  localparam [6:0] SET_HOLE = 7'h5C;
  localparam [6:0] BLEND0 = 7'h60;

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.3 clk = !clk;

  // DUT SIGNALS
  csw_axil_if bus (.clk(clk));
  wire                         irq;

  wire                         job_push;
  wire                         job_bad;
  wire [                  2:0] job_exposures;
  wire [                  2:0] job_format;
  wire                         job_temporal;
  wire                         job_policy;
  wire [                  1:0] job_set;
  wire [                 15:0] job_width;
  wire [                 15:0] job_height;
  wire [      EXPOSURES*40-1:0] job_exp_base;
  wire [                 23:0] job_raw_stride;
  wire [                 39:0] job_prev_base;
  wire [                 39:0] job_out_base;
  wire [                 23:0] job_out_stride;
  reg                          fetch_job_ready = 1;
  reg                          out_job_ready = 1;
  wire [PARAM_SETS*SET_BITS-1:0] param_sets;
  reg                          retire_valid = 0;
  reg                          retire_read_error = 0;
  reg                          retire_write_error = 0;
  reg  [                 24:0] retire_ghost = 0;
  reg  [                 24:0] retire_clipped = 0;
  reg  [                 24:0] retire_motion = 0;

  csw_hdr_regs #(
      .LANES(LANES),
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT),
      .EXPOSURES(EXPOSURES),
      .PARAM_SETS(PARAM_SETS)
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
      .job_bad(job_bad),
      .job_exposures(job_exposures),
      .job_format(job_format),
      .job_temporal(job_temporal),
      .job_policy(job_policy),
      .job_set(job_set),
      .job_width(job_width),
      .job_height(job_height),
      .job_exp_base(job_exp_base),
      .job_raw_stride(job_raw_stride),
      .job_prev_base(job_prev_base),
      .job_out_base(job_out_base),
      .job_out_stride(job_out_stride),
      .fetch_job_ready(fetch_job_ready),
      .out_job_ready(out_job_ready),
      .param_sets(param_sets),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_ghost(retire_ghost),
      .retire_clipped(retire_clipped),
      .retire_motion(retire_motion)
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
    bit [2:0]  exposures;
    bit [2:0]  format;
    bit        temporal;
    bit        policy;
    bit        barrier;
    bit [1:0]  set;
    bit [7:0]  tag;
    bit [15:0] width;
    bit [15:0] height;
    bit [23:0] raw_stride;
    bit [23:0] out_stride;
    bit [39:0] exp_base[4];
    bit [39:0] prev;
    bit [39:0] out;
  } desc_t;

  typedef struct {
    bit [7:0]  tag;
    bit [1:0]  set;
    bit        config_error;
    bit        read_error;
    bit        write_error;
    bit [24:0] ghost;
    bit [24:0] clipped;
    bit [24:0] motion;
  } record_t;

  desc_t     shadow;
  bit [31:0] model_set[4][SET_WORDS];
  int        model_lock[4];
  bit [ 1:0] model_irq_enable;
  bit [ 4:0] model_error;
  desc_t     model_queue[$];
  record_t   model_pending[$];
  record_t   model_done[$];
  bit        model_irq;
  int        dispatch_count;
  int        retire_count;
  int        stall_cycles;
  int        locked_refusals;
  int        dropped_pushes = 0;

  function automatic void model_reset();
    shadow = '{default: 0};
    foreach (model_set[s, w]) model_set[s][w] = 0;
    foreach (model_lock[s]) model_lock[s] = 0;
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
    if (d.exposures == 0 || d.exposures > EXPOSURES) return 1;
    if (d.format > 3) return 1;
    if (d.set >= PARAM_SETS) return 1;
    if (d.width == 0 || d.width > MAX_WIDTH || d.width % 16 != 0) return 1;
    if (d.height == 0 || d.height > MAX_HEIGHT) return 1;
    for (int i = 0; i < d.exposures; i++) if (d.exp_base[i] % 256 != 0) return 1;
    if (d.raw_stride % 256 != 0 || d.out_stride % 256 != 0 || d.out % 256 != 0) return 1;
    if (d.temporal && d.prev % 256 != 0) return 1;
    if (d.raw_stride < 2 * d.width || d.out_stride < 4 * d.width) return 1;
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

  // PARAMETER SET WORDS
  // Word w of a set window is at offset 4w. Word 23 (offset 0x5C) is a hole.
  function automatic bit set_word_mapped(input int w);
    return w != 23;
  endfunction

  function automatic bit [31:0] set_word_store(input int w, input bit [31:0] value);
    bit [8:0] low;
    bit [8:0] high;
    if (w < 4) return value & 32'h000F_FFFF;
    if (w < 15) return value;
    if (w < 18) return value & 32'h1FFF_FFFF;
    if (w == 18) return value & 32'h0000_FFFF;
    if (w == 19) return value & 32'h0000_001F;
    if (w < 23) return value;
    low = value[8:0];
    high = value[24:16];
    if (low > 256) low = 256;
    if (high > 256) high = 256;
    return {7'd0, high, 7'd0, low};
  endfunction

  // The packed set of the HDR interface specification, section Parameter sets
  function automatic bit [SET_BITS-1:0] pack_set(input int s);
    bit [SET_BITS-1:0] p;
    p = 0;
    for (int i = 0; i < 4; i++) p[0+i*20+:20] = model_set[s][i][19:0];
    for (int n = 0; n < 16; n++) p[80+n*16+:16] = model_set[s][4+n/2][16*(n%2)+:16];
    for (int j = 0; j < 3; j++) begin
      p[336+j*16+:16] = model_set[s][12+j][15:0];
      p[384+j*16+:16] = model_set[s][12+j][31:16];
      p[432+j*24+:24] = model_set[s][15+j][23:0];
      p[504+j*5+:5] = model_set[s][15+j][28:24];
    end
    p[519+:16] = model_set[s][18][15:0];
    p[535+:5] = model_set[s][19][4:0];
    for (int n = 0; n < 24; n++) p[540+n*4+:4] = model_set[s][20+n/8][4*(n%8)+:4];
    for (int n = 0; n < 16; n++) p[636+n*9+:9] = model_set[s][24+n/2][16*(n%2)+:9];
    return p;
  endfunction

  function automatic bit model_irq_condition();
    return (model_irq_enable[0] && model_done.size() != 0) ||
        (model_irq_enable[1] && model_error != 0);
  endfunction

  function automatic bit [31:0] head_word(input record_t r);
    return {16'd0, r.tag, 3'd0, r.write_error, r.read_error, r.config_error, 1'b0, 1'b1};
  endfunction

  function automatic bit [31:0] ctrl_word(input desc_t d);
    return {
      8'd0,
      d.tag,
      2'd0,
      d.set,
      1'b0,
      d.barrier,
      d.policy,
      d.temporal,
      1'b0,
      d.format,
      1'b0,
      d.exposures
    };
  endfunction

  function automatic bit [3:0] model_locked();
    bit [3:0] locked;
    locked = 0;
    for (int s = 0; s < PARAM_SETS; s++) locked[s] = (model_lock[s] != 0);
    return locked;
  endfunction

  // Expected read, with the mapped flag in bit 32.
  function automatic bit [32:0] model_read(input bit [11:0] addr);
    bit [31:0] value;
    bit mapped;
    bit waiting;
    bit [11:0] word;
    mapped = 1;
    value = 0;
    waiting = (model_done.size() != 0);
    word = {addr[11:2], 2'b00};
    if (word >= SET_BASE && word < SET_BASE + 4 * SET_STEP) begin
      int s;
      int w;
      s = (word - SET_BASE) / SET_STEP;
      w = ((word - SET_BASE) % SET_STEP) / 4;
      if (s < PARAM_SETS && set_word_mapped(w)) return {1'b1, model_set[s][w]};
      return 33'd0;
    end
    if (word >= DESC_EXP_LO0 && word < DESC_PREV_LO) begin
      int i;
      i = (word - DESC_EXP_LO0) / 8;
      if (word[2]) return {1'b1, 24'd0, shadow.exp_base[i][39:32]};
      return {1'b1, shadow.exp_base[i][31:0]};
    end
    case (word)
      ID: value = 32'h4353_4844;
      VERSION: value = 32'h0000_0001;
      CAPS0: value = {16'd0, 4'(PARAM_SETS), 4'(EXPOSURES), 8'(LANES)};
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
        model_locked(),
        1'b0,
        model_queue.size() == QUEUE_DEPTH,
        model_pending.size() != 0,
        1'b0
      };
      ERROR: value = {27'd0, model_error};
      DESC_CTRL: value = ctrl_word(shadow);
      DESC_SIZE: value = {shadow.height, shadow.width};
      DESC_RAW_STRIDE: value = {8'd0, shadow.raw_stride};
      DESC_OUT_STRIDE: value = {8'd0, shadow.out_stride};
      DESC_PREV_LO: value = shadow.prev[31:0];
      DESC_PREV_HI: value = {24'd0, shadow.prev[39:32]};
      DESC_OUT_LO: value = shadow.out[31:0];
      DESC_OUT_HI: value = {24'd0, shadow.out[39:32]};
      DESC_PUSH, DONE_POP: value = 0;
      DONE_HEAD: value = waiting ? head_word(model_done[0]) : 32'd0;
      DONE_GHOST: value = waiting ? {7'd0, model_done[0].ghost} : 32'd0;
      DONE_CLIPPED: value = waiting ? {7'd0, model_done[0].clipped} : 32'd0;
      DONE_MOTION: value = waiting ? {7'd0, model_done[0].motion} : 32'd0;
      default: mapped = 0;
    endcase
    return {mapped, value};
  endfunction

  // Register write effect at its edge. Push, pop and the W1C mask are
  // returned so that the monitor orders them against the other events of
  // the edge; a write to a locked set is refused against the counts before
  // the edge.
  function automatic bit model_write(input bit [11:0] addr, input bit [31:0] data,
                                     input bit [3:0] strobe, output bit push, output bit pop,
                                     output bit [4:0] clear, output bit locked);
    bit [32:0] old;
    bit [31:0] merged;
    bit [11:0] word;
    old = model_read(addr);
    merged = byte_merge(old[31:0], data, strobe);
    word = {addr[11:2], 2'b00};
    push = 0;
    pop = 0;
    clear = 0;
    locked = 0;
    if (word >= SET_BASE && word < SET_BASE + 4 * SET_STEP) begin
      int s;
      int w;
      s = (word - SET_BASE) / SET_STEP;
      w = ((word - SET_BASE) % SET_STEP) / 4;
      if (!old[32]) return 0;
      if (model_lock[s] != 0) begin
        locked = 1;
        return 0;
      end
      model_set[s][w] = set_word_store(w, merged);
      return 1;
    end
    if (word >= DESC_EXP_LO0 && word < DESC_PREV_LO) begin
      int i;
      i = (word - DESC_EXP_LO0) / 8;
      if (word[2]) shadow.exp_base[i][39:32] = merged[7:0];
      else shadow.exp_base[i][31:0] = merged;
      return 1;
    end
    case (word)
      IRQ_ENABLE: model_irq_enable = merged[1:0];
      ERROR: clear = data[4:0] & {5{strobe[0]}};
      DESC_CTRL: begin
        shadow.exposures = merged[2:0];
        shadow.format = merged[6:4];
        shadow.temporal = merged[8];
        shadow.policy = merged[9];
        shadow.barrier = merged[10];
        shadow.set = merged[13:12];
        shadow.tag = merged[23:16];
      end
      DESC_SIZE: begin
        shadow.width  = merged[15:0];
        shadow.height = merged[31:16];
      end
      DESC_RAW_STRIDE: shadow.raw_stride = merged[23:0];
      DESC_OUT_STRIDE: shadow.out_stride = merged[23:0];
      DESC_PREV_LO: shadow.prev[31:0] = merged;
      DESC_PREV_HI: shadow.prev[39:32] = merged[7:0];
      DESC_OUT_LO: shadow.out[31:0] = merged;
      DESC_OUT_HI: shadow.out[39:32] = merged[7:0];
      DESC_PUSH: push = (strobe != 0);
      DONE_POP: pop = (strobe != 0);
      default: ;
    endcase
    return old[32];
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
  bit        write_mapped_expected;
  bit        write_seen = 0;

  // Write that the unit performs at the coming edge
  bit [11:0] fire_address;
  bit [31:0] fire_data;
  bit [ 3:0] fire_strobe;

  function automatic void check_job_fields(input desc_t d);
    bit bad;
    bad = expect_bad(d);
    if (job_bad !== bad) fail($sformatf("job_bad %0b, expected %0b (tag %0d)", job_bad, bad, d.tag));
    if (job_exposures !== d.exposures || job_format !== d.format ||
        job_temporal !== d.temporal || job_policy !== d.policy || job_set !== d.set ||
        job_width !== d.width || job_height !== d.height || job_raw_stride !== d.raw_stride ||
        job_out_stride !== d.out_stride || job_prev_base !== d.prev || job_out_base !== d.out)
      fail($sformatf("job fields differ from the pushed descriptor (tag %0d)", d.tag));
    for (int i = 0; i < EXPOSURES; i++) begin
      if (job_exp_base[i*40+:40] !== d.exp_base[i])
        fail($sformatf("job_exp_base %0d differs from the pushed descriptor (tag %0d)", i, d.tag));
    end
  endfunction

  bit dispatch_allowed;
  always @(negedge clk) begin
    #0.1;
    if (!rst_n) begin
      if (bus.awready || bus.wready || bus.bvalid || bus.arready || bus.rvalid || job_push || irq)
        fail("a ready or valid output or irq is high in reset");
      model_reset();
      read_snapshot_due = 0;
      writes.clear();
    end else begin
      bit push;
      bit pop;
      bit locked;
      bit [4:0] clear;
      bit [4:0] set;
      bit queue_was_full;
      int done_before;

      // Interrupt, one cycle behind its condition
      if (irq !== model_irq) fail($sformatf("irq %0b, expected %0b", irq, model_irq));

      // Parameter sets as the model holds them
      for (int s = 0; s < PARAM_SETS; s++) begin
        if (param_sets[s*SET_BITS+:SET_BITS] !== pack_set(s))
          fail($sformatf("param_sets of set %0d differ from the written registers", s));
      end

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
      locked = 0;
      if (dut.write_fire && writes.perform(fire_address, fire_data, fire_strobe)) begin
        write_mapped_expected = model_write(fire_address, fire_data, fire_strobe, push, pop, clear,
                                            locked);
        writes.expect_response(write_mapped_expected ? OKAY : SLVERR);
        write_seen = 1;
        if (locked) begin
          set[4] = 1;
          locked_refusals++;
        end
      end
      queue_was_full = (model_queue.size() == QUEUE_DEPTH);
      done_before = model_done.size();

      dispatch_allowed = (model_queue.size() != 0) && fetch_job_ready && out_job_ready &&
          (model_pending.size() + model_done.size() < DONE_DEPTH) &&
          !(model_queue[0].barrier && model_pending.size() != 0);

      if (job_push) begin
        desc_t   d;
        record_t r;
        if (!dispatch_allowed) fail("job_push while dispatch is not allowed");
        if (model_queue.size() == 0) begin
          fail("job_push with an empty queue");
        end else begin
          d = model_queue.pop_front();
          check_job_fields(d);
          r = '{tag: d.tag, set: d.set, config_error: expect_bad(d), default: 0};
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
        if (queue_was_full) begin
          set[0] = 1;
          dropped_pushes++;
        end else begin
          model_queue.push_back(shadow);
          if (shadow.set < PARAM_SETS) model_lock[shadow.set]++;
        end
      end

      if (retire_valid) begin
        record_t r;
        if (model_pending.size() == 0) begin
          fail("testbench retired with nothing pending");
        end else begin
          r = model_pending.pop_front();
          r.read_error = retire_read_error;
          r.write_error = retire_write_error;
          r.ghost = retire_ghost;
          r.clipped = retire_clipped;
          r.motion = retire_motion;
          set[1] = r.config_error;
          set[2] = r.read_error;
          set[3] = r.write_error;
          if (r.set < PARAM_SETS) model_lock[r.set]--;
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

  // The expected response is taken at the write's own edge, because a
  // parameter set may lock or unlock while the write waits.
  task automatic write_check(input bit [11:0] addr, input bit [31:0] data,
                             input bit [3:0] strobe = 4'hF);
    bit [1:0] resp;
    write_seen = 0;
    driver.write(addr, data, strobe, resp);
    if (!write_seen) fail($sformatf("write 0x%03x answered without taking effect", addr));
    else if (resp !== (write_mapped_expected ? OKAY : SLVERR))
      fail($sformatf("write 0x%03x: resp %0d, expected OKAY %0b", addr, resp,
                     write_mapped_expected));
  endtask

  task automatic read_check(input bit [11:0] addr);
    bit [31:0] data;
    bit [ 1:0] resp;
    driver.read_expect(addr, data, resp);
  endtask

  function automatic bit [11:0] set_addr(input int s, input bit [6:0] offset);
    return SET_BASE + 12'(s) * SET_STEP + 12'(offset);
  endfunction

  // ---------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------

  function automatic desc_t good_desc(input bit [7:0] tag);
    desc_t d;
    int bytes;
    d = '{default: 0};
    d.tag = tag;
    d.exposures = 3'($urandom_range(1, EXPOSURES));
    d.format = 3'($urandom_range(0, 3));
    d.temporal = 1'($urandom);
    d.policy = 1'($urandom);
    d.barrier = ($urandom_range(0, 7) == 0);
    d.set = 2'($urandom_range(0, PARAM_SETS - 1));
    d.width = 16'(16 * $urandom_range(1, MAX_WIDTH / 16));
    d.height = 16'($urandom_range(1, MAX_HEIGHT));
    d.raw_stride = 24'(((2 * d.width + 255) / 256 + $urandom_range(0, 3)) * 256);
    d.out_stride = 24'(((4 * d.width + 255) / 256 + $urandom_range(0, 3)) * 256);
    for (int i = 0; i < 4; i++) d.exp_base[i] = {8'($urandom), 24'($urandom), 8'd0};
    d.prev = {8'($urandom), 24'($urandom), 8'd0};
    d.out = {8'($urandom), 24'($urandom), 8'd0};
    // Unused bases carry any value
    for (int i = d.exposures; i < 4; i++) d.exp_base[i][7:0] = 8'($urandom);
    if (!d.temporal) d.prev[7:0] = 8'($urandom);
    return d;
  endfunction

  function automatic desc_t random_desc(input bit [7:0] tag);
    desc_t d;
    d = good_desc(tag);
    case ($urandom_range(0, 15))
      0: d.exposures = ($urandom_range(0, 1) == 0) ? 3'd0 : 3'($urandom_range(EXPOSURES + 1, 7));
      1: d.format = 3'($urandom_range(4, 7));
      2: d.width = ($urandom_range(0, 1) == 0) ? 16'd0 : 16'(MAX_WIDTH + 16);
      3: d.width[3:0] = 4'($urandom_range(1, 15));
      4: d.height = ($urandom_range(0, 1) == 0) ? 16'd0 : 16'($urandom_range(MAX_HEIGHT + 1, 65535));
      5: d.exp_base[$urandom_range(0, d.exposures - 1)][7:0] = 8'($urandom_range(1, 255));
      6: d.raw_stride[7:0] = 8'($urandom_range(1, 255));
      7: d.out_stride[7:0] = 8'($urandom_range(1, 255));
      8: d.out[7:0] = 8'($urandom_range(1, 255));
      9: begin
        d.temporal = 1;
        d.prev[7:0] = 8'($urandom_range(1, 255));
      end
      10: d.raw_stride = 24'(((2 * d.width) / 256) * 256);
      11: d.out_stride = 24'(((4 * d.width) / 256) * 256);
      default: ;
    endcase
    return d;
  endfunction

  task automatic load_desc(input desc_t d);
    // Reserved bits of DESC_CTRL get random values
    write_check(DESC_CTRL, ctrl_word(d) | ($urandom & 32'hFF00_C888));
    write_check(DESC_SIZE, {d.height, d.width});
    write_check(DESC_RAW_STRIDE, {8'($urandom), d.raw_stride});
    write_check(DESC_OUT_STRIDE, {8'($urandom), d.out_stride});
    for (int i = 0; i < 4; i++) begin
      write_check(DESC_EXP_LO0 + 12'(8 * i), d.exp_base[i][31:0]);
      write_check(DESC_EXP_LO0 + 12'(8 * i + 4), {24'($urandom), d.exp_base[i][39:32]});
    end
    write_check(DESC_PREV_LO, d.prev[31:0]);
    write_check(DESC_PREV_HI, {24'($urandom), d.prev[39:32]});
    write_check(DESC_OUT_LO, d.out[31:0]);
    write_check(DESC_OUT_HI, {24'd0, d.out[39:32]});
  endtask

  task automatic push_desc(input desc_t d);
    load_desc(d);
    write_check(DESC_PUSH, $urandom, 4'(1 << $urandom_range(0, 3)));
  endtask

  // ---------------------------------------------------------------------
  // DOWNSTREAM MODEL
  // Retires jobs in dispatch order after random delays, with random flags
  // and counts.
  // ---------------------------------------------------------------------

  bit auto_retire = 1;
  bit random_ready = 0;
  int flag_percent = 10;
  int job_delay_max = 40;
  int unretired = 0;
  int retire_timer = 0;

  task automatic drive_retire();
    retire_valid = 1;
    retire_read_error = ($urandom_range(1, 100) <= flag_percent);
    retire_write_error = ($urandom_range(1, 100) <= flag_percent);
    retire_ghost = 25'($urandom);
    retire_clipped = 25'($urandom);
    retire_motion = 25'($urandom);
    unretired--;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      unretired = 0;
      retire_valid = 0;
    end else begin
      retire_valid = 0;
      retire_read_error = 1'($urandom);
      retire_write_error = 1'($urandom);
      retire_ghost = 25'($urandom);
      if (auto_retire && unretired != 0) begin
        if (retire_timer == 0) begin
          drive_retire();
          retire_timer = $urandom_range(0, job_delay_max);
        end else begin
          retire_timer--;
        end
      end
      if (random_ready) begin
        fetch_job_ready = 1'($urandom);
        out_job_ready = ($urandom_range(0, 3) != 0);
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

  task automatic set_ready(input bit ready);
    fetch_job_ready = ready;
    out_job_ready   = ready;
  endtask

  task automatic pop_all();
    while (model_done.size() != 0) begin
      read_check(DONE_HEAD);
      read_check(DONE_GHOST);
      read_check(DONE_CLIPPED);
      read_check(DONE_MOTION);
      write_check(DONE_POP, 1, 4'h1);
    end
    read_check(DONE_HEAD);
  endtask

  // Records are popped when every completion entry is held, so a long
  // queue drains.
  task automatic drain(input int limit = 8000, input bit auto_pop = 1);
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

  task automatic read_set(input int s);
    for (int w = 0; w < SET_WORDS; w++) read_check(set_addr(s, 7'(4 * w)));
  endtask

  task automatic read_all();
    read_check(ID);
    read_check(VERSION);
    read_check(CAPS0);
    read_check(CAPS1);
    read_check(IRQ_ENABLE);
    read_check(STATUS);
    read_check(ERROR);
    for (int a = DESC_CTRL; a <= DESC_OUT_HI; a += 4) read_check(12'(a));
    read_check(DESC_PUSH);
    read_check(DONE_HEAD);
    read_check(DONE_POP);
    read_check(DONE_GHOST);
    read_check(DONE_CLIPPED);
    read_check(DONE_MOTION);
    for (int s = 0; s < 4; s++) read_set(s);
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

  function automatic bit [11:0] random_set_addr(input int s);
    int w;
    do w = $urandom_range(0, SET_WORDS - 1); while (!set_word_mapped(w));
    return set_addr(s, 7'(4 * w));
  endfunction

  // Retire the oldest dispatched job at the coming edge, one a cycle.
  task automatic retire_now();
    while (unretired == 0) @(negedge clk);
    #0.01;
    drive_retire();
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------

  task automatic scenario_access();
    bit [11:0] rw_regs[$];
    bit [11:0] ro_regs[] = '{ID, VERSION, CAPS0, CAPS1, STATUS, DONE_HEAD, DONE_GHOST,
        DONE_CLIPPED, DONE_MOTION};
    bit [11:0] fixed_unmapped[] = '{12'h01C, 12'h020, 12'h0FC, 12'h140, 12'h17C, 12'h184,
        12'h1FC, 12'h214, 12'h300, 12'h3FC, 12'h45C, 12'h4DC, 12'h600, 12'h7FC, 12'h800,
        12'hFFC};
    disable_liveness = 1;
    set_ready(0);
    rw_regs.push_back(IRQ_ENABLE);
    for (int a = DESC_CTRL; a <= DESC_OUT_HI; a += 4) rw_regs.push_back(12'(a));
    for (int s = 0; s < PARAM_SETS; s++) begin
      for (int w = 0; w < SET_WORDS; w++) begin
        if (set_word_mapped(w)) rw_regs.push_back(set_addr(s, 7'(4 * w)));
      end
    end
    read_all();
    repeat (500) begin
      write_check(rw_regs[$urandom_range(0, rw_regs.size() - 1)], $urandom, 4'($urandom));
      if ($urandom_range(0, 3) == 0) read_check(rw_regs[$urandom_range(0, rw_regs.size() - 1)]);
    end
    read_all();
    // Reserved bits, all ones then all zeros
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
    repeat (80) begin
      write_check(unmapped_addr(), $urandom, 4'($urandom));
      read_check(unmapped_addr());
    end
    // Blend entries above 256, whole and by bytes
    for (int s = 0; s < PARAM_SETS; s++) begin
      write_check(set_addr(s, BLEND0), 32'h0101_0100, 4'hF);
      read_check(set_addr(s, BLEND0));
      write_check(set_addr(s, BLEND0 + 4), 32'h01FF_0101, 4'hF);
      read_check(set_addr(s, BLEND0 + 4));
      write_check(set_addr(s, BLEND0 + 8), 32'h0100_0100, 4'hF);
      write_check(set_addr(s, BLEND0 + 8), 32'h0000_0005, 4'h1);
      read_check(set_addr(s, BLEND0 + 8));
      write_check(set_addr(s, BLEND0 + 8), 32'h0007_0000, 4'h4);
      read_check(set_addr(s, BLEND0 + 8));
      write_check(set_addr(s, BLEND0 + 12), 32'h00FF_00FF, 4'h5);
      write_check(set_addr(s, BLEND0 + 12), 32'h0100_0100, 4'h2);
      read_check(set_addr(s, BLEND0 + 12));
    end
    // Byte addresses decode to their word
    write_check(DESC_SIZE + 12'd2, 32'h0000_0ABC, 4'h3);
    read_check(DESC_SIZE + 12'd1);
    write_check(set_addr(0, GHOST0) + 12'd3, 32'h1234_5678, 4'hC);
    read_check(set_addr(0, GHOST0) + 12'd2);
    // Write-only words with no strobe do nothing
    write_check(DESC_PUSH, 32'hFFFF_FFFF, 4'h0);
    write_check(DONE_POP, 32'hFFFF_FFFF, 4'h0);
    read_check(STATUS);
    read_all();
    set_ready(1);
    disable_liveness = 0;
  endtask

  task automatic scenario_queue();
    disable_liveness = 1;
    set_ready(0);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      push_desc(random_desc(8'(i)));
      read_check(STATUS);
    end
    // A ninth push is dropped and raises no lock
    push_desc(good_desc(8'd99));
    read_check(STATUS);
    read_check(ERROR);
    write_check(ERROR, 32'h1, 4'h1);
    read_check(ERROR);
    write_check(DESC_PUSH, 0, 4'h0);
    read_check(STATUS);
    disable_liveness = 0;
    set_ready(1);
    drain();
    pop_all();
    read_check(STATUS);
    // Staging registers keep their values after a push
    push_desc(good_desc(8'd7));
    repeat (3) write_check(DESC_PUSH, 1, 4'h8);
    read_all();
    drain();
    pop_all();
    // Pushes racing dispatch
    repeat (40) begin
      push_desc(random_desc(8'($urandom)));
      if ($urandom_range(0, 3) == 0 || model_done.size() >= 4) pop_all();
    end
    drain();
    pop_all();
  endtask

  task automatic scenario_dispatch();
    int dispatches_before;
    desc_t d;
    disable_liveness = 0;
    // Each ready alone holds dispatch
    for (int r = 0; r < 2; r++) begin
      fetch_job_ready = (r != 0);
      out_job_ready = (r != 1);
      dispatches_before = dispatch_count;
      repeat (3) push_desc(good_desc(8'($urandom)));
      wait_cycles(40);
      if (dispatch_count != dispatches_before) fail($sformatf("dispatch with ready %0d low", r));
      set_ready(1);
      drain();
    end
    pop_all();
    // Completion entries: eight records unpopped hold dispatch
    dispatches_before = dispatch_count;
    repeat (DONE_DEPTH) push_desc(random_desc(8'($urandom)));
    drain(8000, 0);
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
    // A barrier waits for every job in flight, then goes alone
    auto_retire = 0;
    repeat (3) begin
      d = good_desc(8'($urandom));
      d.barrier = 0;
      push_desc(d);
    end
    d = good_desc(8'd200);
    d.barrier = 1;
    push_desc(d);
    d = good_desc(8'd201);
    d.barrier = 0;
    push_desc(d);
    wait_cycles(30);
    if (model_pending.size() != 3 || model_queue.size() != 2)
      fail("barrier: expected three jobs in flight and the barrier held");
    read_check(STATUS);
    repeat (2) retire_now();
    wait_cycles(20);
    if (model_queue.size() != 2) fail("barrier: dispatched with a job in flight");
    retire_now();
    wait_cycles(6);
    if (model_queue.size() != 0) fail("barrier: the barrier and the job after it did not go");
    auto_retire = 1;
    drain();
    pop_all();
    // A barrier with nothing in flight goes at once
    d = good_desc(8'd202);
    d.barrier = 1;
    dispatches_before = dispatch_count;
    push_desc(d);
    wait_cycles(4);
    if (dispatch_count != dispatches_before + 1) fail("barrier: idle barrier job held");
    drain();
    pop_all();
    // Back-to-back dispatch with a full queue
    auto_retire = 0;
    set_ready(0);
    repeat (QUEUE_DEPTH) begin
      d = good_desc(8'($urandom));
      d.barrier = 0;
      push_desc(d);
    end
    dispatches_before = dispatch_count;
    set_ready(1);
    wait_cycles(2 * QUEUE_DEPTH + 4);
    if (dispatch_count != dispatches_before + QUEUE_DEPTH)
      fail("a full queue did not dispatch in two cycles a job");
    auto_retire = 1;
    drain();
    pop_all();
    // Random readies
    random_ready = 1;
    repeat (30) begin
      if (model_done.size() >= 4) pop_all();
      push_desc(random_desc(8'($urandom)));
    end
    drain(30000);
    random_ready = 0;
    set_ready(1);
    pop_all();
  endtask

  task automatic scenario_check();
    desc_t d;
    disable_liveness = 0;
    flag_percent = 0;
    // Each rule alone, with its legal neighbour
    for (int rule = 0; rule < 34; rule++) begin
      d = good_desc(8'(rule));
      d.barrier = 0;
      for (int i = 0; i < 4; i++) d.exp_base[i][7:0] = 0;
      d.prev[7:0] = 0;
      // Widths of whole bursts, so that a stride can equal a row
      if (rule >= 26 && rule <= 29 && MAX_WIDTH >= 128) begin
        d.width = 16'(128 * $urandom_range(1, MAX_WIDTH / 128));
        d.raw_stride = 24'(2 * d.width);
        d.out_stride = 24'(4 * d.width);
      end
      case (rule)
        0: d.exposures = 0;
        1: d.exposures = 3'(EXPOSURES);
        2: d.exposures = 3'(EXPOSURES + 1);
        3: d.exposures = 7;
        4: d.format = 3;
        5: d.format = 4;
        6: d.format = 7;
        7: d.width = 0;
        8: d.width = 16;
        9: d.width = 16'(MAX_WIDTH);
        10: d.width = 16'(MAX_WIDTH + 16);
        11: d.width = 16'hFFF0;
        12: d.width = 16'(MAX_WIDTH - 8);
        13: d.width[3:0] = 4'd1;
        14: d.height = 0;
        15: d.height = 1;
        16: d.height = 16'(MAX_HEIGHT);
        17: d.height = 16'(MAX_HEIGHT + 1);
        18: d.height = 16'hFFFF;
        19: begin
          d.exposures = 3'(EXPOSURES);
          d.exp_base[EXPOSURES-1][7] = 1;
        end
        20: begin
          d.exposures = 1;
          d.exp_base[0][0] = 1;
        end
        21: d.raw_stride[0] = 1;
        22: d.out_stride[7] = 1;
        23: d.out[3] = 1;
        24: begin
          d.temporal = 1;
          d.prev[7] = 1;
        end
        25: begin
          d.temporal = 0;
          d.prev[7:0] = 8'hFF;
          d.exposures = 1;
          for (int i = 1; i < 4; i++) d.exp_base[i][7:0] = 8'h80;
        end
        26: d.raw_stride = 24'((2 * d.width + 255) / 256 * 256);
        27: d.raw_stride = 24'((2 * d.width + 255) / 256 * 256 - 256);
        28: d.out_stride = 24'((4 * d.width + 255) / 256 * 256);
        29: d.out_stride = 24'((4 * d.width + 255) / 256 * 256 - 256);
        30: begin
          d.width = 16'(MAX_WIDTH);
          d.raw_stride = 24'hFF_FF00;
          d.out_stride = 24'hFF_FF00;
        end
        31: begin
          d.exp_base[0] = 40'hFF_FFFF_FF00;
          d.out = 40'hFF_FFFF_FF00;
        end
        32: d.set = 2'(PARAM_SETS - 1);
        default: d.set = 2'(PARAM_SETS);
      endcase
      // Keep the stride rules out of the cases that move the width
      if (rule >= 7 && rule <= 13) begin
        d.raw_stride = 24'hFF_FF00;
        d.out_stride = 24'hFF_FF00;
      end
      push_desc(d);
      drain();
      pop_all();
    end
    repeat (150) begin
      if (model_done.size() >= 4) pop_all();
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
  int race_lock_retire = 0;

  always @(negedge clk) begin
    #0.05;
    if (rst_n && dut.write_fire) begin
      bit [11:0] address;
      bit [31:0] data;
      bit [ 3:0] strobe;
      bit [11:0] word;
      void'(writes.peek(address, data, strobe));
      word = {address[11:2], 2'b00};
      if (word == ERROR && retire_valid && strobe[0] &&
          |(data[3:1] & {retire_write_error, retire_read_error,
                         model_pending.size() != 0 && model_pending[0].config_error}))
        race_w1c++;
      if (word == DONE_POP && retire_valid && strobe != 0) race_pop++;
      if (word == DESC_PUSH && job_push && strobe != 0) begin
        race_push++;
        if (model_queue.size() == QUEUE_DEPTH) race_full_push++;
      end
      if (bus.arvalid && bus.arready && address[11:2] == bus.araddr[11:2]) race_read_write++;
      if (word >= SET_BASE && retire_valid && model_pending.size() != 0) begin
        int s;
        s = (word - SET_BASE) / SET_STEP;
        if (s == model_pending[0].set && model_lock[s] == 1) race_lock_retire++;
      end
    end
  end

  task automatic scenario_lock();
    desc_t d;
    bit [11:0] addr;
    bit [31:0] data;
    disable_liveness = 0;
    flag_percent = 0;
    // Fill each set, then lock it with one queued job
    for (int s = 0; s < PARAM_SETS; s++) begin
      for (int w = 0; w < SET_WORDS; w++) begin
        if (set_word_mapped(w)) write_check(set_addr(s, 7'(4 * w)), $urandom, 4'hF);
      end
    end
    for (int s = 0; s < PARAM_SETS; s++) begin
      set_ready(0);
      d = good_desc(8'(s));
      d.set = 2'(s);
      push_desc(d);
      read_check(STATUS);
      // Writes to the locked set are refused, reads still answer
      repeat (6) begin
        addr = random_set_addr(s);
        write_check(addr, $urandom, 4'($urandom_range(1, 15)));
        read_check(addr);
      end
      read_check(ERROR);
      // The hole of a locked window is unmapped, not locked
      write_check(ERROR, 32'h10, 4'h1);
      write_check(set_addr(s, SET_HOLE), $urandom, 4'hF);
      read_check(ERROR);
      // Other sets are free
      for (int t = 0; t < PARAM_SETS; t++) begin
        if (t != s) write_check(random_set_addr(t), $urandom, 4'hF);
      end
      // Still locked while dispatched, free after the retirement
      auto_retire = 0;
      set_ready(1);
      wait_cycles(4);
      read_check(STATUS);
      addr = random_set_addr(s);
      data = $urandom;
      write_check(addr, data, 4'hF);
      read_check(addr);
      retire_now();
      wait_cycles(1);
      read_check(STATUS);
      write_check(addr, data, 4'hF);
      read_check(addr);
      read_check(ERROR);
      write_check(ERROR, 32'h1F, 4'h1);
      auto_retire = 1;
      pop_all();
    end
    // Sixteen jobs on one set: eight in flight and eight queued
    auto_retire = 0;
    for (int i = 0; i < 2 * QUEUE_DEPTH; i++) begin
      d = good_desc(8'(i));
      d.set = 0;
      d.barrier = 0;
      push_desc(d);
    end
    wait_cycles(4);
    read_check(STATUS);
    if (model_lock[0] != 16) fail($sformatf("lock count %0d, expected 16", model_lock[0]));
    push_desc(d);
    read_check(ERROR);
    write_check(set_addr(0, GAIN0), $urandom, 4'hF);
    for (int i = 0; i < 2 * QUEUE_DEPTH; i++) begin
      retire_now();
      wait_cycles(1);
      if (model_done.size() == DONE_DEPTH) pop_all();
      write_check(set_addr(0, GAIN0), $urandom, 4'hF);
    end
    read_check(STATUS);
    pop_all();
    // A set write on the edge of the last retirement is refused
    write_check(ERROR, 32'h1F, 4'h1);
    driver.valid_delay_max = 0;
    driver.ready_delay_max = 0;
    driver.write_order = 0;
    for (int delay = 0; delay < 10; delay++) begin
      d = good_desc(8'(delay));
      d.set = 2'(delay % PARAM_SETS);
      d.barrier = 0;
      push_desc(d);
      while (unretired == 0) @(negedge clk);
      fork
        write_check(set_addr(delay % PARAM_SETS, KNEE0), $urandom, 4'hF);
        begin
          wait_cycles(delay);
          retire_now();
        end
      join
      wait_cycles(2);
      read_check(set_addr(delay % PARAM_SETS, KNEE0));
      read_check(ERROR);
      write_check(ERROR, 32'h1F, 4'h1);
      pop_all();
    end
    driver.valid_delay_max = 2;
    driver.ready_delay_max = 2;
    driver.write_order = -1;
    auto_retire = 1;
    // Random set traffic against random jobs
    random_ready = 1;
    repeat (200) begin
      case ($urandom_range(0, 5))
        0, 1: push_desc(random_desc(8'($urandom)));
        2: pop_all();
        3: read_check(STATUS);
        default: begin
          addr = random_set_addr($urandom_range(0, PARAM_SETS - 1));
          write_check(addr, $urandom, 4'($urandom));
          read_check(addr);
        end
      endcase
    end
    random_ready = 0;
    set_ready(1);
    drain(40000);
    pop_all();
    read_all();
    $display("locked writes refused %0d, set write on the edge of its last retirement %0d",
             locked_refusals, race_lock_retire);
    if (race_lock_retire == 0) fail("a set write and its last retirement never met on one edge");
  endtask

  task automatic scenario_done();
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
      repeat (2) begin
        desc_t d;
        d = good_desc(8'(delay + 40));
        d.barrier = 0;
        push_desc(d);
      end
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
      read_check(DONE_GHOST);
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
      desc_t d;
      out_job_ready = 0;
      d = good_desc(8'(delay + 80));
      d.barrier = 0;
      push_desc(d);
      d = good_desc(8'(delay + 90));
      d.barrier = 0;
      load_desc(d);
      wait_cycles(10);
      fork
        write_check(DESC_PUSH, 1, 4'h1);
        begin
          wait_cycles(delay);
          #0.01;
          out_job_ready = 1;
        end
      join
      drain();
      pop_all();
    end
    // Push into a full queue against dispatch
    for (int delay = 0; delay < 10; delay++) begin
      desc_t d;
      out_job_ready = 0;
      d = good_desc(8'(delay));
      d.barrier = 0;
      load_desc(d);
      repeat (QUEUE_DEPTH) write_check(DESC_PUSH, 1, 4'h1);
      wait_cycles(10);
      fork
        write_check(DESC_PUSH, 1, 4'h1);
        begin
          wait_cycles(delay);
          #0.01;
          out_job_ready = 1;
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
        write_check(set_addr(0, SATURATION), $urandom, 4'hF);
        begin
          wait_cycles(delay);
          read_check(set_addr(0, SATURATION));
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
      // A refused set write alone raises the error interrupt
      set_ready(0);
      push_desc(good_desc(8'(e)));
      write_check(set_addr(model_queue[0].set, TEMPORAL), $urandom, 4'hF);
      wait_cycles(3);
      read_check(STATUS);
      set_ready(1);
      drain();
      pop_all();
      write_check(ERROR, 32'h1F, 4'h1);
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
  task automatic first_cycle_access(input bit [11:0] addr, input bit [31:0] data,
                                    input bit [3:0] strobe);
    write_seen = 0;
    bus.awaddr = addr;
    bus.awvalid = 1;
    bus.wdata = data;
    bus.wstrb = strobe;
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
    if (bus.rdata !== 32'h4353_4844 || bus.rresp !== OKAY) fail("first read after reset");
    bus.rready = 1;
    @(negedge clk);
    bus.rready = 0;
    driver.read_expected_valid = 0;
    while (!bus.bvalid) @(negedge clk);
    if (!write_seen || bus.bresp !== (write_mapped_expected ? OKAY : SLVERR))
      fail("first write after reset");
    bus.bready = 1;
    @(negedge clk);
    bus.bready = 0;
  endtask

  task automatic scenario_reset();
    desc_t d;
    disable_liveness = 0;
    // Reset with jobs queued, in flight, sets locked and records waiting
    for (int s = 0; s < PARAM_SETS; s++) write_check(random_set_addr(s), $urandom, 4'hF);
    repeat (6) push_desc(random_desc(8'($urandom)));
    set_ready(0);
    repeat (3) push_desc(random_desc(8'($urandom)));
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    reset_dut(3);
    set_ready(1);
    read_all();
    // Reset in the middle of writes, reads and retirements, at each phase
    for (int phase = 0; phase < 12; phase++) begin
      repeat (3) push_desc(random_desc(8'($urandom)));
      fork
        begin
          bit [ 1:0] r;
          bit [31:0] data;
          case (phase % 3)
            0: driver.write(DESC_SIZE, $urandom, 4'hF, r);
            1: driver.write(random_set_addr(0), $urandom, 4'hF, r);
            default: driver.read_expect(STATUS, data, r);
          endcase
        end
        begin
          wait_cycles(phase / 3 + 1);
        end
      join_any
      disable fork;
      reset_dut(1 + phase % 2);
      driver.read_expected_valid = 0;
      case (phase % 3)
        0: first_cycle_access(IRQ_ENABLE, 32'h3, 4'hF);
        1: first_cycle_access(set_addr(PARAM_SETS - 1, BLEND0), 32'h0200_0080, 4'hF);
        default: first_cycle_access(DESC_CTRL, 32'h0042_1011, 4'hF);
      endcase
      read_all();
      push_desc(good_desc(8'(phase)));
      drain();
      pop_all();
    end
    // Push in the first cycle after reset
    reset_dut(2);
    first_cycle_access(DESC_PUSH, 32'h1, 4'h1);
    read_check(STATUS);
    drain();
    pop_all();
    // Locked set right after reset: the lock count restarts from 0
    set_ready(0);
    d = good_desc(8'd5);
    d.set = 0;
    push_desc(d);
    reset_dut(2);
    set_ready(1);
    first_cycle_access(set_addr(0, GAIN0), 32'h0000_0400, 4'hF);
    read_check(set_addr(0, GAIN0));
    read_check(STATUS);
    read_all();
  endtask

  task automatic scenario_random();
    bit [11:0] addr;
    disable_liveness = 0;
    random_ready = 1;
    flag_percent = 15;
    write_check(IRQ_ENABLE, 32'h3, 4'h1);
    repeat (500) begin
      case ($urandom_range(0, 11))
        0, 1, 2, 3: push_desc(random_desc(8'($urandom)));
        4: write_check(DESC_PUSH, 1, 4'hF);
        5: pop_all();
        6: write_check(ERROR, $urandom, 4'($urandom));
        7: read_check(STATUS);
        8: write_check(IRQ_ENABLE, $urandom, 4'($urandom));
        9: begin
          addr = random_set_addr($urandom_range(0, PARAM_SETS - 1));
          write_check(addr, $urandom, 4'($urandom));
          read_check(addr);
        end
        default: begin
          write_check(DONE_POP, 1, 4'($urandom));
          read_check(DONE_HEAD);
        end
      endcase
    end
    random_ready = 0;
    set_ready(1);
    drain(60000);
    pop_all();
    read_all();
  endtask

  // A descriptor and its push, then writes to the set that the push locks
  task automatic desc_stream(input desc_t d, inout bit [11:0] address[$], inout bit [31:0] data[$],
                             inout bit [3:0] strobe[$]);
    bit [31:0] words[$];
    words = '{ctrl_word(d) | ($urandom & 32'hFF00_C888), {d.height, d.width},
              {8'($urandom), d.raw_stride}, {8'($urandom), d.out_stride}};
    for (int i = 0; i < 4; i++) begin
      words.push_back(d.exp_base[i][31:0]);
      words.push_back({24'($urandom), d.exp_base[i][39:32]});
    end
    words.push_back(d.prev[31:0]);
    words.push_back({24'($urandom), d.prev[39:32]});
    words.push_back(d.out[31:0]);
    words.push_back({24'd0, d.out[39:32]});
    foreach (words[i]) begin
      address.push_back(DESC_CTRL + 12'(4 * i));
      data.push_back(words[i]);
      strobe.push_back(4'hF);
    end
    address.push_back(DESC_PUSH);
    data.push_back($urandom);
    strobe.push_back(4'(1 << $urandom_range(0, 3)));
    if (d.set < PARAM_SETS) begin
      repeat ($urandom_range(1, 2)) begin
        address.push_back(random_set_addr(d.set));
        data.push_back($urandom);
        strobe.push_back(4'hF);
      end
    end
  endtask

  task automatic scenario_overlap();
    bit [11:0] rw_regs[$];
    bit [11:0] other_regs[$] = '{ID, STATUS, ERROR, DESC_PUSH, DONE_HEAD, DONE_POP, DONE_GHOST,
        12'h01C, 12'h140, 12'h184, 12'h45C, 12'hFFC};
    disable_liveness = 0;
    flag_percent = 10;
    rw_regs.push_back(IRQ_ENABLE);
    for (int a = DESC_CTRL; a <= DESC_OUT_HI; a += 4) rw_regs.push_back(12'(a));
    for (int set = 0; set < PARAM_SETS; set++) begin
      rw_regs.push_back(random_set_addr(set));
      rw_regs.push_back(random_set_addr(set));
    end

    driver.hold_sweep(writes, '{IRQ_ENABLE}, 32'h3);

    // Random streams: descriptors with their push and set writes behind it,
    // one word written over and over, and any mix of words, with reads
    // beside them
    for (int phase = 0; phase < 4; phase++) begin
      driver.stream_phase(phase);
      random_ready = (phase >= 2);
      repeat (40) begin
        bit [11:0] address[$];
        bit [31:0] data[$];
        bit [3:0] strobe[$];
        bit [1:0] response[$];
        if ($urandom_range(0, 2) == 0) desc_stream(random_desc(8'($urandom)), address, data, strobe);
        else register_stream(rw_regs, other_regs, address, data, strobe);
        driver.stream_with_reads(address, data, strobe, '{STATUS, ERROR}, response);
        if (model_done.size() > DONE_DEPTH / 2) pop_all();
      end
      random_ready = 0;
      set_ready(1);
      drain();
      pop_all();
      write_check(ERROR, 32'h1F, 4'h1);
    end
    read_all();

    writes.check_overlap();
    $display("writes: %0d refused for a lock", locked_refusals);
    if (locked_refusals == 0) fail("no set write of a stream refused for its lock");
  endtask

  // MAIN
  initial begin
    driver = new(bus);
    writes = new(bus);
    driver.idle();
    model_reset();
    dispatch_count = 0;
    retire_count = 0;
    locked_refusals = 0;
    reset_dut(5);
    case (SCENARIO)
      SCENARIO_ACCESS: scenario_access();
      SCENARIO_QUEUE: scenario_queue();
      SCENARIO_DISPATCH: scenario_dispatch();
      SCENARIO_CHECK: scenario_check();
      SCENARIO_LOCK: scenario_lock();
      SCENARIO_DONE: scenario_done();
      SCENARIO_RESET: scenario_reset();
      SCENARIO_OVERLAP: scenario_overlap();
      default: scenario_random();
    endcase
    wait_cycles(10);
    errors += csw_log::errors;
    $display("scenario %0d: %0d dispatches, %0d retirements, %0d pushes dropped, %0d errors",
             SCENARIO, dispatch_count, retire_count, dropped_pushes, errors);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
