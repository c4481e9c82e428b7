// Run buffer and lookahead of the walk: previous-row runs with their class roots.
`include "csw_ccl_defs.vh"

module csw_ccl_walk_look #(
    parameter MAX_WIDTH = 4096,
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // ROW CONTROL
    input wire                         start,
    input wire [$clog2(MAX_WIDTH/2):0] start_count,
    input wire                         start_parity,
    input wire                         connect8,
    input wire                         tables_ok,

    // RUN BUFFER WRITE
    input wire                            wr_en,
    input wire                            wr_parity,
    input wire [ $clog2(MAX_WIDTH/2)-1:0] wr_index,
    input wire [`CSW_CCL_COORD_WIDTH-1:0] wr_start,
    input wire [`CSW_CCL_COORD_WIDTH-1:0] wr_end,
    input wire [      $clog2(LABELS)-1:0] wr_label,

    // LABEL TABLES
    output wire                           parent_rd_en,
    output wire [     $clog2(LABELS)-1:0] parent_rd_label,
    input  wire [     $clog2(LABELS)-1:0] parent_rd_root,
    output wire                           lastrun_rd_en,
    output wire                           lastrun_rd_parity,
    output wire [     $clog2(LABELS)-1:0] lastrun_rd_label,
    input  wire [$clog2(MAX_WIDTH/2)-1:0] lastrun_rd_index,

    // PREVIOUS-ROW RUNS
    input  wire                            pop,
    output wire                            b0_valid,
    output wire                            b0_done,
    output wire [`CSW_CCL_COORD_WIDTH-1:0] b0_start,
    output wire [`CSW_CCL_COORD_WIDTH-1:0] b0_end,
    output wire [  `CSW_CCL_COORD_WIDTH:0] b0_reach,
    output wire [      $clog2(LABELS)-1:0] b0_sor,
    output wire                            b0_last,
    output wire                            b1_valid,
    output wire                            b1_done,
    output wire [      $clog2(LABELS)-1:0] b1_sor,
    output wire                            b1_last,
    output wire                            b1_same,
    output wire                            first_valid,
    output wire [      $clog2(LABELS)-1:0] first_sor,
    output wire                            first_last
);

  localparam COORD_WIDTH = `CSW_CCL_COORD_WIDTH;
  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam INDEX_WIDTH = $clog2(MAX_WIDTH / 2);
  localparam COUNT_WIDTH = INDEX_WIDTH + 1;
  localparam RUN_DEPTH = MAX_WIDTH / 2;
  localparam RUN_WIDTH = 2 * COORD_WIDTH + LABEL_WIDTH;
  localparam HOLD_DEPTH = 4;
  localparam HOLD_COUNT_WIDTH = $clog2(HOLD_DEPTH + 1);
  localparam HOLD_WIDTH = 1 + 1 + INDEX_WIDTH + RUN_WIDTH;
  // Deep enough to cover the lookup latency at one run a cycle
  localparam QUEUE_DEPTH = 10;
  localparam QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  // Entry layout: {done, same, last, sor, reach, end, start}
  localparam ENTRY_WIDTH = 3 + LABEL_WIDTH + (COORD_WIDTH + 1) + 2 * COORD_WIDTH;

  // ISSUE STATE
  reg                          active_reg;
  reg                          done_issued_reg;
  reg  [      COUNT_WIDTH-1:0] index_reg;
  reg  [      COUNT_WIDTH-1:0] count_reg;
  reg                          parity_reg;
  reg  [QUEUE_COUNT_WIDTH-1:0] outstanding_reg;

  // LOOKUP STAGES
  reg                          read1_valid_reg;
  reg                          read1_done_reg;
  reg                          read1_parity_reg;
  reg  [      INDEX_WIDTH-1:0] read1_index_reg;
  reg                          read2_valid_reg;
  reg                          read2_done_reg;
  reg                          read2_parity_reg;
  reg  [      INDEX_WIDTH-1:0] read2_index_reg;
  reg                          parent1_valid_reg;
  reg                          parent2_valid_reg;
  reg                          lastrun1_valid_reg;
  reg                          lastrun2_valid_reg;
  reg                          parent1_done_reg;
  reg                          parent2_done_reg;
  reg                          lastrun1_done_reg;
  reg                          lastrun2_done_reg;
  reg                          parent1_parity_reg;
  reg                          parent2_parity_reg;
  reg  [      INDEX_WIDTH-1:0] parent1_index_reg;
  reg  [      INDEX_WIDTH-1:0] parent2_index_reg;
  reg  [      INDEX_WIDTH-1:0] lastrun1_index_reg;
  reg  [      INDEX_WIDTH-1:0] lastrun2_index_reg;
  reg  [    2*COORD_WIDTH-1:0] parent1_span_reg;
  reg  [    2*COORD_WIDTH-1:0] parent2_span_reg;
  reg  [    2*COORD_WIDTH-1:0] lastrun1_span_reg;
  reg  [    2*COORD_WIDTH-1:0] lastrun2_span_reg;
  reg  [      LABEL_WIDTH-1:0] lastrun1_root_reg;
  reg  [      LABEL_WIDTH-1:0] lastrun2_root_reg;

  // QUEUE
  reg  [      ENTRY_WIDTH-1:0] entry_reg          [0:QUEUE_DEPTH-1];
  reg  [QUEUE_COUNT_WIDTH-1:0] queue_count_reg;
  reg                          previous_valid_reg;
  reg  [      LABEL_WIDTH-1:0] previous_root_reg;

  wire                         issue_room;
  wire                         issue_read;
  wire                         issue_done;
  wire                         issue;
  wire [        RUN_WIDTH-1:0] bank0_data;
  wire [        RUN_WIDTH-1:0] bank1_data;
  wire [        RUN_WIDTH-1:0] read_data;
  wire                         hold_push_ready;
  wire                         hold_valid;
  wire                         hold_pop;
  wire [       HOLD_WIDTH-1:0] hold_data;
  wire [ HOLD_COUNT_WIDTH-1:0] hold_count;
  wire                         hold_done;
  wire                         hold_parity;
  wire [      INDEX_WIDTH-1:0] hold_index;
  wire [    2*COORD_WIDTH-1:0] hold_span;
  wire [      LABEL_WIDTH-1:0] hold_label;
  wire                         queue_push;
  wire [      ENTRY_WIDTH-1:0] queue_entry;
  wire [      COORD_WIDTH-1:0] push_end;
  wire                         push_last;
  wire                         push_same;
  wire [QUEUE_COUNT_WIDTH-1:0] queue_kept;

  // ISSUE
  // Every issued entry has a queue slot waiting for it, and the hold FIFO has room for every
  // read in flight, so that reads may run ahead of the table lookups.
  assign issue_room = (outstanding_reg < QUEUE_DEPTH) &&
      ({1'b0, hold_count} + {2'b00, read1_valid_reg} + {2'b00, read2_valid_reg} < HOLD_DEPTH);
  assign issue_read = active_reg && !done_issued_reg && (index_reg != count_reg) && issue_room;
  assign issue_done = active_reg && !done_issued_reg && (index_reg == count_reg) && issue_room;
  assign issue = (issue_read || issue_done) && !flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg      <= 1'b0;
      done_issued_reg <= 1'b0;
      index_reg       <= {COUNT_WIDTH{1'b0}};
      count_reg       <= {COUNT_WIDTH{1'b0}};
      parity_reg      <= 1'b0;
    end else if (start) begin
      active_reg      <= 1'b1;
      done_issued_reg <= 1'b0;
      index_reg       <= {COUNT_WIDTH{1'b0}};
      count_reg       <= start_count;
      parity_reg      <= start_parity;
    end else begin
      if (issue_read) begin
        index_reg <= index_reg + 1'b1;
      end
      if (issue_done) begin
        done_issued_reg <= 1'b1;
        active_reg      <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_reg <= {QUEUE_COUNT_WIDTH{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(QUEUE_COUNT_WIDTH - 1) {1'b0}}, issue} -
          {{(QUEUE_COUNT_WIDTH - 1) {1'b0}}, pop};
    end
  end

  // RUN BUFFER
  // One bank per row parity: the walk writes the current row's bank while the lookahead
  // reads the other, so each one-port bank sees one access a cycle.
  csw_ram_1rw #(
      .WIDTH(RUN_WIDTH),
      .DEPTH(RUN_DEPTH)
  ) u_bank0 (
      .clk(clk),
      .en((wr_en && !wr_parity) || (issue_read && !parity_reg)),
      .wr(wr_en && !wr_parity),
      .addr((wr_en && !wr_parity) ? wr_index : index_reg[INDEX_WIDTH-1:0]),
      .wr_data({wr_start, wr_end, wr_label}),
      .rd_data(bank0_data)
  );

  csw_ram_1rw #(
      .WIDTH(RUN_WIDTH),
      .DEPTH(RUN_DEPTH)
  ) u_bank1 (
      .clk(clk),
      .en((wr_en && wr_parity) || (issue_read && parity_reg)),
      .wr(wr_en && wr_parity),
      .addr((wr_en && wr_parity) ? wr_index : index_reg[INDEX_WIDTH-1:0]),
      .wr_data({wr_start, wr_end, wr_label}),
      .rd_data(bank1_data)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= issue;
      read2_valid_reg <= read1_valid_reg;
    end
  end

  always @(posedge clk) begin
    read1_done_reg   <= issue_done;
    read1_parity_reg <= parity_reg;
    read1_index_reg  <= index_reg[INDEX_WIDTH-1:0];
    read2_done_reg   <= read1_done_reg;
    read2_parity_reg <= read1_parity_reg;
    read2_index_reg  <= read1_index_reg;
  end

  assign read_data = read2_parity_reg ? bank1_data : bank0_data;

  // HOLD FIFO
  // Runs wait here until the end-of-row work of the previous row has landed.
  csw_fifo #(
      .WIDTH(HOLD_WIDTH),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n && !flush),
      .push_valid(read2_valid_reg),
      .push_ready(hold_push_ready),
      .push_data({read2_done_reg, read2_parity_reg, read2_index_reg, read_data}),
      .pop_valid(hold_valid),
      .pop_ready(hold_pop),
      .pop_data(hold_data),
      .count(hold_count)
  );

  assign {hold_done, hold_parity, hold_index, hold_span, hold_label} = hold_data;
  assign hold_pop = hold_valid && tables_ok;

  // PARENT LOOKUP
  assign parent_rd_en = hold_pop && !hold_done;
  assign parent_rd_label = hold_label;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      parent1_valid_reg  <= 1'b0;
      parent2_valid_reg  <= 1'b0;
      lastrun1_valid_reg <= 1'b0;
      lastrun2_valid_reg <= 1'b0;
    end else begin
      parent1_valid_reg  <= hold_pop;
      parent2_valid_reg  <= parent1_valid_reg;
      lastrun1_valid_reg <= parent2_valid_reg;
      lastrun2_valid_reg <= lastrun1_valid_reg;
    end
  end

  always @(posedge clk) begin
    parent1_done_reg   <= hold_done;
    parent1_parity_reg <= hold_parity;
    parent1_index_reg  <= hold_index;
    parent1_span_reg   <= hold_span;
    parent2_done_reg   <= parent1_done_reg;
    parent2_parity_reg <= parent1_parity_reg;
    parent2_index_reg  <= parent1_index_reg;
    parent2_span_reg   <= parent1_span_reg;
    lastrun1_done_reg  <= parent2_done_reg;
    lastrun1_index_reg <= parent2_index_reg;
    lastrun1_span_reg  <= parent2_span_reg;
    lastrun1_root_reg  <= parent_rd_root;
    lastrun2_done_reg  <= lastrun1_done_reg;
    lastrun2_index_reg <= lastrun1_index_reg;
    lastrun2_span_reg  <= lastrun1_span_reg;
    lastrun2_root_reg  <= lastrun1_root_reg;
  end

  // LAST-RUN LOOKUP
  assign lastrun_rd_en = parent2_valid_reg && !parent2_done_reg;
  assign lastrun_rd_parity = parent2_parity_reg;
  assign lastrun_rd_label = parent_rd_root;

  // QUEUE
  assign push_end = lastrun2_span_reg[COORD_WIDTH-1:0];
  assign push_last = (lastrun_rd_index == lastrun2_index_reg);
  assign push_same = previous_valid_reg && (lastrun2_root_reg == previous_root_reg);
  assign queue_push = lastrun2_valid_reg;
  assign queue_entry = {
    lastrun2_done_reg,
    push_same,
    push_last,
    lastrun2_root_reg,
    {1'b0, push_end} + {{COORD_WIDTH{1'b0}}, connect8},
    push_end,
    lastrun2_span_reg[2*COORD_WIDTH-1:COORD_WIDTH]
  };
  assign queue_kept = queue_count_reg - {{(QUEUE_COUNT_WIDTH - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_count_reg <= {QUEUE_COUNT_WIDTH{1'b0}};
    end else begin
      queue_count_reg <= queue_kept + {{(QUEUE_COUNT_WIDTH - 1) {1'b0}}, queue_push};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      previous_valid_reg <= 1'b0;
    end else if (queue_push) begin
      previous_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      previous_root_reg <= lastrun2_root_reg;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_slot
      localparam [QUEUE_COUNT_WIDTH-1:0] SLOT = slot;

      always @(posedge clk) begin
        if (queue_kept == SLOT) begin
          entry_reg[slot] <= queue_entry;
        end else if (pop && slot < QUEUE_DEPTH - 1) begin
          entry_reg[slot] <= entry_reg[(slot+1)%QUEUE_DEPTH];
        end
      end
    end
  endgenerate

  assign b0_valid = (queue_count_reg != {QUEUE_COUNT_WIDTH{1'b0}});
  assign {b0_done, b0_last, b0_sor, b0_reach, b0_end, b0_start} = {
    entry_reg[0][ENTRY_WIDTH-1], entry_reg[0][ENTRY_WIDTH-3:0]
  };
  assign b1_valid = (queue_count_reg > 1);
  assign {b1_done, b1_same, b1_last, b1_sor} = entry_reg[1][ENTRY_WIDTH-1-:(3+LABEL_WIDTH)];

  // The first entry of a row enters an empty queue, since the walk keeps the next entry
  // queued before it takes one.
  assign first_valid = queue_push && (queue_kept == {QUEUE_COUNT_WIDTH{1'b0}}) &&
      !lastrun2_done_reg;
  assign first_sor = lastrun2_root_reg;
  assign first_last = push_last;

  // The issue rule keeps room for every read in flight, which the bound checker asserts.
  wire unused_hold_ready = hold_push_ready;

endmodule
