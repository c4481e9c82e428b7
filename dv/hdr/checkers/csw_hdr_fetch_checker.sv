`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_fetch_checker #(
    parameter GROUP_BITS = 1
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          job_push,
    input wire                          job_ready,
    input wire [`CSW_AXI_ID_WIDTH-1:0]  arid,
    input wire [  `CSW_ADDR_WIDTH-1:0]  araddr,
    input wire [                  7:0]  arlen,
    input wire [                  2:0]  arsize,
    input wire [                  1:0]  arburst,
    input wire                          arlock,
    input wire [                  3:0]  arcache,
    input wire [                  2:0]  arprot,
    input wire [                  3:0]  arqos,
    input wire                          arvalid,
    input wire                          arready,
    input wire                          rvalid,
    input wire                          rready,
    input wire                          rlast,
    input wire                          grp_valid,
    input wire                          grp_ready,
    input wire [        GROUP_BITS-1:0] grp_payload,
    // internal
    input wire [                  3:0]  job_count,
    input wire                          slot_alloc,
    input wire                          slice_start,
    input wire [                  2:0]  slice_bursts,
    input wire                          slot_free,
    input wire [                  2:0]  free_count,
    input wire [                  6:0]  alloc_ptr,
    input wire [                  6:0]  free_ptr,
    input wire [                  6:0]  slots_free,
    input wire [                 63:0]  slot_landed,
    input wire [                  7:0]  bank_rd_en,
    input wire [                 47:0]  bank_rd_addr,
    input wire                          out_push,
    input wire [                  2:0]  out_count,
    input wire                          slice_waiting
);

  localparam SLOTS = `CSW_HDR_RING_SLOTS;
  localparam BANKS = `CSW_HDR_RING_BANKS;
  localparam MAX_BURSTS = `CSW_MAX_READ_BURSTS;

  wire [6:0] used = alloc_ptr - free_ptr;

  // OUTSTANDING BURSTS AT THE PORT
  integer outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + ((arvalid && arready) ? 1 : 0) -
          ((rvalid && rready && rlast) ? 1 : 0);
    end
  end

  // BURSTS LEFT IN THE SLICE BEING ALLOCATED
  integer slice_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_left <= 0;
    end else if (slice_start) begin
      slice_left <= slice_bursts - 1;
    end else if (slot_alloc) begin
      slice_left <= slice_left - 1;
    end
  end

  // RESET
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready && !arvalid && !rready && !grp_valid)
  else $error("csw_hdr_fetch: ready or valid high while rst_n is low");

  rready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> rready)
  else $error("csw_hdr_fetch: rready low out of reset");

  // HANDSHAKES
  // Each antecedent also takes the sampled reset, because a testbench may release rst_n at
  // the edge that samples it low, and disable iff sees the new value there.
  grp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && grp_valid && !grp_ready |=> grp_valid && $stable(
      grp_payload
  ))
  else $error("csw_hdr_fetch: group changed or dropped while held");

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen}
  ))
  else $error("csw_hdr_fetch: read address changed or dropped while held");

  job_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready)
  else $error("csw_hdr_fetch: job pushed into a full context FIFO");

  // READ BURSTS
  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == 0 && arsize == 3'd5 && arburst == 2'b01 && !arlock &&
      arcache == `CSW_AXI_CACHE && arprot == 3'd0 && arqos == 4'd0)
  else $error("csw_hdr_fetch: read burst with a wrong fixed field");

  ar_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen < 8'd8 && ({1'b0, araddr[7:0]} + ({1'b0, arlen} + 9'd1) * 9'd32 <= 9'd256))
  else $error("csw_hdr_fetch: read burst at %h of %0d beats crosses 256 bytes", araddr, arlen + 1);

  outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_BURSTS)
  else $error("csw_hdr_fetch: %0d read bursts outstanding", outstanding);

  // RING ORDER
  alloc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> alloc_ptr == $past(alloc_ptr) + ($past(slot_alloc) ? 7'd1 : 7'd0))
  else $error("csw_hdr_fetch: slot allocated out of order");

  free_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> free_ptr == $past(free_ptr) + ($past(slot_free) ? {4'd0, $past(free_count)} : 7'd0))
  else $error("csw_hdr_fetch: slots freed out of order");

  ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= SLOTS)
  else $error("csw_hdr_fetch: %0d slots in use", used);

  free_count_match :
  assert property (@(posedge clk) disable iff (!rst_n) slots_free == 7'(SLOTS) - used)
  else $error("csw_hdr_fetch: free slot count %0d with %0d slots in use", slots_free, used);

  free_behind_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free |-> free_count != 3'd0 && {4'd0, free_count} <= used)
  else $error("csw_hdr_fetch: free of %0d slots passes the allocation", free_count);

  free_only_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free |-> slot_landed[free_ptr[5:0]+{3'd0, free_count}-6'd1])
  else $error("csw_hdr_fetch: slots freed before their data landed");

  slice_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_start |-> slice_left == 0 && slice_bursts != 3'd0 && slice_bursts <= BANKS)
  else $error("csw_hdr_fetch: slice of %0d bursts starts inside another", slice_bursts);

  slice_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_alloc && !slice_start |-> slice_left > 0)
  else $error("csw_hdr_fetch: burst allocated outside a slice");

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [5:0] slot = {bank_rd_addr[bank*6+3+:3], bank[2:0]};
      wire [5:0] offset = slot - free_ptr[5:0];

      read_landed :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_rd_en[bank] |-> slot_landed[slot] && {1'b0, offset} < used)
      else $error("csw_hdr_fetch: group read from slot %0d, not landed or not in use", slot);
    end
  endgenerate

  // FIFOS
  context_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= 4'd8)
  else $error("csw_hdr_fetch: %0d jobs in the context FIFO", job_count);

  out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push |-> out_count < 3'd4 || (grp_valid && grp_ready))
  else $error("csw_hdr_fetch: group pushed into a full output buffer");

  // COVER POINTS
  cover_ring_full_slice_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) used == SLOTS && slice_waiting);

endmodule
