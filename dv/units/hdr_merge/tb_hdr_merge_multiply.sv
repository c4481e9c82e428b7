`timescale 1ns / 1ps

module tb;
  parameter int VECTORS = 200000;
  parameter int WATCHDOG_CYCLES = 400000;

  localparam int CORNER_VECTORS = 1000;

  logic clk = 1'b0;
  int cycle = 0;
  int errors = 0;
  int checked = 0;

  always #1 clk = ~clk;

  // MULTIPLIERS AS THE MERGE BUILDS THEM
  logic [19:0] gain;
  logic [15:0] level;
  wire [35:0] gain_sum;
  wire [35:0] gain_carry;

  logic [15:0] slope;
  logic [15:0] excess;
  wire [31:0] slope_sum;
  wire [31:0] slope_carry;

  logic [24:0] diff;
  logic [8:0] alpha;
  wire [34:0] blend_sum;
  wire [34:0] blend_carry;

  csw_hdr_multiply #(
      .A_WIDTH(20),
      .B_WIDTH(16),
      .WIDTH(36),
      .SIGNED_A(0)
  ) u_gain (
      .a(gain),
      .b(level),
      .sum(gain_sum),
      .carry(gain_carry)
  );

  csw_hdr_multiply #(
      .A_WIDTH(16),
      .B_WIDTH(16),
      .WIDTH(32),
      .SIGNED_A(0)
  ) u_slope (
      .a(slope),
      .b(excess),
      .sum(slope_sum),
      .carry(slope_carry)
  );

  csw_hdr_multiply #(
      .A_WIDTH(25),
      .B_WIDTH(9),
      .WIDTH(35),
      .SIGNED_A(1)
  ) u_blend (
      .a(diff),
      .b(alpha),
      .sum(blend_sum),
      .carry(blend_carry)
  );

  // OPERANDS
  // Single bits, all ones and their neighbours, then random values
  function automatic logic [31:0] corner(input int index, input int width);
    logic [31:0] ones = (32'd1 << width) - 32'd1;
    int kind = index % (width + 6);
    if (kind < width) return 32'd1 << kind;
    case (kind - width)
      0: return 32'd0;
      1: return ones;
      2: return ones >> 1;
      3: return (32'd1 << (width - 1)) | 32'd1;
      4: return ones & ~(32'd1 << (index % width));
      default: return ones ^ (ones >> (index % width));
    endcase
  endfunction

  // Operand a of a pair runs fastest, so the first vectors cross every corner
  // of a with every corner of b.
  function automatic logic [31:0] pick(input int vector, input bit second, input int width,
                                       input int other_width);
    logic [31:0] ones = (32'd1 << width) - 32'd1;
    if (vector < CORNER_VECTORS) begin
      return corner(second ? vector / (other_width + 6) : vector, width);
    end
    case ($urandom_range(0, 3))
      0: return $urandom & ones;
      1: return ones ^ ($urandom & ($urandom & ones));
      2: return corner($urandom, width);
      default: return ($urandom & ones) >> $urandom_range(0, width - 1);
    endcase
  endfunction

  // CHECK
  task automatic check(input string name, input longint expected, input longint got);
    if (expected != got) begin
      errors++;
      if (errors <= 20) begin
        $display("CSW_ERROR %s: gain %0d level %0d slope %0d excess %0d diff %0d alpha %0d: %0d, expected %0d",
                 name, gain, level, slope, excess, $signed(diff), alpha, got, expected);
      end
    end
  endtask

  initial begin
    longint mask;
    for (int vector = 0; vector < VECTORS; vector++) begin
      gain   = 20'(pick(vector, 1'b0, 20, 16));
      level  = 16'(pick(vector, 1'b1, 16, 20));
      slope  = 16'(pick(vector, 1'b0, 16, 16));
      excess = 16'(pick(vector, 1'b1, 16, 16));
      diff   = 25'(pick(vector, 1'b0, 25, 9));
      alpha  = 9'(pick(vector, 1'b1, 9, 25));
      @(posedge clk);

      mask = (64'd1 << 36) - 1;
      check("gain", (longint'(gain) * longint'(level)) & mask, (gain_sum + gain_carry) & mask);
      mask = (64'd1 << 32) - 1;
      check("slope", (longint'(slope) * longint'(excess)) & mask,
            (slope_sum + slope_carry) & mask);
      mask = (64'd1 << 35) - 1;
      check("blend", (longint'($signed(diff)) * longint'(alpha)) & mask,
            (blend_sum + blend_carry) & mask);
      checked++;
    end

    $display("CSW_MEASURE hdr-merge-multiply vectors %0d errors %0d", checked, errors);
    if (errors == 0 && checked == VECTORS) $display("CSW_TEST_RESULT PASS");
    else $display("CSW_TEST_RESULT FAIL");
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("CSW_ERROR watchdog: test did not finish");
      $display("CSW_TEST_RESULT FAIL");
      $finish;
    end
  end

endmodule
