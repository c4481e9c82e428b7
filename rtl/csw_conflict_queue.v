// One bank queue of the conflict unit, taking up to PORTS ranked lane entries a cycle.
module csw_conflict_queue #(
    parameter LANES = 16,
    parameter PAYLOAD_WIDTH = 40,
    parameter PORTS = 4,  // power of two, at most DEPTH
    parameter DEPTH = 8,  // power of two
    parameter SLOT_WIDTH = 3,  // log2 of DEPTH
    parameter FREE_WIDTH = 4,  // holds 0 to DEPTH
    // derived, never overridden
    parameter ENTRY_WIDTH = PAYLOAD_WIDTH + 3
) (
    input wire clk,
    input wire rst_n,

    // LANE PUSHES
    input  wire [        PORTS*LANES-1:0] rank_lanes,    // bit r*LANES+l: lane l holds rank r
    input  wire [LANES*PAYLOAD_WIDTH-1:0] lane_payload,
    input  wire                           push_set,
    output wire [              PORTS-1:0] rank_taken,

    // MARKER
    input  wire push_marker,
    input  wire marker_read_error,
    output wire marker_room,

    // SPACE
    output wire [FREE_WIDTH-1:0] free,
    output wire [FREE_WIDTH-1:0] count,

    // BANK SIDE
    output wire                   pop_valid,
    input  wire                   pop_ready,
    output wire [ENTRY_WIDTH-1:0] pop_data
);

  localparam PORT_WIDTH = (PORTS > 1) ? $clog2(PORTS) : 1;

  reg  [ENTRY_WIDTH-1:0] storage                                   [0:DEPTH-1];
  reg  [ SLOT_WIDTH-1:0] head_reg;
  reg  [ SLOT_WIDTH-1:0] tail_reg;
  reg  [ FREE_WIDTH-1:0] count_reg;

  wire                   pop_fire = pop_valid && pop_ready;
  wire [ FREE_WIDTH-1:0] space = DEPTH[FREE_WIDTH-1:0] - count_reg;

  assign pop_valid   = (count_reg != {FREE_WIDTH{1'b0}});
  assign pop_data    = storage[head_reg];
  assign count       = count_reg;

  // Space counts the entry that leaves in this cycle.
  assign free        = space + {{(FREE_WIDTH - 1) {1'b0}}, pop_fire};
  assign marker_room = (count_reg != DEPTH[FREE_WIDTH-1:0]) || pop_ready;

  // RANKS TAKEN
  // Everything but pop_ready comes from registers. A rank equal to the space fits only when
  // the head leaves, so pop_ready gates just that one rank and the write enables.
  reg [PORTS-1:0] rank_waiting;
  reg [PORTS-1:0] taken_early;
  reg [PORTS-1:0] taken_late;

  always @* begin : ranks
    integer rank;

    for (rank = 0; rank < PORTS; rank = rank + 1) begin
      rank_waiting[rank] = |rank_lanes[rank*LANES+:LANES];
      taken_early[rank]  = rank_waiting[rank] && (rank[FREE_WIDTH-1:0] < space);
      taken_late[rank]   = rank_waiting[rank] && (rank[FREE_WIDTH-1:0] == space);
    end
  end

  assign rank_taken = taken_early | (taken_late & {PORTS{pop_ready}});

  // PUSH COUNT
  // Ranks arrive in order from 0, so the taken ranks form a thermometer code.
  reg [FREE_WIDTH-1:0] push_count;

  always @* begin : count_pushes
    integer rank;

    push_count = {{(FREE_WIDTH - 1) {1'b0}}, push_marker};
    for (rank = 0; rank < PORTS; rank = rank + 1) begin
      push_count = push_count + {{(FREE_WIDTH - 1) {1'b0}}, rank_taken[rank]};
    end
  end

  // RANK SELECT
  reg [PORTS*PAYLOAD_WIDTH-1:0] rank_payload;

  always @* begin : select
    integer rank;
    integer lane;

    rank_payload = {PORTS * PAYLOAD_WIDTH{1'b0}};
    for (rank = 0; rank < PORTS; rank = rank + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        rank_payload[rank*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] =
            rank_payload[rank*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] |
            ({PAYLOAD_WIDTH{rank_lanes[rank*LANES+lane]}} &
             lane_payload[lane*PAYLOAD_WIDTH+:PAYLOAD_WIDTH]);
      end
    end
  end

  // ROTATE TO SLOTS
  // Slot s can only take rank (s - tail) mod PORTS, so slots s and s + PORTS share one
  // rotated word and differ only in the write enable.
  wire [PORT_WIDTH-1:0] tail_port = tail_reg[PORT_WIDTH-1:0];
  reg [PORTS*PAYLOAD_WIDTH-1:0] port_payload;

  always @* begin : rotate
    integer port;
    integer rank;

    port_payload = {PORTS * PAYLOAD_WIDTH{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (rank = 0; rank < PORTS; rank = rank + 1) begin
        if (tail_port + rank[PORT_WIDTH-1:0] == port[PORT_WIDTH-1:0]) begin
          port_payload[port*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] =
              rank_payload[rank*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
        end
      end
    end
  end

  // SLOT WRITES
  reg [DEPTH-1:0] slot_write;

  always @* begin : writes
    integer slot;
    integer rank;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      slot_write[slot] = push_marker && (tail_reg == slot[SLOT_WIDTH-1:0]);
      for (rank = 0; rank < PORTS; rank = rank + 1) begin
        if (tail_reg + rank[SLOT_WIDTH-1:0] == slot[SLOT_WIDTH-1:0]) begin
          slot_write[slot] = slot_write[slot] || rank_taken[rank];
        end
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
  // A marker beat carries no lanes, so the payload of a marker entry is 0.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (slot_write[entry]) begin
          storage[entry] <= {
            push_marker,
            push_marker && marker_read_error,
            push_set,
            port_payload[(entry%PORTS)*PAYLOAD_WIDTH+:PAYLOAD_WIDTH]
          };
        end
      end
    end
  endgenerate

endmodule
