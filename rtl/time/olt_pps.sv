// Pulse-per-second generator

module olt_pps
  import olt_pkg::*;
#(
    parameter int unsigned PeriodWidth = 32,
    parameter int unsigned WidthWidth = 32,
    parameter int unsigned Lead = 8
) (
    input  logic                   clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   time_enable_i,
    input  logic                   running_i,
    input  logic                   enable_i,
    input  logic                   arm_i,
    input  logic [  SlotWidth-1:0] slot_i,
    input  logic [ CountWidth-1:0] count_i,
    input  logic [ CountWidth-1:0] start_i,
    input  logic [  SlotWidth-1:0] start_slot_i,
    input  logic [PeriodWidth-1:0] period_i,
    input  logic [ WidthWidth-1:0] width_i,
    output logic                   pps_o
);

  `include "olt_assert.svh"

  logic hit;
  logic [WidthWidth-1:0] remain_q;
  logic [WidthWidth-1:0] width_less_q;
  logic pps_q;

  // Keep the reload value one cycle behind the width register. The width can only be
  // written while the PPS is disabled, so the copy has settled before the first edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_less_q <= '0;
    end else begin
      width_less_q <= width_i - 1'b1;
    end
  end

  // Frame and slot of each edge
  olt_time_seq #(
      .PeriodWidth(PeriodWidth),
      .Lead       (Lead)
  ) u_seq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .running_i(running_i),
      .enable_i (enable_i),
      .arm_i    (arm_i),
      .check_i  (running_i && slot_i == start_slot_i),
      .count_i  (count_i),
      .start_i  (start_i),
      .period_i (period_i),
      .hit_o    (hit)
  );

  // Hold the output for the programmed width, restarting on every edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
      pps_q <= 1'b0;
    end else if (!enable_i || !time_enable_i) begin
      remain_q <= '0;
      pps_q <= 1'b0;
    end else if (hit) begin
      remain_q <= width_less_q;
      pps_q <= 1'b1;
    end else if (remain_q != '0) begin
      remain_q <= remain_q - 1'b1;
      pps_q <= 1'b1;
    end else begin
      pps_q <= 1'b0;
    end
  end

  assign pps_o = pps_q;

  `OLT_ASSERT(width_settled_a, !hit || width_less_q == width_i - 1'b1, clk_i, rst_ni)
  `OLT_ASSERT(width_nonzero_a, !enable_i || width_i != '0, clk_i, rst_ni)

endmodule
