// Label pool, parent table, last-run index and merge log of the union-find walk.
module csw_ccl_labels #(
    parameter MAX_WIDTH = 4096,
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION
    output wire                      alloc_valid,
    output wire [$clog2(LABELS)-1:0] alloc_label,
    output wire                      alloc_exhausted,
    input  wire                      alloc_take,

    // COMPLETED ROOTS
    input wire                      free_valid,
    input wire [$clog2(LABELS)-1:0] free_label,

    // PARENT LOOKUP
    input  wire                      parent_rd_en,
    input  wire [$clog2(LABELS)-1:0] parent_rd_label,
    output wire [$clog2(LABELS)-1:0] parent_rd_root,

    // LAST-RUN INDEX
    input  wire                           lastrun_rd_en,
    input  wire                           lastrun_rd_parity,
    input  wire [     $clog2(LABELS)-1:0] lastrun_rd_label,
    output wire [$clog2(MAX_WIDTH/2)-1:0] lastrun_rd_index,
    input  wire                           lastrun_wr_en,
    input  wire                           lastrun_wr_parity,
    input  wire [     $clog2(LABELS)-1:0] lastrun_wr_label,
    input  wire [$clog2(MAX_WIDTH/2)-1:0] lastrun_wr_index,

    // MERGE LOG
    input wire                      merge_valid,
    input wire                      merge_parity,
    input wire [$clog2(LABELS)-1:0] merge_loser,
    input wire [$clog2(LABELS)-1:0] merge_winner,

    // ROW END AND REBUILD
    input  wire row_end_valid,
    input  wire row_end_parity,
    output wire row_end_ready,
    input  wire rebuild_valid,
    output wire rebuild_ready,
    output wire tables_ready,
    output wire init_done
);

  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam RUN_INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam COUNT_WIDTH = LABEL_WIDTH + 1;
  localparam ENTRY_WIDTH = 2 * LABEL_WIDTH;
  localparam [LABEL_WIDTH-1:0] LAST_LABEL = LABELS[LABEL_WIDTH-1:0] - 1'b1;

  localparam [1:0] ST_FILL = 2'd0;
  localparam [1:0] ST_IDLE = 2'd1;
  localparam [1:0] ST_ROW_END = 2'd2;

  reg  [            1:0] state_reg;
  reg  [            1:0] state_next;
  reg  [LABEL_WIDTH-1:0] fill_label_reg;
  reg                    init_done_reg;
  reg                    row_parity_reg;

  wire                   idle = (state_reg == ST_IDLE);
  wire                   rebuild_take = idle && rebuild_valid;
  wire                   row_end_take = idle && row_end_valid && !rebuild_valid;

  // MERGE LOG BANKS
  // Bank b holds the unions of the last walked row of parity b as {loser, winner}.
  reg  [COUNT_WIDTH-1:0] log_count_reg                                          [0:1];
  wire [COUNT_WIDTH-1:0] log_count_next                                         [0:1];
  wire [ENTRY_WIDTH-1:0] log_rd_data                                            [0:1];
  wire [LABEL_WIDTH-1:0] replay_rd_addr;
  wire [LABEL_WIDTH-1:0] release_rd_addr;
  wire                   replay_rd_en;
  wire                   release_rd_en;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_log
      wire log_write = merge_valid && (merge_parity == bank);
      wire is_replay_bank = (row_parity_reg == bank);

      // A row end empties the bank of the row before, whose losers it releases.
      assign log_count_next[bank] =
          rebuild_take ? {COUNT_WIDTH{1'b0}} :
          (row_end_take && (row_end_parity != bank)) ? {COUNT_WIDTH{1'b0}} :
          log_count_reg[bank] + {{(COUNT_WIDTH - 1) {1'b0}}, log_write};

      always @(posedge clk) begin
        if (!rst_n) begin
          log_count_reg[bank] <= {COUNT_WIDTH{1'b0}};
        end else begin
          log_count_reg[bank] <= log_count_next[bank];
        end
      end

      csw_ram_1r1w #(
          .WIDTH(ENTRY_WIDTH),
          .DEPTH(LABELS)
      ) u_log (
          .clk(clk),
          .rd_en(is_replay_bank ? replay_rd_en : release_rd_en),
          .rd_addr(is_replay_bank ? replay_rd_addr : release_rd_addr),
          .rd_data(log_rd_data[bank]),
          .wr_en(log_write),
          .wr_addr(log_count_reg[bank][LABEL_WIDTH-1:0]),
          .wr_data({merge_loser, merge_winner}),
          .wr_mask({ENTRY_WIDTH{1'b1}})
      );
    end
  endgenerate

  wire [ENTRY_WIDTH-1:0] replay_entry = row_parity_reg ? log_rd_data[1] : log_rd_data[0];
  wire [LABEL_WIDTH-1:0] release_loser = row_parity_reg ?
      log_rd_data[0][ENTRY_WIDTH-1:LABEL_WIDTH] : log_rd_data[1][ENTRY_WIDTH-1:LABEL_WIDTH];

  // REPLAY READS
  // The replay bank is read from its last entry down, the other bank from its first up.
  reg [COUNT_WIDTH-1:0] replay_left_reg;
  reg [LABEL_WIDTH-1:0] replay_index_reg;
  reg [COUNT_WIDTH-1:0] release_left_reg;
  reg [LABEL_WIDTH-1:0] release_index_reg;
  reg replay_log1_reg;
  reg replay_log2_reg;
  reg release_log1_reg;
  reg release_log2_reg;

  assign replay_rd_en    = (state_reg == ST_ROW_END) && (replay_left_reg != {COUNT_WIDTH{1'b0}});
  assign replay_rd_addr  = replay_index_reg;
  assign release_rd_en   = (state_reg == ST_ROW_END) && (release_left_reg != {COUNT_WIDTH{1'b0}});
  assign release_rd_addr = release_index_reg;

  wire [COUNT_WIDTH-1:0] replay_count = row_end_parity ? log_count_next[1] : log_count_next[0];
  wire [COUNT_WIDTH-1:0] release_count = row_end_parity ? log_count_reg[0] : log_count_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_left_reg  <= {COUNT_WIDTH{1'b0}};
      release_left_reg <= {COUNT_WIDTH{1'b0}};
      replay_log1_reg  <= 1'b0;
      replay_log2_reg  <= 1'b0;
      release_log1_reg <= 1'b0;
      release_log2_reg <= 1'b0;
    end else begin
      if (row_end_take) begin
        replay_left_reg  <= replay_count;
        release_left_reg <= release_count;
      end else begin
        if (replay_rd_en) begin
          replay_left_reg <= replay_left_reg - 1'b1;
        end
        if (release_rd_en) begin
          release_left_reg <= release_left_reg - 1'b1;
        end
      end
      replay_log1_reg  <= replay_rd_en;
      replay_log2_reg  <= replay_log1_reg;
      release_log1_reg <= release_rd_en;
      release_log2_reg <= release_log1_reg;
    end
  end

  always @(posedge clk) begin
    if (row_end_take) begin
      row_parity_reg    <= row_end_parity;
      replay_index_reg  <= replay_count[LABEL_WIDTH-1:0] - 1'b1;
      release_index_reg <= {LABEL_WIDTH{1'b0}};
    end else begin
      if (replay_rd_en) begin
        replay_index_reg <= replay_index_reg - 1'b1;
      end
      if (release_rd_en) begin
        release_index_reg <= release_index_reg + 1'b1;
      end
    end
  end

  // REPLAY PIPELINE
  // An entry reads parent[winner] as soon as it leaves the log and writes
  // parent[loser] two cycles later. That read misses the writes of the two
  // entries ahead of it, so their results are forwarded by loser.
  reg parent_stage1_reg;
  reg parent_stage2_reg;
  reg [LABEL_WIDTH-1:0] loser1_reg;
  reg [LABEL_WIDTH-1:0] winner1_reg;
  reg [LABEL_WIDTH-1:0] loser2_reg;
  reg [LABEL_WIDTH-1:0] winner2_reg;
  reg written1_reg;
  reg [LABEL_WIDTH-1:0] written1_loser_reg;
  reg [LABEL_WIDTH-1:0] written1_root_reg;
  reg written2_reg;
  reg [LABEL_WIDTH-1:0] written2_loser_reg;
  reg [LABEL_WIDTH-1:0] written2_root_reg;

  wire [LABEL_WIDTH-1:0] entry_loser = replay_entry[ENTRY_WIDTH-1:LABEL_WIDTH];
  wire [LABEL_WIDTH-1:0] entry_winner = replay_entry[LABEL_WIDTH-1:0];
  wire [LABEL_WIDTH-1:0] parent_rd_data;

  wire replay_write = parent_stage2_reg;
  wire forward1 = written1_reg && (written1_loser_reg == winner2_reg);
  wire forward2 = written2_reg && (written2_loser_reg == winner2_reg);
  wire [LABEL_WIDTH-1:0] replay_root = forward1 ? written1_root_reg :
      forward2 ? written2_root_reg : parent_rd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      parent_stage1_reg <= 1'b0;
      parent_stage2_reg <= 1'b0;
      written1_reg      <= 1'b0;
      written2_reg      <= 1'b0;
    end else begin
      parent_stage1_reg <= replay_log2_reg;
      parent_stage2_reg <= parent_stage1_reg;
      written1_reg      <= replay_write;
      written2_reg      <= written1_reg;
    end
  end

  always @(posedge clk) begin
    loser1_reg         <= entry_loser;
    winner1_reg        <= entry_winner;
    loser2_reg         <= loser1_reg;
    winner2_reg        <= winner1_reg;
    written1_loser_reg <= loser2_reg;
    written1_root_reg  <= replay_root;
    written2_loser_reg <= written1_loser_reg;
    written2_root_reg  <= written1_root_reg;
  end

  // PARENT TABLE
  // A taken label is written to itself a cycle later, before any replay read can reach it.
  reg                   take_write_reg;
  reg [LABEL_WIDTH-1:0] take_label_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_write_reg <= 1'b0;
    end else begin
      take_write_reg <= alloc_take;
    end
  end

  always @(posedge clk) begin
    take_label_reg <= alloc_label;
  end

  wire                   parent_wr_en = replay_write || take_write_reg;
  wire [LABEL_WIDTH-1:0] parent_wr_label = replay_write ? loser2_reg : take_label_reg;
  wire [LABEL_WIDTH-1:0] parent_wr_root = replay_write ? replay_root : take_label_reg;

  csw_ram_1r1w #(
      .WIDTH(LABEL_WIDTH),
      .DEPTH(LABELS)
  ) u_parent (
      .clk(clk),
      .rd_en(replay_log2_reg || parent_rd_en),
      .rd_addr(replay_log2_reg ? entry_winner : parent_rd_label),
      .rd_data(parent_rd_data),
      .wr_en(parent_wr_en),
      .wr_addr(parent_wr_label),
      .wr_data(parent_wr_root),
      .wr_mask({LABEL_WIDTH{1'b1}})
  );

  assign parent_rd_root = parent_rd_data;

  // LAST-RUN INDEX
  // Both parity banks share one word per label and are written under a mask.
  reg lastrun_parity1_reg;
  reg lastrun_parity2_reg;
  wire [2*RUN_INDEX_WIDTH-1:0] lastrun_rd_word;

  always @(posedge clk) begin
    lastrun_parity1_reg <= lastrun_rd_parity;
    lastrun_parity2_reg <= lastrun_parity1_reg;
  end

  csw_ram_1r1w #(
      .WIDTH(2 * RUN_INDEX_WIDTH),
      .DEPTH(LABELS)
  ) u_lastrun (
      .clk(clk),
      .rd_en(lastrun_rd_en),
      .rd_addr(lastrun_rd_label),
      .rd_data(lastrun_rd_word),
      .wr_en(lastrun_wr_en),
      .wr_addr(lastrun_wr_label),
      .wr_data({lastrun_wr_index, lastrun_wr_index}),
      .wr_mask({{RUN_INDEX_WIDTH{lastrun_wr_parity}}, {RUN_INDEX_WIDTH{!lastrun_wr_parity}}})
  );

  assign lastrun_rd_index = lastrun_parity2_reg ? lastrun_rd_word[2*RUN_INDEX_WIDTH-1:RUN_INDEX_WIDTH] :
      lastrun_rd_word[RUN_INDEX_WIDTH-1:0];

  // FREE-LABEL POOL
  // Completed roots, released losers and the refill share the push port, and
  // never meet because the walk frees nothing while the tables are busy.
  wire release_push = release_log2_reg;
  wire filling = (state_reg == ST_FILL);
  wire pool_push = filling || release_push || free_valid;
  wire [LABEL_WIDTH-1:0] pool_push_label = filling ? fill_label_reg :
      release_push ? release_loser : free_label;

  csw_ccl_labels_pool #(
      .LABELS(LABELS)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .clear(rebuild_take),
      .push_valid(pool_push),
      .push_counted(!filling),
      .push_label(pool_push_label),
      .alloc_valid(alloc_valid),
      .alloc_label(alloc_label),
      .alloc_exhausted(alloc_exhausted),
      .alloc_take(alloc_take)
  );

  // CONTROL
  // Row-end work is over once nothing is left to read and the writes still in
  // the pipeline land in this cycle.
  wire row_end_last = (replay_left_reg == {COUNT_WIDTH{1'b0}}) &&
      (release_left_reg == {COUNT_WIDTH{1'b0}}) && !replay_log1_reg && !replay_log2_reg &&
      !parent_stage1_reg && !release_log1_reg;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_FILL: begin
        if (fill_label_reg == LAST_LABEL) begin
          state_next = ST_IDLE;
        end
      end

      ST_IDLE: begin
        if (rebuild_take) begin
          state_next = ST_FILL;
        end else if (row_end_take) begin
          state_next = ST_ROW_END;
        end
      end

      ST_ROW_END: begin
        if (row_end_last) begin
          state_next = ST_IDLE;
        end
      end

      default: state_next = ST_FILL;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_FILL;
      fill_label_reg <= {LABEL_WIDTH{1'b0}};
      init_done_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (rebuild_take) begin
        fill_label_reg <= {LABEL_WIDTH{1'b0}};
      end else if (filling) begin
        fill_label_reg <= fill_label_reg + 1'b1;
      end
      if (filling && (fill_label_reg == LAST_LABEL)) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign row_end_ready = idle && rst_n;
  assign rebuild_ready = idle && rst_n;
  assign tables_ready  = idle && rst_n;
  assign init_done     = init_done_reg;

endmodule
