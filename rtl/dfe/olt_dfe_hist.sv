// Front-end AGC histogram

module olt_dfe_hist
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input  logic                                                                     clk_i,
    input  logic                                                                     rst_ni,
    input  logic                                                                     valid_i,
    input  olt_raw_sample_t                                                          raw_i,
    input  logic                                                                     enable_i,
    output logic            [NumHistBins-1:0][NumComponents-1:0][HistCountWidth-1:0] bins_o,
    output logic            [   SeqWidth-1:0]                                        seq_o,
    output logic                                                                     done_o
);

  `include "olt_assert.svh"

  localparam int unsigned BinWidth = $clog2(NumHistBins);
  localparam logic [HistWindowWidth-1:0] WindowLast = HistWindowWidth'(HistWindow - 1);

  logic valid_q;
  logic enable_q;
  olt_raw_sample_t raw_q;
  logic [HistWindowWidth-1:0] position_q;
  logic last_q;
  logic [SeqWidth-1:0] seq_q;
  logic [SeqWidth-1:0] seq_next_q;
  logic done_q;
  logic [BinWidth-1:0] bin[NumComponents];
  logic [NumHistBins-1:0][NumComponents-1:0][HistCountWidth-1:0] live_q;
  logic [NumHistBins-1:0][NumComponents-1:0][HistCountWidth-1:0] live_next;
  logic [NumHistBins-1:0][NumComponents-1:0][HistCountWidth-1:0] read_q;

  // Fold each code to its magnitude bin
  assign bin[0] = raw_q.i[BinWidth-1:0] ^ {BinWidth{raw_q.i[RawWidth-1]}};
  assign bin[1] = raw_q.q[BinWidth-1:0] ^ {BinWidth{raw_q.q[RawWidth-1]}};

  always_comb begin
    live_next = live_q;
    for (int b = 0; b < NumHistBins; b++) begin
      for (int comp = 0; comp < NumComponents; comp++) begin
        if (bin[comp] == BinWidth'(b)) begin
          live_next[b][comp] = live_q[b][comp] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      enable_q <= 1'b0;
      raw_q <= '0;
      position_q <= '0;
      last_q <= 1'b0;
      seq_q <= '0;
      seq_next_q <= SeqWidth'(1);
      done_q <= 1'b0;
      live_q <= '0;
      read_q <= '0;
    end else begin
      valid_q <= valid_i;
      done_q <= 1'b0;

      // Prepare the next sequence number, because windows are far apart
      seq_next_q <= seq_q + 1'b1;
      if (valid_i) begin
        enable_q <= enable_i;
        raw_q <= raw_i;
      end

      // Count, and close the window on its last sample
      if (valid_q) begin
        if (!enable_q) begin
          live_q <= '0;
          position_q <= '0;
          last_q <= 1'b0;
        end else if (last_q) begin
          read_q <= live_next;
          live_q <= '0;
          position_q <= '0;
          last_q <= 1'b0;
          seq_q <= seq_next_q;
          done_q <= 1'b1;
        end else begin
          live_q <= live_next;
          position_q <= position_q + 1'b1;
          last_q <= (position_q == WindowLast - 1'b1);
        end
      end
    end
  end

  assign bins_o = read_q;
  assign seq_o  = seq_q;
  assign done_o = done_q;

  `OLT_ASSERT(WindowRange_A, position_q <= WindowLast, clk_i, rst_ni)
  `OLT_ASSERT(LastFlag_A, last_q == (position_q == WindowLast), clk_i, rst_ni)
  `OLT_ASSERT(SeqNext_A, !(valid_q && enable_q && last_q) || seq_next_q == seq_q + 1'b1, clk_i,
              rst_ni)

endmodule
