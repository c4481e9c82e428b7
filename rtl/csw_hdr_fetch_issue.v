// Read issue of the HDR fetch unit: slices, pacing and the read address channel.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_fetch_issue #(
    parameter EXPOSURES = 4
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                                                        job_valid,
    input  wire                                                        job_bad,
    input  wire [                              `CSW_HDR_EXP_WIDTH-1:0] job_exposures,
    input  wire                                                        job_temporal,
    input  wire [                                  `CSW_DIM_WIDTH-1:0] job_width,
    input  wire [                                  `CSW_DIM_WIDTH-1:0] job_height,
    input  wire [EXPOSURES*(`CSW_ADDR_WIDTH-`CSW_HDR_BLOCK_SHIFT)-1:0] job_exp_block,
    input  wire [          `CSW_STRIDE_WIDTH-`CSW_HDR_BLOCK_SHIFT-1:0] job_raw_stride_block,
    input  wire [            `CSW_ADDR_WIDTH-`CSW_HDR_BLOCK_SHIFT-1:0] job_prev_block,
    input  wire [          `CSW_STRIDE_WIDTH-`CSW_HDR_BLOCK_SHIFT-1:0] job_out_stride_block,
    output wire                                                        job_done,

    // RING
    input  wire [$clog2(`CSW_HDR_RING_SLOTS+1)-1:0] slots_free,
    output wire                                     slot_alloc,

    // READ ADDRESS
    output wire [`CSW_ADDR_WIDTH-1:0] ar_addr,
    output wire [                7:0] ar_len,
    output wire                       ar_valid,
    input  wire                       ar_ready,
    input  wire                       burst_done
);

  localparam DIM_WIDTH = `CSW_DIM_WIDTH;
  localparam EXP_WIDTH = `CSW_HDR_EXP_WIDTH;
  localparam BLOCK_SHIFT = `CSW_HDR_BLOCK_SHIFT;
  localparam BLOCK_WIDTH = `CSW_ADDR_WIDTH - BLOCK_SHIFT;
  localparam STRIDE_BLOCK_WIDTH = `CSW_STRIDE_WIDTH - BLOCK_SHIFT;
  localparam GROUP_SHIFT = 3;  // 8-pixel groups
  localparam BEATS_WIDTH = 4;  // raw beats of a slice stream, 1 to 8
  localparam [2:0] HALF_LEN = 3'd7;  // a whole previous-frame half, beats less one
  localparam SLICE_PIXELS = `CSW_HDR_SLICE_PIXELS;
  localparam SLICE_WIDTH = `CSW_HDR_COORD_WIDTH - $clog2(SLICE_PIXELS);
  localparam FREE_WIDTH = $clog2(`CSW_HDR_RING_SLOTS + 1);
  localparam MAX_BURSTS = `CSW_MAX_READ_BURSTS;
  localparam OUTSTANDING_WIDTH = $clog2(MAX_BURSTS + 1);
  localparam GAP_WIDTH = 10;
  localparam [GAP_WIDTH-1:0] GAP_MAX = {GAP_WIDTH{1'b1}};
  localparam [GAP_WIDTH-1:0] DRAIN_EXTRA = 10'd2;  // marker and spare step of the drain

  // JOB FIELDS
  reg busy_reg;
  reg [EXP_WIDTH-1:0] exposures_reg;
  reg temporal_reg;
  reg [DIM_WIDTH-1:0] width_reg;
  reg [STRIDE_BLOCK_WIDTH-1:0] raw_stride_reg;
  reg [STRIDE_BLOCK_WIDTH-1:0] out_stride_reg;
  reg [BLOCK_WIDTH-1:0] raw_row_reg[0:EXPOSURES-1];
  reg [BLOCK_WIDTH-1:0] prev_row_reg;

  // SLICE WALK
  reg [DIM_WIDTH-1:0] remaining_reg;  // pixels from the slice to the row end
  reg [DIM_WIDTH-1:0] rows_left_reg;  // rows below the current one
  reg [SLICE_WIDTH-1:0] slice_reg;
  reg [2:0] burst_reg;

  // READ ADDRESS REGISTER
  reg ar_valid_reg;
  reg ar_first_reg;
  reg [BLOCK_WIDTH-1:0] ar_block_reg;
  reg [2:0] ar_len_reg;
  reg [GAP_WIDTH-1:0] gap_reg;
  reg [GAP_WIDTH-1:0] drain_wait_reg;  // denoise drain of the job before
  reg [OUTSTANDING_WIDTH-1:0] outstanding_reg;

  // SLICE SHAPE
  // The shape and the pacing target of the slice are loaded with the walk, so the start
  // conditions compare flops.
  reg [2:0] units_reg;  // 16-pixel units, 8 kept as 0
  reg two_halves_reg;
  reg [2:0] bursts_reg;
  reg row_end_reg;
  reg last_row_reg;
  reg [GAP_WIDTH-1:0] pace_reg;  // spacing less one

  wire [DIM_WIDTH-1:0] next_remaining = row_end_reg ? width_reg :
      remaining_reg - SLICE_PIXELS[DIM_WIDTH-1:0];
  wire [DIM_WIDTH-1:0] next_rows_left = row_end_reg ?
      rows_left_reg - {{(DIM_WIDTH - 1) {1'b0}}, 1'b1} : rows_left_reg;
  wire [DIM_WIDTH-1:0] take_rows_left = job_height - {{(DIM_WIDTH - 1) {1'b0}}, 1'b1};

  wire next_row_end;
  wire [BEATS_WIDTH-1:0] next_units;
  wire next_two_halves;
  wire [2:0] next_bursts;
  wire take_row_end;
  wire [BEATS_WIDTH-1:0] take_units;
  wire take_two_halves;
  wire [2:0] take_bursts;

  csw_hdr_fetch_shape u_next_shape (
      .remaining(next_remaining),
      .exposures(exposures_reg),
      .temporal(temporal_reg),
      .row_end(next_row_end),
      .beats(next_units),
      .two_halves(next_two_halves),
      .bursts(next_bursts)
  );

  csw_hdr_fetch_shape u_take_shape (
      .remaining(job_width),
      .exposures(job_exposures),
      .temporal(job_temporal),
      .row_end(take_row_end),
      .beats(take_units),
      .two_halves(take_two_halves),
      .bursts(take_bursts)
  );

  // A row start waits one cycle more to match the spare step that the denoise unit takes at
  // every row end, to keep the ring from gathering a group of backlog per row.
  wire [GAP_WIDTH-1:0] next_groups = {{(GAP_WIDTH - BEATS_WIDTH - 1) {1'b0}}, next_units, 1'b0};
  wire [GAP_WIDTH-1:0] take_groups = {{(GAP_WIDTH - BEATS_WIDTH - 1) {1'b0}}, take_units, 1'b0};
  wire [GAP_WIDTH-1:0] next_pace = next_groups + {{(GAP_WIDTH - 1) {1'b0}}, row_end_reg} -
      {{(GAP_WIDTH - 1) {1'b0}}, 1'b1};
  wire [GAP_WIDTH-1:0] take_pace = take_groups + drain_wait_reg;

  wire [2:0] slice_bursts = bursts_reg;
  wire last_burst = (burst_reg == slice_bursts - 3'd1);

  // START CONDITIONS
  // The ring is reserved for the whole slice at its first burst. The burst limit is checked
  // burst by burst, so it never idles a read slot that a later burst could use.
  wire room = (slots_free >= {{(FREE_WIDTH - 3) {1'b0}}, bursts_reg});
  wire below_limit = (outstanding_reg < MAX_BURSTS[OUTSTANDING_WIDTH-1:0]);
  // The gap counts from the first burst's handshake and the address register adds one
  // cycle, so a load at gap n/8 - 1 hands over no sooner than n/8 cycles after it.
  wire paced = (gap_reg >= pace_reg);
  wire ar_free = !ar_valid_reg || ar_ready;
  wire first = (burst_reg == 3'd0);
  wire load = busy_reg && ar_free && below_limit && (!first || (room && paced));

  // BURST ADDRESS
  wire raw_burst = (burst_reg < exposures_reg);
  wire half = (burst_reg != exposures_reg);
  wire [BLOCK_WIDTH-1:0] raw_block = raw_row_reg[burst_reg[1:0]] + {
    {(BLOCK_WIDTH - SLICE_WIDTH) {1'b0}}, slice_reg
  };
  wire [BLOCK_WIDTH-1:0] prev_block = prev_row_reg + {
    {(BLOCK_WIDTH - SLICE_WIDTH - 1) {1'b0}}, slice_reg, half
  };
  // Lengths in beats less one, 3 bits wide, so a count of 8 wraps to 7.
  wire [2:0] raw_len = units_reg - 3'd1;
  wire [2:0] prev_len = (!half && two_halves_reg) ? HALF_LEN : {units_reg[1:0], 1'b0} - 3'd1;

  wire take = !busy_reg && job_valid;
  wire job_end = load && last_burst && last_row_reg;

  assign job_done = (take && job_bad) || job_end;
  assign slot_alloc = load;
  assign ar_addr = {ar_block_reg, {BLOCK_SHIFT{1'b0}}};
  assign ar_len = {5'd0, ar_len_reg};
  assign ar_valid = ar_valid_reg;

  // JOB AND SLICE WALK
  integer exposure;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      burst_reg <= 3'd0;
    end else if (take) begin
      busy_reg  <= !job_bad;
      burst_reg <= 3'd0;
    end else if (load) begin
      burst_reg <= last_burst ? 3'd0 : burst_reg + 3'd1;
      if (job_end) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      exposures_reg <= job_exposures;
      temporal_reg <= job_temporal;
      width_reg <= job_width;
      raw_stride_reg <= job_raw_stride_block;
      out_stride_reg <= job_out_stride_block;
      for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin
        raw_row_reg[exposure] <= job_exp_block[exposure*BLOCK_WIDTH+:BLOCK_WIDTH];
      end
      prev_row_reg <= job_prev_block;
      remaining_reg <= job_width;
      rows_left_reg <= take_rows_left;
      slice_reg <= {SLICE_WIDTH{1'b0}};
      units_reg <= take_units[2:0];
      two_halves_reg <= take_two_halves;
      bursts_reg <= take_bursts;
      row_end_reg <= take_row_end;
      last_row_reg <= take_row_end && (take_rows_left == {DIM_WIDTH{1'b0}});
      pace_reg <= take_pace;
    end else if (load && last_burst) begin
      remaining_reg <= next_remaining;
      rows_left_reg <= next_rows_left;
      units_reg <= next_units[2:0];
      two_halves_reg <= next_two_halves;
      bursts_reg <= next_bursts;
      row_end_reg <= next_row_end;
      last_row_reg <= next_row_end && (next_rows_left == {DIM_WIDTH{1'b0}});
      pace_reg <= next_pace;
      if (row_end_reg) begin
        for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin
          raw_row_reg[exposure] <= raw_row_reg[exposure] +
              {{(BLOCK_WIDTH - STRIDE_BLOCK_WIDTH) {1'b0}}, raw_stride_reg};
        end
        prev_row_reg <= prev_row_reg +
            {{(BLOCK_WIDTH - STRIDE_BLOCK_WIDTH) {1'b0}}, out_stride_reg};
        slice_reg <= {SLICE_WIDTH{1'b0}};
      end else begin
        slice_reg <= slice_reg + {{(SLICE_WIDTH - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // READ ADDRESS CHANNEL
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_first_reg <= 1'b0;
    end else if (ar_free) begin
      ar_valid_reg <= load;
      ar_first_reg <= load && first;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ar_block_reg <= raw_burst ? raw_block : prev_block;
      ar_len_reg   <= raw_burst ? raw_len : prev_len;
    end
  end

  // PACING
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg <= GAP_MAX;
    end else if (ar_valid_reg && ar_first_reg) begin
      gap_reg <= {{(GAP_WIDTH - 1) {1'b0}}, ar_ready};
    end else if (load && first) begin
      gap_reg <= {GAP_WIDTH{1'b0}};
    end else if (gap_reg != GAP_MAX) begin
      gap_reg <= gap_reg + {{(GAP_WIDTH - 1) {1'b0}}, 1'b1};
    end
  end

  // The first slice of a job waits out the denoise drain after the marker of the job before,
  // to keep jobs pushed back to back from leaving that drain as backlog in the ring. A job cut
  // by a read error has no drain, so the job after it starts a few cycles later than needed.
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_wait_reg <= {GAP_WIDTH{1'b0}};
    end else if (job_end) begin
      drain_wait_reg <= width_reg[GROUP_SHIFT+:GAP_WIDTH] + DRAIN_EXTRA;
    end
  end

  // OUTSTANDING BURSTS
  // Counted from the load into the address register, so the count never trails the bus.
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_WIDTH{1'b0}};
    end else if (load && !burst_done) begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (burst_done && !load) begin
      outstanding_reg <= outstanding_reg - {{(OUTSTANDING_WIDTH - 1) {1'b0}}, 1'b1};
    end
  end

endmodule
