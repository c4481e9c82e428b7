// CCL completion entries, reserved at dispatch, filled at retirement, freed by pop.
module csw_ccl_regs_done #(
    parameter DEPTH = 8,
    parameter TAG_WIDTH = 8,
    parameter COUNT_WIDTH = 24
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input  wire                 alloc,
    input  wire [TAG_WIDTH-1:0] alloc_tag,
    input  wire                 alloc_config_error,
    output wire                 entry_free,

    // RETIREMENT
    input  wire                   retire_valid,
    input  wire                   retire_read_error,
    input  wire                   retire_write_error,
    input  wire                   retire_label_overflow,
    input  wire                   retire_capacity,
    input  wire [COUNT_WIDTH-1:0] retire_found,
    input  wire [COUNT_WIDTH-1:0] retire_written,
    input  wire [COUNT_WIDTH-1:0] retire_filtered,
    output wire                   retire_accept,
    output wire                   retire_config_error,

    // SOFTWARE
    input  wire                   pop,
    output wire [$clog2(DEPTH):0] done_count,
    output wire                   busy,
    output wire                   head_valid,
    output wire                   head_config_error,
    output wire                   head_read_error,
    output wire                   head_write_error,
    output wire                   head_label_overflow,
    output wire                   head_capacity,
    output wire [  TAG_WIDTH-1:0] head_tag,
    output wire [COUNT_WIDTH-1:0] head_found,
    output wire [COUNT_WIDTH-1:0] head_written,
    output wire [COUNT_WIDTH-1:0] head_filtered
);

  localparam INDEX_WIDTH = $clog2(DEPTH);
  localparam POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam [POINTER_WIDTH-1:0] FULL = DEPTH;
  localparam [POINTER_WIDTH-1:0] NONE = {POINTER_WIDTH{1'b0}};

  reg  [    TAG_WIDTH-1:0] tag_reg                                        [0:DEPTH-1];
  reg  [  COUNT_WIDTH-1:0] found_reg                                      [0:DEPTH-1];
  reg  [  COUNT_WIDTH-1:0] written_reg                                    [0:DEPTH-1];
  reg  [  COUNT_WIDTH-1:0] filtered_reg                                   [0:DEPTH-1];
  reg  [        DEPTH-1:0] config_error_reg;
  reg  [        DEPTH-1:0] read_error_reg;
  reg  [        DEPTH-1:0] write_error_reg;
  reg  [        DEPTH-1:0] label_overflow_reg;
  reg  [        DEPTH-1:0] capacity_reg;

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

  assign entry_free = (reserved != FULL);
  assign busy = (pending != NONE);
  assign done_count = waiting;

  // A retirement with no job in flight is a fault upstream and is dropped.
  assign retire_accept = retire_valid && busy;
  assign retire_config_error = config_error_reg[retire_index];

  // A pop acts only on a record that was visible before its cycle.
  wire pop_accept = pop && (waiting != NONE);

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg  <= NONE;
      retire_ptr_reg <= NONE;
      pop_ptr_reg    <= NONE;
    end else begin
      if (alloc && entry_free) begin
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
    if (alloc && entry_free) begin
      tag_reg[alloc_index] <= alloc_tag;
      config_error_reg[alloc_index] <= alloc_config_error;
    end
    if (retire_accept) begin
      read_error_reg[retire_index] <= retire_read_error;
      write_error_reg[retire_index] <= retire_write_error;
      label_overflow_reg[retire_index] <= retire_label_overflow;
      capacity_reg[retire_index] <= retire_capacity;
      found_reg[retire_index] <= retire_found;
      written_reg[retire_index] <= retire_written;
      filtered_reg[retire_index] <= retire_filtered;
    end
  end

  // HEAD RECORD
  assign head_valid = (waiting != NONE);
  assign head_config_error = head_valid && config_error_reg[pop_index];
  assign head_read_error = head_valid && read_error_reg[pop_index];
  assign head_write_error = head_valid && write_error_reg[pop_index];
  assign head_label_overflow = head_valid && label_overflow_reg[pop_index];
  assign head_capacity = head_valid && capacity_reg[pop_index];
  assign head_tag = head_valid ? tag_reg[pop_index] : {TAG_WIDTH{1'b0}};
  assign head_found = head_valid ? found_reg[pop_index] : {COUNT_WIDTH{1'b0}};
  assign head_written = head_valid ? written_reg[pop_index] : {COUNT_WIDTH{1'b0}};
  assign head_filtered = head_valid ? filtered_reg[pop_index] : {COUNT_WIDTH{1'b0}};

endmodule
