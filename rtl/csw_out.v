// Drain barrier, readout with clear, output packing, set release and retirement.
`include "csw_defs.vh"

module csw_out #(
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input  wire                        job_push,
    input  wire                        job_empty,
    input  wire                        job_mode,
    input  wire [  `CSW_DIM_WIDTH-1:0] job_width,
    input  wire [`CSW_PAIRS_WIDTH-1:0] job_pairs,
    input  wire [`CSW_COUNT_WIDTH-1:0] job_value_bins,
    input  wire [ `CSW_ADDR_WIDTH-1:0] job_dst_base,
    output wire                        job_ready,

    // SET STATE AND READOUT
    input  wire [                                 1:0] set_drained,
    input  wire [                                 1:0] set_overflow,
    input  wire [                                 1:0] set_read_error,
    output wire                                        set_release,
    output wire                                        set_release_id,
    output wire                                        rd_valid,
    output wire                                        rd_set,
    output wire                                        rd_side,
    output wire [             $clog2(SHARED_BINS)-1:0] rd_bin,
    input  wire                                        rd_data_valid,
    input  wire [AXI_DATA_WIDTH/64*`CSW_BIN_WIDTH-1:0] rd_data,

    // AXI WRITE
    output wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_awid,
    output wire [  `CSW_ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awlock,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire [                  3:0] m_axi_awqos,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [   AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output wire [ AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [`CSW_AXI_ID_WIDTH-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,

    // RETIREMENT
    output wire retire_valid,
    output wire retire_read_error,
    output wire retire_write_error,
    output wire retire_overflow
);

  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam WORD_SHIFT = $clog2(WORDS_PER_BEAT);
  localparam FILL_WIDTH = (WORDS_PER_BEAT > 1) ? WORD_SHIFT : 1;
  localparam GROUP_WIDTH = $clog2(WORDS_PER_BEAT + 1);
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam COUNT_WIDTH = `CSW_COUNT_WIDTH;
  localparam ADDR_WIDTH = `CSW_ADDR_WIDTH;
  localparam WORD_WIDTH = `CSW_WORD_WIDTH;
  localparam BIN_WIDTH = `CSW_BIN_WIDTH;
  localparam SPECTRUM_WIDTH = `CSW_SPECTRUM_WIDTH;
  localparam SPECTRUM_WORDS = 2 * `CSW_MAX_PAIRS;
  localparam SPECTRUM_GROUPS = SPECTRUM_WORDS / WORDS_PER_BEAT;
  localparam SPECTRUM_GROUP_WIDTH = $clog2(SPECTRUM_GROUPS);
  localparam LATENCY = `CSW_READOUT_LATENCY;
  localparam CONTEXT_DEPTH = 4;
  localparam CONTEXT_POINTER_WIDTH = 2;
  localparam BEAT_DEPTH = 8;
  localparam BEAT_COUNT_WIDTH = $clog2(BEAT_DEPTH + 1);
  localparam HALF_WIDTH = 6;  // M, 2 to 32
  localparam PHASE_WIDTH = 7;  // holds p + WORDS_PER_BEAT and 2 * M
  localparam ROM_INDEX_WIDTH = 10;
  // A spectrum group may be requested this many cycles after the read that
  // completes its last pair, so that it meets the pair sums at the packer.
  localparam COMBINE_LATENCY = 6;

  // SEQUENCER STATES
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_DRAIN = 3'd1;
  localparam [2:0] STATE_READ = 3'd2;
  localparam [2:0] STATE_SIDE = 3'd3;
  localparam [2:0] STATE_SPECTRUM = 3'd5;
  localparam [2:0] STATE_FLUSH = 3'd6;

  // JOB CONTEXT
  reg context_empty[0:CONTEXT_DEPTH-1];
  reg context_mode[0:CONTEXT_DEPTH-1];
  reg [HALF_WIDTH-1:0] context_half[0:CONTEXT_DEPTH-1];
  reg [`CSW_PAIRS_WIDTH-1:0] context_pairs[0:CONTEXT_DEPTH-1];
  reg [COUNT_WIDTH-1:0] context_value_bins[0:CONTEXT_DEPTH-1];
  reg [ADDR_WIDTH-1:0] context_dst_base[0:CONTEXT_DEPTH-1];
  reg [CONTEXT_DEPTH-1:0] context_released_reg;
  reg context_read_error[0:CONTEXT_DEPTH-1];
  reg context_overflow[0:CONTEXT_DEPTH-1];
  reg [CONTEXT_POINTER_WIDTH-1:0] tail_reg;
  reg [CONTEXT_POINTER_WIDTH-1:0] sequence_reg;
  reg [CONTEXT_POINTER_WIDTH-1:0] head_reg;
  reg [CONTEXT_POINTER_WIDTH:0] context_count_reg;  // dispatched, not retired
  reg [CONTEXT_POINTER_WIDTH:0] pending_count_reg;  // dispatched, not started

  wire job_start;
  wire retire_fire;
  wire release_fire;
  wire [CONTEXT_POINTER_WIDTH-1:0] release_context;

  assign job_ready = (context_count_reg != CONTEXT_DEPTH[CONTEXT_POINTER_WIDTH:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg          <= {CONTEXT_POINTER_WIDTH{1'b0}};
      sequence_reg      <= {CONTEXT_POINTER_WIDTH{1'b0}};
      head_reg          <= {CONTEXT_POINTER_WIDTH{1'b0}};
      context_count_reg <= {(CONTEXT_POINTER_WIDTH + 1) {1'b0}};
      pending_count_reg <= {(CONTEXT_POINTER_WIDTH + 1) {1'b0}};
    end else begin
      if (job_push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (job_start) begin
        sequence_reg <= sequence_reg + 1'b1;
      end
      if (retire_fire) begin
        head_reg <= head_reg + 1'b1;
      end
      if (job_push && !retire_fire) begin
        context_count_reg <= context_count_reg + 1'b1;
      end else if (retire_fire && !job_push) begin
        context_count_reg <= context_count_reg - 1'b1;
      end
      if (job_push && !job_start) begin
        pending_count_reg <= pending_count_reg + 1'b1;
      end else if (job_start && !job_push) begin
        pending_count_reg <= pending_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (job_push) begin
      context_empty[tail_reg]      <= job_empty;
      context_mode[tail_reg]       <= job_mode;
      context_half[tail_reg]       <= job_width[HALF_WIDTH:1];
      context_pairs[tail_reg]      <= job_pairs;
      context_value_bins[tail_reg] <= job_value_bins;
      context_dst_base[tail_reg]   <= job_dst_base;
    end
    if (release_fire) begin
      context_read_error[release_context] <= set_read_error[set_release_id];
      context_overflow[release_context]   <= set_overflow[set_release_id];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      context_released_reg <= {CONTEXT_DEPTH{1'b0}};
    end else begin
      if (job_push) begin
        context_released_reg[tail_reg] <= 1'b0;
      end
      if (release_fire) begin
        context_released_reg[release_context] <= 1'b1;
      end
    end
  end

  // SEQUENCER
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg set_reg;
  reg [CONTEXT_POINTER_WIDTH-1:0] job_context_reg;
  reg job_empty_reg;
  reg job_mode_reg;
  reg [HALF_WIDTH-1:0] job_half_reg;
  reg [`CSW_PAIRS_WIDTH-1:0] job_pairs_reg;
  reg [COUNT_WIDTH-1:0] job_value_bins_reg;
  reg [ADDR_WIDTH-1:0] job_dst_base_reg;
  reg [COUNT_WIDTH-1:0] bin_reg;
  reg [COUNT_WIDTH-1:0] remaining_reg;
  reg [PHASE_WIDTH-1:0] phase_reg;
  reg [3:0] pair_reg;
  reg [3:0] pairs_done_reg[0:COMBINE_LATENCY-1];
  reg [4:0] spectrum_left_reg;
  reg [SPECTRUM_GROUP_WIDTH-1:0] spectrum_group_reg;

  // total output words and beats of the job
  wire    [      COUNT_WIDTH-1:0] tail_words = job_mode_reg ? {{(COUNT_WIDTH - 5) {1'b0}}, job_pairs_reg, 1'b0} :
      {{(COUNT_WIDTH - 2) {1'b0}}, 2'd2};
  wire [COUNT_WIDTH-1:0] total_words = job_value_bins_reg + tail_words;
  wire    [      COUNT_WIDTH-1:0] total_beats = (total_words + (WORDS_PER_BEAT[COUNT_WIDTH-1:0] - 1'b1)) >>
      WORD_SHIFT;

  wire writer_job_ready;
  wire writer_job_valid = (state_reg == STATE_DRAIN) && set_drained[set_reg] && !job_empty_reg;
  wire credit_ok;
  wire last_read = (remaining_reg <= WORDS_PER_BEAT[COUNT_WIDTH-1:0]);
  wire last_side = (bin_reg + WORDS_PER_BEAT[COUNT_WIDTH-1:0] >= 2);
  wire last_spectrum = (spectrum_left_reg <= WORDS_PER_BEAT[4:0]);

  assign job_start = (state_reg == STATE_IDLE) && (pending_count_reg != 0);

  // PAIRS DONE
  // Pairs whose every phase bin has been requested, delayed by the combine
  // latency. A spectrum group waits for the last pair it carries.
  wire [               4:0] group_last_word = ({{(5 - SPECTRUM_GROUP_WIDTH) {1'b0}}, spectrum_group_reg} <<
      WORD_SHIFT) + (WORDS_PER_BEAT[4:0] - 5'd1);
  wire [3:0] group_pairs = group_last_word[4:1] + 4'd1;
  wire [3:0] pairs_needed = (group_pairs > job_pairs_reg) ? job_pairs_reg : group_pairs;
  wire spectrum_ready = (pairs_done_reg[COMBINE_LATENCY-1] >= pairs_needed);

  // issue strobes
  reg issue_read;
  reg issue_side;
  reg issue_spectrum;
  reg issue_flush;
  reg issue_release_only;
  wire issue_group = issue_read || issue_side || issue_spectrum || issue_flush;

  always @* begin
    state_next         = state_reg;
    issue_read         = 1'b0;
    issue_side         = 1'b0;
    issue_spectrum     = 1'b0;
    issue_flush        = 1'b0;
    issue_release_only = 1'b0;
    case (state_reg)
      STATE_IDLE: begin
        if (job_start) begin
          state_next = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        if (set_drained[set_reg] && job_empty_reg) begin
          issue_release_only = 1'b1;
          state_next = STATE_IDLE;
        end else if (writer_job_valid && writer_job_ready) begin
          state_next = STATE_READ;
        end
      end
      STATE_READ: begin
        if (credit_ok) begin
          issue_read = 1'b1;
          if (last_read) begin
            state_next = job_mode_reg ? STATE_SPECTRUM : STATE_SIDE;
          end
        end
      end
      STATE_SIDE: begin
        if (credit_ok) begin
          issue_side = 1'b1;
          if (last_side) begin
            state_next = STATE_FLUSH;
          end
        end
      end
      STATE_SPECTRUM: begin
        if (credit_ok && spectrum_ready) begin
          issue_spectrum = 1'b1;
          if (last_spectrum) begin
            state_next = STATE_FLUSH;
          end
        end
      end
      STATE_FLUSH: begin
        if (credit_ok) begin
          issue_flush = 1'b1;
          state_next  = STATE_IDLE;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  // phase of every word of a spectral read, and the phase of the next read
  wire [HALF_WIDTH-1:0] half_minus_one = job_half_reg - 1'b1;
  reg [PHASE_WIDTH-1:0] word_phase[0:WORDS_PER_BEAT-1];
  reg [PHASE_WIDTH-1:0] word_phase_sum;
  reg [WORDS_PER_BEAT-1:0] word_second;
  reg [WORDS_PER_BEAT-1:0] word_valid;
  reg [ROM_INDEX_WIDTH*WORDS_PER_BEAT-1:0] word_rom_index;
  reg first_ends;
  reg second_ends;
  reg [PHASE_WIDTH-1:0] phase_step;
  reg [PHASE_WIDTH-1:0] phase_next;
  reg [3:0] pair_next;
  integer word;

  always @* begin
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin
      word_phase_sum = phase_reg + word[PHASE_WIDTH-1:0];
      word_second[word] = (word_phase_sum >= {1'b0, job_half_reg});
      word_phase[word] = word_second[word] ? word_phase_sum - {1'b0, job_half_reg} : word_phase_sum;
      word_valid[word] = (remaining_reg > word[COUNT_WIDTH-1:0]);
      word_rom_index[word*ROM_INDEX_WIDTH+:ROM_INDEX_WIDTH] = {
        half_minus_one[4:0], word_phase[word][4:0]
      };
    end
    first_ends  = 1'b0;
    second_ends = 1'b0;
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin
      if (word_valid[word] && (word_phase[word] == {1'b0, half_minus_one})) begin
        if (word_second[word]) begin
          second_ends = 1'b1;
        end else begin
          first_ends = 1'b1;
        end
      end
    end
    phase_step = phase_reg + WORDS_PER_BEAT[PHASE_WIDTH-1:0];
    if (phase_step >= {job_half_reg, 1'b0}) begin
      phase_next = phase_step - {job_half_reg, 1'b0};
      pair_next  = pair_reg + 4'd2;
    end else if (phase_step >= {1'b0, job_half_reg}) begin
      phase_next = phase_step - {1'b0, job_half_reg};
      pair_next  = pair_reg + 4'd1;
    end else begin
      phase_next = phase_step;
      pair_next  = pair_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      set_reg   <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (issue_flush || issue_release_only) begin
        set_reg <= !set_reg;
      end
    end
  end

  integer done_stage;
  always @(posedge clk) begin
    if (!rst_n || state_reg == STATE_DRAIN) begin
      for (done_stage = 0; done_stage < COMBINE_LATENCY; done_stage = done_stage + 1) begin
        pairs_done_reg[done_stage] <= 4'd0;
      end
    end else begin
      if (issue_read) begin
        pairs_done_reg[0] <= last_read ? job_pairs_reg : pair_next;
      end
      for (done_stage = 1; done_stage < COMBINE_LATENCY; done_stage = done_stage + 1) begin
        pairs_done_reg[done_stage] <= pairs_done_reg[done_stage-1];
      end
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      job_context_reg    <= sequence_reg;
      job_empty_reg      <= context_empty[sequence_reg];
      job_mode_reg       <= context_mode[sequence_reg];
      job_half_reg       <= context_half[sequence_reg];
      job_pairs_reg      <= context_pairs[sequence_reg];
      job_value_bins_reg <= context_value_bins[sequence_reg];
      job_dst_base_reg   <= context_dst_base[sequence_reg];
    end
    if (state_reg == STATE_DRAIN) begin
      bin_reg            <= {COUNT_WIDTH{1'b0}};
      remaining_reg      <= job_value_bins_reg;
      phase_reg          <= {PHASE_WIDTH{1'b0}};
      pair_reg           <= 4'd0;
      spectrum_left_reg  <= {job_pairs_reg, 1'b0};
      spectrum_group_reg <= {SPECTRUM_GROUP_WIDTH{1'b0}};
    end
    if (issue_read) begin
      bin_reg       <= last_read ? {COUNT_WIDTH{1'b0}} : bin_reg + WORDS_PER_BEAT[COUNT_WIDTH-1:0];
      remaining_reg <= remaining_reg - WORDS_PER_BEAT[COUNT_WIDTH-1:0];
      phase_reg     <= phase_next;
      pair_reg      <= pair_next;
    end
    if (issue_side) begin
      bin_reg <= bin_reg + WORDS_PER_BEAT[COUNT_WIDTH-1:0];
    end
    if (issue_spectrum) begin
      spectrum_left_reg  <= spectrum_left_reg - WORDS_PER_BEAT[4:0];
      spectrum_group_reg <= spectrum_group_reg + 1'b1;
    end
  end

  // REQUEST AND TAG PIPELINE
  // Stage 0 is the readout request. Stage LATENCY meets the readout data.
  reg                                       request_valid_reg;
  reg                                       request_side_reg;
  reg  [               BIN_INDEX_WIDTH-1:0] request_bin_reg;
  reg  [                         LATENCY:0] tag_group_reg;
  reg  [                         LATENCY:0] tag_release_reg;
  reg  [                         LATENCY:0] tag_combine_reg;
  reg                                       tag_spectrum_reg        [0:LATENCY];
  reg                                       tag_flush_reg           [0:LATENCY];
  reg  [                   GROUP_WIDTH-1:0] tag_words_reg           [0:LATENCY];
  reg  [          SPECTRUM_GROUP_WIDTH-1:0] tag_spectrum_group_reg  [0:LATENCY];
  reg                                       tag_set_reg             [0:LATENCY];
  reg  [         CONTEXT_POINTER_WIDTH-1:0] tag_context_reg         [0:LATENCY];
  reg  [                WORDS_PER_BEAT-1:0] tag_word_valid_reg      [0:LATENCY];
  reg  [                WORDS_PER_BEAT-1:0] tag_word_second_reg     [0:LATENCY];
  reg  [ROM_INDEX_WIDTH*WORDS_PER_BEAT-1:0] tag_rom_index_reg       [0:LATENCY];
  reg                                       tag_first_ends_reg      [0:LATENCY];
  reg                                       tag_second_ends_reg     [0:LATENCY];
  reg                                       tag_fresh_reg           [0:LATENCY];
  reg  [                               2:0] tag_pair_reg            [0:LATENCY];

  // words of the group: a read takes what is left, a spectrum group likewise
  wire [                   COUNT_WIDTH-1:0] side_left = 2 - bin_reg;
  reg  [                   GROUP_WIDTH-1:0] issue_words;

  always @* begin
    issue_words = {GROUP_WIDTH{1'b0}};
    if (issue_read) begin
      issue_words = last_read ? remaining_reg[GROUP_WIDTH-1:0] : WORDS_PER_BEAT[GROUP_WIDTH-1:0];
    end else if (issue_side) begin
      issue_words = (side_left < WORDS_PER_BEAT[COUNT_WIDTH-1:0]) ? side_left[GROUP_WIDTH-1:0] :
          WORDS_PER_BEAT[GROUP_WIDTH-1:0];
    end else if (issue_spectrum) begin
      issue_words = last_spectrum ? spectrum_left_reg[GROUP_WIDTH-1:0] :
          WORDS_PER_BEAT[GROUP_WIDTH-1:0];
    end
  end

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      tag_group_reg     <= {(LATENCY + 1) {1'b0}};
      tag_release_reg   <= {(LATENCY + 1) {1'b0}};
      tag_combine_reg   <= {(LATENCY + 1) {1'b0}};
    end else begin
      request_valid_reg <= issue_read || issue_side;
      tag_group_reg <= {tag_group_reg[LATENCY-1:0], issue_group};
      tag_release_reg <= {
        tag_release_reg[LATENCY-1:0],
        issue_release_only || (issue_read && last_read && job_mode_reg) || (issue_side && last_side)
      };
      tag_combine_reg <= {tag_combine_reg[LATENCY-1:0], issue_read && job_mode_reg};
    end
  end

  always @(posedge clk) begin
    request_side_reg          <= issue_side;
    request_bin_reg           <= bin_reg[BIN_INDEX_WIDTH-1:0];
    tag_spectrum_reg[0]       <= issue_spectrum;
    tag_flush_reg[0]          <= issue_flush;
    tag_words_reg[0]          <= issue_words;
    tag_spectrum_group_reg[0] <= spectrum_group_reg;
    tag_set_reg[0]            <= set_reg;
    tag_context_reg[0]        <= job_context_reg;
    tag_word_valid_reg[0]     <= word_valid;
    tag_word_second_reg[0]    <= word_second;
    tag_rom_index_reg[0]      <= word_rom_index;
    tag_first_ends_reg[0]     <= first_ends;
    tag_second_ends_reg[0]    <= second_ends;
    tag_fresh_reg[0]          <= (phase_reg == {PHASE_WIDTH{1'b0}});
    tag_pair_reg[0]           <= pair_reg[2:0];
    for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
      tag_spectrum_reg[stage]       <= tag_spectrum_reg[stage-1];
      tag_flush_reg[stage]          <= tag_flush_reg[stage-1];
      tag_words_reg[stage]          <= tag_words_reg[stage-1];
      tag_spectrum_group_reg[stage] <= tag_spectrum_group_reg[stage-1];
      tag_set_reg[stage]            <= tag_set_reg[stage-1];
      tag_context_reg[stage]        <= tag_context_reg[stage-1];
      tag_word_valid_reg[stage]     <= tag_word_valid_reg[stage-1];
      tag_word_second_reg[stage]    <= tag_word_second_reg[stage-1];
      tag_rom_index_reg[stage]      <= tag_rom_index_reg[stage-1];
      tag_first_ends_reg[stage]     <= tag_first_ends_reg[stage-1];
      tag_second_ends_reg[stage]    <= tag_second_ends_reg[stage-1];
      tag_fresh_reg[stage]          <= tag_fresh_reg[stage-1];
      tag_pair_reg[stage]           <= tag_pair_reg[stage-1];
    end
  end

  // Strobes to the other units are gated with the reset, so that none is seen
  // in the first cycle of a reset.
  assign rd_valid        = request_valid_reg && rst_n;
  assign rd_set          = tag_set_reg[0];
  assign rd_side         = request_side_reg;
  assign rd_bin          = request_bin_reg;

  // SET RELEASE
  assign release_fire    = tag_release_reg[LATENCY];
  assign release_context = tag_context_reg[LATENCY];
  assign set_release     = release_fire && rst_n;
  assign set_release_id  = tag_set_reg[LATENCY];

  // COMBINE
  wire [SPECTRUM_WORDS*SPECTRUM_WIDTH-1:0] spectrum;
  wire                                     combine_busy;

  csw_out_combine #(
      .WORDS_PER_BEAT(WORDS_PER_BEAT)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .rom_index(tag_rom_index_reg[LATENCY-1]),
      .beat_valid(tag_combine_reg[LATENCY]),
      .beat_data(rd_data),
      .word_valid(tag_word_valid_reg[LATENCY]),
      .word_second(tag_word_second_reg[LATENCY]),
      .first_ends(tag_first_ends_reg[LATENCY]),
      .second_ends(tag_second_ends_reg[LATENCY]),
      .fresh(tag_fresh_reg[LATENCY]),
      .pair(tag_pair_reg[LATENCY]),
      .spectrum(spectrum),
      .busy(combine_busy)
  );

  // PACKER INPUT
  wire                         pack_valid = tag_group_reg[LATENCY];
  wire                         pack_flush = tag_flush_reg[LATENCY];
  wire    [   GROUP_WIDTH-1:0] pack_words = tag_words_reg[LATENCY];
  reg     [    WORD_WIDTH-1:0] pack_word                           [0:WORDS_PER_BEAT-1];
  reg     [SPECTRUM_WIDTH-1:0] pack_spectrum_word;
  integer                      lane;

  always @* begin
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      pack_spectrum_word = spectrum[(tag_spectrum_group_reg[LATENCY] * WORDS_PER_BEAT + lane) *
          SPECTRUM_WIDTH+:SPECTRUM_WIDTH];
      if (tag_spectrum_reg[LATENCY]) begin
        pack_word[lane] = {
          {(WORD_WIDTH - SPECTRUM_WIDTH) {pack_spectrum_word[SPECTRUM_WIDTH-1]}}, pack_spectrum_word
        };
      end else begin
        pack_word[lane] = {
          {(WORD_WIDTH - BIN_WIDTH) {rd_data[lane*BIN_WIDTH+BIN_WIDTH-1]}},
          rd_data[lane*BIN_WIDTH+:BIN_WIDTH]
        };
      end
    end
  end

  // PACKER
  // A group lands after the words already held, so every job is one
  // contiguous run of words from its first beat.
  reg     [    WORD_WIDTH-1:0] partial_reg    [  0:WORDS_PER_BEAT-1];
  reg     [    FILL_WIDTH-1:0] fill_reg;
  reg     [    WORD_WIDTH-1:0] merged         [0:2*WORDS_PER_BEAT-1];
  reg     [   GROUP_WIDTH-1:0] merged_total;
  reg                          beat_push;
  reg     [AXI_DATA_WIDTH-1:0] beat_push_data;
  reg     [WORDS_PER_BEAT-1:0] beat_push_mask;
  reg     [    FILL_WIDTH-1:0] fill_next;
  integer                      position;
  integer                      shift;

  always @* begin
    for (position = 0; position < 2 * WORDS_PER_BEAT; position = position + 1) begin
      merged[position] = {WORD_WIDTH{1'b0}};
      if (position < WORDS_PER_BEAT) begin
        merged[position] = partial_reg[position];
      end
      for (shift = 0; shift < WORDS_PER_BEAT; shift = shift + 1) begin
        if ((fill_reg == shift[FILL_WIDTH-1:0]) && (position >= shift) &&
            (position - shift < WORDS_PER_BEAT) && (position >= fill_reg)) begin
          merged[position] = pack_word[position-shift];
        end
      end
    end
    merged_total   = {{(GROUP_WIDTH - FILL_WIDTH) {1'b0}}, fill_reg} + pack_words;
    beat_push      = 1'b0;
    beat_push_mask = {WORDS_PER_BEAT{1'b1}};
    fill_next      = fill_reg;
    if (pack_valid && (merged_total >= WORDS_PER_BEAT[GROUP_WIDTH-1:0])) begin
      beat_push = 1'b1;
      fill_next = merged_total[FILL_WIDTH-1:0] - WORDS_PER_BEAT[FILL_WIDTH-1:0];
    end else if (pack_valid && pack_flush) begin
      beat_push = (fill_reg != {FILL_WIDTH{1'b0}});
      for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
        beat_push_mask[lane] = (lane < fill_reg);
      end
      fill_next = {FILL_WIDTH{1'b0}};
    end else if (pack_valid) begin
      fill_next = merged_total[FILL_WIDTH-1:0];
    end
    for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
      beat_push_data[lane*WORD_WIDTH+:WORD_WIDTH] = merged[lane];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_WIDTH{1'b0}};
    end else if (WORDS_PER_BEAT > 1) begin
      fill_reg <= fill_next;
    end
  end

  always @(posedge clk) begin
    if (pack_valid) begin
      for (lane = 0; lane < WORDS_PER_BEAT; lane = lane + 1) begin
        partial_reg[lane] <= beat_push ? merged[lane+WORDS_PER_BEAT] : merged[lane];
      end
    end
  end

  // BEAT BUFFER
  // A group is requested only when the buffer has room for the beat it may
  // make, counting every group still in the tag pipeline, so the write
  // channel can stall at any time without losing readout data.
  wire                        beat_valid;
  wire                        beat_ready;
  wire [  AXI_DATA_WIDTH-1:0] beat_data;
  wire [  WORDS_PER_BEAT-1:0] beat_mask;
  wire [BEAT_COUNT_WIDTH-1:0] beat_count;
  wire                        beat_push_ready;
  reg  [BEAT_COUNT_WIDTH-1:0] inflight_reg;

  csw_fifo #(
      .WIDTH(AXI_DATA_WIDTH + WORDS_PER_BEAT),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(beat_push),
      .push_ready(beat_push_ready),
      .push_data({beat_push_mask, beat_push_data}),
      .pop_valid(beat_valid),
      .pop_ready(beat_ready),
      .pop_data({beat_mask, beat_data}),
      .count(beat_count)
  );

  assign credit_ok = ({1'b0, inflight_reg} + {1'b0, beat_count}) < BEAT_DEPTH;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {BEAT_COUNT_WIDTH{1'b0}};
    end else if (issue_group && !pack_valid) begin
      inflight_reg <= inflight_reg + 1'b1;
    end else if (pack_valid && !issue_group) begin
      inflight_reg <= inflight_reg - 1'b1;
    end
  end

  // WRITE MASTER
  wire done_valid;
  wire done_write_error;

  csw_out_write #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(writer_job_valid),
      .job_ready(writer_job_ready),
      .job_dst_base(job_dst_base_reg),
      .job_beats(total_beats),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data(beat_data),
      .beat_mask(beat_mask),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .done_valid(done_valid),
      .done_ready(retire_fire && !context_empty[head_reg]),
      .done_write_error(done_write_error)
  );

  // RETIREMENT
  reg retire_valid_reg;
  reg retire_read_error_reg;
  reg retire_write_error_reg;
  reg retire_overflow_reg;

  assign retire_fire = (context_count_reg != 0) && context_released_reg[head_reg] &&
      (context_empty[head_reg] || done_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
    end else begin
      retire_valid_reg <= retire_fire;
    end
  end

  always @(posedge clk) begin
    if (retire_fire) begin
      retire_read_error_reg  <= context_read_error[head_reg];
      retire_overflow_reg    <= context_overflow[head_reg];
      retire_write_error_reg <= !context_empty[head_reg] && done_write_error;
    end
  end

  assign retire_valid       = retire_valid_reg && rst_n;
  assign retire_read_error  = retire_read_error_reg;
  assign retire_write_error = retire_write_error_reg;
  assign retire_overflow    = retire_overflow_reg;

  // The tag pipeline stands in for the read valid, and the beat FIFO's ready and the combine's
  // busy flag are only watched by the bound checker. The other bits never size a beat.
  // verilator lint_off UNUSED
  wire unused_out = |{rd_data_valid, group_last_word[0], beat_push_ready, combine_busy, job_width[`CSW_DIM_WIDTH-1:HALF_WIDTH+1],
                      job_width[0]};
  // verilator lint_on UNUSED

endmodule
