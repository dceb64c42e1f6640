// Sequential shift-add multiplier

module olt_acq_mul #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [       AWidth-1:0] a_i,
    input  logic [       BWidth-1:0] b_i,
    output logic                     done_o,
    output logic [AWidth+BWidth-1:0] product_o
);

  `include "olt_assert.svh"

  localparam int unsigned CountWidth = $clog2(AWidth + 1);

  logic busy_q;
  logic done_q;
  logic [CountWidth-1:0] count_q;
  logic [BWidth-1:0] b_q;
  logic [AWidth+BWidth-1:0] product_q;
  logic [BWidth:0] partial;

  // Add b into the upper half for each set bit of a, LSB first
  assign partial = {1'b0, product_q[AWidth+BWidth-1:AWidth]} + (product_q[0] ? {1'b0, b_q} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= '0;
      b_q <= '0;
      product_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= 1'b1;
        count_q <= '0;
        b_q <= b_i;
        product_q <= {{BWidth{1'b0}}, a_i};
      end else if (busy_q) begin
        product_q <= {partial, product_q[AWidth-1:1]};
        count_q   <= count_q + 1'b1;
        if (count_q == CountWidth'(AWidth - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign product_o = product_q;

  `OLT_ASSERT_NEVER(start_while_busy_a, start_i && busy_q, clk_i, rst_ni)

endmodule
