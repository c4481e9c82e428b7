// Slice shape of the HDR fetch unit, for both its issue and group sides.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_fetch_shape (
    input  wire [    `CSW_DIM_WIDTH-1:0] remaining,   // pixels from the slice to the row end
    input  wire [`CSW_HDR_EXP_WIDTH-1:0] exposures,
    input  wire                          temporal,
    output wire                          row_end,
    output wire [                   3:0] beats,       // raw beats a stream, 1 to 8
    output wire                          two_halves,  // previous frame in two bursts
    output wire [                   2:0] bursts
);

  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam SLICE_PIXELS = `CSW_HDR_SLICE_PIXELS;
  localparam BEAT_PIXELS = SLICE_PIXELS / `CSW_HDR_SLOT_BEATS;
  localparam SLICE_SHIFT = $clog2(SLICE_PIXELS);
  localparam BEAT_SHIFT = $clog2(BEAT_PIXELS);
  localparam SLICE_BEATS = `CSW_HDR_SLOT_BEATS;
  localparam HALF_BEATS = `CSW_HDR_PREV_BURST_PIXELS / BEAT_PIXELS;

  // Both sides must walk the ring with exactly the same shapes, or the ring hangs.
  wire full = |remaining[DIM_WIDTH-1:SLICE_SHIFT];
  wire [2:0] prev_bursts = !temporal ? 3'd0 : two_halves ? 3'd2 : 3'd1;

  assign beats = full ? SLICE_BEATS[3:0] : {1'b0, remaining[SLICE_SHIFT-1:BEAT_SHIFT]};
  assign two_halves = (beats > HALF_BEATS[3:0]);
  assign bursts = exposures + prev_bursts;
  assign row_end = (remaining <= SLICE_PIXELS[DIM_WIDTH-1:0]);

endmodule
