// Frame sequence scheduler

module olt_time_seq
  import olt_pkg::*;
#(
    parameter int unsigned PeriodWidth = 32,
    parameter int unsigned Lead = 8
) (
    input  logic                   clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   running_i,
    input  logic                   enable_i,
    input  logic                   arm_i,
    input  logic                   check_i,
    input  logic [ CountWidth-1:0] count_i,
    input  logic [ CountWidth-1:0] start_i,
    input  logic [PeriodWidth-1:0] period_i,
    output logic                   hit_o
);

  `include "olt_assert.svh"

  localparam int unsigned HalfWidth = CountWidth / 2;
  localparam int unsigned StepWidth = $clog2(CountWidth);
  localparam int unsigned RemWidth = PeriodWidth + 1;
  localparam int unsigned OffsetLoWidth = PeriodWidth / 2;
  localparam int unsigned OffsetHiWidth = RemWidth - OffsetLoWidth;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqTargetHi,
    SeqDiffLo,
    SeqDiffHi,
    SeqDivide,
    SeqOffsetLo,
    SeqOffsetHi,
    SeqSumLo,
    SeqSumHi
  } olt_seq_state_e;

  olt_seq_state_e state_q;
  logic [CountWidth-1:0] next_q;
  logic ready_q;
  logic advance_q;
  logic carry_q;
  logic [CountWidth-1:0] target_q;
  logic [CountWidth-1:0] work_q;
  logic [RemWidth-1:0] rem_q;
  logic [StepWidth-1:0] step_q;

  // Compare once per frame
  assign hit_o = check_i && enable_i && running_i && ready_q && !advance_q &&
      (state_q == SeqIdle) && (count_i == next_q);

  // Restoring division step on the remainder
  logic [RemWidth:0] rem_shift;
  logic [RemWidth:0] rem_sub;

  assign rem_shift = {rem_q, work_q[CountWidth-1]};
  assign rem_sub   = rem_shift - (RemWidth + 1)'(period_i);

  // Half-word sums, one adder per use so that no operand passes a state mux
  logic [HalfWidth-1:0] target_hi_sum;
  logic [  HalfWidth:0] diff_lo;
  logic [  HalfWidth:0] diff_hi;
  logic [  HalfWidth:0] sum_lo;
  logic [  HalfWidth:0] advance_lo;
  logic [HalfWidth-1:0] advance_hi;

  assign target_hi_sum = target_q[CountWidth-1:HalfWidth] + HalfWidth'(carry_q);
  assign diff_lo = {1'b0, target_q[HalfWidth-1:0]} - {1'b0, start_i[HalfWidth-1:0]};
  assign diff_hi = {1'b0, target_q[CountWidth-1:HalfWidth]} -
      {1'b0, start_i[CountWidth-1:HalfWidth]} - (HalfWidth + 1)'(carry_q);
  assign sum_lo = {1'b0, target_q[HalfWidth-1:0]} + {1'b0, work_q[HalfWidth-1:0]};
  assign advance_lo = {1'b0, next_q[HalfWidth-1:0]} + (HalfWidth + 1)'(period_i);
  assign advance_hi = next_q[CountWidth-1:HalfWidth] + HalfWidth'(carry_q);

  // Offset from the remainder to the next term, split at half the period width
  logic [  OffsetLoWidth:0] offset_lo;
  logic [OffsetHiWidth-1:0] offset_hi;

  assign offset_lo = {1'b0, period_i[OffsetLoWidth-1:0]} - {1'b0, rem_q[OffsetLoWidth-1:0]};
  assign offset_hi = OffsetHiWidth'(period_i[PeriodWidth-1:OffsetLoWidth]) -
      rem_q[RemWidth-1:OffsetLoWidth] - OffsetHiWidth'(carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      next_q <= '0;
      ready_q <= 1'b0;
      advance_q <= 1'b0;
      carry_q <= 1'b0;
      target_q <= '0;
      work_q <= '0;
      rem_q <= '0;
      step_q <= '0;
    end else if (!running_i) begin
      // Before frame 0 every term of the sequence still lies ahead
      state_q <= SeqIdle;
      next_q <= start_i;
      ready_q <= 1'b1;
      advance_q <= 1'b0;
      carry_q <= 1'b0;
    end else if (arm_i) begin
      // Search for the first term at least Lead frames ahead
      state_q <= SeqTargetHi;
      ready_q <= 1'b0;
      advance_q <= 1'b0;
      {carry_q, target_q[HalfWidth-1:0]} <= {1'b0, count_i[HalfWidth-1:0]} + (HalfWidth + 1)'(Lead);
      target_q[CountWidth-1:HalfWidth] <= count_i[CountWidth-1:HalfWidth];
    end else begin
      unique case (state_q)
        SeqIdle: begin
          // Advance the term after a hit, low half then high half
          if (hit_o) begin
            advance_q <= 1'b1;
          end else if (advance_q) begin
            advance_q <= 1'b0;
            {carry_q, next_q[HalfWidth-1:0]} <= advance_lo;
          end else begin
            carry_q <= 1'b0;
          end
          if (!advance_q && carry_q) begin
            next_q[CountWidth-1:HalfWidth] <= advance_hi;
          end
        end
        SeqTargetHi: begin
          target_q[CountWidth-1:HalfWidth] <= target_hi_sum;
          carry_q <= 1'b0;
          state_q <= SeqDiffLo;
        end
        SeqDiffLo: begin
          work_q[HalfWidth-1:0] <= diff_lo[HalfWidth-1:0];
          carry_q <= diff_lo[HalfWidth];
          state_q <= SeqDiffHi;
        end
        SeqDiffHi: begin
          work_q[CountWidth-1:HalfWidth] <= diff_hi[HalfWidth-1:0];
          rem_q <= '0;
          step_q <= '0;
          carry_q <= 1'b0;
          if (diff_hi[HalfWidth]) begin
            // The start itself is still ahead of the target
            next_q  <= start_i;
            ready_q <= 1'b1;
            state_q <= SeqIdle;
          end else begin
            state_q <= SeqDivide;
          end
        end
        SeqDivide: begin
          rem_q  <= rem_sub[RemWidth] ? rem_shift[RemWidth-1:0] : rem_sub[RemWidth-1:0];
          work_q <= {work_q[CountWidth-2:0], 1'b0};
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(CountWidth - 1)) begin
            state_q <= SeqOffsetLo;
          end
        end
        SeqOffsetLo: begin
          // Distance from the target to the next term, low half
          {carry_q, work_q[OffsetLoWidth-1:0]} <= offset_lo;
          state_q <= SeqOffsetHi;
        end
        SeqOffsetHi: begin
          // A target that is itself a term needs no offset
          if (rem_q == '0) begin
            work_q <= '0;
          end else begin
            work_q[CountWidth-1:OffsetLoWidth] <= (CountWidth - OffsetLoWidth)'(offset_hi);
          end
          carry_q <= 1'b0;
          state_q <= SeqSumLo;
        end
        SeqSumLo: begin
          {carry_q, next_q[HalfWidth-1:0]} <= sum_lo;
          state_q <= SeqSumHi;
        end
        SeqSumHi: begin
          next_q[CountWidth-1:HalfWidth] <= target_hi_sum;
          carry_q <= 1'b0;
          ready_q <= 1'b1;
          state_q <= SeqIdle;
        end
        default: state_q <= SeqIdle;
      endcase
    end
  end

  `OLT_ASSERT_NEVER(check_during_advance_a, check_i && advance_q, clk_i, rst_ni)
  `OLT_ASSERT(period_nonzero_a, !enable_i || period_i != '0, clk_i, rst_ni)

endmodule
