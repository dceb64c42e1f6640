// Adaptive complex notch section

module olt_dfe_notch
  import olt_dfe_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  olt_dfe_notch_cfg_t                       cfg_i,
    input  logic                                     valid_i,
    input  olt_dfe_sample_t                          sample_i,
    input  logic                                     blank_i,
    output logic                                     valid_o,
    output olt_dfe_sample_t                          sample_o,
    output logic                                     blank_o,
    input  logic                                     error_valid_i,
    input  olt_dfe_sample_t                          error_i,
    input  logic                                     phase_we_i,
    input  logic               [NotchPhaseWidth-1:0] phase_wdata_i,
    output logic               [NotchPhaseWidth-1:0] phase_o,
    output olt_dfe_coef_t                            coef_o,
    output logic                                     busy_o
);

  `include "olt_assert.svh"

  localparam int unsigned CoefSteps = 5;
  localparam int unsigned FilterSteps = 8;
  localparam int unsigned WideWidth = ProductWidth + 1;
  localparam int unsigned SumWidth = SampleWidth + 4;
  localparam int unsigned SineTermWidth = SineDiffWidth + SineFracWidth + 1;
  localparam logic [SineIndexWidth-1:0] QuarterTurn = SineIndexWidth'(1 << (SineIndexWidth - 2));

  typedef struct packed {
    logic signed [KWidth-1:0] q;
    logic signed [KWidth-1:0] i;
  } k_t;

  typedef struct packed {
    logic signed [StateWidth-1:0] q;
    logic signed [StateWidth-1:0] i;
  } state_t;

  logic          [NotchPhaseWidth-1:0] phase_q;
  logic                                inflight_q;

  // Coefficient from the phase held at the sample's arrival

  logic          [        CoefSteps:1] coef_step_q;
  logic          [  SineFracWidth-1:0] phase_cap_q;
  logic          [ SineIndexWidth-1:0] index_sin;
  logic          [ SineIndexWidth-1:0] index_cos;
  logic          [  SineFracWidth-1:0] fraction;
  logic signed   [      CoefWidth-1:0] table_sin;
  logic signed   [      CoefWidth-1:0] table_cos;
  logic signed   [      CoefWidth-1:0] low_sin_q;
  logic signed   [      CoefWidth-1:0] low_cos_q;
  logic signed   [      CoefWidth-1:0] high_sin_q;
  logic signed   [      CoefWidth-1:0] high_cos_q;
  logic signed   [  SineDiffWidth-1:0] diff_sin_q;
  logic signed   [  SineDiffWidth-1:0] diff_cos_q;
  logic signed   [  SineTermWidth-1:0] term_sin_q;
  logic signed   [  SineTermWidth-1:0] term_cos_q;
  logic signed   [      CoefWidth-1:0] sine_step;
  logic signed   [      CoefWidth-1:0] round_sin;
  logic signed   [      CoefWidth-1:0] round_cos;
  olt_dfe_coef_t                       coef_q;

  assign index_sin = phase_q[NotchPhaseWidth-1-:SineIndexWidth];
  assign index_cos = index_sin + QuarterTurn;
  assign fraction  = phase_cap_q;

  // Read the low entries first, then the high ones, from registered indices
  logic [SineIndexWidth-1:0] index_sin_q;
  logic [SineIndexWidth-1:0] index_cos_q;

  olt_dfe_sine u_sine_sin (
      .index_i(index_sin_q),
      .value_o(table_sin)
  );

  olt_dfe_sine u_sine_cos (
      .index_i(index_cos_q),
      .value_o(table_cos)
  );

  assign sine_step = high_sin_q - low_sin_q;

  assign round_sin = CoefWidth'((term_sin_q + SineTermWidth'(1 << (SineFracWidth - 1)))
                                >>> SineFracWidth);
  assign round_cos = CoefWidth'((term_cos_q + SineTermWidth'(1 << (SineFracWidth - 1)))
                                >>> SineFracWidth);

  // Coefficient seen from the next cycle on
  olt_dfe_coef_t coef_d;

  always_comb begin
    coef_d = coef_q;
    if (coef_step_q[5]) begin
      coef_d.s = low_sin_q + round_sin;
      coef_d.c = low_cos_q + round_cos;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_step_q <= '0;
      phase_cap_q <= '0;
      index_sin_q <= '0;
      index_cos_q <= '0;
      low_sin_q <= '0;
      low_cos_q <= '0;
      high_sin_q <= '0;
      high_cos_q <= '0;
      diff_sin_q <= '0;
      diff_cos_q <= '0;
      term_sin_q <= '0;
      term_cos_q <= '0;
      coef_q <= '{c: CoefWidth'(32767), s: '0};
    end else begin
      coef_step_q <= {coef_step_q[CoefSteps-1:1], start_i};
      if (start_i) begin
        phase_cap_q <= phase_q[NotchPhaseWidth-SineIndexWidth-1-:SineFracWidth];
        index_sin_q <= index_sin;
        index_cos_q <= index_cos;
      end
      if (coef_step_q[1]) begin
        index_sin_q <= index_sin_q + 1'b1;
        index_cos_q <= index_cos_q + 1'b1;
      end
      if (coef_step_q[1]) begin
        low_sin_q <= table_sin;
        low_cos_q <= table_cos;
      end
      if (coef_step_q[2]) begin
        high_sin_q <= table_sin;
        high_cos_q <= table_cos;
      end
      if (coef_step_q[3]) begin
        diff_sin_q <= SineDiffWidth'(high_sin_q - low_sin_q);
        diff_cos_q <= SineDiffWidth'(high_cos_q - low_cos_q);
      end
      if (coef_step_q[4]) begin
        term_sin_q <= diff_sin_q * $signed({1'b0, fraction});
        term_cos_q <= diff_cos_q * $signed({1'b0, fraction});
      end
      coef_q <= coef_d;
    end
  end

  // Filter, gradient and state, one shared multiplier

  logic [FilterSteps:1] step_q;
  logic valid_q;
  logic signed [SampleWidth-1:0] error_in_phase_q;
  k_t k_q;
  olt_dfe_sample_t x_q;
  olt_dfe_sample_t y_q;
  logic blank_q;
  state_t rho_y_q;
  state_t w_q;
  logic signed [SumWidth-1:0] sum_i;
  logic signed [SumWidth-1:0] sum_q;
  olt_dfe_sample_t y_d;
  logic signed [CoefWidth-1:0] mul_a_q;
  logic signed [CoefWidth-1:0] mul_b_q;
  logic signed [ProductWidth-1:0] product_q;
  logic signed [ProductWidth-1:0] first_q;
  logic signed [WideWidth-1:0] k_wide_q;
  logic descend_q;
  logic ascend_q;

  function automatic logic signed [SampleWidth-1:0] saturate(logic signed [SumWidth-1:0] value);
    if (value > SumWidth'(SampleMax)) begin
      return SampleWidth'(SampleMax);
    end else if (value < -SumWidth'(SampleMax)) begin
      return SampleWidth'(-SampleMax);
    end
    return SampleWidth'(value);
  endfunction

  function automatic logic signed [StateWidth-1:0] rho_scale(logic signed [SampleWidth-1:0] value,
                                                             logic [RhoShiftWidth-1:0] shift);
    logic signed [StateWidth-1:0] scaled;
    scaled = StateWidth'(value) <<< 3;
    return scaled - (scaled >>> shift);
  endfunction

  function automatic logic signed [KWidth-1:0] round_k(logic signed [WideWidth-1:0] value);
    logic signed [WideWidth-1:0] biased;
    biased = value + WideWidth'(1 << (KShift - 1));
    return KWidth'(biased >>> KShift);
  endfunction

  // Add the precomputed feedback to the new input
  assign sum_i = SumWidth'(sample_i.i) + SumWidth'(k_q.i);
  assign sum_q = SumWidth'(sample_i.q) + SumWidth'(k_q.q);
  assign y_d.i = cfg_i.enable ? saturate(sum_i) : sample_i.i;
  assign y_d.q = cfg_i.enable ? saturate(sum_q) : sample_i.q;

  // Register the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      y_q <= '0;
      blank_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        y_q <= y_d;
        blank_q <= blank_i;
      end
    end
  end

  // Stop the filter of a disabled section once its last step is done and its feedback is zero,
  // because the section then passes its input unchanged
  logic filter_en;
  logic filter_clk;

  assign filter_en = cfg_i.enable || (step_q != '0) || (k_q != '0);

  olt_clk_gate u_filter_gate (
      .clk_i(clk_i),
      .en_i (filter_en),
      .clk_o(filter_clk)
  );

  // Keep the step logic in the clocked block, so that it is evaluated only on the filter clock
  always_ff @(posedge filter_clk or negedge rst_ni) begin : filter_step
    state_t w_d;
    logic signed [CoefWidth-1:0] mul_a;
    logic signed [CoefWidth-1:0] mul_b;
    logic signed [WideWidth-1:0] gradient;

    if (!rst_ni) begin
      step_q <= '0;
      error_in_phase_q <= '0;
      k_q <= '0;
      x_q <= '0;
      rho_y_q <= '0;
      w_q <= '0;
      mul_a_q <= '0;
      mul_b_q <= '0;
      product_q <= '0;
      first_q <= '0;
      k_wide_q <= '0;
      descend_q <= 1'b0;
      ascend_q <= 1'b0;
    end else begin
      // Form the state seen from the next cycle on
      w_d = w_q;
      if (step_q[2]) begin
        if (cfg_i.enable) begin
          w_d.i = rho_y_q.i - (StateWidth'(x_q.i) <<< 3);
          w_d.q = rho_y_q.q - (StateWidth'(x_q.q) <<< 3);
        end else begin
          w_d = '0;
        end
      end

      // Select the multiplier operands one step ahead, so that the multiply starts at flops.
      // The gradient is taken on the cascade output rather than on this section's own output,
      // so that a tone held by the other section does not pull the phase off its own tone.
      mul_a = '0;
      mul_b = '0;
      case (1'b1)
        error_valid_i: begin
          mul_a = CoefWidth'(error_i.q);
          mul_b = CoefWidth'(k_q.i);
        end
        step_q[1]: begin
          mul_a = CoefWidth'(error_in_phase_q);
          mul_b = CoefWidth'(k_q.q);
        end
        step_q[2]: begin
          mul_a = coef_q.c;
          mul_b = w_d.i;
        end
        step_q[3]: begin
          mul_a = coef_q.s;
          mul_b = w_d.q;
        end
        step_q[4]: begin
          mul_a = coef_q.c;
          mul_b = w_d.q;
        end
        step_q[5]: begin
          mul_a = coef_q.s;
          mul_b = w_d.i;
        end
        default: ;
      endcase

      gradient = WideWidth'(first_q) - WideWidth'(product_q);

      step_q <= {step_q[FilterSteps-1:1], error_valid_i};
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
      product_q <= mul_a_q * mul_b_q;

      // Input history
      if (valid_i) begin
        x_q <= sample_i;
      end
      if (error_valid_i) begin
        error_in_phase_q <= error_i.i;
      end

      // Scale the output by the pole radius
      if (step_q[1]) begin
        rho_y_q.i <= rho_scale(y_q.i, cfg_i.rho_shift);
        rho_y_q.q <= rho_scale(y_q.q, cfg_i.rho_shift);
      end

      // Form the state and keep the first gradient product
      if (step_q[2]) begin
        first_q <= product_q;
        w_q <= w_d;
      end

      // Take the gradient sign
      if (step_q[3]) begin
        descend_q <= !gradient[WideWidth-1] && (gradient != '0);
        ascend_q  <= gradient[WideWidth-1];
      end

      // Accumulate the feedback for the next sample
      if (step_q[4]) begin
        k_wide_q <= WideWidth'(product_q);
      end
      if (step_q[5]) begin
        k_wide_q <= k_wide_q - WideWidth'(product_q);
      end
      if (step_q[6]) begin
        k_q.i <= round_k(k_wide_q);
        k_wide_q <= WideWidth'(product_q);
      end
      if (step_q[7]) begin
        k_wide_q <= k_wide_q + WideWidth'(product_q);
      end
      if (step_q[8]) begin
        k_q.q <= round_k(k_wide_q);
      end
    end
  end

  // Phase adaptation and register write

  logic adapt;

  assign adapt = step_q[4] && cfg_i.enable && cfg_i.adapt && !blank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (phase_we_i) begin
        phase_q <= phase_wdata_i;
      end else if (adapt && descend_q) begin
        phase_q <= phase_q - NotchPhaseWidth'(cfg_i.step);
      end else if (adapt && ascend_q) begin
        phase_q <= phase_q + NotchPhaseWidth'(cfg_i.step);
      end
      if (start_i) begin
        inflight_q <= 1'b1;
      end else if (step_q[4]) begin
        inflight_q <= 1'b0;
      end
    end
  end

  assign valid_o  = valid_q;
  assign sample_o = y_q;
  assign blank_o  = blank_q;
  assign phase_o  = phase_q;
  assign coef_o   = coef_q;
  assign busy_o   = inflight_q && cfg_i.enable;

`ifndef SYNTHESIS
  // Track the sample whose cascade output is still to come
  logic pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (valid_i) begin
      pending_q <= 1'b1;
    end else if (error_valid_i) begin
      pending_q <= 1'b0;
    end
  end
`endif

  `OLT_ASSERT_NEVER(PhaseWriteBusy_A, phase_we_i && busy_o, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(StepOverlap_A, valid_i && (step_q != '0), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(ErrorOverlap_A, error_valid_i && (step_q != '0), clk_i, rst_ni)
  `OLT_ASSERT(ErrorAfterSample_A, error_valid_i |-> pending_q && !valid_i, clk_i, rst_ni)
  `OLT_ASSERT(ErrorBeforeNext_A, valid_i |-> !pending_q, clk_i, rst_ni)
  `OLT_ASSERT(AdaptInFlight_A, step_q[4] |-> inflight_q, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(CoefOverlap_A, start_i && (coef_step_q != '0), clk_i, rst_ni)
  `OLT_ASSERT(FilterQuiet_A, !filter_en |-> !cfg_i.enable && (step_q == '0) && (k_q == '0), clk_i,
              rst_ni)
  `OLT_ASSERT(FilterHeld_A, !filter_en |=> $stable({step_q, k_q}), clk_i, rst_ni)
  `OLT_ASSERT(SineDiffRange_A,
              coef_step_q[3] |-> (sine_step <= 16'sd255) && (sine_step >= -16'sd255), clk_i, rst_ni)

endmodule
