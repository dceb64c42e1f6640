// Carrier and code loop filters

module olt_loop_filter
  import olt_pkg::*;
  import olt_loop_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            gate_en_i,
    input  logic                            flush_i,
    input  logic                            start_i,
    input  logic                            hold_i,
    input  logic                            carr_reseed_i,
    input  logic                            code_reseed_i,
    input  olt_dump_t                       dump_i,
    input  olt_loop_cfg_t                   cfg_i,
    input  logic signed     [DiscWidth-1:0] phase_i,
    input  logic signed     [DiscWidth-1:0] freq_i,
    input  logic signed     [DiscWidth-1:0] code_i,
    input  olt_loop_integ_t                 integ_i,
    output logic signed     [RateWidth-1:0] carr_rate_o,
    output logic                            carr_apply_o,
    output logic            [RateWidth-1:0] code_rate_o,
    output logic                            code_apply_o,
    output olt_loop_integ_t                 integ_o
);

  `include "olt_assert.svh"

  // Gate the pipeline clock
  logic pipe_clk;

  olt_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i (gate_en_i),
      .clk_o(pipe_clk)
  );

  localparam int unsigned StageCarrier = StagePhaseDisc;
  localparam int unsigned StageFll = StageFreqDisc;
  localparam int unsigned StageInteg = StageStateRead + 1;
  localparam int unsigned StageAid = StageInteg + 10;
  localparam logic signed [RateWidth:0] CarrMax = 33'sd2147483647;
  localparam logic signed [RateWidth:0] CarrMin = -33'sd2147483648;

  logic [LastStage:1] valid_q;
  olt_filter_stage_t [LastStage:1] stage_q;

  logic signed [MultWidth-1:0] carr_mult_a;
  logic signed [MultWidth-1:0] carr_mult_b;
  logic signed [ProductWidth-1:0] carr_product;
  logic signed [MultWidth-1:0] code_mult_a;
  logic signed [MultWidth-1:0] code_mult_b;
  logic signed [ProductWidth-1:0] code_product;

  olt_loop_mult u_carr_mult (
      .clk_i    (pipe_clk),
      .a_i      (carr_mult_a),
      .b_i      (carr_mult_b),
      .product_o(carr_product)
  );

  olt_loop_mult u_code_mult (
      .clk_i    (pipe_clk),
      .a_i      (code_mult_a),
      .b_i      (code_mult_b),
      .product_o(code_product)
  );

  // Loop active for this dump
  function automatic logic carr_active(input olt_filter_stage_t stage);
    return (stage.carr_mode == LoopHardware) && !stage.hold;
  endfunction

  function automatic logic code_active(input olt_filter_stage_t stage);
    return (stage.code_mode == LoopHardware) && !stage.hold;
  endfunction

  // Evaluate the stages on the gated clock only
  always_ff @(posedge pipe_clk) begin : stage_step
    olt_filter_stage_t [LastStage:1] stage_d;
    olt_filter_stage_t first;
    logic signed [RateWidth:0] delta;
    logic signed [IntegWidth+2:0] code_rate;

    // Take the dump
    first = '0;
    first.hold = hold_i;
    first.carr_reseed = carr_reseed_i;
    first.code_reseed = code_reseed_i;
    stage_d[1] = first;

    for (int unsigned s = 1; s < LastStage; s++) begin
      stage_d[s+1] = stage_q[s];
    end

    // Take the PLL gains and the phase discriminator
    stage_d[StageCarrier+1].cfg.pll_k1 = cfg_i.pll_k1;
    stage_d[StageCarrier+1].cfg.pll_k2 = cfg_i.pll_k2;
    stage_d[StageCarrier+1].cfg.pll_k3 = cfg_i.pll_k3;
    stage_d[StageCarrier+1].phase = phase_i;

    // Take the remaining gains, modes and rates
    stage_d[StageFll+1].cfg.fll_k1 = cfg_i.fll_k1;
    stage_d[StageFll+1].cfg.fll_k2 = cfg_i.fll_k2;
    stage_d[StageFll+1].cfg.dll_k1 = cfg_i.dll_k1;
    stage_d[StageFll+1].cfg.dll_k2 = cfg_i.dll_k2;
    stage_d[StageFll+1].cfg.aid_ratio = cfg_i.aid_ratio;
    stage_d[StageFll+1].carr_mode = dump_i.carr_mode;
    stage_d[StageFll+1].code_mode = dump_i.code_mode;
    stage_d[StageFll+1].dump_carr = dump_i.carr_rate;
    stage_d[StageFll+1].dump_code = dump_i.code_rate;

    // Scale the PLL terms
    stage_d[StageCarrier+3].pll3 =
        gain_term(carr_product, stage_q[StageCarrier+2].cfg.pll_k3[15:12]);
    stage_d[StageCarrier+4].pll2 =
        gain_term(carr_product, stage_q[StageCarrier+3].cfg.pll_k2[15:12]);
    stage_d[StageCarrier+5].pll1 =
        gain_term(carr_product, stage_q[StageCarrier+4].cfg.pll_k1[15:12]);

    // Scale the FLL terms
    stage_d[StageFll+1].freq = freq_i;
    stage_d[StageFll+3].fll2 = gain_term(carr_product, stage_q[StageFll+2].cfg.fll_k2[15:12]);
    stage_d[StageFll+4].fll1 = gain_term(carr_product, stage_q[StageFll+3].cfg.fll_k1[15:12]);

    // Reseed the integrators
    stage_d[StageInteg+1].integ = integ_i;
    if (stage_q[StageInteg].carr_reseed) begin
      stage_d[StageInteg+1].integ.vel = IntegWidth'(stage_q[StageInteg].dump_carr) <<< 8;
      stage_d[StageInteg+1].integ.acc = '0;
    end
    if (stage_q[StageInteg].code_reseed) begin
      stage_d[StageInteg+1].integ.cint = $signed({8'd0, stage_q[StageInteg].dump_code}) <<< 8;
      stage_d[StageInteg+1].integ.cref = stage_q[StageInteg].dump_carr;
    end

    // Combine the acceleration terms
    stage_d[StageInteg+2].pll3_fll2 = 33'(stage_q[StageInteg+1].pll3) +
        33'(stage_q[StageInteg+1].fll2);
    stage_d[StageInteg+2].vel_pll2 = 42'(stage_q[StageInteg+1].integ.vel) +
        42'(stage_q[StageInteg+1].pll2);

    // Advance the acceleration integrator
    stage_d[StageInteg+3].acc_sum = 44'(stage_q[StageInteg+2].integ.acc) +
        44'(stage_q[StageInteg+2].pll3_fll2);
    if (carr_active(stage_q[StageInteg+3])) begin
      stage_d[StageInteg+4].integ.acc = sat_integ(stage_q[StageInteg+3].acc_sum);
    end

    // Advance the rate integrator
    stage_d[StageInteg+5].vel_sum = 43'(stage_q[StageInteg+4].vel_pll2) +
        43'(stage_q[StageInteg+4].integ.acc >>> 8);
    stage_d[StageInteg+6].vel_total = 44'(stage_q[StageInteg+5].vel_sum) +
        44'(stage_q[StageInteg+5].fll1);
    if (carr_active(stage_q[StageInteg+6])) begin
      stage_d[StageInteg+7].integ.vel = sat_integ(stage_q[StageInteg+6].vel_total);
    end

    // Form the carrier rate
    stage_d[StageInteg+8].rate_sum = (41'(stage_q[StageInteg+7].integ.vel) +
        41'(stage_q[StageInteg+7].pll1)) >>> 8;
    if (!carr_active(stage_q[StageInteg+8])) begin
      stage_d[StageInteg+9].carr_rate = stage_q[StageInteg+8].dump_carr;
    end else if (!stage_q[StageInteg+8].rate_sum[IntegWidth] &&
                 stage_q[StageInteg+8].rate_sum[IntegWidth:RateWidth-1] != '0) begin
      stage_d[StageInteg+9].carr_rate = CarrMax[RateWidth-1:0];
    end else if (stage_q[StageInteg+8].rate_sum[IntegWidth] &&
                 stage_q[StageInteg+8].rate_sum[IntegWidth:RateWidth-1] != '1) begin
      stage_d[StageInteg+9].carr_rate = CarrMin[RateWidth-1:0];
    end else begin
      stage_d[StageInteg+9].carr_rate = RateWidth'(stage_q[StageInteg+8].rate_sum);
    end

    // Form the aiding input
    delta = (33'(stage_q[StageAid-1].carr_rate) - 33'(stage_q[StageAid-1].integ.cref)) >>> 8;
    if (delta > 33'sd32767) begin
      stage_d[StageAid].carr_delta = 16'sd32767;
    end else if (delta < -33'sd32768) begin
      stage_d[StageAid].carr_delta = -16'sd32768;
    end else begin
      stage_d[StageAid].carr_delta = NormWidth'(delta);
    end

    // Scale the DLL and aiding terms
    stage_d[StageCodeDisc+1].code = code_i;
    stage_d[StageCodeDisc+3].dll2 =
        gain_term(code_product, stage_q[StageCodeDisc+2].cfg.dll_k2[15:12]);
    stage_d[StageCodeDisc+4].dll1 =
        gain_term(code_product, stage_q[StageCodeDisc+3].cfg.dll_k1[15:12]);
    stage_d[StageAid+3].aid = 32'(code_product >>> 6);

    // Advance the code integrator
    stage_d[StageCodeDisc+4].cint_sum = 44'(stage_q[StageCodeDisc+3].integ.cint) +
        44'(stage_q[StageCodeDisc+3].dll2);
    if (code_active(stage_q[StageCodeDisc+4])) begin
      stage_d[StageCodeDisc+5].integ.cint = sat_integ(stage_q[StageCodeDisc+4].cint_sum);
    end

    // Form the code rate
    stage_d[StageAid+4].aid_dll1 = 33'(stage_q[StageAid+3].aid) + 33'(stage_q[StageAid+3].dll1);
    stage_d[StageAid+5].code_sum = 43'(stage_q[StageAid+4].integ.cint) +
        43'(stage_q[StageAid+4].aid_dll1);
    code_rate = stage_q[StageAid+5].code_sum >>> 8;
    if (!code_active(stage_q[StageAid+5])) begin
      stage_d[StageAid+6].code_rate = stage_q[StageAid+5].dump_code;
    end else if (code_rate < 0) begin
      stage_d[StageAid+6].code_rate = '0;
    end else if (code_rate > 43'(MaxCodeRate)) begin
      stage_d[StageAid+6].code_rate = MaxCodeRate;
    end else begin
      stage_d[StageAid+6].code_rate = RateWidth'(code_rate);
    end

    stage_q <= stage_d;
  end

  // Share the carrier multiplier by stage
  always_comb begin
    carr_mult_a = '0;
    carr_mult_b = '0;
    unique case (1'b1)
      valid_q[StageCarrier]: begin
        carr_mult_a = MultWidth'(phase_i);
        carr_mult_b = MultWidth'(cfg_i.pll_k3[11:0]);
      end
      valid_q[StageCarrier+1]: begin
        carr_mult_a = MultWidth'(stage_q[StageCarrier+1].phase);
        carr_mult_b = MultWidth'(stage_q[StageCarrier+1].cfg.pll_k2[11:0]);
      end
      valid_q[StageCarrier+2]: begin
        carr_mult_a = MultWidth'(stage_q[StageCarrier+2].phase);
        carr_mult_b = MultWidth'(stage_q[StageCarrier+2].cfg.pll_k1[11:0]);
      end
      valid_q[StageFll]: begin
        carr_mult_a = MultWidth'(freq_i);
        carr_mult_b = MultWidth'(cfg_i.fll_k2[11:0]);
      end
      valid_q[StageFll+1]: begin
        carr_mult_a = MultWidth'(stage_q[StageFll+1].freq);
        carr_mult_b = MultWidth'(stage_q[StageFll+1].cfg.fll_k1[11:0]);
      end
      default: begin
      end
    endcase
  end

  // Share the code multiplier by stage
  always_comb begin
    code_mult_a = '0;
    code_mult_b = '0;
    unique case (1'b1)
      valid_q[StageCodeDisc]: begin
        code_mult_a = MultWidth'(code_i);
        code_mult_b = MultWidth'(stage_q[StageCodeDisc].cfg.dll_k2[11:0]);
      end
      valid_q[StageCodeDisc+1]: begin
        code_mult_a = MultWidth'(stage_q[StageCodeDisc+1].code);
        code_mult_b = MultWidth'(stage_q[StageCodeDisc+1].cfg.dll_k1[11:0]);
      end
      valid_q[StageAid]: begin
        code_mult_a = MultWidth'(stage_q[StageAid].carr_delta);
        code_mult_b = MultWidth'(stage_q[StageAid].cfg.aid_ratio);
      end
      default: begin
      end
    endcase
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

  assign carr_rate_o = stage_q[LastStage].carr_rate;
  assign carr_apply_o = carr_active(stage_q[LastStage]);
  assign code_rate_o = stage_q[LastStage].code_rate;
  assign code_apply_o = code_active(stage_q[LastStage]);
  assign integ_o = stage_q[LastStage].integ;

  `OLT_ASSERT(carr_mult_one_use_a, $onehot0({valid_q[StageCarrier], valid_q[StageCarrier+1],
                                             valid_q[StageCarrier+2], valid_q[StageFll],
                                             valid_q[StageFll+1]}), pipe_clk, rst_ni)
  `OLT_ASSERT(code_mult_one_use_a, $onehot0({valid_q[StageCodeDisc], valid_q[StageCodeDisc+1],
                                             valid_q[StageAid]}), pipe_clk, rst_ni)

endmodule
