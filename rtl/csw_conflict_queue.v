// One bank queue of the conflict unit, taking several ranked entries a cycle.
module csw_conflict_queue #(
    parameter LANES = 16,
    parameter ENTRY_WIDTH = 43,
    parameter DEPTH = 8,
    parameter SLOT_WIDTH = 3,  // log2 of DEPTH, which must be a power of two
    parameter FREE_WIDTH = 4  // holds 0 to DEPTH
) (
    input wire clk,
    input wire rst_n,

    // LANE PUSHES
    input wire [            LANES-1:0] push_lanes,
    input wire [ LANES*SLOT_WIDTH-1:0] push_rank,
    input wire [LANES*ENTRY_WIDTH-1:0] push_data,
    input wire [       FREE_WIDTH-1:0] push_total,
    input wire                         push_marker,
    input wire [      ENTRY_WIDTH-1:0] marker_data,

    // SPACE
    output wire [FREE_WIDTH-1:0] free,
    output wire [FREE_WIDTH-1:0] count,

    // BANK SIDE
    output wire                   pop_valid,
    input  wire                   pop_ready,
    output wire [ENTRY_WIDTH-1:0] pop_data
);

  reg  [ENTRY_WIDTH-1:0] storage                              [0:DEPTH-1];
  reg  [ SLOT_WIDTH-1:0] head_reg;
  reg  [ SLOT_WIDTH-1:0] tail_reg;
  reg  [ FREE_WIDTH-1:0] count_reg;

  reg  [ FREE_WIDTH-1:0] push_count;  // never above the space
  reg  [      DEPTH-1:0] slot_write;
  reg  [ENTRY_WIDTH-1:0] slot_data                            [0:DEPTH-1];
  reg  [ SLOT_WIDTH-1:0] lane_slot;

  wire                   pop_fire = pop_valid && pop_ready;

  assign pop_valid = (count_reg != {FREE_WIDTH{1'b0}});
  assign pop_data  = storage[head_reg];
  assign count     = count_reg;

  // Space counts the entry that leaves in this cycle.
  assign free      = DEPTH[FREE_WIDTH-1:0] - count_reg + {{(FREE_WIDTH - 1) {1'b0}}, pop_fire};

  // SLOT SELECT
  always @* begin : select
    integer lane;
    integer slot;

    push_count = push_total + {{(FREE_WIDTH - 1) {1'b0}}, push_marker};
    slot_write = {DEPTH{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      slot_data[slot] = {ENTRY_WIDTH{1'b0}};
    end
    if (push_marker) begin
      slot_write[tail_reg] = 1'b1;
      slot_data[tail_reg]  = marker_data;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_slot = tail_reg + push_rank[lane*SLOT_WIDTH+:SLOT_WIDTH];
      if (push_lanes[lane]) begin
        slot_write[lane_slot] = 1'b1;
        slot_data[lane_slot]  = slot_data[lane_slot] | push_data[lane*ENTRY_WIDTH+:ENTRY_WIDTH];
      end
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {SLOT_WIDTH{1'b0}};
      tail_reg  <= {SLOT_WIDTH{1'b0}};
      count_reg <= {FREE_WIDTH{1'b0}};
    end else begin
      head_reg  <= head_reg + {{(SLOT_WIDTH - 1) {1'b0}}, pop_fire};
      tail_reg  <= tail_reg + push_count[SLOT_WIDTH-1:0];
      count_reg <= count_reg + push_count - {{(FREE_WIDTH - 1) {1'b0}}, pop_fire};
    end
  end

  // STORAGE
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (slot_write[entry]) begin
          storage[entry] <= slot_data[entry];
        end
      end
    end
  endgenerate

endmodule
