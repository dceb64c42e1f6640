// Lock detectors and C/N0 estimate

module olt_lock_cn0
  import olt_pkg::*;
  import olt_loop_pkg::*;
  import olt_loop_table_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             gate_en_i,
    input  logic                             flush_i,
    input  logic                             start_i,
    input  olt_corr_t                        prompt_i,
    input  logic                             zero_i,
    input  logic                             first_i,
    input  olt_disc_e                        disc_i,
    input  logic            [           7:0] cn0_window_i,
    input  olt_lock_state_t                  state_i,
    input  logic            [EpochWidth-1:0] integration_time_i,
    input  logic                             time_change_i,
    input  olt_loop_cfg_t                    cfg_i,
    input  logic signed     [ DiscWidth-1:0] phase_i,
    input  logic signed     [ DiscWidth-1:0] freq_i,
    input  logic                             freq_hold_i,
    output olt_cordic_req_t                  cordic_req_o,
    input  olt_cordic_rsp_t                  cordic_rsp_i,
    output olt_lock_state_t                  state_o
);

  `include "olt_assert.svh"

  // Gate the pipeline clock
  logic pipe_clk;

  olt_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i (gate_en_i),
      .clk_o(pipe_clk)
  );

  localparam int unsigned StageLock = StageFreqDisc;
  localparam int unsigned StageRatioDone = StageCn0Ratio + CordicLatency;
  localparam int unsigned StageCn0 = StageRatioDone + 4;
  localparam logic signed [NormWidth-1:0] CorrMax = 16'sd32767;
  localparam logic [16:0] FullRatio = 17'd65536;

  logic [LastStage:1] valid_q;
  olt_lock_stage_t [LastStage:1] stage_q;

  logic signed [MultWidth-1:0] mult_a;
  logic signed [ProductWidth-1:0] product;

  olt_loop_mult u_mult (
      .clk_i    (pipe_clk),
      .a_i      (mult_a),
      .b_i      (mult_a),
      .product_o(product)
  );

  // Saturate a shifted sum to the symmetric 16-bit range
  function automatic logic signed [NormWidth-1:0] sat_norm(input logic signed [SumWidth-1:0] value);
    if (value > SumWidth'(CorrMax)) begin
      return CorrMax;
    end else if (value < -SumWidth'(CorrMax)) begin
      return -CorrMax;
    end
    return NormWidth'(value);
  endfunction

  // Step a lock counter
  function automatic logic [CountByteWidth:0] step_lock(input logic [CountByteWidth-1:0] count,
                                                        input logic flag, input logic pass,
                                                        input logic [CountByteWidth-1:0] limit);
    logic [CountByteWidth-1:0] next;
    logic next_flag;
    next_flag = flag;
    if (pass) begin
      next = (count < limit) ? count + 1'b1 : limit;
      if (next == limit) begin
        next_flag = 1'b1;
      end
    end else begin
      next = (count != '0) ? count - 1'b1 : '0;
      if (next == '0) begin
        next_flag = 1'b0;
      end
    end
    return {next_flag, next};
  endfunction

  // Evaluate the stages on the gated clock only
  always_ff @(posedge pipe_clk) begin : stage_step
    olt_lock_stage_t [LastStage:1] stage_d;
    olt_lock_stage_t first;
    logic [5:0] length;
    logic [WindowShiftWidth-1:0] shift;
    logic signed [NormWidth-1:0] window_i;
    logic signed [NormWidth-1:0] window_q;
    logic [3:0] window_length;
    logic [8:0] count_next;
    logic [PowerWidth:0] power_next;
    logic [16:0] ratio;
    logic [23:0] scaled;
    logic [31:0] fraction;
    logic signed [17:0] level;
    logic [CountByteWidth-1:0] limit;
    logic [15:0] phase_abs;
    logic [15:0] freq_abs;
    logic [CountByteWidth:0] step;


    // Take the dump
    step = '0;
    first = '0;
    first.zero = zero_i;
    first.first_dump = first_i;
    first.disc = disc_i;
    first.st = state_i;
    first.raw_i = prompt_i.i;
    first.raw_q = prompt_i.q;
    first.max_abs = abs_length(prompt_i.i) | abs_length(prompt_i.q);
    stage_d[1] = first;

    for (int unsigned s = 1; s < LastStage; s++) begin
      stage_d[s+1] = stage_q[s];
    end

    // Take the C/N0 window, which arrives a cycle after the dump
    window_length = 4'(bit_length(32'(cn0_window_i)));
    if (window_length < 4'd2) begin
      stage_d[2].window_log = 3'd1;
    end else begin
      stage_d[2].window_log = 3'(window_length - 4'd1);
    end

    // Scale the prompt by the window's shift and by a fresh one. The integration time rule,
    // known a cycle later, may restart the window, so both are kept until then.
    length = bit_length(32'(stage_q[1].max_abs));
    shift = (length > 6'd12) ? WindowShiftWidth'(length - 6'd12) : '0;
    stage_d[2].window_start = stage_q[1].st.wcnt == '0;
    stage_d[2].fresh_shift = shift;
    stage_d[2].fresh_ci = sat_norm(stage_q[1].raw_i >>> shift);
    stage_d[2].fresh_cq = sat_norm(stage_q[1].raw_q >>> shift);
    stage_d[2].ci = sat_norm(stage_q[1].raw_i >>> stage_q[1].st.wshift);
    stage_d[2].cq = sat_norm(stage_q[1].raw_q >>> stage_q[1].st.wshift);

    // Restart the windows on an integration time change
    stage_d[3].integration_time = integration_time_i;
    if (time_change_i) begin
      stage_d[3].st.pcnt  = '0;
      stage_d[3].st.fcnt  = '0;
      stage_d[3].st.wcnt  = '0;
      stage_d[3].st.sum_i = '0;
      stage_d[3].st.sum_q = '0;
      stage_d[3].st.power = '0;
    end

    // Pick the window shift and remove the data sign
    window_i = stage_q[2].ci;
    window_q = stage_q[2].cq;
    if ((stage_q[2].window_start || time_change_i) && !stage_q[2].zero &&
        !stage_q[2].first_dump) begin
      window_i = stage_q[2].fresh_ci;
      window_q = stage_q[2].fresh_cq;
      stage_d[3].st.wshift = stage_q[2].fresh_shift;
    end
    stage_d[3].ci = window_i;
    stage_d[3].cq = window_q;
    if (stage_q[2].disc == DiscCostas) begin
      stage_d[3].ci = window_i[NormWidth-1] ? -window_i : window_i;
      stage_d[3].cq = window_i[NormWidth-1] ? -window_q : window_q;
    end

    // Add to the window sums, leaving out the first dump after a start
    if (!stage_q[3].zero && !stage_q[3].first_dump) begin
      stage_d[4].st.sum_i = stage_q[3].st.sum_i + SumWidth'(stage_q[3].ci);
      stage_d[4].st.sum_q = stage_q[3].st.sum_q + SumWidth'(stage_q[3].cq);
    end
    stage_d[6].square_i = 32'(product);
    stage_d[7].square_sum = 33'(stage_q[6].square_i) + 33'(product);
    count_next = 9'(stage_q[7].st.wcnt) + 9'd1;
    power_next = 33'(stage_q[7].st.power) + stage_q[7].square_sum;
    if (!stage_q[7].zero && !stage_q[7].first_dump) begin
      stage_d[8].st.wcnt  = 8'(count_next);
      stage_d[8].st.power = power_next[PowerWidth] ? '1 : power_next[PowerWidth-1:0];
      stage_d[8].complete = (count_next >= (9'd1 << stage_q[7].window_log));
    end

    // Form the window means
    stage_d[9].mean_i = sat_norm(stage_q[8].st.sum_i >>> stage_q[8].window_log);
    stage_d[9].mean_q = sat_norm(stage_q[8].st.sum_q >>> stage_q[8].window_log);
    stage_d[9].wbp = stage_q[8].st.power >> stage_q[8].window_log;
    stage_d[12].mean_square_i = 32'(product);
    stage_d[13].nbp = stage_q[12].mean_square_i + 32'(product);

    // Bring the ratio operands into CORDIC range
    length = bit_length(stage_q[13].nbp | stage_q[13].wbp);
    stage_d[14].ratio_shift = (length > 6'd18) ? length - 6'd18 : '0;
    stage_d[15].ratio_x = 18'(stage_q[14].wbp >> stage_q[14].ratio_shift);
    stage_d[15].ratio_y = 18'(stage_q[14].nbp >> stage_q[14].ratio_shift);

    // Classify the ratio before the request, so the request leaves from flops
    stage_d[15].ratio_zero = (stage_d[15].ratio_x == '0);
    stage_d[15].ratio_full = (stage_d[15].ratio_y >= stage_d[15].ratio_x);

    // Turn the ratio into the two terms of the estimate
    if (stage_q[StageRatioDone].ratio_zero) begin
      ratio = '0;
    end else if (stage_q[StageRatioDone].ratio_full) begin
      ratio = FullRatio;
    end else if (cordic_rsp_i.quotient < 0) begin
      ratio = '0;
    end else if (cordic_rsp_i.quotient > $signed({2'b00, FullRatio})) begin
      ratio = FullRatio;
    end else begin
      ratio = 17'(cordic_rsp_i.quotient);
    end
    scaled = 24'(ratio) << stage_q[StageRatioDone].window_log;
    stage_d[StageRatioDone+1].num = $signed({1'b0, scaled}) - 25'sd65536;
    stage_d[StageRatioDone+1].den = $signed(
        25'd1 << (5'd16 + 5'(stage_q[StageRatioDone].window_log))) - $signed({1'b0, scaled});

    // Find exponent and mantissa of both terms
    length = bit_length(32'(stage_q[StageRatioDone+1].num));
    stage_d[StageRatioDone+2].num_exp = 5'(length - 6'd1);
    fraction = (32'(stage_q[StageRatioDone+1].num) << 6) >> (length - 6'd1);
    stage_d[StageRatioDone+2].num_mant = fraction[5:0];
    length = bit_length(32'(stage_q[StageRatioDone+1].den));
    stage_d[StageRatioDone+2].den_exp = 5'(length - 6'd1);
    fraction = (32'(stage_q[StageRatioDone+1].den) << 6) >> (length - 6'd1);
    stage_d[StageRatioDone+2].den_mant = fraction[5:0];

    // Look up both logarithms
    stage_d[StageRatioDone+3].num_log = 16'(log_exponent(stage_q[StageRatioDone+2].num_exp)) +
        16'(log_mantissa(stage_q[StageRatioDone+2].num_mant));
    stage_d[StageRatioDone+3].den_log = 16'(log_exponent(stage_q[StageRatioDone+2].den_exp)) +
        16'(log_mantissa(stage_q[StageRatioDone+2].den_mant));

    // Form C/N0 in dB-Hz
    level = $signed({2'b00, stage_q[StageRatioDone+3].num_log}) -
        $signed({2'b00, stage_q[StageRatioDone+3].den_log}) +
        $signed(18'(cn0_offset(stage_q[StageRatioDone+3].integration_time)));
    if (stage_q[StageRatioDone+3].num <= 0) begin
      stage_d[StageCn0].cn0_new = '0;
    end else if (stage_q[StageRatioDone+3].den <= 0) begin
      stage_d[StageCn0].cn0_new = '1;
    end else if (level < 0) begin
      stage_d[StageCn0].cn0_new = '0;
    end else if (level > 18'sd65535) begin
      stage_d[StageCn0].cn0_new = '1;
    end else begin
      stage_d[StageCn0].cn0_new = 16'(level);
    end

    // Take the phase discriminator and the C/N0 thresholds
    stage_d[StagePhaseDisc+1].phase = phase_i;
    stage_d[StageLock+1].cn0_on = cfg_i.cn0_on;
    stage_d[StageLock+1].cn0_off = cfg_i.cn0_off;

    // Step the phase and frequency lock counters
    limit = (cfg_i.lock_count == '0) ? 8'd1 : cfg_i.lock_count;
    phase_abs = stage_q[StageLock].phase[DiscWidth-1] ? 16'(-stage_q[StageLock].phase) :
        16'(stage_q[StageLock].phase);
    freq_abs = freq_i[DiscWidth-1] ? 16'(-freq_i) : 16'(freq_i);
    if (stage_q[StageLock].zero) begin
      stage_d[StageLock+1].st.pcnt = '0;
      stage_d[StageLock+1].st.fcnt = '0;
      stage_d[StageLock+1].st.lock = '0;
    end else if (!stage_q[StageLock].first_dump) begin
      step = step_lock(
        stage_q[StageLock].st.pcnt,
        stage_q[StageLock].st.lock.phase,
        phase_abs <= cfg_i.pli_thresh,
        limit
      );
      stage_d[StageLock+1].st.pcnt = step[CountByteWidth-1:0];
      stage_d[StageLock+1].st.lock.phase = step[CountByteWidth];
      if (!freq_hold_i) begin
        step = step_lock(
          stage_q[StageLock].st.fcnt,
          stage_q[StageLock].st.lock.freq,
          freq_abs <= cfg_i.fli_thresh,
          limit
        );
        stage_d[StageLock+1].st.fcnt = step[CountByteWidth-1:0];
        stage_d[StageLock+1].st.lock.freq = step[CountByteWidth];
      end
    end

    // Close the window and update code lock
    if (stage_q[StageCn0].zero) begin
      stage_d[StageCn0+1].st.lock.code = 1'b0;
    end else if (stage_q[StageCn0].complete) begin
      stage_d[StageCn0+1].st.cn0 = stage_q[StageCn0].cn0_new;
      if (stage_q[StageCn0].cn0_new >= stage_q[StageCn0].cn0_on) begin
        stage_d[StageCn0+1].st.lock.code = 1'b1;
      end else if (stage_q[StageCn0].cn0_new < stage_q[StageCn0].cn0_off) begin
        stage_d[StageCn0+1].st.lock.code = 1'b0;
      end
      stage_d[StageCn0+1].st.wcnt  = '0;
      stage_d[StageCn0+1].st.sum_i = '0;
      stage_d[StageCn0+1].st.sum_q = '0;
      stage_d[StageCn0+1].st.power = '0;
    end

    stage_q <= stage_d;
  end

  // Share the multiplier by stage
  always_comb begin
    mult_a = '0;
    unique case (1'b1)
      valid_q[3]:  mult_a = MultWidth'(stage_q[3].ci);
      valid_q[4]:  mult_a = MultWidth'(stage_q[4].cq);
      valid_q[9]:  mult_a = MultWidth'(stage_q[9].mean_i);
      valid_q[10]: mult_a = MultWidth'(stage_q[10].mean_q);
      default: begin
      end
    endcase
  end

  // Issue the ratio to the CORDIC
  always_comb begin
    cordic_req_o = '0;
    if (valid_q[StageCn0Ratio]) begin
      cordic_req_o.valid = !stage_q[StageCn0Ratio].ratio_zero &&
          !stage_q[StageCn0Ratio].ratio_full;
      cordic_req_o.mode = CordicLinear;
      cordic_req_o.x = CordicWidth'(stage_q[StageCn0Ratio].ratio_x);
      cordic_req_o.y = CordicWidth'(stage_q[StageCn0Ratio].ratio_y);
    end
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

  assign state_o = stage_q[LastStage].st;

  `OLT_ASSERT(mult_one_use_a, $onehot0({valid_q[3], valid_q[4], valid_q[9], valid_q[10]}),
              pipe_clk, rst_ni)

endmodule
