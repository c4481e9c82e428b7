// Control outputs of the block through reset and after it, for runs that start from X.
module csw_gls_monitor (
    input logic clk,
    input logic rst_n,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic irq
);
  import csw_register_pkg::*;

  localparam int HANDSHAKES = 10;

  wire [HANDSHAKES-1:0] handshakes = {
    m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid
  };
  wire [HANDSHAKES:0] controls = {handshakes, irq};

  // RESET AS SAMPLED
  logic reset_seen = 0;
  longint unsigned reset_edges = 0;
  longint unsigned reset_cycles = 0;
  longint unsigned known_cycles = 0;
  longint first_known = -1;
  int unknown_at_start = -1;
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1;
      reset_edges <= reset_edges + 1;
    end
  end

  function automatic int count_unknown(logic [HANDSHAKES:0] value);
    int count = 0;
    foreach (value[i]) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  // The first clock edge comes at 1.302 ns.
  initial #1 unknown_at_start = count_unknown(controls);

  task automatic report(string message);
    errors++;
    csw_log::error(message);
  endtask

  // CHECKS AT MID-CYCLE
  // The testbench drives rst_n after a rising edge, so its value here is the
  // one the next edge samples. The outputs are judged as that edge sees them.
  always @(negedge clk) begin
    if (reset_seen && rst_n === 1'b0) begin
      reset_cycles++;
      if (handshakes !== '0) begin
        report($sformatf("valid or ready not low in reset cycle %0d: %b", reset_cycles, handshakes));
      end
      if (first_known < 0 && !$isunknown(controls)) first_known = reset_edges;
    end else if (reset_seen) begin
      known_cycles++;
      if ($isunknown(controls)) begin
        report($sformatf("control output unknown %0d cycles after reset: %b", known_cycles, controls));
      end
    end
  end

  final begin
    $display("CSW_GLS %0d of %0d control outputs unknown before the first clock edge", unknown_at_start,
             HANDSHAKES + 1);
    $display("CSW_GLS rst_n sampled low at %0d edges, every control output known after edge %0d",
             reset_edges, first_known);
    $display("CSW_GLS %0d cycles in reset and %0d after it checked, %0d errors", reset_cycles, known_cycles,
             errors);
    if (known_cycles == 0 || errors > 0) $display("CSW_TEST_RESULT FAIL");
  end

endmodule
