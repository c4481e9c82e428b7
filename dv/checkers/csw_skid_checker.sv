// Handshake, occupancy and order properties of csw_skid.
module csw_skid_checker #(
    parameter WIDTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data
);

  wire s_fire = s_valid && s_ready;
  wire m_fire = m_valid && m_ready;

  // OCCUPANCY
  reg [      1:0] held_reg;  // beats in minus beats out
  reg [WIDTH-1:0] contents[0:1];
  reg             head_reg;
  reg             tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 2'd0;
      head_reg <= 1'b0;
      tail_reg <= 1'b0;
    end else begin
      held_reg <= held_reg + s_fire - m_fire;
      if (s_fire) begin
        contents[tail_reg] <= s_data;
        tail_reg <= !tail_reg;
      end
      if (m_fire) begin
        head_reg <= !head_reg;
      end
    end
  end

  assert_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg <= 2'd2)
  else $error("csw_skid: beats in minus beats out left 0 to 2");

  // Ready is registered, so it falls only once both entries are taken.
  assert_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (held_reg != 2'd2))
  else $error("csw_skid: s_ready disagrees with %0d beats held", held_reg);

  assert_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (held_reg != 2'd0))
  else $error("csw_skid: m_valid disagrees with %0d beats held", held_reg);

  // OUTPUT
  assert_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("csw_skid: output beat changed before it was taken");

  assert_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data === contents[head_reg])
  else $error("csw_skid: output beat out of order");

endmodule
