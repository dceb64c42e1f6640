// Magnitude pipeline

module olt_acq_mag
  import olt_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [CohWidth-1:0] i_i,
    input  logic signed [CohWidth-1:0] q_i,
    output logic                       valid_o,
    output logic        [MagWidth-1:0] mag_o
);

  `include "olt_assert.svh"

  logic [2:0] valid_q;
  logic [CohWidth-1:0] abs_i_q;
  logic [CohWidth-1:0] abs_q_q;
  logic [CohWidth-1:0] max_q;
  logic [CohWidth-1:0] min_q;
  logic [MagWidth-1:0] mag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    // Take absolute values
    abs_i_q <= i_i[CohWidth-1] ? CohWidth'(-i_i) : CohWidth'(i_i);
    abs_q_q <= q_i[CohWidth-1] ? CohWidth'(-q_i) : CohWidth'(q_i);

    // Order them
    max_q   <= (abs_i_q >= abs_q_q) ? abs_i_q : abs_q_q;
    min_q   <= (abs_i_q >= abs_q_q) ? abs_q_q : abs_i_q;

    // Add half the smaller one
    mag_q   <= MagWidth'(max_q) + MagWidth'(min_q >> 1);
  end

  assign valid_o = valid_q[2];
  assign mag_o   = mag_q;

  `OLT_ASSERT_KNOWN(mag_known_a, !valid_o || !$isunknown(mag_o), clk_i, rst_ni)

endmodule
