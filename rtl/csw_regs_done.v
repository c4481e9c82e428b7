// Completion entries, reserved at dispatch, filled at retirement, freed by pop.
module csw_regs_done #(
    parameter DEPTH = 16,
    parameter TAG_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input  wire                 alloc,
    input  wire [TAG_WIDTH-1:0] alloc_tag,
    input  wire                 alloc_private,
    input  wire                 alloc_config_error,
    output wire                 entry_free,

    // RETIREMENT
    input  wire retire_valid,
    input  wire retire_read_error,
    input  wire retire_write_error,
    input  wire retire_overflow,
    output wire retire_accept,
    output wire retire_config_error,

    // SOFTWARE
    input  wire                   pop,
    output wire [$clog2(DEPTH):0] done_count,
    output wire                   busy,
    output wire                   head_valid,
    output wire                   head_private,
    output wire                   head_config_error,
    output wire                   head_read_error,
    output wire                   head_write_error,
    output wire                   head_overflow,
    output wire [  TAG_WIDTH-1:0] head_tag
);

  localparam INDEX_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = INDEX_WIDTH + 1;
  localparam [COUNT_WIDTH-1:0] FULL = DEPTH;

  reg  [  TAG_WIDTH-1:0] tag_reg                                        [0:DEPTH-1];
  reg  [      DEPTH-1:0] private_reg;
  reg  [      DEPTH-1:0] config_error_reg;
  reg  [      DEPTH-1:0] read_error_reg;
  reg  [      DEPTH-1:0] write_error_reg;
  reg  [      DEPTH-1:0] overflow_reg;

  reg  [COUNT_WIDTH-1:0] alloc_ptr_reg;
  reg  [COUNT_WIDTH-1:0] retire_ptr_reg;
  reg  [COUNT_WIDTH-1:0] pop_ptr_reg;

  wire [INDEX_WIDTH-1:0] alloc_index = alloc_ptr_reg[INDEX_WIDTH-1:0];
  wire [INDEX_WIDTH-1:0] retire_index = retire_ptr_reg[INDEX_WIDTH-1:0];
  wire [INDEX_WIDTH-1:0] pop_index = pop_ptr_reg[INDEX_WIDTH-1:0];

  // OCCUPANCY
  wire [COUNT_WIDTH-1:0] reserved = alloc_ptr_reg - pop_ptr_reg;
  wire [COUNT_WIDTH-1:0] pending = alloc_ptr_reg - retire_ptr_reg;
  wire [COUNT_WIDTH-1:0] waiting = retire_ptr_reg - pop_ptr_reg;

  assign entry_free = (reserved != FULL);
  assign busy = (pending != {COUNT_WIDTH{1'b0}});
  assign done_count = waiting;

  // A retirement with no job in flight is a protocol fault upstream and is dropped.
  assign retire_accept = retire_valid && busy;
  assign retire_config_error = config_error_reg[retire_index];

  // A pop counts only records already visible, not one retiring in the same cycle.
  wire pop_accept = pop && (waiting != {COUNT_WIDTH{1'b0}});

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg  <= {COUNT_WIDTH{1'b0}};
      retire_ptr_reg <= {COUNT_WIDTH{1'b0}};
      pop_ptr_reg    <= {COUNT_WIDTH{1'b0}};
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
      private_reg[alloc_index] <= alloc_private;
      config_error_reg[alloc_index] <= alloc_config_error;
    end
    if (retire_accept) begin
      read_error_reg[retire_index] <= retire_read_error;
      write_error_reg[retire_index] <= retire_write_error;
      overflow_reg[retire_index] <= retire_overflow;
    end
  end

  // HEAD RECORD
  assign head_valid = (waiting != {COUNT_WIDTH{1'b0}});
  assign head_private = head_valid && private_reg[pop_index];
  assign head_config_error = head_valid && config_error_reg[pop_index];
  assign head_read_error = head_valid && read_error_reg[pop_index];
  assign head_write_error = head_valid && write_error_reg[pop_index];
  assign head_overflow = head_valid && overflow_reg[pop_index];
  assign head_tag = head_valid ? tag_reg[pop_index] : {TAG_WIDTH{1'b0}};

endmodule
