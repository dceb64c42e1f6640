// Code NCO, generator, chip history and taps

module olt_code
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Stage 1
    input logic                           s1_valid_i,
    input logic         [  SlotWidth-1:0] s1_slot_i,
    input logic                           s1_run_i,
    input logic                           s1_act_i,
    input logic                           s1_start_i,
    input logic                           s1_rewind_i,
    input logic         [  RateWidth-1:0] s1_rate_i,
    // Records arrive whole, and only the generator fields are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input olt_ctx_dyn_t                   s1_dyn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [OffsetWidth-1:0] s1_offset_i,

    // Stage 2
    input logic s2_fill_i,
    input logic s2_boc_i,

    // Stage 3 generator configuration from its context bank
    /* verilator lint_off UNUSEDSIGNAL */
    input olt_ctx_sig_t s3_sig_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 3 and 4
    output logic [NumTaps-1:0] s3_replica_o,
    output logic               s4_epoch_o,

    // Stage 6 write-back
    output logic      [    ChipWidth-1:0]                s6_chip_o,
    output logic      [    FracWidth-1:0]                s6_frac_o,
    output logic      [SecIndexWidth-1:0]                s6_sec_o,
    output logic      [    ChipWidth-1:0]                s6_gen_chip_o,
    output logic      [SecIndexWidth-1:0]                s6_gen_sec_o,
    output logic      [  RewindWidth-1:0]                s6_gen_back_o,
    output logic      [              1:0][LfsrWidth-1:0] s6_lfsr_o,
    output logic      [HistoryLength-1:0]                s6_history_o,
    output olt_need_t                                    s6_need_o,

    // Tap offset for the next pass
    input  logic [   RateWidth-1:0] s6_rate_i,
    input  logic [SpacingWidth-1:0] s6_spacing_i,
    output logic [ OffsetWidth-1:0] s9_offset_o,

    // Code SRAM port
    output olt_code_req_t code_req_o,
    input  logic          code_ready_i,
    input  olt_code_rsp_t code_rsp_i,

    // A word request is queued or its response is outstanding
    output logic fetch_busy_o
);

  `include "olt_assert.svh"

  localparam int unsigned WordIndexWidth = ChipWidth - 5;
  localparam int unsigned SecWordWidth = SecIndexWidth - 5;
  localparam int unsigned BufferDepth = 2 * NumSlots;
  localparam int unsigned BufferAddrWidth = $clog2(BufferDepth);
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam logic [CodeAddrWidth-1:0] SecondaryWordBase = CodeAddrWidth'(SecondaryBase);

  typedef logic signed [TapWidth-1:0] tap_t;

  // Context fields the generator stages use
  typedef struct packed {
    logic [ChipWidth-1:0] chip;
    logic [SecIndexWidth-1:0] sec;
    logic [ChipWidth-1:0] gen_chip;
    logic [SecIndexWidth-1:0] gen_sec;
    logic [RewindWidth-1:0] gen_back;
    logic [1:0][LfsrWidth-1:0] lfsr;
    logic [HistoryLength-1:0] history;
    olt_need_t need;
  } gen_state_t;

  // LFSR stage mask, step and output
  function automatic logic [LfsrWidth-1:0] lfsr_mask(logic [StagesWidth-1:0] stages);
    if (stages >= StagesWidth'(LfsrWidth)) begin
      return '1;
    end
    return (LfsrWidth'(1) << stages) - LfsrWidth'(1);
  endfunction

  // Taps, INIT and the state fields can carry bits above the stage count, so
  // both feedback operands are masked before the parity
  function automatic logic [LfsrWidth-1:0] lfsr_step(
      logic [LfsrWidth-1:0] state, logic [LfsrWidth-1:0] taps, logic [StagesWidth-1:0] stages);
    logic feedback;
    logic [LfsrWidth-1:0] mask;
    mask = lfsr_mask(stages);
    state = state & mask;
    taps = taps & mask;
    feedback = ^(state & taps);
    return {state[LfsrWidth-2:0], feedback} & mask;
  endfunction

  function automatic logic lfsr_out(logic [LfsrWidth-1:0] state, logic [StagesWidth-1:0] stages);
    if (stages == '0 || stages > StagesWidth'(LfsrWidth)) begin
      return 1'b0;
    end
    return state[stages-StagesWidth'(1)];
  endfunction

  // Per-channel buffer bookkeeping
  logic [NumSlots-1:0][1:0] pointer_q;
  logic [NumSlots-1:0][1:0][1:0] word_valid_q;
  logic [NumSlots-1:0] inflight_q;
  logic [NumSlots-1:0] stale_q;
  olt_word_kind_e [NumSlots-1:0] inflight_kind_q;
  logic [NumSlots-1:0] inflight_entry_q;

  // Stage 1: tap code phases
  tap_t offset;
  tap_t frac_ext;
  logic [NumTaps-1:0][TapIntWidth:0] tap_pos;

  assign offset   = TapWidth'(s1_offset_i);
  assign frac_ext = TapWidth'(s1_dyn_i.frac);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the whole chips and the subcarrier bit of a tap leave this stage
  always_comb begin
    tap_t tap_sum;
    for (int unsigned t = 0; t < NumTaps; t++) begin
      unique case (t)
        TapVeryEarly: tap_sum = frac_ext + (offset <<< 1);
        TapEarly: tap_sum = frac_ext + offset;
        TapLate: tap_sum = frac_ext - offset;
        TapVeryLate: tap_sum = frac_ext - (offset <<< 1);
        default: tap_sum = frac_ext;
      endcase
      tap_pos[t] = tap_sum[TapWidth-1:FracWidth-1];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  logic s2_valid_q;
  logic s2_act_q;
  logic s2_run_q;
  logic s2_rewind_q;
  logic s2_rewind_last_q;
  logic [SlotWidth-1:0] s2_slot_q;
  logic [NumTaps-1:0][TapIntWidth:0] s2_tap_pos_q;
  logic [RateWidth-1:0] s2_rate_q;
  logic [FracWidth-1:0] s2_frac_q;
  gen_state_t s2_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_act_q <= 1'b0;
      s2_run_q <= 1'b0;
      s2_rewind_q <= 1'b0;
      s2_rewind_last_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_i && !kill_i;
      s2_act_q <= s1_valid_i && s1_act_i && !kill_i;
      s2_run_q <= s1_valid_i && s1_run_i && !kill_i;
      s2_rewind_q <= s1_valid_i && s1_rewind_i && !kill_i;
      s2_rewind_last_q <= s1_valid_i && s1_rewind_i && !kill_i &&
          s1_dyn_i.rewind == RewindWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_slot_q <= s1_slot_i;
    s2_tap_pos_q <= tap_pos;
    s2_rate_q <= s1_rate_i;
    s2_frac_q <= s1_dyn_i.frac;
    s2_gen_q <= '{
        chip: s1_dyn_i.chip,
        sec: s1_dyn_i.sec,
        gen_chip: s1_dyn_i.gen_chip,
        gen_sec: s1_dyn_i.gen_sec,
        gen_back: s1_dyn_i.gen_back,
        lfsr: s1_dyn_i.lfsr,
        history: s1_dyn_i.history,
        need: s1_dyn_i.need
    };
  end

  // Stage 2: replica bits from the history
  logic [NumTaps-1:0] replica;

  always_comb begin
    logic signed [TapIntWidth:0] index;
    logic chip_bit;
    for (int unsigned t = 0; t < NumTaps; t++) begin
      index = (TapIntWidth + 1)'($signed(s2_tap_pos_q[t][TapIntWidth:1])) +
          (TapIntWidth + 1)'(CodeLead);
      chip_bit = 1'b0;
      if (index >= 0 && index < (TapIntWidth + 1)'(HistoryLength)) begin
        chip_bit = s2_gen_q.history[index[$clog2(HistoryLength)-1:0]];
      end
      replica[t] = chip_bit ^ (s2_boc_i && s2_tap_pos_q[t][0]);
    end
  end

  // Stage 2: code NCO advance
  logic [FracWidth:0] frac_sum;

  assign frac_sum = {1'b0, s2_frac_q} + {1'b0, s2_rate_q};

  // Stage 2: read the current code words
  logic [BufferAddrWidth-1:0] primary_raddr;
  logic [BufferAddrWidth-1:0] secondary_raddr;
  logic [31:0] primary_word;
  logic [31:0] secondary_word;

  assign primary_raddr   = BufferAddrWidth'({s2_slot_q, pointer_q[s2_slot_q][WordPrimary]});
  assign secondary_raddr = BufferAddrWidth'({s2_slot_q, pointer_q[s2_slot_q][WordSecondary]});

  logic s3_run_q;
  logic s3_step_q;
  logic s3_fill_q;
  logic s3_rewind_q;
  logic s3_rewind_last_q;
  logic [SlotWidth-1:0] s3_slot_q;
  logic [FracWidth-1:0] s3_frac_q;
  gen_state_t s3_gen_q;
  logic [1:0] s3_word_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_run_q <= 1'b0;
      s3_step_q <= 1'b0;
      s3_fill_q <= 1'b0;
      s3_rewind_q <= 1'b0;
      s3_rewind_last_q <= 1'b0;
      s3_replica_o <= '0;
    end else begin
      s3_run_q <= s2_run_q && !kill_i;
      s3_step_q <= s2_act_q && frac_sum[FracWidth] && !kill_i;
      s3_fill_q <= s2_run_q && s2_fill_i && !kill_i;
      s3_rewind_q <= s2_rewind_q && !kill_i;
      s3_rewind_last_q <= s2_rewind_last_q && !kill_i;
      s3_replica_o <= replica;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slot_q <= s2_slot_q;
    s3_frac_q <= s2_act_q ? frac_sum[FracWidth-1:0] : s2_frac_q;
    s3_gen_q <= s2_gen_q;
    s3_word_valid_q <= {
      word_valid_q[s2_slot_q][WordSecondary][pointer_q[s2_slot_q][WordSecondary]],
      word_valid_q[s2_slot_q][WordPrimary][pointer_q[s2_slot_q][WordPrimary]]
    };
  end

  // Stage 3: prompt chip, epoch and secondary index
  logic [ChipWidth-1:0] chip_inc;
  logic epoch;
  logic [ChipWidth-1:0] chip_next;
  logic [SecIndexWidth-1:0] sec_next;

  // Step a secondary index: it wraps on reaching the length and at 1,024, so it
  // keeps counting without a secondary code
  function automatic logic [SecIndexWidth-1:0] sec_step(logic [SecIndexWidth-1:0] index,
                                                        logic [SecLenWidth-1:0] length);
    if (SecLenWidth'(index) + SecLenWidth'(1) == length) begin
      return '0;
    end
    return index + SecIndexWidth'(1);
  endfunction

  assign chip_inc  = s3_gen_q.chip + ChipWidth'(1);
  assign epoch     = s3_step_q && chip_inc >= s3_sig_i.code_len;
  assign chip_next = s3_step_q ? (epoch ? '0 : chip_inc) : s3_gen_q.chip;
  assign sec_next  = epoch ? sec_step(s3_gen_q.sec, s3_sig_i.sec_len) : s3_gen_q.sec;

  // Stage 3: generator fill or step, and the rewind before the fill
  logic gen_op;
  logic gen_bit;
  logic [ChipWidth-1:0] gen_inc;
  logic [ChipWidth-1:0] gen_chip_next;
  logic gen_wrap;
  logic [SecIndexWidth-1:0] gen_sec_next;
  logic [RewindWidth-1:0] gen_back_next;
  logic [1:0][LfsrWidth-1:0] lfsr_next;
  logic [HistoryLength-1:0] history_next;
  logic primary_multi;
  logic secondary_multi;
  logic enter_primary;
  logic enter_secondary;

  assign gen_op = s3_step_q || s3_fill_q;
  assign primary_multi = s3_sig_i.code_src == CodeMemory && s3_sig_i.code_len > ChipWidth'(32);
  // An index at or above SEC_LEN runs on to 1,023, so it crosses words even
  // with a secondary code of one word
  assign secondary_multi = s3_sig_i.sec_len > SecLenWidth'(32) ||
      (s3_sig_i.sec_len != '0 && (SecLenWidth'(s3_gen_q.gen_sec) >= s3_sig_i.sec_len ||
                                  SecLenWidth'(gen_sec_next) >= s3_sig_i.sec_len));

  always_comb begin
    logic primary_bit;
    logic secondary_bit;
    if (s3_sig_i.code_src == CodeMemory) begin
      primary_bit = primary_word[s3_gen_q.gen_chip[4:0]];
    end else begin
      primary_bit = lfsr_out(s3_gen_q.lfsr[0], s3_sig_i.lfsr[0].stages) ^
          lfsr_out(s3_gen_q.lfsr[1], s3_sig_i.lfsr[1].stages);
    end
    secondary_bit = s3_sig_i.sec_len != '0 && secondary_word[s3_gen_q.gen_sec[4:0]];
    gen_bit = primary_bit ^ secondary_bit;
  end

  always_comb begin
    gen_inc = s3_gen_q.gen_chip + ChipWidth'(1);
    gen_chip_next = s3_gen_q.gen_chip;
    gen_sec_next = s3_gen_q.gen_sec;
    gen_back_next = s3_gen_q.gen_back;
    gen_wrap = 1'b0;
    lfsr_next = s3_gen_q.lfsr;
    history_next = s3_gen_q.history;
    enter_primary = 1'b0;
    if (gen_op) begin
      gen_wrap = gen_inc >= s3_sig_i.code_len;
      gen_chip_next = gen_wrap ? '0 : gen_inc;
      history_next = {gen_bit, s3_gen_q.history[HistoryLength-1:1]};
      for (int unsigned i = 0; i < 2; i++) begin
        if (gen_wrap || (s3_sig_i.lfsr[i].reset_chip != '0 &&
                         gen_chip_next == s3_sig_i.lfsr[i].reset_chip)) begin
          lfsr_next[i] = s3_sig_i.lfsr[i].init & lfsr_mask(s3_sig_i.lfsr[i].stages);
        end else begin
          lfsr_next[i] =
              lfsr_step(s3_gen_q.lfsr[i], s3_sig_i.lfsr[i].taps, s3_sig_i.lfsr[i].stages);
        end
      end
      // A fill that returns to the start period counts back up from START_SEC, because an
      // index at or above SEC_LEN and index 0 both rewind to SEC_LEN - 1
      if (gen_wrap && s3_gen_q.gen_back != '0) begin
        gen_back_next = s3_gen_q.gen_back - RewindWidth'(1);
        if (SecIndexWidth'(gen_back_next) <= s3_gen_q.sec) begin
          gen_sec_next = s3_gen_q.sec - SecIndexWidth'(gen_back_next);
        end else begin
          gen_sec_next = sec_step(s3_gen_q.gen_sec, s3_sig_i.sec_len);
        end
      end else if (gen_wrap) begin
        gen_sec_next = sec_step(s3_gen_q.gen_sec, s3_sig_i.sec_len);
      end
      enter_primary = primary_multi && gen_chip_next[4:0] == 5'd0;
    end else if (s3_rewind_q) begin
      if (s3_gen_q.gen_chip == '0) begin
        gen_chip_next = s3_sig_i.code_len - ChipWidth'(1);
        gen_back_next = s3_gen_q.gen_back + RewindWidth'(1);
        if (s3_gen_q.gen_sec != '0) begin
          gen_sec_next = s3_gen_q.gen_sec - SecIndexWidth'(1);
        end else if (s3_sig_i.sec_len != '0) begin
          gen_sec_next = SecIndexWidth'(s3_sig_i.sec_len - SecLenWidth'(1));
        end else begin
          gen_sec_next = '1;
        end
      end else begin
        gen_chip_next = s3_gen_q.gen_chip - ChipWidth'(1);
      end
    end
  end

  // Entering a secondary word
  assign enter_secondary = secondary_multi && gen_wrap && gen_sec_next[4:0] == 5'd0;

  logic s4_run_q;
  logic s4_enter_primary_q;
  logic s4_enter_secondary_q;
  logic s4_rewind_last_q;
  logic [SlotWidth-1:0] s4_slot_q;
  logic [ChipWidth-1:0] s4_chip_q;
  logic [FracWidth-1:0] s4_frac_q;
  logic [SecIndexWidth-1:0] s4_sec_q;
  logic [ChipWidth-1:0] s4_gen_chip_q;
  logic [SecIndexWidth-1:0] s4_gen_sec_q;
  logic [RewindWidth-1:0] s4_gen_back_q;
  logic [1:0][LfsrWidth-1:0] s4_lfsr_q;
  logic [HistoryLength-1:0] s4_history_q;
  olt_need_t s4_need_q;
  olt_fetch_cfg_t s4_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_run_q <= 1'b0;
      s4_epoch_o <= 1'b0;
      s4_enter_primary_q <= 1'b0;
      s4_enter_secondary_q <= 1'b0;
      s4_rewind_last_q <= 1'b0;
    end else begin
      s4_run_q <= s3_run_q && !kill_i;
      s4_epoch_o <= epoch && !kill_i;
      s4_enter_primary_q <= enter_primary && s3_run_q && !kill_i;
      s4_enter_secondary_q <= enter_secondary && s3_run_q && !kill_i;
      s4_rewind_last_q <= s3_rewind_last_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_slot_q <= s3_slot_q;
    s4_chip_q <= chip_next;
    s4_frac_q <= s3_frac_q;
    s4_sec_q <= sec_next;
    s4_gen_chip_q <= gen_chip_next;
    s4_gen_sec_q <= gen_sec_next;
    s4_gen_back_q <= gen_back_next;
    s4_lfsr_q <= lfsr_next;
    s4_history_q <= history_next;
    s4_need_q <= s3_gen_q.need;
    s4_cfg_q <= '{
        code_src: s3_sig_i.code_src,
        mem_slot: s3_sig_i.mem_slot,
        sec_slot: s3_sig_i.sec_slot,
        code_len: s3_sig_i.code_len,
        sec_len: s3_sig_i.sec_len
    };
  end

  // Stage 4: raise the fetch needs and pick one request
  olt_need_t need;
  logic [WordIndexWidth-1:0] primary_cur;
  logic [WordIndexWidth-1:0] primary_last;
  logic [WordIndexWidth-1:0] primary_after;
  logic [SecWordWidth-1:0] secondary_cur;
  logic [SecWordWidth-1:0] secondary_last;
  logic [SecWordWidth-1:0] secondary_after;
  logic secondary_beyond;
  logic secondary_through;
  logic [CodeAddrWidth-1:0] primary_base;
  logic [CodeAddrWidth-1:0] secondary_base;

  assign primary_cur = s4_gen_chip_q[ChipWidth-1:5];
  assign primary_last = WordIndexWidth'((s4_cfg_q.code_len - ChipWidth'(1)) >> 5);
  assign primary_after = primary_cur >= primary_last ? '0 : primary_cur + WordIndexWidth'(1);
  assign secondary_cur = s4_gen_sec_q[SecIndexWidth-1:5];
  assign secondary_last = SecWordWidth'((s4_cfg_q.sec_len - SecLenWidth'(1)) >> 5);
  assign secondary_beyond = SecLenWidth'(s4_gen_sec_q) >= s4_cfg_q.sec_len;

  // Flag a fill that counts up through SEC_LEN to a start period at or above it
  assign secondary_through = s4_gen_back_q != '0 && s4_cfg_q.sec_len != '0 &&
      SecLenWidth'(s4_sec_q) >= s4_cfg_q.sec_len;

  // Word 0 follows word 31, and the last word of SEC_LEN for an index below SEC_LEN
  assign secondary_after =
      (secondary_cur == secondary_last && !secondary_beyond && !secondary_through) ? '0 :
      secondary_cur + SecWordWidth'(1);
  assign primary_base = CodeAddrWidth'({s4_cfg_q.mem_slot, 8'd0}) +
      CodeAddrWidth'({s4_cfg_q.mem_slot, 6'd0});
  assign secondary_base = SecondaryWordBase + CodeAddrWidth'({s4_cfg_q.sec_slot, 5'd0});

  always_comb begin
    need = s4_need_q;
    if (s4_rewind_last_q) begin
      need.pri_cur = s4_cfg_q.code_src == CodeMemory;
      need.pri_next = s4_cfg_q.code_src == CodeMemory && s4_cfg_q.code_len > ChipWidth'(32);
      need.sec_cur = s4_cfg_q.sec_len != '0;
      need.sec_next = s4_cfg_q.sec_len > SecLenWidth'(32) ||
          (s4_cfg_q.sec_len != '0 && secondary_beyond) || secondary_through;
    end
    if (s4_enter_primary_q) begin
      need.pri_next = 1'b1;
    end
    if (s4_enter_secondary_q) begin
      need.sec_next = 1'b1;
    end
  end

  logic pick;
  olt_word_kind_e pick_kind;
  logic pick_next;
  logic [CodeAddrWidth-1:0] pick_addr;
  olt_need_t need_left;
  logic [1:0] pointer_now;

  // Entering a word flips the pointer, so the entry after it is the other one
  always_comb begin
    pointer_now = pointer_q[s4_slot_q] ^ {s4_enter_secondary_q, s4_enter_primary_q};
    pick = s4_run_q && !inflight_q[s4_slot_q] && need != '0;
    pick_kind = WordPrimary;
    pick_next = 1'b0;
    pick_addr = primary_base + CodeAddrWidth'(primary_cur);
    need_left = need;
    if (need.pri_cur) begin
      need_left.pri_cur = !pick;
    end else if (need.sec_cur) begin
      pick_kind = WordSecondary;
      pick_addr = secondary_base + CodeAddrWidth'(secondary_cur);
      need_left.sec_cur = !pick;
    end else if (need.pri_next) begin
      pick_next = 1'b1;
      pick_addr = primary_base + CodeAddrWidth'(primary_after);
      need_left.pri_next = !pick;
    end else begin
      pick_kind = WordSecondary;
      pick_next = 1'b1;
      pick_addr = secondary_base + CodeAddrWidth'(secondary_after);
      need_left.sec_next = need.sec_next && !pick;
    end
  end

  logic s5_push_q;
  logic [SlotWidth-1:0] s5_slot_q;
  olt_word_kind_e s5_kind_q;
  logic s5_entry_q;
  logic [CodeAddrWidth-1:0] s5_addr_q;
  logic [ChipWidth-1:0] s5_chip_q;
  logic [FracWidth-1:0] s5_frac_q;
  logic [SecIndexWidth-1:0] s5_sec_q;
  logic [ChipWidth-1:0] s5_gen_chip_q;
  logic [SecIndexWidth-1:0] s5_gen_sec_q;
  logic [RewindWidth-1:0] s5_gen_back_q;
  logic [1:0][LfsrWidth-1:0] s5_lfsr_q;
  logic [HistoryLength-1:0] s5_history_q;
  olt_need_t s5_need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_push_q <= 1'b0;
    end else begin
      s5_push_q <= pick && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_slot_q <= s4_slot_q;
    s5_kind_q <= pick_kind;
    s5_entry_q <= pointer_now[pick_kind] ^ pick_next;
    s5_addr_q <= pick_addr;
    s5_chip_q <= s4_chip_q;
    s5_frac_q <= s4_frac_q;
    s5_sec_q <= s4_sec_q;
    s5_gen_chip_q <= s4_gen_chip_q;
    s5_gen_sec_q <= s4_gen_sec_q;
    s5_gen_back_q <= s4_gen_back_q;
    s5_lfsr_q <= s4_lfsr_q;
    s5_history_q <= s4_history_q;
    s5_need_q <= need_left;
  end

  always_ff @(posedge clk_i) begin
    s6_chip_o <= s5_chip_q;
    s6_frac_o <= s5_frac_q;
    s6_sec_o <= s5_sec_q;
    s6_gen_chip_o <= s5_gen_chip_q;
    s6_gen_sec_o <= s5_gen_sec_q;
    s6_gen_back_o <= s5_gen_back_q;
    s6_lfsr_o <= s5_lfsr_q;
    s6_history_o <= s5_history_q;
    s6_need_o <= s5_need_q;
  end

  // Request queue, at most one entry per channel
  logic [FifoDepth-1:0][SlotWidth+CodeAddrWidth-1:0] fifo_q;
  logic [FifoPtrWidth-1:0] fifo_wr_q;
  logic [FifoPtrWidth-1:0] fifo_rd_q;
  logic [FifoPtrWidth:0] fifo_count_q;
  logic fifo_pop;

  assign fifo_pop = code_req_o.valid && code_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (s5_push_q) begin
        fifo_wr_q <= fifo_wr_q + FifoPtrWidth'(1);
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + FifoPtrWidth'(1);
      end
      fifo_count_q <= fifo_count_q + (FifoPtrWidth + 1)'(s5_push_q) - (FifoPtrWidth + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_push_q) begin
      fifo_q[fifo_wr_q] <= {s5_slot_q, s5_addr_q};
    end
  end

  assign code_req_o.valid = fifo_count_q != '0;
  assign fetch_busy_o = fifo_count_q != '0 || inflight_q != '0;
  assign code_req_o.tag = fifo_q[fifo_rd_q][CodeAddrWidth+:SlotWidth];
  assign code_req_o.addr = fifo_q[fifo_rd_q][CodeAddrWidth-1:0];

  // Response into the word buffers, one 1R1W macro per kind and lane
  logic [SlotWidth-1:0] rsp_slot;
  logic rsp_keep;
  logic [BufferAddrWidth-1:0] rsp_addr;

  assign rsp_slot = code_rsp_i.tag;
  assign rsp_keep = code_rsp_i.valid && !stale_q[rsp_slot] &&
      !(s1_valid_i && s1_start_i && s1_slot_i == rsp_slot);
  assign rsp_addr = BufferAddrWidth'({rsp_slot, inflight_entry_q[rsp_slot]});

  olt_ram_1r1w #(
      .Width(32),
      .Depth(BufferDepth),
      .Macro(1'b1)
  ) u_primary (
      .clk_i  (clk_i),
      .we_i   (rsp_keep && inflight_kind_q[rsp_slot] == WordPrimary),
      .waddr_i(rsp_addr),
      .wdata_i(code_rsp_i.data),
      .re_i   (s2_valid_q),
      .raddr_i(primary_raddr),
      .rdata_o(primary_word)
  );

  olt_ram_1r1w #(
      .Width(32),
      .Depth(BufferDepth),
      .Macro(1'b1)
  ) u_secondary (
      .clk_i  (clk_i),
      .we_i   (rsp_keep && inflight_kind_q[rsp_slot] == WordSecondary),
      .waddr_i(rsp_addr),
      .wdata_i(code_rsp_i.data),
      .re_i   (s2_valid_q),
      .raddr_i(secondary_raddr),
      .rdata_o(secondary_word)
  );

  // Buffer flags: start clears, push retargets an entry, response fills it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      word_valid_q <= '0;
      inflight_q <= '0;
      stale_q <= '0;
      inflight_kind_q <= {NumSlots{WordPrimary}};
      inflight_entry_q <= '0;
    end else begin
      if (code_rsp_i.valid) begin
        inflight_q[rsp_slot] <= 1'b0;
        stale_q[rsp_slot] <= 1'b0;
        if (rsp_keep) begin
          word_valid_q[rsp_slot][inflight_kind_q[rsp_slot]][inflight_entry_q[rsp_slot]] <= 1'b1;
        end
      end
      if (s4_run_q) begin
        pointer_q[s4_slot_q] <= pointer_now;
      end
      if (s5_push_q) begin
        inflight_q[s5_slot_q] <= 1'b1;
        inflight_kind_q[s5_slot_q] <= s5_kind_q;
        inflight_entry_q[s5_slot_q] <= s5_entry_q;
        word_valid_q[s5_slot_q][s5_kind_q][s5_entry_q] <= 1'b0;
      end
      if (s1_valid_i && s1_start_i && !kill_i) begin
        pointer_q[s1_slot_i] <= '0;
        word_valid_q[s1_slot_i] <= '0;
        stale_q[s1_slot_i] <= inflight_q[s1_slot_i] && !(code_rsp_i.valid && rsp_slot == s1_slot_i);
      end
    end
  end

  // Tap offset d x rate over three stages
  logic [5:0][OffsetWidth-1:0] partial;
  logic [2:0][OffsetWidth-1:0] s7_pair_q;
  logic [1:0][OffsetWidth-1:0] s8_sum_q;

  always_comb begin
    for (int unsigned i = 0; i < SpacingWidth; i++) begin
      partial[i] = s6_spacing_i[i] ? OffsetWidth'(s6_rate_i) << i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_pair_q[0] <= partial[0] + partial[1];
    s7_pair_q[1] <= partial[2] + partial[3];
    s7_pair_q[2] <= partial[4] + partial[5];
    s8_sum_q[0]  <= s7_pair_q[0] + s7_pair_q[1];
    s8_sum_q[1]  <= s7_pair_q[2];
    s9_offset_o  <= s8_sum_q[0] + s8_sum_q[1];
  end

  // A word must be in its buffer before the generator reaches it
  `OLT_ASSERT(primary_word_late_a,
              !(gen_op && s3_sig_i.code_src == CodeMemory) || s3_word_valid_q[WordPrimary], clk_i,
              rst_ni)
  `OLT_ASSERT(secondary_word_late_a,
              !(gen_op && s3_sig_i.sec_len != '0) || s3_word_valid_q[WordSecondary], clk_i, rst_ni)
  `OLT_ASSERT(fill_and_step_a, !(s3_step_q && s3_fill_q), clk_i, rst_ni)
  `OLT_ASSERT(fifo_bound_a, fifo_count_q <= (FifoPtrWidth + 1)'(NumSlots), clk_i, rst_ni)
  `OLT_ASSERT(response_expected_a, !code_rsp_i.valid || inflight_q[rsp_slot], clk_i, rst_ni)
  `OLT_ASSERT_STABLE_VALID(request_stable_a, code_req_o.valid, code_ready_i, code_req_o, clk_i,
                           rst_ni)
  `OLT_ASSERT(push_free_a, !s5_push_q || !inflight_q[s5_slot_q], clk_i, rst_ni)

endmodule
