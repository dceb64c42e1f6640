// Loop multiplier sweep bench

module tb_loop_mult
  import olt_loop_pkg::*;
#(
    parameter int unsigned Copies = 64
) (
    input  logic                                clk_i,
    input  logic [Copies-1:0][   MultWidth-1:0] a_i,
    input  logic [Copies-1:0][   MultWidth-1:0] b_i,
    output logic [Copies-1:0][ProductWidth-1:0] product_o
);

  for (genvar i = 0; i < Copies; i++) begin : g_copy
    olt_loop_mult u_mult (
        .clk_i    (clk_i),
        .a_i      (a_i[i]),
        .b_i      (b_i[i]),
        .product_o(product_o[i])
    );
  end

endmodule
