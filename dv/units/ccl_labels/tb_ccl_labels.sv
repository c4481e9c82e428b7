`timescale 1ns / 1ps

module tb;
  parameter int MAX_WIDTH = 32;
  parameter int LABELS = 16;
  parameter int MODE = 0;  // 0 basic, 1 replay order, 2 free then allocate, 3 exhaustion,
                           // 4 random, 5 resets in mid-traffic, 6 rebuild discards
  parameter int ROWS = 200;  // rows of random traffic
  parameter int WATCHDOG_CYCLES = 400000;

  localparam int LABEL_WIDTH = $clog2(LABELS);
  localparam int RUN_INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam int FILL_LIMIT = LABELS + 32;
  localparam int STALL_LIMIT = 8;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  wire alloc_valid;
  wire [LABEL_WIDTH-1:0] alloc_label;
  wire alloc_exhausted;
  logic alloc_take = 1'b0;
  logic free_valid = 1'b0;
  logic [LABEL_WIDTH-1:0] free_label = '0;
  logic parent_rd_en = 1'b0;
  logic [LABEL_WIDTH-1:0] parent_rd_label = '0;
  wire [LABEL_WIDTH-1:0] parent_rd_root;
  logic lastrun_rd_en = 1'b0;
  logic lastrun_rd_parity = 1'b0;
  logic [LABEL_WIDTH-1:0] lastrun_rd_label = '0;
  wire [RUN_INDEX_WIDTH-1:0] lastrun_rd_index;
  logic lastrun_wr_en = 1'b0;
  logic lastrun_wr_parity = 1'b0;
  logic [LABEL_WIDTH-1:0] lastrun_wr_label = '0;
  logic [RUN_INDEX_WIDTH-1:0] lastrun_wr_index = '0;
  logic merge_valid = 1'b0;
  logic merge_parity = 1'b0;
  logic [LABEL_WIDTH-1:0] merge_loser = '0;
  logic [LABEL_WIDTH-1:0] merge_winner = '0;
  logic row_end_valid = 1'b0;
  logic row_end_parity = 1'b0;
  wire row_end_ready;
  logic rebuild_valid = 1'b0;
  wire rebuild_ready;
  wire tables_ready;
  wire init_done;

  csw_ccl_labels #(
      .MAX_WIDTH(MAX_WIDTH),
      .LABELS(LABELS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take),
      .free_valid(free_valid),
      .free_label(free_label),
      .parent_rd_en(parent_rd_en),
      .parent_rd_label(parent_rd_label),
      .parent_rd_root(parent_rd_root),
      .lastrun_rd_en(lastrun_rd_en),
      .lastrun_rd_parity(lastrun_rd_parity),
      .lastrun_rd_label(lastrun_rd_label),
      .lastrun_rd_index(lastrun_rd_index),
      .lastrun_wr_en(lastrun_wr_en),
      .lastrun_wr_parity(lastrun_wr_parity),
      .lastrun_wr_label(lastrun_wr_label),
      .lastrun_wr_index(lastrun_wr_index),
      .merge_valid(merge_valid),
      .merge_parity(merge_parity),
      .merge_loser(merge_loser),
      .merge_winner(merge_winner),
      .row_end_valid(row_end_valid),
      .row_end_parity(row_end_parity),
      .row_end_ready(row_end_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .tables_ready(tables_ready),
      .init_done(init_done)
  );

  always #1 clk = ~clk;

  // RESULTS
  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $display("CSW_ERROR cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("CSW_ERROR watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

  // MODEL
  // The pool is a FIFO of labels, the merge log two banks of (loser, winner),
  // and the tables hold what a lookup must return. -1 marks an unknown entry.
  typedef struct {
    int loser;
    int winner;
  } merge_t;

  typedef struct {
    int due;
    int expected;
    bit lastrun;
    int label;
  } lookup_t;

  int pool[$];
  bit live[LABELS];
  int live_count = 0;
  int parent[LABELS];
  int lastrun[2][LABELS];
  merge_t merge_log[2][$];
  bit root[LABELS];  // live and not a loser
  bit taken_in_row[LABELS];
  bit merged_in_row[LABELS];
  lookup_t lookups[$];
  int row = 0;

  // Measurements
  int stall_run = 0;
  int worst_stall = 0;
  int takes = 0;
  int take_stalls = 0;
  int worst_row_end_overhead = -1000;
  int row_ends = 0;
  int rebuilds = 0;
  int forwards_recent = 0;
  int forwards_older = 0;
  int exhausted_seen = 0;

  function automatic void model_fill();
    pool.delete();
    for (int l = 0; l < LABELS; l++) begin
      pool.push_back(l);
      live[l] = 1'b0;
      root[l] = 1'b0;
      taken_in_row[l] = 1'b0;
      merged_in_row[l] = 1'b0;
    end
    live_count = 0;
    merge_log[0].delete();
    merge_log[1].delete();
  endfunction

  // The replay sets each loser's parent to its winner's parent, last union first,
  // and the labels that lost in the row before go back to the pool in log order.
  function automatic void model_row_end(input int parity);
    for (int i = merge_log[parity].size() - 1; i >= 0; i--) begin
      parent[merge_log[parity][i].loser] = parent[merge_log[parity][i].winner];
    end
    for (int i = 0; i < merge_log[1-parity].size(); i++) begin
      pool.push_back(merge_log[1-parity][i].loser);
      live[merge_log[1-parity][i].loser] = 1'b0;
      live_count--;
    end
    merge_log[1-parity].delete();
    for (int l = 0; l < LABELS; l++) begin
      taken_in_row[l]  = 1'b0;
      merged_in_row[l] = 1'b0;
    end
  endfunction

  // Every label of the row resolves to a root in one lookup; a testbench self-check.
  function automatic void model_check_resolved(input int parity);
    for (int i = 0; i < merge_log[parity].size(); i++) begin
      int l = merge_log[parity][i].loser;
      if (parent[l] < 0 || parent[parent[l]] != parent[l]) begin
        fail($sformatf("model: loser %0d resolves to %0d, not a root", l, parent[l]));
      end
    end
  endfunction

  // CYCLE REQUESTS
  bit req_take, req_free, req_merge, req_lookup, req_lastrun_read, req_lastrun_write;
  bit req_row_end, req_rebuild;
  int req_free_label, req_merge_parity, req_merge_loser, req_merge_winner, req_lookup_label;
  int req_lastrun_read_parity, req_lastrun_read_label, req_lastrun_write_parity;
  int req_lastrun_write_label, req_lastrun_write_index, req_row_end_parity;
  int row_end_cycle, row_end_work;

  function automatic void clear_requests();
    req_take = 0;
    req_free = 0;
    req_merge = 0;
    req_lookup = 0;
    req_lastrun_read = 0;
    req_lastrun_write = 0;
    req_row_end = 0;
    req_rebuild = 0;
  endfunction

  // One clock cycle: drive this cycle's requests at the falling edge, move the
  // model, and check the outputs at the next falling edge.
  task automatic tick();
    alloc_take = req_take;
    free_valid = req_free;
    free_label = LABEL_WIDTH'(req_free_label);
    merge_valid = req_merge;
    merge_parity = req_merge_parity[0];
    merge_loser = LABEL_WIDTH'(req_merge_loser);
    merge_winner = LABEL_WIDTH'(req_merge_winner);
    parent_rd_en = req_lookup;
    parent_rd_label = LABEL_WIDTH'(req_lookup_label);
    lastrun_rd_en = req_lastrun_read;
    lastrun_rd_parity = req_lastrun_read_parity[0];
    lastrun_rd_label = LABEL_WIDTH'(req_lastrun_read_label);
    lastrun_wr_en = req_lastrun_write;
    lastrun_wr_parity = req_lastrun_write_parity[0];
    lastrun_wr_label = LABEL_WIDTH'(req_lastrun_write_label);
    lastrun_wr_index = RUN_INDEX_WIDTH'(req_lastrun_write_index);
    row_end_valid = req_row_end;
    row_end_parity = req_row_end_parity[0];
    rebuild_valid = req_rebuild;

    // Lookups see the tables as they were before this cycle's writes
    if (req_lookup) begin
      lookups.push_back('{cycle + 2, parent[req_lookup_label], 1'b0, req_lookup_label});
    end
    if (req_lastrun_read) begin
      lookups.push_back('{cycle + 2, lastrun[req_lastrun_read_parity][req_lastrun_read_label], 1'b1,
                        req_lastrun_read_label});
    end
    if (req_lastrun_write) begin
      lastrun[req_lastrun_write_parity][req_lastrun_write_label] = req_lastrun_write_index;
    end

    if (req_take) begin
      if (!alloc_valid || alloc_exhausted) fail("take requested without an offered label");
      if (pool.size() == 0) begin
        fail("take with an empty model pool");
      end else begin
        int expected = pool.pop_front();
        if (alloc_label !== LABEL_WIDTH'(expected)) begin
          fail($sformatf("allocated label %0d, expected %0d", alloc_label, expected));
        end
        live[expected] = 1'b1;
        root[expected] = 1'b1;
        taken_in_row[expected] = 1'b1;
        parent[expected] = expected;
        live_count++;
        takes++;
      end
    end
    if (req_free) begin
      pool.push_back(req_free_label);
      live[req_free_label] = 1'b0;
      root[req_free_label] = 1'b0;
      live_count--;
    end
    if (req_merge) begin
      merge_log[req_merge_parity].push_back('{req_merge_loser, req_merge_winner});
      root[req_merge_loser] = 1'b0;
      merged_in_row[req_merge_loser] = 1'b1;
      merged_in_row[req_merge_winner] = 1'b1;
    end
    if (req_row_end) begin
      if (!row_end_ready) fail("row end requested while not ready");
      row_end_work = merge_log[req_row_end_parity].size();
      if (merge_log[1-req_row_end_parity].size() > row_end_work) begin
        row_end_work = merge_log[1-req_row_end_parity].size();
      end
      model_row_end(req_row_end_parity);
      model_check_resolved(req_row_end_parity);
      row_end_cycle = cycle;
      row_ends++;
    end
    if (req_rebuild) begin
      if (!rebuild_ready) fail("rebuild requested while not ready");
      model_fill();
      rebuilds++;
    end
    clear_requests();

    @(negedge clk);
    cycle++;
    alloc_take = 1'b0;
    free_valid = 1'b0;
    merge_valid = 1'b0;
    parent_rd_en = 1'b0;
    lastrun_rd_en = 1'b0;
    lastrun_wr_en = 1'b0;
    row_end_valid = 1'b0;
    rebuild_valid = 1'b0;
    check_cycle();
  endtask

  task automatic check_cycle();
    while (lookups.size() > 0 && lookups[0].due <= cycle) begin
      lookup_t lookup = lookups.pop_front();
      if (lookup.expected >= 0) begin
        if (lookup.lastrun && lastrun_rd_index !== RUN_INDEX_WIDTH'(lookup.expected)) begin
          fail($sformatf(
               "last-run index of %0d is %0d, expected %0d",
               lookup.label,
               lastrun_rd_index,
               lookup.expected
               ));
        end
        if (!lookup.lastrun && parent_rd_root !== LABEL_WIDTH'(lookup.expected)) begin
          fail($sformatf(
               "parent of %0d is %0d, expected %0d", lookup.label, parent_rd_root, lookup.expected
               ));
        end
      end
    end
    if (dut.replay_write && dut.forward1) forwards_recent++;
    if (dut.replay_write && !dut.forward1 && dut.forward2) forwards_older++;
    if (tables_ready) begin
      if (alloc_exhausted !== (live_count == LABELS)) begin
        fail($sformatf(
             "alloc_exhausted %0d with %0d of %0d labels live", alloc_exhausted, live_count, LABELS
             ));
      end
      if (alloc_exhausted) exhausted_seen++;
      if (!alloc_valid && pool.size() > 0) begin
        stall_run++;
        if (stall_run > worst_stall) worst_stall = stall_run;
        if (stall_run > STALL_LIMIT) fail($sformatf("no label offered for %0d cycles", stall_run));
      end else begin
        stall_run = 0;
      end
    end else begin
      stall_run = 0;
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_tables();
    int start = cycle;
    while (!tables_ready) begin
      tick();
      if (cycle - start > FILL_LIMIT + 64) begin
        fail("tables_ready never rose");
        return;
      end
    end
  endtask

  // A row end, then the wait for its tables; the cycles beyond the longer of
  // the replay and the release are recorded.
  task automatic row_end(input int parity);
    int overhead;
    wait_tables();
    req_row_end = 1;
    req_row_end_parity = parity;
    tick();
    wait_tables();
    overhead = (cycle - row_end_cycle - 1) - row_end_work;
    if (overhead > worst_row_end_overhead) worst_row_end_overhead = overhead;
  endtask

  task automatic rebuild();
    int start;
    wait_tables();
    req_rebuild = 1;
    tick();
    start = cycle;
    wait_tables();
    if (cycle - start > FILL_LIMIT) fail($sformatf("rebuild took %0d cycles", cycle - start));
  endtask

  // Takes the head label as soon as it is offered, alone in its cycle.
  task automatic take(output int label);
    int start = cycle;
    while (!alloc_valid || alloc_exhausted) begin
      if (alloc_exhausted) begin
        fail("take while every label is live");
        label = -1;
        return;
      end
      tick();
      take_stalls++;
      if (cycle - start > 64) begin
        fail("no label offered");
        label = -1;
        return;
      end
    end
    label = alloc_label;
    req_take = 1;
    tick();
  endtask

  task automatic free(input int label);
    req_free = 1;
    req_free_label = label;
    tick();
  endtask

  task automatic merge(input int loser, input int winner);
    req_merge = 1;
    req_merge_parity = row & 1;
    req_merge_loser = loser;
    req_merge_winner = winner;
    tick();
  endtask

  task automatic lookup(input int label);
    req_lookup = 1;
    req_lookup_label = label;
    tick();
  endtask

  task automatic end_row();
    row_end(row & 1);
    row++;
  endtask

  // RESET
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
    lookups.delete();
    for (int l = 0; l < LABELS; l++) parent[l] = -1;
    model_fill();
    row = 0;
  endtask

  task automatic wait_init();
    int start = cycle;
    while (!init_done) begin
      if (tables_ready) fail("tables_ready before init_done");
      tick();
      if (cycle - start > FILL_LIMIT) begin
        fail($sformatf("init_done not set within %0d cycles", FILL_LIMIT));
        return;
      end
    end
    if (!tables_ready) fail("tables_ready low when init_done rose");
    $display("CSW_MEASURE fill_cycles %0d", cycle - start);
  endtask

  // DIRECTED SEQUENCES
  task automatic test_basic();
    int a, b, c, d, e, f;
    int labels[$];

    // Allocation, lookup and last-run index
    take(a);
    take(b);
    take(c);
    take(d);
    idle(2);
    lookup(a);
    lookup(d);
    req_lastrun_write = 1;
    req_lastrun_write_parity = 0;
    req_lastrun_write_label = a;
    req_lastrun_write_index = 3;
    tick();
    req_lastrun_write = 1;
    req_lastrun_write_parity = 1;
    req_lastrun_write_label = a;
    req_lastrun_write_index = 1;
    req_lastrun_read = 1;
    req_lastrun_read_parity = 0;
    req_lastrun_read_label = a;
    tick();
    req_lastrun_read = 1;
    req_lastrun_read_parity = 1;
    req_lastrun_read_label = a;
    tick();

    // Row 0: b loses to a, c to d
    merge(b, a);
    merge(c, d);
    end_row();
    lookup(b);
    lookup(c);
    lookup(a);

    // Row 1: d loses to a, freeing b and c after the row
    merge(d, a);
    free(a);
    end_row();
    lookup(d);
    take(e);
    end_row();
    take(f);
    idle(3);
    lookup(e);
    lookup(f);

    // Rebuild and drain the pool in order
    rebuild();
    for (int i = 0; i < LABELS; i++) begin
      take(a);
      labels.push_back(a);
    end
    idle(2);
    if (!alloc_exhausted) fail("pool not exhausted after every label was taken");
    foreach (labels[i]) if (labels[i] != i) fail($sformatf("label %0d after a rebuild", labels[i]));
    rebuild();
  endtask

  // A->B then B->C in one row with 0 to 6 other unions between them, and
  // chains of three and four.
  task automatic test_replay_order();
    int l[$];
    int got;
    for (int gap = 0; gap <= 5; gap++) begin
      for (int shape = 0; shape < 3; shape++) begin
        l.delete();
        for (int i = 0; i < LABELS; i++) begin
          if (live_count == LABELS) break;
          take(got);
          l.push_back(got);
        end
        if (l.size() < gap * 2 + 5) begin
          fail("not enough labels for the replay case");
          return;
        end
        end_row();
        // A = l[0], B = l[1], C = l[2], D = l[3]; fillers from l[4] in pairs
        merge(l[0], l[1]);
        for (int i = 0; i < gap; i++) begin
          if (4 + 2 * i + 1 < l.size()) merge(l[4+2*i], l[4+2*i+1]);
        end
        merge(l[1], l[2]);
        if (shape >= 1) merge(l[2], l[3]);
        if (shape == 2) merge(l[3], l[l.size()-1]);
        end_row();
        for (int i = 0; i < l.size(); i++) lookup(l[i]);
        idle(2);
        rebuild();
      end
    end

    // Back-to-back chain across the whole pool: each winner loses in the next entry
    l.delete();
    for (int i = 0; i < LABELS; i++) begin
      take(got);
      l.push_back(got);
    end
    end_row();
    for (int i = 0; i + 1 < l.size(); i++) merge(l[i], l[i+1]);
    end_row();
    for (int i = 0; i < l.size(); i++) lookup(l[i]);
    idle(2);
    rebuild();

    // Two interleaved chains: each winner loses two entries later
    l.delete();
    for (int i = 0; i < LABELS; i++) begin
      take(got);
      l.push_back(got);
    end
    end_row();
    for (int i = 0; i + 2 < l.size(); i += 2) begin
      merge(l[i], l[i+2]);
      merge(l[i+1], l[i+3]);
    end
    end_row();
    for (int i = 0; i < l.size(); i++) lookup(l[i]);
    idle(2);
    rebuild();
  endtask

  // 4-connectivity checkerboard rows as the walk sees them: a row of single
  // runs, then a row where each step frees a completed root and the next
  // allocates. With the pool one label short, the last allocation of the first
  // row finds every label live.
  task automatic test_free_then_allocate();
    int l[$];
    int got;
    int start;
    int runs = LABELS;

    // First row: one take a cycle, no stall after the first
    start = cycle;
    for (int i = 0; i < runs; i++) begin
      take(got);
      l.push_back(got);
    end
    $display("CSW_MEASURE take_burst_cycles %0d labels %0d", cycle - start, runs);
    if (cycle - start != runs) fail($sformatf("%0d takes needed %0d cycles", runs, cycle - start));
    if (!alloc_exhausted) fail("pool not exhausted after the first row");
    end_row();

    // Second row: free, then take at the next step
    for (int i = 0; i < runs; i++) begin
      free(l[i]);
      if (alloc_exhausted) fail("alloc_exhausted high the step after a free");
      if (!alloc_valid) fail("freed label not offered at the next step");
      take(got);
      if (got != l[i]) fail($sformatf("took %0d after freeing %0d", got, l[i]));
    end
    end_row();

    // Both in one cycle: take the freed label of the step before while freeing the next
    free(l[0]);
    for (int i = 1; i < runs; i++) begin
      if (!alloc_valid) fail("freed label not offered at the next step");
      req_take = 1;
      req_free = 1;
      req_free_label = l[i];
      tick();
    end
    take(got);
    end_row();

    // One label short: the last allocation of the row is an overflow
    rebuild();
    for (int i = 0; i < runs; i++) take(got);
    if (!alloc_exhausted) fail("no overflow with every label live");
    rebuild();
    for (int i = 0; i < runs; i++) take(got);
    rebuild();
  endtask

  // Every label live, then one freed at a time
  task automatic test_exhaustion();
    int l[$];
    int got;
    for (int round = 0; round < 3; round++) begin
      l.delete();
      while (!alloc_exhausted) begin
        take(got);
        l.push_back(got);
      end
      if (live_count != LABELS) begin
        fail("exhausted before every label was live");
      end
      for (int i = 0; i < l.size(); i += 2) begin
        free(l[i]);
        if (alloc_exhausted) fail("still exhausted after a free");
        take(got);
        if (!alloc_exhausted) fail("not exhausted after taking the freed label");
      end
      // Losers come back only after the next row
      end_row();
      merge(l[1], l[3]);
      merge(l[5%l.size()], l[3]);
      end_row();
      if (!alloc_exhausted) fail("losers freed one row early");
      end_row();
      if (alloc_exhausted) fail("losers not freed after the next row");
      take(got);
      take(got);
      if (!alloc_exhausted) fail("not exhausted after retaking the losers");
      rebuild();
    end
  endtask

  // A rebuild drops the labels left in the prefetch queue. Rebuilds with 0 to 4 labels
  // queued, with and without a take in the cycle before (so a read is in flight), and with
  // every label free, each followed by every label taken in order.
  task automatic test_discard();
    int got;
    int free_counts[7];
    int head_wait;
    int worst_head_wait;
    free_counts = '{0, 1, 2, 4, 5, 6, LABELS};
    worst_head_wait = 0;
    foreach (free_counts[f]) begin
      for (int take_before = 0; take_before < 2; take_before++) begin
        int leave;
        leave = free_counts[f] + take_before;
        if (leave > LABELS) continue;
        rebuild();
        while (LABELS - live_count > leave) take(got);
        idle(4);
        if (take_before && leave > 0) take(got);
        rebuild();
        head_wait = 0;
        while (!alloc_valid && head_wait < 64) begin
          tick();
          head_wait++;
        end
        if (head_wait > worst_head_wait) worst_head_wait = head_wait;
        for (int i = 0; i < LABELS; i++) begin
          take(got);
          if (got != i) fail($sformatf("label %0d taken as number %0d after a rebuild", got, i));
        end
      end
    end
    $display("CSW_MEASURE worst_head_wait_after_rebuild %0d", worst_head_wait);
    if (dut.u_labels_checker.pool_discard_four_hits == 0)
      fail("no rebuild dropped four prefetched labels");
  endtask

  // RANDOM TRAFFIC
  function automatic int pick_root(input bit fresh_ok);
    int candidates[$];
    for (int l = 0; l < LABELS; l++) begin
      if (root[l] && (fresh_ok || (!taken_in_row[l] && !merged_in_row[l]))) candidates.push_back(l);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic int pick_known();
    int candidates[$];
    for (int l = 0; l < LABELS; l++) begin
      if (parent[l] >= 0 && !taken_in_row[l]) candidates.push_back(l);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task automatic random_cycle(input int density);
    int a, b;
    if ($urandom_range(0, 99) < density && alloc_valid && !alloc_exhausted) req_take = 1;
    if ($urandom_range(0, 99) < density * live_count / LABELS) begin
      a = pick_root(0);
      if (a >= 0) begin
        req_free = 1;
        req_free_label = a;
        root[a] = 1'b0;
      end
    end
    if ($urandom_range(0, 99) < density / 2) begin
      a = pick_root(1);
      if (a >= 0) begin
        root[a] = 1'b0;
        b = pick_root(1);
        root[a] = 1'b1;
        if (b >= 0) begin
          req_merge = 1;
          req_merge_parity = row & 1;
          req_merge_loser = a;
          req_merge_winner = b;
          root[a] = 1'b0;
        end
      end
    end
    if (req_free) root[req_free_label] = 1'b1;
    if ($urandom_range(0, 99) < density) begin
      a = pick_known();
      if (a >= 0) begin
        req_lookup = 1;
        req_lookup_label = a;
      end
    end
    if ($urandom_range(0, 99) < density / 2) begin
      req_lastrun_write = 1;
      req_lastrun_write_parity = row & 1;
      req_lastrun_write_label = $urandom_range(0, LABELS - 1);
      req_lastrun_write_index = $urandom_range(0, (1 << RUN_INDEX_WIDTH) - 1);
    end
    if ($urandom_range(0, 99) < density / 2) begin
      req_lastrun_read = 1;
      req_lastrun_read_parity = $urandom_range(0, 1);
      req_lastrun_read_label = $urandom_range(0, LABELS - 1);
    end
  endtask

  // A reset in mid-row, during a row end or during a rebuild, then an
  // allocation in the first cycle the tables are ready.
  task automatic reset_in_traffic(input int variant, input int density);
    int cycles;
    case (variant)
      0: begin
        cycles = $urandom_range(1, 2 * LABELS);
        for (int i = 0; i < cycles; i++) begin
          random_cycle(density);
          tick();
        end
      end
      1: begin
        req_row_end = 1;
        req_row_end_parity = row & 1;
        tick();
        idle($urandom_range(0, 6));
      end
      default: begin
        req_rebuild = 1;
        tick();
        idle($urandom_range(0, LABELS));
      end
    endcase
    apply_reset($urandom_range(1, 10));
    wait_init();
    if (!alloc_valid) fail("no label offered in the first cycle after the fill");
    req_take = 1;
    tick();
  endtask

  task automatic test_random(input int rows, input bit with_resets);
    for (int r = 0; r < rows; r++) begin
      int length = $urandom_range(0, 3 * LABELS);
      int density = $urandom_range(10, 100);
      if (with_resets && r > 0 && r % (rows / 4) == 0) begin
        reset_in_traffic((r / (rows / 4)) % 3, density);
      end
      for (int i = 0; i < length; i++) begin
        random_cycle(density);
        tick();
      end
      if ($urandom_range(0, 99) < 5) begin
        rebuild();
      end else begin
        // The row end may share its cycle with the walk's last requests
        if ($urandom_range(0, 1) == 1) random_cycle(density);
        end_row();
      end
    end
  endtask

  // PROGRAM
  initial begin
    for (int l = 0; l < LABELS; l++) begin
      parent[l] = -1;
      lastrun[0][l] = -1;
      lastrun[1][l] = -1;
    end
    clear_requests();
    @(negedge clk);
    apply_reset(4);
    wait_init();

    case (MODE)
      0: test_basic();
      1: test_replay_order();
      2: test_free_then_allocate();
      3: test_exhaustion();
      4: test_random(ROWS, 1'b0);
      5: test_random(ROWS, 1'b1);
      6: test_discard();
      default: fail("unknown mode");
    endcase
    idle(4);

    $display("CSW_MEASURE takes %0d stall_cycles %0d worst_head_stall %0d", takes, take_stalls,
             worst_stall);
    $display("CSW_MEASURE row_ends %0d rebuilds %0d worst_row_end_overhead %0d", row_ends,
             rebuilds, worst_row_end_overhead);
    $display("CSW_MEASURE forwards_recent %0d forwards_older %0d exhausted_cycles %0d",
             forwards_recent, forwards_older, exhausted_seen);
    if (errors == 0) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

endmodule
