// Transaction-level reference model of the CCL block's records, counts and flags.
`timescale 1ns / 1ps
package csw_ccl_model_pkg;

  // RECORD FIELD WIDTHS
  localparam int AREA_BITS = 25;
  localparam int COORD_BITS = 12;
  localparam int SUM_X_BITS = 36;
  localparam int SUM_X2_BITS = 48;
  localparam int SUM_XY_BITS = 48;
  localparam int SUM_VALUE_BITS = 40;

  typedef struct {
    longint unsigned area,  xmin,  xmax,   ymin,   ymax;
    longint unsigned sum_x, sum_y, sum_x2, sum_y2, sum_xy, sum_value;
  } csw_ccl_blob_t;

  class csw_ccl_model;
    // JOB INPUTS
    int width, height;
    bit connect8;
    int labels = 1024;
    longint unsigned min_area;
    longint unsigned capacity = 64'hFFFF_FFFF;
    int unsigned value[];  // index y * width + x
    int unsigned lo, hi;
    bit read_error;
    int received[];  // pixels received at the start of each row

    // RESULTS OF RUN
    csw_ccl_blob_t found[$];
    csw_ccl_blob_t written[$];
    int unsigned found_count, written_count, filtered_count;
    bit label_overflow, capacity_flag;
    int unsigned runs[];  // R(y), y = 0 .. height - 1
    int unsigned unions[];  // U(y), y = 0 .. height
    int unsigned peak_live;  // labels live just after the busiest allocation, on an unbounded pool

    // Further results, all of the error-free job on an unbounded pool
    csw_ccl_blob_t blobs[$];  // every blob, in emission order
    int unsigned classes[];  // C(y), y = 0 .. height
    int unsigned allocations[];  // allocating steps of walk y, y = 0 .. height
    int unsigned completions[];  // completing steps of walk y, y = 0 .. height
    int unsigned steps[];  // steps of walk y, y = 0 .. height
    int emit_row[$];  // walk that emits blobs[k]
    int emit_column[$];  // column of the rightmost pixel of blobs[k] in its last row
    int overflow_row;  // walk of the overflowing step on this pool, -1 for none
    int overflow_column;  // last column of the run allocated at that step
    int unsigned overflow_found;  // blobs completed before that step

    // RUNS OF THE WHOLE MASK
    protected int run_first[];  // first run of row y, run_first[height] is the total
    protected int run_start[];
    protected int run_end[];
    protected longint unsigned run_value[];
    protected int parent[];

    function new();
      overflow_row = -1;
    endfunction

    function void set_mask(bit fg[]);
      value = new[fg.size()];
      foreach (fg[i]) value[i] = {31'd0, fg[i]};
      lo = 1;
      hi = 1;
    endfunction

    // Read error after the first PIXELS pixels of the ROI in raster order
    function void set_read_error(longint unsigned pixels);
      read_error = 1;
      received   = new[height];
      for (int y = 0; y < height; y++) begin
        longint unsigned row_first = longint'(y) * width;
        if (pixels >= row_first + longint'(width)) received[y] = width;
        else if (pixels > row_first) received[y] = int'(pixels - row_first);
        else received[y] = 0;
      end
    endfunction

    // UNION-FIND
    protected function int find(int node);
      int root = node;
      while (parent[root] != root) begin
        parent[root] = parent[parent[root]];
        root = parent[root];
      end
      return root;
    endfunction

    protected function void merge(int first, int second);
      int first_root = find(first);
      int second_root = find(second);
      if (first_root < second_root) parent[second_root] = first_root;
      else if (second_root < first_root) parent[first_root] = second_root;
    endfunction

    protected function bit run_received(int y, int index);
      if (run_end[index] == width - 1) return received[y] >= width;
      return run_end[index] + 2 <= received[y];
    endfunction

    function void run();
      int total;
      int reach;
      int live;
      int emitted;
      int touch_mark[];
      int seen_mark[];
      int class_mark[];
      int blob_of[];
      int row_class[];
      bit row_touched[];
      bit row_rightmost[];
      int emit_run[$];

      found.delete();
      written.delete();
      blobs.delete();
      emit_row.delete();
      emit_column.delete();
      found_count = 0;
      written_count = 0;
      filtered_count = 0;
      label_overflow = 0;
      capacity_flag = 0;
      peak_live = 0;
      overflow_row = -1;
      overflow_column = -1;
      overflow_found = 0;
      runs = new[height];
      unions = new[height + 1];
      classes = new[height + 1];
      allocations = new[height + 1];
      completions = new[height + 1];
      steps = new[height + 1];
      if (width < 1 || height < 1 || value.size() != width * height) begin
        $error("csw_ccl_model: %0d values for a %0d x %0d ROI", value.size(), width, height);
        return;
      end
      if (read_error && received.size() != height) begin
        $error("csw_ccl_model: %0d received counts for %0d rows", received.size(), height);
        return;
      end
      reach = connect8 ? 1 : 0;

      // COUNT RUNS
      total = 0;
      for (int y = 0; y < height; y++) begin
        bit previous = 0;
        for (int x = 0; x < width; x++) begin
          int unsigned pixel = value[y*width+x];
          bit foreground = pixel >= lo && pixel <= hi;
          if (foreground && !previous) total++;
          previous = foreground;
        end
      end

      // EXTRACT RUNS
      run_first = new[height + 1];
      run_start = new[total];
      run_end = new[total];
      run_value = new[total];
      parent = new[total];
      total = 0;
      for (int y = 0; y < height; y++) begin
        bit previous = 0;
        run_first[y] = total;
        for (int x = 0; x < width; x++) begin
          int unsigned pixel = value[y*width+x];
          bit foreground = pixel >= lo && pixel <= hi;
          if (foreground) begin
            if (!previous) begin
              run_start[total] = x;
              run_value[total] = 0;
              parent[total] = total;
              total++;
            end
            run_end[total-1] = x;
            run_value[total-1] += longint'(pixel);
          end
          previous = foreground;
        end
        runs[y] = total - run_first[y];
      end
      run_first[height] = total;

      // WALK EVERY ROW
      touch_mark = new[total];
      seen_mark = new[total];
      class_mark = new[total];
      live = 0;
      for (int y = 0; y <= height; y++) begin
        int a_first = (y < height) ? run_first[y] : total;
        int a_last = (y < height) ? run_first[y+1] : total;
        int b_first = (y > 0) ? run_first[y-1] : 0;
        int b_last = (y > 0) ? run_first[y] : 0;
        int stamp = y + 1;
        int next_b = b_first;
        int a;
        int b;
        int step_count;

        // Prefix classes of row y - 1, before the unions of row y
        row_class = new[b_last - b_first];
        for (int k = b_first; k < b_last; k++) row_class[k-b_first] = find(k);
        row_touched   = new[a_last - a_first];
        row_rightmost = new[b_last - b_first];

        // Touching pairs, then unions
        for (int i = a_first; i < a_last; i++) begin
          while (next_b < b_last && run_end[next_b] + reach < run_start[i]) next_b++;
          for (int k = next_b; k < b_last && run_start[k] <= run_end[i] + reach; k++) begin
            row_touched[i-a_first] = 1;
            touch_mark[row_class[k-b_first]] = stamp;
            merge(i, k);
          end
        end

        // Rightmost run of each class of row y - 1
        for (int k = b_last - 1; k >= b_first; k--) begin
          if (seen_mark[row_class[k-b_first]] != stamp) begin
            seen_mark[row_class[k-b_first]] = stamp;
            row_rightmost[k-b_first] = 1;
          end
        end

        // Steps of the walk
        a = a_first;
        b = b_first;
        step_count = 0;
        while (a < a_last || b < b_last) begin
          bit take_a = (b >= b_last) || (a < a_last && run_end[a] <= run_end[b]);
          bit take_b = (a >= a_last) || (b < b_last && run_end[b] <= run_end[a]);
          if (take_a && !take_b && !row_touched[a-a_first]) begin
            if (live >= labels && overflow_row < 0) begin
              overflow_row = y;
              overflow_column = run_end[a];
              overflow_found = emit_run.size();
            end
            live++;
            if (live > peak_live) peak_live = live;
            allocations[y]++;
          end
          if (take_b && !take_a && row_rightmost[b-b_first] &&
              touch_mark[row_class[b-b_first]] != stamp) begin
            emit_run.push_back(b);
            emit_row.push_back(y);
            emit_column.push_back(run_end[b]);
            live--;
            completions[y]++;
          end
          if (take_a) a++;
          if (take_b) b++;
          step_count++;
        end
        steps[y] = step_count;

        // Classes and losing labels of row y
        for (int i = a_first; i < a_last; i++) begin
          int root = find(i);
          if (class_mark[root] != stamp) begin
            class_mark[root] = stamp;
            classes[y]++;
          end
        end
        unions[y] = ((y > 0) ? classes[y-1] : 0) - completions[y] - classes[y] + allocations[y];
        live = classes[y] + unions[y];
      end

      // BLOB STATISTICS
      blob_of = new[total];
      foreach (emit_run[k]) begin
        csw_ccl_blob_t blob;
        blob_of[find(emit_run[k])] = k;
        blob.area = 0;
        blob.xmin = '1;
        blob.xmax = 0;
        blob.ymin = '1;
        blob.ymax = 0;
        blob.sum_x = 0;
        blob.sum_y = 0;
        blob.sum_x2 = 0;
        blob.sum_y2 = 0;
        blob.sum_xy = 0;
        blob.sum_value = 0;
        blobs.push_back(blob);
      end
      for (int y = 0; y < height; y++) begin
        for (int r = run_first[y]; r < run_first[y+1]; r++) begin
          int k = blob_of[find(r)];
          longint unsigned first = longint'(run_start[r]);
          longint unsigned last = longint'(run_end[r]);
          longint unsigned length = last - first + 1;
          longint unsigned row = longint'(y);
          longint unsigned sum_x = (first + last) * length / 2;
          longint unsigned sum_x2 = (last * (last + 1) * (2 * last + 1) -
                                     first * (first - 1) * (2 * first - 1)) / 6;
          blobs[k].area += length;
          if (first < blobs[k].xmin) blobs[k].xmin = first;
          if (last > blobs[k].xmax) blobs[k].xmax = last;
          if (row < blobs[k].ymin) blobs[k].ymin = row;
          if (row > blobs[k].ymax) blobs[k].ymax = row;
          blobs[k].sum_x += sum_x;
          blobs[k].sum_y += row * length;
          blobs[k].sum_x2 += sum_x2;
          blobs[k].sum_y2 += row * row * length;
          blobs[k].sum_xy += row * sum_x;
          blobs[k].sum_value += run_value[r];
        end
      end

      // EMITTED BLOBS
      emitted = blobs.size();
      if (overflow_row >= 0) emitted = overflow_found;
      if (read_error) begin
        int received_end[];
        received_end = new[height];
        for (int y = 0; y < height; y++) begin
          received_end[y] = -1;
          for (int r = run_first[y]; r < run_first[y+1]; r++) begin
            if (run_received(y, r)) received_end[y] = run_end[r];
          end
        end
        for (int k = 0; k < emitted; k++) begin
          int y = emit_row[k];
          if (y >= height || (received[y] < width && received_end[y] <= emit_column[k])) begin
            emitted = k;
            break;
          end
        end
      end
      label_overflow = overflow_row >= 0;
      if (read_error && overflow_row >= 0) begin
        if (overflow_row >= height) label_overflow = 0;
        else if (overflow_column == width - 1) label_overflow = received[overflow_row] >= width;
        else label_overflow = overflow_column + 2 <= received[overflow_row];
      end

      // FILTER AND CAPACITY
      for (int k = 0; k < emitted; k++) begin
        found.push_back(blobs[k]);
        if (blobs[k].area < min_area) filtered_count++;
        else if (longint'(written.size()) < capacity) written.push_back(blobs[k]);
        else capacity_flag = 1;
      end
      found_count   = found.size();
      written_count = written.size();
    endfunction

    // 64-byte record as 8 little-endian 64-bit words, word 0 first
    static function void pack_record(input csw_ccl_blob_t blob, output logic [63:0] words[8]);
      words[0] = blob.area & ((64'd1 << AREA_BITS) - 1);
      words[1] = (blob.xmin & ((64'd1 << COORD_BITS) - 1)) |
          ((blob.xmax & ((64'd1 << COORD_BITS) - 1)) << 16) |
          ((blob.ymin & ((64'd1 << COORD_BITS) - 1)) << 32) |
          ((blob.ymax & ((64'd1 << COORD_BITS) - 1)) << 48);
      words[2] = blob.sum_x & ((64'd1 << SUM_X_BITS) - 1);
      words[3] = blob.sum_y & ((64'd1 << SUM_X_BITS) - 1);
      words[4] = blob.sum_x2 & ((64'd1 << SUM_X2_BITS) - 1);
      words[5] = blob.sum_y2 & ((64'd1 << SUM_X2_BITS) - 1);
      words[6] = blob.sum_xy & ((64'd1 << SUM_XY_BITS) - 1);
      words[7] = blob.sum_value & ((64'd1 << SUM_VALUE_BITS) - 1);
    endfunction

    static function string blob_to_string(csw_ccl_blob_t blob);
      return $sformatf(
          "area %0d x %0d..%0d y %0d..%0d sum x %0d y %0d x2 %0d y2 %0d xy %0d value %0d",
          blob.area,
          blob.xmin,
          blob.xmax,
          blob.ymin,
          blob.ymax,
          blob.sum_x,
          blob.sum_y,
          blob.sum_x2,
          blob.sum_y2,
          blob.sum_xy,
          blob.sum_value
      );
    endfunction

    static function bit blob_equal(csw_ccl_blob_t first, csw_ccl_blob_t second);
      return first.area == second.area && first.xmin == second.xmin &&
          first.xmax == second.xmax && first.ymin == second.ymin && first.ymax == second.ymax &&
          first.sum_x == second.sum_x && first.sum_y == second.sum_y &&
          first.sum_x2 == second.sum_x2 && first.sum_y2 == second.sum_y2 &&
          first.sum_xy == second.sum_xy && first.sum_value == second.sum_value;
    endfunction
  endclass

endpackage
