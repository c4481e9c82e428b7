module csw_hdr_merge_checker #(
    parameter LANES = 8,
    parameter EXPOSURES = 4,
    parameter STAGES = 12
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           grp_valid,
    input wire                           grp_ready,
    input wire                           grp_marker,
    input wire                           grp_read_error,
    input wire [EXPOSURES*LANES*16-1:0] grp_raw,
    input wire [          LANES*24-1:0] grp_prev,
    input wire [                  11:0] grp_row,
    input wire [                  11:0] grp_column,
    input wire                           grp_first,
    input wire                           grp_last,
    input wire [                   2:0] grp_exposures,
    input wire                           grp_temporal,
    input wire                           grp_policy,
    input wire [                   1:0] grp_set,
    input wire                           mrg_valid,
    input wire                           mrg_ready,
    input wire                           mrg_marker,
    input wire                           mrg_read_error,
    input wire [          LANES*24-1:0] mrg_value,
    input wire [           LANES*4-1:0] mrg_flags,
    input wire [          LANES*24-1:0] mrg_prev,
    input wire [                  11:0] mrg_row,
    input wire [                  11:0] mrg_column,
    input wire                           mrg_first,
    input wire                           mrg_last,
    input wire                           mrg_temporal,
    input wire [                   1:0] mrg_set,
    input wire                           advance,
    input wire [              STAGES:1] stage_valid
);

  localparam CAPACITY = STAGES + 2;
  localparam ORDER_DEPTH = 32;
  localparam ORDER_WIDTH = 2 + LANES * 24 + 24 + 3 + 3 + 2;

  wire grp_fire = grp_valid && grp_ready;
  wire mrg_fire = mrg_valid && mrg_ready;

  wire [EXPOSURES*LANES*16+LANES*24+35:0] grp_payload = {
    grp_marker,
    grp_read_error,
    grp_raw,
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
  wire [LANES*52+31:0] mrg_payload = {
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
  };

  // HANDSHAKES
  grp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_ready |=> grp_valid && $stable(grp_payload))
  else $error("csw_hdr_merge: group withdrawn or changed before it was taken");

  mrg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_valid && !mrg_ready |=> mrg_valid && $stable(mrg_payload))
  else $error("csw_hdr_merge: merged group withdrawn or changed before it was taken");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !grp_ready && !mrg_valid)
  else $error("csw_hdr_merge: handshake output high in reset");

  // GROUP AND MARKER COUNTS
  reg [31:0] groups_in_reg;
  reg [31:0] groups_out_reg;
  reg [31:0] markers_in_reg;
  reg [31:0] markers_out_reg;
  wire [31:0] in_flight = groups_in_reg - groups_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      groups_in_reg   <= 32'd0;
      groups_out_reg  <= 32'd0;
      markers_in_reg  <= 32'd0;
      markers_out_reg <= 32'd0;
    end else begin
      groups_in_reg   <= groups_in_reg + {31'd0, grp_fire};
      groups_out_reg  <= groups_out_reg + {31'd0, mrg_fire};
      markers_in_reg  <= markers_in_reg + {31'd0, grp_fire && grp_marker};
      markers_out_reg <= markers_out_reg + {31'd0, mrg_fire && mrg_marker};
    end
  end

  in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= CAPACITY && in_flight >= $countones(stage_valid) &&
      in_flight <= $countones(stage_valid) + 2)
  else $error("csw_hdr_merge: %0d groups in flight with %0d stages full", in_flight,
              $countones(stage_valid));

  output_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_valid |-> in_flight != 32'd0)
  else $error("csw_hdr_merge: merged group with no group taken");

  markers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) markers_out_reg <= markers_in_reg)
  else $error("csw_hdr_merge: more markers out than in");

  // OUTPUT SKID
  // The pipeline stops only while the skid buffer holds two groups.
  stall_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |-> mrg_valid)
  else $error("csw_hdr_merge: pipeline stalled with room in the skid buffer");

  last_stage_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[STAGES] && !advance |=> stage_valid[STAGES])
  else $error("csw_hdr_merge: last stage dropped a group under a stall");

  // ORDER AND PASS-THROUGH FIELDS
  reg [ORDER_WIDTH-1:0] order[0:ORDER_DEPTH-1];
  reg [4:0] order_head_reg;
  reg [4:0] order_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg <= 5'd0;
      order_tail_reg <= 5'd0;
    end else begin
      if (grp_fire) begin
        order[order_tail_reg] <= {
          grp_marker,
          grp_read_error,
          grp_prev,
          grp_row,
          grp_column,
          grp_first,
          grp_last,
          grp_temporal,
          grp_exposures,
          grp_set
        };
        order_tail_reg <= order_tail_reg + 5'd1;
      end
      if (mrg_fire) begin
        order_head_reg <= order_head_reg + 5'd1;
      end
    end
  end

  wire [ORDER_WIDTH-1:0] head = order[order_head_reg];
  wire [2:0] head_exposures = head[4:2];
  wire [LANES*24+28:0] mrg_fields = {
    mrg_marker,
    mrg_read_error,
    mrg_prev,
    mrg_row,
    mrg_column,
    mrg_first,
    mrg_last,
    mrg_temporal
  };

  output_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_valid |-> mrg_fields == head[ORDER_WIDTH-1:5] && mrg_set == head[1:0])
  else $error("csw_hdr_merge: merged group out of order or its fields changed");

  // Ghost bits of pairs at or above E - 1 are 0
  reg [LANES*4-1:0] ghost_allowed;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ghost_allowed[lane*4+:4] = {
        1'b1, head_exposures > 3'd3, head_exposures > 3'd2, head_exposures > 3'd1
      };
    end
  end

  unused_ghost_bits_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_valid && !mrg_marker |-> (mrg_flags & ~ghost_allowed) == {LANES * 4{1'b0}})
  else $error("csw_hdr_merge: ghost bit set for a pair beyond the job's exposures");

  // COVER
  cover_stall :
  cover property (@(posedge clk) disable iff (!rst_n) !advance && stage_valid[STAGES]);

  cover_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) mrg_fire ##1 mrg_fire ##1 mrg_fire);

endmodule
