// Acquisition peak detector

module olt_peak
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         wake_i,
    input logic         clear_i,
    input olt_acq_cfg_t cfg_i,

    // Drain from the cells
    input olt_acq_types#(Cells)::drain_t drain_i,

    // Sequencer
    input  olt_acq_peak_cmd_e                     cmd_i,
    input  logic                                  multi_i,
    input  logic                                  run_i,
    output logic                                  ack_o,
    output logic              [HalfChipWidth-1:0] win_phase_o,
    output logic              [     BinWidth-1:0] win_bin_o,
    output logic signed       [    FreqWidth-1:0] win_freq_o,

    // Result
    output olt_acq_result_t result_o,

    // Hand-off
    input  logic             [  CountWidth-1:0] live_count_i,
    input  logic                                restart_i,
    output olt_handoff_req_t                    handoff_req_o,
    input  olt_handoff_rsp_t                    handoff_rsp_i,
    output logic                                ho_done_o,
    output logic                                ho_ok_o,
    output logic             [ChannelWidth-1:0] ho_channel_o,
    output logic                                ho_busy_o
);

  `include "olt_assert.svh"

  typedef olt_acq_types#(Cells)::tag_t tag_t;
  typedef olt_acq_types#(Cells)::drain_t drain_t;

  typedef enum logic [3:0] {
    PkIdle,
    PkMerge,
    PkRecip,
    PkFloor,
    PkGridAck,
    PkDetect,
    PkHandoff
  } pk_state_e;

  localparam int unsigned StreamWidth = $clog2(NumDrains);
  localparam int unsigned EntryWidth = $clog2(NumPeaks);
  localparam int unsigned MergeIndexWidth = StreamWidth + EntryWidth + 1;
  localparam int unsigned MergeEnd = NumDrains * NumPeaks + 2;
  localparam int unsigned TailWidth = 4;
  localparam logic [TailWidth-1:0] PeakTail = 4'd15;
  localparam int unsigned DrainLength = Cells / NumDrains;
  localparam int unsigned DrainIndexWidth = $clog2(DrainLength);

  logic [HalfChipWidth:0] two_l;
  logic [NumBinsWidth-1:0] num_bins_q;
  logic [ExclWidth-1:0] excl_q;
  logic [CountProductWidth-1:0] cell_count;
  logic unused_fields;

  // Peak clock. It runs while the engine wakes it (a search, a draining array or a register
  // write settling), while a command, a clear or a hand-off is under way, and for PeakTail cycles
  // after, which outlasts the candidate and noise-floor pipelines. It also runs for PeakTail
  // cycles after reset, so that the free-loading stages take their first values.
  pk_state_e state_q;
  logic ack_q;
  logic [TailWidth-1:0] tail_q;
  logic peak_busy;
  logic peak_en;
  logic peak_clk;

  assign peak_busy = wake_i || clear_i || (cmd_i != PeakNone) || (state_q != PkIdle) || ho_busy_o
      || ack_q || ho_done_o;
  assign peak_en = peak_busy || (tail_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= PeakTail;
    end else if (peak_busy) begin
      tail_q <= PeakTail;
    end else if (tail_q != '0) begin
      tail_q <= tail_q - 1'b1;
    end
  end

  olt_clk_gate u_peak_gate (
      .clk_i(clk_i),
      .en_i (peak_en),
      .clk_o(peak_clk)
  );

  // Register the configuration near its users
  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      two_l <= '0;
      num_bins_q <= '0;
      excl_q <= '0;
    end else begin
      two_l <= {1'b0, cfg_i.code_len, 1'b0};
      num_bins_q <= cfg_i.num_bins;
      excl_q <= cfg_i.excl;
    end
  end

  // Form the cell count from the registered copies, because the multiply does not fit behind
  // the configuration port
  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_count <= '0;
    end else begin
      cell_count <= CountProductWidth'(two_l) * CountProductWidth'(num_bins_q);
    end
  end

  // Candidates of a final drain
  drain_t drain_q;
  logic [NumDrains-1:0] cand_valid;
  olt_acq_peak_t [NumDrains-1:0] cand;
  logic discard_q;
  logic drain_live;

  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain_i;
    end
  end

  // Ignore drains from the soft reset to the next run start. The array finishes the drains
  // that are in flight when the reset comes, and these must not reach the lists or the result.
  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else if (clear_i) begin
      discard_q <= 1'b1;
    end else if (cmd_i == PeakRunStart) begin
      discard_q <= 1'b0;
    end
  end

  assign drain_live = drain_q.valid && !clear_i && !discard_q;

  for (genvar s = 0; s < NumDrains; s++) begin : g_cand
    assign cand[s].phase = {drain_q.tag.pass, StreamWidth'(s), drain_q.index};
    assign cand[s].bin = drain_q.tag.bin;
    assign cand[s].freq = drain_q.tag.freq;
    assign cand[s].mag = drain_q.value[s];
    assign cand[s].valid = 1'b1;
    assign cand_valid[s] = drain_live && drain_q.tag.final_period &&
        ({1'b0, cand[s].phase} < two_l);
  end

  // Per-stream lists and the merge list
  logic lists_clear;
  olt_acq_peak_t [NumDrains-1:0][NumPeaks-1:0] lane_list;
  olt_acq_peak_t [NumPeaks-1:0] merge_list;
  logic merge_valid;
  olt_acq_peak_t merge_cand;
  logic merge_valid_q;
  olt_acq_peak_t merge_cand_q;
  logic [NumDrains-1:0] lane_busy;
  logic merge_busy;

  for (genvar s = 0; s < NumDrains; s++) begin : g_lane
    olt_peak_lane u_lane (
        .clk_i  (peak_clk),
        .rst_ni (rst_ni),
        .clear_i(lists_clear),
        .two_l_i(two_l),
        .excl_i (excl_q),
        .valid_i(cand_valid[s] && !drain_q.tag.refine),
        .cand_i (cand[s]),
        .busy_o (lane_busy[s]),
        .list_o (lane_list[s])
    );
  end

  olt_peak_lane u_merge (
      .clk_i  (peak_clk),
      .rst_ni (rst_ni),
      .clear_i(lists_clear),
      .two_l_i(two_l),
      .excl_i (excl_q),
      .valid_i(merge_valid_q),
      .cand_i (merge_cand_q),
      .busy_o (merge_busy),
      .list_o (merge_list)
  );

  // Sum of the grid for the noise floor, one add per stage and the carry kept a cycle behind
  logic [NumDrains-1:0][NcohWidth-1:0] term_q;
  logic [1:0][NcohWidth:0] pair_sum_q;
  logic [NcohWidth+1:0] tree_q;
  logic [31:0] sum_lo_q;
  logic [SumWidth-33:0] sum_hi_q;
  logic carry_q;
  logic [32:0] sum_lo_next;

  assign sum_lo_next = {1'b0, sum_lo_q} + 33'(tree_q);

  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q <= '0;
      pair_sum_q <= '0;
      tree_q <= '0;
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      carry_q <= 1'b0;
    end else if (lists_clear) begin
      term_q <= '0;
      pair_sum_q <= '0;
      tree_q <= '0;
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      carry_q <= 1'b0;
    end else begin
      for (int s = 0; s < NumDrains; s++) begin
        term_q[s] <= (cand_valid[s] && !drain_q.tag.refine) ? cand[s].mag : '0;
      end
      for (int k = 0; k < 2; k++) begin
        pair_sum_q[k] <= (NcohWidth + 1)'(term_q[2*k]) + (NcohWidth + 1)'(term_q[2*k+1]);
      end
      tree_q   <= (NcohWidth + 2)'(pair_sum_q[0]) + (NcohWidth + 2)'(pair_sum_q[1]);
      sum_lo_q <= sum_lo_next[31:0];
      carry_q  <= sum_lo_next[32];
      sum_hi_q <= sum_hi_q + (SumWidth - 32)'(carry_q);
    end
  end

  // Strongest cell of each refinement replay
  olt_acq_peak_t [1:0] pair_q;
  olt_acq_peak_t best_q;
  olt_acq_peak_t track_q;
  logic [2:0] end_delay_q;
  tag_t tag_delay_q[3];
  logic refine_first_q;
  logic refine_end;

  function automatic olt_acq_peak_t stronger_of(input olt_acq_peak_t a, input olt_acq_peak_t b);
    if (!b.valid || (a.valid && a.mag >= b.mag)) begin
      return a;
    end
    return b;
  endfunction

  // Candidates of a refinement replay
  olt_acq_peak_t [NumDrains-1:0] refine_cand;

  always_comb begin
    for (int s = 0; s < NumDrains; s++) begin
      refine_cand[s] = cand[s];
      refine_cand[s].valid = cand_valid[s] && drain_q.tag.refine;
    end
  end

  assign refine_end = drain_live && drain_q.tag.final_period && drain_q.tag.refine &&
      (drain_q.index == DrainIndexWidth'(DrainLength - 1));

  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      best_q <= '0;
      end_delay_q <= '0;
      tag_delay_q <= '{default: '0};
    end else begin
      for (int k = 0; k < 2; k++) begin
        pair_q[k] <= stronger_of(refine_cand[2*k], refine_cand[2*k+1]);
      end
      best_q <= stronger_of(pair_q[0], pair_q[1]);
      end_delay_q <= {end_delay_q[1:0], refine_end};
      tag_delay_q[0] <= drain_q.tag;
      tag_delay_q[1] <= tag_delay_q[0];
      tag_delay_q[2] <= tag_delay_q[1];
    end
  end

  // Results
  olt_acq_result_t result_q;
  olt_acq_result_t saved_q;
  logic [CountWidth-1:0] last_count_q;
  logic [FracWidth-1:0] last_frac_q;

  // Keep the capture of the last grid drain
  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_count_q <= '0;
      last_frac_q <= '0;
    end else if (drain_live && drain_q.tag.final_period && !drain_q.tag.refine) begin
      last_count_q <= drain_q.tag.cap_count;
      last_frac_q <= drain_q.tag.cap_frac;
    end
  end

  // Arithmetic units
  logic div_start;
  logic div_done;
  logic [RecipShift:0] recip_quotient;
  logic [CountProductWidth-1:0] div_remainder;
  logic mul_start;
  logic mul_done;
  logic [SumWidth-1:0] mul_a;
  logic [31:0] mul_b;
  logic [SumWidth+31:0] mul_product;

  olt_acq_div #(
      .NWidth(RecipShift + 1),
      .DWidth(CountProductWidth)
  ) u_recip (
      .clk_i      (peak_clk),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i ({1'b1, {RecipShift{1'b0}}}),
      .divisor_i  (cell_count),
      .done_o     (div_done),
      .quotient_o (recip_quotient),
      .remainder_o(div_remainder)
  );

  olt_acq_mul #(
      .AWidth(SumWidth),
      .BWidth(32)
  ) u_mul (
      .clk_i    (peak_clk),
      .rst_ni   (rst_ni),
      .start_i  (mul_start),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .done_o   (mul_done),
      .product_o(mul_product)
  );

  // Hand-off unit
  logic ho_start;
  logic ho_begin;
  logic ho_done;
  logic ho_ok;
  logic [ChannelWidth-1:0] ho_channel;

  olt_peak_handoff u_handoff (
      .clk_i       (peak_clk),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .cfg_i       (cfg_i),
      .start_i     (ho_begin),
      .phase_i     (result_q.peak[0].phase),
      .freq_i      (result_q.peak[0].freq),
      .cap_count_i (result_q.cap_count),
      .cap_frac_i  (result_q.cap_frac),
      .live_count_i(live_count_i),
      .req_o       (handoff_req_o),
      .rsp_i       (handoff_rsp_i),
      .done_o      (ho_done),
      .ok_o        (ho_ok),
      .channel_o   (ho_channel),
      .busy_o      (ho_busy_o)
  );

  // Command sequencing
  logic [MergeIndexWidth-1:0] merge_index_q;
  logic [SumWidth-1:0] sum_total;
  logic [SumWidth+31:0] floor_shifted;
  logic [31:0] floor_value;
  logic [ThreshWidth+31:0] thresh_product;
  logic [NcohWidth+3:0] mag_scaled;

  assign sum_total = {sum_hi_q, sum_lo_q};
  assign merge_cand = lane_list[merge_index_q[EntryWidth+:StreamWidth]]
      [merge_index_q[EntryWidth-1:0]];
  assign merge_valid = (state_q == PkMerge) && !merge_index_q[MergeIndexWidth-1] &&
      !(|lane_busy) && !drain_q.valid && merge_cand.valid;

  // Register the merge candidate, because the 16-way select and the list compare do not fit
  // one cycle
  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else if (lists_clear) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= merge_valid;
    end
  end

  always_ff @(posedge peak_clk) begin
    merge_cand_q <= merge_cand;
  end
  assign floor_shifted = mul_product >> RecipShift;
  assign floor_value = (floor_shifted[SumWidth+31:32] != '0) ? '1 : floor_shifted[31:0];
  assign thresh_product = mul_product[ThreshWidth+31:0];
  assign mag_scaled = {result_q.peak[0].mag, 4'd0};

  assign lists_clear = clear_i || (cmd_i == PeakRunStart);
  assign div_start = (state_q == PkMerge) && (merge_index_q == MergeIndexWidth'(MergeEnd));
  assign mul_start = ((state_q == PkRecip) && div_done) || ((state_q == PkIdle) &&
      (cmd_i == PeakRefineEnd));
  assign mul_a = (state_q == PkRecip) ? sum_total : SumWidth'(cfg_i.thresh);
  assign mul_b = (state_q == PkRecip) ? recip_quotient[31:0] : result_q.floor_value;
  assign ho_start = (state_q == PkIdle) && (cmd_i == PeakHandoff) && cfg_i.ho_en && result_q.detect;

  // Skip the hand-off after a time base restart, because the capture count and the live count
  // may then belong to different runs of the time base
  assign ho_begin = ho_start && !restart_i;

  always_ff @(posedge peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PkIdle;
      merge_index_q <= '0;
      ack_q <= 1'b0;
      result_q <= '0;
      saved_q <= '0;
      track_q <= '0;
      refine_first_q <= 1'b0;
      ho_done_o <= 1'b0;
      ho_ok_o <= 1'b0;
      ho_channel_o <= '0;
    end else if (clear_i) begin
      state_q <= PkIdle;
      ack_q <= 1'b0;
      track_q <= '0;
      refine_first_q <= 1'b0;
      ho_done_o <= 1'b0;
    end else begin
      ack_q <= 1'b0;
      ho_done_o <= 1'b0;

      // Track the refinement replays, the lowest phase winning a tie
      if (best_q.valid && !discard_q && (!track_q.valid || best_q.mag > track_q.mag ||
          (best_q.mag == track_q.mag && best_q.phase < track_q.phase))) begin
        track_q <= best_q;
      end
      if (end_delay_q[2] && !discard_q) begin
        track_q <= '0;
        refine_first_q <= 1'b0;
        if (track_q.valid && ((multi_i && refine_first_q) || track_q.mag > result_q.peak[0].mag))
        begin
          result_q.peak[0].phase <= track_q.phase;
          result_q.peak[0].freq <= track_q.freq;
          result_q.peak[0].mag <= track_q.mag;
          result_q.peak[0].valid <= 1'b1;
          result_q.cap_count <= tag_delay_q[2].cap_count;
          result_q.cap_frac <= tag_delay_q[2].cap_frac;
        end
      end

      case (state_q)
        PkIdle: begin
          case (cmd_i)
            PeakRunStart: begin
              track_q <= '0;
              ack_q   <= 1'b1;
            end
            PeakGridEnd: begin
              merge_index_q <= '0;
              state_q <= PkMerge;
            end
            PeakRefineEnd: begin
              state_q <= PkDetect;
            end
            PeakRunEnd: begin
              result_q.run <= run_i;
              if (cfg_i.boc && !run_i) begin
                saved_q <= result_q;
                saved_q.run <= 1'b0;
              end else if (cfg_i.boc && (saved_q.peak[0].mag >= result_q.peak[0].mag)) begin
                result_q <= saved_q;
              end
              ack_q <= 1'b1;
            end
            PeakHandoff: begin
              if (ho_begin) begin
                state_q <= PkHandoff;
              end else begin
                ack_q <= 1'b1;
              end
            end
            default: ;
          endcase
        end

        // Merge the four stream lists once the last grid candidates are in them
        PkMerge: begin
          if (merge_index_q == MergeIndexWidth'(MergeEnd)) begin
            result_q.peak <= merge_list;
            result_q.cap_count <= last_count_q;
            result_q.cap_frac <= last_frac_q;
            state_q <= PkRecip;
          end else if (!(|lane_busy) && !drain_q.valid) begin
            merge_index_q <= merge_index_q + 1'b1;
          end
        end

        // Noise floor through the reciprocal
        PkRecip: begin
          if (div_done) begin
            state_q <= PkFloor;
          end
        end

        PkFloor: begin
          if (mul_done) begin
            result_q.floor_value <= floor_value;
            refine_first_q <= 1'b1;
            state_q <= PkGridAck;
          end
        end

        PkGridAck: begin
          ack_q   <= 1'b1;
          state_q <= PkIdle;
        end

        // Detection on the refined peak, never on an empty grid
        PkDetect: begin
          if (mul_done) begin
            result_q.detect <= (result_q.peak[0].mag != '0) &&
                ({{(ThreshWidth + 32 - NcohWidth - 4) {1'b0}}, mag_scaled} >= thresh_product);
            ack_q <= 1'b1;
            state_q <= PkIdle;
          end
        end

        PkHandoff: begin
          if (ho_done) begin
            ho_done_o <= 1'b1;
            ho_ok_o <= ho_ok;
            ho_channel_o <= ho_channel;
            ack_q <= 1'b1;
            state_q <= PkIdle;
          end
        end

        default: state_q <= PkIdle;
      endcase

      if (cmd_i == PeakRunStart) begin
        result_q <= '0;
      end
    end
  end

  assign ack_o = ack_q;
  assign win_phase_o = result_q.peak[0].phase;
  assign win_bin_o = result_q.peak[0].bin;
  assign win_freq_o = result_q.peak[0].freq;
  assign result_o = result_q;

  assign unused_fields = ^{track_q.bin, div_remainder};

`ifndef SYNTHESIS
  // Anything behind the peak gate that would change in this cycle
  logic peak_due;

  always_comb begin
    peak_due = clear_i || (cmd_i != PeakNone) || (state_q != PkIdle) || ack_q || ho_done_o
        || ho_busy_o || div_done || mul_done;
    peak_due = peak_due || (drain_i != drain_q) || drain_q.valid || (|lane_busy) || merge_busy
        || merge_valid_q || (merge_cand != merge_cand_q);
    peak_due = peak_due || (term_q != '0) || (pair_sum_q != '0) || (tree_q != '0) || carry_q;
    peak_due = peak_due || (end_delay_q != '0) || best_q.valid ||
        (best_q != stronger_of(pair_q[0], pair_q[1])) || (tag_delay_q[0] != drain_q.tag) ||
        (tag_delay_q[1] != tag_delay_q[0]) || (tag_delay_q[2] != tag_delay_q[1]);
    for (int k = 0; k < 2; k++) begin
      peak_due = peak_due || (pair_q[k] != stronger_of(refine_cand[2*k], refine_cand[2*k+1]));
    end
    peak_due = peak_due || (two_l != {1'b0, cfg_i.code_len, 1'b0})
        || (num_bins_q != cfg_i.num_bins) || (excl_q != cfg_i.excl)
        || (cell_count != CountProductWidth'(two_l) * CountProductWidth'(num_bins_q));
  end

  `OLT_ASSERT(peak_quiet_a, !peak_en |-> !peak_due, clk_i, rst_ni)
  `OLT_ASSERT(peak_held_a, !peak_en |=> $stable({state_q, result_q, saved_q, track_q, sum_lo_q}),
              clk_i, rst_ni)
`endif

  `OLT_ASSERT_NEVER(merge_unsettled_a,
                    (state_q == PkMerge) && (merge_index_q == MergeIndexWidth'(MergeEnd)) &&
                    merge_busy, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(cmd_while_busy_a, (cmd_i != PeakNone) && (state_q != PkIdle), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(recip_too_wide_a, div_done && (recip_quotient[RecipShift:32] != '0), clk_i,
                    rst_ni)

endmodule
