// Clock gate

module olt_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  output logic clk_o
);

`ifdef OLT_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (en_i),
    .SE  (1'b0),
    .GCLK(clk_o)
  );
`else
  logic en_latched;

  // Open the latch while the clock is low, so the enable settles before the edge
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

endmodule
