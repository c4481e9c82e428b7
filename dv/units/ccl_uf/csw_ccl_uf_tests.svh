// MASK HELPERS
function automatic void flip_rows(int width, int height, ref bit mask[]);
  bit flipped[];
  flipped = new[mask.size()];
  for (int y = 0; y < height; y++)
  for (int x = 0; x < width; x++) flipped[(height-1-y)*width+x] = mask[y*width+x];
  mask = flipped;
endfunction

// Copies INSET into MASK at (LEFT, TOP) with a background border of one pixel around it.
function automatic void paste(int width, int height, ref bit mask[], input int inset_width,
                              input int inset_height, const ref bit inset[], input int left,
                              input int top);
  for (int y = top - 1; y <= top + inset_height; y++)
  for (int x = left - 1; x <= left + inset_width; x++) begin
    if (x < 0 || y < 0 || x >= width || y >= height) continue;
    if (x >= left && x < left + inset_width && y >= top && y < top + inset_height)
      mask[y*width+x] = inset[(y-top)*inset_width+(x-left)];
    else mask[y*width+x] = 1'b0;
  end
endfunction

task automatic add_job(string name, int width, int height, bit connect8, const ref bit mask[]);
  uf_job job;
  job = new($sformatf("%s_%0dx%0d_c%0d", name, width, height, connect8 ? 8 : 4), width, height,
            connect8, mask);
  submit(job);
endtask

task automatic add_both(string name, int width, int height, const ref bit mask[]);
  add_job(name, width, height, 1'b0, mask);
  add_job(name, width, height, 1'b1, mask);
endtask

task automatic add_random(string name, int max_width, int max_height, bit connect8,
                         int cut_percent = 0);
  bit mask[];
  int width;
  int height;
  width = $urandom_range(max_width, 1);
  height = $urandom_range(max_height, 1);
  mask = csw_ccl_masks_pkg::random(width, height, $urandom_range(90, 10), $urandom);
  if ($urandom_range(99) < cut_percent)
    add_cut(name, width, height, connect8, mask, $urandom_range(width * height - 1));
  else add_job(name, width, height, connect8, mask);
endtask

task automatic add_cut(string name, int width, int height, bit connect8, const ref bit mask[],
                       input longint unsigned pixels);
  uf_job job;
  job = new($sformatf("%s_%0dx%0d_c%0d", name, width, height, connect8 ? 8 : 4), width, height,
            connect8, mask);
  job.cut(pixels);
  submit(job);
endtask

// Also checks the model's own record count and overflow flag on a job whose outcome is known.
task automatic add_expected(string name, int width, int height, bit connect8, const ref bit mask[],
                            input int records, input bit overflow);
  uf_job job;
  job = new($sformatf("%s_%0dx%0d_c%0d", name, width, height, connect8 ? 8 : 4), width, height,
            connect8, mask);
  submit(job);
  if (job.model.found.size() != records || job.model.label_overflow != overflow)
    fail($sformatf("%s: the model gives %0d records and overflow %0d, expected %0d and %0d",
                   job.name, job.model.found.size(), job.model.label_overflow, records,
                   overflow));
endtask

// TESTS
task automatic smoke_test();
  bit mask[];
  gap_percent = 20;
  stall_percent = 20;
  mask = '{1'b1};
  add_both("pixel", 1, 1, mask);
  mask = new[64];
  add_job("empty", 8, 8, 1'b0, mask);
  foreach (mask[i]) mask[i] = 1'b1;
  add_job("full", 8, 8, 1'b1, mask);
  mask = csw_ccl_masks_pkg::u_shape(8, 8, 1);
  add_both("u", 8, 8, mask);
  mask = csw_ccl_masks_pkg::c1_mask();
  add_both("c1", 13, 4, mask);
  mask = csw_ccl_masks_pkg::checkerboard(8, 4, 0);
  add_both("checkerboard", 8, 4, mask);
  for (int i = 0; i < 4; i++) add_random($sformatf("random%0d", i), 16, 16, i[0]);
  mask = csw_ccl_masks_pkg::random(12, 6, 50, 7);
  add_cut("cut", 12, 6, 1'b1, mask, 40);
  mask = csw_ccl_masks_pkg::random(9, 9, 40, 8);
  add_both("after_cut", 9, 9, mask);
endtask

// Mask number n has pixel i = y * 4 + x foreground when bit i of n is set.
task automatic exhaustive_test(bit connect8);
  bit mask[];
  gap_percent = 10;
  stall_percent = 10;
  mask = new[16];
  for (int n = FIRST_MASK; n <= LAST_MASK; n++) begin
    uf_job job;
    for (int i = 0; i < 16; i++) mask[i] = n[i];
    job = new($sformatf("mask%0d_c%0d", n, connect8 ? 8 : 4), 4, 4, connect8, mask);
    submit(job);
  end
endtask

task automatic random_test();
  bit inset[];
  gap_percent = 30;
  stall_percent = 30;
  inset = csw_ccl_masks_pkg::c1_mask();
  for (int i = 0; i < JOBS; i++) begin
    if (i % 50 == 25 && MAX_WIDTH >= 32) begin
      bit mask[];
      mask = csw_ccl_masks_pkg::random(32, 16, 50, $urandom);
      paste(32, 16, mask, 13, 4, inset, $urandom_range(19), $urandom_range(12));
      add_job($sformatf("random%0d_with_c1", i), 32, 16, $urandom_range(1), mask);
    end else if (MAX_WIDTH >= 1024 && i % 10 == 3) begin
      add_random($sformatf("random%0d_wide", i), MAX_WIDTH, 6, $urandom_range(1), 10);
    end else if (MAX_WIDTH >= 1024 && i % 10 == 7) begin
      add_random($sformatf("random%0d_tall", i), 6, 1024, $urandom_range(1), 10);
    end else begin
      add_random($sformatf("random%0d", i), (MAX_WIDTH < 64) ? MAX_WIDTH : 64, 64,
                 $urandom_range(1), 10);
    end
  end
endtask

task automatic directed_test();
  bit mask[];
  int unsigned image[];
  int width;
  gap_percent = 10;
  stall_percent = 10;

  // Shapes
  mask = csw_ccl_masks_pkg::u_shape(24, 20, 2);
  add_both("u", 24, 20, mask);
  flip_rows(24, 20, mask);
  add_both("arch", 24, 20, mask);
  mask = csw_ccl_masks_pkg::rings(40, 9);
  add_both("rings", 40, 40, mask);
  flip_rows(40, 40, mask);
  add_both("rings_flipped", 40, 40, mask);
  mask = csw_ccl_masks_pkg::comb(64, 24, 16, 2, 2);
  add_both("comb", 64, 24, mask);
  flip_rows(64, 24, mask);
  add_both("comb_flipped", 64, 24, mask);
  mask = csw_ccl_masks_pkg::spiral(48);
  add_both("spiral", 48, 48, mask);
  mask = csw_ccl_masks_pkg::stripes(32, 16, 2, 1'b1);
  add_both("stripes_vertical", 32, 16, mask);
  mask = csw_ccl_masks_pkg::stripes(32, 16, 2, 1'b0);
  add_both("stripes_horizontal", 32, 16, mask);
  mask = csw_ccl_masks_pkg::stripes(33, 17, 3, 1'b1);
  add_both("stripes_period3", 33, 17, mask);

  // Blobs that end on the last row, and a frame of one blob
  mask = new[16 * 10];
  foreach (mask[i]) mask[i] = (i % 16 < 3) || (i / 16 >= 7 && i % 16 > 8) || (i % 16 == 5);
  add_both("last_row", 16, 10, mask);
  foreach (mask[i]) mask[i] = (i % 16 == 0) || (i % 16 == 15) || (i / 16 == 0) || (i / 16 == 9);
  add_both("frame", 16, 10, mask);

  // Labels freed and taken again within one row
  mask = csw_ccl_masks_pkg::checkerboard(40, 12, 0);
  add_both("checkerboard", 40, 12, mask);
  mask = csw_ccl_masks_pkg::checkerboard(41, 13, 1);
  add_both("checkerboard_odd", 41, 13, mask);

  // Single pixel, row and column
  mask = '{1'b1};
  add_both("pixel", 1, 1, mask);
  mask = '{1'b0};
  add_both("empty_pixel", 1, 1, mask);
  mask = csw_ccl_masks_pkg::random(64, 1, 50, 11);
  add_both("row", 64, 1, mask);
  mask = csw_ccl_masks_pkg::random(1, 64, 50, 12);
  add_both("column", 1, 64, mask);
  mask = new[64];
  foreach (mask[i]) mask[i] = 1'b1;
  add_both("full_row", 64, 1, mask);
  add_both("full_column", 1, 64, mask);

  // Rows of the largest width
  width = MAX_WIDTH;
  mask = csw_ccl_masks_pkg::random(width, 3, 50, 13);
  add_both("wide", width, 3, mask);
  mask = new[width * 2];
  foreach (mask[i]) mask[i] = 1'b1;
  add_both("wide_full", width, 2, mask);
  foreach (mask[i]) mask[i] = (i % width == 0) || (i % width == width - 1);
  add_both("wide_edges", width, 2, mask);
  mask = csw_ccl_masks_pkg::stripes(width, 3, 4, 1'b1);
  add_both("wide_stripes", width, 3, mask);

  // Columns at the largest height, and the largest frame filled at the top value, which
  // takes every record field to its widest
  mask = csw_ccl_masks_pkg::random(3, 4096, 60, 14);
  add_both("tall", 3, 4096, mask);
  if (MAX_WIDTH == 4096) begin
    uf_job job;
    mask = new[4096 * 4096];
    foreach (mask[i]) mask[i] = 1'b1;
    job = new("full_frame_4096x4096_c4", 4096, 4096, 1'b0, mask);
    job.set_foreground_value(16'hFFFF);
    submit(job);
  end

  // Typical mask
  image = csw_ccl_masks_pkg::typical(128, 96, 12, 5);
  mask = new[image.size()];
  foreach (mask[i]) mask[i] = image[i] >= 128;
  add_job("typical", 128, 96, 1'b1, mask);
endtask

task automatic c1_test();
  bit inset[];
  bit mask[];
  gap_percent = 20;
  stall_percent = 20;
  inset = csw_ccl_masks_pkg::c1_mask();
  add_expected("c1", 13, 4, 1'b1, inset, 1, 1'b0);
  add_job("c1", 13, 4, 1'b0, inset);
  mask = inset;
  flip_rows(13, 4, mask);
  add_both("c1_flipped", 13, 4, mask);
  for (int i = 0; i < JOBS; i++) begin
    add_random($sformatf("random%0d", i), 20, 20, i[0]);
    mask = csw_ccl_masks_pkg::random(24, 12, $urandom_range(70, 30), $urandom);
    paste(24, 12, mask, 13, 4, inset, $urandom_range(11), $urandom_range(8));
    add_job($sformatf("c1_inside%0d", i), 24, 12, i[1], mask);
  end
endtask

// One-pixel checkerboard of two rows at the pool size and one label short, with and
// without record stalls, each followed by clean jobs.
task automatic c2_test();
  bit mask[];
  bit clean[];
  int width;
  width = (LABELS == 8) ? 16 : 2048;
  clean = csw_ccl_masks_pkg::random(24, 24, 50, 21);
  for (int stalls = 0; stalls < 2; stalls++) begin
    drain();
    stall_percent = stalls ? 40 : 0;
    gap_percent = 0;
    mask = csw_ccl_masks_pkg::checkerboard(width, 2, 0);
    add_expected("c2_fits", width, 2, 1'b0, mask, width, 1'b0);
    add_both("clean", 24, 24, clean);
    mask = csw_ccl_masks_pkg::checkerboard(width + 2, 2, 0);
    add_expected("c2_short", width + 2, 2, 1'b0, mask, 0, 1'b1);
    add_both("clean", 24, 24, clean);
    mask = csw_ccl_masks_pkg::checkerboard(width + 2, 2, 0);
    add_expected("c2_short", width + 2, 2, 1'b0, mask, 0, 1'b1);
    mask = csw_ccl_masks_pkg::checkerboard(width, 2, 0);
    add_expected("c2_fits_after_overflow", width, 2, 1'b0, mask, width, 1'b0);
  end
endtask

// A random job cut by a read error, then a clean one
task automatic read_error_test();
  bit mask[];
  int width;
  int height;
  gap_percent = 20;
  stall_percent = 20;
  for (int i = 0; i < JOBS; i++) begin
    width = $urandom_range(40, 1);
    height = $urandom_range(40, 1);
    mask = csw_ccl_masks_pkg::random(width, height, $urandom_range(90, 10), $urandom);
    add_cut($sformatf("cut%0d", i), width, height, $urandom_range(1), mask,
            $urandom_range(width * height - 1));
    add_random($sformatf("clean%0d", i), 40, 40, $urandom_range(1));
  end
endtask

// Runs always waiting and records always taken
task automatic row_bound_test(string shape);
  bit mask[];
  gap_percent = 0;
  stall_percent = 0;
  measure_rows = 1'b1;
  if (shape == "comb") begin
    // Two combs stacked, so the row after the first one's joining row is measured
    mask = csw_ccl_masks_pkg::comb(512, 256, 128, 2, 2);
    mask = {mask, mask};
    add_job("comb", 512, 512, 1'b0, mask);
    drain();
    add_job("comb", 512, 512, 1'b1, mask);
  end else begin
    mask = csw_ccl_masks_pkg::checkerboard(512, 512, 0);
    add_job("checkerboard", 512, 512, shape == "c8", mask);
  end
endtask

// Random jobs while records are held back for long stretches
task automatic stall_test();
  gap_percent = 10;
  stall_percent = 85;
  for (int i = 0; i < JOBS; i++)
    add_random($sformatf("random%0d", i), (MAX_WIDTH < 48) ? MAX_WIDTH : 48, 48, i[0], 10);
endtask

// Resets at random points of random traffic, some of them during the pool fill that
// follows a reset. Each round ends with jobs that must finish.
task automatic reset_test();
  gap_percent = 20;
  stall_percent = 20;
  for (int round = 0; round < JOBS; round++) begin
    for (int i = 0; i < JOBS_AHEAD; i++)
      add_random($sformatf("round%0d_cut_off%0d", round, i), 32, 32, $urandom_range(1), 10);
    repeat ($urandom_range(3000, 1)) @(posedge clk);
    reset_units($urandom_range(4, MIN_RESET));
    if (round % 4 == 3) begin
      repeat ($urandom_range(LABELS, 1)) @(posedge clk);
      reset_units(MIN_RESET);
    end
    for (int i = 0; i < 3; i++)
      add_random($sformatf("round%0d_after%0d", round, i), 32, 32, $urandom_range(1), 10);
    drain();
  end
endtask

// The row bound on random masks, one job at a time so that row 0 starts on an idle walk
task automatic row_bound_random_test();
  gap_percent = 0;
  stall_percent = 0;
  measure_rows = 1'b1;
  for (int i = 0; i < JOBS; i++) begin
    add_random($sformatf("random%0d", i), (i % 4 == 0) ? 1024 : 64, 64, i[0]);
    drain();
  end
endtask

task automatic run_test();
  case (TEST)
    TEST_SMOKE: smoke_test();
    TEST_EXHAUSTIVE: exhaustive_test(1'b0);
    TEST_EXHAUSTIVE_C8: exhaustive_test(1'b1);
    TEST_RANDOM: random_test();
    TEST_DIRECTED: directed_test();
    TEST_C1: c1_test();
    TEST_C2: c2_test();
    TEST_READ_ERROR: read_error_test();
    TEST_ROW_BOUND_C4: row_bound_test("c4");
    TEST_ROW_BOUND_C8: row_bound_test("c8");
    TEST_ROW_BOUND_COMB: row_bound_test("comb");
    TEST_RESET: reset_test();
    TEST_STALL: stall_test();
    TEST_ROW_BOUND_RANDOM: row_bound_random_test();
    default: fail($sformatf("unknown test %0d", TEST));
  endcase
endtask
