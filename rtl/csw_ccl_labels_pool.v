// Free-label FIFO with a prefetched head and the live-label count.
module csw_ccl_labels_pool #(
    parameter LABELS = 1024
) (
    input wire clk,
    input wire rst_n,

    // REFILL
    input wire clear,

    // FREED LABELS
    input wire                      push_valid,
    input wire                      push_counted,  // a live label, so the live count falls
    input wire [$clog2(LABELS)-1:0] push_label,

    // HEAD
    output wire                      alloc_valid,
    output wire [$clog2(LABELS)-1:0] alloc_label,
    output wire                      alloc_exhausted,
    input  wire                      alloc_take
);

  localparam LABEL_WIDTH = $clog2(LABELS);
  localparam COUNT_WIDTH = LABEL_WIDTH + 1;
  localparam PREFETCH_DEPTH = 4;
  localparam PREFETCH_COUNT_WIDTH = 3;
  localparam [LABEL_WIDTH-1:0] LAST_SLOT = LABELS[LABEL_WIDTH-1:0] - 1'b1;
  localparam [COUNT_WIDTH-1:0] ALL_LABELS = LABELS[COUNT_WIDTH-1:0];
  localparam [PREFETCH_COUNT_WIDTH-1:0] PREFETCH_LIMIT = PREFETCH_DEPTH;

  reg [LABEL_WIDTH-1:0] write_slot_reg;
  reg [LABEL_WIDTH-1:0] read_slot_reg;
  reg [COUNT_WIDTH-1:0] stored_reg;  // written and not yet read
  reg read_stage1_reg;
  reg read_stage2_reg;
  reg head_valid_reg;
  reg [LABEL_WIDTH-1:0] head_label_reg;
  reg [COUNT_WIDTH-1:0] live_reg;
  reg exhausted_reg;
  reg discard_reg;  // stale prefetch entries after a clear

  wire prefetch_ready;
  wire prefetch_valid;
  wire [LABEL_WIDTH-1:0] prefetch_label;
  wire [PREFETCH_COUNT_WIDTH-1:0] prefetch_count;
  wire [LABEL_WIDTH-1:0] store_rd_data;

  // ROUTING BY AGE
  // Labels leave in push order. A push skips the RAM only when nothing older is
  // stored or in flight, which lets a label freed in one cycle be allocated in
  // the next when the pool was empty.
  wire head_open = !head_valid_reg || alloc_take;
  wire arrival = read_stage2_reg;
  wire behind_empty = !read_stage1_reg && !read_stage2_reg && (stored_reg == {COUNT_WIDTH{1'b0}});

  wire head_from_prefetch = head_open && prefetch_valid && !discard_reg;
  wire head_from_arrival = head_open && !prefetch_valid && arrival;
  wire head_from_push = head_open && !prefetch_valid && behind_empty && push_valid && !discard_reg;

  wire prefetch_from_arrival = arrival && !head_from_arrival;
  wire prefetch_from_push = push_valid && behind_empty && !head_from_push && prefetch_ready &&
      !discard_reg;
  wire prefetch_push = prefetch_from_arrival || prefetch_from_push;
  wire [LABEL_WIDTH-1:0] prefetch_push_label = prefetch_from_arrival ? store_rd_data : push_label;
  wire prefetch_pop = head_from_prefetch || (discard_reg && prefetch_valid);

  wire store_push = push_valid && !head_from_push && !prefetch_from_push;

  wire [PREFETCH_COUNT_WIDTH-1:0] prefetch_claimed =
      prefetch_count + {{(PREFETCH_COUNT_WIDTH - 1) {1'b0}}, read_stage1_reg} +
      {{(PREFETCH_COUNT_WIDTH - 1) {1'b0}}, read_stage2_reg};
  wire read_issue = (stored_reg != {COUNT_WIDTH{1'b0}}) && !discard_reg &&
      (prefetch_claimed < PREFETCH_LIMIT);

  // PREFETCH QUEUE
  csw_fifo #(
      .WIDTH(LABEL_WIDTH),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(prefetch_push),
      .push_ready(prefetch_ready),
      .push_data(prefetch_push_label),
      .pop_valid(prefetch_valid),
      .pop_ready(prefetch_pop),
      .pop_data(prefetch_label),
      .count(prefetch_count)
  );

  // LABEL STORE
  csw_ram_1r1w #(
      .WIDTH(LABEL_WIDTH),
      .DEPTH(LABELS)
  ) u_store (
      .clk(clk),
      .rd_en(read_issue),
      .rd_addr(read_slot_reg),
      .rd_data(store_rd_data),
      .wr_en(store_push),
      .wr_addr(write_slot_reg),
      .wr_data(push_label),
      .wr_mask({LABEL_WIDTH{1'b1}})
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_slot_reg  <= {LABEL_WIDTH{1'b0}};
      read_slot_reg   <= {LABEL_WIDTH{1'b0}};
      stored_reg      <= {COUNT_WIDTH{1'b0}};
      read_stage1_reg <= 1'b0;
      read_stage2_reg <= 1'b0;
    end else begin
      if (store_push) begin
        write_slot_reg <= (write_slot_reg == LAST_SLOT) ? {LABEL_WIDTH{1'b0}} :
            write_slot_reg + 1'b1;
      end
      if (read_issue) begin
        read_slot_reg <= (read_slot_reg == LAST_SLOT) ? {LABEL_WIDTH{1'b0}} : read_slot_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{(COUNT_WIDTH - 1) {1'b0}}, store_push} -
          {{(COUNT_WIDTH - 1) {1'b0}}, read_issue};
      read_stage1_reg <= read_issue;
      read_stage2_reg <= read_stage1_reg;
    end
  end

  // HEAD REGISTER
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid_reg <= 1'b0;
    end else if (head_open) begin
      head_valid_reg <= head_from_prefetch || head_from_arrival || head_from_push;
    end
  end

  always @(posedge clk) begin
    if (head_open) begin
      if (head_from_prefetch) begin
        head_label_reg <= prefetch_label;
      end else if (head_from_arrival) begin
        head_label_reg <= store_rd_data;
      end else begin
        head_label_reg <= push_label;
      end
    end
  end

  // Stale entries of the prefetch queue are popped and dropped, at most four cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      discard_reg <= 1'b0;
    end else if (clear) begin
      discard_reg <= 1'b1;
    end else if (prefetch_count == {PREFETCH_COUNT_WIDTH{1'b0}}) begin
      discard_reg <= 1'b0;
    end
  end

  // LIVE COUNT
  wire [COUNT_WIDTH-1:0] live_next = live_reg + {{(COUNT_WIDTH - 1) {1'b0}}, alloc_take} -
      {{(COUNT_WIDTH - 1) {1'b0}}, push_valid && push_counted};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      live_reg      <= {COUNT_WIDTH{1'b0}};
      exhausted_reg <= 1'b0;
    end else begin
      live_reg      <= live_next;
      exhausted_reg <= (live_next == ALL_LABELS);
    end
  end

  assign alloc_valid     = head_valid_reg && rst_n;
  assign alloc_label     = head_label_reg;
  assign alloc_exhausted = exhausted_reg;

endmodule
