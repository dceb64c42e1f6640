// Front-end requantization to 3-bit samples

module olt_dfe_requant
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   valid_i,
    input  olt_dfe_sample_t                                        sample_i,
    input  logic                                                   blank_i,
    input  logic            [NumReqThresh-1:0][ReqThreshWidth-1:0] thresh_i,
    output logic                                                   valid_o,
    output olt_sample_t                                            sample_o
);

  `include "olt_assert.svh"

  localparam int unsigned CompareWidth = SampleWidth + 1;
  localparam int unsigned OutWidth = 3;

  logic        valid_q;
  olt_sample_t sample_q;
  olt_sample_t sample_d;

  // Count the thresholds that the magnitude reaches
  function automatic logic signed [OutWidth-1:0] level(
      logic signed [SampleWidth-1:0] value, logic [NumReqThresh-1:0][ReqThreshWidth-1:0] thresh);
    logic signed [CompareWidth-1:0] wide;
    logic signed [CompareWidth-1:0] bound;
    logic [OutWidth-1:0] count;
    wide  = CompareWidth'(value);
    count = '0;
    for (int k = 0; k < NumReqThresh; k++) begin
      bound = $signed({{(CompareWidth - ReqThreshWidth) {1'b0}}, thresh[k]});
      if (value[SampleWidth-1] ? (wide <= -bound) : (wide >= bound)) begin
        count = count + 1'b1;
      end
    end
    return value[SampleWidth-1] ? -$signed(count) : $signed(count);
  endfunction

  assign sample_d.i = blank_i ? '0 : level(sample_i.i, thresh_i);
  assign sample_d.q = blank_i ? '0 : level(sample_i.q, thresh_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      sample_q <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        sample_q <= sample_d;
      end
    end
  end

  assign valid_o  = valid_q;
  assign sample_o = sample_q;

  `OLT_ASSERT_NEVER(NoMinusFourI_A, valid_q && (sample_q.i == 3'sb100), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(NoMinusFourQ_A, valid_q && (sample_q.q == 3'sb100), clk_i, rst_ni)

endmodule
