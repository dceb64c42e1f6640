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
    input logic                         search_i,
    input logic                         band_i,
    input logic signed [ RateWidth-1:0] prewipe_rate_i,
    input logic        [ RateWidth-1:0] resample_rate_i,
    input logic        [ShiftWidth-1:0] shift_i,
    input logic        [ ChipWidth-1:0] code_len_i,

    // Capture control
    input  logic                      cmd_i,
    input  logic                      cap_req_i,
    input  logic                      cap_cancel_i,
    input  logic [SnapIndexWidth-1:0] cap_len_i,
    input  logic                      step_req_i,
    input  logic [ StepWaitWidth-1:0] step_gap_i,
    output logic                      cap_done_o,
    output logic [    CountWidth-1:0] cap_count_o,
    output logic [     FracWidth-1:0] cap_frac_o,
    output logic                      restart_o,

    // Replay port
    input  logic                     rd_en_i,
    input  logic [SnapAddrWidth-1:0] rd_addr_i,
    output logic [             31:0] rd_data_o
);

  `include "olt_assert.svh"

  logic take;
  logic unused_epoch;

  // Capture gate marks, carried with each output sample from its first frame
  logic frame_eligible;
  logic gate_event;
  logic first_eligible_q;
  logic out_eligible_q;
  logic quant_eligible_q;
  logic [GapCountWidth-1:0] out_last_q;
  logic [GapCountWidth-1:0] quant_last_q;

  // Register the configuration near its users
  logic signed [RateWidth-1:0] prewipe_rate_q;
  logic [ShiftWidth-1:0] shift_q;
  logic [HalfChipWidth:0] two_l_q;
  logic [SnapIndexWidth-1:0] cap_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prewipe_rate_q <= '0;
      shift_q <= '0;
      two_l_q <= '0;
      cap_last_q <= '0;
    end else begin
      prewipe_rate_q <= prewipe_rate_i;
      shift_q <= shift_i;
      two_l_q <= {1'b0, code_len_i, 1'b0};
      cap_last_q <= cap_len_i - SnapIndexWidth'(1);
    end
  end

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

  // Time base restart, seen as frame 0 after another frame of the same search. It is
  // registered with the live count, so the hand-off never pairs a count with a stale flag.
  logic frame_zero;
  logic search_frame_q;
  logic restart_q;

  assign frame_zero = (frame_i.count == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_frame_q <= 1'b0;
      restart_q <= 1'b0;
    end else if (cmd_i) begin
      search_frame_q <= 1'b0;
      restart_q <= 1'b0;
    end else if (take && search_i) begin
      search_frame_q <= 1'b1;
      if (frame_zero && search_frame_q) begin
        restart_q <= 1'b1;
      end
    end
  end

  assign restart_o = restart_q;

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
  assign cos_value = carrier_cos(theta_q[PhaseWidth-1-:3]);
  assign sin_value = carrier_sin(theta_q[PhaseWidth-1-:3]);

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
        theta_q <= theta_q + prewipe_rate_q;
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

  // Frame index of the gap, advanced by every frame that reaches the resampler
  logic [GapCountWidth-1:0] frame_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_index_q <= '0;
    end else if (s1_valid_q) begin
      frame_index_q <= frame_index_q + GapCountWidth'(1);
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
  logic [HalfChipWidth-1:0] index_next;
  logic [HalfChipWidth:0] index_one;
  logic [HalfChipWidth:0] index_two;

  // Fold the pending half-chip step into the rate a cycle ahead, so that the phase takes a
  // two-input add
  logic step_pending_d;
  logic [FracWidth:0] addend_q;
  logic step_take;
  logic step_wait_q;

  always_comb begin
    step_pending_d = step_pending_q;
    if (step_take) begin
      step_pending_d = 1'b1;
    end
    if (s1_valid_q && step_pending_q) begin
      step_pending_d = 1'b0;
    end
    if (clear_i) begin
      step_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q <= '0;
    end else begin
      addend_q <= {1'b0, resample_rate_i} + {1'b0, step_pending_d, {(FracWidth - 1) {1'b0}}};
    end
  end

  assign advance = {2'b00, phi_q} + {1'b0, addend_q};
  assign carries = advance[FracWidth+1:FracWidth];
  assign sum_i   = (fresh_q ? '0 : acc_i_q) + ResampleSumWidth'(s1_yi_q);
  assign sum_q   = (fresh_q ? '0 : acc_q_q) + ResampleSumWidth'(s1_yq_q);

  // Wrap both possible steps beside the phase add, then pick one by the carries
  always_comb begin
    index_one = {1'b0, index_q} + (HalfChipWidth + 1)'(1);
    if (index_one >= two_l_q) begin
      index_one = index_one - two_l_q;
    end
    index_two = {1'b0, index_q} + (HalfChipWidth + 1)'(2);
    if (index_two >= two_l_q) begin
      index_two = index_two - two_l_q;
    end
    index_next = carries[1] ? index_two[HalfChipWidth-1:0] : index_one[HalfChipWidth-1:0];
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
      step_pending_q <= step_pending_d;
      if (s1_valid_q) begin
        phi_q <= advance[FracWidth-1:0];
        if (carries != '0) begin
          out_valid_q <= 1'b1;
          index_q <= index_next;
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

      // Load every sample, because the requantizer reads these only after a carry
      out_index_q <= index_q;
      out_i_q <= sum_i;
      out_q_q <= sum_q;
      out_count_q <= fresh_q ? s1_count_q : first_count_q;
      out_frac_q <= fresh_q ? phi_q : first_frac_q;
      out_last_q <= frame_index_q;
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

  // Requantize in a stage of its own
  logic signed [SampleWidth-1:0] new_i;
  logic signed [SampleWidth-1:0] new_q;
  logic quant_valid_q;
  logic quant_first_q;
  logic [7:0] quant_sample_q;
  logic [CountWidth-1:0] quant_count_q;
  logic [FracWidth-1:0] quant_frac_q;

  assign new_i = requantize(out_i_q, shift_q);
  assign new_q = requantize(out_q_q, shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quant_valid_q <= 1'b0;
    end else if (clear_i) begin
      quant_valid_q <= 1'b0;
    end else begin
      quant_valid_q <= out_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      quant_first_q  <= (out_index_q == '0);
      quant_sample_q <= {new_q, new_i};
      quant_count_q  <= out_count_q;
      quant_frac_q   <= out_frac_q;
      quant_last_q   <= out_last_q;
    end
  end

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
  logic write_last;
  logic [SnapIndexWidth-1:0] write_index;
  logic [31:0] write_word;
  logic write_request;
  logic write_en_q;
  logic [31:0] write_word_q;

  assign starting = quant_valid_q && armed_q && quant_first_q && quant_eligible_q;
  assign writing = quant_valid_q && (active_q || starting);
  assign write_index = starting ? '0 : cap_index_q;
  assign write_last = (write_index == cap_last_q);
  assign write_request = writing && ((write_index[1:0] == 2'd3) || write_last);

  always_comb begin
    write_word = {8'd0, word_q};
    case (write_index[1:0])
      2'd0: write_word[7:0] = quant_sample_q;
      2'd1: write_word[15:8] = quant_sample_q;
      2'd2: write_word[23:16] = quant_sample_q;
      default: write_word[31:24] = quant_sample_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      active_q <= 1'b0;
      cap_index_q <= '0;
      cap_done_q <= 1'b0;
      cap_count_q <= '0;
      cap_frac_q <= '0;
      write_en_q <= 1'b0;
    end else if (clear_i) begin
      armed_q <= 1'b0;
      active_q <= 1'b0;
      cap_index_q <= '0;
      cap_done_q <= 1'b0;
      write_en_q <= 1'b0;
    end else begin
      cap_done_q <= 1'b0;
      write_en_q <= write_request;
      if (cap_req_i) begin
        armed_q <= 1'b1;
      end
      if (starting) begin
        armed_q <= 1'b0;
        active_q <= 1'b1;
        cap_count_q <= quant_count_q;
        cap_frac_q <= quant_frac_q;
      end
      if (writing) begin
        cap_index_q <= write_index + SnapIndexWidth'(1);
        if (write_last) begin
          active_q   <= 1'b0;
          cap_done_q <= 1'b1;
        end
      end
      if (cap_cancel_i) begin
        armed_q  <= 1'b0;
        active_q <= 1'b0;
      end
    end
  end

  // Hold the gate after a command, then after each capture until the gap has passed
  logic [CommandHoldWidth-1:0] hold_q;
  logic gap_on_q;
  logic [GapCountWidth-1:0] gap_end_q;
  logic gap_reached;
  logic [GapCountWidth-1:0] close_age;

  // The gap ends on the frame whose index equals the end, because the index steps by one frame
  assign gap_reached = (frame_index_q == gap_end_q);
  assign close_age = frame_index_q - quant_last_q;
  assign gate_event = cmd_i || step_take || cap_done_q;
  assign frame_eligible = (hold_q == '0) && !step_pending_q && !step_wait_q && !gate_event &&
      (!gap_on_q || gap_reached);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      gap_on_q <= 1'b0;
      gap_end_q <= '0;
    end else if (clear_i) begin
      hold_q   <= '0;
      gap_on_q <= 1'b0;
    end else begin
      if (cmd_i) begin
        hold_q <= CommandHoldWidth'(CommandHold);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      if (cmd_i || step_take) begin
        gap_on_q <= 1'b0;
      end else if (writing && write_last) begin
        gap_on_q  <= 1'b1;
        gap_end_q <= quant_last_q + GapCountWidth'(CaptureGap);
      end else if (s1_valid_q && gap_reached) begin
        gap_on_q <= 1'b0;
      end
    end
  end

  // Time the quarter-chip step of a BOC search from the first run's last capture. A capture of
  // the same run that is asked for later cancels the wait. The first run ends long before the
  // step frame at the front-end rate, and the step waits for it only at faster frame rates.
  logic step_ready_q;
  logic step_reached_q;
  logic [StepWaitWidth-1:0] step_left_q;
  logic step_due;
  logic step_load;

  assign step_due  = step_reached_q || (s1_valid_q && (step_left_q == StepWaitWidth'(1)));
  assign step_take = step_wait_q && (step_ready_q || step_req_i) && step_due;
  assign step_load = writing && write_last && (step_gap_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_wait_q <= 1'b0;
      step_ready_q <= 1'b0;
      step_reached_q <= 1'b0;
      step_left_q <= '0;
    end else if (clear_i || cmd_i) begin
      step_wait_q <= 1'b0;
      step_ready_q <= 1'b0;
      step_reached_q <= 1'b0;
    end else begin
      if (step_req_i) begin
        step_ready_q <= 1'b1;
      end

      // Count down to the frame before the step frame
      if (step_load) begin
        step_wait_q <= 1'b1;
        step_reached_q <= 1'b0;
        step_left_q <= step_gap_i - StepWaitWidth'(close_age) - StepWaitWidth'(s1_valid_q);
      end else if (cap_req_i && !step_req_i) begin
        step_wait_q <= 1'b0;
      end else if (step_take) begin
        step_wait_q <= 1'b0;
        step_ready_q <= 1'b0;
        step_reached_q <= 1'b0;
      end else if (step_wait_q && !step_reached_q && s1_valid_q) begin
        step_left_q <= step_left_q - StepWaitWidth'(1);
        if (step_left_q == StepWaitWidth'(1)) begin
          step_reached_q <= 1'b1;
        end
      end
    end
  end

  // Mark each output sample by its first frame. A gate event drops the marks of the samples
  // already open, because they started before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_eligible_q <= 1'b0;
      out_eligible_q   <= 1'b0;
      quant_eligible_q <= 1'b0;
    end else if (clear_i || gate_event) begin
      first_eligible_q <= 1'b0;
      out_eligible_q   <= 1'b0;
      quant_eligible_q <= 1'b0;
    end else begin
      if (s1_valid_q) begin
        if (fresh_q) begin
          first_eligible_q <= frame_eligible;
        end
        out_eligible_q <= fresh_q ? frame_eligible : first_eligible_q;
      end
      if (out_valid_q) begin
        quant_eligible_q <= out_eligible_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (writing) begin
      word_q <= (write_index[1:0] == 2'd3) ? '0 : write_word[23:0];
      write_word_q <= write_word;
    end
  end

  assign cap_done_o  = cap_done_q;
  assign cap_count_o = cap_count_q;
  assign cap_frac_o  = cap_frac_q;

  // Snapshot banks
  logic [SnapAddrWidth-1:0] ram_addr;
  logic [SnapBankWidth-1:0] ram_bank;
  logic [SnapBanks-1:0] ram_en_q;
  logic [SnapBanks-1:0][SnapRowWidth-1:0] ram_row_q;
  logic read_en_q;
  logic [SnapBanks-1:0] read_select_q;
  logic [SnapBanks-1:0][31:0] bank_data;
  logic [31:0] read_data;
  logic [31:0] read_data_q;

  // Snapshot clock. It runs in the first cycle after reset, while a bank is asked for or
  // accessed, and one cycle after, so that the registered read word has settled when it stops.
  logic snap_started_q;
  logic snap_tail_q;
  logic snap_en;
  logic snap_clk;

  assign snap_en = !snap_started_q || rd_en_i || write_request || read_en_q || (ram_en_q != '0)
      || snap_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_started_q <= 1'b0;
      snap_tail_q <= 1'b0;
    end else begin
      snap_started_q <= 1'b1;
      snap_tail_q <= read_en_q || (ram_en_q != '0);
    end
  end

  olt_clk_gate u_snap_gate (
      .clk_i(clk_i),
      .en_i (snap_en),
      .clk_o(snap_clk)
  );

  // Register the bank enables and a copy of the row per bank, because one driver cannot reach
  // the address pins of all 20 macros in the cycle. A word is written the cycle after it is built,
  // and the done pulse rises with that write, so the first replay read comes a cycle later.
  assign ram_addr = write_request ? write_index[SnapIndexWidth-1:2] : rd_addr_i;
  assign ram_bank = ram_addr[SnapAddrWidth-1:SnapRowWidth];

  always_ff @(posedge snap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q  <= '0;
      read_en_q <= 1'b0;
    end else begin
      read_en_q <= rd_en_i;
      for (int b = 0; b < SnapBanks; b++) begin
        ram_en_q[b] <= ((write_request && !clear_i) || rd_en_i) && (ram_bank == SnapBankWidth'(b));
      end
    end
  end

  always_ff @(posedge snap_clk) begin
    for (int b = 0; b < SnapBanks; b++) begin
      if ((write_request || rd_en_i) && (ram_bank == SnapBankWidth'(b))) begin
        ram_row_q[b] <= ram_addr[SnapRowWidth-1:0];
      end
    end
  end

  for (genvar b = 0; b < SnapBanks; b++) begin : g_bank
    olt_ram_1p #(
        .Width(32),
        .Depth(SnapBankDepth)
    ) u_ram (
        .clk_i  (snap_clk),
        .en_i   (ram_en_q[b]),
        .we_i   (write_en_q),
        .addr_i (ram_row_q[b]),
        .wdata_i(write_word_q),
        .rdata_o(bank_data[b])
    );
  end

  // Keep the read bank one-hot so that each select flop drives one bank's gates
  always_ff @(posedge snap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q <= '0;
    end else if (read_en_q) begin
      read_select_q <= ram_en_q;
    end
  end

  // Select the read bank by an AND-OR tree and register the word
  always_comb begin
    read_data = '0;
    for (int b = 0; b < SnapBanks; b++) begin
      read_data = read_data | (bank_data[b] & {32{read_select_q[b]}});
    end
  end

  always_ff @(posedge snap_clk) begin
    read_data_q <= read_data;
  end

  assign rd_data_o = read_data_q;

  assign unused_epoch = frame_i.epoch;

`ifndef SYNTHESIS
  // Nothing behind the snapshot gate may be due to change while it is closed
  logic snap_due;

  assign snap_due = rd_en_i || write_request || read_en_q || (ram_en_q != '0)
      || (read_data != read_data_q);

  `OLT_ASSERT(snap_quiet_a, !snap_en |-> !snap_due, clk_i, rst_ni)
  `OLT_ASSERT(snap_held_a, !snap_en |=> $stable({read_data_q, read_select_q, ram_row_q}), clk_i,
              rst_ni)

  // At one frame per 12 cycles or fewer, the first run must end before the step frame
  logic [3:0] frame_spacing_q;
  logic fast_frames_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_spacing_q <= '1;
      fast_frames_q   <= 1'b0;
    end else begin
      if (s1_valid_q) begin
        frame_spacing_q <= '0;
      end else if (frame_spacing_q != '1) begin
        frame_spacing_q <= frame_spacing_q + 4'd1;
      end
      if (cmd_i) begin
        fast_frames_q <= 1'b0;
      end else if (s1_valid_q && (frame_spacing_q < 4'd11)) begin
        fast_frames_q <= 1'b1;
      end
    end
  end

  `OLT_ASSERT_NEVER(step_late_a, step_take && step_reached_q && !fast_frames_q, clk_i, rst_ni)
`endif
  `OLT_ASSERT_NEVER(write_read_clash_a, write_en_q && read_en_q, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(bank_enable_multiple_a, !$onehot0(ram_en_q), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(read_select_multiple_a, !$onehot0(read_select_q), clk_i, rst_ni)
  `OLT_ASSERT(read_in_range_a, !rd_en_i || (int'(rd_addr_i) < SnapWords), clk_i, rst_ni)
  `OLT_ASSERT(capture_in_range_a, !writing || (int'(write_index) < SnapSamples), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(request_while_busy_a, cap_req_i && (armed_q || active_q || cap_done_q), clk_i,
                    rst_ni)
  `OLT_ASSERT_NEVER(start_while_active_a, starting && active_q, clk_i, rst_ni)
  `OLT_ASSERT(gap_close_recent_a,
              !(writing && write_last) || (close_age < GapCountWidth'(GapCloseLimit)), clk_i,
              rst_ni)
  `OLT_ASSERT_NEVER(step_without_capture_a, step_req_i && !step_wait_q, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(step_twice_a, step_take && step_pending_q, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(restart_outside_search_a, $rose(restart_q) && !$past(search_i), clk_i, rst_ni)

endmodule
