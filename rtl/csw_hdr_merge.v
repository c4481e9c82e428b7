// HDR merge: linearizes, knees and blends the exposures of each group in LANES pipelined lanes.
`include "csw_hdr_defs.vh"

module csw_hdr_merge #(
    parameter LANES = 8,
    parameter EXPOSURES = 4,
    parameter PARAM_SETS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [PARAM_SETS*`CSW_HDR_SET_WIDTH-1:0] param_sets,

    // RAW GROUPS
    input  wire                                          grp_valid,
    output wire                                          grp_ready,
    input  wire                                          grp_marker,
    input  wire                                          grp_read_error,
    input  wire [EXPOSURES*LANES*`CSW_HDR_RAW_WIDTH-1:0] grp_raw,
    input  wire [        LANES*`CSW_HDR_VALUE_WIDTH-1:0] grp_prev,
    input  wire [              `CSW_HDR_COORD_WIDTH-1:0] grp_row,
    input  wire [              `CSW_HDR_COORD_WIDTH-1:0] grp_column,
    input  wire                                          grp_first,
    input  wire                                          grp_last,
    input  wire [                `CSW_HDR_EXP_WIDTH-1:0] grp_exposures,
    input  wire                                          grp_temporal,
    input  wire                                          grp_policy,
    input  wire [          `CSW_HDR_SET_INDEX_WIDTH-1:0] grp_set,

    // MERGED GROUPS
    output wire                                  mrg_valid,
    input  wire                                  mrg_ready,
    output wire                                  mrg_marker,
    output wire                                  mrg_read_error,
    output wire [LANES*`CSW_HDR_VALUE_WIDTH-1:0] mrg_value,
    output wire [ LANES*`CSW_HDR_FLAG_WIDTH-1:0] mrg_flags,
    output wire [LANES*`CSW_HDR_VALUE_WIDTH-1:0] mrg_prev,
    output wire [      `CSW_HDR_COORD_WIDTH-1:0] mrg_row,
    output wire [      `CSW_HDR_COORD_WIDTH-1:0] mrg_column,
    output wire                                  mrg_first,
    output wire                                  mrg_last,
    output wire                                  mrg_temporal,
    output wire [  `CSW_HDR_SET_INDEX_WIDTH-1:0] mrg_set
);

  localparam PAIRS = EXPOSURES - 1;
  localparam LINEAR_STAGES = 3;
  localparam PAIR_STAGES = 3;
  localparam STAGES = LINEAR_STAGES + PAIR_STAGES * PAIRS;
  localparam SET_WIDTH = `CSW_HDR_SET_WIDTH;
  localparam SET_INDEX_WIDTH = `CSW_HDR_SET_INDEX_WIDTH;
  localparam RAW_WIDTH = `CSW_HDR_RAW_WIDTH;
  localparam VALUE_WIDTH = `CSW_HDR_VALUE_WIDTH;
  localparam FLAG_WIDTH = `CSW_HDR_FLAG_WIDTH;
  localparam COORD_WIDTH = `CSW_HDR_COORD_WIDTH;
  localparam EXP_WIDTH = `CSW_HDR_EXP_WIDTH;
  localparam GAIN_WIDTH = `CSW_HDR_GAIN_WIDTH;
  localparam BLACK_WIDTH = `CSW_HDR_BLACK_WIDTH;
  localparam KNEE_WIDTH = `CSW_HDR_KNEE_WIDTH;
  localparam SLOPE_WIDTH = `CSW_HDR_SLOPE_WIDTH;
  localparam BASE_WIDTH = `CSW_HDR_BASE_WIDTH;
  localparam SHIFT_WIDTH = `CSW_HDR_SHIFT_WIDTH;
  localparam SAT_WIDTH = `CSW_HDR_SAT_WIDTH;

  // Context fields, low to high
  localparam CONTEXT_SET = 0;
  localparam CONTEXT_POLICY = CONTEXT_SET + SET_INDEX_WIDTH;
  localparam CONTEXT_TEMPORAL = CONTEXT_POLICY + 1;
  localparam CONTEXT_EXPOSURES = CONTEXT_TEMPORAL + 1;
  localparam CONTEXT_LAST = CONTEXT_EXPOSURES + EXP_WIDTH;
  localparam CONTEXT_FIRST = CONTEXT_LAST + 1;
  localparam CONTEXT_COLUMN = CONTEXT_FIRST + 1;
  localparam CONTEXT_ROW = CONTEXT_COLUMN + COORD_WIDTH;
  localparam CONTEXT_PREV = CONTEXT_ROW + COORD_WIDTH;
  localparam CONTEXT_READ_ERROR = CONTEXT_PREV + LANES * VALUE_WIDTH;
  localparam CONTEXT_MARKER = CONTEXT_READ_ERROR + 1;
  localparam CONTEXT_WIDTH = CONTEXT_MARKER + 1;

  localparam OUTPUT_WIDTH = CONTEXT_WIDTH - EXP_WIDTH - 1 + LANES * (VALUE_WIDTH + FLAG_WIDTH);

  // Exposure index that a count of E names, kept inside the built exposures
  function [1:0] last_exposure;
    input [EXP_WIDTH-1:0] exposures;
    begin
      if (exposures == {EXP_WIDTH{1'b0}}) begin
        last_exposure = 2'd0;
      end else if (exposures > EXPOSURES[EXP_WIDTH-1:0]) begin
        last_exposure = PAIRS[1:0];
      end else begin
        last_exposure = exposures[1:0] - 2'd1;
      end
    end
  endfunction

  // STALL CONTROL
  // Every stage moves on the output skid buffer's registered ready, so
  // mrg_ready never reaches the pipeline in the same cycle.
  wire                     advance;
  reg  [         STAGES:1] valid_reg;
  reg  [CONTEXT_WIDTH-1:0] context_reg[1:STAGES];

  assign grp_ready = advance && rst_n;

  wire [CONTEXT_WIDTH-1:0] in_context = {
    grp_marker,
    grp_read_error,
    grp_prev,
    grp_row,
    grp_column,
    grp_first,
    grp_last,
    grp_exposures,
    grp_temporal,
    grp_policy,
    grp_set
  };

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[STAGES-1:1], grp_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      context_reg[1] <= in_context;
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        context_reg[stage] <= context_reg[stage-1];
      end
    end
  end

  // PARAMETERS BY STAGE
  // Each stage reads the set of the group that it holds, because the groups of
  // two jobs can be in the pipeline at once. Every select is made one stage
  // ahead and registered, to keep it out of the multiplies and the threshold add.
  wire [SET_WIDTH-1:0] input_set;

  csw_hdr_set_select #(
      .PARAM_SETS(PARAM_SETS)
  ) u_input_set (
      .sets  (param_sets),
      .index (grp_set),
      .fields(input_set)
  );

  wire [2*EXPOSURES*BLACK_WIDTH-1:0] black;
  wire [PAIRS*KNEE_WIDTH-1:0] knee;
  reg [EXPOSURES*GAIN_WIDTH-1:0] gain_reg;  // of the group in stage 1
  reg [PAIRS*SLOPE_WIDTH-1:0] slope_reg;
  reg [PAIRS*BASE_WIDTH-1:0] base_reg;  // of the group entering each pair
  reg [PAIRS*SHIFT_WIDTH-1:0] shift_reg;
  wire [PAIRS-1:0] active;
  wire [PAIRS-1:0] policy;
  wire [SAT_WIDTH-1:0] saturation = input_set[`CSW_HDR_SET_SAT+:SAT_WIDTH];
  wire [1:0] in_last = last_exposure(grp_exposures);
  wire [1:0] scale_last = last_exposure(context_reg[2][CONTEXT_EXPOSURES+:EXP_WIDTH]);

  genvar exposure;
  genvar pair;
  generate
    for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin : g_exposure_set
      // Black level at quad position 2 * (row mod 2) + (column mod 2)
      localparam EVEN_ROW = `CSW_HDR_SET_BLACK + 4 * exposure * BLACK_WIDTH;
      localparam ODD_ROW = EVEN_ROW + 2 * BLACK_WIDTH;

      assign black[2*exposure*BLACK_WIDTH+:2*BLACK_WIDTH] = grp_row[0] ?
          input_set[ODD_ROW+:2*BLACK_WIDTH] : input_set[EVEN_ROW+:2*BLACK_WIDTH];
      always @(posedge clk) begin
        if (advance) begin
          gain_reg[exposure*GAIN_WIDTH+:GAIN_WIDTH] <=
              input_set[`CSW_HDR_SET_GAIN+exposure*GAIN_WIDTH+:GAIN_WIDTH];
        end
      end
    end

    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair_set
      localparam ENTRY = LINEAR_STAGES + PAIR_STAGES * pair;  // stage that feeds the pair
      localparam LAST = ENTRY + PAIR_STAGES - 1;  // last stage of the pair
      wire [SET_WIDTH-1:0] pair_set;

      csw_hdr_set_select #(
          .PARAM_SETS(PARAM_SETS)
      ) u_pair_set (
          .sets  (param_sets),
          .index (context_reg[ENTRY-1][CONTEXT_SET+:SET_INDEX_WIDTH]),
          .fields(pair_set)
      );
      wire [EXP_WIDTH-1:0] exposures = context_reg[LAST][CONTEXT_EXPOSURES+:EXP_WIDTH];

      assign knee[pair*KNEE_WIDTH+:KNEE_WIDTH] =
          input_set[`CSW_HDR_SET_KNEE+pair*KNEE_WIDTH+:KNEE_WIDTH];
      always @(posedge clk) begin
        if (advance) begin
          slope_reg[pair*SLOPE_WIDTH+:SLOPE_WIDTH] <=
              input_set[`CSW_HDR_SET_SLOPE+pair*SLOPE_WIDTH+:SLOPE_WIDTH];
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          base_reg[pair*BASE_WIDTH+:BASE_WIDTH] <=
              pair_set[`CSW_HDR_SET_BASE+pair*BASE_WIDTH+:BASE_WIDTH];
          shift_reg[pair*SHIFT_WIDTH+:SHIFT_WIDTH] <=
              pair_set[`CSW_HDR_SET_SHIFT+pair*SHIFT_WIDTH+:SHIFT_WIDTH];
        end
      end

      assign active[pair] = (exposures > pair + 1);
      assign policy[pair] = context_reg[LAST][CONTEXT_POLICY];

      // verilator lint_off UNUSEDSIGNAL
      wire unused_pair_set = &{1'b0, pair_set};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // LANES
  wire [LANES*VALUE_WIDTH-1:0] value;
  wire [ LANES*FLAG_WIDTH-1:0] flags;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [EXPOSURES*RAW_WIDTH-1:0] raw;

      for (exposure = 0; exposure < EXPOSURES; exposure = exposure + 1) begin : g_raw
        assign raw[exposure*RAW_WIDTH+:RAW_WIDTH] =
            grp_raw[(exposure*LANES+lane)*RAW_WIDTH+:RAW_WIDTH];
      end

      csw_hdr_merge_lane #(
          .EXPOSURES(EXPOSURES),
          .LANE(lane)
      ) u_lane (
          .clk(clk),
          .advance(advance),
          .in_raw(raw),
          .in_column_odd(grp_column[0]),
          .in_black(black),
          .in_knee(knee),
          .in_saturation(saturation),
          .in_last(in_last),
          .gain(gain_reg),
          .slope(slope_reg),
          .scale_last(scale_last),
          .base(base_reg),
          .shift(shift_reg),
          .active(active),
          .policy(policy),
          .out_value(value[lane*VALUE_WIDTH+:VALUE_WIDTH]),
          .out_flags(flags[lane*FLAG_WIDTH+:FLAG_WIDTH])
      );
    end
  endgenerate

  // OUTPUT SKID
  wire [CONTEXT_WIDTH-1:0] out_context = context_reg[STAGES];
  wire skid_valid;

  csw_skid #(
      .WIDTH(OUTPUT_WIDTH)
  ) u_output_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(valid_reg[STAGES]),
      .s_ready(advance),
      .s_data({
        out_context[CONTEXT_MARKER],
        out_context[CONTEXT_READ_ERROR],
        value,
        flags,
        out_context[CONTEXT_PREV+:LANES*VALUE_WIDTH],
        out_context[CONTEXT_ROW+:COORD_WIDTH],
        out_context[CONTEXT_COLUMN+:COORD_WIDTH],
        out_context[CONTEXT_FIRST],
        out_context[CONTEXT_LAST],
        out_context[CONTEXT_TEMPORAL],
        out_context[CONTEXT_SET+:SET_INDEX_WIDTH]
      }),
      .m_valid(skid_valid),
      .m_ready(mrg_ready),
      .m_data({
        mrg_marker,
        mrg_read_error,
        mrg_value,
        mrg_flags,
        mrg_prev,
        mrg_row,
        mrg_column,
        mrg_first,
        mrg_last,
        mrg_temporal,
        mrg_set
      })
  );

  assign mrg_valid = skid_valid && rst_n;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_fields = &{
    1'b0,
    input_set,
    grp_row[COORD_WIDTH-1:1],
    out_context[CONTEXT_EXPOSURES+:EXP_WIDTH],
    out_context[CONTEXT_POLICY]
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
