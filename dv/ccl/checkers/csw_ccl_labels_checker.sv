// Assertions on the label pool, the merge log and the end-of-row replay.
module csw_ccl_labels_checker #(
    parameter LABELS = 1024
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      alloc_valid,
    input wire [$clog2(LABELS)-1:0] alloc_label,
    input wire                      alloc_exhausted,
    input wire                      alloc_take,
    input wire                      free_valid,
    input wire [$clog2(LABELS)-1:0] free_label,
    input wire                      parent_rd_en,
    input wire                      merge_valid,
    input wire                      merge_parity,
    input wire                      row_end_valid,
    input wire                      row_end_ready,
    input wire                      rebuild_valid,
    input wire                      rebuild_ready,
    input wire                      tables_ready,
    input wire                      init_done,
    // internal
    input wire                      filling,
    input wire                      pool_push,
    input wire                      pool_push_counted,
    input wire                      release_push,
    input wire [$clog2(LABELS)-1:0] pool_push_label,
    input wire [  $clog2(LABELS):0] pool_stored,
    input wire                      pool_store_push,
    input wire                      pool_read_issue,
    input wire                      pool_read_stage1,
    input wire                      pool_read_stage2,
    input wire [               2:0] pool_prefetch_count,
    input wire                      pool_head_valid,
    input wire                      pool_discarding,
    input wire [  $clog2(LABELS):0] pool_live,
    input wire [  $clog2(LABELS):0] log_count0,
    input wire [  $clog2(LABELS):0] log_count1,
    input wire                      parent_wr_en,
    input wire [$clog2(LABELS)-1:0] parent_wr_label,
    input wire [$clog2(LABELS)-1:0] parent_wr_root,
    input wire                      take_write,
    input wire                      replay_write,
    input wire [$clog2(LABELS)-1:0] replay_winner,
    input wire [$clog2(LABELS)-1:0] replay_root,
    input wire                      replay_forward
);

  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam COUNT_WIDTH = LABEL_WIDTH + 1;
  localparam FILL_LIMIT = LABELS + 32;

  wire rebuild_take = rebuild_valid && rebuild_ready;
  wire row_end_take = row_end_valid && row_end_ready;

  // SHADOW STATE
  // live_bits follows the walk's takes and frees, pooled_bits the labels pushed into the FIFO
  // and not yet taken, parent_shadow every parent write as it happens.
  reg [LABEL_WIDTH-1:0] parent_shadow[0:LABELS-1];
  reg [LABELS-1:0] live_bits;
  reg [LABELS-1:0] pooled_bits;
  integer live_count;
  integer pooled_count;
  integer cycles_waiting;  // since reset or the last rebuild, until tables_ready


  always @(posedge clk) begin
    if (parent_wr_en) begin
      parent_shadow[parent_wr_label] <= parent_wr_root;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || rebuild_take) begin
      live_bits    <= {LABELS{1'b0}};
      pooled_bits  <= {LABELS{1'b0}};
      live_count   <= 0;
      pooled_count <= 0;
    end else begin
      if (alloc_take) begin
        live_bits[alloc_label]   <= 1'b1;
        pooled_bits[alloc_label] <= 1'b0;
      end
      if (pool_push) begin
        pooled_bits[pool_push_label] <= 1'b1;
        if (pool_push_counted) begin
          live_bits[pool_push_label] <= 1'b0;
        end
      end
      live_count <= live_count + (alloc_take ? 1 : 0) - ((pool_push && pool_push_counted) ? 1 : 0);
      pooled_count <= pooled_count + (pool_push ? 1 : 0) - (alloc_take ? 1 : 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || rebuild_take) begin
      cycles_waiting <= 0;
    end else if (!tables_ready) begin
      cycles_waiting <= cycles_waiting + 1;
    end else begin
      cycles_waiting <= 0;
    end
  end

  wire take_of_live = alloc_take && live_bits[alloc_label];
  wire take_not_pooled = alloc_take && !pooled_bits[alloc_label];
  wire push_duplicate = pool_push && pooled_bits[pool_push_label];
  wire free_of_dead = pool_push && pool_push_counted && !live_bits[pool_push_label];
  wire fill_of_live = pool_push && !pool_push_counted && live_bits[pool_push_label];
  wire [COUNT_WIDTH+1:0] pool_total = {2'b00, pool_stored} + pool_read_stage1 + pool_read_stage2 +
      pool_prefetch_count + pool_head_valid;

  // RESET
  // Each antecedent of a property over two edges also takes the sampled rst_n, because a
  // testbench may release a one-cycle reset at the edge that samples it low.
  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !alloc_valid && !row_end_ready && !rebuild_ready &&
      !tables_ready)
  else $error("csw_ccl_labels: ready or valid high while rst_n is low");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !alloc_valid && !row_end_ready && !rebuild_ready && !tables_ready && !init_done)
  else $error("csw_ccl_labels: output active in reset");

  fill_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) cycles_waiting < FILL_LIMIT || !filling)
  else $error("csw_ccl_labels: pool fill longer than %0d cycles", FILL_LIMIT);

  init_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && init_done |=> init_done)
  else $error("csw_ccl_labels: init_done fell");

  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) tables_ready |-> init_done)
  else $error("csw_ccl_labels: tables_ready before the first fill ended");

  // REQUESTS
  requests_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take || free_valid || merge_valid || row_end_valid || rebuild_valid || parent_rd_en
      |-> tables_ready)
  else $error("csw_ccl_labels: request while tables_ready is low");

  one_table_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_end_valid && rebuild_valid))
  else $error("csw_ccl_labels: row end and rebuild requested together");

  tables_busy_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (row_end_take || rebuild_take) |=> !tables_ready)
  else $error("csw_ccl_labels: tables_ready high the cycle after a request was taken");

  // ALLOCATION
  take_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid && !alloc_exhausted)
  else $error("csw_ccl_labels: label taken without alloc_valid or while exhausted");

  take_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) !take_of_live)
  else $error("csw_ccl_labels: label %0d allocated while live", alloc_label);

  take_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !take_not_pooled)
  else $error("csw_ccl_labels: label %0d allocated but not in the pool", alloc_label);

  head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && alloc_valid && !alloc_take && !rebuild_take |=> alloc_valid && $stable(
      alloc_label
  ))
  else $error("csw_ccl_labels: head label changed before it was taken");

  live_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pool_live == live_count)
  else $error("csw_ccl_labels: live count %0d, checker %0d", pool_live, live_count);

  exhausted_exact :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_exhausted == (live_count == LABELS))
  else $error("csw_ccl_labels: alloc_exhausted %0d with %0d live", alloc_exhausted, live_count);

  // FREES AND THE FIFO
  free_only_live :
  assert property (@(posedge clk) disable iff (!rst_n) !free_of_dead)
  else $error("csw_ccl_labels: label %0d freed while not live", pool_push_label);

  fill_only_dead :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_of_live)
  else $error("csw_ccl_labels: refill pushed live label %0d", pool_push_label);

  no_duplicate_push :
  assert property (@(posedge clk) disable iff (!rst_n) !push_duplicate)
  else $error("csw_ccl_labels: label %0d pushed twice", pool_push_label);

  no_walk_free_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> tables_ready)
  else $error("csw_ccl_labels: walk free while tables_ready is low");

  one_push_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_valid && (filling || release_push)))
  else $error("csw_ccl_labels: two frees in one cycle");

  store_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_stored <= LABELS && !(pool_store_push && !pool_read_issue && pool_stored == LABELS))
  else $error("csw_ccl_labels: label store overflow");

  store_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pool_read_issue |-> pool_stored != 0)
  else $error("csw_ccl_labels: label store read while empty");

  pool_holds_free_labels :
  assert property (@(posedge clk) disable iff (!rst_n)
      !filling |-> pool_total == LABELS - live_count && pooled_count == LABELS - live_count)
  else $error("csw_ccl_labels: pool holds %0d labels with %0d live", pool_total, live_count);

  full_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && filling ##1 rst_n && !filling |-> live_count == 0 && pooled_count == LABELS && pool_total == LABELS)
  else $error("csw_ccl_labels: pool not full after a fill");

  // MERGE LOG
  log_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> (merge_parity ? log_count1 : log_count0) < LABELS)
  else $error("csw_ccl_labels: merge log bank %0d overflow", merge_parity);

  log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) log_count0 <= LABELS && log_count1 <= LABELS)
  else $error("csw_ccl_labels: merge log count over %0d", LABELS);

  logs_empty_after_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rebuild_take |=> log_count0 == 0 && log_count1 == 0)
  else $error("csw_ccl_labels: merge log not emptied by a rebuild");

  // REPLAY
  // The replay writes the parent that its winner has once every earlier write
  // has landed, whatever the read latency hid.
  replay_root_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_write |-> replay_root == parent_shadow[replay_winner])
  else
    $error(
        "csw_ccl_labels: replay wrote %0d for winner %0d whose parent is %0d",
        replay_root,
        replay_winner,
        parent_shadow[replay_winner]
    );

  one_parent_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_write && take_write))
  else $error("csw_ccl_labels: replay and take write the parent table together");


  // COVER POINTS
  // Each cover property is also counted here and printed as a CSW_COVER line at the end of
  // the run, because the simulator reports no cover properties of its own.
  wire reach_replay_forwarded = replay_write && replay_forward;
  wire reach_free_label_in_transit = tables_ready && !alloc_exhausted && !alloc_valid;
  wire reach_rebuild_taken = rebuild_take;
  wire reach_pool_discard = pool_discarding && pool_prefetch_count != 0;
  wire reach_pool_discard_four = pool_discarding && pool_prefetch_count == 4;

  replay_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) reach_replay_forwarded);

  free_label_in_transit :
  cover property (@(posedge clk) disable iff (!rst_n) reach_free_label_in_transit);

  rebuild_taken :
  cover property (@(posedge clk) disable iff (!rst_n) reach_rebuild_taken);

  pool_discard :
  cover property (@(posedge clk) disable iff (!rst_n) reach_pool_discard);

  pool_discard_four :
  cover property (@(posedge clk) disable iff (!rst_n) reach_pool_discard_four);

  // COVER COUNTS
  int replay_forwarded_hits = 0;
  int free_label_in_transit_hits = 0;
  int rebuild_taken_hits = 0;
  int pool_discard_hits = 0;
  int pool_discard_four_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      replay_forwarded_hits <= replay_forwarded_hits + reach_replay_forwarded;
      free_label_in_transit_hits <= free_label_in_transit_hits + reach_free_label_in_transit;
      rebuild_taken_hits <= rebuild_taken_hits + reach_rebuild_taken;
      pool_discard_hits <= pool_discard_hits + reach_pool_discard;
      pool_discard_four_hits <= pool_discard_four_hits + reach_pool_discard_four;
    end
  end

  final begin
    $display("CSW_COVER %m replay_forwarded %0d free_label_in_transit %0d rebuild_taken %0d",
             replay_forwarded_hits, free_label_in_transit_hits, rebuild_taken_hits);
    $display("CSW_COVER %m pool_discard %0d pool_discard_four %0d", pool_discard_hits,
             pool_discard_four_hits);
  end

endmodule
