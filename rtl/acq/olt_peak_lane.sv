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
    output logic                            busy_o,
    output olt_acq_peak_t [   NumPeaks-1:0] list_o
);

  `include "olt_assert.svh"

  // Exclusion window of the candidate, modulo 2L
  logic signed [HalfChipWidth+1:0] low_raw;
  logic signed [HalfChipWidth+1:0] low_wrapped;
  logic signed [HalfChipWidth+1:0] high_raw;
  logic signed [HalfChipWidth+1:0] high_wrapped;
  logic [HalfChipWidth:0] window_low;
  logic [HalfChipWidth:0] window_high;
  logic window_wraps;
  logic [BinWidth:0] bin_low;
  logic [BinWidth:0] bin_high;
  logic unused_low_sign;

  assign low_raw = $signed({2'b00, cand_i.phase}) - $signed((HalfChipWidth + 2)'(excl_i));
  assign low_wrapped = low_raw + $signed({1'b0, two_l_i});
  assign high_raw = $signed({2'b00, cand_i.phase}) + $signed((HalfChipWidth + 2)'(excl_i));
  assign high_wrapped = high_raw - $signed({1'b0, two_l_i});
  assign unused_low_sign = low_wrapped[HalfChipWidth+1];

  always_comb begin
    window_low   = low_raw[HalfChipWidth:0];
    window_high  = high_raw[HalfChipWidth:0];
    window_wraps = 1'b0;
    if (low_raw[HalfChipWidth+1]) begin
      window_low   = low_wrapped[HalfChipWidth:0];
      window_wraps = 1'b1;
    end
    if (!high_wrapped[HalfChipWidth+1]) begin
      window_high  = high_wrapped[HalfChipWidth:0];
      window_wraps = 1'b1;
    end
  end

  assign bin_low  = (cand_i.bin == '0) ? '0 : {1'b0, cand_i.bin} - (BinWidth + 1)'(1);
  assign bin_high = {1'b0, cand_i.bin} + (BinWidth + 1)'(1);

  // Register the candidate with its window
  logic stage_valid_q;
  olt_acq_peak_t stage_cand_q;
  logic [HalfChipWidth:0] stage_low_q;
  logic [HalfChipWidth:0] stage_high_q;
  logic stage_wraps_q;
  logic [BinWidth:0] stage_bin_low_q;
  logic [BinWidth:0] stage_bin_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (clear_i) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage_cand_q <= cand_i;
      stage_low_q <= window_low;
      stage_high_q <= window_high;
      stage_wraps_q <= window_wraps;
      stage_bin_low_q <= bin_low;
      stage_bin_high_q <= bin_high;
    end
  end

  assign busy_o = stage_valid_q;

  // Compare the candidate with every entry
  olt_acq_peak_t [NumPeaks-1:0] list_q;
  logic [NumPeaks-1:0] near;
  logic [NumPeaks-1:0] stronger;
  logic drop;
  olt_acq_peak_t [NumPeaks:0] merged;

  always_comb begin
    for (int j = 0; j < NumPeaks; j++) begin
      logic [HalfChipWidth:0] phase;
      logic [BinWidth:0] bin;
      logic above_low;
      logic below_high;
      phase = {1'b0, list_q[j].phase};
      bin = {1'b0, list_q[j].bin};
      above_low = (phase >= stage_low_q);
      below_high = (phase <= stage_high_q);
      near[j] = list_q[j].valid && (bin >= stage_bin_low_q) && (bin <= stage_bin_high_q) &&
          (stage_wraps_q ? (above_low || below_high) : (above_low && below_high));
      stronger[j] = list_q[j].mag >= stage_cand_q.mag;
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
          merged[k] = stage_cand_q;
          merged[k].valid = 1'b1;
          k = k + 1;
          placed = 1'b1;
        end
        merged[k] = list_q[j];
        k = k + 1;
      end
    end
    if (!placed) begin
      merged[k] = stage_cand_q;
      merged[k].valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (clear_i) begin
      list_q <= '0;
    end else if (stage_valid_q && !drop) begin
      list_q <= merged[NumPeaks-1:0];
    end
  end

  assign list_o = list_q;

  assign unused_overflow = ^merged[NumPeaks];

  // Check that valid entries are contiguous and in order of magnitude
  for (genvar j = 1; j < NumPeaks; j++) begin : g_list_check
    `OLT_ASSERT(list_sorted_a,
                !list_q[j].valid || (list_q[j-1].valid && list_q[j-1].mag >= list_q[j].mag),
                clk_i, rst_ni)
  end
  `OLT_ASSERT(window_in_range_a,
              !stage_valid_q || (stage_low_q < two_l_i && stage_high_q < two_l_i), clk_i, rst_ni)

endmodule
