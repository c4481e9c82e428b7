`timescale 1ns / 1ps

module tb;
  import csw_register_pkg::*;
  import csw_hdr_model_pkg::*;
  import csw_hdr_scene_pkg::*;

  // Every case advances time by 1 ns, so the watchdog catches a case that stops making progress.
  parameter int WATCHDOG_NS = 10000;

  localparam longint unsigned EXP_BASE = 64'h00_1000_0000;
  localparam longint unsigned EXP_SPACING = 64'h00_0100_0000;
  localparam longint unsigned PREV_BASE = 64'h00_2000_0000;
  localparam longint unsigned OUT_BASE = 64'h00_3000_0000;

  int checks = 0;
  string cases_dir = "dv/tests/cases";

  // MEMORY
  class test_memory extends csw_hdr_source;
    bit [7:0] bytes[longint unsigned];

    function void write16(longint unsigned address, int unsigned value);
      for (int b = 0; b < 2; b++) bytes[(address+b)&ADDRESS_MASK] = value[8*b+:8];
    endfunction

    function void write32(longint unsigned address, int unsigned value);
      for (int b = 0; b < 4; b++) bytes[(address+b)&ADDRESS_MASK] = value[8*b+:8];
    endfunction

    function int unsigned read_bytes(longint unsigned address, int count);
      int unsigned value = 0;
      for (int b = 0; b < count; b++) begin
        longint unsigned at = (address + b) & ADDRESS_MASK;
        if (bytes.exists(at)) value[8*b+:8] = bytes[at];
      end
      return value;
    endfunction

    virtual function int unsigned read16(longint unsigned address);
      return read_bytes(address, 2);
    endfunction

    virtual function int unsigned read32(longint unsigned address);
      return read_bytes(address, 4);
    endfunction
  endclass

  // CHECKS
  function automatic void expect_int(string what, longint actual, longint expected);
    checks++;
    if (actual != expected) csw_log::error($sformatf("%s: %0d, expected %0d", what, actual, expected));
  endfunction

  function automatic void expect_hex(string what, longint unsigned actual, longint unsigned expected);
    checks++;
    if (actual != expected) csw_log::error($sformatf("%s: %h, expected %h", what, actual, expected));
  endfunction

  // A set that passes the longest exposure through unchanged
  function automatic csw_hdr_params plain_params();
    csw_hdr_params p = new();
    foreach (p.gain[i]) p.gain[i] = 256;
    foreach (p.knee[j]) begin
      p.knee[j]  = 16'hFFFF;
      p.slope[j] = 0;
      p.base[j]  = 24'hFF_FFFF;
      p.shift[j] = 0;
    end
    p.saturation = 16'hFFFF;
    p.diff_shift = 0;
    foreach (p.motion_shift[k]) p.motion_shift[k] = 0;
    foreach (p.blend[k]) p.blend[k] = 256;
    return p;
  endfunction

  function automatic void merge_case(string what, csw_hdr_params p, int exposures, bit policy,
                                     int x, int y, int unsigned v0, int unsigned v1,
                                     int unsigned v2, int unsigned v3, int unsigned value,
                                     bit [3:0] flags);
    int unsigned raw[4];
    int unsigned actual_value;
    bit [3:0] actual_flags;
    raw = '{v0, v1, v2, v3};
    csw_hdr_model::merge_pixel(p, exposures, policy, x, y, raw, actual_value, actual_flags);
    expect_int({what, " value"}, actual_value, value);
    expect_hex({what, " flags"}, actual_flags, flags);
  endfunction

  function automatic csw_hdr_desc frame_desc(int exposures, int format, bit temporal, bit policy,
                                             int width, int height);
    csw_hdr_desc d = new();
    d.exposures = exposures;
    d.format = format;
    d.temporal = temporal;
    d.policy = policy;
    d.width = width;
    d.height = height;
    d.raw_stride = ((2 * width + 255) / 256) * 256;
    d.out_stride = ((4 * width + 255) / 256) * 256;
    for (int i = 0; i < 4; i++) d.exp_base[i] = EXP_BASE + i * EXP_SPACING;
    d.prev_base = PREV_BASE;
    d.out_base  = OUT_BASE;
    return d;
  endfunction

  function automatic void fill_raw(test_memory memory, csw_hdr_desc d, int exposure, int x, int y,
                                   int unsigned value);
    memory.write16(d.exp_base[exposure] + y * d.raw_stride + 2 * x, value);
  endfunction

  function automatic void fill_prev(test_memory memory, csw_hdr_desc d, int x, int y,
                                    int unsigned value);
    memory.write32(d.prev_base + y * d.out_stride + 4 * x, value);
  endfunction

  function automatic bit [31:0] word_at(csw_hdr_result r, csw_hdr_desc d, int x, int y);
    longint unsigned address = d.out_base + y * d.out_stride + 4 * x;
    foreach (r.address[k]) if (r.address[k] == address) return r.word[k];
    csw_log::error($sformatf("no word written at (%0d, %0d)", x, y));
    return 0;
  endfunction

  // LINEARIZE
  task automatic linearize_cases();
    csw_hdr_params p = plain_params();
    p.gain[0] = 384;
    merge_case("gain 1.5 of 3", p, 1, 0, 0, 0, 3, 0, 0, 0, 5, 4'b0000);
    merge_case("gain 1.5 of 1", p, 1, 0, 0, 0, 1, 0, 0, 0, 2, 4'b0000);
    p.gain[0] = 256;
    p.black[0] = '{1, 2, 3, 4};
    merge_case("black at c 0", p, 1, 0, 2, 4, 100, 0, 0, 0, 99, 4'b0000);
    merge_case("black at c 1", p, 1, 0, 3, 0, 100, 0, 0, 0, 98, 4'b0000);
    merge_case("black at c 2", p, 1, 0, 0, 1, 100, 0, 0, 0, 97, 4'b0000);
    merge_case("black at c 3", p, 1, 0, 5, 7, 100, 0, 0, 0, 96, 4'b0000);
    merge_case("below black", p, 1, 0, 5, 7, 3, 0, 0, 0, 0, 4'b0000);
    #1;
  endtask

  // KNEE AND BLEND
  task automatic blend_cases();
    csw_hdr_params p = plain_params();
    p.gain[1]  = 4096;
    p.knee[0]  = 1000;
    p.slope[0] = 256;
    merge_case("alpha 0 at the knee", p, 2, 0, 0, 0, 1000, 100, 0, 0, 1000, 4'b0000);
    merge_case("alpha 1", p, 2, 0, 0, 0, 1001, 100, 0, 0, 1003, 4'b0000);
    merge_case("alpha 256 exact", p, 2, 0, 0, 0, 1256, 100, 0, 0, 1600, 4'b0000);
    merge_case("alpha 256 exact downward", p, 2, 0, 0, 0, 1256, 10, 0, 0, 160, 4'b0000);
    merge_case("alpha clamped at 256", p, 2, 0, 0, 0, 2000, 100, 0, 0, 1600, 4'b0000);
    merge_case("alpha 128 upward", p, 2, 0, 0, 0, 1128, 100, 0, 0, 1364, 4'b0000);
    // -164 is the floor of -163.5: the rounding shift is toward minus infinity.
    merge_case("alpha 128 downward", p, 2, 0, 0, 0, 1128, 50, 0, 0, 964, 4'b0000);
    p.slope[0] = 128;
    merge_case("slope 0.5", p, 2, 0, 0, 0, 1256, 100, 0, 0, 1428, 4'b0000);

    // Three pairs in turn
    p = plain_params();
    p.gain = '{256, 512, 1024, 2048};
    p.knee = '{100, 100, 100};
    p.slope = '{256, 256, 256};
    merge_case("pairs all at 256", p, 4, 0, 0, 0, 400, 400, 400, 400, 3200, 4'b0000);
    merge_case("E limits the pairs", p, 3, 0, 0, 0, 400, 400, 400, 400, 1600, 4'b0000);
    merge_case("pairs 1 and 2 at 0", p, 4, 0, 0, 0, 400, 50, 50, 400, 100, 4'b0000);
    #1;
  endtask

  // GHOSTS
  task automatic ghost_cases();
    csw_hdr_params p = plain_params();
    p.gain[1]  = 4096;
    p.knee[0]  = 1000;
    p.slope[0] = 256;
    p.base[0]  = 100;
    p.shift[0] = 24;
    merge_case("ghost keeps the longer", p, 2, 0, 0, 0, 1128, 100, 0, 0, 1128, 4'b0001);
    merge_case("ghost takes the shorter", p, 2, 1, 0, 0, 1128, 100, 0, 0, 1600, 4'b0001);
    merge_case("no ghost at alpha 256", p, 2, 0, 0, 0, 1256, 100, 0, 0, 1600, 4'b0000);
    merge_case("no ghost at alpha 0", p, 2, 1, 0, 0, 900, 100, 0, 0, 900, 4'b0000);
    p.base[0] = 472;
    merge_case("difference equal to the threshold", p, 2, 1, 0, 0, 1128, 100, 0, 0, 1364, 4'b0000);
    p.base[0] = 471;
    merge_case("difference above the threshold", p, 2, 1, 0, 0, 1128, 100, 0, 0, 1600, 4'b0001);
    p.base[0]  = 272;
    p.shift[0] = 3;
    merge_case("threshold with shift 3", p, 2, 1, 0, 0, 1128, 100, 0, 0, 1364, 4'b0000);
    p.base[0] = 271;
    merge_case("above the threshold with shift 3", p, 2, 1, 0, 0, 1128, 100, 0, 0, 1600, 4'b0001);

    // s1 = 16773104 and |s1 - acc0| = 16771976: shift 23 adds 1, shift 24 adds nothing.
    p.gain[1]  = 20'hF_FFFF;
    p.base[0]  = 16771975;
    p.shift[0] = 23;
    merge_case("shift 23", p, 2, 1, 0, 0, 1128, 4095, 0, 0, 8387116, 4'b0000);
    p.shift[0] = 24;
    merge_case("shift 24 gives 0", p, 2, 1, 0, 0, 1128, 4095, 0, 0, 16773104, 4'b0001);
    p.shift[0] = 31;
    merge_case("shift 31 gives 0", p, 2, 0, 0, 0, 1128, 4095, 0, 0, 1128, 4'b0001);

    // Ghost on pair 1 only, then on pair 2 only
    p = plain_params();
    p.gain = '{256, 256, 256, 256};
    p.knee = '{100, 100, 100};
    p.slope = '{256, 256, 256};
    p.base = '{24'hFF_FFFF, 10, 10};
    p.shift = '{24, 24, 24};
    merge_case("ghost on pair 1", p, 3, 0, 0, 0, 400, 228, 1000, 0, 228, 4'b0010);
    merge_case("ghost on pair 2", p, 4, 1, 0, 0, 400, 400, 228, 1000, 1000, 4'b0100);
    merge_case("no pair beyond E", p, 1, 1, 0, 0, 228, 400, 1000, 0, 228, 4'b0000);
    #1;
  endtask

  // CLIPPING
  task automatic clip_cases();
    csw_hdr_params p = plain_params();
    p.saturation = 2000;
    merge_case("at saturation", p, 2, 0, 0, 0, 10, 2000, 0, 0, 10, 4'b1000);
    merge_case("below saturation", p, 2, 0, 0, 0, 10, 1999, 0, 0, 10, 4'b0000);
    merge_case("longer exposure above saturation", p, 2, 0, 0, 0, 3000, 100, 0, 0, 3000, 4'b0000);
    p.saturation = 16'hFFFF;
    merge_case("16-bit saturation", p, 1, 0, 0, 0, 16'hFFFF, 0, 0, 0, 16'hFFFF, 4'b1000);
    p.gain[0] = 20'hF_FFFF;
    merge_case("largest scaled value", p, 1, 0, 0, 0, 4096, 0, 0, 0, 16777200, 4'b0000);
    merge_case("scaled value clamped", p, 1, 0, 0, 0, 4097, 0, 0, 0, 16777215, 4'b1000);
    p.gain = '{20'hF_FFFF, 256, 256, 256};
    merge_case("clamp of a longer exposure", p, 2, 0, 0, 0, 4097, 10, 0, 0, 16777215, 4'b0000);
    #1;
  endtask

  // BLENDS STAY BETWEEN THEIR INPUTS
  task automatic between_cases();
    for (int n = 0; n < 20000; n++) begin
      csw_hdr_params p = new();
      int exposures = 1 + n % 4;
      int x = $urandom_range(1);
      int y = $urandom_range(1);
      int unsigned raw[4];
      int unsigned value;
      int unsigned out;
      int unsigned kidx;
      int unsigned previous;
      longint low = VALUE_MAX;
      longint high = 0;
      bit [3:0] flags;
      p.randomize_fields(n % 3);
      for (int i = 0; i < 4; i++) begin
        longint dark;
        longint scaled;
        if ($urandom_range(1)) raw[i] = $urandom_range(16'hFFFF);
        else raw[i] = (i < 3) ? p.knee[i] + $urandom_range(600) - 300 : $urandom_range(4095);
        raw[i] &= 16'hFFFF;
        dark = (raw[i] > p.black[i][2*y+x]) ? raw[i] - p.black[i][2*y+x] : 0;
        scaled = (dark * p.gain[i] + 128) >> 8;
        if (scaled > VALUE_MAX) scaled = VALUE_MAX;
        if (i < exposures && scaled < low) low = scaled;
        if (i < exposures && scaled > high) high = scaled;
      end
      csw_hdr_model::merge_pixel(p, exposures, n % 2, x, y, raw, value, flags);
      checks++;
      if (value < low || value > high)
        csw_log::error($sformatf("merged %0d outside %0d..%0d for %s", value, low, high,
                                 p.describe()));
      if ((flags[2:0] >> (exposures - 1)) != 0)
        csw_log::error($sformatf("ghost flags %b with %0d exposures", flags[2:0], exposures));

      previous = $urandom_range(1) ? ($urandom() & VALUE_MAX) : value + $urandom_range(64) - 32;
      previous &= VALUE_MAX;
      csw_hdr_model::denoise_pixel(p, value, previous, $urandom_range(2295), out, kidx);
      checks++;
      if (kidx > 15 || (out < value && out < previous) || (out > value && out > previous))
        csw_log::error($sformatf("denoised %0d, kidx %0d from %0d and previous %0d", out, kidx,
                                 value, previous));
    end
    #1;
  endtask

  // TEMPORAL DENOISE ON SMALL FRAMES
  // One exposure at gain 1.0 and black 0 makes acc equal to the raw value.
  function automatic csw_hdr_result temporal_frame(csw_hdr_params p, int width, int height,
                                                   int unsigned acc[], int unsigned prev[],
                                                   output csw_hdr_desc d);
    test_memory memory = new();
    longint unsigned none[$];
    d = frame_desc(1, 3, 1, 0, width, height);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        fill_raw(memory, d, 0, x, y, acc[y*width+x]);
        fill_prev(memory, d, x, y, prev[y*width+x]);
      end
    end
    return csw_hdr_model::run(d, p, memory, none);
  endfunction

  task automatic dead_zone_cases();
    csw_hdr_params p = plain_params();
    csw_hdr_desc d;
    csw_hdr_result r;
    int unsigned acc[] = new[16];
    int unsigned prev[] = new[16];
    int delta[16] = '{127, 128, -128, -129, 0, 255, 256, -256, -257, 383, 384, -384, -385, 1, -1, 0};
    int moved[16] = '{0, 1, 0, -1, 0, 1, 1, -1, -1, 1, 2, -1, -2, 0, 0, 0};
    p.diff_shift = 31;
    p.blend[0] = 1;
    foreach (acc[x]) begin
      prev[x] = 1000 | 32'hF700_0000;
      acc[x]  = 1000 + delta[x];
    end
    r = temporal_frame(p, 16, 1, acc, prev, d);
    foreach (acc[x]) expect_hex($sformatf("dead zone, difference %0d", delta[x]), word_at(r, d, x, 0),
                                 1000 + moved[x]);

    p.blend[0] = 0;
    r = temporal_frame(p, 16, 1, acc, prev, d);
    foreach (acc[x]) expect_hex($sformatf("blend 0, difference %0d", delta[x]), word_at(r, d, x, 0),
                                 1000);
    p.blend[0] = 256;
    r = temporal_frame(p, 16, 1, acc, prev, d);
    foreach (acc[x]) expect_hex($sformatf("blend 256, difference %0d", delta[x]),
                                 word_at(r, d, x, 0), acc[x]);
    p.blend[0] = 300;
    r = temporal_frame(p, 16, 1, acc, prev, d);
    foreach (acc[x]) expect_hex($sformatf("blend written as 300, difference %0d", delta[x]),
                                 word_at(r, d, x, 0), acc[x]);
    #1;
  endtask

  task automatic motion_index_cases();
    csw_hdr_params p = plain_params();
    csw_hdr_desc d;
    csw_hdr_result r;
    int unsigned acc[] = new[32];
    int unsigned prev[] = new[32];
    int unsigned small_prev[8] = '{16, 17, 2, 3, 4, 8, 255, 256};
    int unsigned small_kidx[8] = '{0, 0, 4, 4, 2, 1, 0, 0};
    int unsigned large_prev[4] = '{8388624, 16776976, 8388592, 65536 + 16};
    int unsigned large_kidx[4] = '{9, 9, 0, 0};

    // q = |d| of every pixel, so every window holds 9 q
    foreach (acc[x]) begin
      prev[x] = 1000;
      acc[x]  = 1001;
    end
    foreach (p.blend[k]) p.blend[k] = 16 * k;
    r = temporal_frame(p, 16, 2, acc, prev, d);
    expect_int("kidx of 9", word_at(r, d, 5, 1) >> WORD_MOTION, 9);
    expect_hex("value at kidx 9", word_at(r, d, 5, 1) & VALUE_MAX, 1000 + ((144 + 128) >> 8));
    foreach (acc[x]) acc[x] = 1002;
    r = temporal_frame(p, 16, 2, acc, prev, d);
    expect_int("kidx clamped at 15", word_at(r, d, 5, 1) >> WORD_MOTION, 15);
    p.motion_shift[9] = 1;
    foreach (acc[x]) acc[x] = 1003;
    r = temporal_frame(p, 16, 2, acc, prev, d);
    expect_int("motion shift 1", word_at(r, d, 0, 0) >> WORD_MOTION, 13);
    foreach (acc[x]) acc[x] = 1004;
    r = temporal_frame(p, 16, 2, acc, prev, d);
    expect_int("motion shift 1 clamped", word_at(r, d, 0, 0) >> WORD_MOTION, 15);

    // q saturates at 255: 9 * 255 >> 8 is 8, where 9 * 300 >> 8 would be 10
    p.motion_shift[9] = 8;
    foreach (acc[x]) acc[x] = 1300;
    r = temporal_frame(p, 16, 2, acc, prev, d);
    expect_int("q clamped at 255", word_at(r, d, 15, 1) >> WORD_MOTION, 8);
    p.diff_shift = 2;
    r = temporal_frame(p, 16, 2, acc, prev, d);
    expect_int("difference shift 2", word_at(r, d, 15, 1) >> WORD_MOTION, 2);

    // Shift table by msb(p), with |d| = 16 everywhere so that M = 144
    p = plain_params();
    foreach (p.motion_shift[k]) p.motion_shift[k] = 8;
    p.motion_shift[0]  = 4;
    p.motion_shift[1]  = 5;
    p.motion_shift[2]  = 6;
    p.motion_shift[3]  = 7;
    p.motion_shift[23] = 4;
    foreach (acc[x]) begin
      prev[x] = small_prev[x%8];
      acc[x]  = small_prev[x%8] + 16;
    end
    r = temporal_frame(p, 16, 1, acc, prev, d);
    foreach (small_prev[k])
      expect_int($sformatf("kidx at p %0d", small_prev[k]), word_at(r, d, k, 0) >> WORD_MOTION,
                 small_kidx[k]);
    foreach (acc[x]) prev[x] = x % 2;
    foreach (acc[x]) acc[x] = prev[x] + 16;
    r = temporal_frame(p, 16, 1, acc, prev, d);
    expect_int("kidx at p 0", word_at(r, d, 0, 0) >> WORD_MOTION, 9);
    expect_int("kidx at p 1", word_at(r, d, 1, 0) >> WORD_MOTION, 9);

    // Large p needs gain 256.0, so acc is a multiple of 256
    p.gain[0] = 65536;
    foreach (acc[x]) begin
      prev[x] = large_prev[x%4];
      acc[x]  = (large_prev[x%4] - 16) >> 8;
    end
    acc[2]  = 32768;
    acc[6]  = 32768;
    acc[10] = 32768;
    acc[14] = 32768;
    acc[3]  = 256;
    acc[7]  = 256;
    acc[11] = 256;
    acc[15] = 256;
    r = temporal_frame(p, 16, 1, acc, prev, d);
    foreach (large_prev[k])
      expect_int($sformatf("kidx at p %0d", large_prev[k]), word_at(r, d, k, 0) >> WORD_MOTION,
                 large_kidx[k]);
    #1;
  endtask

  task automatic edge_cases();
    csw_hdr_params p = plain_params();
    csw_hdr_desc d;
    csw_hdr_result r;
    int unsigned acc[] = new[16];
    int unsigned prev[] = new[16];
    int unsigned row_kidx[16] = '{6, 3, 0, 0, 0, 0, 3, 3, 3, 0, 0, 0, 0, 0, 6, 12};
    int unsigned corner[] = new[48];
    int unsigned flat[] = new[48];

    // Height 1 uses its one row three times
    foreach (p.blend[k]) p.blend[k] = 16 * k;
    foreach (acc[x]) begin
      prev[x] = 1000;
      acc[x]  = 1000;
    end
    acc[0]  = 1001;
    acc[7]  = 999;
    acc[15] = 1002;
    r = temporal_frame(p, 16, 1, acc, prev, d);
    expect_int("height 1 words", r.word.size(), 16);
    foreach (row_kidx[x])
      expect_int($sformatf("height 1 kidx at x %0d", x), word_at(r, d, x, 0) >> WORD_MOTION,
                 row_kidx[x]);
    expect_hex("height 1 value at x 0", word_at(r, d, 0, 0) & VALUE_MAX, 1000);
    expect_hex("height 1 value at x 15", word_at(r, d, 15, 0) & VALUE_MAX, 1002);
    expect_hex("height 1 value at x 7", word_at(r, d, 7, 0) & VALUE_MAX, 1000);

    // Width 16, height 3: one q of 1 in two opposite corners
    foreach (corner[k]) begin
      corner[k] = 500;
      flat[k]   = 500;
    end
    corner[0]  = 501;
    corner[47] = 501;
    r = temporal_frame(p, 16, 3, corner, flat, d);
    expect_int("corner (0, 0)", word_at(r, d, 0, 0) >> WORD_MOTION, 4);
    expect_int("next to corner (1, 0)", word_at(r, d, 1, 0) >> WORD_MOTION, 2);
    expect_int("below corner (0, 1)", word_at(r, d, 0, 1) >> WORD_MOTION, 2);
    expect_int("diagonal (1, 1)", word_at(r, d, 1, 1) >> WORD_MOTION, 1);
    expect_int("outside the window (2, 2)", word_at(r, d, 2, 2) >> WORD_MOTION, 0);
    expect_int("corner (15, 2)", word_at(r, d, 15, 2) >> WORD_MOTION, 4);
    expect_int("next to corner (14, 2)", word_at(r, d, 14, 2) >> WORD_MOTION, 2);
    expect_int("above corner (15, 1)", word_at(r, d, 15, 1) >> WORD_MOTION, 2);
    expect_int("diagonal (14, 1)", word_at(r, d, 14, 1) >> WORD_MOTION, 1);
    expect_int("outside the window (13, 0)", word_at(r, d, 13, 0) >> WORD_MOTION, 0);
    #1;
  endtask

  // READ BURSTS AND DESCRIPTOR CHECKS
  function automatic void expect_burst(string what, csw_hdr_burst_t bursts[$], int index,
                                       longint unsigned address, int beats);
    if (index >= bursts.size()) begin
      csw_log::error($sformatf("%s: burst %0d missing", what, index));
      return;
    end
    expect_hex($sformatf("%s burst %0d address", what, index), bursts[index].address, address);
    expect_int($sformatf("%s burst %0d beats", what, index), bursts[index].beats, beats);
  endfunction

  task automatic burst_cases();
    csw_hdr_burst_t bursts[$];
    csw_hdr_desc d = frame_desc(2, 1, 1, 0, 16, 2);
    csw_hdr_model::read_bursts(d, bursts);
    expect_int("width 16 bursts", bursts.size(), 6);
    for (int y = 0; y < 2; y++) begin
      expect_burst("width 16", bursts, 3 * y, EXP_BASE + 256 * y, 1);
      expect_burst("width 16", bursts, 3 * y + 1, EXP_BASE + EXP_SPACING + 256 * y, 1);
      expect_burst("width 16", bursts, 3 * y + 2, PREV_BASE + 256 * y, 2);
    end

    d = frame_desc(1, 1, 1, 0, 208, 1);
    csw_hdr_model::read_bursts(d, bursts);
    expect_int("width 208 bursts", bursts.size(), 6);
    expect_burst("width 208", bursts, 0, EXP_BASE, 8);
    expect_burst("width 208", bursts, 1, PREV_BASE, 8);
    expect_burst("width 208", bursts, 2, PREV_BASE + 256, 8);
    expect_burst("width 208", bursts, 3, EXP_BASE + 256, 5);
    expect_burst("width 208", bursts, 4, PREV_BASE + 512, 8);
    expect_burst("width 208", bursts, 5, PREV_BASE + 768, 2);

    d = frame_desc(1, 1, 1, 0, 192, 1);
    csw_hdr_model::read_bursts(d, bursts);
    expect_int("width 192 bursts", bursts.size(), 5);
    expect_burst("width 192", bursts, 3, EXP_BASE + 256, 4);
    expect_burst("width 192", bursts, 4, PREV_BASE + 512, 8);

    d = frame_desc(4, 3, 0, 0, 4096, 2);
    csw_hdr_model::read_bursts(d, bursts);
    expect_int("width 4096, E 4 bursts", bursts.size(), 256);
    expect_burst("width 4096", bursts, 135, EXP_BASE + 3 * EXP_SPACING + d.raw_stride + 256, 8);

    d = frame_desc(1, 1, 0, 0, 16, 2);
    d.exp_base[0] = 64'hFF_FFFF_FF00;
    csw_hdr_model::read_bursts(d, bursts);
    expect_burst("address wrap", bursts, 1, 0, 1);

    d.width = 24;
    csw_hdr_model::read_bursts(d, bursts);
    expect_int("bad descriptor bursts", bursts.size(), 0);
    #1;
  endtask

  function automatic void expect_bad(string what, csw_hdr_desc d, bit bad);
    test_memory memory = new();
    longint unsigned none[$];
    csw_hdr_result r;
    expect_int({what, " bad"}, d.bad(), bad);
    if (bad) begin
      r = csw_hdr_model::run(d, plain_params(), memory, none);
      expect_int({what, " config error"}, r.config_error, 1);
      expect_int({what, " words"}, r.word.size(), 0);
    end
  endfunction

  task automatic descriptor_cases();
    csw_hdr_desc good = frame_desc(2, 1, 1, 0, 128, 4);
    csw_hdr_desc d;
    expect_bad("good", good, 0);
    d = good.copy();
    d.exposures = 0;
    expect_bad("E 0", d, 1);
    d.exposures = 5;
    expect_bad("E 5", d, 1);
    d.exposures = 4;
    expect_bad("E 4", d, 0);
    d = good.copy();
    d.format = 4;
    expect_bad("format 4", d, 1);
    d = good.copy();
    d.width = 0;
    expect_bad("width 0", d, 1);
    d.width = 136;
    expect_bad("width 136", d, 1);
    d.width = 4112;
    d.raw_stride = 8448;
    d.out_stride = 16640;
    expect_bad("width 4112", d, 1);
    d.width = 4096;
    expect_bad("width 4096", d, 0);
    d = good.copy();
    d.height = 0;
    expect_bad("height 0", d, 1);
    d.height = 4097;
    expect_bad("height 4097", d, 1);
    d.height = 4096;
    expect_bad("height 4096", d, 0);
    d = good.copy();
    d.exp_base[1] += 32;
    expect_bad("exposure 1 base", d, 1);
    d.exposures = 1;
    expect_bad("unused exposure 1 base", d, 0);
    d = good.copy();
    d.raw_stride = 288;
    expect_bad("raw stride 288", d, 1);
    d = good.copy();
    d.out_base += 128;
    expect_bad("output base", d, 1);
    d = good.copy();
    d.out_stride = 640;
    expect_bad("output stride 640", d, 1);
    d = good.copy();
    d.prev_base += 4;
    expect_bad("previous base", d, 1);
    d.temporal = 0;
    expect_bad("previous base without temporal", d, 0);
    d = good.copy();
    d.width = 256;
    expect_bad("raw stride below a row", d, 1);
    d.raw_stride = 512;
    expect_bad("output stride below a row", d, 1);
    d.out_stride = 1024;
    expect_bad("strides of exactly a row", d, 0);
    #1;
  endtask

  // READ ERRORS
  function automatic void read_error_case(string what, csw_hdr_desc d, longint unsigned failed,
                                          int words, bit error);
    test_memory memory = new();
    csw_hdr_params p = plain_params();
    longint unsigned none[$];
    longint unsigned bursts[$];
    csw_hdr_burst_t plan[$];
    int indices[$];
    csw_hdr_result clean;
    csw_hdr_result r;
    csw_hdr_result by_index;
    int unsigned ghost = 0;
    int unsigned clipped = 0;
    int unsigned motion = 0;

    // Distinct values, with clipped, ghost and high-motion pixels scattered over the frame
    p.gain[1]  = 512;
    p.knee[0]  = 100;
    p.slope[0] = 128;
    p.base[0]  = 20;
    p.shift[0] = 24;
    p.saturation = 900;
    for (int y = 0; y < d.height; y++) begin
      for (int x = 0; x < d.width; x++) begin
        fill_raw(memory, d, 0, x, y, (x * 7 + y * 13) % 1000);
        fill_raw(memory, d, 1, x, y, (x * 11 + y * 3) % 1000);
        fill_prev(memory, d, x, y, (x * 5 + y * 17) % 2000);
      end
    end
    bursts.push_back(failed);
    clean = csw_hdr_model::run(d, p, memory, none);
    r = csw_hdr_model::run(d, p, memory, bursts);
    plan = {};
    csw_hdr_model::read_bursts(d, plan);
    foreach (plan[k]) if (plan[k].address == failed) indices.push_back(k);
    by_index = csw_hdr_model::run_by_index(d, p, memory, indices);
    expect_int({what, " words by index"}, by_index.word.size(), r.word.size());
    expect_int({what, " read error"}, r.read_error, error);
    expect_int({what, " words"}, r.word.size(), words);
    for (int k = 0; k < r.word.size() && k < clean.word.size(); k++) begin
      if (r.address[k] != clean.address[k] || r.word[k] != clean.word[k]) begin
        csw_log::error($sformatf("%s: word %0d differs from the job without the error", what, k));
        break;
      end
      if (r.word[k][WORD_GHOST+:3] != 0) ghost++;
      if (r.word[k][WORD_CLIPPED]) clipped++;
      if (r.word[k][WORD_MOTION+:4] == 15) motion++;
    end
    expect_int({what, " ghost count"}, r.ghost, ghost);
    expect_int({what, " clipped count"}, r.clipped, clipped);
    expect_int({what, " motion count"}, r.motion, motion);
  endfunction

  task automatic read_error_cases();
    csw_hdr_desc d = frame_desc(2, 1, 1, 0, 32, 4);
    read_error_case("exposure 1 of row 2", d, d.exp_base[1] + 2 * d.raw_stride, 32, 1);
    read_error_case("row 0 exposure 0", d, d.exp_base[0], 0, 1);
    read_error_case("previous of the last row", d, d.prev_base + 3 * d.out_stride, 64, 1);
    read_error_case("address of no burst", d, d.exp_base[1] + 4 * d.raw_stride, 128, 0);
    read_error_case("inside a burst", d, d.exp_base[0] + 32, 128, 0);

    d = frame_desc(2, 1, 1, 0, 256, 4);
    read_error_case("second previous burst of row 2", d, d.prev_base + 2 * d.out_stride + 256,
                    256 + 56, 1);
    read_error_case("second slice of row 1", d, d.exp_base[0] + d.raw_stride + 256, 120, 1);
    read_error_case("last burst of the last row", d, d.prev_base + 3 * d.out_stride + 768,
                    512 + 184, 1);
    read_error_case("first burst of the last row", d, d.exp_base[0] + 3 * d.raw_stride, 512, 1);
    d.temporal = 0;
    read_error_case("without temporal denoise", d, d.exp_base[1] + 2 * d.raw_stride + 256,
                    256 + 120, 1);

    d = frame_desc(2, 1, 1, 0, 256, 1);
    read_error_case("height 1", d, d.prev_base + 768, 0, 1);
    d = frame_desc(1, 0, 1, 0, 16, 3);
    read_error_case("width 16", d, d.prev_base + 2 * d.out_stride, 16, 1);
    #1;
  endtask

  // REGISTERS
  task automatic register_cases();
    csw_hdr_params p = plain_params();
    csw_hdr_params other = new();
    csw_hdr_desc d = frame_desc(3, 2, 1, 1, 64, 16);
    p.gain[2] = 20'hABCDE;
    p.black[1][2] = 16'h1234;
    p.black[1][3] = 16'h5678;
    p.knee[1] = 3000;
    p.slope[1] = 80;
    p.base[2] = 24'h123456;
    p.shift[2] = 17;
    p.saturation = 4000;
    p.diff_shift = 21;
    foreach (p.motion_shift[k]) p.motion_shift[k] = k % 16;
    p.blend[4] = 256;
    p.blend[5] = 300;
    expect_hex("GAIN2", p.register_value('h08), 32'h000A_BCDE);
    expect_hex("BLACK_B1", p.register_value('h1C), 32'h5678_1234);
    expect_hex("KNEE1", p.register_value('h34), 32'h0050_0BB8);
    expect_hex("GHOST2", p.register_value('h44), 32'h1112_3456);
    expect_hex("SATURATION", p.register_value('h48), 32'h0000_0FA0);
    expect_hex("TEMPORAL", p.register_value('h4C), 32'h0000_0015);
    expect_hex("MOTION_SHIFT1", p.register_value('h54), 32'hFEDC_BA98);
    expect_hex("MOTION_SHIFT2", p.register_value('h58), 32'h7654_3210);
    expect_hex("BLEND2 written", p.register_value('h68), 32'h012C_0100);
    expect_hex("BLEND2 read", p.read_value('h68), 32'h0100_0100);
    expect_int("mapped registers", p.register_count(), 31);
    expect_hex("first mapped", p.register_offset(0), 'h00);
    expect_hex("mapped 18", p.register_offset(18), 'h48);
    expect_hex("last mapped", p.register_offset(30), 'h7C);
    expect_int("0x5C unmapped", p.is_mapped('h5C), 0);
    for (int k = 0; k < p.register_count(); k++)
      other.set_register(p.register_offset(k), p.register_value(p.register_offset(k)));
    for (int k = 0; k < p.register_count(); k++)
      expect_hex($sformatf("round trip at %h", p.register_offset(k)),
                 other.register_value(p.register_offset(k)), p.read_value(p.register_offset(k)));

    d.barrier = 1;
    d.set = 3;
    d.tag = 8'hA5;
    d.exp_base[2] = 64'hAB_1234_5600;
    expect_hex("DESC_CTRL", d.register_value('h100), 32'h00A5_3723);
    expect_hex("DESC_SIZE", d.register_value('h104), 32'h0010_0040);
    expect_hex("DESC_RAW_STRIDE", d.register_value('h108), 256);
    expect_hex("DESC_OUT_STRIDE", d.register_value('h10C), 256);
    expect_hex("DESC_EXP_LO2", d.register_value('h120), 32'h1234_5600);
    expect_hex("DESC_EXP_HI2", d.register_value('h124), 32'h0000_00AB);
    expect_hex("DESC_PREV_LO", d.register_value('h130), PREV_BASE[31:0]);
    expect_hex("DESC_OUT_HI", d.register_value('h13C), 0);

    // Random sets stay inside their fields
    for (int n = 0; n < 300; n++) begin
      csw_hdr_params random = new();
      random.randomize_fields(n % 3);
      for (int k = 0; k < random.register_count(); k++) begin
        int offset = random.register_offset(k);
        other.set_register(offset, random.register_value(offset));
        if (other.register_value(offset) != random.read_value(offset))
          csw_log::error($sformatf("kind %0d set at %h does not survive a write", n % 3, offset));
      end
      foreach (random.blend[k])
        if (n % 3 != 2 && random.blend[k] > 256)
          csw_log::error($sformatf("kind %0d blend entry %0d is %0d", n % 3, k, random.blend[k]));
      checks++;
    end
    #1;
  endtask

  // SCENES COMPUTED OUTSIDE THE SIMULATOR
  task automatic scene_case(string name);
    csw_hdr_scene scene = new();
    int mismatches = 0;
    if (!scene.load({cases_dir, "/hdr_", name, ".txt"})) return;
    for (int f = 0; f < scene.frames; f++) begin
      test_memory memory = new();
      longint unsigned none[$];
      csw_hdr_desc d = frame_desc(scene.exposures, scene.format, scene.temporal(f), scene.policy(f),
                                  scene.width, scene.height);
      csw_hdr_result r;
      for (int y = 0; y < scene.height; y++) begin
        for (int x = 0; x < scene.width; x++) begin
          for (int i = 0; i < scene.exposures; i++) fill_raw(memory, d, i, x, y, scene.raw(f, i, x, y));
          if (scene.has_prev(f)) fill_prev(memory, d, x, y, scene.prev(f, x, y));
          else if (f > 0) fill_prev(memory, d, x, y, scene.out(f - 1, x, y));
        end
      end
      r = csw_hdr_model::run(d, scene.params, memory, none);
      expect_int($sformatf("%s frame %0d words", name, f), r.word.size(),
                 scene.width * scene.height);
      foreach (r.word[k]) begin
        int x = (k % scene.width);
        int y = (k / scene.width);
        bit [31:0] expected = scene.out(f, x, y);
        checks++;
        if (r.word[k] != expected) begin
          mismatches++;
          if (mismatches <= 5)
            csw_log::error($sformatf("%s frame %0d (%0d, %0d): model %h, script %h", name, f, x, y,
                                     r.word[k], expected));
        end
      end
    end
    $display("scene %s: %0d frames of %0dx%0d, %0d mismatches", name, scene.frames, scene.width,
             scene.height, mismatches);
    #1;
  endtask

  initial begin
    #WATCHDOG_NS;
    csw_log::error($sformatf("watchdog: the self-test ran past %0d ns", WATCHDOG_NS));
    $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

  initial begin
    void'($value$plusargs("CSW_HDR_CASES=%s", cases_dir));
    linearize_cases();
    blend_cases();
    ghost_cases();
    clip_cases();
    between_cases();
    dead_zone_cases();
    motion_index_cases();
    edge_cases();
    burst_cases();
    descriptor_cases();
    read_error_cases();
    register_cases();
    scene_case("static");
    scene_case("noise");
    scene_case("moving");
    scene_case("random_a");
    scene_case("random_b");
    scene_case("random_c");
    $display("%0d checks, %0d errors", checks, csw_log::errors);
    $display("CSW_TEST_RESULT %s", csw_log::errors == 0 ? "PASS" : "FAIL");
    $finish;
  end
endmodule
