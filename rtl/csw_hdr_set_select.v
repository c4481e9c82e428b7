// Parameter set of Coswig-HDR chosen by its index.
`include "csw_hdr_defs.vh"

module csw_hdr_set_select #(
    parameter PARAM_SETS = 4
) (
    input  wire [PARAM_SETS*`CSW_HDR_SET_WIDTH-1:0] sets,
    input  wire [     `CSW_HDR_SET_INDEX_WIDTH-1:0] index,
    output reg  [           `CSW_HDR_SET_WIDTH-1:0] fields
);

  localparam SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;

  // An index past the last set gives zeros, never a select outside the bus, in a
  // build with fewer sets than the index can name.
  integer choice;
  always @(*) begin
    fields = {SET_WIDTH{1'b0}};
    for (choice = 0; choice < PARAM_SETS; choice = choice + 1) begin
      if (index == choice[SET_INDEX_WIDTH-1:0]) begin
        fields = sets[choice*SET_WIDTH+:SET_WIDTH];
      end
    end
  end

endmodule
