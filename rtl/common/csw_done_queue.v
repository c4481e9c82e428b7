// Completion entries, reserved at dispatch, filled at retirement and freed by pop.
module csw_done_queue #(
    parameter DEPTH = 16,
    parameter ALLOC_WIDTH = 8,
    parameter RETIRE_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input  wire                   alloc,
    input  wire [ALLOC_WIDTH-1:0] alloc_fields,
    output wire                   entry_free,

    // RETIREMENT
    input  wire                    retire_valid,
    input  wire [RETIRE_WIDTH-1:0] retire_fields,
    output wire                    retire_accept,
    output wire [ ALLOC_WIDTH-1:0] retire_alloc_fields,

    // SOFTWARE
    input  wire                    pop,
    output wire [ $clog2(DEPTH):0] done_count,
    output wire                    busy,
    output wire                    head_valid,
    output wire [ ALLOC_WIDTH-1:0] head_alloc_fields,
    output wire [RETIRE_WIDTH-1:0] head_retire_fields
);

  localparam INDEX_WIDTH = $clog2(DEPTH);
  localparam POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam [POINTER_WIDTH-1:0] FULL = DEPTH;
  localparam [POINTER_WIDTH-1:0] NONE = {POINTER_WIDTH{1'b0}};

  reg  [  ALLOC_WIDTH-1:0] alloc_storage                                  [0:DEPTH-1];
  reg  [ RETIRE_WIDTH-1:0] retire_storage                                 [0:DEPTH-1];

  reg  [POINTER_WIDTH-1:0] alloc_ptr_reg;
  reg  [POINTER_WIDTH-1:0] retire_ptr_reg;
  reg  [POINTER_WIDTH-1:0] pop_ptr_reg;

  wire [  INDEX_WIDTH-1:0] alloc_index = alloc_ptr_reg[INDEX_WIDTH-1:0];
  wire [  INDEX_WIDTH-1:0] retire_index = retire_ptr_reg[INDEX_WIDTH-1:0];
  wire [  INDEX_WIDTH-1:0] pop_index = pop_ptr_reg[INDEX_WIDTH-1:0];

  // OCCUPANCY
  wire [POINTER_WIDTH-1:0] reserved = alloc_ptr_reg - pop_ptr_reg;
  wire [POINTER_WIDTH-1:0] pending = alloc_ptr_reg - retire_ptr_reg;
  wire [POINTER_WIDTH-1:0] waiting = retire_ptr_reg - pop_ptr_reg;
  wire                     alloc_accept = alloc && entry_free;

  assign entry_free = (reserved != FULL);
  assign busy = (pending != NONE);
  assign done_count = waiting;

  // A retirement with no job in flight is a fault upstream and is dropped.
  assign retire_accept = retire_valid && busy;
  assign retire_alloc_fields = alloc_storage[retire_index];

  // A pop acts only on a record that was visible before its cycle.
  wire pop_accept = pop && (waiting != NONE);

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg  <= NONE;
      retire_ptr_reg <= NONE;
      pop_ptr_reg    <= NONE;
    end else begin
      if (alloc_accept) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (retire_accept) begin
        retire_ptr_reg <= retire_ptr_reg + 1'b1;
      end
      if (pop_accept) begin
        pop_ptr_reg <= pop_ptr_reg + 1'b1;
      end
    end
  end

  // ENTRY FIELDS
  always @(posedge clk) begin
    if (alloc_accept) begin
      alloc_storage[alloc_index] <= alloc_fields;
    end
    if (retire_accept) begin
      retire_storage[retire_index] <= retire_fields;
    end
  end

  // HEAD RECORD
  assign head_valid = (waiting != NONE);
  assign head_alloc_fields = head_valid ? alloc_storage[pop_index] : {ALLOC_WIDTH{1'b0}};
  assign head_retire_fields = head_valid ? retire_storage[pop_index] : {RETIRE_WIDTH{1'b0}};

endmodule
