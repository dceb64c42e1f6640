// Sequential shift-add multiplier

module olt_acq_mul #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [       AWidth-1:0] a_i,
    input  logic [       BWidth-1:0] b_i,
    output logic                     done_o,
    output logic [AWidth+BWidth-1:0] product_o
);

  `include "olt_assert.svh"

  localparam int unsigned CountWidth = $clog2(AWidth + 1);
  localparam int unsigned LowWidth = BWidth / 2;
  localparam int unsigned HighWidth = BWidth - LowWidth;

  typedef enum logic [1:0] {
    MulIdle,
    MulStep,
    MulAddLow,
    MulAddHigh
  } mul_state_e;

  mul_state_e state_q;
  logic done_q;
  logic [CountWidth-1:0] count_q;

  // Upper half in carry-save form, lower half shifted in over the multiplier bits
  logic [BWidth-1:0] b_q;
  logic [BWidth-1:0] sum_q;
  logic [BWidth-1:0] carry_q;
  logic [AWidth-1:0] low_q;
  logic half_carry_q;

  logic [BWidth-1:0] addend;
  logic [BWidth-1:0] step_sum;
  logic [BWidth-1:0] step_carry;
  logic [LowWidth:0] add_low;
  logic [HighWidth-1:0] add_high;

  // Compress the upper half and the addend without a carry chain
  assign addend = low_q[0] ? b_q : '0;
  assign step_sum = sum_q ^ carry_q ^ addend;
  assign step_carry = (sum_q & carry_q) | (sum_q & addend) | (carry_q & addend);

  // Resolve the carry-save upper half in two narrow adds
  assign add_low = {1'b0, sum_q[LowWidth-1:0]} + {1'b0, carry_q[LowWidth-1:0]};
  assign add_high = sum_q[BWidth-1:LowWidth] + carry_q[BWidth-1:LowWidth] +
      HighWidth'(half_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MulIdle;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        MulStep: begin
          count_q <= count_q + 1'b1;
          if (count_q == CountWidth'(AWidth - 1)) begin
            state_q <= MulAddLow;
          end
        end

        MulAddLow: begin
          state_q <= MulAddHigh;
        end

        MulAddHigh: begin
          done_q  <= 1'b1;
          state_q <= MulIdle;
        end

        default: ;
      endcase

      if (start_i) begin
        count_q <= '0;
        state_q <= MulStep;
      end
    end
  end

  // Data path, without reset because the product is read only with done_o
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      b_q <= b_i;
      sum_q <= '0;
      carry_q <= '0;
      low_q <= a_i;
    end else begin
      case (state_q)
        // Shift the settled bit of the sum into the low half
        MulStep: begin
          sum_q   <= {1'b0, step_sum[BWidth-1:1]};
          carry_q <= step_carry;
          low_q   <= {step_sum[0], low_q[AWidth-1:1]};
        end

        MulAddLow: begin
          sum_q[LowWidth-1:0] <= add_low[LowWidth-1:0];
          half_carry_q <= add_low[LowWidth];
        end

        MulAddHigh: begin
          sum_q[BWidth-1:LowWidth] <= add_high;
        end

        default: ;
      endcase
    end
  end

  assign done_o = done_q;
  assign product_o = {sum_q, low_q};

  `OLT_ASSERT_NEVER(start_while_busy_a, start_i && (state_q != MulIdle), clk_i, rst_ni)

endmodule
