// AXI4-Lite slave channels with one read in flight and one write held behind a waiting response.
module csw_axil_slave #(
    parameter ADDR_WIDTH = 12,
    parameter DATA_WIDTH = 32
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input  wire [  ADDR_WIDTH-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [  DATA_WIDTH-1:0] s_axil_wdata,
    input  wire [DATA_WIDTH/8-1:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [  ADDR_WIDTH-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [  DATA_WIDTH-1:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // REGISTER WRITE
    output wire                                       write_fire,
    output reg  [ADDR_WIDTH-$clog2(DATA_WIDTH/8)-1:0] write_addr,
    output reg  [                     DATA_WIDTH-1:0] write_data,
    output reg  [                   DATA_WIDTH/8-1:0] write_strb,
    input  wire                                       write_mapped,

    // REGISTER READ
    output reg  [ADDR_WIDTH-$clog2(DATA_WIDTH/8)-1:0] read_addr,
    input  wire [                     DATA_WIDTH-1:0] read_data,
    input  wire                                       read_mapped
);

  localparam OFFSET_WIDTH = $clog2(DATA_WIDTH / 8);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Only word addresses are decoded, so the byte offset bits are ignored.
  wire unused_inputs = &{
    1'b0, s_axil_awaddr[OFFSET_WIDTH-1:0], s_axil_araddr[OFFSET_WIDTH-1:0], s_axil_awprot,
    s_axil_arprot
  };

  // WRITE CHANNELS
  // The address and data are held until both are in and the response
  // channel is free, so the write takes effect in one cycle.
  reg aw_held_reg;
  reg w_held_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;

  assign write_fire = aw_held_reg && w_held_reg && !bvalid_reg;

  assign s_axil_awready = rst_n && !aw_held_reg;
  assign s_axil_wready = rst_n && !w_held_reg;
  assign s_axil_bvalid = rst_n && bvalid_reg;
  assign s_axil_bresp = bresp_reg;

  // READ CHANNELS
  reg                   ar_held_reg;
  reg                   rvalid_reg;
  reg  [DATA_WIDTH-1:0] rdata_reg;
  reg  [           1:0] rresp_reg;

  wire                  ar_fire = s_axil_arvalid && s_axil_arready;
  wire                  r_fire = s_axil_rvalid && s_axil_rready;

  assign s_axil_arready = rst_n && !ar_held_reg && !rvalid_reg;
  assign s_axil_rvalid  = rst_n && rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  // CHANNEL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      ar_held_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_reg <= 1'b1;
      end else if (write_fire) begin
        aw_held_reg <= 1'b0;
      end
      if (w_fire) begin
        w_held_reg <= 1'b1;
      end else if (write_fire) begin
        w_held_reg <= 1'b0;
      end
      if (write_fire) begin
        bvalid_reg <= 1'b1;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end
      ar_held_reg <= ar_fire;
      if (ar_held_reg) begin
        rvalid_reg <= 1'b1;
      end else if (r_fire) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // REQUEST HOLDS
  always @(posedge clk) begin
    if (aw_fire) begin
      write_addr <= s_axil_awaddr[ADDR_WIDTH-1:OFFSET_WIDTH];
    end
    if (w_fire) begin
      write_data <= s_axil_wdata;
      write_strb <= s_axil_wstrb;
    end
    if (ar_fire) begin
      read_addr <= s_axil_araddr[ADDR_WIDTH-1:OFFSET_WIDTH];
    end
  end

  // RESPONSES
  always @(posedge clk) begin
    if (write_fire) begin
      bresp_reg <= write_mapped ? RESP_OKAY : RESP_SLVERR;
    end
    if (ar_held_reg) begin
      rdata_reg <= read_data;
      rresp_reg <= read_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

endmodule
