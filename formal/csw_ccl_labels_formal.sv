// CCL label unit at eight labels, with a shadow of live labels, merge logs and parents.
module csw_ccl_labels_formal #(
    parameter LABELS = 8,
    parameter MAX_WIDTH = 8,
    parameter CHECK = 63,  // 1 logs, 2 pool, 4 replay order, 8 roots, 16 own parents, 32 replay
    parameter ASSUME = 0  // groups proved in other tasks and assumed here
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire                             alloc_take,
    input wire                             free_valid,
    input wire [       $clog2(LABELS)-1:0] free_label,
    input wire                             parent_rd_en,
    input wire [       $clog2(LABELS)-1:0] parent_rd_label,
    input wire                             lastrun_rd_en,
    input wire                             lastrun_rd_parity,
    input wire [       $clog2(LABELS)-1:0] lastrun_rd_label,
    input wire                             lastrun_wr_en,
    input wire                             lastrun_wr_parity,
    input wire [       $clog2(LABELS)-1:0] lastrun_wr_label,
    input wire [$clog2(MAX_WIDTH / 2)-1:0] lastrun_wr_index,
    input wire                             merge_valid,
    input wire                             merge_parity,
    input wire [       $clog2(LABELS)-1:0] merge_loser,
    input wire [       $clog2(LABELS)-1:0] merge_winner,
    input wire                             row_end_valid,
    input wire                             row_end_parity,
    input wire                             rebuild_valid
);

  localparam LW = $clog2(LABELS);  // label width
  localparam EW = 2 * LW;  // merge log entry {loser, winner}
  localparam CW = LW + 1;  // counts up to LABELS
  localparam OW = 5;  // occurrence counts
  localparam PREFETCH_DEPTH = 4;

  localparam [1:0] ST_FILL = 2'd0;
  localparam [1:0] ST_IDLE = 2'd1;
  localparam [1:0] ST_ROW_END = 2'd2;

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
  `define CSW_FORMAL_FAIL
`else
  `define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // UNIT UNDER PROOF
  wire                           alloc_valid;
  wire [                 LW-1:0] alloc_label;
  wire                           alloc_exhausted;
  wire [                 LW-1:0] parent_rd_root;
  wire [$clog2(MAX_WIDTH/2)-1:0] lastrun_rd_index;
  wire                           row_end_ready;
  wire                           rebuild_ready;
  wire                           tables_ready;
  wire                           init_done;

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

  // RESET
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire checking = rst_n && started_reg;

`ifdef FORMAL
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end
`endif

  // UNIT STATE
  wire [1:0] state = dut.state_reg;
  wire filling = (state == ST_FILL);
  wire row_end_busy = (state == ST_ROW_END);
  wire [CW-1:0] log_count0 = dut.log_count_reg[0];
  wire [CW-1:0] log_count1 = dut.log_count_reg[1];
  wire replay_parity = dut.row_parity_reg;
  wire [CW-1:0] replay_left = dut.replay_left_reg;
  wire [LW-1:0] replay_index = dut.replay_index_reg;
  wire [CW-1:0] release_left = dut.release_left_reg;
  wire [LW-1:0] release_index = dut.release_index_reg;
  wire replay_log1 = dut.replay_log1_reg;
  wire replay_log2 = dut.replay_log2_reg;
  wire release_log1 = dut.release_log1_reg;
  wire release_log2 = dut.release_log2_reg;
  wire stage1 = dut.parent_stage1_reg;
  wire stage2 = dut.parent_stage2_reg;
  wire written1 = dut.written1_reg;
  wire written2 = dut.written2_reg;
  wire [LW-1:0] loser1 = dut.loser1_reg;
  wire [LW-1:0] winner1 = dut.winner1_reg;
  wire [LW-1:0] loser2 = dut.loser2_reg;
  wire [LW-1:0] winner2 = dut.winner2_reg;
  wire [LW-1:0] written1_loser = dut.written1_loser_reg;
  wire [LW-1:0] written1_root = dut.written1_root_reg;
  wire [LW-1:0] written2_loser = dut.written2_loser_reg;
  wire [LW-1:0] written2_root = dut.written2_root_reg;
  wire [LW-1:0] replay_root = dut.replay_root;
  wire take_write = dut.take_write_reg;
  wire [LW-1:0] take_label = dut.take_label_reg;
  wire release_push = dut.release_push;
  wire [LW-1:0] release_loser = dut.release_loser;
  wire parent_read = dut.u_parent.rd_en;
  wire [LW-1:0] parent_read_label = dut.u_parent.rd_addr;
  wire [LW-1:0] parent_read_reg = dut.u_parent.g_flops.read_reg;
  wire [LW-1:0] parent_data_reg = dut.u_parent.g_flops.rd_data_reg;
  wire [EW-1:0] log0_read_reg = dut.g_log[0].u_log.g_flops.read_reg;
  wire [EW-1:0] log1_read_reg = dut.g_log[1].u_log.g_flops.read_reg;
  wire [EW-1:0] log0_data_reg = dut.g_log[0].u_log.g_flops.rd_data_reg;
  wire [EW-1:0] log1_data_reg = dut.g_log[1].u_log.g_flops.rd_data_reg;

  // pool
  wire [CW-1:0] pool_live = dut.u_pool.live_reg;
  wire pool_exhausted = dut.u_pool.exhausted_reg;
  wire pool_discard = dut.u_pool.discard_reg;
  wire pool_head_valid = dut.u_pool.head_valid_reg;
  wire [LW-1:0] pool_head_label = dut.u_pool.head_label_reg;
  wire pool_stage1 = dut.u_pool.read_stage1_reg;
  wire pool_stage2 = dut.u_pool.read_stage2_reg;
  wire [CW-1:0] pool_stored = dut.u_pool.stored_reg;
  wire [LW-1:0] pool_read_slot = dut.u_pool.read_slot_reg;
  wire [LW-1:0] pool_write_slot = dut.u_pool.write_slot_reg;
  wire [LW-1:0] store_read_reg = dut.u_pool.u_store.g_flops.read_reg;
  wire [LW-1:0] store_data_reg = dut.u_pool.u_store.g_flops.rd_data_reg;
  wire [2:0] prefetch_count = dut.u_pool.u_prefetch.count_reg;
  wire [1:0] prefetch_head = dut.u_pool.u_prefetch.head_reg;
  wire [1:0] prefetch_tail = dut.u_pool.u_prefetch.tail_reg;

  // arrays, flattened
  wire [LABELS*LW-1:0] parent_flat;
  wire [LABELS*LW-1:0] store_flat;
  wire [LABELS*EW-1:0] log0_flat;
  wire [LABELS*EW-1:0] log1_flat;
  wire [PREFETCH_DEPTH*LW-1:0] prefetch_flat;

  genvar slot;
  generate
    for (slot = 0; slot < LABELS; slot = slot + 1) begin : g_flat
      assign parent_flat[slot*LW+:LW] = dut.u_parent.g_flops.storage[slot];
      assign store_flat[slot*LW+:LW]  = dut.u_pool.u_store.g_flops.storage[slot];
      assign log0_flat[slot*EW+:EW]   = dut.g_log[0].u_log.g_flops.storage[slot];
      assign log1_flat[slot*EW+:EW]   = dut.g_log[1].u_log.g_flops.storage[slot];
    end
    for (slot = 0; slot < PREFETCH_DEPTH; slot = slot + 1) begin : g_prefetch_flat
      assign prefetch_flat[slot*LW+:LW] = dut.u_pool.u_prefetch.storage[slot];
    end
  endgenerate

  wire take = alloc_take;
  wire row_end_take = row_end_valid && row_end_ready && !rebuild_valid;
  wire rebuild_take = rebuild_valid && rebuild_ready;

  // SHADOW STATE
  // live_reg: taken and not freed by the walk, nor handed to the release at a row end.
  // releasing_reg: losers of the row before the last row end, not yet back in the pool.
  // lost_cur_reg and lost_prev_reg: losers logged in this row and in the row before.
  // taken_cur_reg: labels taken in this row, which the walk does not look up.
  // cur_log_reg: the log of this row, which the next row end replays. prev_log_reg and
  // release_log_reg: the log replayed at the last row end and the losers it releases.
  reg [LABELS-1:0] live_reg;
  reg [LABELS-1:0] releasing_reg;
  reg [LABELS-1:0] lost_cur_reg;
  reg [LABELS-1:0] lost_prev_reg;
  reg [LABELS-1:0] taken_cur_reg;
  reg [LABELS*EW-1:0] cur_log_reg;
  reg [CW-1:0] cur_count_reg;
  reg [LABELS*EW-1:0] prev_log_reg;
  reg [CW-1:0] prev_count_reg;
  reg [LABELS*LW-1:0] release_log_reg;
  reg [CW-1:0] release_count_reg;
  reg [LABELS*LW-1:0] ref_parent_reg;
  reg parity_reg;  // parity of the row being walked

  // log with the merge of this cycle appended
  reg [LABELS*EW-1:0] log_in;
  reg [CW-1:0] count_in;
  reg [LABELS-1:0] lost_in;

  always @(*) begin
    log_in   = cur_log_reg;
    count_in = cur_count_reg;
    lost_in  = lost_cur_reg;
    if (merge_valid) begin
      log_in[cur_count_reg[LW-1:0]*EW+:EW] = {merge_loser, merge_winner};
      count_in = cur_count_reg + 1'b1;
      lost_in[merge_loser] = 1'b1;
    end
  end

  reg [LABELS-1:0] live_next;
  reg [LABELS-1:0] releasing_next;
  reg [LABELS*LW-1:0] losers_of_prev;
  integer entry;

  always @(*) begin
    live_next = live_reg;
    releasing_next = releasing_reg;
    if (take) begin
      live_next[alloc_label] = 1'b1;
    end
    if (free_valid) begin
      live_next[free_label] = 1'b0;
    end
    if (row_end_take) begin
      live_next = live_next & ~lost_prev_reg;
      releasing_next = releasing_next | lost_prev_reg;
    end
    if (release_push) begin
      releasing_next[release_loser] = 1'b0;
    end
    for (entry = 0; entry < LABELS; entry = entry + 1) begin
      losers_of_prev[entry*LW+:LW] = prev_log_reg[entry*EW+LW+:LW];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || rebuild_take) begin
      live_reg          <= {LABELS{1'b0}};
      releasing_reg     <= {LABELS{1'b0}};
      lost_cur_reg      <= {LABELS{1'b0}};
      lost_prev_reg     <= {LABELS{1'b0}};
      taken_cur_reg     <= {LABELS{1'b0}};
      cur_count_reg     <= {CW{1'b0}};
      prev_count_reg    <= {CW{1'b0}};
      release_count_reg <= {CW{1'b0}};
    end else begin
      live_reg      <= live_next;
      releasing_reg <= releasing_next;
      if (row_end_take) begin
        lost_cur_reg      <= {LABELS{1'b0}};
        lost_prev_reg     <= lost_in;
        taken_cur_reg     <= {LABELS{1'b0}};
        cur_count_reg     <= {CW{1'b0}};
        prev_log_reg      <= log_in;
        prev_count_reg    <= count_in;
        release_log_reg   <= losers_of_prev;
        release_count_reg <= prev_count_reg;
      end else begin
        lost_cur_reg  <= lost_in;
        cur_log_reg   <= log_in;
        cur_count_reg <= count_in;
      end
      if (take) begin
        taken_cur_reg[alloc_label] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_reg <= 1'b0;
    end else if (row_end_take) begin
      parity_reg <= !row_end_parity;
    end
  end

  // REFERENCE REPLAY
  // A take makes its label its own parent. After a row end the reference applies the
  // row's log from its last entry down, one entry a cycle, parent[loser] := parent[winner].
  // It is done before the unit ends the row, because the unit reads one entry a cycle too.
  reg  [CW-1:0] model_left_reg;  // entries still to apply
  wire [LW-1:0] model_index = model_left_reg[LW-1:0] - 1'b1;
  wire [LW-1:0] model_loser = prev_log_reg[model_index*EW+LW+:LW];
  wire [LW-1:0] model_winner = prev_log_reg[model_index*EW+:LW];

  always @(posedge clk) begin
    if (!rst_n || rebuild_take) begin
      model_left_reg <= {CW{1'b0}};
    end else if (row_end_take) begin
      model_left_reg <= count_in;
    end else if (model_left_reg != {CW{1'b0}}) begin
      model_left_reg <= model_left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (model_left_reg != {CW{1'b0}}) begin
      ref_parent_reg[model_loser*LW+:LW] <= ref_parent_reg[model_winner*LW+:LW];
    end
    if (take) begin
      ref_parent_reg[alloc_label*LW+:LW] <= alloc_label;
    end
  end

  // LOOKUPS
  // A lookup must return the parent the reference holds at the lookup.
  reg look1_reg;
  reg look2_reg;
  reg [LW-1:0] look1_expect_reg;
  reg [LW-1:0] look2_expect_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look1_reg <= 1'b0;
      look2_reg <= 1'b0;
    end else begin
      look1_reg <= parent_rd_en;
      look2_reg <= look1_reg;
    end
    look1_expect_reg <= ref_parent_reg[parent_rd_label*LW+:LW];
    look2_expect_reg <= look1_expect_reg;
  end

  // INPUT RULES
  // The walk takes only an offered label with one free, frees only a live root that took no
  // union in this row, and logs a union of two live roots that have not lost in this row or
  // the one before. It looks up only live labels taken before this row. Requests come only
  // while the tables are ready and never with a rebuild, a row end never with a rebuild, and
  // a row end and its unions carry the parity of the row, which alternates while either log
  // holds an entry.
  reg [LABELS-1:0] won_cur;
  integer won_entry;

  always @(*) begin
    won_cur = {LABELS{1'b0}};
    for (won_entry = 0; won_entry < LABELS; won_entry = won_entry + 1) begin
      if (won_entry < cur_count_reg) begin
        won_cur[cur_log_reg[won_entry*EW+:LW]] = 1'b1;
      end
    end
  end

  wire own_free = live_reg[free_label] && !lost_cur_reg[free_label] &&
      !lost_prev_reg[free_label] && !won_cur[free_label];
  wire own_loser = live_reg[merge_loser] && !lost_cur_reg[merge_loser] &&
      !lost_prev_reg[merge_loser];
  wire own_winner = live_reg[merge_winner] && !lost_cur_reg[merge_winner] &&
      !lost_prev_reg[merge_winner];
  wire logs_empty = (cur_count_reg == {CW{1'b0}}) && (prev_count_reg == {CW{1'b0}});

  wire inputs_legal =
      (!(alloc_take || free_valid || merge_valid || parent_rd_en) || tables_ready) &&
      (!alloc_take || (alloc_valid && !alloc_exhausted)) &&
      (!free_valid || own_free) &&
      (!merge_valid || (own_loser && own_winner && merge_loser != merge_winner &&
        merge_parity == parity_reg &&
        !(free_valid && (free_label == merge_loser || free_label == merge_winner)))) &&
      (!parent_rd_en || (live_reg[parent_rd_label] && !taken_cur_reg[parent_rd_label])) &&
      !(row_end_valid && rebuild_valid) &&
      !(rebuild_valid && (alloc_take || free_valid || merge_valid || parent_rd_en)) &&
      (!row_end_valid || row_end_parity == parity_reg || (logs_empty && !merge_valid));

  assume_inputs :
  assume property (@(posedge clk) !checking || inputs_legal) `CSW_FORMAL_FAIL;

  // HELPERS
  function automatic [CW-1:0] popcount;
    input [LABELS-1:0] bits;
    integer index;
    begin
      popcount = {CW{1'b0}};
      for (index = 0; index < LABELS; index = index + 1) begin
        popcount = popcount + {{(CW - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  wire [LABELS*EW-1:0] cur_bank_flat = parity_reg ? log1_flat : log0_flat;
  wire [LABELS*EW-1:0] prev_bank_flat = parity_reg ? log0_flat : log1_flat;
  wire [CW-1:0] cur_bank_count = parity_reg ? log_count1 : log_count0;
  wire [CW-1:0] prev_bank_count = parity_reg ? log_count0 : log_count1;

  // MERGE LOG SHADOW
  // Entries of the shadow logs against the banks, and the loser sets against the logs.
  reg logs_match;
  reg losers_match;
  reg [OW-1:0] occurrences;
  integer log_label;
  integer log_entry;
  integer log_other;

  always @(*) begin
    logs_match = (cur_bank_count == cur_count_reg) && (prev_bank_count == prev_count_reg) &&
        (cur_count_reg < LABELS) && (prev_count_reg < LABELS) &&
        (release_count_reg < LABELS) && (!row_end_busy || replay_parity == !parity_reg);
    for (log_entry = 0; log_entry < LABELS; log_entry = log_entry + 1) begin
      if (log_entry < cur_count_reg &&
          cur_bank_flat[log_entry*EW+:EW] != cur_log_reg[log_entry*EW+:EW]) begin
        logs_match = 1'b0;
      end
      if (log_entry < prev_count_reg &&
          prev_bank_flat[log_entry*EW+:EW] != prev_log_reg[log_entry*EW+:EW]) begin
        logs_match = 1'b0;
      end
      // while the release runs, the bank of the row before still holds its losers
      if (row_end_busy && log_entry < release_count_reg &&
          cur_bank_flat[log_entry*EW+LW+:LW] != release_log_reg[log_entry*LW+:LW]) begin
        logs_match = 1'b0;
      end
    end

    losers_match = ((lost_cur_reg | lost_prev_reg) & ~live_reg) == {LABELS{1'b0}} &&
        (lost_cur_reg & lost_prev_reg) == {LABELS{1'b0}};
    for (log_label = 0; log_label < LABELS; log_label = log_label + 1) begin
      occurrences = {OW{1'b0}};
      for (log_entry = 0; log_entry < LABELS; log_entry = log_entry + 1) begin
        if (log_entry < cur_count_reg && cur_log_reg[log_entry*EW+LW+:LW] == log_label) begin
          occurrences = occurrences + 1'b1;
        end
      end
      if (occurrences != {{(OW - 1) {1'b0}}, lost_cur_reg[log_label]}) begin
        losers_match = 1'b0;
      end
      occurrences = {OW{1'b0}};
      for (log_entry = 0; log_entry < LABELS; log_entry = log_entry + 1) begin
        if (log_entry < prev_count_reg && prev_log_reg[log_entry*EW+LW+:LW] == log_label) begin
          occurrences = occurrences + 1'b1;
        end
      end
      if (occurrences != {{(OW - 1) {1'b0}}, lost_prev_reg[log_label]}) begin
        losers_match = 1'b0;
      end
    end

    // the losers still to release are distinct
    for (log_entry = 0; log_entry < LABELS; log_entry = log_entry + 1) begin
      for (log_other = 0; log_other < LABELS; log_other = log_other + 1) begin
        if (row_end_busy && log_other < log_entry && log_entry < release_count_reg &&
            release_log_reg[log_entry*LW+:LW] == release_log_reg[log_other*LW+:LW]) begin
          losers_match = 1'b0;
        end
      end
    end

    // a winner is live and has not lost in the row before or an earlier entry of its row
    for (log_entry = 0; log_entry < LABELS; log_entry = log_entry + 1) begin
      if (log_entry < cur_count_reg && (!live_reg[cur_log_reg[log_entry*EW+:LW]] ||
          lost_prev_reg[cur_log_reg[log_entry*EW+:LW]])) begin
        losers_match = 1'b0;
      end
      for (log_other = 0; log_other < LABELS; log_other = log_other + 1) begin
        if (log_entry < cur_count_reg && log_other <= log_entry &&
            cur_log_reg[log_entry*EW+:LW] == cur_log_reg[log_other*EW+LW+:LW]) begin
          losers_match = 1'b0;
        end
        if (log_entry < prev_count_reg && log_other <= log_entry &&
            prev_log_reg[log_entry*EW+:LW] == prev_log_reg[log_other*EW+LW+:LW]) begin
          losers_match = 1'b0;
        end
      end
    end
  end

  // POOL CONTENTS
  // Occurrences of each label in the head, the prefetch queue (unless its entries are stale
  // after a rebuild), the two reads in flight and the stored part of the label RAM.
  reg [LABELS*OW-1:0] pool_occurrences;
  reg [OW-1:0] pool_count;
  integer pool_label;
  integer pool_slot;

  always @(*) begin
    for (pool_label = 0; pool_label < LABELS; pool_label = pool_label + 1) begin
      pool_count = {OW{1'b0}};
      if (pool_head_valid && pool_head_label == pool_label) begin
        pool_count = pool_count + 1'b1;
      end
      for (pool_slot = 0; pool_slot < PREFETCH_DEPTH; pool_slot = pool_slot + 1) begin
        if (!pool_discard && pool_slot < prefetch_count &&
            prefetch_flat[((prefetch_head + pool_slot) % PREFETCH_DEPTH)*LW+:LW] == pool_label) begin
          pool_count = pool_count + 1'b1;
        end
      end
      if (pool_stage1 && store_read_reg == pool_label) begin
        pool_count = pool_count + 1'b1;
      end
      if (pool_stage2 && store_data_reg == pool_label) begin
        pool_count = pool_count + 1'b1;
      end
      for (pool_slot = 0; pool_slot < LABELS; pool_slot = pool_slot + 1) begin
        if (pool_slot < pool_stored &&
            store_flat[((pool_read_slot + pool_slot) % LABELS)*LW+:LW] == pool_label) begin
          pool_count = pool_count + 1'b1;
        end
      end
      pool_occurrences[pool_label*OW+:OW] = pool_count;
    end
  end

  // Losers still to be pushed by the release: unread entries and reads in flight.
  wire [CW-1:0] release_first = {1'b0, release_index} - release_log1 - release_log2;
  reg [LABELS-1:0] release_pending;
  integer pending_entry;

  always @(*) begin
    release_pending = {LABELS{1'b0}};
    for (pending_entry = 0; pending_entry < LABELS; pending_entry = pending_entry + 1) begin
      if (row_end_busy && pending_entry >= release_first && pending_entry < release_count_reg) begin
        release_pending[release_log_reg[pending_entry*LW+:LW]] = 1'b1;
      end
    end
  end

  wire [EW-1:0] release_bank_read = replay_parity ? log0_read_reg : log1_read_reg;
  wire [EW-1:0] release_bank_data = replay_parity ? log0_data_reg : log1_data_reg;
  wire [LW-1:0] release_entry1 = release_index - 1'b1;
  wire [LW-1:0] release_entry2 = release_index - 1'b1 - release_log1;

  reg ownership_ok;
  reg full_ok;
  reg fill_ok;
  integer own_label;

  always @(*) begin
    ownership_ok = 1'b1;
    full_ok = 1'b1;
    fill_ok = 1'b1;
    for (own_label = 0; own_label < LABELS; own_label = own_label + 1) begin
      if (pool_occurrences[own_label*OW+:OW] + live_reg[own_label] + releasing_reg[own_label] !=
          1) begin
        ownership_ok = 1'b0;
      end
      if (pool_occurrences[own_label*OW+:OW] != 1) begin
        full_ok = 1'b0;
      end
      if (pool_occurrences[own_label*OW+:OW] != (own_label < dut.fill_label_reg)) begin
        fill_ok = 1'b0;
      end
    end
  end

  wire pool_shape_ok = prefetch_count <= PREFETCH_DEPTH &&
      prefetch_tail == prefetch_head + prefetch_count[1:0] &&
      pool_stored <= LABELS && pool_write_slot == pool_read_slot + pool_stored[LW-1:0] &&
      (!pool_discard || (!pool_stage1 && !pool_stage2 && !pool_head_valid && filling &&
        dut.fill_label_reg + prefetch_count <= PREFETCH_DEPTH)) &&
      (pool_discard || prefetch_count + pool_stage1 + pool_stage2 <= PREFETCH_DEPTH) &&
      (releasing_reg & live_reg) == {LABELS{1'b0}} &&
      pool_live == popcount(
      live_reg | releasing_reg
  ) && pool_exhausted == (pool_live == LABELS);

  wire release_shape_ok = row_end_busy ?
      (release_left <= release_count_reg &&
       {2'b00, release_index} + {1'b0, release_left} == {1'b0, release_count_reg} &&
       release_first <= release_index &&
  // reads run back to back from the first entry
  !(release_left != {CW{1'b0}} && !release_log1 && release_log2) &&
       (release_left == {CW{1'b0}} || release_log1 || release_index == {LW{1'b0}}) &&
       (!release_log1 || release_log2 || release_index == {{(LW - 1) {1'b0}}, 1'b1}) &&
       (!release_log1 || release_bank_read[EW-1:LW] == release_log_reg[release_entry1*LW+:LW]) &&
       (!release_log2 || release_bank_data[EW-1:LW] == release_log_reg[release_entry2*LW+:LW]) &&
       release_pending == releasing_reg) :
      (release_left == {CW{1'b0}} && !release_log1 && !release_log2 &&
       releasing_reg == {LABELS{1'b0}});

  // REPLAY PIPELINE
  // The replay reads the log from its last entry down, one a cycle, so the entries in
  // flight are the ones just above the count still to read, in pipeline order.
  wire [CW-1:0] position_log1 = replay_left;
  wire [CW-1:0] position_log2 = position_log1 + replay_log1;
  wire [CW-1:0] position_stage1 = position_log2 + replay_log2;
  wire [CW-1:0] position_stage2 = position_stage1 + stage1;
  wire [CW-1:0] position_landed = position_stage2 + stage2;  // entries from here up are written
  wire [CW-1:0] position_written1 = position_landed;
  wire [CW-1:0] position_written2 = position_written1 + written1;

  wire [EW-1:0] replay_bank_read = replay_parity ? log1_read_reg : log0_read_reg;
  wire [EW-1:0] replay_bank_data = replay_parity ? log1_data_reg : log0_data_reg;

  function automatic [EW-1:0] prev_entry;
    input [CW-1:0] position;
    begin
      prev_entry = prev_log_reg[position[LW-1:0]*EW+:EW];
    end
  endfunction

  function automatic [LW-1:0] ref_of;
    input [LW-1:0] label;
    begin
      ref_of = ref_parent_reg[label*LW+:LW];
    end
  endfunction

  // What the parent read of an entry returned: its winner's replayed parent when that
  // winner lost in an entry written at least three entries ahead, else the winner itself.
  function automatic [LW-1:0] read_of;
    input [CW-1:0] position;
    reg [LW-1:0] winner;
    integer ahead;
    begin
      winner  = prev_log_reg[position[LW-1:0]*EW+:LW];
      read_of = winner;
      for (ahead = 0; ahead < LABELS; ahead = ahead + 1) begin
        if (ahead >= position + 3 && ahead < prev_count_reg &&
            prev_log_reg[ahead*EW+LW+:LW] == winner) begin
          read_of = ref_parent_reg[winner*LW+:LW];
        end
      end
    end
  endfunction

  // Reads run back to back, so the stages that hold an entry form one block.
  function automatic contiguous;
    input [5:0] ages;
    integer young;
    integer middle;
    integer old;
    begin
      contiguous = 1'b1;
      for (young = 0; young < 6; young = young + 1) begin
        for (middle = young + 1; middle < 6; middle = middle + 1) begin
          for (old = middle + 1; old < 6; old = old + 1) begin
            if (ages[young] && !ages[middle] && ages[old]) begin
              contiguous = 1'b0;
            end
          end
        end
      end
    end
  endfunction

  wire replay_shape_ok = row_end_busy ?
      (replay_parity == !parity_reg && replay_left <= prev_count_reg &&
       model_left_reg == replay_left &&
       replay_index == replay_left[LW-1:0] - 1'b1 &&
       (!replay_log1 || (position_log1 < prev_count_reg &&
         replay_bank_read == prev_entry(
      position_log1
  ))) && (!replay_log2 || (position_log2 < prev_count_reg && replay_bank_data == prev_entry(
      position_log2
  ))) && (!stage1 || (position_stage1 < prev_count_reg && {loser1, winner1} == prev_entry(
      position_stage1
  ))) && (!stage2 || (position_stage2 < prev_count_reg && {loser2, winner2} == prev_entry(
      position_stage2
  ))) && (!written1 || (position_written1 < prev_count_reg && written1_loser == prev_entry(
      position_written1
  ) [EW-1:LW])) &&
      (!written2 || position_written2 >= prev_count_reg || written2_loser == prev_entry(
      position_written2
  ) [EW-1:LW]) && (!(stage2 && written2) || position_written2 < prev_count_reg) && contiguous(
      {written1, stage2, stage1, replay_log2, replay_log1, replay_left != {CW{1'b0}}}
  ) &&
  // and the oldest of them holds the first entry read, unless it has been written
  (replay_left == {CW{1'b0}} || replay_log1 || replay_left == prev_count_reg) &&
       (!replay_log1 || replay_log2 || position_log1 + 1'b1 == prev_count_reg) &&
       (!replay_log2 || stage1 || position_log2 + 1'b1 == prev_count_reg) &&
       (!stage1 || stage2 || position_stage1 + 1'b1 == prev_count_reg) &&
       (!stage2 || written1 || position_stage2 + 1'b1 == prev_count_reg) &&
       (!take_write || (!replay_log1 && !replay_log2 && !stage1 && !stage2 &&
         replay_left == prev_count_reg))) :
      (replay_left == {CW{1'b0}} && model_left_reg == {CW{1'b0}} && !replay_log1 &&
       !replay_log2 && !stage1 && !stage2);

  // Parents read and written in flight.
  wire replay_values_ok = !row_end_busy || ((!stage1 || parent_read_reg == read_of(
      position_stage1
  )) && (!stage2 || parent_data_reg == read_of(
      position_stage2
  )) && (!written1 || written1_root == ref_of(
      written1_loser
  )) && (!written2 || position_written2 >= prev_count_reg || written2_root == ref_of(
      written2_loser
  )));

  // PARENT TABLE
  // A label that has not lost is its own parent once its take has written it. A loser of
  // the replayed row holds its replayed parent once its write has landed, itself before.
  reg parents_ok;
  reg replayed_ok;
  reg roots_ok;
  reg [LW-1:0] stored_parent;
  integer parent_label;
  integer parent_entry;

  always @(*) begin
    parents_ok = 1'b1;
    replayed_ok = 1'b1;
    roots_ok = 1'b1;
    for (parent_label = 0; parent_label < LABELS; parent_label = parent_label + 1) begin
      stored_parent = parent_flat[parent_label*LW+:LW];
      if (live_reg[parent_label] && !lost_prev_reg[parent_label]) begin
        if (ref_parent_reg[parent_label*LW+:LW] != parent_label) begin
          roots_ok = 1'b0;
        end
        if (!(take_write && take_label == parent_label) && stored_parent != parent_label) begin
          parents_ok = 1'b0;
        end
      end
    end
    for (parent_entry = 0; parent_entry < LABELS; parent_entry = parent_entry + 1) begin
      if (parent_entry < prev_count_reg) begin
        // an applied loser has its winner's parent, which is a root, and one still to
        // apply is its own parent
        if (parent_entry >= model_left_reg) begin
          if (ref_of(
                  prev_log_reg[parent_entry*EW+LW+:LW]
              ) != ref_of(
                  prev_log_reg[parent_entry*EW+:LW]
              ) || lost_prev_reg[ref_of(
                  prev_log_reg[parent_entry*EW+LW+:LW]
              )] || ref_of(
                  ref_of(prev_log_reg[parent_entry*EW+LW+:LW])
              ) != ref_of(
                  prev_log_reg[parent_entry*EW+LW+:LW]
              )) begin
            roots_ok = 1'b0;
          end
        end else if (ref_of(
                prev_log_reg[parent_entry*EW+LW+:LW]
            ) != prev_log_reg[parent_entry*EW+LW+:LW]) begin
          roots_ok = 1'b0;
        end
        // a winner that did not lose in its row stays its own parent
        if (!lost_prev_reg[prev_log_reg[parent_entry*EW+:LW]]) begin
          if (ref_of(prev_log_reg[parent_entry*EW+:LW]) != prev_log_reg[parent_entry*EW+:LW]) begin
            roots_ok = 1'b0;
          end
          if (parent_flat[prev_log_reg[parent_entry*EW+:LW]*LW+:LW] !=
              prev_log_reg[parent_entry*EW+:LW]) begin
            replayed_ok = 1'b0;
          end
        end
        stored_parent = parent_flat[prev_log_reg[parent_entry*EW+LW+:LW]*LW+:LW];
        if (parent_entry >= position_landed) begin
          if (stored_parent != ref_parent_reg[prev_log_reg[parent_entry*EW+LW+:LW]*LW+:LW]) begin
            replayed_ok = 1'b0;
          end
        end else if (stored_parent != prev_log_reg[parent_entry*EW+LW+:LW]) begin
          replayed_ok = 1'b0;
        end
      end
    end
  end

  // take write pending
  wire take_write_ok = !take_write || (live_reg[take_label] && taken_cur_reg[take_label] &&
      !lost_prev_reg[take_label] && !lost_cur_reg[take_label]);

  wire lookups_ok = (!look1_reg || parent_read_reg == look1_expect_reg) &&
      (!look2_reg || parent_data_reg == look2_expect_reg) &&
      !(look1_reg && stage1) && !(look2_reg && stage2);

  // PROPERTIES
  wire rest = tables_ready && live_reg == {LABELS{1'b0}} && releasing_reg == {LABELS{1'b0}};
  reg fill_seen_reg;
  reg rebuilt_reg;
  reg released_reg;

  always @(posedge clk) begin
    fill_seen_reg <= rst_n && filling;
    if (!rst_n) begin
      rebuilt_reg  <= 1'b0;
      released_reg <= 1'b0;
    end else begin
      if (rebuild_take) begin
        rebuilt_reg <= 1'b1;
      end
      if (release_push) begin
        released_reg <= 1'b1;
      end
    end
  end

  generate
    if (CHECK & 1) begin : g_logs
      // The banks hold the shadow logs, and each loser is live and logged once.
      assert_logs :
      assert property (@(posedge clk) !checking || logs_match) `CSW_FORMAL_FAIL;
      assert_losers :
      assert property (@(posedge clk) !checking || losers_match) `CSW_FORMAL_FAIL;
      assert_fill_quiet :
      assert property (@(posedge clk) !checking || !filling ||
          (live_reg == {LABELS{1'b0}} && releasing_reg == {LABELS{1'b0}} &&
           cur_count_reg == {CW{1'b0}} && prev_count_reg == {CW{1'b0}} && !take_write))
        `CSW_FORMAL_FAIL;
      assert_state :
      assert property (@(posedge clk) !checking || state != 2'd3) `CSW_FORMAL_FAIL;
    end else if (ASSUME & 1) begin : g_logs_assumed
      assume_logs :
      assume property (@(posedge clk) !checking || (logs_match && losers_match &&
          (!filling || (live_reg == {LABELS{1'b0}} && releasing_reg == {LABELS{1'b0}} &&
           cur_count_reg == {CW{1'b0}} && prev_count_reg == {CW{1'b0}} && !take_write)) &&
          state != 2'd3));
    end

    if (CHECK & 2) begin : g_pool
      // No label is handed out while live or on its way back from the release.
      assert_take_free :
      assert property (@(posedge clk) !checking || !take ||
          (!live_reg[alloc_label] && !releasing_reg[alloc_label]))
        `CSW_FORMAL_FAIL;
      // Outside the fill every label is exactly once live, releasing or in the pool.
      assert_owned_once :
      assert property (@(posedge clk) !checking || filling || ownership_ok) `CSW_FORMAL_FAIL;
      // During the fill the pool holds the labels pushed so far, each once.
      assert_fill_order :
      assert property (@(posedge clk) !checking || !filling || fill_ok) `CSW_FORMAL_FAIL;
      // After the fill, and at rest between jobs, the pool holds every label once.
      assert_full_after_fill :
      assert property (@(posedge clk) !checking || !fill_seen_reg || filling || full_ok)
        `CSW_FORMAL_FAIL;
      assert_full_at_rest :
      assert property (@(posedge clk) !checking || !rest || full_ok) `CSW_FORMAL_FAIL;
      assert_pool_shape :
      assert property (@(posedge clk) !checking || pool_shape_ok) `CSW_FORMAL_FAIL;
      assert_release :
      assert property (@(posedge clk) !checking || release_shape_ok) `CSW_FORMAL_FAIL;
      assert_release_pending :
      assert property (@(posedge clk) !checking || !release_push || releasing_reg[release_loser])
        `CSW_FORMAL_FAIL;
    end else if (ASSUME & 2) begin : g_pool_assumed
      assume_pool :
      assume property (@(posedge clk) !checking || ((filling || ownership_ok) &&
          (!filling || fill_ok) && pool_shape_ok && release_shape_ok));
    end

    if (CHECK & 4) begin : g_replay
      // The replay pipeline holds the log entries next in line, in order.
      assert_replay_shape :
      assert property (@(posedge clk) !checking || replay_shape_ok) `CSW_FORMAL_FAIL;
    end else if (ASSUME & 4) begin : g_replay_assumed
      assume_replay :
      assume property (@(posedge clk) !checking || replay_shape_ok);
    end

    if (CHECK & 8) begin : g_roots
      // In the reference a label that has not lost is its own parent, and a loser of the
      // replayed row points at a root with the parent of its winner.
      assert_roots :
      assert property (@(posedge clk) !checking || roots_ok) `CSW_FORMAL_FAIL;
      assert_take_write :
      assert property (@(posedge clk) !checking || take_write_ok) `CSW_FORMAL_FAIL;
    end else if (ASSUME & 8) begin : g_roots_assumed
      assume_roots :
      assume property (@(posedge clk) !checking || (roots_ok && take_write_ok));
    end

    if (CHECK & 16) begin : g_own
      // A label is its own parent before any read can reach it, and no read of the parent
      // table comes in the cycle its take writes it.
      assert_own_parent :
      assert property (@(posedge clk) !checking || parents_ok) `CSW_FORMAL_FAIL;
      assert_no_early_read :
      assert property (@(posedge clk) !checking || !take_write ||
          !parent_read || parent_read_label != take_label)
        `CSW_FORMAL_FAIL;
    end else if (ASSUME & 16) begin : g_own_assumed
      assume_own :
      assume property (@(posedge clk) !checking || parents_ok);
    end

    if (CHECK & 32) begin : g_parents
      // Each replay write carries the loser's parent of the sequential replay, and once the
      // row end is over every loser holds it.
      assert_replay_write :
      assert property (@(posedge clk) !checking || !stage2 || replay_root == ref_of(
          loser2
      ))
        `CSW_FORMAL_FAIL;
      assert_replayed :
      assert property (@(posedge clk) !checking || replayed_ok) `CSW_FORMAL_FAIL;
      assert_replay_values :
      assert property (@(posedge clk) !checking || replay_values_ok) `CSW_FORMAL_FAIL;
      // A lookup returns the reference parent two cycles later.
      assert_lookups :
      assert property (@(posedge clk) !checking || lookups_ok) `CSW_FORMAL_FAIL;
    end
  endgenerate

  // CONCURRENT FORMS FOR THE SIMULATOR
  // The proofs take one expression a property, so the same rules are written here as
  // implications over cycles, which only the simulator runs.
`ifndef FORMAL
  wire [LW-1:0] lookup_expect = ref_of(parent_rd_label);

  sva_take_free :
  assert property (@(posedge clk) disable iff (!checking)
      alloc_take |-> !live_reg[alloc_label] && !releasing_reg[alloc_label])
    `CSW_FORMAL_FAIL;

  sva_own_parent_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      checking && alloc_take ##1 checking ##1 checking |->
      parent_flat[$past(
      alloc_label, 2
  )*LW+:LW] == $past(
      alloc_label, 2
  ))
    `CSW_FORMAL_FAIL;

  sva_no_read_before_write :
  assert property (@(posedge clk) disable iff (!checking)
      alloc_take |=> !parent_read || parent_read_label != $past(
      alloc_label
  ))
    `CSW_FORMAL_FAIL;

  sva_full_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      checking && filling ##1 checking && !filling |-> full_ok)
    `CSW_FORMAL_FAIL;

  sva_full_at_rest :
  assert property (@(posedge clk) disable iff (!checking) rest |-> full_ok) `CSW_FORMAL_FAIL;

  sva_owned_once :
  assert property (@(posedge clk) disable iff (!checking) !filling |-> ownership_ok)
    `CSW_FORMAL_FAIL;

  sva_replay_write :
  assert property (@(posedge clk) disable iff (!checking) stage2 |-> replay_root == ref_of(
      loser2
  ))
    `CSW_FORMAL_FAIL;

  sva_row_end_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      checking && row_end_busy ##1 checking && !row_end_busy |->
      replayed_ok && roots_ok && releasing_reg == {LABELS{1'b0}})
    `CSW_FORMAL_FAIL;

  sva_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      checking && parent_rd_en ##1 checking ##1 checking |->
      parent_rd_root == $past(
      lookup_expect, 2
  ))
    `CSW_FORMAL_FAIL;
`endif

  // REACH
  reg [CW-1:0] chain_count;
  integer chain_entry;
  integer chain_other;

  always @(*) begin
    chain_count = {CW{1'b0}};
    for (chain_entry = 0; chain_entry < LABELS; chain_entry = chain_entry + 1) begin
      for (chain_other = 0; chain_other < LABELS; chain_other = chain_other + 1) begin
        if (chain_entry < count_in && chain_other > chain_entry && chain_other < count_in &&
            log_in[chain_entry*EW+:LW] == log_in[chain_other*EW+LW+:LW]) begin
          chain_count = chain_count + 1'b1;
        end
      end
    end
  end

  cover_rebuild_live :
  cover property (@(posedge clk) checking && rebuild_take && live_reg != {LABELS{1'b0}});
  cover_refill_after_rebuild :
  cover property (@(posedge clk) checking && rebuilt_reg && fill_seen_reg && !filling && full_ok);
  cover_chain_row_end :
  cover property (@(posedge clk) checking && row_end_take && chain_count >= 2);
  cover_forward1 :
  cover property (@(posedge clk) checking && stage2 && dut.forward1);
  cover_forward2 :
  cover property (@(posedge clk) checking && stage2 && dut.forward2);
  cover_exhausted :
  cover property (@(posedge clk) checking && alloc_exhausted);
  cover_release_to_rest :
  cover property (@(posedge clk) checking && rest && released_reg && full_ok);

endmodule
