// Two-row beat buffer

module olt_dma_rows
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 push_i,
    input  logic [ RowWidth-1:0] row_i,
    output logic [          1:0] count_o,
    output logic                 beat_valid_o,
    output logic [BeatWidth-1:0] beat_o,
    input  logic                 beat_pop_i
);

  `include "olt_assert.svh"

  localparam int unsigned Depth = 2;

  logic [Depth-1:0][BeatsPerRow-1:0][BeatWidth-1:0] row_q;
  logic wr_ptr_q;
  logic rd_ptr_q;
  logic [1:0] count_q;
  logic [BeatIdxWidth-1:0] beat_q;
  logic row_done;

  assign row_done = beat_pop_i && (beat_q == BeatIdxWidth'(BeatsPerRow - 1));

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      row_q[wr_ptr_q] <= row_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= '0;
      beat_q   <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= '0;
      beat_q   <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= !wr_ptr_q;
      end

      if (beat_pop_i) begin
        beat_q <= beat_q + 1'b1;
      end

      if (row_done) begin
        rd_ptr_q <= !rd_ptr_q;
      end

      count_q <= count_q + 2'(push_i) - 2'(row_done);
    end
  end

  assign count_o = count_q;
  assign beat_valid_o = (count_q != '0);
  assign beat_o = row_q[rd_ptr_q][beat_q];

  `OLT_ASSERT(no_overflow_a, !push_i || (count_q < 2'(Depth)), clk_i, rst_ni)
  `OLT_ASSERT(no_underflow_a, !beat_pop_i || beat_valid_o, clk_i, rst_ni)

endmodule
