// Loop discriminators

module olt_loop_disc
  import olt_pkg::*;
  import olt_loop_pkg::*;
  import olt_loop_table_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             gate_en_i,
    input  logic                             flush_i,
    input  logic                             start_i,
    input  olt_corr_t       [   NumTaps-1:0] corr_i,
    input  logic                             zero_i,
    input  olt_disc_e                        disc_i,
    input  olt_hist_t                        hist_i,
    input  logic            [EpochWidth-1:0] integration_time_i,
    input  logic                             time_change_i,
    output olt_cordic_req_t                  cordic_req_o,
    input  olt_cordic_rsp_t                  cordic_rsp_i,
    output logic signed     [ DiscWidth-1:0] phase_o,
    output logic signed     [ DiscWidth-1:0] freq_o,
    output logic                             freq_hold_o,
    output logic signed     [ DiscWidth-1:0] code_o,
    output logic signed     [ DiscWidth-1:0] phase_final_o,
    output logic signed     [ DiscWidth-1:0] freq_final_o,
    output logic signed     [ DiscWidth-1:0] code_final_o,
    output olt_hist_t                        hist_o
);

  `include "olt_assert.svh"

  // Gate the pipeline clock
  logic pipe_clk;

  olt_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i (gate_en_i),
      .clk_o(pipe_clk)
  );

  localparam int unsigned RawEarlyI = 0;
  localparam int unsigned RawEarlyQ = 1;
  localparam int unsigned RawPromptI = 2;
  localparam int unsigned RawPromptQ = 3;
  localparam int unsigned RawLateI = 4;
  localparam int unsigned RawLateQ = 5;

  logic [LastStage:1] valid_q;
  olt_disc_stage_t [LastStage:1] stage_q;

  logic signed [MultWidth-1:0] mult_a;
  logic signed [MultWidth-1:0] mult_b;
  logic signed [ProductWidth-1:0] product;

  olt_loop_mult u_mult (
      .clk_i    (pipe_clk),
      .a_i      (mult_a),
      .b_i      (mult_b),
      .product_o(product)
  );

  // Evaluate the stages on the gated clock only
  always_ff @(posedge pipe_clk) begin : stage_step
    olt_disc_stage_t [LastStage:1] stage_d;
    olt_disc_stage_t first;
    logic [LengthWidth-1:0] length;
    logic signed [AccWidth+NormWidth-2:0] corr_wide;
    logic signed [3*NormWidth-1:0] pair_x;
    logic signed [3*NormWidth-1:0] pair_y;
    logic signed [ProductWidth-1:0] rounded;
    logic signed [QuotWidth-1:0] quotient;

    // Take the dump
    first = '0;
    first.zero = zero_i;
    first.disc = disc_i;
    first.hist = hist_i;
    first.raw[RawEarlyI] = corr_i[TapEarly].i;
    first.raw[RawEarlyQ] = corr_i[TapEarly].q;
    first.raw[RawPromptI] = corr_i[TapPrompt].i;
    first.raw[RawPromptQ] = corr_i[TapPrompt].q;
    first.raw[RawLateI] = corr_i[TapLate].i;
    first.raw[RawLateQ] = corr_i[TapLate].q;
    // The OR has the bit length of the largest magnitude, without a compare tree or negation
    for (int unsigned k = 0; k < 6; k++) begin
      first.max_abs = first.max_abs | abs_length($signed(first.raw[k]));
    end
    stage_d[1] = first;

    for (int unsigned s = 1; s < LastStage; s++) begin
      stage_d[s+1] = stage_q[s];
    end

    // Normalize the six correlations. Shifting the value placed 15 bits up right by its bit
    // length gives the right shift above 15 bits and the left shift below in one shifter.
    length = bit_length(32'(stage_q[1].max_abs));
    for (int unsigned k = 0; k < 6; k++) begin
      corr_wide = {stage_q[1].raw[k], 15'd0};
      corr_wide = corr_wide >>> length;
      stage_d[2].norm[k] = corr_wide[NormWidth-1:0];
    end

    // Take the integration time and apply its change rule
    stage_d[3].integration_time = integration_time_i;
    stage_d[3].hist.hvalid = stage_q[2].hist.hvalid && !time_change_i;

    // Form cross_prod and dot_prod products against the history
    stage_d[5].prod_a = 32'(product);
    stage_d[6].cross_prod = 33'(stage_q[5].prod_a) - 33'(product);
    stage_d[7].prod_a = 32'(product);
    stage_d[8].dot_prod = 33'(stage_q[7].prod_a) + 33'(product);

    // Normalize the FLL pair, with the shifter in a stage of its own
    stage_d[9].pair_max = (stage_q[8].cross_prod[32] ? 32'(-stage_q[8].cross_prod) :
                           32'(stage_q[8].cross_prod)) |
        (stage_q[8].dot_prod[32] ? 32'(-stage_q[8].dot_prod) : 32'(stage_q[8].dot_prod));
    stage_d[10].pair_length = bit_length(stage_q[9].pair_max);
    pair_x = {stage_q[10].dot_prod, 15'd0};
    pair_y = {stage_q[10].cross_prod, 15'd0};
    pair_x = pair_x >>> stage_q[10].pair_length;
    pair_y = pair_y >>> stage_q[10].pair_length;
    stage_d[11].fll_x = pair_x[NormWidth-1:0];
    stage_d[11].fll_y = pair_y[NormWidth-1:0];

    // Take the prompt angle and the early and late magnitudes
    stage_d[StagePhaseDisc].phase = stage_q[StagePhaseDisc-1].zero ? '0 : cordic_rsp_i.angle;
    stage_d[StagePhaseDisc+1].mag_early = cordic_rsp_i.magnitude;
    stage_d[StagePhaseDisc+2].ratio_x = (MagWidth + 2)'(stage_q[StagePhaseDisc+1].mag_early) +
        (MagWidth + 2)'(cordic_rsp_i.magnitude);
    stage_d[StagePhaseDisc+2].ratio_y = (MagWidth + 2)'(stage_q[StagePhaseDisc+1].mag_early) -
        (MagWidth + 2)'(cordic_rsp_i.magnitude);

    // Scale the FLL angle by the integration time
    rounded = (product + ProductWidth'(32'sd32768)) >>> 16;
    if (stage_q[StageFreqDisc-1].zero || !stage_q[StageFreqDisc-1].hist.hvalid) begin
      stage_d[StageFreqDisc].freq = '0;
    end else begin
      stage_d[StageFreqDisc].freq = DiscWidth'(rounded);
    end

    // Round and clamp the code discriminator
    // Clamp on the unrounded quotient so that the compares run beside the rounding add
    quotient = (cordic_rsp_i.quotient + QuotWidth'(2)) >>> 2;
    if (stage_q[StageCodeDisc-1].zero || (stage_q[StageCodeDisc-1].ratio_x == '0)) begin
      stage_d[StageCodeDisc].code = '0;
    end else if (cordic_rsp_i.quotient >= QuotWidth'(65538)) begin
      stage_d[StageCodeDisc].code = DiscWidth'(16384);
    end else if (cordic_rsp_i.quotient < -QuotWidth'(65538)) begin
      stage_d[StageCodeDisc].code = -DiscWidth'(16384);
    end else begin
      stage_d[StageCodeDisc].code = DiscWidth'(quotient);
    end

    stage_q <= stage_d;
  end

  // Share the multiplier by stage
  always_comb begin
    mult_a = '0;
    mult_b = '0;
    unique case (1'b1)
      valid_q[2]: begin
        mult_a = MultWidth'(stage_q[2].hist.hist_i);
        mult_b = MultWidth'($signed(stage_q[2].norm[RawPromptQ]));
      end
      valid_q[3]: begin
        mult_a = MultWidth'(stage_q[3].hist.hist_q);
        mult_b = MultWidth'($signed(stage_q[3].norm[RawPromptI]));
      end
      valid_q[4]: begin
        mult_a = MultWidth'(stage_q[4].hist.hist_i);
        mult_b = MultWidth'($signed(stage_q[4].norm[RawPromptI]));
      end
      valid_q[5]: begin
        mult_a = MultWidth'(stage_q[5].hist.hist_q);
        mult_b = MultWidth'($signed(stage_q[5].norm[RawPromptQ]));
      end
      valid_q[StageFllAngle+CordicLatency]: begin
        mult_a = MultWidth'(cordic_rsp_i.angle);
        mult_b = MultWidth'(time_reciprocal(stage_q[StageFllAngle+CordicLatency].integration_time));
      end
      default: begin
      end
    endcase
  end

  // Issue CORDIC operations by stage
  always_comb begin
    cordic_req_o = '0;
    unique case (1'b1)
      valid_q[StagePromptAngle]: begin
        cordic_req_o.valid = 1'b1;
        cordic_req_o.mode =
            (stage_q[StagePromptAngle].disc == DiscFourQuadrant) ?
            CordicFourQuadrant : CordicTwoQuadrant;
        cordic_req_o.x = CordicWidth'($signed(stage_q[StagePromptAngle].norm[RawPromptI]));
        cordic_req_o.y = CordicWidth'($signed(stage_q[StagePromptAngle].norm[RawPromptQ]));
      end
      valid_q[StageEarlyMag]: begin
        cordic_req_o.valid = 1'b1;
        cordic_req_o.mode = CordicFourQuadrant;
        cordic_req_o.x = CordicWidth'($signed(stage_q[StageEarlyMag].norm[RawEarlyI]));
        cordic_req_o.y = CordicWidth'($signed(stage_q[StageEarlyMag].norm[RawEarlyQ]));
      end
      valid_q[StageLateMag]: begin
        cordic_req_o.valid = 1'b1;
        cordic_req_o.mode = CordicFourQuadrant;
        cordic_req_o.x = CordicWidth'($signed(stage_q[StageLateMag].norm[RawLateI]));
        cordic_req_o.y = CordicWidth'($signed(stage_q[StageLateMag].norm[RawLateQ]));
      end
      valid_q[StageFllAngle]: begin
        cordic_req_o.valid = 1'b1;
        cordic_req_o.mode =
            (stage_q[StageFllAngle].disc == DiscFourQuadrant) ?
            CordicFourQuadrant : CordicTwoQuadrant;
        cordic_req_o.x = CordicWidth'(stage_q[StageFllAngle].fll_x);
        cordic_req_o.y = CordicWidth'(stage_q[StageFllAngle].fll_y);
      end
      valid_q[StageCodeRatio]: begin
        cordic_req_o.valid = (stage_q[StageCodeRatio].ratio_x != '0);
        cordic_req_o.mode = CordicLinear;
        cordic_req_o.x = CordicWidth'(stage_q[StageCodeRatio].ratio_x);
        cordic_req_o.y = CordicWidth'(stage_q[StageCodeRatio].ratio_y);
      end
      default: begin
      end
    endcase
    if (!cordic_req_o.valid) begin
      cordic_req_o = '0;
    end
  end

  always_ff @(posedge pipe_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], start_i};
    end
  end

  assign phase_o = stage_q[StagePhaseDisc].phase;
  assign freq_o = stage_q[StageFreqDisc].freq;
  assign freq_hold_o = !stage_q[StageFreqDisc].hist.hvalid;
  assign code_o = stage_q[StageCodeDisc].code;
  assign phase_final_o = stage_q[LastStage].phase;
  assign freq_final_o = stage_q[LastStage].freq;
  assign code_final_o = stage_q[LastStage].code;
  assign hist_o.hvalid = !stage_q[LastStage].zero;
  assign hist_o.hist_i = stage_q[LastStage].zero ? '0 : stage_q[LastStage].norm[RawPromptI];
  assign hist_o.hist_q = stage_q[LastStage].zero ? '0 : stage_q[LastStage].norm[RawPromptQ];

  // Shared units take one use per cycle
  `OLT_ASSERT(mult_one_use_a, $onehot0({valid_q[2], valid_q[3], valid_q[4], valid_q[5],
                                        valid_q[StageFllAngle+CordicLatency]}), pipe_clk, rst_ni)
  `OLT_ASSERT(cordic_one_use_a, $onehot0({valid_q[StagePromptAngle], valid_q[StageEarlyMag],
                                          valid_q[StageLateMag], valid_q[StageFllAngle],
                                          valid_q[StageCodeRatio]}), pipe_clk, rst_ni)

endmodule
