// Front-end requantizer proof harness

module olt_dfe_requant_fv
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   valid_i,
    input olt_dfe_sample_t                                        sample_i,
    input logic                                                   blank_i,
    input logic            [NumReqThresh-1:0][ReqThreshWidth-1:0] thresh_i
);

  localparam logic signed [2:0] OutMin = -3'sd3;

  logic        valid;
  olt_sample_t sample;

  olt_dfe_requant u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .sample_i(sample_i),
      .blank_i (blank_i),
      .thresh_i(thresh_i),
      .valid_o (valid),
      .sample_o(sample)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Keep the sample that went in
  logic            taken_q;
  logic            blank_q;
  olt_dfe_sample_t sample_q;

  always_ff @(posedge clk_i) begin
    taken_q  <= rst_ni && valid_i;
    blank_q  <= blank_i;
    sample_q <= sample_i;
  end

  // Output within -3 to 3
  rq_range_a :
  assert property (@(posedge clk_i) !rst_ni || (sample.i >= OutMin && sample.q >= OutMin));

  // A blanked sample is exactly zero
  rq_blank_zero_a :
  assert property (@(posedge clk_i) !rst_ni || !(taken_q && blank_q)
      || (valid && sample.i == '0 && sample.q == '0));

  // The sign survives requantization
  rq_sign_a :
  assert property (@(posedge clk_i) !rst_ni || !taken_q || blank_q
      || ((sample.i < 0) == (sample_q.i < 0) || sample.i == '0)
      && ((sample.q < 0) == (sample_q.q < 0) || sample.q == '0));

endmodule
