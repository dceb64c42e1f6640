// Pipelined signed multiplier

module olt_loop_mult
  import olt_loop_pkg::*;
(
    input  logic                           clk_i,
    input  logic signed [   MultWidth-1:0] a_i,
    input  logic signed [   MultWidth-1:0] b_i,
    output logic signed [ProductWidth-1:0] product_o
);

  localparam int unsigned SignBit = MultWidth - 1;
  localparam int unsigned HighWidth = ProductWidth - MultWidth;

  logic signed [MultWidth-1:0] a_q;
  logic signed [MultWidth-1:0] b_q;
  logic [MultWidth-1:0] a_bits;
  logic [MultWidth-1:0] b_bits;
  logic [ProductWidth-1:0] raw_product_q;
  logic [HighWidth-1:0] correction_q;
  logic [HighWidth-1:0] high;

  assign a_bits = $unsigned(a_q);
  assign b_bits = $unsigned(b_q);

  // Multiply the operand bits as unsigned numbers and keep the sign terms apart. Synthesis
  // widens a signed multiply to the full product width, which doubles its partial products.
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
    raw_product_q <= $unsigned(a_q) * $unsigned(b_q);
    correction_q <= (a_q[SignBit] ? b_bits : '0) + (b_q[SignBit] ? a_bits : '0);
  end

  // Take the sign terms off the upper half
  assign high = raw_product_q[ProductWidth-1:MultWidth] - correction_q;
  assign product_o = {high, raw_product_q[MultWidth-1:0]};

endmodule
