// Cover points on flush races and op spacing inside the private bin unit.
module csw_cover_private_checker #(
    parameter LANES = 16,
    parameter SHARED_BINS = 4096,
    parameter PRIV_BINS = 256,
    parameter STAGES = 5,
    parameter BIN_INDEX_WIDTH = $clog2(SHARED_BINS),
    parameter WORDS = PRIV_BINS / 2,
    parameter WORD_INDEX_WIDTH = $clog2(WORDS)
) (
    input wire clk,
    input wire rst_n,

    // ISSUE
    input wire [          LANES-1:0] lane_private,
    input wire [LANES*BIN_INDEX_WIDTH-1:0] upd_bin,
    input wire                       upd_marker,
    input wire                       beat_present,
    input wire                       issue_flush,
    input wire                       issue_sweep_flush,
    input wire                       issue_end_flush,
    input wire [WORD_INDEX_WIDTH-1:0] flush_word,

    // FLUSH STATE
    input wire             end_start,
    input wire [WORDS-1:0] sweep_remaining_reg,

    // THRESHOLD FLUSHES AT THE LAST STAGE
    input wire [LANES-1:0] lane_crossed
);

  localparam HISTORY = STAGES;

  // FLUSH KINDS
  localparam KIND_SWEEP = 0;
  localparam KIND_END = 1;

  // RELATIONS TO THE NEAREST OLDER OP ON THE WORD
  localparam RELATION_SAME = 0;
  localparam RELATION_SIBLING = 1;
  localparam RELATION_FLUSH = 2;

  // ISSUE HISTORY
  // Entry k holds the op issued k cycles before the current one.
  logic [           LANES-1:0] pixel_history     [1:HISTORY];
  logic [           LANES-1:0] half_history      [1:HISTORY];
  logic [WORD_INDEX_WIDTH-1:0] word_history      [1:HISTORY][LANES];
  logic                        flush_history     [1:HISTORY];
  logic                        sweep_history     [1:HISTORY];
  logic [WORD_INDEX_WIDTH-1:0] flush_word_history[1:HISTORY];

  logic [           LANES-1:0] issue_half;
  logic [WORD_INDEX_WIDTH-1:0] issue_word        [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      issue_half[lane] = upd_bin[lane*BIN_INDEX_WIDTH];
      issue_word[lane] = upd_bin[lane*BIN_INDEX_WIDTH+1+:WORD_INDEX_WIDTH];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 1; age <= HISTORY; age++) begin
        pixel_history[age] <= '0;
        flush_history[age] <= 1'b0;
        sweep_history[age] <= 1'b0;
      end
    end else begin
      pixel_history[1] <= lane_private;
      half_history[1] <= issue_half;
      word_history[1] <= issue_word;
      flush_history[1] <= issue_flush;
      sweep_history[1] <= issue_sweep_flush;
      flush_word_history[1] <= flush_word;
      for (int age = 2; age <= HISTORY; age++) begin
        pixel_history[age] <= pixel_history[age-1];
        half_history[age] <= half_history[age-1];
        word_history[age] <= word_history[age-1];
        flush_history[age] <= flush_history[age-1];
        sweep_history[age] <= sweep_history[age-1];
        flush_word_history[age] <= flush_word_history[age-1];
      end
    end
  end

  // SPACING AT ISSUE
  // For each private lane op, the nearest older op of its lane on the same word, or the
  // nearest word flush of that word, within the pipeline depth. Spacing 0 means none.
  int nearest_spacing [LANES];
  int nearest_relation[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      nearest_spacing[lane]  = 0;
      nearest_relation[lane] = RELATION_SAME;
      if (lane_private[lane]) begin
        for (int age = STAGES; age >= 1; age--) begin
          if (flush_history[age] && flush_word_history[age] == issue_word[lane]) begin
            nearest_spacing[lane]  = age;
            nearest_relation[lane] = RELATION_FLUSH;
          end else if (pixel_history[age][lane] && word_history[age][lane] == issue_word[lane]) begin
            nearest_spacing[lane] = age;
            nearest_relation[lane] = (half_history[age][lane] == issue_half[lane]) ?
                RELATION_SAME : RELATION_SIBLING;
          end
        end
      end
    end
  end

  // THRESHOLD FLUSH AGAINST WORD FLUSHES
  // A crossing leaves the lane STAGES cycles after its op issued. Offset d counts the cycles
  // from that op to the issue of a flush of its word, and at d = STAGES the word flush issues,
  // and reads its word, in the cycle the threshold flush leaves. A flush ahead of the op
  // cleared the word, so the op cannot cross, and the marker takes one cycle, so an end flush
  // comes at d = 2 at the earliest.
  logic [STAGES:1] race_sweep;
  logic [STAGES:1] race_end;

  always_comb begin
    logic [WORD_INDEX_WIDTH-1:0] crossed_word;

    crossed_word = '0;
    race_sweep = '0;
    race_end   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_crossed[lane]) begin
        crossed_word = word_history[STAGES][lane];
        if (issue_flush && flush_word == crossed_word) begin
          race_sweep[STAGES] = race_sweep[STAGES] | issue_sweep_flush;
          race_end[STAGES]   = race_end[STAGES] | issue_end_flush;
        end
        for (int age = 1; age < STAGES; age++) begin
          if (flush_history[age] && flush_word_history[age] == crossed_word) begin
            race_sweep[STAGES-age] = race_sweep[STAGES-age] | sweep_history[age];
            race_end[STAGES-age]   = race_end[STAGES-age] | !sweep_history[age];
          end
        end
      end
    end
  end

  // SWEEP EVENTS
  wire sweep_dropped = end_start && (sweep_remaining_reg != '0);
  wire sweep_took_slot = issue_sweep_flush && beat_present && !upd_marker;

  // COVERGROUPS
  covergroup spacing_cg with function sample (int relation, int spacing);
    relation_cp: coverpoint relation {
      bins same_bin = {RELATION_SAME};
      bins sibling_bin = {RELATION_SIBLING};
      bins after_flush = {RELATION_FLUSH};
    }
    spacing_cp: coverpoint spacing {bins spacing[] = {[1 : STAGES]};}
    relation_spacing_cross: cross relation_cp, spacing_cp;
  endgroup

  covergroup race_cg with function sample (int kind, int offset);
    kind_cp: coverpoint kind {
      bins sweep = {KIND_SWEEP};
      bins end_flush = {KIND_END};
    }
    offset_cp: coverpoint offset {bins offset[] = {[1 : STAGES]};}
    kind_offset_cross: cross kind_cp, offset_cp;
  endgroup

  covergroup sweep_cg with function sample (bit dropped, bit took_slot);
    dropped_cp: coverpoint dropped;
    took_slot_cp: coverpoint took_slot;
  endgroup

  spacing_cg spacing_cov = new();
  race_cg race_cov = new();
  sweep_cg sweep_cov = new();

  // RACE EVENTS
  threshold_with_sweep_flush :
  cover property (@(posedge clk) disable iff (!rst_n) race_sweep[STAGES]);
  threshold_at_end_flush_read :
  cover property (@(posedge clk) disable iff (!rst_n) race_end[STAGES]);
  sweep_pass_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_dropped);
  sweep_takes_pixel_slot :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_took_slot);

  genvar spacing;
  generate
    for (spacing = 1; spacing <= STAGES; spacing = spacing + 1) begin : g_spacing
      logic same_hit;
      logic sibling_hit;
      logic flush_hit;

      always_comb begin
        same_hit = 1'b0;
        sibling_hit = 1'b0;
        flush_hit = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (nearest_spacing[lane] == spacing) begin
            same_hit |= (nearest_relation[lane] == RELATION_SAME);
            sibling_hit |= (nearest_relation[lane] == RELATION_SIBLING);
            flush_hit |= (nearest_relation[lane] == RELATION_FLUSH);
          end
        end
      end

      same_bin_op :
      cover property (@(posedge clk) disable iff (!rst_n) same_hit);
      sibling_bin_op :
      cover property (@(posedge clk) disable iff (!rst_n) sibling_hit);
      op_after_flush :
      cover property (@(posedge clk) disable iff (!rst_n) flush_hit);
    end
  endgenerate

  // The history is kept apart from the design, so check that it lines up with the crossings.
  crossing_has_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_crossed & ~pixel_history[STAGES]) == '0);

  // HIT COUNTS
  // Counted here as well because the simulator prints no covergroup report. Several lanes
  // can add to one count in a cycle, so the counts take blocking assignments.
  /* verilator lint_off BLKSEQ */
  int spacing_hits[3][1:STAGES];
  int sweep_race_hits[1:STAGES];
  int end_race_hits[1:STAGES];
  int crossings;
  int sweep_flushes;
  int end_flushes;
  int dropped_passes;
  int taken_slots;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (nearest_spacing[lane] != 0) begin
          spacing_cov.sample(nearest_relation[lane], nearest_spacing[lane]);
          spacing_hits[nearest_relation[lane]][nearest_spacing[lane]]++;
        end
        if (lane_crossed[lane]) crossings++;
      end
      for (int offset = 1; offset <= STAGES; offset++) begin
        if (race_sweep[offset]) begin
          race_cov.sample(KIND_SWEEP, offset);
          sweep_race_hits[offset]++;
        end
        if (race_end[offset]) begin
          race_cov.sample(KIND_END, offset);
          end_race_hits[offset]++;
        end
      end
      sweep_cov.sample(sweep_dropped, sweep_took_slot);
      sweep_flushes += int'(issue_sweep_flush);
      end_flushes += int'(issue_end_flush);
      dropped_passes += int'(sweep_dropped);
      taken_slots += int'(sweep_took_slot);
    end
  end
  /* verilator lint_on BLKSEQ */

  // REPORT
  function automatic string offset_counts(input int hits[1:STAGES]);
    string line = "";
    for (int offset = 1; offset <= STAGES; offset++) begin
      line = {line, $sformatf(" %0d:%0d", offset, hits[offset])};
    end
    return line;
  endfunction

  function automatic string spacing_counts(input int relation);
    string line = "";
    for (int spacing = 1; spacing <= STAGES; spacing++) begin
      line = {line, $sformatf(" %0d:%0d", spacing, spacing_hits[relation][spacing])};
    end
    return line;
  endfunction

  final begin
    $display("CSW_COVER %m threshold_flushes %0d sweep_flushes %0d end_flushes %0d", crossings,
             sweep_flushes, end_flushes);
    $display("CSW_COVER %m threshold_vs_sweep_offset%s", offset_counts(sweep_race_hits));
    $display("CSW_COVER %m threshold_vs_end_offset%s", offset_counts(end_race_hits));
    $display("CSW_COVER %m same_bin_spacing%s", spacing_counts(RELATION_SAME));
    $display("CSW_COVER %m sibling_bin_spacing%s", spacing_counts(RELATION_SIBLING));
    $display("CSW_COVER %m after_flush_spacing%s", spacing_counts(RELATION_FLUSH));
    $display("CSW_COVER %m sweep_pass_dropped %0d", dropped_passes);
    $display("CSW_COVER %m sweep_took_pixel_slot %0d", taken_slots);
  end

endmodule
