// Peak list with side-lobe exclusion

module olt_peak_lane
  import olt_acq_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic          [HalfChipWidth:0] two_l_i,
    input  logic          [  ExclWidth-1:0] excl_i,
    input  logic                            valid_i,
    input  olt_acq_peak_t                   cand_i,
    output olt_acq_peak_t [   NumPeaks-1:0] list_o
);

  `include "olt_assert.svh"

olt_acq_peak_t [NumPeaks-1:0] list_q;
  logic [NumPeaks-1:0] near;
  logic [NumPeaks-1:0] stronger;
  logic drop;
  olt_acq_peak_t [NumPeaks:0] merged;

  // Compare the candidate with every entry
  always_comb begin
    for (int j = 0; j < NumPeaks; j++) begin
      logic [HalfChipWidth:0] distance;
      logic [BinWidth:0] bin_distance;
      distance = (list_q[j].phase >= cand_i.phase) ?
          (HalfChipWidth + 1)'(list_q[j].phase - cand_i.phase) :
          (HalfChipWidth + 1)'(cand_i.phase - list_q[j].phase);
      bin_distance = (list_q[j].bin >= cand_i.bin) ?
          (BinWidth + 1)'(list_q[j].bin - cand_i.bin) :
          (BinWidth + 1)'(cand_i.bin - list_q[j].bin);
      near[j] = list_q[j].valid && (bin_distance <= (BinWidth + 1)'(1)) &&
          ((distance <= (HalfChipWidth + 1)'(excl_i)) ||
           (two_l_i - distance <= (HalfChipWidth + 1)'(excl_i)));
      stronger[j] = list_q[j].mag >= cand_i.mag;
    end
  end

  logic unused_overflow;

  assign drop = |(near & stronger);

  // Remove near entries and insert behind equal or larger ones
  always_comb begin
    int   k;
    logic placed;
    merged = '0;
    k = 0;
    placed = 1'b0;
    for (int j = 0; j < NumPeaks; j++) begin
      if (list_q[j].valid && !near[j]) begin
        if (!placed && !stronger[j]) begin
          merged[k] = cand_i;
          merged[k].valid = 1'b1;
          k = k + 1;
          placed = 1'b1;
        end
        merged[k] = list_q[j];
        k = k + 1;
      end
    end
    if (!placed) begin
      merged[k] = cand_i;
      merged[k].valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (clear_i) begin
      list_q <= '0;
    end else if (valid_i && !drop) begin
      list_q <= merged[NumPeaks-1:0];
    end
  end

  assign list_o = list_q;

  assign unused_overflow = ^merged[NumPeaks];

  `OLT_ASSERT(list_sorted_a,
              !list_q[1].valid || (list_q[0].valid && list_q[0].mag >= list_q[1].mag), clk_i,
              rst_ni)

endmodule
