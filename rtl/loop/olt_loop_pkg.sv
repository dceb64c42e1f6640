// Loop engine definitions

package olt_loop_pkg;

  import olt_pkg::*;

  // Service grid and pipeline depth, in cycles
  localparam int unsigned ServiceInterval = 8;
  localparam int unsigned GridPhaseWidth = 3;
  localparam int unsigned LastStage = 52;
  localparam int unsigned MaxLatency = 150;
  localparam int unsigned CordicLatency = 18;

  // Shared unit slots, one stage per use. Uses of one unit differ modulo 8.
  localparam int unsigned StagePromptAngle = 2;
  localparam int unsigned StageEarlyMag = 3;
  localparam int unsigned StageLateMag = 4;
  localparam int unsigned StageFllAngle = 13;
  localparam int unsigned StageCn0Ratio = 15;
  localparam int unsigned StageCodeRatio = 24;
  localparam int unsigned StageConfig = 20;
  localparam int unsigned StageLateConfig = 33;
  localparam int unsigned StageStateRead = 35;
  localparam int unsigned StageRecordRead = LastStage - 1;
  localparam int unsigned StageWrite = LastStage;

  // Results seen by other units
  localparam int unsigned StagePhaseDisc = StagePromptAngle + CordicLatency + 1;
  localparam int unsigned StageFreqDisc = 34;
  localparam int unsigned StageCodeDisc = StageCodeRatio + CordicLatency + 1;

  // Widths
  localparam int unsigned NormWidth = 16;
  localparam int unsigned CordicWidth = 20;
  localparam int unsigned AngleWidth = 16;
  localparam int unsigned MagWidth = 17;
  localparam int unsigned LengthWidth = 6;
  localparam int unsigned QuotWidth = 19;
  localparam int unsigned MultWidth = 18;
  localparam int unsigned ProductWidth = 2 * MultWidth;
  localparam int unsigned IntegWidth = 40;
  localparam int unsigned CountByteWidth = 8;
  localparam int unsigned WindowShiftWidth = 4;
  localparam int unsigned SumWidth = 24;
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned BufferDepth = ServiceInterval;
  localparam int unsigned TagWidth = $clog2(BufferDepth);
  localparam int unsigned StateAddrWidth = $clog2(NumChannels);

  // Configuration RAM, NumCfgEntries words a channel
  localparam int unsigned CfgWidth = $bits(olt_loop_cfg_t);
  localparam int unsigned CfgDepth = NumCfgEntries * NumChannels;
  localparam int unsigned CfgAddrWidth = $clog2(CfgDepth);

  typedef enum logic [1:0] {
    CordicTwoQuadrant = 2'd0,
    CordicFourQuadrant = 2'd1,
    CordicLinear = 2'd2
  } olt_cordic_mode_e;

  typedef struct packed {
    logic valid;
    olt_cordic_mode_e mode;
    logic signed [CordicWidth-1:0] x;
    logic signed [CordicWidth-1:0] y;
  } olt_cordic_req_t;

  typedef struct packed {
    logic signed [AngleWidth-1:0] angle;
    logic [MagWidth-1:0] magnitude;
    logic signed [QuotWidth-1:0] quotient;
  } olt_cordic_rsp_t;

  // Per-channel loop state, one word of the state RAM
  typedef struct packed {
    logic signed [IntegWidth-1:0] vel;
    logic signed [IntegWidth-1:0] acc;
    logic signed [IntegWidth-1:0] cint;
    logic signed [RateWidth-1:0] cref;
    logic hvalid;
    logic signed [NormWidth-1:0] hist_i;
    logic signed [NormWidth-1:0] hist_q;
    logic [CountByteWidth-1:0] pcnt;
    logic [CountByteWidth-1:0] fcnt;
    olt_lock_t lock;
    logic [Cn0Width-1:0] cn0;
    logic [CountByteWidth-1:0] wcnt;
    logic [WindowShiftWidth-1:0] wshift;
    logic signed [SumWidth-1:0] sum_i;
    logic signed [SumWidth-1:0] sum_q;
    logic [PowerWidth-1:0] power;
    logic [GenWidth-1:0] carr_gen;
    logic [GenWidth-1:0] code_gen;
    olt_loop_mode_e carr_mode;
    olt_loop_mode_e code_mode;
    logic [EpochWidth-1:0] int_len;
  } olt_loop_state_t;

  localparam int unsigned StateWidth = $bits(olt_loop_state_t);

  // Integrators of one channel
  typedef struct packed {
    logic signed [IntegWidth-1:0] vel;
    logic signed [IntegWidth-1:0] acc;
    logic signed [IntegWidth-1:0] cint;
    logic signed [RateWidth-1:0]  cref;
  } olt_loop_integ_t;

  // Lock and C/N0 state of one channel
  typedef struct packed {
    logic [CountByteWidth-1:0] pcnt;
    logic [CountByteWidth-1:0] fcnt;
    olt_lock_t lock;
    logic [Cn0Width-1:0] cn0;
    logic [CountByteWidth-1:0] wcnt;
    logic [WindowShiftWidth-1:0] wshift;
    logic signed [SumWidth-1:0] sum_i;
    logic signed [SumWidth-1:0] sum_q;
    logic [PowerWidth-1:0] power;
  } olt_lock_state_t;

  // FLL history of one channel
  typedef struct packed {
    logic hvalid;
    logic signed [NormWidth-1:0] hist_i;
    logic signed [NormWidth-1:0] hist_q;
  } olt_hist_t;

  // Discriminator pipeline context
  typedef struct packed {
    logic zero;
    olt_disc_e disc;
    logic [EpochWidth-1:0] integration_time;
    olt_hist_t hist;
    logic [AccWidth-1:0] max_abs;
    logic [5:0][AccWidth-1:0] raw;
    logic [5:0][NormWidth-1:0] norm;
    logic signed [2*NormWidth-1:0] prod_a;
    logic signed [2*NormWidth:0] cross_prod;
    logic signed [2*NormWidth:0] dot_prod;
    logic [2*NormWidth-1:0] pair_max;
    logic [LengthWidth-1:0] pair_length;
    logic signed [NormWidth-1:0] fll_x;
    logic signed [NormWidth-1:0] fll_y;
    logic signed [AngleWidth-1:0] phase;
    logic [MagWidth-1:0] mag_early;
    logic [MagWidth+1:0] ratio_x;
    logic signed [MagWidth+1:0] ratio_y;
    logic signed [DiscWidth-1:0] freq;
    logic signed [DiscWidth-1:0] code;
  } olt_disc_stage_t;

  // Lock and C/N0 pipeline context
  typedef struct packed {
    logic zero;
    logic first_dump;
    olt_disc_e disc;
    logic [EpochWidth-1:0] integration_time;
    logic [2:0] window_log;
    olt_lock_state_t st;
    logic [AccWidth-1:0] max_abs;
    logic signed [AccWidth-1:0] raw_i;
    logic signed [AccWidth-1:0] raw_q;
    logic signed [NormWidth-1:0] ci;
    logic signed [NormWidth-1:0] cq;
    logic window_start;
    logic [WindowShiftWidth-1:0] fresh_shift;
    logic signed [NormWidth-1:0] fresh_ci;
    logic signed [NormWidth-1:0] fresh_cq;
    logic [2*NormWidth-1:0] square_i;
    logic [2*NormWidth:0] square_sum;
    logic complete;
    logic signed [NormWidth-1:0] mean_i;
    logic signed [NormWidth-1:0] mean_q;
    logic [PowerWidth-1:0] wbp;
    logic [2*NormWidth-1:0] mean_square_i;
    logic [PowerWidth-1:0] nbp;
    logic [5:0] ratio_shift;
    logic [17:0] ratio_x;
    logic [17:0] ratio_y;
    logic ratio_zero;
    logic ratio_full;
    logic signed [24:0] num;
    logic signed [24:0] den;
    logic [4:0] num_exp;
    logic [5:0] num_mant;
    logic [4:0] den_exp;
    logic [5:0] den_mant;
    logic [15:0] num_log;
    logic [15:0] den_log;
    logic [Cn0Width-1:0] cn0_new;
    logic signed [AngleWidth-1:0] phase;
    logic [15:0] cn0_on;
    logic [15:0] cn0_off;
  } olt_lock_stage_t;

  // Loop filter pipeline context
  typedef struct packed {
    logic hold;
    logic carr_reseed;
    logic code_reseed;
    olt_loop_cfg_t cfg;
    olt_loop_mode_e carr_mode;
    olt_loop_mode_e code_mode;
    logic signed [RateWidth-1:0] dump_carr;
    logic [RateWidth-1:0] dump_code;
    logic signed [DiscWidth-1:0] phase;
    logic signed [DiscWidth-1:0] freq;
    logic signed [DiscWidth-1:0] code;
    logic signed [31:0] pll1;
    logic signed [31:0] pll2;
    logic signed [31:0] pll3;
    logic signed [31:0] fll1;
    logic signed [31:0] fll2;
    logic signed [31:0] dll1;
    logic signed [31:0] dll2;
    logic signed [31:0] aid;
    logic signed [32:0] pll3_fll2;
    logic signed [IntegWidth+1:0] vel_pll2;
    logic signed [32:0] aid_dll1;
    olt_loop_integ_t integ;
    logic signed [IntegWidth+3:0] acc_sum;
    logic signed [IntegWidth+2:0] vel_sum;
    logic signed [IntegWidth+3:0] vel_total;
    logic signed [IntegWidth:0] rate_sum;
    logic signed [IntegWidth+3:0] cint_sum;
    logic signed [RateWidth-1:0] carr_rate;
    logic signed [NormWidth-1:0] carr_delta;
    logic signed [IntegWidth+2:0] code_sum;
    logic [RateWidth-1:0] code_rate;
  } olt_filter_stage_t;

  // Configuration RAM word of a channel's entry
  function automatic logic [CfgAddrWidth-1:0] cfg_addr(input logic [ChannelWidth-1:0] channel,
                                                       input logic [CfgSelectWidth-1:0] select);
    return CfgAddrWidth'(channel) * CfgAddrWidth'(NumCfgEntries) + CfgAddrWidth'(select);
  endfunction

  // Bit length of an unsigned value, 0 for zero
  function automatic logic [5:0] bit_length(input logic [31:0] value);
    logic [5:0] length;
    length = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      if (value[i]) begin
        length = 6'(i + 1);
      end
    end
    return length;
  endfunction

  // Magnitude of a correlation
  function automatic logic [AccWidth-1:0] abs_corr(input logic signed [AccWidth-1:0] value);
    return value[AccWidth-1] ? AccWidth'(-value) : AccWidth'(value);
  endfunction

  // Value with the bit length of the magnitude. A negative value takes its complement, which
  // is one bit short only when the complement is a run of ones from bit 0, as for -4 (011).
  function automatic logic [AccWidth-1:0] abs_length(input logic signed [AccWidth-1:0] value);
    logic [AccWidth-1:0] inverted;
    inverted = ~value;
    if (!value[AccWidth-1]) begin
      return value;
    end else if (((inverted >> 1) & ~inverted) == '0) begin
      return {inverted[AccWidth-2:0], 1'b1};
    end
    return inverted;
  endfunction

  // Gain term (d x mantissa) >>> (shift + 4)
  function automatic logic signed [31:0] gain_term(input logic signed [ProductWidth-1:0] product,
                                                   input logic [3:0] shift);
    logic signed [ProductWidth-1:0] shifted;
    shifted = product >>> (shift + 5'd4);
    return 32'(shifted);
  endfunction

  // Saturate a wide sum to the integrator range. The range check looks at the bits above the
  // result only, so that no compare carry chain follows the add.
  function automatic logic signed [IntegWidth-1:0] sat_integ(
      input logic signed [IntegWidth+3:0] value);
    localparam logic signed [IntegWidth-1:0] Max = {1'b0, {(IntegWidth - 1) {1'b1}}};
    localparam logic signed [IntegWidth-1:0] Min = {1'b1, {(IntegWidth - 1) {1'b0}}};
    logic [4:0] top;
    top = value[IntegWidth+3:IntegWidth-1];
    if (!value[IntegWidth+3] && top != '0) begin
      return Max;
    end else if (value[IntegWidth+3] && top != '1) begin
      return Min;
    end
    return value[IntegWidth-1:0];
  endfunction

endpackage
