// Open-class stack of the walk, its top entries in flops and the rest in a RAM.
module csw_ccl_walk_stack #(
    parameter LABEL_WIDTH = 10,
    parameter DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // OPERATIONS
    input wire                   push,
    input wire [LABEL_WIDTH-1:0] push_sor,
    input wire [LABEL_WIDTH-1:0] push_cur,
    input wire                   push_touched,
    input wire                   pop,
    input wire                   mark_top,

    // TOP ENTRY
    output wire                       top_valid,
    output wire [    LABEL_WIDTH-1:0] top_sor,
    output wire [    LABEL_WIDTH-1:0] top_cur,
    output wire                       top_touched,
    output wire [$clog2(DEPTH+1)-1:0] depth
);

  localparam CACHE = 4;
  localparam ENTRY_WIDTH = 2 * LABEL_WIDTH + 1;
  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam DEPTH_WIDTH = $clog2(DEPTH + 1);
  localparam POSITION_WIDTH = DEPTH_WIDTH + 1;  // wider than the cache count for DEPTH >= 4
  localparam CACHED_WIDTH = $clog2(CACHE + 1);

  // Entry layout: {sor, cur, touched}
  reg  [   ENTRY_WIDTH-1:0] cache_reg          [0:CACHE-1];
  reg  [  CACHED_WIDTH-1:0] cached_reg;
  reg  [POSITION_WIDTH-1:0] depth_reg;
  reg                       fetch1_valid_reg;
  reg  [    ADDR_WIDTH-1:0] fetch1_addr_reg;
  reg                       fetch2_valid_reg;
  reg  [    ADDR_WIDTH-1:0] fetch2_addr_reg;

  wire [   ENTRY_WIDTH-1:0] push_entry;
  wire [   ENTRY_WIDTH-1:0] marked_entry;
  wire [   ENTRY_WIDTH-1:0] fetch_data;
  wire [  CACHED_WIDTH-1:0] in_flight;
  wire [POSITION_WIDTH-1:0] held;
  wire                      fetch_issue;
  // Positions carry a spare top bit beyond the RAM address
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POSITION_WIDTH-1:0] fetch_position;
  wire [POSITION_WIDTH-1:0] ram_write_position;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    ADDR_WIDTH-1:0] fetch_addr;
  wire [  CACHED_WIDTH-1:0] cached_after_op;
  wire [POSITION_WIDTH-1:0] depth_after_op;
  wire [POSITION_WIDTH-1:0] bottom_after_op;
  wire                      fetch_accept;
  wire                      ram_write;
  wire [    ADDR_WIDTH-1:0] ram_write_addr;
  wire [   ENTRY_WIDTH-1:0] ram_write_data;

  assign push_entry = {push_sor, push_cur, push_touched};
  assign marked_entry = {cache_reg[0][ENTRY_WIDTH-1:1], 1'b1};

  assign top_valid = (depth_reg != {POSITION_WIDTH{1'b0}});
  assign top_sor = cache_reg[0][ENTRY_WIDTH-1-:LABEL_WIDTH];
  assign top_cur = cache_reg[0][LABEL_WIDTH:1];
  assign top_touched = cache_reg[0][0];
  assign depth = depth_reg[DEPTH_WIDTH-1:0];

  // REFILL
  // Entries below the cached ones are fetched one a cycle while the cache, counting the
  // fetches in flight, has room. The address uses the counts before this cycle's push or
  // pop, which leave the cache bottom in place unless a push finds the cache full, and then
  // no fetch is issued. With one pop a cycle at most, this keeps the top entry cached
  // whenever the stack holds one, so the walk never waits for the RAM.
  assign in_flight = {{(CACHED_WIDTH - 1) {1'b0}}, fetch1_valid_reg} +
      {{(CACHED_WIDTH - 1) {1'b0}}, fetch2_valid_reg};
  assign held = {{(POSITION_WIDTH - CACHED_WIDTH) {1'b0}}, cached_reg + in_flight};
  assign fetch_issue = !clear && (cached_reg + in_flight < CACHE) && (depth_reg > held);
  assign fetch_position = depth_reg - held - 1'b1;
  assign fetch_addr = fetch_position[ADDR_WIDTH-1:0];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch1_valid_reg <= 1'b0;
      fetch2_valid_reg <= 1'b0;
    end else begin
      fetch1_valid_reg <= fetch_issue;
      fetch2_valid_reg <= fetch1_valid_reg;
    end
  end

  always @(posedge clk) begin
    fetch1_addr_reg <= fetch_addr;
    fetch2_addr_reg <= fetch1_addr_reg;
  end

  // A fetched entry joins the cache only when it lies just below the cache bottom after this
  // cycle's operation and the cache has room; otherwise the RAM still holds it.
  assign cached_after_op = pop ? cached_reg - 1'b1 :
      (push && cached_reg != CACHE[CACHED_WIDTH-1:0]) ? cached_reg + 1'b1 : cached_reg;
  assign depth_after_op = pop ? depth_reg - 1'b1 : push ? depth_reg + 1'b1 : depth_reg;
  assign bottom_after_op = depth_after_op -
      {{(POSITION_WIDTH - CACHED_WIDTH) {1'b0}}, cached_after_op};
  assign fetch_accept = fetch2_valid_reg && (cached_after_op != CACHE[CACHED_WIDTH-1:0]) &&
      ({{(POSITION_WIDTH - ADDR_WIDTH) {1'b0}}, fetch2_addr_reg} + 1'b1 == bottom_after_op);

  // COUNTS
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cached_reg <= {CACHED_WIDTH{1'b0}};
      depth_reg  <= {POSITION_WIDTH{1'b0}};
    end else begin
      cached_reg <= cached_after_op + {{(CACHED_WIDTH - 1) {1'b0}}, fetch_accept};
      depth_reg  <= depth_after_op;
    end
  end

  // CACHE
  genvar slot;
  generate
    for (slot = 0; slot < CACHE; slot = slot + 1) begin : g_slot
      localparam [CACHED_WIDTH-1:0] SLOT = slot;

      always @(posedge clk) begin
        if (fetch_accept && cached_after_op == SLOT) begin
          cache_reg[slot] <= fetch_data;
        end else if (pop) begin
          if (slot < CACHE - 1) begin
            cache_reg[slot] <= cache_reg[(slot+1)%CACHE];
          end
        end else if (push) begin
          cache_reg[slot] <= (slot == 0) ? push_entry : cache_reg[(slot+CACHE-1)%CACHE];
        end else if (mark_top && slot == 0) begin
          cache_reg[slot] <= marked_entry;
        end
      end
    end
  endgenerate

  // BACKING RAM
  // Every push and every change of the top entry is written through, so an entry that
  // leaves the cache needs no write of its own.
  assign ram_write = push || (mark_top && !pop);
  assign ram_write_position = push ? depth_reg : depth_reg - 1'b1;
  assign ram_write_addr = ram_write_position[ADDR_WIDTH-1:0];
  assign ram_write_data = push ? push_entry : marked_entry;

  csw_ram_1r1w #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .rd_en(fetch_issue),
      .rd_addr(fetch_addr),
      .rd_data(fetch_data),
      .wr_en(ram_write && !clear),
      .wr_addr(ram_write_addr),
      .wr_data(ram_write_data),
      .wr_mask({ENTRY_WIDTH{1'b1}})
  );

endmodule
