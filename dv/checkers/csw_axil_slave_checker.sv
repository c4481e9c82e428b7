// Channel, response and reset properties of csw_axil_slave.
module csw_axil_slave_checker #(
    parameter ADDR_WIDTH = 12,
    parameter DATA_WIDTH = 32
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input wire                  s_axil_awvalid,
    input wire                  s_axil_awready,
    input wire                  s_axil_wvalid,
    input wire                  s_axil_wready,
    input wire [           1:0] s_axil_bresp,
    input wire                  s_axil_bvalid,
    input wire                  s_axil_bready,
    input wire                  s_axil_arvalid,
    input wire                  s_axil_arready,
    input wire [DATA_WIDTH-1:0] s_axil_rdata,
    input wire [           1:0] s_axil_rresp,
    input wire                  s_axil_rvalid,
    input wire                  s_axil_rready,

    // REGISTER ACCESS
    input wire write_fire,
    input wire write_mapped,
    input wire read_mapped
);

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // Write halves accepted and not yet performed
  reg [1:0] aw_held;
  reg [1:0] w_held;

  // Writes performed and reads accepted, not yet answered
  reg [1:0] b_open;
  reg [1:0] ar_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 2'd0;
      w_held  <= 2'd0;
      b_open  <= 2'd0;
      ar_open <= 2'd0;
    end else begin
      aw_held <= aw_held + aw_fire - write_fire;
      w_held  <= w_held + w_fire - write_fire;
      b_open  <= b_open + write_fire - b_fire;
      ar_open <= ar_open + ar_fire - r_fire;
    end
  end

  // RESET
  assert_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("csw_axil_slave: ready high in reset");

  assert_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("csw_axil_slave: response valid high in reset");

  // ONE TRANSFER IN FLIGHT
  // The next write's address and data may be held while a response waits,
  // so two writes can be open. A third must wait for the held one to be performed.
  assert_one_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held <= 2'd1 && w_held <= 2'd1)
  else $error("csw_axil_slave: write address or data accepted while another is held");

  assert_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= 2'd1)
  else $error("csw_axil_slave: second read accepted before the response");

  assert_write_joined :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> aw_held == 2'd1 &&
      w_held == 2'd1 && !s_axil_bvalid)
  else $error("csw_axil_slave: write performed without both halves or while a response waits");

  assert_b_for_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> b_open == 2'd1)
  else $error("csw_axil_slave: write response without exactly one write performed");

  assert_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && write_fire |=> s_axil_bvalid)
  else $error("csw_axil_slave: write performed without a response");

  assert_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ar_fire |=> ##1 s_axil_rvalid && s_axil_rresp == ($past(read_mapped) ? 2'b00 : 2'b10))
  else $error("csw_axil_slave: read answered late or with a response that disagrees with the decode");

  // RESPONSE HOLD
  assert_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("csw_axil_slave: write response dropped or changed before bready");

  assert_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
      $stable(s_axil_rresp))
  else $error("csw_axil_slave: read response dropped or changed before rready");

  // RESPONSE CODES
  assert_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && write_fire |=> s_axil_bresp == (($past(write_mapped)) ? 2'b00 : 2'b10))
  else $error("csw_axil_slave: write response disagrees with the decode");

  assert_resp_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_axil_bvalid || s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10) &&
      (!s_axil_rvalid || s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10))
  else $error("csw_axil_slave: response neither OKAY nor SLVERR");

endmodule
