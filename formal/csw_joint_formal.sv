// Private bin, conflict and shared bin units wired as in the top level, with narrow widths.
`include "csw_defs.vh"

module csw_joint_formal #(
    parameter LANES = 2,
    parameter AXI_DATA_WIDTH = 64,
    parameter SHARED_BINS = 8,
    parameter BANKS = 2,
    parameter PRIV_BINS = 8,
    parameter PRIV_WIDTH = 4,
    parameter PRIV_THRESHOLD_LOG2 = 2,
    parameter WEIGHT_WIDTH = 3,
    parameter BIN_WIDTH = 6,
    parameter REFERENCE_WIDTH = 10
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire                                 job_push,
    input wire                                 job_private,
    input wire                                 job_negative,
    input wire [                          1:0] job_sweep_period,
    input wire                                 upd_valid,
    input wire                                 upd_marker,
    input wire                                 upd_read_error,
    input wire [                    LANES-1:0] upd_lane_valid,
    input wire [                  2*LANES-1:0] upd_side,
    input wire [LANES*$clog2(SHARED_BINS)-1:0] upd_bin,
    input wire [       LANES*WEIGHT_WIDTH-1:0] upd_weight
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_BINS = SHARED_BINS / BANKS;
  localparam BANK_ADDR_WIDTH = $clog2(BANK_BINS);
  localparam UPDATE_WIDTH = PRIV_WIDTH + $clog2(LANES);
  localparam MERGE_WIDTH = UPDATE_WIDTH + $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam ACCOUNTS = SHARED_BINS + 2;
  localparam READS = SHARED_BINS + 2;
  localparam READ_INDEX_WIDTH = $clog2(READS);

  localparam signed [REFERENCE_WIDTH-1:0] REFERENCE_MAX = (1 << (BIN_WIDTH - 1)) - 1;
  localparam signed [REFERENCE_WIDTH-1:0] REFERENCE_MIN = -(1 << (BIN_WIDTH - 1));

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
`define CSW_FORMAL_FAIL
`else
`define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // UNITS UNDER PROOF
  wire                                job_ready;
  wire                                private_init_done;
  wire                                upd_ready;
  wire                                acc_valid;
  wire                                acc_ready;
  wire                                acc_marker;
  wire                                acc_read_error;
  wire [                   LANES-1:0] acc_lane_valid;
  wire [                 2*LANES-1:0] acc_side;
  wire [   LANES*BIN_INDEX_WIDTH-1:0] acc_bin;
  wire [      LANES*UPDATE_WIDTH-1:0] acc_weight;
  wire [                   BANKS-1:0] bank_valid;
  wire [                   BANKS-1:0] bank_ready;
  wire [                   BANKS-1:0] bank_marker;
  wire [                   BANKS-1:0] bank_read_error;
  wire [                   BANKS-1:0] bank_set;
  wire [   BANKS*BANK_ADDR_WIDTH-1:0] bank_addr;
  wire [       BANKS*MERGE_WIDTH-1:0] bank_weight;
  wire [                         1:0] side_valid;
  wire                                side_set;
  wire [           2*MERGE_WIDTH-1:0] side_weight;
  wire                                bins_init_done;
  wire [                         1:0] set_drained;
  wire [                         1:0] set_overflow;
  wire [                         1:0] set_read_error;
  wire                                set_release;
  wire                                set_release_id;
  wire                                rd_valid;
  wire                                rd_set;
  wire                                rd_side;
  wire [         BIN_INDEX_WIDTH-1:0] rd_bin;
  wire                                rd_data_valid;
  wire [WORDS_PER_BEAT*BIN_WIDTH-1:0] rd_data;

  csw_private #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .PRIV_BINS(PRIV_BINS),
      .PRIV_WIDTH(PRIV_WIDTH),
      .PRIV_THRESHOLD_LOG2(PRIV_THRESHOLD_LOG2),
      .WEIGHT_WIDTH(WEIGHT_WIDTH)
  ) u_private (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_private(job_private),
      .job_sweep_period({{(`CSW_SWEEP_WIDTH - 2) {1'b0}}, job_sweep_period}),
      .job_ready(job_ready),
      .init_done(private_init_done),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_marker(upd_marker),
      .upd_read_error(upd_read_error),
      .upd_lane_valid(upd_lane_valid),
      .upd_side(upd_side),
      .upd_bin(upd_bin),
      .upd_weight(upd_weight),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight)
  );

  csw_conflict #(
      .LANES(LANES),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_WIDTH(PRIV_WIDTH)
  ) u_conflict (
      .clk(clk),
      .rst_n(rst_n),
      .acc_valid(acc_valid),
      .acc_ready(acc_ready),
      .acc_marker(acc_marker),
      .acc_read_error(acc_read_error),
      .acc_lane_valid(acc_lane_valid),
      .acc_side(acc_side),
      .acc_bin(acc_bin),
      .acc_weight(acc_weight),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight)
  );

  csw_bins #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_WIDTH(PRIV_WIDTH),
      .BIN_WIDTH(BIN_WIDTH)
  ) u_bins (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(bins_init_done),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight),
      .set_drained(set_drained),
      .set_overflow(set_overflow),
      .set_read_error(set_read_error),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data)
  );

  // RESET
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire checking = rst_n && started_reg;

`ifdef FORMAL
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end
`endif

  // JOBS AND SETS
  // Jobs take sets 0, 1, 0, 1 in dispatch order, and a job is dispatched only into a set
  // that has been read out and released. The update stream toggles its set at each marker.
  reg  [1:0] set_busy_reg;
  reg  [1:0] set_negative_reg;
  reg  [1:0] set_private_reg;
  reg  [1:0] set_read_error_reg;  // read error carried by the job's marker
  reg        dispatch_set_reg;
  reg        upd_set_reg;
  reg  [1:0] open_jobs_reg;  // dispatched, marker not yet taken on upd_*

  wire       job_fire = job_push && job_ready;
  wire       upd_fire = upd_valid && upd_ready;
  wire       upd_data_fire = upd_fire && !upd_marker;
  wire       upd_marker_fire = upd_fire && upd_marker;

  always @(posedge clk) begin
    if (!rst_n) begin
      set_busy_reg <= 2'b00;
      dispatch_set_reg <= 1'b0;
      upd_set_reg <= 1'b0;
      open_jobs_reg <= 2'd0;
    end else begin
      if (set_release) begin
        set_busy_reg[set_release_id] <= 1'b0;
      end
      if (job_fire) begin
        set_busy_reg[dispatch_set_reg] <= 1'b1;
        dispatch_set_reg <= !dispatch_set_reg;
      end
      if (upd_marker_fire) begin
        upd_set_reg <= !upd_set_reg;
      end
      open_jobs_reg <= open_jobs_reg + {1'b0, job_fire} - {1'b0, upd_marker_fire};
    end
    if (job_fire) begin
      set_negative_reg[dispatch_set_reg] <= job_negative;
      set_private_reg[dispatch_set_reg] <= job_private;
    end
    if (upd_marker_fire) begin
      set_read_error_reg[upd_set_reg] <= upd_read_error;
    end
  end

  // READOUT
  // Once the oldest busy set has drained, every bin and both side bins are read, one a
  // cycle, and the set is released in the cycle after the last read.
  reg                        out_set_reg;
  reg                        reading_reg;
  reg                        release_reg;
  reg [READ_INDEX_WIDTH-1:0] read_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_set_reg <= 1'b0;
      reading_reg <= 1'b0;
      release_reg <= 1'b0;
      read_index_reg <= {READ_INDEX_WIDTH{1'b0}};
    end else begin
      release_reg <= 1'b0;
      if (release_reg) begin
        out_set_reg <= !out_set_reg;
      end else if (reading_reg) begin
        read_index_reg <= read_index_reg + 1'b1;
        if (read_index_reg == READS - 1) begin
          reading_reg <= 1'b0;
          release_reg <= 1'b1;
          read_index_reg <= {READ_INDEX_WIDTH{1'b0}};
        end
      end else if (set_drained[out_set_reg]) begin
        reading_reg <= 1'b1;
      end
    end
  end

  assign rd_valid = reading_reg;
  assign rd_set = out_set_reg;
  assign rd_side = (read_index_reg >= SHARED_BINS);
  assign rd_bin = rd_side ? read_index_reg - SHARED_BINS : read_index_reg;
  assign set_release = release_reg;
  assign set_release_id = out_set_reg;

  // INPUT RULES
  // A job is pushed after both inits, into a free set, with a sweep period of 0 to 3. An
  // update beat comes only while a dispatched job has not sent its marker, and holds its
  // payload until accepted. A marker carries no lanes, a lane has at most one side bit, and
  // every weight of a job has the job's sign, so that clamping each add gives the clamped
  // total.
  wire upd_stable;

  csw_formal_hold #(
      .WIDTH(2 + LANES + 2 * LANES + LANES * BIN_INDEX_WIDTH + LANES * WEIGHT_WIDTH)
  ) u_upd_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(upd_valid),
      .ready(upd_ready),
      .payload({upd_marker, upd_read_error, upd_lane_valid, upd_side, upd_bin, upd_weight}),
      .stable(upd_stable),
      .held_reg(),
      .payload_reg()
  );

  reg     lanes_legal;
  integer rule_lane;

  always @(*) begin
    lanes_legal = 1'b1;
    if (upd_marker && upd_lane_valid != {LANES{1'b0}}) begin
      lanes_legal = 1'b0;
    end
    for (rule_lane = 0; rule_lane < LANES; rule_lane = rule_lane + 1) begin
      if (upd_side[2*rule_lane+:2] == 2'b11) begin
        lanes_legal = 1'b0;
      end
      if (upd_lane_valid[rule_lane] &&
          upd_weight[rule_lane*WEIGHT_WIDTH+WEIGHT_WIDTH-1] != set_negative_reg[upd_set_reg] &&
          upd_weight[rule_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH] != 0) begin
        lanes_legal = 1'b0;
      end
    end
  end

  wire job_legal = !job_push || (rst_n && job_ready && private_init_done && bins_init_done &&
      !set_busy_reg[dispatch_set_reg]);
  wire upd_legal = !upd_valid || (rst_n && open_jobs_reg != 2'd0 && lanes_legal);

  assume_job : assume property (@(posedge clk) !checking || job_legal) `CSW_FORMAL_FAIL;
  assume_upd : assume property (@(posedge clk) !checking || upd_legal) `CSW_FORMAL_FAIL;
  assume_upd_stable : assume property (@(posedge clk) !checking || upd_stable) `CSW_FORMAL_FAIL;

  // REFERENCE SUMS
  // Per set, the sum of the weights of the set's job for every bin and side bin, cleared
  // when the set is released.
  reg [REFERENCE_WIDTH-1:0] reference_reg [0:1][0:ACCOUNTS-1];
  reg [REFERENCE_WIDTH-1:0] reference_next[0:1][0:ACCOUNTS-1];
  integer ref_set;
  integer ref_account;
  integer ref_lane;

  always @(*) begin
    for (ref_set = 0; ref_set < 2; ref_set = ref_set + 1) begin
      for (ref_account = 0; ref_account < ACCOUNTS; ref_account = ref_account + 1) begin
        reference_next[ref_set][ref_account] = reference_reg[ref_set][ref_account];
        if (set_release && set_release_id == ref_set) begin
          reference_next[ref_set][ref_account] = {REFERENCE_WIDTH{1'b0}};
        end
      end
    end
    for (ref_lane = 0; ref_lane < LANES; ref_lane = ref_lane + 1) begin
      if (upd_data_fire && upd_lane_valid[ref_lane]) begin
        ref_account = upd_side[2*ref_lane+`CSW_SIDE_UNDERFLOW] ? SHARED_BINS :
            upd_side[2*ref_lane+`CSW_SIDE_OVERFLOW] ? SHARED_BINS + 1 :
            upd_bin[ref_lane*BIN_INDEX_WIDTH+:BIN_INDEX_WIDTH];
        reference_next[upd_set_reg][ref_account] = reference_next[upd_set_reg][ref_account] +
            {{(REFERENCE_WIDTH - WEIGHT_WIDTH) {upd_weight[ref_lane*WEIGHT_WIDTH+WEIGHT_WIDTH-1]}},
             upd_weight[ref_lane*WEIGHT_WIDTH+:WEIGHT_WIDTH]};
      end
    end
  end

  always @(posedge clk) begin
    for (ref_set = 0; ref_set < 2; ref_set = ref_set + 1) begin
      for (ref_account = 0; ref_account < ACCOUNTS; ref_account = ref_account + 1) begin
        if (!rst_n) begin
          reference_reg[ref_set][ref_account] <= {REFERENCE_WIDTH{1'b0}};
        end else begin
          reference_reg[ref_set][ref_account] <= reference_next[ref_set][ref_account];
        end
      end
    end
  end

  function [BIN_WIDTH-1:0] clamped;
    input signed [REFERENCE_WIDTH-1:0] sum;
    begin
      clamped = (sum > REFERENCE_MAX) ? REFERENCE_MAX[BIN_WIDTH-1:0] :
          (sum < REFERENCE_MIN) ? REFERENCE_MIN[BIN_WIDTH-1:0] : sum[BIN_WIDTH-1:0];
    end
  endfunction

  function outside;
    input signed [REFERENCE_WIDTH-1:0] sum;
    begin
      outside = (sum > REFERENCE_MAX) || (sum < REFERENCE_MIN);
    end
  endfunction

  // STORED BINS
  // Bin {addr, bank} of a set sits in its bank's RAM, and the side bins in csw_bins.
  wire [BIN_WIDTH-1:0] stored[0:1][0:ACCOUNTS-1];

  genvar set_index;
  genvar bin_index;
  generate
    for (set_index = 0; set_index < 2; set_index = set_index + 1) begin : g_stored_set
      for (bin_index = 0; bin_index < SHARED_BINS; bin_index = bin_index + 1) begin : g_stored_bin
        assign stored[set_index][bin_index] = u_bins.g_bank[bin_index % BANKS].u_bank
            .g_set[set_index].u_ram.g_flops.storage[bin_index/BANKS];
      end
      assign stored[set_index][SHARED_BINS] = u_bins.g_side[2*set_index].value_reg;
      assign stored[set_index][SHARED_BINS+1] = u_bins.g_side[2*set_index+1].value_reg;
    end
  endgenerate

  // CHECK AT THE DRAIN
  // The set's bins are compared in the cycle in which set_drained rises, that is once every
  // bank has retired the job's marker.
  reg [1:0] drained_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drained_reg <= 2'b00;
    end else begin
      drained_reg <= set_drained;
    end
  end

  wire [1:0] drain_rise = set_drained & ~drained_reg;
  reg  [1:0] sums_match;
  reg  [1:0] clamp_expected;
  reg  [1:0] sums_nonzero;
  integer check_set;
  integer check_account;

  always @(*) begin
    for (check_set = 0; check_set < 2; check_set = check_set + 1) begin
      sums_match[check_set] = 1'b1;
      clamp_expected[check_set] = 1'b0;
      sums_nonzero[check_set] = 1'b0;
      for (check_account = 0; check_account < ACCOUNTS; check_account = check_account + 1) begin
        if (stored[check_set][check_account] !=
            clamped(reference_reg[check_set][check_account])) begin
          sums_match[check_set] = 1'b0;
        end
        if (outside(reference_reg[check_set][check_account])) begin
          clamp_expected[check_set] = 1'b1;
        end
        if (reference_reg[check_set][check_account] != {REFERENCE_WIDTH{1'b0}}) begin
          sums_nonzero[check_set] = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  assert_sums : assert property (@(posedge clk) !checking ||
      (drain_rise & ~sums_match) == 2'b00) `CSW_FORMAL_FAIL;
  assert_overflow : assert property (@(posedge clk) !checking ||
      (drain_rise & (set_overflow ^ clamp_expected)) == 2'b00) `CSW_FORMAL_FAIL;
  assert_read_error : assert property (@(posedge clk) !checking ||
      (drain_rise & (set_read_error ^ set_read_error_reg)) == 2'b00) `CSW_FORMAL_FAIL;
  // A set drains only while it holds a job whose marker has been sent.
  assert_drain_busy : assert property (@(posedge clk) !checking ||
      (drain_rise & ~set_busy_reg) == 2'b00) `CSW_FORMAL_FAIL;

  // REACH
  wire threshold_flush = u_private.g_lane[0].u_lane.out_crossed ||
      u_private.g_lane[1].u_lane.out_crossed;

  cover_drain : cover property (@(posedge clk) checking && drain_rise != 2'b00);
  cover_drain_sums : cover property (@(posedge clk) checking &&
      (drain_rise & sums_nonzero) != 2'b00);
  cover_drain_private : cover property (@(posedge clk) checking &&
      (drain_rise & set_private_reg) != 2'b00);
  cover_threshold_flush : cover property (@(posedge clk) checking && threshold_flush);
  cover_end_flush : cover property (@(posedge clk) checking && u_private.issue_end_flush);
  cover_sweep_flush : cover property (@(posedge clk) checking && u_private.issue_sweep_flush);
  cover_clamp : cover property (@(posedge clk) checking && (drain_rise & set_overflow) != 2'b00);
  cover_second_drain : cover property (@(posedge clk) checking && drain_rise[1]);

endmodule
