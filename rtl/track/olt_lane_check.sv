// Lane sample and NCO checks

module olt_lane_check
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Stage 1: phases read and rates of the advance
    input logic [PhaseWidth-1:0] s1_phase_i,
    input logic [ FracWidth-1:0] s1_frac_i,
    input logic [ RateWidth-1:0] s1_carr_rate_i,
    input logic [ RateWidth-1:0] s1_code_rate_i,

    // Stage 2: correlated samples
    input logic                  s2_valid_i,
    input logic                  s2_act_i,
    input logic                  s2_activate_i,
    input logic [ SlotWidth-1:0] s2_slot_i,
    input logic [CountWidth-1:0] s2_count_i,

    // Stage 5: last samples of integrations
    input logic                  s5_dump_i,
    input logic [ SlotWidth-1:0] s5_slot_i,
    input logic [CountWidth-1:0] s5_count_i,

    // Stage 6: phases written back
    input logic                  s6_check_i,
    input logic                  s6_act_i,
    input logic [PhaseWidth-1:0] s6_phase_i,
    input logic [ FracWidth-1:0] s6_frac_i
);

  `include "olt_assert.svh"

  // Every sample of an active channel is correlated exactly once per integration
  logic [NumSlots-1:0][CountWidth-1:0] model_last_q;
  logic [NumSlots-1:0][CountWidth-1:0] model_first_q;
  logic [NumSlots-1:0][CountWidth-1:0] model_samples_q;
  logic [NumSlots-1:0] model_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_open_q <= '0;
    end else if (kill_i) begin
      model_open_q <= '0;
    end else begin
      if (s2_valid_i && s2_act_i) begin
        if (s2_activate_i || !model_open_q[s2_slot_i]) begin
          model_first_q[s2_slot_i]   <= s2_count_i;
          model_samples_q[s2_slot_i] <= CountWidth'(1);
        end else begin
          model_samples_q[s2_slot_i] <= model_samples_q[s2_slot_i] + CountWidth'(1);
        end
        model_last_q[s2_slot_i] <= s2_count_i;
        model_open_q[s2_slot_i] <= 1'b1;
      end
      if (s5_dump_i) begin
        model_open_q[s5_slot_i] <= 1'b0;
      end
      if (s2_valid_i && !s2_act_i) begin
        model_open_q[s2_slot_i] <= 1'b0;
      end
    end
  end

  logic open_continue;
  logic [CountWidth-1:0] integration_length;
  logic sample_once_ok  /* verilator public_flat_rd */;
  logic integration_samples_ok  /* verilator public_flat_rd */;

  assign open_continue = s2_valid_i && s2_act_i && model_open_q[s2_slot_i] && !s2_activate_i;
  assign integration_length = s5_count_i - model_first_q[s5_slot_i] + 1;

  // Reduce each check to one bit, to avoid sampling the model arrays on every evaluation. The
  // bits are public so that Verilator does not fold the compares back into the assertions.
  assign sample_once_ok = !open_continue || s2_count_i == model_last_q[s2_slot_i] + 1;
  assign integration_samples_ok = !s5_dump_i || model_samples_q[s5_slot_i] == integration_length;

  `OLT_ASSERT(sample_once_a, sample_once_ok, clk_i, rst_ni)
  `OLT_ASSERT(integration_samples_a, integration_samples_ok, clk_i, rst_ni)

  // NCO phases move only by the rate of the advance, and never at a commit. The stage
  // registers do not carry the old phases, so the check keeps its own copies.
  logic [6:2][PhaseWidth-1:0] model_phase_q;
  logic [6:2][FracWidth-1:0] model_frac_q;
  logic [6:2][RateWidth-1:0] model_carr_step_q;
  logic [6:2][RateWidth-1:0] model_code_step_q;
  logic [PhaseWidth-1:0] phase_expected;
  logic [FracWidth-1:0] frac_expected;

  always_ff @(posedge clk_i) begin
    model_phase_q[2] <= s1_phase_i;
    model_frac_q[2] <= s1_frac_i;
    model_carr_step_q[2] <= s1_carr_rate_i;
    model_code_step_q[2] <= s1_code_rate_i;
    for (int unsigned k = 3; k <= 6; k++) begin
      model_phase_q[k] <= model_phase_q[k-1];
      model_frac_q[k] <= model_frac_q[k-1];
      model_carr_step_q[k] <= model_carr_step_q[k-1];
      model_code_step_q[k] <= model_code_step_q[k-1];
    end
  end

  logic carrier_continuous_ok  /* verilator public_flat_rd */;
  logic code_continuous_ok  /* verilator public_flat_rd */;

  assign phase_expected = model_phase_q[6] + (s6_act_i ? model_carr_step_q[6] : '0);
  assign frac_expected  = model_frac_q[6] + (s6_act_i ? model_code_step_q[6] : '0);

  // Reduce the phase checks to one bit
  assign carrier_continuous_ok = !s6_check_i || s6_phase_i == phase_expected;
  assign code_continuous_ok = !s6_check_i || s6_frac_i == frac_expected;

  `OLT_ASSERT(carrier_continuous_a, carrier_continuous_ok, clk_i, rst_ni)
  `OLT_ASSERT(code_continuous_a, code_continuous_ok, clk_i, rst_ni)

endmodule
