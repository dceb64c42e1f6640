// Pipelined signed multiplier

module olt_loop_mult
  import olt_loop_pkg::*;
(
    input  logic                           clk_i,
    input  logic signed [   MultWidth-1:0] a_i,
    input  logic signed [   MultWidth-1:0] b_i,
    output logic signed [ProductWidth-1:0] product_o
);

  logic signed [MultWidth-1:0] a_q;
  logic signed [MultWidth-1:0] b_q;
  logic signed [ProductWidth-1:0] product_q;

  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
    product_q <= a_q * b_q;
  end

  assign product_o = product_q;

endmodule
