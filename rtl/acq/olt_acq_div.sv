// Sequential restoring divider

module olt_acq_div #(
    parameter int unsigned NWidth = 32,
    parameter int unsigned DWidth = 16
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [NWidth-1:0] dividend_i,
    input  logic [DWidth-1:0] divisor_i,
    output logic              done_o,
    output logic [NWidth-1:0] quotient_o,
    output logic [DWidth-1:0] remainder_o
);

  `include "olt_assert.svh"

  localparam int unsigned CountWidth = $clog2(NWidth + 1);

  logic busy_q;
  logic done_q;
  logic [CountWidth-1:0] count_q;
  logic [NWidth-1:0] dividend_q;
  logic [NWidth-1:0] quotient_q;
  logic [DWidth-1:0] divisor_q;
  logic [DWidth-1:0] remainder_q;
  logic [DWidth:0] trial;
  logic [DWidth:0] shifted;

  // Shift in one dividend bit and subtract where it fits
  assign shifted = {remainder_q, dividend_q[NWidth-1]};
  logic unused_trial;

  assign trial = shifted - {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= '0;
      dividend_q <= '0;
      quotient_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= 1'b1;
        count_q <= '0;
        dividend_q <= dividend_i;
        divisor_q <= divisor_i;
        quotient_q <= '0;
        remainder_q <= '0;
      end else if (busy_q) begin
        dividend_q <= {dividend_q[NWidth-2:0], 1'b0};
        if (shifted >= {1'b0, divisor_q}) begin
          remainder_q <= trial[DWidth-1:0];
          quotient_q  <= {quotient_q[NWidth-2:0], 1'b1};
        end else begin
          remainder_q <= shifted[DWidth-1:0];
          quotient_q  <= {quotient_q[NWidth-2:0], 1'b0};
        end
        count_q <= count_q + 1'b1;
        if (count_q == CountWidth'(NWidth - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

  assign unused_trial = trial[DWidth];

  `OLT_ASSERT_NEVER(start_while_busy_a, start_i && busy_q, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(divide_by_zero_a, start_i && (divisor_i == '0), clk_i, rst_ni)

endmodule
