// Hand-off propagation and descriptor

module olt_peak_handoff
  import olt_pkg::*;
  import olt_acq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         clear_i,
    input olt_acq_cfg_t cfg_i,

    // Peak to hand over
    input logic                            start_i,
    input logic        [HalfChipWidth-1:0] phase_i,
    input logic signed [    FreqWidth-1:0] freq_i,
    input logic        [   CountWidth-1:0] cap_count_i,
    input logic        [    FracWidth-1:0] cap_frac_i,
    input logic        [   CountWidth-1:0] live_count_i,

    // Channel pool
    output olt_handoff_req_t                    req_o,
    input  olt_handoff_rsp_t                    rsp_i,
    output logic                                done_o,
    output logic                                ok_o,
    output logic             [ChannelWidth-1:0] channel_o,
    output logic                                busy_o
);

  `include "olt_assert.svh"

  typedef enum logic [3:0] {
    HoIdle,
    HoCount,
    HoRateProduct,
    HoRateSum,
    HoRate,
    HoRateHigh,
    HoMulStart,
    HoMultiply,
    HoAddLow,
    HoAddMiddle,
    HoAddHigh,
    HoModStart,
    HoModulo,
    HoTarget,
    HoLfsr,
    HoRequest
  } ho_state_e;

  ho_state_e state_q;
  logic [HalfChipWidth:0] two_l;
  logic [HalfChipWidth-1:0] phase_q;
  logic signed [FreqWidth-1:0] freq_q;
  logic [FracWidth-1:0] cap_frac_q;
  logic [31:0] cap_low_q;
  logic [CountWidth-1:0] start_count_q;
  logic carry_q;
  logic [RateWidth-1:0] code_product_q;
  logic [RateWidth-1:0] carr_product_q;
  logic signed [FreqWidth+16:0] code_low_q;
  logic signed [16:0] code_high_q;
  logic signed [FreqWidth+16:0] carr_low_q;
  logic signed [16:0] carr_high_q;
  logic [HalfChipWidth:0] back_phase_q;
  logic [31:0] elapsed_q;
  logic low_carry_q;
  logic [31:0] high_q;
  logic [RateWidth-1:0] code_rate_q;
  logic [RateWidth-1:0] carr_rate_q;
  logic code_rate_carry_q;
  logic carr_rate_carry_q;
  logic [31:0] frac_q;
  logic [31:0] chip_high_q;
  logic [ChipWidth-1:0] chip_q;
  logic [ChipWidth-1:0] target_q;
  logic [ChipWidth-1:0] step_q;
  logic [LfsrWidth-1:0] state1_q;
  logic [LfsrWidth-1:0] state2_q;
  logic req_valid_q;
  logic done_q;
  logic ok_q;
  logic [ChannelWidth-1:0] channel_q;

  logic unused_fields;

  // Register the rate configuration and the code length near their users
  logic [ChipWidth-1:0] code_len_q;
  logic [RateWidth-1:0] code_rate_cfg_q;
  logic [RateWidth-1:0] carr_rate_cfg_q;
  logic signed [RateWidth-1:0] code_step_cfg_q;
  logic signed [RateWidth-1:0] carr_step_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      two_l <= '0;
      code_len_q <= '0;
      code_rate_cfg_q <= '0;
      carr_rate_cfg_q <= '0;
      code_step_cfg_q <= '0;
      carr_step_cfg_q <= '0;
    end else begin
      two_l <= {1'b0, cfg_i.code_len, 1'b0};
      code_len_q <= cfg_i.code_len;
      code_rate_cfg_q <= cfg_i.ho_code_rate;
      carr_rate_cfg_q <= cfg_i.ho_carr_rate;
      code_step_cfg_q <= cfg_i.ho_code_step;
      carr_step_cfg_q <= cfg_i.ho_carr_step;
    end
  end

  // Code phase at the capture, ((2L - p) mod 2L) half-chips plus F0 / 2
  logic [31:0] base_low;
  logic [31:0] base_high;

  assign base_low  = {back_phase_q[0], cap_frac_q[31:1]};
  assign base_high = 32'(back_phase_q[HalfChipWidth:1]);

  // Samples from the capture to the start, times the code rate
  logic mul_start;
  logic mul_done;
  logic [63:0] mul_product;
  logic [16:0] sum_low;
  logic [16:0] sum_middle;

  assign mul_start = (state_q == HoMulStart);
  assign sum_low = {1'b0, mul_product[15:0]} + {1'b0, base_low[15:0]};
  assign sum_middle = {1'b0, mul_product[31:16]} + {1'b0, base_low[31:16]} + 17'(low_carry_q);

  olt_acq_mul #(
      .AWidth(32),
      .BWidth(32)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (mul_start),
      .a_i      (elapsed_q),
      .b_i      (code_rate_q),
      .done_o   (mul_done),
      .product_o(mul_product)
  );

  // Chip modulo the code length
  logic div_start;
  logic div_done;
  logic [31:0] div_quotient;
  logic [ChipWidth-1:0] div_remainder;

  assign div_start = (state_q == HoModStart);

  olt_acq_div #(
      .NWidth(32),
      .DWidth(ChipWidth)
  ) u_mod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (chip_high_q),
      .divisor_i  (code_len_q),
      .done_o     (div_done),
      .quotient_o (div_quotient),
      .remainder_o(div_remainder)
  );

  logic [ChipWidth-1:0] step_next;
  assign step_next = (step_q == code_len_q - ChipWidth'(1)) ? '0 : step_q + ChipWidth'(1);

  // Intermediate values, without reset because the state machine loads each before its use
  logic elapsed_borrow_q;

  always_ff @(posedge clk_i) begin
    case (state_q)
      HoIdle: begin
        if (start_i && !clear_i) begin
          phase_q <= phase_i;
          freq_q <= freq_i;
          cap_frac_q <= cap_frac_i;
          cap_low_q <= cap_count_i[31:0];
        end
      end

      // Samples from the capture to the start, in 16-bit halves
      HoCount: begin
        {elapsed_borrow_q, elapsed_q[15:0]} <= {1'b0, start_count_q[15:0]} -
            {1'b0, cap_low_q[15:0]};
        back_phase_q <= (phase_q == '0) ? '0 : two_l - (HalfChipWidth + 1)'(phase_q);
      end

      // Rates of the winning frequency, with each step split into halves
      HoRateProduct: begin
        elapsed_q[31:16] <= start_count_q[31:16] - cap_low_q[31:16] - 16'(elapsed_borrow_q);
        code_low_q <= freq_q * $signed({1'b0, code_step_cfg_q[15:0]});
        code_high_q <= freq_q * $signed(code_step_cfg_q[31:16]);
        carr_low_q <= freq_q * $signed({1'b0, carr_step_cfg_q[15:0]});
        carr_high_q <= freq_q * $signed(carr_step_cfg_q[31:16]);
      end

      // Keep product bits 32 to 1, which are all the rates use
      HoRateSum: begin
        code_product_q[14:0] <= code_low_q[15:1];
        code_product_q[RateWidth-1:15] <= code_high_q + 17'($signed(code_low_q[FreqWidth+16:16]));
        carr_product_q[14:0] <= carr_low_q[15:1];
        carr_product_q[RateWidth-1:15] <= carr_high_q + 17'($signed(carr_low_q[FreqWidth+16:16]));
      end

      HoAddLow: begin
        low_carry_q <= sum_low[16];
        high_q <= mul_product[63:32] + base_high;
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HoIdle;
      start_count_q <= '0;
      carry_q <= 1'b0;
      code_rate_q <= '0;
      carr_rate_q <= '0;
      code_rate_carry_q <= 1'b0;
      carr_rate_carry_q <= 1'b0;
      frac_q <= '0;
      chip_high_q <= '0;
      chip_q <= '0;
      target_q <= '0;
      step_q <= '0;
      state1_q <= '0;
      state2_q <= '0;
      req_valid_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
      channel_q <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        HoIdle: begin
          if (start_i && !clear_i) begin
            {carry_q, start_count_q[31:0]} <= {1'b0, live_count_i[31:0]} + 33'(HandoffLead);
            start_count_q[CountWidth-1:32] <= live_count_i[CountWidth-1:32];
            state_q <= HoCount;
          end
        end

        // Start sample, upper half
        HoCount: begin
          start_count_q[CountWidth-1:32] <= start_count_q[CountWidth-1:32] + 32'(carry_q);
          state_q <= HoRateProduct;
        end

        HoRateProduct: begin
          state_q <= HoRateSum;
        end

        HoRateSum: begin
          state_q <= HoRate;
        end

        // Base rate plus the Doppler term, in 16-bit halves
        HoRate: begin
          {code_rate_carry_q, code_rate_q[15:0]} <= {1'b0, code_rate_cfg_q[15:0]} +
              {1'b0, code_product_q[15:0]};
          {carr_rate_carry_q, carr_rate_q[15:0]} <= {1'b0, carr_rate_cfg_q[15:0]} +
              {1'b0, carr_product_q[15:0]};
          state_q <= HoRateHigh;
        end

        HoRateHigh: begin
          code_rate_q[RateWidth-1:16] <= code_rate_cfg_q[RateWidth-1:16] +
              code_product_q[RateWidth-1:16] + (RateWidth - 16)'(code_rate_carry_q);
          carr_rate_q[RateWidth-1:16] <= carr_rate_cfg_q[RateWidth-1:16] +
              carr_product_q[RateWidth-1:16] + (RateWidth - 16)'(carr_rate_carry_q);
          state_q <= HoMulStart;
        end

        HoMulStart: begin
          state_q <= HoMultiply;
        end

        HoMultiply: begin
          if (mul_done) begin
            state_q <= HoAddLow;
          end
        end

        // Fraction and chip of the start, one 16 or 32-bit add per cycle
        HoAddLow: begin
          frac_q[15:0] <= sum_low[15:0];
          state_q <= HoAddMiddle;
        end

        HoAddMiddle: begin
          frac_q[31:16] <= sum_middle[15:0];
          carry_q <= sum_middle[16];
          state_q <= HoAddHigh;
        end

        HoAddHigh: begin
          chip_high_q <= high_q + 32'(carry_q);
          state_q <= HoModStart;
        end

        HoModStart: begin
          state_q <= HoModulo;
        end

        HoModulo: begin
          if (div_done) begin
            chip_q  <= div_remainder;
            state_q <= HoTarget;
          end
        end

        // LFSR states 21 chips before the start chip
        HoTarget: begin
          target_q <= (chip_q >= ChipWidth'(CodeLead)) ? chip_q - ChipWidth'(CodeLead) :
              chip_q + code_len_q - ChipWidth'(CodeLead);
          step_q <= '0;
          state1_q <= lfsr_init(cfg_i.lfsr[0].init, cfg_i.lfsr[0].stages);
          state2_q <= lfsr_init(cfg_i.lfsr[1].init, cfg_i.lfsr[1].stages);
          state_q <= HoLfsr;
        end

        HoLfsr: begin
          if (step_q == target_q) begin
            req_valid_q <= 1'b1;
            state_q <= HoRequest;
          end else begin
            step_q   <= step_next;
            state1_q <= lfsr_advance(state1_q, cfg_i.lfsr[0], step_next);
            state2_q <= lfsr_advance(state2_q, cfg_i.lfsr[1], step_next);
          end
        end

        // Hold the request until the pool answers
        HoRequest: begin
          if (rsp_i.done) begin
            req_valid_q <= 1'b0;
            done_q <= 1'b1;
            ok_q <= rsp_i.ok;
            channel_q <= rsp_i.channel;
            state_q <= HoIdle;
          end
        end

        default: state_q <= HoIdle;
      endcase

      // A soft reset abandons the computation but not a request on the port
      if (clear_i && (state_q != HoRequest)) begin
        state_q <= HoIdle;
        req_valid_q <= 1'b0;
      end
    end
  end

  // Descriptor
  olt_desc_t desc;

  always_comb begin
    desc = '0;
    desc.start.band = cfg_i.band;
    desc.start.code_src = cfg_i.code_src;
    desc.start.boc = cfg_i.boc;
    desc.start.disc = cfg_i.ho_disc;
    desc.start.start_at_count = 1'b1;
    desc.start.mem_slot = cfg_i.mem_slot;
    desc.start.sec_slot = cfg_i.ho_sec_slot;
    desc.start.code_len = cfg_i.code_len;
    desc.start.sec_len = cfg_i.ho_sec_len;
    desc.start.lfsr = cfg_i.lfsr;
    desc.start.lfsr[0].state = state1_q;
    desc.start.lfsr[1].state = state2_q;
    desc.start.start_chip = chip_q;
    desc.start.start_frac = frac_q;
    desc.start.start_count = start_count_q;
    desc.update.carr_rate = carr_rate_q;
    desc.update.code_rate = code_rate_q;
    desc.update.load_carr = 1'b1;
    desc.update.load_code = 1'b1;
    desc.update.int_len = cfg_i.ho_int_len;
    desc.update.spacing = cfg_i.ho_spacing;
    desc.update.carr_mode = cfg_i.ho_carr_mode;
    desc.update.code_mode = cfg_i.ho_code_mode;
    desc.update.loop_cfg = cfg_i.ho_loop_cfg;
  end

  assign req_o.valid = req_valid_q;
  assign req_o.desc = desc;
  assign done_o = done_q;
  assign ok_o = ok_q;
  assign channel_o = channel_q;
  assign busy_o = (state_q != HoIdle);

  assign unused_fields = ^{cfg_i, code_low_q[0], carr_low_q[0], cap_count_i[CountWidth-1:32],
      cap_frac_q[0], div_quotient};

  `OLT_ASSERT_STABLE_VALID(request_stable_a, req_o.valid, rsp_i.done, req_o.desc, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(response_unexpected_a, rsp_i.done && !req_valid_q, clk_i, rst_ni)

endmodule
