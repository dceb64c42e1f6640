// Tracking lane of twelve slots

module olt_lane
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned LaneIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Frame and slot
    input logic           [SlotWidth-1:0] slot_i,
    input logic                           frame_valid_i,
    input olt_sample_t    [ NumBands-1:0] samples_i,
    // Each stage looks at its own frame fields
    /* verilator lint_off UNUSEDSIGNAL */
    input olt_frame_tag_t [NumStages-1:0] frame_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           meas_en_i,

    // Channel control in the read stage
    input  logic                          go_i,
    input  logic                          stop_i,
    input  logic                          arm_i,
    output logic                          take_go_o,
    output logic                          take_stop_o,
    output logic                          commit_done_o,
    output logic          [SlotWidth-1:0] commit_slot_o,
    output logic                          start_done_o,
    output logic                          start_late_o,
    output logic          [SlotWidth-1:0] start_slot_o,
    output olt_ch_state_e [ NumSlots-1:0] state_o,
    output logic          [ NumSlots-1:0] starting_o,

    // Shadow descriptors
    output logic                             desc_re_o,
    output logic            [ SlotWidth-1:0] desc_slot_o,
    input  olt_desc_words_t                  desc_words_i,
    output logic                             count_we_o,
    output logic            [ SlotWidth-1:0] count_slot_o,
    output logic            [CountWidth-1:0] count_o,

    // Loop updates
    input logic                         update_we_i,
    input logic         [SlotWidth-1:0] update_slot_i,
    input olt_pending_t                 update_i,

    // Dumps
    output logic                      dump_valid_o,
    output logic      [SlotWidth-1:0] dump_slot_o,
    output olt_dump_t                 dump_o,

    // Measurement entries
    output logic                             meas_we_o,
    output logic            [ SlotWidth-1:0] meas_slot_o,
    output logic            [CountWidth-1:0] meas_count_o,
    output olt_meas_entry_t                  meas_entry_o,

    // Merges
    output logic                    merge_valid_o,
    output logic [   SlotWidth-1:0] merge_slot_o,
    output logic                    latency_valid_o,
    output logic [LatencyWidth-1:0] latency_o,

    // Code SRAM port
    output olt_code_req_t code_req_o,
    input  logic          code_ready_i,
    input  olt_code_rsp_t code_rsp_i
);

  `include "olt_assert.svh"

  localparam logic [LaneWidth-1:0] Lane = LaneWidth'(LaneIndex);

  // Control carried along the pipeline
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    olt_ch_state_e state;
    logic go;
    logic stop;
    logic arm;
    logic run;
    logic act;
    logic activate;
    logic rewind;
    logic fill;
    logic last;
    logic commit;
    logic [GenWidth-1:0] carr_gen;
    logic [GenWidth-1:0] code_gen;
    logic signed [RateWidth-1:0] carr_rate;
    logic [RateWidth-1:0] code_rate;
    logic signed [RateWidth-1:0] carr_step;
    logic [RateWidth-1:0] code_step;
    olt_ctx_dyn_t dyn;
    olt_ctx_sig_t sig;
    olt_ctx_upd_t upd;
  } pipe_t;

  // Per-channel state kept in flops
  olt_ch_state_e [NumSlots-1:0] state_q;
  logic [NumSlots-1:0] starting_q;
  logic [NumSlots-1:0][GenWidth-1:0] carr_gen_q;
  logic [NumSlots-1:0][GenWidth-1:0] code_gen_q;
  logic [NumSlots-1:0] pending_q;

  assign state_o = state_q;
  assign starting_o = starting_q;

  // Stage 0: read stage
  logic s0_valid;
  logic s0_take_update;

  assign s0_valid = frame_valid_i && !kill_i;
  assign take_go_o = s0_valid && go_i && state_q[slot_i] == ChIdle && !starting_q[slot_i];
  assign take_stop_o = s0_valid && stop_i;
  assign s0_take_update = s0_valid && pending_q[slot_i];

  logic s1_valid_q;
  logic [SlotWidth-1:0] s1_slot_q;
  olt_ch_state_e s1_state_q;
  logic s1_go_q;
  logic s1_stop_q;
  logic s1_arm_q;
  logic s1_update_q;
  logic s1_meas_q;
  logic [GenWidth-1:0] s1_carr_gen_q;
  logic [GenWidth-1:0] s1_code_gen_q;
  olt_sample_t [NumBands-1:0] s1_samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_go_q     <= 1'b0;
      s1_stop_q   <= 1'b0;
      s1_update_q <= 1'b0;
      s1_meas_q   <= 1'b0;
    end else begin
      s1_valid_q  <= s0_valid;
      s1_go_q     <= take_go_o;
      s1_stop_q   <= take_stop_o && state_q[slot_i] != ChIdle;
      s1_update_q <= s0_take_update;
      s1_meas_q   <= s0_valid && meas_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_slot_q <= slot_i;
    s1_state_q <= state_q[slot_i];
    s1_arm_q <= arm_i;
    s1_carr_gen_q <= carr_gen_q[slot_i];
    s1_code_gen_q <= code_gen_q[slot_i];
    s1_samples_q <= samples_i;
  end

  // Context banks
  olt_ctx_dyn_t ctx_dyn;
  olt_ctx_acc_t ctx_acc;
  olt_ctx_sig_t ctx_sig;
  olt_ctx_upd_t ctx_upd;
  logic [OffsetWidth-1:0] ctx_offset;
  olt_pending_t pending;

  logic dyn_we;
  olt_ctx_dyn_t dyn_wdata;
  logic acc_we;
  olt_ctx_acc_t acc_wdata;
  logic sig_we;
  olt_ctx_sig_t sig_wdata;
  logic upd_we;
  olt_ctx_upd_t upd_wdata;
  logic offset_we;
  logic [OffsetWidth-1:0] offset_wdata;
  logic [SlotWidth-1:0] s5_slot;
  logic [SlotWidth-1:0] s6_slot;
  logic [SlotWidth-1:0] s9_slot_q;

  olt_bank_ram #(
      .Width($bits(olt_ctx_dyn_t))
  ) u_dyn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (dyn_we),
      .waddr_i(s6_slot),
      .wdata_i(dyn_wdata),
      .re_i   (s0_valid),
      .raddr_i(slot_i),
      .rdata_o(ctx_dyn)
  );

  olt_bank_ram #(
      .Width($bits(olt_ctx_acc_t))
  ) u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (acc_we),
      .waddr_i(s5_slot),
      .wdata_i(acc_wdata),
      .re_i   (s0_valid),
      .raddr_i(slot_i),
      .rdata_o(ctx_acc)
  );

  olt_bank_ram #(
      .Width($bits(olt_ctx_sig_t))
  ) u_sig (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (sig_we),
      .waddr_i(s6_slot),
      .wdata_i(sig_wdata),
      .re_i   (s0_valid),
      .raddr_i(slot_i),
      .rdata_o(ctx_sig)
  );

  olt_bank_ram #(
      .Width($bits(olt_ctx_upd_t))
  ) u_upd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_we),
      .waddr_i(s6_slot),
      .wdata_i(upd_wdata),
      .re_i   (s0_valid),
      .raddr_i(slot_i),
      .rdata_o(ctx_upd)
  );

  olt_bank_ram #(
      .Width(OffsetWidth)
  ) u_offset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (offset_we),
      .waddr_i(s9_slot_q),
      .wdata_i(offset_wdata),
      .re_i   (s0_valid),
      .raddr_i(slot_i),
      .rdata_o(ctx_offset)
  );

  // Pending loop updates
  olt_bank_ram #(
      .Width($bits(olt_pending_t))
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (update_we_i),
      .waddr_i(update_slot_i),
      .wdata_i(update_i),
      .re_i   (s0_valid),
      .raddr_i(slot_i),
      .rdata_o(pending)
  );

  // Stage 1: state decode and merge
  pipe_t p1;
  logic merge;
  logic carr_take;
  logic code_take;
  olt_sample_t sample;

  always_comb begin
    p1 = '0;
    p1.valid = s1_valid_q;
    p1.slot = s1_slot_q;
    p1.state = s1_state_q;
    p1.go = s1_go_q;
    p1.stop = s1_stop_q;
    p1.arm = s1_arm_q;
    p1.carr_gen = s1_carr_gen_q;
    p1.code_gen = s1_code_gen_q;
    p1.dyn = ctx_dyn;
    p1.sig = ctx_sig;
    p1.upd = ctx_upd;
    p1.run = s1_valid_q && s1_state_q != ChIdle && !s1_stop_q;
    p1.activate = p1.run && s1_state_q == ChWait && ctx_dyn.prerolling && ctx_dyn.preroll == '0;
    p1.act = p1.run && (s1_state_q == ChActive || p1.activate);
    p1.rewind = p1.run && s1_state_q == ChWait && ctx_dyn.rewind != '0;
    p1.fill = p1.run && s1_state_q == ChWait && ctx_dyn.prerolling && ctx_dyn.preroll != '0;

    // Merge the pending update, rates only for the current generation
    merge = s1_update_q && p1.run;
    carr_take = merge && pending.carr_apply && pending.carr_gen == s1_carr_gen_q;
    code_take = merge && pending.code_apply && pending.code_gen == s1_code_gen_q;
    p1.carr_rate = carr_take ? pending.carr_rate : ctx_dyn.carr_rate;
    p1.code_rate = code_take ? pending.code_rate : ctx_dyn.code_rate;
    p1.carr_step = p1.carr_rate;
    p1.code_step = p1.code_rate;
    if (merge) begin
      p1.dyn.lock = pending.lock;
      p1.dyn.cn0 = pending.cn0;
      p1.dyn.awaiting = 1'b0;
    end

    // Walk the generator back before the fill, then count the fill down
    if (p1.rewind) begin
      p1.dyn.rewind = ctx_dyn.rewind - RewindWidth'(1);
    end
    if (p1.fill) begin
      p1.dyn.preroll = ctx_dyn.preroll - PrerollWidth'(1);
    end
    if (p1.activate) begin
      p1.dyn.prerolling = 1'b0;
    end
  end

  assign sample = s1_samples_q[ctx_sig.band];

  // Stage 1: measurement entry from the values this sample uses
  olt_meas_entry_t entry;

  always_comb begin
    entry = '0;
    entry.channel = lane_channel(Lane, s1_slot_q);
    if (p1.act) begin
      entry.valid = 1'b1;
      entry.code_frac = ctx_dyn.frac;
      entry.chip = ctx_dyn.chip;
      entry.epoch_count = ctx_dyn.epoch;
      entry.sec_index = ctx_dyn.sec;
      entry.carr_phase = ctx_dyn.carr_phase;
      entry.carr_cycles = ctx_dyn.carr_cycles;
      entry.lock = p1.dyn.lock;
      entry.cn0 = p1.dyn.cn0;
      entry.carr_gen = s1_carr_gen_q;
      entry.code_gen = s1_code_gen_q;
      entry.carr_rate = p1.carr_rate;
      entry.code_rate = p1.code_rate;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_we_o <= 1'b0;
      merge_valid_o <= 1'b0;
      latency_valid_o <= 1'b0;
    end else begin
      meas_we_o <= s1_meas_q && !kill_i;
      merge_valid_o <= merge && !kill_i;
      latency_valid_o <= merge && ctx_dyn.awaiting && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    meas_slot_o <= s1_slot_q;
    meas_count_o <= frame_line_i[1].count;
    meas_entry_o <= entry;
    merge_slot_o <= s1_slot_q;
    latency_o <= frame_line_i[1].count[LatencyWidth-1:0] + LatencyWidth'(1) - ctx_dyn.dump_count;
  end

  // Code and carrier datapaths
  logic s2_fill;
  logic [NumTaps-1:0] s3_replica;
  logic s4_epoch;
  logic [ChipWidth-1:0] s6_chip;
  logic [FracWidth-1:0] s6_frac;
  logic [SecIndexWidth-1:0] s6_sec;
  logic [ChipWidth-1:0] s6_gen_chip;
  logic [SecIndexWidth-1:0] s6_gen_sec;
  logic [1:0][LfsrWidth-1:0] s6_lfsr;
  logic [HistoryLength-1:0] s6_history;
  olt_need_t s6_need;
  logic [RateWidth-1:0] s6_rate_final;
  logic [SpacingWidth-1:0] s6_spacing_final;
  logic [PhaseWidth-1:0] s4_phase;
  logic signed [CycleWidth-1:0] s4_cycles;
  olt_ctx_acc_t s4_acc;

  olt_code u_code (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .s1_valid_i   (s1_valid_q),
      .s1_slot_i    (s1_slot_q),
      .s1_run_i     (p1.run),
      .s1_act_i     (p1.act),
      .s1_start_i   (s1_go_q),
      .s1_rewind_i  (p1.rewind),
      .s1_rate_i    (p1.code_rate),
      .s1_dyn_i     (ctx_dyn),
      .s1_offset_i  (ctx_offset),
      .s1_sig_i     (ctx_sig),
      .s2_fill_i    (s2_fill),
      .s3_replica_o (s3_replica),
      .s4_epoch_o   (s4_epoch),
      .s6_chip_o    (s6_chip),
      .s6_frac_o    (s6_frac),
      .s6_sec_o     (s6_sec),
      .s6_gen_chip_o(s6_gen_chip),
      .s6_gen_sec_o (s6_gen_sec),
      .s6_lfsr_o    (s6_lfsr),
      .s6_history_o (s6_history),
      .s6_need_o    (s6_need),
      .s6_rate_i    (s6_rate_final),
      .s6_spacing_i (s6_spacing_final),
      .s9_offset_o  (offset_wdata),
      .code_req_o   (code_req_o),
      .code_ready_i (code_ready_i),
      .code_rsp_i   (code_rsp_i)
  );

  olt_corr u_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill_i),
      .s1_valid_i  (s1_valid_q),
      .s1_act_i    (p1.act),
      .s1_phase_i  (ctx_dyn.carr_phase),
      .s1_rate_i   (p1.carr_rate),
      .s1_cycles_i (ctx_dyn.carr_cycles),
      .s1_sample_i (sample),
      .s1_acc_i    (ctx_acc),
      .s3_replica_i(s3_replica),
      .s4_phase_o  (s4_phase),
      .s4_cycles_o (s4_cycles),
      .s4_acc_o    (s4_acc)
  );

  // Pipeline registers carry whole records, and each stage uses its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_t p2_q;
  pipe_t p3_q;
  pipe_t p4_q;
  pipe_t p5_q;
  pipe_t p6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pipe_t p2;
  pipe_t p4;
  pipe_t p5;

  // Stage 2: start the fill 43 frames ahead of the start sample
  logic  fill_begin;

  always_comb begin
    p2 = p2_q;
    fill_begin = p2_q.run && p2_q.state == ChWait && !p2_q.dyn.prerolling && !p2_q.rewind &&
        p2_q.dyn.rewind == '0 && frame_line_i[2].count_fill == p2_q.sig.start_count;
    if (fill_begin) begin
      p2.fill = 1'b1;
      p2.dyn.prerolling = 1'b1;
      p2.dyn.preroll = PrerollWidth'(PrerollOps - 1);
    end
  end

  assign s2_fill = p2.fill;

  // Stage 4: epoch count, boundary and commit
  logic [EpochWidth-1:0] epoch_inc;

  always_comb begin
    p4 = p4_q;
    epoch_inc = p4_q.dyn.epoch + EpochWidth'(1);
    if (s4_epoch) begin
      p4.last = p4_q.act && (epoch_inc >= p4_q.upd.int_len || epoch_inc == '0);
      p4.dyn.epoch = p4.last ? '0 : epoch_inc;
    end
    p4.commit = p4.last && p4_q.arm;
  end

  assign desc_re_o   = p4_q.valid && (p4_q.go || p4.commit);
  assign desc_slot_o = p4_q.slot;

  // Stage 5: dump, commit and start values
  olt_desc_t desc;
  olt_ctx_acc_t s5_acc_q;
  logic [PhaseWidth-1:0] s5_phase_q;
  logic signed [CycleWidth-1:0] s5_cycles_q;
  olt_ctx_dyn_t start_dyn;
  olt_ctx_sig_t start_sig;
  logic [CountWidth-1:0] start_count;

  assign desc = desc_from_words(desc_words_i);
  assign s5_slot = p5_q.slot;

  always_comb begin
    p5 = p5_q;
    if (p5_q.last) begin
      p5.dyn.dump_count = frame_line_i[5].count[LatencyWidth-1:0];
      p5.dyn.awaiting   = 1'b1;
    end
    if (p5_q.go) begin
      p5.upd.int_len = desc.update.int_len;
      p5.upd.spacing = desc.update.spacing;
      p5.upd.carr_mode = desc.update.carr_mode;
      p5.upd.code_mode = desc.update.code_mode;
      p5.upd.loop_cfg = desc.update.loop_cfg;
      p5.carr_rate = desc.update.carr_rate;
      p5.code_rate = desc.update.code_rate;
      p5.carr_gen = p5_q.carr_gen + GenWidth'(1);
      p5.code_gen = p5_q.code_gen + GenWidth'(1);
    end else if (p5_q.commit) begin
      p5.upd.int_len   = desc.update.int_len;
      p5.upd.spacing   = desc.update.spacing;
      p5.upd.carr_mode = desc.update.carr_mode;
      p5.upd.code_mode = desc.update.code_mode;
      p5.upd.loop_cfg  = desc.update.loop_cfg;
      if (desc.update.load_carr) begin
        p5.carr_rate = desc.update.carr_rate;
        p5.carr_gen  = p5_q.carr_gen + GenWidth'(1);
      end
      if (desc.update.load_code) begin
        p5.code_rate = desc.update.code_rate;
        p5.code_gen  = p5_q.code_gen + GenWidth'(1);
      end
    end
  end

  assign start_count = desc.start.start_at_count ? desc.start.start_count :
      frame_line_i[5].count_start;

  always_comb begin
    start_dyn = '0;
    start_dyn.carr_phase = desc.start.start_phase;
    start_dyn.carr_rate = desc.update.carr_rate;
    start_dyn.chip = desc.start.start_chip;
    start_dyn.frac = desc.start.start_frac;
    start_dyn.code_rate = desc.update.code_rate;
    start_dyn.epoch = desc.start.start_epoch;
    start_dyn.sec = desc.start.start_sec;
    start_dyn.gen_chip = desc.start.start_chip;
    start_dyn.gen_sec = desc.start.start_sec;
    start_dyn.lfsr[0] = desc.start.lfsr[0].state;
    start_dyn.lfsr[1] = desc.start.lfsr[1].state;
    start_dyn.rewind = RewindWidth'(RewindChips);
    start_sig.band = desc.start.band;
    start_sig.code_src = desc.start.code_src;
    start_sig.boc = desc.start.boc;
    start_sig.disc = desc.start.disc;
    start_sig.mem_slot = desc.start.mem_slot;
    start_sig.sec_slot = desc.start.sec_slot;
    start_sig.code_len = desc.start.code_len;
    start_sig.sec_len = desc.start.sec_len;
    for (int unsigned i = 0; i < 2; i++) begin
      start_sig.lfsr[i].taps = desc.start.lfsr[i].taps;
      start_sig.lfsr[i].stages = desc.start.lfsr[i].stages;
      start_sig.lfsr[i].init = desc.start.lfsr[i].init;
      start_sig.lfsr[i].reset_chip = desc.start.lfsr[i].reset_chip;
    end
    start_sig.start_count = start_count;
  end

  // Late start compare, split over two stages
  logic s6_count_hi_less_q;
  logic s6_count_hi_equal_q;
  logic s6_count_lo_less_q;
  logic s6_start_at_count_q;
  olt_ctx_dyn_t s6_start_dyn_q;
  olt_ctx_sig_t s6_start_sig_q;
  logic [PhaseWidth-1:0] s6_phase_q;
  logic signed [CycleWidth-1:0] s6_cycles_q;
  logic s6_late;
  logic s6_start_ok;

  always_ff @(posedge clk_i) begin
    s5_acc_q <= s4_acc;
    s5_phase_q <= s4_phase;
    s5_cycles_q <= s4_cycles;
    s6_phase_q <= s5_phase_q;
    s6_cycles_q <= s5_cycles_q;
    s6_count_hi_less_q <= desc.start.start_count[CountWidth-1:32] <
        frame_line_i[5].count_start[CountWidth-1:32];
    s6_count_hi_equal_q <= desc.start.start_count[CountWidth-1:32] ==
        frame_line_i[5].count_start[CountWidth-1:32];
    s6_count_lo_less_q <= desc.start.start_count[31:0] < frame_line_i[5].count_start[31:0];
    s6_start_at_count_q <= desc.start.start_at_count;
    s6_start_dyn_q <= start_dyn;
    s6_start_sig_q <= start_sig;
  end

  assign s6_late = s6_start_at_count_q &&
      (s6_count_hi_less_q || (s6_count_hi_equal_q && s6_count_lo_less_q));
  assign s6_start_ok = p6_q.go && !s6_late;
  assign s6_slot = p6_q.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= '0;
      p3_q <= '0;
      p4_q <= '0;
      p5_q <= '0;
      p6_q <= '0;
    end else begin
      p2_q <= p1;
      p3_q <= p2;
      p4_q <= p3_q;
      p5_q <= p4;
      p6_q <= p5;
      if (kill_i) begin
        p2_q.valid <= 1'b0;
        p3_q.valid <= 1'b0;
        p4_q.valid <= 1'b0;
        p5_q.valid <= 1'b0;
        p6_q.valid <= 1'b0;
      end
    end
  end

  // Stage 5: dump and accumulator write-back
  always_comb begin
    dump_o = '0;
    dump_o.channel = lane_channel(Lane, p5_q.slot);
    dump_o.count = frame_line_i[5].count;
    dump_o.corr = s5_acc_q.corr;
    dump_o.saturated = s5_acc_q.saturated;
    dump_o.carr_gen = p5_q.carr_gen;
    dump_o.code_gen = p5_q.code_gen;
    dump_o.carr_rate = p5_q.carr_rate;
    dump_o.code_rate = p5_q.code_rate;
    dump_o.int_len = p5_q.upd.int_len;
    dump_o.disc = p5_q.sig.disc;
    dump_o.carr_mode = p5_q.upd.carr_mode;
    dump_o.code_mode = p5_q.upd.code_mode;
    dump_o.loop_cfg = p5_q.upd.loop_cfg;
  end

  assign dump_valid_o = p5_q.valid && p5_q.last;
  assign dump_slot_o = p5_q.slot;
  assign commit_done_o = p5_q.valid && p5_q.commit;
  assign commit_slot_o = p5_q.slot;
  assign acc_we = p5_q.valid && (p5_q.go || p5_q.run);
  assign acc_wdata = (p5_q.go || p5_q.last) ? '0 : s5_acc_q;

  // Stage 6: state, start and context write-back
  always_comb begin
    dyn_wdata = p6_q.dyn;
    dyn_wdata.carr_phase = s6_phase_q;
    dyn_wdata.carr_rate = p6_q.carr_rate;
    dyn_wdata.carr_cycles = s6_cycles_q;
    dyn_wdata.chip = s6_chip;
    dyn_wdata.frac = s6_frac;
    dyn_wdata.code_rate = p6_q.code_rate;
    dyn_wdata.sec = s6_sec;
    dyn_wdata.gen_chip = s6_gen_chip;
    dyn_wdata.gen_sec = s6_gen_sec;
    dyn_wdata.lfsr = s6_lfsr;
    dyn_wdata.history = s6_history;
    dyn_wdata.need = s6_need;
    if (p6_q.go) begin
      dyn_wdata = s6_start_dyn_q;
    end
  end

  assign dyn_we = p6_q.valid && (s6_start_ok || p6_q.run);
  assign sig_we = p6_q.valid && s6_start_ok;
  assign sig_wdata = s6_start_sig_q;
  assign upd_we = p6_q.valid && (s6_start_ok || p6_q.commit);
  assign upd_wdata = p6_q.upd;
  assign s6_rate_final = p6_q.code_rate;
  assign s6_spacing_final = p6_q.upd.spacing;

  assign start_done_o = p6_q.valid && p6_q.go;
  assign start_late_o = s6_late;
  assign start_slot_o = p6_q.slot;
  assign count_we_o = p6_q.valid && s6_start_ok && !s6_start_at_count_q;
  assign count_slot_o = p6_q.slot;
  assign count_o = s6_start_sig_q.start_count;

  // Stages 7 to 9: tap offset write-back
  logic s7_offset_we_q;
  logic s8_offset_we_q;
  logic s9_offset_we_q;
  logic [SlotWidth-1:0] s7_slot_q;
  logic [SlotWidth-1:0] s8_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_offset_we_q <= 1'b0;
      s8_offset_we_q <= 1'b0;
      s9_offset_we_q <= 1'b0;
    end else begin
      s7_offset_we_q <= dyn_we && !kill_i;
      s8_offset_we_q <= s7_offset_we_q && !kill_i;
      s9_offset_we_q <= s8_offset_we_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_slot_q <= p6_q.slot;
    s8_slot_q <= s7_slot_q;
    s9_slot_q <= s8_slot_q;
  end

  assign offset_we = s9_offset_we_q;

  // Channel flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSlots{ChIdle}};
      starting_q <= '0;
      carr_gen_q <= '0;
      code_gen_q <= '0;
      pending_q <= '0;
    end else if (kill_i) begin
      state_q <= {NumSlots{ChIdle}};
      starting_q <= '0;
      pending_q <= '0;
    end else begin
      if (s0_take_update) begin
        pending_q[slot_i] <= 1'b0;
      end
      if (update_we_i) begin
        pending_q[update_slot_i] <= 1'b1;
      end
      if (take_go_o) begin
        starting_q[slot_i] <= 1'b1;
      end
      if (p6_q.valid) begin
        if (p6_q.go) begin
          starting_q[p6_q.slot] <= 1'b0;
          state_q[p6_q.slot] <= s6_late ? ChIdle : ChWait;
          if (!s6_late) begin
            carr_gen_q[p6_q.slot] <= p6_q.carr_gen;
            code_gen_q[p6_q.slot] <= p6_q.code_gen;
          end
        end else if (p6_q.stop) begin
          state_q[p6_q.slot] <= ChIdle;
        end else if (p6_q.run) begin
          carr_gen_q[p6_q.slot] <= p6_q.carr_gen;
          code_gen_q[p6_q.slot] <= p6_q.code_gen;
          if (p6_q.activate) begin
            state_q[p6_q.slot] <= ChActive;
          end
        end
      end
    end
  end

  // Context hazard: a slot is read again only after its last write-back
  logic [NumSlots-1:0] writeback_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_open_q <= '0;
    end else begin
      if (s9_offset_we_q) begin
        writeback_open_q[s9_slot_q] <= 1'b0;
      end
      if (p6_q.valid && !dyn_we) begin
        writeback_open_q[p6_q.slot] <= 1'b0;
      end
      if (s0_valid) begin
        writeback_open_q[slot_i] <= 1'b1;
      end
      if (kill_i) begin
        writeback_open_q <= '0;
      end
    end
  end

  `OLT_ASSERT(read_after_writeback_a, !s0_valid || !writeback_open_q[slot_i], clk_i, rst_ni)
  `OLT_ASSERT(slot_range_a, !s0_valid || slot_i < SlotWidth'(NumSlots), clk_i, rst_ni)
  `OLT_ASSERT(
      update_overwrite_a,
      !update_we_i || !pending_q[update_slot_i] || (s0_take_update && slot_i == update_slot_i),
      clk_i, rst_ni)
  `OLT_ASSERT(meas_epoch_frame_a, !meas_we_o || frame_line_i[2].epoch, clk_i, rst_ni)
  `OLT_ASSERT(start_sample_a,
              !(p2_q.valid && p2_q.activate) || frame_line_i[2].count == p2_q.sig.start_count,
              clk_i, rst_ni)
  `OLT_ASSERT_NEVER(fill_and_rewind_a, p2_q.valid && p2.fill && p2_q.rewind, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Every sample of an active channel is correlated exactly once per integration
  logic [NumSlots-1:0][CountWidth-1:0] model_last_q;
  logic [NumSlots-1:0][CountWidth-1:0] model_first_q;
  logic [NumSlots-1:0][CountWidth-1:0] model_samples_q;
  logic [NumSlots-1:0] model_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_open_q <= '0;
    end else if (kill_i) begin
      model_open_q <= '0;
    end else begin
      if (p2_q.valid && p2_q.act) begin
        if (p2_q.activate || !model_open_q[p2_q.slot]) begin
          model_first_q[p2_q.slot]   <= frame_line_i[2].count;
          model_samples_q[p2_q.slot] <= CountWidth'(1);
        end else begin
          model_samples_q[p2_q.slot] <= model_samples_q[p2_q.slot] + CountWidth'(1);
        end
        model_last_q[p2_q.slot] <= frame_line_i[2].count;
        model_open_q[p2_q.slot] <= 1'b1;
      end
      if (p5_q.valid && p5_q.last) begin
        model_open_q[p5_q.slot] <= 1'b0;
      end
      if (p2_q.valid && !p2_q.act) begin
        model_open_q[p2_q.slot] <= 1'b0;
      end
    end
  end

  logic open_continue;
  logic [CountWidth-1:0] integration_length;

  assign open_continue = p2_q.valid && p2_q.act && model_open_q[p2_q.slot] && !p2_q.activate;
  assign integration_length = frame_line_i[5].count - model_first_q[p5_q.slot] + 1;

  `OLT_ASSERT(sample_once_a, !open_continue || frame_line_i[2].count == model_last_q[p2_q.slot] + 1,
              clk_i, rst_ni)
  `OLT_ASSERT(integration_samples_a,
              !dump_valid_o || model_samples_q[p5_q.slot] == integration_length, clk_i, rst_ni)

  // NCO phases move only by the rate of the advance, and never at a commit
  logic advance_check;
  logic [PhaseWidth-1:0] phase_expected;
  logic [FracWidth-1:0] frac_expected;

  assign advance_check  = p6_q.valid && p6_q.run && !p6_q.go;
  assign phase_expected = p6_q.dyn.carr_phase + (p6_q.act ? p6_q.carr_step : '0);
  assign frac_expected  = p6_q.dyn.frac + (p6_q.act ? p6_q.code_step : '0);

  `OLT_ASSERT(carrier_continuous_a, !advance_check || s6_phase_q == phase_expected, clk_i, rst_ni)
  `OLT_ASSERT(code_continuous_a, !advance_check || s6_frac == frac_expected, clk_i, rst_ni)
`endif

endmodule
