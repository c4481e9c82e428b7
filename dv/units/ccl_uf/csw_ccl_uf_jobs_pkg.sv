// Jobs of the union-find testbench: masks, their run streams and failure dumps.
package csw_ccl_uf_jobs_pkg;
  import csw_ccl_model_pkg::*;

  // TESTS
  localparam int TEST_SMOKE = 0;
  localparam int TEST_EXHAUSTIVE = 1;
  localparam int TEST_RANDOM = 2;
  localparam int TEST_DIRECTED = 3;
  localparam int TEST_C1 = 4;
  localparam int TEST_C2 = 5;
  localparam int TEST_READ_ERROR = 6;
  localparam int TEST_ROW_BOUND_C4 = 7;
  localparam int TEST_ROW_BOUND_C8 = 8;
  localparam int TEST_ROW_BOUND_COMB = 9;
  localparam int TEST_EXHAUSTIVE_C8 = 10;
  localparam int TEST_RESET = 11;
  localparam int TEST_STALL = 12;
  localparam int TEST_ROW_BOUND_RANDOM = 13;
  localparam int TEST_DEEP = 14;
  localparam int TEST_LONG_STALL = 15;
  localparam int TEST_CUT_EVERY = 16;
  localparam int TEST_OVERFLOW_EVERY = 17;
  localparam int TEST_BACK_TO_BACK = 18;
  localparam int TEST_LABEL_WAIT = 19;
  localparam int TEST_STACK_REFILL = 20;
  localparam int TEST_HOLD_FULL = 21;

  // RUN STREAM ENTRY
  typedef struct {
    bit [1:0] kind;
    bit read_error;
    int row;
    int start;
    int stop;
    longint unsigned area;
    longint unsigned sum_x;
    longint unsigned sum_x2;
    longint unsigned sum_value;
  } uf_run_t;

  class uf_job;
    string name;
    int width;
    int height;
    bit connect8;
    bit fg[];
    csw_ccl_model model;
    int epoch;  // reset count when it was submitted

    // Filled while the job runs
    csw_ccl_blob_t seen[$];
    int errors;
    longint first_offer_cycle;
    longint last_row_end_cycle;
    bit measure_rows;
    longint worst_slack;
    int worst_row;

    // Foreground pixels take values in a random window, background values outside it.
    function new(string name, int width, int height, bit connect8, const ref bit fg[]);
      int unsigned lo;
      int unsigned hi;
      this.name = name;
      this.width = width;
      this.height = height;
      this.connect8 = connect8;
      this.fg = fg;
      model = new();
      model.width = width;
      model.height = height;
      model.connect8 = connect8;
      lo = $urandom_range(65535, 1);
      hi = $urandom_range(65535, lo);
      model.lo = lo;
      model.hi = hi;
      model.value = new[width * height];
      foreach (fg[i]) model.value[i] = fg[i] ? $urandom_range(hi, lo) : $urandom_range(lo - 1, 0);
    endfunction

    // Every foreground pixel takes VALUE, the top of the window.
    function void set_foreground_value(int unsigned value);
      model.hi = value;
      if (model.lo > value) model.lo = value;
      foreach (fg[i]) if (fg[i]) model.value[i] = value;
    endfunction

    // The job stops after the first PIXELS pixels in raster order.
    function void cut(longint unsigned pixels);
      model.set_read_error(pixels);
      name = $sformatf("%s_cut%0d", name, pixels);
    endfunction

    function bit received(int row, int stop);
      if (!model.read_error) return 1'b1;
      if (stop == width - 1) return model.received[row] >= width;
      return stop + 2 <= model.received[row];
    endfunction
  endclass

  function automatic void build_stream(uf_job job, ref uf_run_t entries[$]);
    uf_run_t entry;
    entries.delete();
    for (int y = 0; y < job.height; y++) begin
      int x;
      bit row_complete;
      row_complete = !job.model.read_error || job.model.received[y] >= job.width;
      x = 0;
      while (x < job.width) begin
        if (!job.fg[y*job.width+x]) begin
          x++;
          continue;
        end
        entry = '{kind: `CSW_CCL_RUN_RUN, row: y, start: x, default: 0};
        while (x < job.width && job.fg[y*job.width+x]) begin
          entry.area += 1;
          entry.sum_x += x;
          entry.sum_x2 += longint'(x) * x;
          entry.sum_value += job.model.value[y*job.width+x];
          x++;
        end
        entry.stop = x - 1;
        if (!job.received(y, entry.stop)) break;
        entries.push_back(entry);
      end
      if (!row_complete) break;
      entry = '{kind: `CSW_CCL_RUN_ROW_END, row: y, default: 0};
      entries.push_back(entry);
    end
    entry = '{kind: `CSW_CCL_RUN_MARKER, read_error: job.model.read_error, default: 0};
    entries.push_back(entry);
  endfunction

  // Field by field, naming the first field that differs
  function automatic string blob_difference(csw_ccl_blob_t seen, csw_ccl_blob_t expected);
    if (seen.area != expected.area) return "area";
    if (seen.xmin != expected.xmin) return "xmin";
    if (seen.xmax != expected.xmax) return "xmax";
    if (seen.ymin != expected.ymin) return "ymin";
    if (seen.ymax != expected.ymax) return "ymax";
    if (seen.sum_x != expected.sum_x) return "sum_x";
    if (seen.sum_y != expected.sum_y) return "sum_y";
    if (seen.sum_x2 != expected.sum_x2) return "sum_x2";
    if (seen.sum_y2 != expected.sum_y2) return "sum_y2";
    if (seen.sum_xy != expected.sum_xy) return "sum_xy";
    if (seen.sum_value != expected.sum_value) return "sum_value";
    return "";
  endfunction

  // Deepest stack of open classes in the walk of row y + 1, for each row y. The classes
  // of a row come from a union-find over the runs of the rows up to it.
  function automatic void stack_depths(uf_job job, ref int depth[]);
    int parent[$];
    int row_first[$];
    int run_start[$];
    int run_stop[$];
    int first_index[int];
    int last_index[int];
    depth = new[job.height];
    for (int y = 0; y < job.height; y++) begin
      int x;
      int a;
      int b;
      int previous_first;
      int open;
      row_first.push_back(run_start.size());
      x = 0;
      while (x < job.width) begin
        if (job.fg[y*job.width+x]) begin
          run_start.push_back(x);
          while (x < job.width && job.fg[y*job.width+x]) x++;
          run_stop.push_back(x - 1);
          parent.push_back(parent.size());
        end else begin
          x++;
        end
      end

      // Two-pointer pass over the touching pairs of rows y - 1 and y
      previous_first = (y == 0) ? row_first[0] : row_first[y-1];
      a = row_first[y];
      b = previous_first;
      while (y > 0 && a < run_start.size() && b < row_first[y]) begin
        int reach;
        reach = job.connect8 ? 1 : 0;
        if (run_start[b] <= run_stop[a] + reach && run_start[a] <= run_stop[b] + reach)
          unite(parent, a, b);
        if (run_stop[a] < run_stop[b]) a++;
        else if (run_stop[b] < run_stop[a]) b++;
        else begin
          a++;
          b++;
        end
      end

      // Classes open across each position of the row
      first_index.delete();
      last_index.delete();
      for (int i = row_first[y]; i < run_start.size(); i++) begin
        int root;
        root = find(parent, i);
        if (!first_index.exists(root)) first_index[root] = i;
        last_index[root] = i;
      end
      open = 0;
      depth[y] = 0;
      for (int i = row_first[y]; i < run_start.size(); i++) begin
        int root;
        root = find(parent, i);
        if (first_index[root] == i && last_index[root] != i) open++;
        if (open > depth[y]) depth[y] = open;
        if (last_index[root] == i && first_index[root] != i) open--;
      end
    end
  endfunction

  function automatic int find(ref int parent[$], input int node);
    while (parent[node] != node) begin
      parent[node] = parent[parent[node]];
      node = parent[node];
    end
    return node;
  endfunction

  function automatic void unite(ref int parent[$], input int first, input int second);
    int first_root;
    int second_root;
    first_root = find(parent, first);
    second_root = find(parent, second);
    if (first_root < second_root) parent[second_root] = first_root;
    else if (second_root < first_root) parent[first_root] = second_root;
  endfunction

  // FAILURE DUMP
  // The mask, the job's settings and both record lists, into DIR/NAME_JOB.txt when a
  // folder is given, and into the log for small masks.
  function automatic void write_case(uf_job job, string dir, string test_name);
    int file;
    string path;
    string line;
    if (job.width * job.height <= 1024) dump_case(job, 1);
    if (dir == "") return;
    path = $sformatf("%s/%s_%s.txt", dir, test_name, job.name);
    file = $fopen(path, "w");
    if (file == 0) begin
      $display("CSW_ERROR cannot write %s", path);
      return;
    end
    $fdisplay(file, "job %s: width %0d height %0d connect8 %0d labels %0d read_error %0d",
              job.name, job.width, job.height, job.connect8, job.model.labels,
              job.model.read_error);
    if (job.model.read_error) begin
      line = "received pixels per row:";
      foreach (job.model.received[y]) line = $sformatf("%s %0d", line, job.model.received[y]);
      $fdisplay(file, "%s", line);
    end
    $fdisplay(file, "mask rows (value window %0d..%0d):", job.model.lo, job.model.hi);
    for (int y = 0; y < job.height; y++) begin
      line = "";
      for (int x = 0; x < job.width; x++) line = {line, job.fg[y*job.width+x] ? "1" : "0"};
      $fdisplay(file, "%s", line);
    end
    $fdisplay(file, "expected: %0d records, label_overflow %0d", job.model.found.size(),
              job.model.label_overflow);
    foreach (job.model.found[i])
      $fdisplay(file, "  %0d %s", i, csw_ccl_model::blob_to_string(job.model.found[i]));
    $fdisplay(file, "seen: %0d records", job.seen.size());
    foreach (job.seen[i])
      $fdisplay(file, "  %0d %s", i, csw_ccl_model::blob_to_string(job.seen[i]));
    $fclose(file);
    $display("CSW_INFO case written to %s", path);
  endfunction

  function automatic void dump_case(uf_job job, bit with_records);
    string line;
    $display("CSW_CASE %s width %0d height %0d connect8 %0d labels %0d", job.name, job.width,
             job.height, job.connect8, job.model.labels);
    for (int y = 0; y < job.height; y++) begin
      line = "";
      for (int x = 0; x < job.width; x++) line = {line, job.fg[y*job.width+x] ? "1" : "0"};
      $display("CSW_CASE   %s", line);
    end
    if (!with_records) return;
    foreach (job.model.found[i])
      $display("CSW_CASE expected %0d %s", i, csw_ccl_model::blob_to_string(job.model.found[i]));
    foreach (job.seen[i])
      $display("CSW_CASE seen %0d %s", i, csw_ccl_model::blob_to_string(job.seen[i]));
  endfunction

endpackage
