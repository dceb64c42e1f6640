// Front-end pulse blanker

module olt_dfe_blanker
  import olt_dfe_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  olt_dfe_sample_t                        sample_i,
    input  logic                                   enable_i,
    input  logic            [BlankThreshWidth-1:0] thresh_i,
    input  logic            [    HoldoffWidth-1:0] holdoff_i,
    output logic                                   valid_o,
    output olt_dfe_sample_t                        sample_o,
    output logic                                   blank_o,
    output logic            [ BlankCountWidth-1:0] count_o
);

  `include "olt_assert.svh"

  logic                                  abs_valid_q;
  olt_dfe_sample_t                       abs_sample_q;
  logic            [    SampleWidth-1:0] abs_i_q;
  logic            [    SampleWidth-1:0] abs_q_q;
  logic signed     [       MagWidth+1:0] margin;
  logic                                  over;
  logic                                  blank_d;
  logic            [   HoldoffWidth-1:0] holdoff_d;
  logic            [   HoldoffWidth-1:0] holdoff_q;
  logic                                  valid_q;
  olt_dfe_sample_t                       sample_q;
  logic                                  blank_q;
  logic            [BlankCountWidth-1:0] count_q;

  // Take magnitudes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_valid_q <= 1'b0;
      abs_sample_q <= '0;
      abs_i_q <= '0;
      abs_q_q <= '0;
    end else begin
      abs_valid_q <= valid_i;
      if (valid_i) begin
        abs_sample_q <= sample_i;
        abs_i_q <= sample_i.i[SampleWidth-1] ? -sample_i.i : sample_i.i;
        abs_q_q <= sample_i.q[SampleWidth-1] ? -sample_i.q : sample_i.q;
      end
    end
  end

  // Compare |I| + |Q| with the threshold
  assign margin = $signed(
      {2'b00, abs_i_q}
  ) + $signed(
      {2'b00, abs_q_q}
  ) - $signed(
      {2'b00, thresh_i}
  );
  assign over = !margin[MagWidth+1];

  // Decide and run the hold-off count
  always_comb begin
    blank_d   = 1'b0;
    holdoff_d = holdoff_q;
    if (!enable_i) begin
      holdoff_d = '0;
    end else if (over) begin
      blank_d   = 1'b1;
      holdoff_d = holdoff_i;
    end else if (holdoff_q != '0) begin
      blank_d   = 1'b1;
      holdoff_d = holdoff_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      sample_q  <= '0;
      blank_q   <= 1'b0;
      holdoff_q <= '0;
      count_q   <= '0;
    end else begin
      valid_q <= abs_valid_q;
      if (abs_valid_q) begin
        sample_q  <= blank_d ? '0 : abs_sample_q;
        blank_q   <= blank_d;
        holdoff_q <= holdoff_d;
      end
      if (valid_q && blank_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign valid_o  = valid_q;
  assign sample_o = sample_q;
  assign blank_o  = blank_q;
  assign count_o  = count_q;

  `OLT_ASSERT(BlankZero_A, (valid_q && blank_q) |-> (sample_q == '0), clk_i, rst_ni)

endmodule
