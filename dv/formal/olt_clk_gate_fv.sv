// Clock gate model for the proofs

module olt_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

  logic unused_en;

  // Pass the clock, so that a proof sees every gated register in every cycle
  assign clk_o = clk_i;
  assign unused_en = en_i;

endmodule
