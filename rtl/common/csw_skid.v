// Two-entry skid buffer with registered ready and data.
module csw_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg             main_valid_reg;
  reg [WIDTH-1:0] main_data_reg;
  reg             spare_valid_reg;
  reg [WIDTH-1:0] spare_data_reg;

  assign s_ready = !spare_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

  wire s_fire = s_valid && !spare_valid_reg;
  wire m_fire = main_valid_reg && m_ready;

  // VALID FLAGS
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      if (!main_valid_reg || m_fire) begin
        main_valid_reg  <= spare_valid_reg || s_fire;
        spare_valid_reg <= 1'b0;
      end else if (s_fire) begin
        spare_valid_reg <= 1'b1;
      end
    end
  end

  // DATA
  always @(posedge clk) begin
    if (!main_valid_reg || m_fire) begin
      main_data_reg <= spare_valid_reg ? spare_data_reg : s_data;
    end
    if (s_fire && main_valid_reg && !m_fire) begin
      spare_data_reg <= s_data;
    end
  end

endmodule
