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

function automatic void paint_box(int width, ref bit mask[], input int left, input int right,
                                  input int top, input int bottom);
  for (int y = top; y <= bottom; y++) for (int x = left; x <= right; x++) mask[y*width+x] = 1'b1;
endfunction

// Arch i of DEPTH nested one-pixel arches has its top on row TOP + 2i and its legs in columns
// LEFT + 2i and LEFT + 4 * DEPTH - 2 - 2i down to BOTTOM, so BOTTOM = TOP + 2 * DEPTH - 1 is the
// first row that crosses every arch twice.
function automatic void paint_arches(int width, ref bit mask[], input int left, input int top,
                                     input int depth, input int bottom);
  for (int i = 0; i < depth; i++) begin
    int first;
    int last;
    first = left + 2 * i;
    last  = left + 4 * depth - 2 - 2 * i;
    paint_box(width, mask, first, last, top + 2 * i, top + 2 * i);
    paint_box(width, mask, first, first, top + 2 * i, bottom);
    paint_box(width, mask, last, last, top + 2 * i, bottom);
  end
endfunction

// TAIL_* rows below a tower of arches
localparam int TAIL_NONE = 0;  // nothing below
localparam int TAIL_EMPTY = 1;  // a row without pixels
localparam int TAIL_BAR = 2;  // one run across every leg
localparam int TAIL_KEEP_JOIN = 3;  // legs go on, then a random half, then joined in pairs
localparam int TAIL_RANDOM = 4;  // three random rows
localparam int TAIL_RIGHT_BAR = 5;  // legs go on, then one run across the right legs
localparam int TAIL_ODD = 6;  // legs of odd arches go on, then one run across them
localparam int TAILS = 7;
localparam int TAIL_ROWS = 3;  // most rows of a tail

function automatic void paint_tail(int width, ref bit mask[], input int left, input int depth,
                                   input int first_row, input int kind);
  int span;
  bit keep[];
  int previous;
  span = 4 * depth - 1;
  keep = new[depth];
  case (kind)
    TAIL_BAR: paint_box(width, mask, left, left + span - 1, first_row, first_row);
    TAIL_KEEP_JOIN: begin
      foreach (keep[i]) keep[i] = $urandom_range(1);
      for (int i = 0; i < depth; i++) begin
        paint_box(width, mask, left + 2 * i, left + 2 * i, first_row, first_row);
        paint_box(width, mask, left + span - 1 - 2 * i, left + span - 1 - 2 * i, first_row,
                  first_row);
        if (!keep[i]) continue;
        paint_box(width, mask, left + 2 * i, left + 2 * i, first_row + 1, first_row + 2);
        paint_box(width, mask, left + span - 1 - 2 * i, left + span - 1 - 2 * i, first_row + 1,
                  first_row + 2);
      end
      previous = -1;
      for (int i = 0; i < depth; i++) begin
        if (!keep[i]) continue;
        if (previous >= 0 && $urandom_range(1)) begin
          paint_box(width, mask, left + 2 * previous, left + 2 * i, first_row + 2, first_row + 2);
          if ($urandom_range(1))
            paint_box(width, mask, left + span - 1 - 2 * i, left + span - 1 - 2 * previous,
                      first_row + 2, first_row + 2);
        end
        previous = i;
      end
    end
    TAIL_RANDOM: begin
      int density;
      density = $urandom_range(70, 30);
      for (int y = first_row; y < first_row + TAIL_ROWS; y++)
      for (int x = left; x < left + span; x++) mask[y*width+x] = $urandom_range(99) < density;
    end
    TAIL_RIGHT_BAR: begin
      for (int i = 0; i < depth; i++) begin
        paint_box(width, mask, left + 2 * i, left + 2 * i, first_row, first_row + 1);
        paint_box(width, mask, left + span - 1 - 2 * i, left + span - 1 - 2 * i, first_row,
                  first_row);
      end
      paint_box(width, mask, left + 2 * depth, left + span - 1, first_row + 1, first_row + 1);
    end
    TAIL_ODD: begin
      for (int i = 1; i < depth; i += 2) begin
        paint_box(width, mask, left + 2 * i, left + 2 * i, first_row, first_row);
        paint_box(width, mask, left + span - 1 - 2 * i, left + span - 1 - 2 * i, first_row,
                  first_row);
      end
      paint_box(width, mask, left, left + span - 1, first_row + 1, first_row + 1);
    end
    default: ;
  endcase
endfunction

// Random shapes side by side in columns LEFT to RIGHT, each an arch of two or three prongs
// over shapes of its own, or a post. Arches nest down to LEVELS deep with their tops two rows
// apart, and every shape reaches row BOTTOM, so that row holds the nesting. Returns the column
// after the last shape, or LEFT when none fits.
function automatic int paint_forest(int width, ref bit mask[], input int left, input int right,
                                    input int top, input int bottom, input int levels);
  int x;
  int placed_end;
  x = left;
  placed_end = left;
  while (x <= right) begin
    int room;
    room = right - x + 1;
    if (levels > 0 && top + 2 <= bottom && room >= 3 && $urandom_range(99) < 70) begin
      int prongs;
      int thickness;
      int arch_left;
      prongs = ($urandom_range(4) == 0) ? 3 : 2;
      thickness = ($urandom_range(3) == 0) ? 2 : 1;
      if (prongs * thickness + prongs - 1 > room) begin
        prongs = 2;
        thickness = 1;
      end
      arch_left = x;
      for (int k = 0; k < prongs; k++) begin
        if (k > 0) begin
          int child_right;
          int child_end;
          child_right = right - (prongs - k) * thickness - (prongs - k - 1) - 1;
          x++;
          child_end = x;
          if (child_right >= x && $urandom_range(9) != 0)
            child_end = paint_forest(width, mask, x, child_right, top + 2, bottom, levels - 1);
          if (child_end > x) x = child_end + 1;
        end
        paint_box(width, mask, x, x + thickness - 1, top, bottom);
        x += thickness;
      end
      paint_box(width, mask, arch_left, x - 1, top, top);
    end else begin
      int post;
      post = $urandom_range((room < 3) ? room : 3, 1);
      paint_box(width, mask, x, x + post - 1, $urandom_range(bottom, top), bottom);
      x += post;
    end
    placed_end = x;
    if ($urandom_range(4) == 0) break;
    x += ($urandom_range(3) == 0) ? 2 : 1;
  end
  return placed_end;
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

// Also checks that the model puts the label overflow where the mask was built to put it, at
// the step that allocates the run ending at COLUMN of ROW.
task automatic add_overflow(string name, int width, int height, bit connect8, const ref bit mask[],
                            input bit overflow, input int row = -1, input int column = -1);
  uf_job job;
  job = new($sformatf("%s_%0dx%0d_c%0d", name, width, height, connect8 ? 8 : 4), width, height,
            connect8, mask);
  submit(job);
  if (job.model.label_overflow != overflow ||
      (overflow && (job.model.overflow_row != row || job.model.overflow_column != column)))
    fail($sformatf("%s: model overflow %0d at row %0d column %0d, expected %0d at %0d %0d",
                   job.name, job.model.label_overflow, job.model.overflow_row,
                   job.model.overflow_column, overflow, row, column));
endtask

// A job whose run stream is its marker alone, as for a bad descriptor
task automatic add_marker_alone(string name, bit connect8);
  uf_job job;
  bit none[];
  job = new($sformatf("%s_c%0d", name, connect8 ? 8 : 4), 8, 0, connect8, none);
  submit(job);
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
  mask = csw_ccl_masks_pkg::rings(12, 3);
  add_both("rings3", 12, 12, mask);
  flip_rows(12, 12, mask);
  add_both("rings3_flipped", 12, 12, mask);
  mask = new[11 * 8];
  paint_arches(11, mask, 0, 0, 3, 5);
  paint_tail(11, mask, 0, 3, 6, TAIL_BAR);
  add_both("arches3_bar", 11, 8, mask);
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

// Towers of nested arches side by side, with a different tail under each, at every depth in
// both connectivities, without and with record stalls. Then random nested shapes, and last
// the deepest nesting that MAX_WIDTH allows.
task automatic deep_test();
  int depths[6];
  int deepest;
  int slot;
  depths = '{4, 5, 8, 16, 64, 249};
  gap_percent = 10;
  slot = 0;
  for (int stalls = 0; stalls < 2; stalls++) begin
    drain();
    stall_percent = stalls ? 30 : 0;
    foreach (depths[d]) begin
      int depth;
      int towers;
      int width;
      int height;
      bit mask[];
      depth = depths[d];
      if (4 * depth - 1 > MAX_WIDTH) continue;
      // At most 768 classes, so a random tail has labels to take
      towers = (MAX_WIDTH + 1) / (4 * depth + 1);
      if (towers > 4) towers = 4;
      if (towers * depth > 768) towers = (768 / depth > 1) ? 768 / depth : 1;
      width = towers * (4 * depth + 1) - 1;
      if (width + 2 <= MAX_WIDTH) width += 2;
      for (int connect8 = 0; connect8 < 2; connect8++) begin
        for (int tailed = 0; tailed < 2; tailed++) begin
          string kinds;
          int left;
          height = 2 * depth + (tailed ? TAIL_ROWS : 0);
          mask = new[width * height];
          left = (width > towers * (4 * depth + 1) - 1) ? $urandom_range(2) : 0;
          kinds = "";
          for (int t = 0; t < towers; t++) begin
            int kind;
            kind = TAIL_NONE;
            if (tailed) begin
              kind = slot % TAILS;
              slot++;
            end
            paint_arches(width, mask, left, 0, depth, 2 * depth - 1);
            paint_tail(width, mask, left, depth, 2 * depth, kind);
            kinds = $sformatf("%s%0d", kinds, kind);
            left += 4 * depth + 1;
          end
          add_job($sformatf("arches%0d_tails%s_stall%0d", depth, kinds, stalls), width, height,
                  connect8[0], mask);
        end
      end
    end

    // Random nested shapes, so the nesting goes up and down within a row
    for (int i = 0; i < JOBS; i++) begin
      bit mask[];
      int width;
      int bands;
      int band_top[3];
      int band_levels[3];
      int height;
      width = $urandom_range((MAX_WIDTH < 512) ? MAX_WIDTH : 512, 8);
      bands = $urandom_range(3, 1);
      height = 0;
      for (int b = 0; b < bands; b++) begin
        int levels;
        levels = $urandom_range(((width + 1) / 4 < 24) ? (width + 1) / 4 : 24, 1);
        band_levels[b] = levels;
        band_top[b] = height;
        height += 2 * levels + 1 + $urandom_range(TAIL_ROWS);
      end
      mask = new[width * height];
      for (int b = 0; b < bands; b++) begin
        int bottom;
        int band_end;
        bottom = band_top[b] + 2 * band_levels[b];
        void'(paint_forest(width, mask, 0, width - 1, band_top[b], bottom, band_levels[b]));
        band_end = (b + 1 < bands) ? band_top[b+1] : height;
        if ($urandom_range(1)) begin
          int density;
          density = $urandom_range(70, 20);
          for (int y = bottom + 1; y < band_end; y++)
          for (int x = 0; x < width; x++) mask[y*width+x] = $urandom_range(99) < density;
        end
      end
      add_job($sformatf("nested%0d_stall%0d", i, stalls), width, height, $urandom_range(1),
              mask);
    end
  end

  // Deepest nesting, each tower alone in the ROI
  deepest = (MAX_WIDTH + 1) / 4;
  for (int stalls = 0; stalls < 2; stalls++) begin
    drain();
    stall_percent = stalls ? 30 : 0;
    for (int connect8 = 0; connect8 < 2; connect8++) begin
      int kinds[3];
      if (stalls) kinds = '{TAIL_RIGHT_BAR, TAIL_ODD, TAIL_EMPTY};
      else kinds = '{TAIL_KEEP_JOIN, TAIL_BAR, TAIL_NONE};
      for (int k = connect8; k < 3; k += 2) begin
        bit mask[];
        int width;
        int height;
        int left;
        width = MAX_WIDTH;
        left = (width > 4 * deepest - 1) ? $urandom_range(1) : 0;
        height = 2 * deepest + ((kinds[k] == TAIL_NONE) ? 0 : TAIL_ROWS);
        mask = new[width * height];
        paint_arches(width, mask, left, 0, deepest, 2 * deepest - 1);
        paint_tail(width, mask, left, deepest, 2 * deepest, kinds[k]);
        add_job($sformatf("arches%0d_tail%0d_stall%0d", deepest, kinds[k], stalls), width,
                height, connect8[0], mask);
      end
    end
  end
endtask

// Records held back for hundreds to thousands of cycles while jobs with many commands a row
// are in the walk
task automatic long_stall_test();
  bit mask[];
  int width;
  gap_percent = 0;
  stall_percent = 0;
  long_stall_min = 100;
  long_stall_max = 3000;
  ready_window_max = 40;
  width = (MAX_WIDTH < 512) ? MAX_WIDTH : 512;
  mask = csw_ccl_masks_pkg::checkerboard(64, 32, 0);
  add_both("checkerboard", 64, 32, mask);
  mask = csw_ccl_masks_pkg::checkerboard(width, 6, 1);
  add_both("checkerboard_wide", width, 6, mask);
  mask = csw_ccl_masks_pkg::comb(width, 24, width / 4, 2, 2);
  add_both("comb", width, 24, mask);
  flip_rows(width, 24, mask);
  add_both("comb_flipped", width, 24, mask);
  mask = csw_ccl_masks_pkg::stripes(width, 12, 2, 1'b1);
  add_both("stripes", width, 12, mask);
  mask = csw_ccl_masks_pkg::rings(40, 9);
  add_both("rings", 40, 40, mask);
  mask = new[127 * 72];
  paint_arches(127, mask, 0, 0, 32, 63);
  paint_tail(127, mask, 0, 32, 64, TAIL_KEEP_JOIN);
  paint_tail(127, mask, 0, 32, 67, TAIL_BAR);
  add_both("arches32", 127, 72, mask);
  for (int i = 0; i < JOBS; i++) begin
    int height;
    width = $urandom_range((MAX_WIDTH < 256) ? MAX_WIDTH : 256, 32);
    height = $urandom_range(48, 8);
    mask = csw_ccl_masks_pkg::random(width, height, $urandom_range(95, 40), $urandom);
    // Every third job ends on a read error, so the job's end meets full queues.
    if (i % 3 == 2)
      add_cut($sformatf("dense_cut%0d", i), width, height, i[0], mask,
              $urandom_range(width * height - 1, width));
    else add_job($sformatf("dense%0d", i), width, height, i[0], mask);
  end
  for (int row = 2; row < 32; row += 3) begin
    mask = csw_ccl_masks_pkg::checkerboard(64, 32, 0);
    add_cut($sformatf("checkerboard_cut%0d", row), 64, 32, 1'b0, mask, row * 64);
  end

  // Eight blobs end in row 1, so records back up, then row 3 joins two classes at its last
  // step and row 4 is cut at its first pixel: the job's end meets two commands just queued.
  mask = new[16 * 5];
  for (int x = 0; x < 16; x += 2) mask[x] = 1'b1;
  mask[2*16+0] = 1'b1;
  mask[2*16+2] = 1'b1;
  for (int x = 0; x < 3; x++) mask[3*16+x] = 1'b1;
  for (int x = 0; x < 16; x++) mask[4*16+x] = 1'b1;
  for (int i = 0; i < 40; i++) add_cut("join_then_cut", 16, 5, 1'b0, mask, 4 * 16);
endtask

// Every cut of a few small masks, the read error after each prefix of the raster, each cut
// job followed by a clean one. The pool is small, so some cuts meet a label overflow.
task automatic cut_every_test();
  csw_ccl_masks_pkg::csw_ccl_mask_t masks[$];
  int widths[$];
  int heights[$];
  string names[$];
  bit clean[];
  gap_percent = 20;
  stall_percent = 20;
  masks.push_back(csw_ccl_masks_pkg::c1_mask());
  widths.push_back(13);
  heights.push_back(4);
  names.push_back("c1");
  masks.push_back(csw_ccl_masks_pkg::random(6, 5, 50, 31));
  widths.push_back(6);
  heights.push_back(5);
  names.push_back("random");
  masks.push_back(csw_ccl_masks_pkg::u_shape(7, 5, 1));
  widths.push_back(7);
  heights.push_back(5);
  names.push_back("u");
  masks.push_back(csw_ccl_masks_pkg::rings(7, 2));
  widths.push_back(7);
  heights.push_back(7);
  names.push_back("rings");
  if (MAX_WIDTH >= 16) begin
    masks.push_back(csw_ccl_masks_pkg::checkerboard(16, 3, 1));
    widths.push_back(16);
    heights.push_back(3);
    names.push_back("checkerboard");
  end
  clean = csw_ccl_masks_pkg::random(5, 6, 40, 32);
  foreach (masks[m]) begin
    bit mask[];
    mask = masks[m];
    for (int connect8 = 0; connect8 < 2; connect8++) begin
      for (int pixels = 0; pixels < widths[m] * heights[m]; pixels++) begin
        add_cut(names[m], widths[m], heights[m], connect8[0], mask, pixels);
        add_job("clean", 5, 6, connect8[0], clean);
      end
      add_job(names[m], widths[m], heights[m], connect8[0], mask);
    end
  end
endtask

// The pool runs out at the first, a middle and the last step of row 0 and of later rows, with
// and without losing labels of the row before, and the masks one label short of that do not
// overflow. Each job is followed by a clean one.
task automatic overflow_every_test();
  int pool;
  int width;
  bit clean[];
  pool = LABELS;
  width = 4 * pool + 4;
  if (width > MAX_WIDTH) begin
    fail($sformatf("overflow test needs MAX_WIDTH %0d for %0d labels", width, pool));
    return;
  end
  // Two runs a row at most, so no three rows hold more than six runs
  clean = csw_ccl_masks_pkg::random(3, 10, 50, 41);
  for (int stalls = 0; stalls < 2; stalls++) begin
    drain();
    gap_percent = stalls ? 20 : 0;
    stall_percent = stalls ? 40 : 0;
    for (int connect8 = 0; connect8 < 2; connect8++) begin
      bit c8;
      bit mask[];
      c8 = connect8[0];

      // Row 0 with one run more than the pool, then two more
      for (int extra = 0; extra < 3; extra += 2) begin
        mask = new[width];
        for (int k = 0; k <= pool + extra; k++) mask[2*k] = 1'b1;
        add_overflow($sformatf("row0_extra%0d", extra), width, 1, c8, mask, 1'b1, 0, 2 * pool);
        add_job("clean", 3, 10, c8, clean);
        mask = new[width];
        for (int k = 0; k < pool; k++) mask[4*k+2] = 1'b1;
        add_overflow("row0_fits", width, 1, c8, mask, 1'b0);
      end

      // Columns of every label down to row y - 1, and in row y a fresh run at step position j
      for (int y = 1; y <= 3; y += 2) begin
        for (int j = 0; j <= pool; j++) begin
          mask = new[width * (y + 2)];
          for (int k = 0; k < pool; k++) paint_box(width, mask, 4 * k + 2, 4 * k + 2, 0, y);
          paint_box(width, mask, 4 * j, 4 * j, y, y);
          add_overflow($sformatf("row%0d_step%0d", y, j), width, y + 2, c8, mask, 1'b1, y,
                       4 * j);
          add_job("clean", 3, 10, c8, clean);

          // One column ends first, so its label is free for the fresh run right after it
          if (j >= 1) begin
            mask[y*width+4*(j-1)+2] = 1'b0;
            add_overflow($sformatf("row%0d_step%0d_after_free", y, j), width, y + 2, c8, mask,
                         1'b0);
            add_job("clean", 3, 10, c8, clean);
          end
        end
      end

      // Losing labels of row 1 stay live through row 2 and are free in row 3
      for (int position = 0; position < 2; position++) begin
        int column;
        column = position ? 4 * pool : 0;
        mask = new[width * 4];
        for (int k = 0; k < pool; k++) mask[4*k+2] = 1'b1;
        paint_box(width, mask, 2, 4 * pool - 2, 1, 1);
        paint_box(width, mask, 2, 2, 2, 3);
        paint_box(width, mask, column, column, 2, 2);
        add_overflow($sformatf("losers_row2_col%0d", column), width, 4, c8, mask, 1'b1, 2,
                     column);
        add_job("clean", 3, 10, c8, clean);
        mask[2*width+column] = 1'b0;
        mask[3*width+column] = 1'b1;
        add_overflow($sformatf("losers_freed_row3_col%0d", column), width, 4, c8, mask, 1'b0);
        add_job("clean", 3, 10, c8, clean);
      end

      // Random masks near the pool size
      for (int i = 0; i < JOBS; i++) begin
        int w;
        int h;
        w = $urandom_range(width, 2);
        h = $urandom_range(8, 1);
        mask = csw_ccl_masks_pkg::random(w, h, $urandom_range(70, 20), $urandom);
        add_job($sformatf("random%0d", i), w, h, c8, mask);
        add_job("clean", 3, 10, c8, clean);
      end
    end
  end
endtask

// Jobs back to back with alternating connectivity and no gap in the run stream, among them
// jobs that are a marker alone, a marker with a read error alone, and masks with no pixel.
task automatic back_to_back_test();
  gap_percent = 0;
  for (int half = 0; half < 2; half++) begin
    drain();
    stall_percent = half ? 30 : 0;
    for (int i = 0; i < JOBS; i++) begin
      bit c8;
      bit mask[];
      int width;
      int height;
      c8 = i[0];
      width = $urandom_range((MAX_WIDTH < 24) ? MAX_WIDTH : 24, 1);
      height = $urandom_range(24, 1);
      case ((i / 2) % 8)
        1: add_marker_alone($sformatf("marker%0d", i), c8);
        3: begin
          mask = new[width * height];
          add_job($sformatf("blank%0d", i), width, height, c8, mask);
        end
        5: begin
          mask = csw_ccl_masks_pkg::random(width, height, 50, $urandom);
          add_cut($sformatf("cut_at_start%0d", i), width, height, c8, mask, 0);
        end
        6: begin
          mask = new[width];
          foreach (mask[k]) mask[k] = 1'b1;
          add_job($sformatf("full_row%0d", i), width, 1, c8, mask);
        end
        default: begin
          mask = csw_ccl_masks_pkg::random(width, height, $urandom_range(80, 20), $urandom);
          add_job($sformatf("random%0d", i), width, height, c8, mask);
        end
      endcase
    end
  end
  // Blank masks of the largest width and a tall one
  begin
    bit mask[];
    mask = new[MAX_WIDTH * 3];
    add_both("blank_wide", MAX_WIDTH, 3, mask);
    mask = new[200];
    add_both("blank_tall", 1, 200, mask);
    add_marker_alone("marker_last", 1'b0);
    add_marker_alone("marker_last", 1'b1);
  end
endtask

// Single pixels at every other column, in row 0 where ORDER holds "F" and in row 1 where
// it holds "T". Walking row 1 then takes a fresh label at each "T" and frees a completed root
// at each "F", one step a cycle, in that order.
function automatic void paint_steps(string order, ref bit mask[]);
  int width;
  width = 2 * order.len() - 1;
  mask = new[2 * width];
  for (int i = 0; i < order.len(); i++) begin
    if (order[i] == "F") mask[2*i] = 1'b1;
    else mask[width+2*i] = 1'b1;
  end
endfunction

function automatic string repeat_step(string step, int count);
  string steps;
  steps = "";
  for (int i = 0; i < count; i++) steps = {steps, step};
  return steps;
endfunction

// A fresh step that finds the head of the label pool empty while a freed label is still on
// its way through the FIFO. Row 0 leaves two classes and LABELS - 2 free labels, four of
// them prefetched. Row 1 takes all but three, which drains the FIFO's RAM while a read is in
// flight, so the root freed next follows that read through the RAM. Two takes, a second
// free and two more takes empty the prefetch queue, and the next take waits for the first
// freed label, which is not an overflow but the take that makes every label live, so one
// take more overflows.
task automatic label_wait_test();
  string order;
  bit mask[];
  int width;
  gap_percent = 0;
  stall_percent = 0;
  order = {repeat_step("T", LABELS - 5), "FTTFTTT"};
  width = 2 * order.len() - 1;
  for (int connect8 = 0; connect8 < 2; connect8++) begin
    paint_steps(order, mask);
    add_expected("wait", width, 2, connect8[0], mask, LABELS + 2, 1'b0);
    drain();
    paint_steps({order, "T"}, mask);
    add_overflow("wait_then_overflow", width + 2, 2, connect8[0], mask, 1'b1, 1, width + 1);
    drain();
  end

  // The same with the frees one step later or earlier, and with record stalls
  for (int shift = -1; shift <= 1; shift += 2) begin
    order = {repeat_step("T", LABELS - 5 + shift), "FTTFTT", repeat_step("T", 1 - shift)};
    paint_steps(order, mask);
    add_both($sformatf("shifted%0d", shift + 1), 2 * order.len() - 1, 2, mask);
    drain();
  end
  stall_percent = 30;
  order = {repeat_step("T", LABELS - 5), "FTTFTTT"};
  paint_steps(order, mask);
  add_both("stalls", 2 * order.len() - 1, 2, mask);
endtask

// Classes of the previous row nested deeper than the four cached stack entries, popped one
// a step, so the top entry keeps coming back from the stack RAM. A tower of arches of each
// depth from 5 to 12, with different rows below, and a nest where a fetch meets a push into a
// full cache.
task automatic stack_refill_test();
  bit mask[];
  int width;
  int height;
  gap_percent = 0;
  for (int stalls = 0; stalls < 2; stalls++) begin
    drain();
    stall_percent = stalls ? 30 : 0;
    for (int depth = 5; depth <= 12; depth++) begin
      width = 4 * depth - 1;
      if (width > MAX_WIDTH) break;
      for (int kind = TAIL_NONE; kind < TAILS; kind++) begin
        if (kind == TAIL_RANDOM && stalls == 0) continue;
        height = 2 * depth + ((kind == TAIL_NONE) ? 0 : TAIL_ROWS);
        mask = new[width * height];
        paint_arches(width, mask, 0, 0, depth, 2 * depth - 1);
        paint_tail(width, mask, 0, depth, 2 * depth, kind);
        add_both($sformatf("arches%0d_tail%0d_stall%0d", depth, kind, stalls), width, height,
                 mask);
      end
    end

    // Legs in the last arch row, by class: 1 2 3 4 5 6 6 5 7 8 7 5 4 3 2 1, with class 8 a
    // post under arch 7. The walk of the row below pops class 5 at the end of class 6, pushes
    // it and class 7 again at the next two steps, the second into a full cache, and pops
    // class 7 at the post while the fetch issued after the first pop is still in flight.
    width = 31;
    height = 15;
    for (int below = 0; below < 3; below++) begin
      mask = new[width * height];
      for (int i = 0; i < 5; i++) begin
        paint_box(width, mask, 2 * i, 30 - 2 * i, 2 * i, 2 * i);
        paint_box(width, mask, 2 * i, 2 * i, 2 * i, 13);
        paint_box(width, mask, 30 - 2 * i, 30 - 2 * i, 2 * i, 13);
      end
      paint_box(width, mask, 14, 14, 8, 13);
      paint_box(width, mask, 10, 12, 10, 10);
      paint_box(width, mask, 10, 10, 10, 13);
      paint_box(width, mask, 12, 12, 10, 13);
      paint_box(width, mask, 16, 20, 10, 10);
      paint_box(width, mask, 16, 16, 10, 13);
      paint_box(width, mask, 20, 20, 10, 13);
      paint_box(width, mask, 18, 18, 12, 13);
      // Below: nothing, a bar under the whole nest, or only the outer legs going on
      if (below == 1) paint_box(width, mask, 0, 30, 14, 14);
      if (below == 2) begin
        paint_box(width, mask, 0, 0, 14, 14);
        paint_box(width, mask, 30, 30, 14, 14);
      end
      add_both($sformatf("nest_below%0d_stall%0d", below, stalls), width, height, mask);
    end
  end
endtask

// Rows whose end-of-row work outlasts the lookahead's first run buffer reads, so the hold
// FIFO in front of the parent lookups fills: a row of pairs joined below a row of single
// pixels (one union a run) and a comb whose teeth join in one row. Rows run back to back
// and each is checked against the row bound.
task automatic hold_full_test();
  bit mask[];
  int width;
  gap_percent = 0;
  stall_percent = 0;
  measure_rows = 1'b1;
  width = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  mask = new[width * 6];
  for (int x = 0; x < width; x += 2) begin
    mask[x] = 1'b1;
    mask[2*width+x] = 1'b1;
    mask[4*width+x] = 1'b1;
  end
  for (int x = 0; x + 2 < width; x += 4) begin
    paint_box(width, mask, x, x + 2, 1, 1);
    paint_box(width, mask, x, x + 2, 3, 3);
    paint_box(width, mask, x, x + 2, 5, 5);
  end
  add_both("pairs", width, 6, mask);
  drain();
  mask = csw_ccl_masks_pkg::comb(width, 12, width / 4, 2, 2);
  add_both("comb", width, 12, mask);
  drain();
  flip_rows(width, 12, mask);
  add_both("comb_flipped", width, 12, mask);
  drain();
  mask = csw_ccl_masks_pkg::checkerboard(width, 8, 0);
  add_both("checkerboard", width, 8, mask);
endtask

// Counts that show a test reached what it was written for
function automatic void check_goals();
  case (TEST)
    TEST_SMOKE:
    if (deepest_nesting < 3) fail($sformatf("deepest nesting %0d, below 3", deepest_nesting));
    TEST_DEEP:
    if (deepest_nesting < (MAX_WIDTH + 1) / 4)
      fail($sformatf("deepest nesting %0d, below %0d", deepest_nesting, (MAX_WIDTH + 1) / 4));
    TEST_LONG_STALL: if (full_stalls == 0) fail("no record stall held back every stream");
    TEST_CUT_EVERY:
    if (ending_hits[3] == 0) fail("no cut job ended with both a read error and an overflow");
    TEST_OVERFLOW_EVERY:
    if (ending_hits[2] == 0 || ending_hits[6] == 0) fail("no overflow in one connectivity");
    TEST_LABEL_WAIT:
    if (u_walk.u_walk_checker.alloc_waits_for_label_hits == 0)
      fail("no fresh step waited for a label on its way through the FIFO");
    TEST_STACK_REFILL: begin
      if (u_walk.u_walk_checker.stack_refill_at_pop_hits == 0)
        fail("no stack entry came back from the RAM at a pop of the last cached one");
      if (u_walk.u_walk_checker.stack_fetch_moved_hits == 0)
        fail("no stack fetch was dropped because a push into a full cache moved its place");
    end
    TEST_HOLD_FULL:
    if (u_walk.u_walk_checker.hold_full_hits == 0) fail("the lookahead hold FIFO never filled");
    default: ;
  endcase
endfunction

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
    TEST_DEEP: deep_test();
    TEST_LONG_STALL: long_stall_test();
    TEST_CUT_EVERY: cut_every_test();
    TEST_OVERFLOW_EVERY: overflow_every_test();
    TEST_BACK_TO_BACK: back_to_back_test();
    TEST_LABEL_WAIT: label_wait_test();
    TEST_STACK_REFILL: stack_refill_test();
    TEST_HOLD_FULL: hold_full_test();
    default: fail($sformatf("unknown test %0d", TEST));
  endcase
endtask
