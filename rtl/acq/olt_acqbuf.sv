// Acquisition capture buffer

module olt_acqbuf
  import olt_pkg::*;
  import olt_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Frame
    input  olt_frame_t                  frame_i,
    input  logic       [ SlotWidth-1:0] slot_i,
    output logic       [CountWidth-1:0] live_count_o,

    // Configuration
    input logic                         band_i,
    input logic signed [ RateWidth-1:0] prewipe_rate_i,
    input logic        [ RateWidth-1:0] resample_rate_i,
    input logic        [ShiftWidth-1:0] shift_i,
    input logic        [ ChipWidth-1:0] code_len_i,

    // Capture control
    input  logic                      cap_req_i,
    input  logic [SnapIndexWidth-1:0] cap_len_i,
    input  logic                      step_req_i,
    output logic                      cap_done_o,
    output logic [    CountWidth-1:0] cap_count_o,
    output logic [     FracWidth-1:0] cap_frac_o,

    // Replay port
    input  logic                     rd_en_i,
    input  logic [SnapAddrWidth-1:0] rd_addr_i,
    output logic [             31:0] rd_data_o
);

  `include "olt_assert.svh"

  // Carrier table, twice cos and sin of (p + 0.5) x 45 degrees
  function automatic logic signed [2:0] table_cos(input logic [2:0] p);
    case (p)
      3'd0, 3'd7: return 3'sd2;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      default: return -3'sd2;
    endcase
  endfunction

  function automatic logic signed [2:0] table_sin(input logic [2:0] p);
    case (p)
      3'd1, 3'd2: return 3'sd2;
      3'd0, 3'd3: return 3'sd1;
      3'd4, 3'd7: return -3'sd1;
      default: return -3'sd2;
    endcase
  endfunction

  logic take;
  logic unused_epoch;

  assign take = frame_i.valid && (slot_i == '0);

  // Live sample count
  logic [CountWidth-1:0] live_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= '0;
    end else if (take) begin
      live_count_q <= frame_i.count;
    end
  end

  assign live_count_o = live_count_q;

  // Pre-wipe mixer
  logic [PhaseWidth-1:0] theta_q;
  logic signed [2:0] sample_i;
  logic signed [2:0] sample_q;
  logic signed [2:0] cos_value;
  logic signed [2:0] sin_value;
  logic s1_valid_q;
  logic signed [MixWidth-1:0] s1_yi_q;
  logic signed [MixWidth-1:0] s1_yq_q;
  logic [CountWidth-1:0] s1_count_q;

  assign sample_i  = frame_i.band[band_i].i;
  assign sample_q  = frame_i.band[band_i].q;
  assign cos_value = table_cos(theta_q[PhaseWidth-1-:3]);
  assign sin_value = table_sin(theta_q[PhaseWidth-1-:3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q <= '0;
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      theta_q <= '0;
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
      if (take) begin
        theta_q <= theta_q + prewipe_rate_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_yi_q <= MixWidth'(sample_i * cos_value) + MixWidth'(sample_q * sin_value);
      s1_yq_q <= MixWidth'(sample_q * cos_value) - MixWidth'(sample_i * sin_value);
      s1_count_q <= frame_i.count;
    end
  end

  // Resampler
  logic [FracWidth-1:0] phi_q;
  logic [HalfChipWidth-1:0] index_q;
  logic fresh_q;
  logic step_pending_q;
  logic signed [ResampleSumWidth-1:0] acc_i_q;
  logic signed [ResampleSumWidth-1:0] acc_q_q;
  logic [CountWidth-1:0] first_count_q;
  logic [FracWidth-1:0] first_frac_q;
  logic [FracWidth+1:0] advance;
  logic [1:0] carries;
  logic signed [ResampleSumWidth-1:0] sum_i;
  logic signed [ResampleSumWidth-1:0] sum_q;
  logic [HalfChipWidth:0] index_next;
  logic [HalfChipWidth:0] two_l;

  assign two_l = {1'b0, code_len_i, 1'b0};
  assign advance = {2'b00, phi_q} + {2'b00, resample_rate_i} +
      {2'b00, step_pending_q, {(FracWidth - 1) {1'b0}}};
  assign carries = advance[FracWidth+1:FracWidth];
  assign sum_i = (fresh_q ? '0 : acc_i_q) + ResampleSumWidth'(s1_yi_q);
  assign sum_q = (fresh_q ? '0 : acc_q_q) + ResampleSumWidth'(s1_yq_q);

  always_comb begin
    index_next = {1'b0, index_q} + (HalfChipWidth + 1)'(carries);
    if (index_next >= two_l) begin
      index_next = index_next - two_l;
    end
  end

  logic out_valid_q;
  logic [HalfChipWidth-1:0] out_index_q;
  logic signed [ResampleSumWidth-1:0] out_i_q;
  logic signed [ResampleSumWidth-1:0] out_q_q;
  logic [CountWidth-1:0] out_count_q;
  logic [FracWidth-1:0] out_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phi_q <= '0;
      index_q <= '0;
      fresh_q <= 1'b1;
      step_pending_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      phi_q <= '0;
      index_q <= '0;
      fresh_q <= 1'b1;
      step_pending_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      if (step_req_i) begin
        step_pending_q <= 1'b1;
      end
      if (s1_valid_q) begin
        phi_q <= advance[FracWidth-1:0];
        if (step_pending_q) begin
          step_pending_q <= 1'b0;
        end
        if (carries != '0) begin
          out_valid_q <= 1'b1;
          index_q <= index_next[HalfChipWidth-1:0];
          fresh_q <= 1'b1;
        end else begin
          fresh_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      acc_i_q <= sum_i;
      acc_q_q <= sum_q;
      if (fresh_q) begin
        first_count_q <= s1_count_q;
        first_frac_q  <= phi_q;
      end
      if (carries != '0) begin
        out_index_q <= index_q;
        out_i_q <= sum_i;
        out_q_q <= sum_q;
        out_count_q <= fresh_q ? s1_count_q : first_count_q;
        out_frac_q <= fresh_q ? phi_q : first_frac_q;
      end
    end
  end

  // Requantization to 4 bits
  function automatic logic signed [SampleWidth-1:0] requantize(
      input logic signed [ResampleSumWidth-1:0] value, input logic [ShiftWidth-1:0] shift);
    logic signed [ResampleSumWidth:0] rounded;
    logic signed [ResampleSumWidth:0] bias;
    bias = (shift == '0) ? '0 : $signed((ResampleSumWidth + 1)'(1) << (shift - ShiftWidth'(1)));
    rounded = $signed({value[ResampleSumWidth-1], value}) + bias;
    rounded = rounded >>> shift;
    if (rounded > 7) begin
      return 4'sd7;
    end
    if (rounded < -7) begin
      return -4'sd7;
    end
    return rounded[SampleWidth-1:0];
  endfunction

  logic signed [SampleWidth-1:0] new_i;
  logic signed [SampleWidth-1:0] new_q;

  assign new_i = requantize(out_i_q, shift_i);
  assign new_q = requantize(out_q_q, shift_i);

  // Capture into the snapshot
  logic armed_q;
  logic active_q;
  logic [SnapIndexWidth-1:0] cap_index_q;
  logic [23:0] word_q;
  logic cap_done_q;
  logic [CountWidth-1:0] cap_count_q;
  logic [FracWidth-1:0] cap_frac_q;
  logic starting;
  logic writing;
  logic [SnapIndexWidth-1:0] write_index;
  logic [31:0] write_word;
  logic write_en;

  assign starting = out_valid_q && armed_q && (out_index_q == '0);
  assign writing = out_valid_q && (active_q || starting);
  assign write_index = starting ? '0 : cap_index_q;

  always_comb begin
    write_word = {8'd0, word_q};
    case (write_index[1:0])
      2'd0: write_word[7:0] = {new_q, new_i};
      2'd1: write_word[15:8] = {new_q, new_i};
      2'd2: write_word[23:16] = {new_q, new_i};
      default: write_word[31:24] = {new_q, new_i};
    endcase
  end

  assign write_en = writing &&
      ((write_index[1:0] == 2'd3) || (write_index == cap_len_i - SnapIndexWidth'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      active_q <= 1'b0;
      cap_index_q <= '0;
      cap_done_q <= 1'b0;
      cap_count_q <= '0;
      cap_frac_q <= '0;
    end else if (clear_i) begin
      armed_q <= 1'b0;
      active_q <= 1'b0;
      cap_index_q <= '0;
      cap_done_q <= 1'b0;
    end else begin
      cap_done_q <= 1'b0;
      if (cap_req_i) begin
        armed_q <= 1'b1;
      end
      if (starting) begin
        armed_q <= 1'b0;
        active_q <= 1'b1;
        cap_count_q <= out_count_q;
        cap_frac_q <= out_frac_q;
      end
      if (writing) begin
        cap_index_q <= write_index + SnapIndexWidth'(1);
        if (write_index == cap_len_i - SnapIndexWidth'(1)) begin
          active_q   <= 1'b0;
          cap_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (writing) begin
      word_q <= (write_index[1:0] == 2'd3) ? '0 : write_word[23:0];
    end
  end

  assign cap_done_o  = cap_done_q;
  assign cap_count_o = cap_count_q;
  assign cap_frac_o  = cap_frac_q;

  // Snapshot banks
  logic [SnapAddrWidth-1:0] ram_addr;
  logic [SnapBankWidth-1:0] ram_bank;
  logic [SnapBankWidth-1:0] read_bank_q;
  logic [SnapBanks-1:0][31:0] bank_data;

  assign ram_addr = write_en ? write_index[SnapIndexWidth-1:2] : rd_addr_i;
  assign ram_bank = ram_addr[SnapAddrWidth-1:SnapRowWidth];

  for (genvar b = 0; b < SnapBanks; b++) begin : g_bank
    olt_ram_1p #(
        .Width(32),
        .Depth(SnapBankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   ((write_en || rd_en_i) && (ram_bank == SnapBankWidth'(b))),
        .we_i   (write_en),
        .addr_i (ram_addr[SnapRowWidth-1:0]),
        .wdata_i(write_word),
        .rdata_o(bank_data[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else if (rd_en_i) begin
      read_bank_q <= ram_bank;
    end
  end

  assign rd_data_o = bank_data[read_bank_q];

  assign unused_epoch = frame_i.epoch;

  `OLT_ASSERT_NEVER(write_read_clash_a, write_en && rd_en_i, clk_i, rst_ni)
  `OLT_ASSERT(read_in_range_a, !rd_en_i || (int'(rd_addr_i) < SnapWords), clk_i, rst_ni)
  `OLT_ASSERT(capture_in_range_a, !writing || (int'(write_index) < SnapSamples), clk_i, rst_ni)

endmodule
