// Landing ring of the HDR fetch unit: 64 burst slots in eight RAM banks.
`include "csw_defs.vh"
`include "csw_hdr_defs.vh"

module csw_hdr_fetch_ring #(
    parameter AXI_DATA_WIDTH = 256
) (
    input wire clk,
    input wire rst_n,

    // SLOTS
    input  wire                                     slot_alloc,
    input  wire                                     slot_free,
    input  wire [                              2:0] free_count,
    output wire [$clog2(`CSW_HDR_RING_SLOTS+1)-1:0] slots_free,
    output wire [          `CSW_HDR_RING_SLOTS-1:0] slot_landed,
    output wire [          `CSW_HDR_RING_SLOTS-1:0] slot_failed,

    // READ DATA
    input wire                      r_fire,
    input wire [AXI_DATA_WIDTH-1:0] r_data,
    input wire                      r_error,
    input wire                      r_last,

    // BANK READS
    input  wire [                            `CSW_HDR_RING_BANKS-1:0] bank_rd_en,
    input  wire [`CSW_HDR_RING_BANKS*$clog2(`CSW_HDR_RING_SLOTS)-1:0] bank_rd_addr,
    output wire [             `CSW_HDR_RING_BANKS*AXI_DATA_WIDTH-1:0] bank_rd_data
);

  localparam SLOTS = `CSW_HDR_RING_SLOTS;
  localparam BANKS = `CSW_HDR_RING_BANKS;
  localparam SLOT_WIDTH = $clog2(SLOTS);
  localparam POINTER_WIDTH = SLOT_WIDTH + 1;
  localparam BANK_WIDTH = $clog2(BANKS);
  localparam BEAT_WIDTH = $clog2(`CSW_HDR_SLOT_BEATS);
  localparam ENTRY_WIDTH = SLOT_WIDTH;

  // POINTERS
  // The free slot count is kept in a register of its own rather than taken from the pointers,
  // so the issue side's room check starts from flops.
  reg [POINTER_WIDTH-1:0] alloc_ptr_reg;
  reg [POINTER_WIDTH-1:0] free_ptr_reg;
  reg [POINTER_WIDTH-1:0] slots_free_reg;

  wire [POINTER_WIDTH-1:0] freed = slot_free ? {{(POINTER_WIDTH - 3) {1'b0}}, free_count} :
      {POINTER_WIDTH{1'b0}};
  wire [POINTER_WIDTH-1:0] free_plus = slots_free_reg + freed;

  assign slots_free = slots_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg  <= {POINTER_WIDTH{1'b0}};
      free_ptr_reg   <= {POINTER_WIDTH{1'b0}};
      slots_free_reg <= SLOTS[POINTER_WIDTH-1:0];
    end else begin
      slots_free_reg <= slot_alloc ? free_plus - {{(POINTER_WIDTH - 1) {1'b0}}, 1'b1} : free_plus;
      if (slot_alloc) begin
        alloc_ptr_reg <= alloc_ptr_reg + {{(POINTER_WIDTH - 1) {1'b0}}, 1'b1};
      end
      if (slot_free) begin
        free_ptr_reg <= free_ptr_reg + {{(POINTER_WIDTH - 3) {1'b0}}, free_count};
      end
    end
  end

  // LANDING REGISTER
  reg                      land_valid_reg;
  reg [AXI_DATA_WIDTH-1:0] land_data_reg;
  reg [    SLOT_WIDTH-1:0] land_slot_reg;
  reg [    BEAT_WIDTH-1:0] land_beat_reg;
  reg                      land_last_reg;
  reg                      land_error_reg;
  reg [    SLOT_WIDTH-1:0] arrive_slot_reg;  // slot of the burst now arriving
  reg [    BEAT_WIDTH-1:0] arrive_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      land_valid_reg  <= 1'b0;
      arrive_slot_reg <= {SLOT_WIDTH{1'b0}};
      arrive_beat_reg <= {BEAT_WIDTH{1'b0}};
    end else begin
      land_valid_reg <= r_fire;
      if (r_fire) begin
        arrive_slot_reg <= r_last ? arrive_slot_reg + {{(SLOT_WIDTH - 1) {1'b0}}, 1'b1} :
            arrive_slot_reg;
        arrive_beat_reg <= r_last ? {BEAT_WIDTH{1'b0}} :
            arrive_beat_reg + {{(BEAT_WIDTH - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      land_data_reg  <= r_data;
      land_slot_reg  <= arrive_slot_reg;
      land_beat_reg  <= arrive_beat_reg;
      land_last_reg  <= r_last;
      land_error_reg <= r_error;
    end
  end

  // SLOT STATE
  reg [SLOTS-1:0] landed_reg;
  reg [SLOTS-1:0] failed_reg;

  assign slot_landed = landed_reg;
  assign slot_failed = failed_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [SLOT_WIDTH-1:0] offset = slot[SLOT_WIDTH-1:0] - free_ptr_reg[SLOT_WIDTH-1:0];
      wire release_slot = slot_free && (offset < {{(SLOT_WIDTH - 3) {1'b0}}, free_count});
      wire landing = land_valid_reg && (land_slot_reg == slot[SLOT_WIDTH-1:0]);

      always @(posedge clk) begin
        if (!rst_n || release_slot) begin
          landed_reg[slot] <= 1'b0;
          failed_reg[slot] <= 1'b0;
        end else if (landing) begin
          landed_reg[slot] <= landed_reg[slot] || land_last_reg;
          failed_reg[slot] <= failed_reg[slot] || land_error_reg;
        end
      end
    end
  endgenerate

  // BANKS
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire write = land_valid_reg && (land_slot_reg[BANK_WIDTH-1:0] == bank[BANK_WIDTH-1:0]);

      csw_ram_1r1w #(
          .WIDTH(AXI_DATA_WIDTH),
          .DEPTH(SLOTS)
      ) u_bank (
          .clk(clk),
          .rd_en(bank_rd_en[bank]),
          .rd_addr(bank_rd_addr[bank*ENTRY_WIDTH+:ENTRY_WIDTH]),
          .rd_data(bank_rd_data[bank*AXI_DATA_WIDTH+:AXI_DATA_WIDTH]),
          .wr_en(write),
          .wr_addr({land_slot_reg[SLOT_WIDTH-1:BANK_WIDTH], land_beat_reg}),
          .wr_data(land_data_reg),
          .wr_mask({AXI_DATA_WIDTH{1'b1}})
      );
    end
  endgenerate

endmodule
