// Self-test of the CCL reference model against hand-worked cases and a pixel flood fill.
`timescale 1ns / 1ps

module tb;
  import csw_ccl_model_pkg::*;
  import csw_ccl_masks_pkg::*;

  parameter int RANDOM_MASKS = 3000;
  parameter int WALK_MASKS = 600;
  // Every mask advances time by 1 ns, so the watchdog counts masks and catches a test that
  // stops making progress between them.
  parameter int WATCHDOG_NS = 100000;

  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $display("CSW_ERROR %s", message);
  endfunction

  function automatic void expect_int(string what, longint actual, longint expected);
    checks++;
    if (actual != expected) fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
  endfunction

  function automatic csw_ccl_blob_t make_blob(
      longint unsigned area, longint unsigned xmin, longint unsigned xmax, longint unsigned ymin,
      longint unsigned ymax, longint unsigned sum_x, longint unsigned sum_y,
      longint unsigned sum_x2, longint unsigned sum_y2, longint unsigned sum_xy,
      longint unsigned sum_value);
    csw_ccl_blob_t blob;
    blob.area = area;
    blob.xmin = xmin;
    blob.xmax = xmax;
    blob.ymin = ymin;
    blob.ymax = ymax;
    blob.sum_x = sum_x;
    blob.sum_y = sum_y;
    blob.sum_x2 = sum_x2;
    blob.sum_y2 = sum_y2;
    blob.sum_xy = sum_xy;
    blob.sum_value = sum_value;
    return blob;
  endfunction

  function automatic void expect_blob(string what, csw_ccl_blob_t actual, csw_ccl_blob_t expected);
    string seen = csw_ccl_model::blob_to_string(actual);
    string wanted = csw_ccl_model::blob_to_string(expected);
    checks++;
    if (!csw_ccl_model::blob_equal(actual, expected))
      fail($sformatf("%s: %s, expected %s", what, seen, wanted));
  endfunction

  // MASK FROM TEXT ROWS
  function automatic csw_ccl_model text_model(string rows[$], bit connect8, int labels = 1024);
    csw_ccl_model model = new();
    bit fg[];
    model.width = rows[0].len();
    model.height = rows.size();
    model.connect8 = connect8;
    model.labels = labels;
    fg = new[model.width * model.height];
    foreach (rows[y]) begin
      for (int x = 0; x < model.width; x++) fg[y*model.width+x] = rows[y][x] == "1";
    end
    model.set_mask(fg);
    return model;
  endfunction

  // FLOOD FILL REFERENCE
  // Breadth-first fill over pixels, emitted in the order of last row and then of the
  // rightmost column in that row.
  function automatic void fill_blobs(csw_ccl_model model, output csw_ccl_blob_t blobs[$]);
    int width = model.width;
    int height = model.height;
    int label[];
    csw_ccl_blob_t by_key[longint];
    int count = 0;
    label = new[width * height];
    foreach (label[i]) label[i] = -1;
    blobs.delete();
    for (int start = 0; start < width * height; start++) begin
      int unsigned pixel = model.value[start];
      int queue[$];
      csw_ccl_blob_t blob;
      longint key;
      if (!(pixel >= model.lo && pixel <= model.hi) || label[start] >= 0) continue;
      blob = make_blob(0, '1, 0, '1, 0, 0, 0, 0, 0, 0, 0);
      key = -1;
      label[start] = count;
      queue.push_back(start);
      while (queue.size() > 0) begin
        int index = queue.pop_front();
        longint unsigned x = longint'(index % width);
        longint unsigned y = longint'(index / width);
        blob.area++;
        if (x < blob.xmin) blob.xmin = x;
        if (x > blob.xmax) blob.xmax = x;
        if (y < blob.ymin) blob.ymin = y;
        if (y > blob.ymax) blob.ymax = y;
        blob.sum_x += x;
        blob.sum_y += y;
        blob.sum_x2 += x * x;
        blob.sum_y2 += y * y;
        blob.sum_xy += x * y;
        blob.sum_value += longint'(model.value[index]);
        if (longint'(y) * (width + 1) + longint'(x) > key)
          key = longint'(y) * (width + 1) + longint'(x);
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int nx = int'(x) + dx;
            int ny = int'(y) + dy;
            int neighbour;
            if (dx == 0 && dy == 0) continue;
            if (!model.connect8 && dx != 0 && dy != 0) continue;
            if (nx < 0 || nx >= width || ny < 0 || ny >= height) continue;
            neighbour = ny * width + nx;
            if (label[neighbour] >= 0) continue;
            if (!(model.value[neighbour] >= model.lo && model.value[neighbour] <= model.hi))
              continue;
            label[neighbour] = count;
            queue.push_back(neighbour);
          end
        end
      end
      by_key[key] = blob;
      count++;
    end
    foreach (by_key[key]) blobs.push_back(by_key[key]);
  endfunction

  function automatic void check_against_fill(string name, csw_ccl_model model);
    csw_ccl_blob_t expected[$];
    fill_blobs(model, expected);
    expect_int({name, " blobs"}, model.blobs.size(), expected.size());
    if (model.blobs.size() != expected.size()) return;
    foreach (expected[k]) begin
      expect_blob($sformatf("%s blob %0d", name, k), model.blobs[k], expected[k]);
    end
  endfunction

  // WALK REFERENCE
  // Prefix classes by a fresh flood fill of rows 0 .. y for every y, touching runs by pixel
  // neighbours, and an explicit count of live labels: plus one per allocation, minus one per
  // completion, and the losers of row y - 1 taken off after the walk of row y.
  function automatic void prefix_labels(csw_ccl_model model, int rows, output int label[]);
    int width = model.width;
    int count = 0;
    label = new[width * model.height];
    foreach (label[i]) label[i] = -1;
    for (int start = 0; start < width * rows; start++) begin
      int queue[$];
      if (!(model.value[start] >= model.lo && model.value[start] <= model.hi)) continue;
      if (label[start] >= 0) continue;
      label[start] = count;
      queue.push_back(start);
      while (queue.size() > 0) begin
        int index = queue.pop_front();
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int nx = index % width + dx;
            int ny = index / width + dy;
            int neighbour = ny * width + nx;
            if (!model.connect8 && dx != 0 && dy != 0) continue;
            if (nx < 0 || nx >= width || ny < 0 || ny >= rows) continue;
            if (label[neighbour] >= 0) continue;
            if (!(model.value[neighbour] >= model.lo && model.value[neighbour] <= model.hi))
              continue;
            label[neighbour] = count;
            queue.push_back(neighbour);
          end
        end
      end
      count++;
    end
  endfunction

  function automatic bit is_fg(csw_ccl_model model, int x, int y);
    if (x < 0 || x >= model.width || y < 0 || y >= model.height) return 0;
    return model.value[y*model.width+x] >= model.lo && model.value[y*model.width+x] <= model.hi;
  endfunction

  function automatic void row_runs(csw_ccl_model model, int y, output int starts[$],
                                   output int ends[$]);
    starts.delete();
    ends.delete();
    for (int x = 0; x < model.width; x++) begin
      if (is_fg(model, x, y) && !is_fg(model, x - 1, y)) starts.push_back(x);
      if (is_fg(model, x, y) && !is_fg(model, x + 1, y)) ends.push_back(x);
    end
  endfunction

  function automatic bit runs_touch(bit connect8, int a_start, int a_end, int b_start, int b_end);
    for (int x = a_start; x <= a_end; x++) begin
      for (int x_above = b_start; x_above <= b_end; x_above++) begin
        if (x == x_above || (connect8 && (x - x_above == 1 || x_above - x == 1))) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit run_received(csw_ccl_model model, int y, int first, int last);
    for (int x = first; x <= last + 1 && x < model.width; x++) begin
      if (x >= model.received[y]) return 0;
    end
    return 1;
  endfunction

  function automatic void check_walk(string name, csw_ccl_model model);
    int width = model.width;
    int height = model.height;
    int live = 0;
    int peak = 0;
    int emitted = 0;
    int overflow_found = -1;
    int overflow_row = -1;
    bit overflow_received = 0;
    int losers_previous = 0;
    bit reads_complete = 1;
    int read_found = 0;
    int expected_found;
    int three_rows = 0;
    for (int y = 0; y <= height; y++) begin
      int label_above[];
      int label_here [];
      int a_start[$], a_end[$], b_start[$], b_end[$];
      int a_class[$], b_class[$];
      bit a_touched[$];
      bit b_class_touched[int];
      int b_class_last[int];
      int joined[int][int];
      int here_classes[int];
      int losers = 0;
      int allocations = 0;
      int completions = 0;
      int a = 0;
      int b = 0;
      int step_count = 0;
      prefix_labels(model, y, label_above);
      prefix_labels(model, (y < height) ? y + 1 : height, label_here);
      if (y < height) row_runs(model, y, a_start, a_end);
      if (y > 0) row_runs(model, y - 1, b_start, b_end);
      foreach (b_start[j]) begin
        b_class.push_back(label_above[(y-1)*width+b_start[j]]);
        b_class_last[b_class[j]] = b_end[j];
      end
      foreach (a_start[i]) begin
        bit touched = 0;
        a_class.push_back(label_here[y*width+a_start[i]]);
        here_classes[a_class[i]] = 1;
        foreach (b_start[j]) begin
          if (runs_touch(model.connect8, a_start[i], a_end[i], b_start[j], b_end[j])) begin
            touched = 1;
            b_class_touched[b_class[j]] = 1;
            joined[a_class[i]][b_class[j]] = 1;
          end
        end
        a_touched.push_back(touched);
      end
      foreach (joined[c]) losers += joined[c].num() - 1;

      while (a < a_start.size() || b < b_start.size()) begin
        bit take_a = b >= b_start.size() || (a < a_start.size() && a_end[a] <= b_end[b]);
        bit take_b = a >= a_start.size() || (b < b_start.size() && b_end[b] <= a_end[a]);
        bit complete;
        if (take_a && !take_b && !a_touched[a]) begin
          if (live >= model.labels && overflow_row < 0) begin
            overflow_row   = y;
            overflow_found = emitted;
            if (model.read_error) overflow_received = run_received(model, y, a_start[a], a_end[a]);
          end
          live++;
          allocations++;
          if (live > peak) peak = live;
        end
        complete = take_b && !take_a && b < b_start.size();
        if (complete) complete = !b_class_touched.exists(b_class[b]);
        if (complete) complete = b_class_last[b_class[b]] == b_end[b];
        if (complete) begin
          live--;
          emitted++;
          completions++;
          if (model.read_error && reads_complete) begin
            bit seen = 0;
            if (y < height) begin
              seen = model.received[y] == width;
              foreach (a_start[i]) begin
                if (a_end[i] > b_end[b] && run_received(model, y, a_start[i], a_end[i])) seen = 1;
              end
            end
            if (seen) read_found++;
            else reads_complete = 0;
          end
        end
        if (take_a) a++;
        if (take_b) b++;
        step_count++;
      end
      live -= losers_previous;
      losers_previous = losers;

      if (y < height) expect_int($sformatf("%s R(%0d)", name, y), model.runs[y], a_start.size());
      expect_int($sformatf("%s U(%0d)", name, y), model.unions[y], losers);
      expect_int($sformatf("%s C(%0d)", name, y), model.classes[y], here_classes.num());
      expect_int($sformatf("%s allocations(%0d)", name, y), model.allocations[y], allocations);
      expect_int($sformatf("%s completions(%0d)", name, y), model.completions[y], completions);
      expect_int($sformatf("%s steps(%0d)", name, y), model.steps[y], step_count);
    end
    expect_int({name, " live after the last walk"}, live, 0);
    for (int y = 0; y < height; y++) begin
      int sum = model.runs[y];
      if (y >= 1) sum += model.runs[y-1];
      if (y >= 2) sum += model.runs[y-2];
      if (sum > three_rows) three_rows = sum;
    end
    if (three_rows <= model.labels)
      expect_int({name, " overflow within the three-row bound"}, model.overflow_row, -1);
    expect_int({name, " peak live"}, model.peak_live, peak);
    expect_int({name, " overflow row"}, model.overflow_row, overflow_row);
    expected_found = (overflow_row >= 0) ? overflow_found : emitted;
    if (model.read_error && read_found < expected_found) expected_found = read_found;
    expect_int({name, " label overflow"}, model.label_overflow,
               overflow_row >= 0 && (!model.read_error || overflow_received));
    expect_int({name, " found"}, model.found_count, expected_found);
  endfunction

  // HAND-WORKED CASES
  task automatic single_pixel();
    csw_ccl_model model = new();
    model.width = 5;
    model.height = 4;
    model.value = new[20];
    model.value[2*5+3] = 200;
    model.value[1*5+1] = 99;
    model.lo = 100;
    model.hi = 255;
    model.run();
    expect_int("single pixel found", model.found_count, 1);
    expect_blob("single pixel", model.found[0], make_blob(1, 3, 3, 2, 2, 3, 2, 9, 4, 6, 200));
  endtask

  task automatic u_shapes();
    csw_ccl_model model;
    string rows[$];
    for (int mode = 0; mode < 2; mode++) begin
      bit connect8 = mode == 1;
      rows  = '{"10001", "10001", "11111"};
      model = text_model(rows, connect8);
      model.run();
      expect_int("U found", model.found_count, 1);
      expect_blob("U", model.found[0], make_blob(9, 0, 4, 0, 2, 18, 12, 62, 22, 24, 9));
      expect_int("U unions of row 2", model.unions[2], 1);
      expect_int("U classes of row 1", model.classes[1], 2);
      expect_int("U peak live", model.peak_live, 2);
      rows  = '{"11111", "10001", "10001"};
      model = text_model(rows, connect8);
      model.run();
      expect_int("arch found", model.found_count, 1);
      expect_blob("arch", model.found[0], make_blob(9, 0, 4, 0, 2, 18, 6, 62, 10, 12, 9));
      expect_int("arch classes of row 2", model.classes[2], 1);
      expect_int("arch emitted after the last row", model.emit_row[0], 3);
    end
  endtask

  task automatic nested_rings();
    csw_ccl_model model;
    csw_ccl_blob_t outer;
    string rows[$];
    rows = '{"1111111", "1000001", "1011101", "1010101", "1011101", "1000001", "1111111"};
    for (int mode = 0; mode < 2; mode++) begin
      bit connect8 = mode == 1;
      model = text_model(rows, connect8);
      model.run();
      expect_int("rings found", model.found_count, 2);
      expect_blob("inner ring", model.found[0], make_blob(8, 2, 4, 2, 4, 24, 24, 78, 78, 72, 8));
      outer = make_blob(24, 0, 6, 0, 6, 72, 72, 362, 362, 216, 24);
      expect_blob("outer ring", model.found[1], outer);
      expect_int("inner ring emitted in walk 5", model.emit_row[0], 5);
      check_against_fill($sformatf("rings%0d", connect8 ? 8 : 4), model);
      check_walk($sformatf("rings%0d", connect8 ? 8 : 4), model);
    end
  endtask

  task automatic diagonal_pairs();
    csw_ccl_model model;
    csw_ccl_blob_t first;
    string rows[$];
    rows  = '{"01", "10"};
    model = text_model(rows, 1);
    model.run();
    expect_int("anti-diagonal 8 found", model.found_count, 1);
    expect_blob("anti-diagonal 8", model.found[0], make_blob(2, 0, 1, 0, 1, 1, 1, 1, 1, 0, 2));
    model = text_model(rows, 0, 1);
    model.run();
    expect_int("anti-diagonal 4 blobs", model.blobs.size(), 2);
    first = make_blob(1, 1, 1, 0, 0, 1, 0, 1, 0, 0, 1);
    expect_blob("anti-diagonal 4 first", model.blobs[0], first);
    expect_int("anti-diagonal 4 on one label overflows", model.label_overflow, 1);
    expect_int("anti-diagonal 4 on one label found", model.found_count, 0);
    expect_int("anti-diagonal 4 overflow row", model.overflow_row, 1);
    rows  = '{"10", "01"};
    model = text_model(rows, 0, 1);
    model.run();
    expect_int("diagonal 4 on one label overflows", model.label_overflow, 0);
    expect_int("diagonal 4 found", model.found_count, 2);
    expect_blob("diagonal 4 first", model.found[0], make_blob(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1));
    model = text_model(rows, 1, 1);
    model.run();
    expect_int("diagonal 8 found", model.found_count, 1);
    expect_blob("diagonal 8", model.found[0], make_blob(2, 0, 1, 0, 1, 1, 1, 1, 1, 1, 2));
  endtask

  task automatic c2_checkerboards();
    int sizes[4] = '{16, 18, 2048, 2050};
    int pools[4] = '{8, 8, 1024, 1024};
    foreach (sizes[k]) begin
      csw_ccl_model model = new();
      string name = $sformatf("C2 2 x %0d on %0d labels", sizes[k], pools[k]);
      model.width  = sizes[k];
      model.height = 2;
      model.labels = pools[k];
      model.set_mask(checkerboard(sizes[k], 2, 0));
      model.run();
      expect_int({name, " overflow"}, model.label_overflow, k % 2 == 1);
      expect_int({name, " found"}, model.found_count, (k % 2 == 1) ? 0 : sizes[k]);
      expect_int({name, " peak live"}, model.peak_live, sizes[k] / 2);
      if (k % 2 == 1) expect_int({name, " overflow row"}, model.overflow_row, 0);
    end
  endtask

  // With pixel (0, 0) background, row 1 starts with an allocation while all 8 labels of row 0
  // are live. A third row does the same after row 1 has refilled the pool.
  task automatic checkerboard_phases();
    csw_ccl_model model = new();
    model.width  = 16;
    model.height = 2;
    model.labels = 8;
    model.set_mask(checkerboard(16, 2, 1));
    model.run();
    expect_int("2 x 16 phase 1 overflow row", model.overflow_row, 1);
    expect_int("2 x 16 phase 1 found", model.found_count, 0);
    model.width  = 2048;
    model.height = 3;
    model.labels = 1024;
    model.set_mask(checkerboard(2048, 3, 0));
    model.run();
    expect_int("3 x 2048 overflow row", model.overflow_row, 2);
    expect_int("3 x 2048 found", model.found_count, 1024);
  endtask

  // Every field at its largest: 4096 x 4096 pixels of value 65535
  task automatic full_roi();
    csw_ccl_model model = new();
    logic [63:0] words[8];
    model.width  = 4096;
    model.height = 4096;
    model.value  = new[4096 * 4096];
    foreach (model.value[i]) model.value[i] = 65535;
    model.lo = 0;
    model.hi = 65535;
    model.run();
    expect_int("full ROI found", model.found_count, 1);
    csw_ccl_model::pack_record(model.found[0], words);
    expect_int("full ROI word 0", words[0], 64'd16777216);
    expect_int("full ROI word 1", words[1], 64'h0FFF_0000_0FFF_0000);
    expect_int("full ROI word 2", words[2], 64'd34351349760);
    expect_int("full ROI word 3", words[3], 64'd34351349760);
    expect_int("full ROI word 4", words[4], 64'd93790635294720);
    expect_int("full ROI word 5", words[5], 64'd93790635294720);
    expect_int("full ROI word 6", words[6], 64'd70334388633600);
    expect_int("full ROI word 7", words[7], 64'd1099494850560);
  endtask

  task automatic capacity_and_filter();
    csw_ccl_model model;
    string rows[$];
    rows = '{"1011011101111"};
    for (int min_area = 0; min_area <= 5; min_area++) begin
      for (int capacity = 0; capacity <= 5; capacity++) begin
        string name = $sformatf("min area %0d capacity %0d", min_area, capacity);
        int kept = (min_area <= 1) ? 4 : 5 - min_area;
        model = text_model(rows, 0);
        model.min_area = min_area;
        model.capacity = capacity;
        model.run();
        expect_int({name, " found"}, model.found_count, 4);
        expect_int({name, " filtered"}, model.filtered_count, 4 - kept);
        expect_int({name, " written"}, model.written_count, (kept < capacity) ? kept : capacity);
        expect_int({name, " capacity flag"}, model.capacity_flag, kept > capacity);
        foreach (model.written[k]) begin
          expect_int($sformatf("%s record %0d area", name, k), model.written[k].area,
                     4 - kept + k + 1);
        end
      end
    end
  endtask

  // Rows 11000011, 00110000 and 00000000 in 4-connectivity: A (row 0, columns 0-1) and
  // B (row 0, 6-7) complete in walk 1, C (row 1, 2-3) in walk 2.
  task automatic read_errors();
    string rows[$] = '{"11000011", "00110000", "00000000"};
    int pixels[6] = '{12, 13, 15, 16, 23, 24};
    int expected[6] = '{0, 1, 1, 2, 2, 3};
    csw_ccl_model model;
    foreach (pixels[k]) begin
      string name = $sformatf("read error after %0d pixels", pixels[k]);
      model = text_model(rows, 0);
      model.set_read_error(pixels[k]);
      model.run();
      expect_int({name, " found"}, model.found_count, expected[k]);
      expect_int({name, " label overflow"}, model.label_overflow, 0);
    end
    expect_int("read error blob order", model.found[1].xmin, 6);
    for (int labels = 1; labels <= 2; labels++) begin
      for (int received = 6; received <= 9; received++) begin
        string name = $sformatf("read error after %0d pixels on %0d labels", received, labels);
        model = text_model(rows, 0, labels);
        model.set_read_error(received);
        model.run();
        expect_int({name, " found"}, model.found_count, 0);
        expect_int({name, " label overflow"}, model.label_overflow, labels == 1 && received >= 8);
      end
    end
    // Row 1101000 on one label overflows at the run ending in column 3, known at pixel 4
    rows = '{"1101000", "0000000"};
    for (int received = 3; received <= 6; received++) begin
      string name = $sformatf("overflow in column 3, read error after %0d pixels", received);
      model = text_model(rows, 0, 1);
      model.set_read_error(received);
      model.run();
      expect_int({name, " overflow row"}, model.overflow_row, 0);
      expect_int({name, " label overflow"}, model.label_overflow, received >= 5);
      expect_int({name, " found"}, model.found_count, 0);
    end
  endtask

  task automatic c1_mask_case();
    csw_ccl_model model;
    for (int mode = 0; mode < 2; mode++) begin
      bit connect8 = mode == 1;
      string name = $sformatf("C1 mask %0d-connectivity", connect8 ? 8 : 4);
      model = new();
      model.width = 13;
      model.height = 4;
      model.connect8 = connect8;
      model.set_mask(c1_mask());
      model.run();
      check_against_fill(name, model);
      check_walk(name, model);
      if (connect8) begin
        expect_int({name, " found"}, model.found_count, 1);
        expect_int({name, " area"}, model.found[0].area, 30);
      end
      foreach (model.found[k]) begin
        string record = csw_ccl_model::blob_to_string(model.found[k]);
        $display("CSW_MEASURE %s record %0d %s", name, k, record);
      end
    end
  endtask

  task automatic packing();
    logic [63:0] words[8];
    csw_ccl_blob_t blob = make_blob(
        25'h1ABCDEF,
        12'hFFF,
        12'h123,
        12'h456,
        12'hABC,
        36'hF_1234_5678,
        36'h9_8765_4321,
        48'hFFFF_0000_1111,
        48'h1234_5678_9ABC,
        48'h8000_0000_0001,
        40'hFF_EEDD_CCBB
    );
    csw_ccl_model::pack_record(blob, words);
    expect_int("word 0", words[0], 64'h0000_0000_01AB_CDEF);
    expect_int("word 1", words[1], 64'h0ABC_0456_0123_0FFF);
    expect_int("word 2", words[2], 64'h0000_000F_1234_5678);
    expect_int("word 3", words[3], 64'h0000_0009_8765_4321);
    expect_int("word 4", words[4], 64'h0000_FFFF_0000_1111);
    expect_int("word 5", words[5], 64'h0000_1234_5678_9ABC);
    expect_int("word 6", words[6], 64'h0000_8000_0000_0001);
    expect_int("word 7", words[7], 64'h0000_00FF_EEDD_CCBB);
  endtask

  // RANDOM MASKS
  task automatic random_masks();
    for (int k = 0; k < RANDOM_MASKS; k++) begin
      csw_ccl_model model = new();
      model.width = 1 + $urandom_range(0, 23);
      model.height = 1 + $urandom_range(0, 15);
      model.connect8 = k % 2 == 1;
      model.value = random_values(model.width, model.height, $urandom);
      model.lo = $urandom_range(0, 255);
      model.hi = model.lo + $urandom_range(0, 255 - model.lo);
      model.run();
      check_against_fill($sformatf("random mask %0d (%0dx%0d)", k, model.width, model.height),
                         model);
      #1;
    end
  endtask

  task automatic walk_masks();
    for (int k = 0; k < WALK_MASKS; k++) begin
      csw_ccl_model model = new();
      int density = 20 + $urandom_range(0, 60);
      model.width = 1 + $urandom_range(0, 13);
      model.height = 1 + $urandom_range(0, 9);
      model.connect8 = k % 2 == 1;
      model.labels = 1 + $urandom_range(0, 7);
      model.set_mask(random(model.width, model.height, density, $urandom));
      if (k % 4 >= 2) model.set_read_error($urandom_range(0, model.width * model.height));
      model.run();
      check_walk($sformatf(
                 "walk mask %0d (%0dx%0d, %0d labels)", k, model.width, model.height, model.labels),
                 model);
      #1;
    end
  endtask

  // MASK LIBRARY
  function automatic csw_ccl_model mask_model(csw_ccl_mask_t mask, int width, int height,
                                              bit connect8);
    csw_ccl_model model = new();
    model.width = width;
    model.height = height;
    model.connect8 = connect8;
    model.set_mask(mask);
    model.run();
    return model;
  endfunction

  task automatic mask_library();
    csw_ccl_model model;
    for (int mode = 0; mode < 2; mode++) begin
      bit connect8 = mode == 1;
      string suffix = connect8 ? " 8" : " 4";
      model = mask_model(rings(40, 10), 40, 40, connect8);
      expect_int({"rings 40 x 10", suffix}, model.found_count, 10);
      check_against_fill({"rings 40 x 10", suffix}, model);
      model = mask_model(spiral(33), 33, 33, connect8);
      expect_int({"spiral 33", suffix}, model.found_count, 1);
      check_against_fill({"spiral 33", suffix}, model);
      model = mask_model(comb(50, 12, 9, 2, 3), 50, 12, connect8);
      expect_int({"comb", suffix}, model.found_count, 1);
      expect_int({"comb unions of the last row", suffix}, model.unions[11], 8);
      check_against_fill({"comb", suffix}, model);
      model = mask_model(stripes(30, 20, 4, 1), 30, 20, connect8);
      expect_int({"vertical stripes", suffix}, model.found_count, 8);
      check_against_fill({"vertical stripes", suffix}, model);
      model = mask_model(stripes(30, 20, 5, 0), 30, 20, connect8);
      expect_int({"horizontal stripes", suffix}, model.found_count, 4);
      check_against_fill({"horizontal stripes", suffix}, model);
      model = mask_model(u_shape(20, 15, 3), 20, 15, connect8);
      expect_int({"U mask", suffix}, model.found_count, 1);
      expect_int({"U mask area", suffix}, model.found[0].area, 3 * 15 * 2 + 3 * 14);
      check_against_fill({"U mask", suffix}, model);
      model = mask_model(checkerboard(9, 7, 1), 9, 7, connect8);
      expect_int({"checkerboard", suffix}, model.found_count, connect8 ? 1 : 31);
      check_against_fill({"checkerboard", suffix}, model);
      model = mask_model(random(64, 48, 45, 7), 64, 48, connect8);
      check_against_fill({"random 64 x 48", suffix}, model);
      model = new();
      model.width = 256;
      model.height = 192;
      model.connect8 = connect8;
      model.value = typical(256, 192, 30, 11);
      model.lo = 128;
      model.hi = 255;
      model.run();
      check_against_fill({"typical 256 x 192", suffix}, model);
      $display("CSW_MEASURE typical 256 x 192 30 ellipses connect%0d found %0d peak_live %0d",
               connect8 ? 8 : 4, model.found_count, model.peak_live);
      #1;
    end
  endtask

  // No ROI up to 682 pixels wide can overflow the shipped pool
  task automatic narrow_rois();
    csw_ccl_mask_t masks[$];
    masks.push_back(checkerboard(682, 12, 0));
    masks.push_back(checkerboard(682, 12, 1));
    masks.push_back(stripes(682, 12, 2, 1));
    masks.push_back(random(682, 12, 50, 3));
    masks.push_back(random(682, 12, 30, 4));
    foreach (masks[k]) begin
      for (int mode = 0; mode < 2; mode++) begin
        bit connect8 = mode == 1;
        csw_ccl_model model = mask_model(masks[k], 682, 12, connect8);
        expect_int($sformatf("682 wide mask %0d connect8 %0d overflow", k, connect8),
                   model.label_overflow, 0);
      end
    end
  endtask

  task automatic typical_measure();
    csw_ccl_model model = new();
    int unsigned  max_runs = 0;
    model.width = 1024;
    model.height = 1024;
    model.connect8 = 1;
    model.value = typical(1024, 1024, 200, 1);
    model.lo = 128;
    model.hi = 255;
    model.run();
    foreach (model.runs[y]) if (model.runs[y] > max_runs) max_runs = model.runs[y];
    $display("CSW_MEASURE typical 1024 x 1024 200 ellipses found %0d peak_live %0d max_runs %0d",
             model.found_count, model.peak_live, max_runs);
    expect_int("typical 1024 x 1024 overflow", model.label_overflow, 0);
  endtask

  initial begin
    single_pixel();
    u_shapes();
    nested_rings();
    diagonal_pairs();
    c2_checkerboards();
    checkerboard_phases();
    full_roi();
    capacity_and_filter();
    read_errors();
    c1_mask_case();
    packing();
    #1;
    mask_library();
    typical_measure();
    narrow_rois();
    #1;
    random_masks();
    walk_masks();
    $display("CSW_MEASURE ccl-model-selftest checks %0d errors %0d", checks, errors);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

  initial begin
    #(WATCHDOG_NS);
    fail("watchdog: self-test did not finish");
    $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
