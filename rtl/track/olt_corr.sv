// Carrier NCO, wipe-off and accumulators

module olt_corr
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Stage 1
    input logic                         s1_valid_i,
    input logic                         s1_act_i,
    input logic        [PhaseWidth-1:0] s1_phase_i,
    input logic signed [ RateWidth-1:0] s1_rate_i,
    input logic signed [CycleWidth-1:0] s1_cycles_i,
    input olt_sample_t                  s1_sample_i,

    // Stage 3
    input logic         [NumTaps-1:0] s3_replica_i,
    input olt_ctx_acc_t               s3_acc_i,

    // Stage 4
    output logic         [PhaseWidth-1:0] s4_phase_o,
    output logic signed  [CycleWidth-1:0] s4_cycles_o,
    output olt_ctx_acc_t                  s4_acc_o
);

  `include "olt_assert.svh"

  localparam int unsigned MixWidth = 5;
  localparam logic signed [AccWidth-1:0] AccMax = {1'b0, {(AccWidth - 1) {1'b1}}};
  localparam logic signed [AccWidth-1:0] AccMin = {1'b1, {(AccWidth - 1) {1'b0}}};

  typedef logic signed [MixWidth-1:0] mix_t;

  // Add one wiped sample with saturation
  function automatic logic [AccWidth:0] accumulate(logic signed [AccWidth-1:0] acc, mix_t value,
                                                   logic negate);
    logic signed [AccWidth:0] sum;
    logic signed [AccWidth:0] term;
    term = negate ? -(AccWidth + 1)'(value) : (AccWidth + 1)'(value);
    sum  = (AccWidth + 1)'(acc) + term;
    if (sum > (AccWidth + 1)'(AccMax)) begin
      return {1'b1, AccMax};
    end else if (sum < (AccWidth + 1)'(AccMin)) begin
      return {1'b1, AccMin};
    end
    return {1'b0, sum[AccWidth-1:0]};
  endfunction

  // Stage 1: mixer
  logic signed [2:0] cos_level;
  logic signed [2:0] sin_level;
  mix_t mix_i;
  mix_t mix_q;

  assign cos_level = carrier_cos(s1_phase_i[PhaseWidth-1-:3]);
  assign sin_level = carrier_sin(s1_phase_i[PhaseWidth-1-:3]);
  assign mix_i = MixWidth'(s1_sample_i.i * cos_level) + MixWidth'(s1_sample_i.q * sin_level);
  assign mix_q = MixWidth'(s1_sample_i.q * cos_level) - MixWidth'(s1_sample_i.i * sin_level);

  logic s2_act_q;
  logic [PhaseWidth-1:0] s2_phase_q;
  logic signed [RateWidth-1:0] s2_rate_q;
  logic signed [CycleWidth-1:0] s2_cycles_q;
  mix_t s2_mix_i_q;
  mix_t s2_mix_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_act_q <= 1'b0;
    end else begin
      s2_act_q <= s1_valid_i && s1_act_i && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_phase_q  <= s1_phase_i;
    s2_rate_q   <= s1_rate_i;
    s2_cycles_q <= s1_cycles_i;
    s2_mix_i_q  <= mix_i;
    s2_mix_q_q  <= mix_q;
  end

  // Stage 2: phase advance and its wrap
  logic [PhaseWidth:0] phase_sum;
  logic wrap_up;
  logic wrap_down;

  assign phase_sum = {1'b0, s2_phase_q} + {1'b0, s2_rate_q};
  assign wrap_up   = !s2_rate_q[RateWidth-1] && phase_sum[PhaseWidth];
  assign wrap_down = s2_rate_q[RateWidth-1] && !phase_sum[PhaseWidth];

  logic s3_act_q;
  logic [PhaseWidth-1:0] s3_phase_q;
  logic s3_up_q;
  logic s3_down_q;
  logic signed [CycleWidth-1:0] s3_cycles_q;
  mix_t s3_mix_i_q;
  mix_t s3_mix_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_act_q <= 1'b0;
    end else begin
      s3_act_q <= s2_act_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_phase_q  <= s2_act_q ? phase_sum[PhaseWidth-1:0] : s2_phase_q;
    s3_up_q     <= s2_act_q && wrap_up;
    s3_down_q   <= s2_act_q && wrap_down;
    s3_cycles_q <= s2_cycles_q;
    s3_mix_i_q  <= s2_mix_i_q;
    s3_mix_q_q  <= s2_mix_q_q;
  end

  // Stage 3: cycle count and code wipe-off into the accumulators, which the
  // context delivers in this stage
  logic signed [CycleWidth-1:0] cycles_step;
  olt_ctx_acc_t acc_next;

  assign cycles_step = s3_up_q ? CycleWidth'(1) : (s3_down_q ? -CycleWidth'(1) : '0);

  always_comb begin
    logic [AccWidth:0] sum_i;
    logic [AccWidth:0] sum_q;
    sum_i = '0;
    sum_q = '0;
    acc_next = s3_acc_i;
    if (s3_act_q) begin
      for (int unsigned t = 0; t < NumTaps; t++) begin
        sum_i = accumulate(s3_acc_i.corr[t].i, s3_mix_i_q, s3_replica_i[t]);
        sum_q = accumulate(s3_acc_i.corr[t].q, s3_mix_q_q, s3_replica_i[t]);
        acc_next.corr[t].i = sum_i[AccWidth-1:0];
        acc_next.corr[t].q = sum_q[AccWidth-1:0];
        acc_next.saturated = acc_next.saturated || sum_i[AccWidth] || sum_q[AccWidth];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s4_phase_o  <= s3_phase_q;
    s4_cycles_o <= s3_cycles_q + cycles_step;
    s4_acc_o    <= acc_next;
  end

  // Three-bit mixer inputs never exceed 12 in magnitude
  `OLT_ASSERT(mix_range_a, !s2_act_q || (s2_mix_i_q <= 5'sd12 && s2_mix_i_q >= -5'sd12), clk_i,
              rst_ni)
  `OLT_ASSERT_NEVER(wrap_both_a, s3_act_q && s3_up_q && s3_down_q, clk_i, rst_ni)

endmodule
