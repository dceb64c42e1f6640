// Tracking lane datapath and pipeline control

module olt_lane_core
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
    output logic                          start_short_o,
    output olt_min_int_t                  start_min_int_o,
    output logic          [SlotWidth-1:0] start_slot_o,
    output olt_ch_state_e [ NumSlots-1:0] state_o,
    output logic          [ NumSlots-1:0] starting_o,

    // Staged start, armed fields and the start count write-back
    input  olt_stage_t                    stage_i,
    output logic                          stage_take_o,
    input  logic                          armed_we_i,
    input  logic         [ SlotWidth-1:0] armed_slot_i,
    input  olt_armed_t                    armed_i,
    output logic                          count_we_o,
    output logic         [ SlotWidth-1:0] count_slot_o,
    output logic         [CountWidth-1:0] count_o,
    input  logic         [  NumSlots-1:0] arm_early_i,
    input  olt_int_len_t [  NumSlots-1:0] arm_int_len_i,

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
    input  olt_code_rsp_t code_rsp_i,

    // Context banks
    output logic                                          gate_en_o,
    // Each stage looks at its own slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  NumStages-1:0][SlotWidth-1:0] stage_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          s0_valid_o,
    output logic                                          s1_valid_o,
    output logic                                          s2_valid_o,
    output logic                                          s3_valid_o,
    input  olt_ctx_dyn_t                                  ctx_dyn_i,
    input  logic                                          ctx_band_i,
    input  logic                                          ctx_boc_i,
    input  olt_disc_e                                     ctx_disc_i,
    input  logic         [OffsetWidth-1:0]                ctx_offset_i,
    input  logic         [ CountWidth-1:0]                ctx_start_i,
    input  olt_ctx_sig_t                                  ctx_gen_i,
    input  olt_ctx_acc_t                                  ctx_acc_i,
    input  olt_ctx_upd_t                                  ctx_upd_i,
    output logic                                          s5_valid_o,
    output logic                                          s5_load_o,
    output logic                                          s5_run_o,
    output logic                                          s5_last_o,
    output olt_ctx_acc_t                                  s5_acc_o,
    output logic                                          s6_valid_o,
    output logic                                          s6_load_o,
    output logic                                          s6_refused_o,
    output logic                                          s6_run_o,
    output logic                                          s6_take_o,
    output logic                                          s6_commit_o,
    output olt_ctx_dyn_t                                  s6_dyn_o,
    output olt_ctx_dyn_t                                  s6_load_dyn_o,
    output olt_ctx_sig_t                                  s6_sig_o,
    output olt_ctx_upd_t                                  s6_upd_o,
    output logic         [OffsetWidth-1:0]                s9_offset_o
);

  `include "olt_assert.svh"

  // Control of one pass, carried to the last write-back
  typedef struct packed {
    logic valid;
    logic take;
    logic load;
    logic stop;
    logic run;
    logic act;
    logic activate;
    logic [GenWidth-1:0] carr_gen;
    logic [GenWidth-1:0] code_gen;
    logic signed [RateWidth-1:0] carr_rate;
    logic [RateWidth-1:0] code_rate;
  } pass_t;

  // Context fields that no datapath rewrites, carried to their write-back
  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    olt_lock_t lock;
    logic [Cn0Width-1:0] cn0;
    logic [LatencyWidth-1:0] dump_count;
    logic awaiting;
    logic [RewindWidth-1:0] rewind;
    logic [PrerollWidth-1:0] preroll;
    logic prerolling;
  } keep_t;

  // Read stage and channel state
  // Stages 0, 3 and 7 to 9 address only the context banks
  logic lane_clk;
  logic gate_en;
  logic gate_flush;
  logic fetch_busy;
  logic s0_valid;
  logic s1_valid_q;
  olt_ch_state_e s1_state_q;
  logic s1_take_q;
  logic s1_load_q;
  logic s1_stop_q;
  logic s1_arm_q;
  logic s1_update_q;
  logic s1_meas_q;
  logic [GenWidth-1:0] s1_carr_gen_q;
  logic [GenWidth-1:0] s1_code_gen_q;
  olt_sample_t [NumBands-1:0] s1_samples_q;
  olt_pending_t pending;
  logic s6_late;
  logic s6_short;
  logic s6_refused;
  olt_min_int_t s6_min_int;
  pass_t p6_q;

  olt_lane_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .fetch_busy_i (fetch_busy),
      .lane_clk_o   (lane_clk),
      .gate_en_o    (gate_en),
      .flush_o      (gate_flush),
      .frame_valid_i(frame_valid_i),
      .slot_i       (slot_i),
      .samples_i    (samples_i),
      .meas_en_i    (meas_en_i),
      .go_i         (go_i),
      .stop_i       (stop_i),
      .arm_i        (arm_i),
      .stage_valid_i(stage_i.valid),
      .stage_slot_i (stage_i.slot),
      .armed_we_i   (armed_we_i),
      .take_go_o    (take_go_o),
      .take_stop_o  (take_stop_o),
      .stage_take_o (stage_take_o),
      .state_o      (state_o),
      .starting_o   (starting_o),
      .update_we_i  (update_we_i),
      .update_slot_i(update_slot_i),
      .update_i     (update_i),
      .s0_valid_o   (s0_valid),
      .s1_valid_o   (s1_valid_q),
      .s1_state_o   (s1_state_q),
      .s1_take_o    (s1_take_q),
      .s1_load_o    (s1_load_q),
      .s1_stop_o    (s1_stop_q),
      .s1_arm_o     (s1_arm_q),
      .s1_update_o  (s1_update_q),
      .s1_meas_o    (s1_meas_q),
      .s1_carr_gen_o(s1_carr_gen_q),
      .s1_code_gen_o(s1_code_gen_q),
      .s1_samples_o (s1_samples_q),
      .s1_pending_o (pending),
      .s6_valid_i   (p6_q.valid),
      .s6_slot_i    (stage_slot_i[6]),
      .s6_load_i    (p6_q.load),
      .s6_refused_i (s6_refused),
      .s6_stop_i    (p6_q.stop),
      .s6_run_i     (p6_q.run),
      .s6_activate_i(p6_q.activate),
      .s6_carr_gen_i(p6_q.carr_gen),
      .s6_code_gen_i(p6_q.code_gen)
  );

  // Pipeline registers, each with the fields its stage and the later ones use
  pass_t p2_q;
  pass_t p3_q;
  pass_t p4_q;
  pass_t p5_q;
  keep_t k2_q;
  keep_t k3_q;
  keep_t k4_q;
  keep_t k5_q;
  keep_t k6_q;

  // Context bank write data
  logic s6_commit_q;
  olt_ctx_upd_t s6_upd_q;
  olt_ctx_sig_t s6_start_sig;

  olt_ctx_dyn_t dyn_wdata;
  olt_ctx_dyn_t s6_start_dyn;
  olt_ctx_acc_t s5_acc_q;
  logic s5_last_q;
  logic [OffsetWidth-1:0] offset_wdata;


  // Context bank writes
  assign gate_en_o     = gate_en;
  assign s0_valid_o    = s0_valid;
  assign s1_valid_o    = s1_valid_q;
  assign s2_valid_o    = p2_q.valid;
  assign s3_valid_o    = p3_q.valid;
  assign s5_valid_o    = p5_q.valid;
  assign s5_load_o     = p5_q.load;
  assign s5_run_o      = p5_q.run;
  assign s5_last_o     = s5_last_q;
  assign s5_acc_o      = s5_acc_q;
  assign s6_valid_o    = p6_q.valid;
  assign s6_load_o     = p6_q.load;
  assign s6_refused_o  = s6_refused;
  assign s6_run_o      = p6_q.run;
  assign s6_take_o     = p6_q.take;
  assign s6_commit_o   = s6_commit_q;
  assign s6_dyn_o      = dyn_wdata;
  assign s6_load_dyn_o = s6_start_dyn;
  assign s6_sig_o      = s6_start_sig;
  assign s6_upd_o      = s6_upd_q;
  assign s9_offset_o   = offset_wdata;

  // Stage 1: state decode and merge
  pass_t p1;
  keep_t k1;
  logic  s1_wait;
  logic  s1_rewind;
  logic  s1_fill;
  logic  merge;
  logic  carr_take;
  logic  code_take;

  always_comb begin
    p1 = '0;
    p1.valid = s1_valid_q;
    p1.take = s1_take_q;
    p1.load = s1_load_q;
    p1.stop = s1_stop_q;
    p1.carr_gen = s1_carr_gen_q;
    p1.code_gen = s1_code_gen_q;
    p1.run = s1_valid_q && s1_state_q != ChIdle && !s1_stop_q;
    s1_wait = s1_state_q == ChWait;
    p1.activate = p1.run && s1_wait && ctx_dyn_i.prerolling && ctx_dyn_i.preroll == '0;
    p1.act = p1.run && (s1_state_q == ChActive || p1.activate);
    s1_rewind = p1.run && s1_wait && ctx_dyn_i.rewind != '0;
    s1_fill = p1.run && s1_wait && ctx_dyn_i.prerolling && ctx_dyn_i.preroll != '0;

    // Merge the pending update into an active channel, rates only for the current generation
    merge = s1_update_q && p1.run && s1_state_q == ChActive;
    carr_take = merge && pending.carr_apply && pending.carr_gen == s1_carr_gen_q;
    code_take = merge && pending.code_apply && pending.code_gen == s1_code_gen_q;
    p1.carr_rate = carr_take ? pending.carr_rate : ctx_dyn_i.carr_rate;
    p1.code_rate = code_take ? pending.code_rate : ctx_dyn_i.code_rate;

    k1.epoch = ctx_dyn_i.epoch;
    k1.lock = merge ? pending.lock : ctx_dyn_i.lock;
    k1.cn0 = merge ? pending.cn0 : ctx_dyn_i.cn0;
    k1.dump_count = ctx_dyn_i.dump_count;
    k1.awaiting = ctx_dyn_i.awaiting && !merge;

    // Walk the generator back before the fill, then count the fill down
    k1.rewind = s1_rewind ? ctx_dyn_i.rewind - RewindWidth'(1) : ctx_dyn_i.rewind;
    k1.preroll = s1_fill ? ctx_dyn_i.preroll - PrerollWidth'(1) : ctx_dyn_i.preroll;
    k1.prerolling = ctx_dyn_i.prerolling && !p1.activate;
  end

  // Code and carrier datapaths
  logic s2_fill;
  logic s2_boc_q;
  logic [NumTaps-1:0] s3_replica;
  logic s4_epoch;
  logic [ChipWidth-1:0] s6_chip;
  logic [FracWidth-1:0] s6_frac;
  logic [SecIndexWidth-1:0] s6_sec;
  logic [ChipWidth-1:0] s6_gen_chip;
  logic [SecIndexWidth-1:0] s6_gen_sec;
  logic [RewindWidth-1:0] s6_gen_back;
  logic [1:0][LfsrWidth-1:0] s6_lfsr;
  logic [HistoryLength-1:0] s6_history;
  olt_need_t s6_need;
  logic [PhaseWidth-1:0] s4_phase;
  logic signed [CycleWidth-1:0] s4_cycles;
  olt_ctx_acc_t s4_acc;

  olt_code u_code (
      .clk_i        (lane_clk),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .s1_valid_i   (s1_valid_q),
      .s1_slot_i    (stage_slot_i[1]),
      .s1_run_i     (p1.run),
      .s1_act_i     (p1.act),
      .s1_start_i   (s1_load_q),
      .s1_rewind_i  (s1_rewind),
      .s1_rate_i    (p1.code_rate),
      .s1_dyn_i     (ctx_dyn_i),
      .s1_offset_i  (ctx_offset_i),
      .s2_fill_i    (s2_fill),
      .s2_boc_i     (s2_boc_q),
      .s3_sig_i     (ctx_gen_i),
      .s3_replica_o (s3_replica),
      .s4_epoch_o   (s4_epoch),
      .s6_chip_o    (s6_chip),
      .s6_frac_o    (s6_frac),
      .s6_sec_o     (s6_sec),
      .s6_gen_chip_o(s6_gen_chip),
      .s6_gen_sec_o (s6_gen_sec),
      .s6_gen_back_o(s6_gen_back),
      .s6_lfsr_o    (s6_lfsr),
      .s6_history_o (s6_history),
      .s6_need_o    (s6_need),
      .s6_rate_i    (p6_q.code_rate),
      .s6_spacing_i (s6_upd_q.spacing),
      .s9_offset_o  (offset_wdata),
      .code_req_o   (code_req_o),
      .code_ready_i (code_ready_i),
      .code_rsp_i   (code_rsp_i),
      .fetch_busy_o (fetch_busy)
  );

  olt_corr u_corr (
      .clk_i       (lane_clk),
      .rst_ni      (rst_ni),
      .kill_i      (kill_i),
      .s1_valid_i  (s1_valid_q),
      .s1_act_i    (p1.act),
      .s1_phase_i  (ctx_dyn_i.carr_phase),
      .s1_rate_i   (p1.carr_rate),
      .s1_cycles_i (ctx_dyn_i.carr_cycles),
      .s1_sample_i (s1_samples_q[ctx_band_i]),
      .s3_replica_i(s3_replica),
      .s3_acc_i    (ctx_acc_i),
      .s4_phase_o  (s4_phase),
      .s4_cycles_o (s4_cycles),
      .s4_acc_o    (s4_acc)
  );

  // Stage 2: start the fill 43 frames ahead of the start sample
  logic s2_wait_q;
  logic s2_rewind_q;
  logic s2_fill_q;
  logic s2_arm_q;
  olt_disc_e s2_disc_q;
  keep_t k2;
  logic fill_begin;

  always_comb begin
    k2 = k2_q;
    fill_begin = p2_q.run && s2_wait_q && !k2_q.prerolling && !s2_rewind_q &&
        k2_q.rewind == '0 && frame_line_i[2].count_fill == ctx_start_i;
    if (fill_begin) begin
      k2.prerolling = 1'b1;
      k2.preroll = PrerollWidth'(PrerollOps - 1);
    end
  end

  assign s2_fill = s2_fill_q || fill_begin;

  // Stage 4: epoch count, boundary and commit
  logic s3_arm_q;
  logic s4_arm_q;
  olt_disc_e s3_disc_q;
  olt_disc_e s4_disc_q;
  logic [CountWidth-1:0] s3_lead_q;
  logic [CountWidth-1:0] s4_lead_q;
  logic [EpochWidth-1:0] epoch_inc;
  logic s4_last;
  logic s4_commit;
  keep_t k4;

  always_comb begin
    k4 = k4_q;
    epoch_inc = k4_q.epoch + EpochWidth'(1);
    s4_last = 1'b0;
    if (s4_epoch) begin
      s4_last  = p4_q.act && (epoch_inc >= ctx_upd_i.int_len || epoch_inc == '0);
      k4.epoch = s4_last ? '0 : epoch_inc;
    end
    s4_commit = s4_last && s4_arm_q;
  end

  // Stage 5: load and commit fields
  logic s5_commit_q;
  olt_disc_e s5_disc_q;
  olt_ctx_upd_t s5_upd_q;
  logic [CountWidth-1:0] s5_lead_q;
  logic [PhaseWidth-1:0] s5_phase_q;
  logic signed [CycleWidth-1:0] s5_cycles_q;
  olt_armed_t s5_update;
  pass_t p5;
  keep_t k5;
  olt_ctx_upd_t s5_upd;
  logic s6_count_we;

  olt_lane_start u_start_ctrl (
      .clk_i          (clk_i),
      .lane_clk_i     (lane_clk),
      .rst_ni         (rst_ni),
      .armed_we_i     (armed_we_i),
      .armed_slot_i   (armed_slot_i),
      .armed_i        (armed_i),
      .s4_commit_i    (p4_q.valid && s4_commit),
      .s4_slot_i      (stage_slot_i[4]),
      .stage_i        (stage_i),
      .s5_load_i      (p5_q.valid && p5_q.load),
      .s5_slot_i      (stage_slot_i[5]),
      .s5_lead_count_i(s5_lead_q),
      .s5_update_o    (s5_update),
      .s6_dyn_o       (s6_start_dyn),
      .s6_sig_o       (s6_start_sig),
      .s6_slot_i      (stage_slot_i[6]),
      .arm_early_i    (arm_early_i),
      .arm_int_len_i  (arm_int_len_i),
      .s6_late_o      (s6_late),
      .s6_short_o     (s6_short),
      .s6_min_int_o   (s6_min_int),
      .s6_count_we_o  (s6_count_we)
  );

  // Apply every update field at a load, and the armed fields at a commit
  always_comb begin
    p5 = p5_q;
    k5 = k5_q;
    s5_upd = s5_upd_q;
    if (s5_last_q) begin
      k5.dump_count = frame_line_i[5].count[LatencyWidth-1:0];
      k5.awaiting   = 1'b1;
    end
    if (p5_q.load || s5_commit_q) begin
      s5_upd.int_len = s5_update.int_len;
      s5_upd.spacing = s5_update.spacing;
      s5_upd.carr_mode = s5_update.carr_mode;
      s5_upd.code_mode = s5_update.code_mode;
      s5_upd.cfg_select = s5_update.cfg_select;
      if (p5_q.load || s5_update.load_carr) begin
        p5.carr_rate = s5_update.carr_rate;
        p5.carr_gen  = p5_q.carr_gen + GenWidth'(1);
      end
      if (p5_q.load || s5_update.load_code) begin
        p5.code_rate = s5_update.code_rate;
        p5.code_gen  = p5_q.code_gen + GenWidth'(1);
      end
    end
  end

  // Stage registers
  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= '0;
      p3_q <= '0;
      p4_q <= '0;
      p5_q <= '0;
      p6_q <= '0;
    end else begin
      p2_q <= p1;
      p3_q <= p2_q;
      p4_q <= p3_q;
      p5_q <= p4_q;
      p6_q <= p5;
      if (kill_i || gate_flush) begin
        p2_q.valid <= 1'b0;
        p3_q.valid <= 1'b0;
        p4_q.valid <= 1'b0;
        p5_q.valid <= 1'b0;
        p6_q.valid <= 1'b0;
      end
    end
  end

  logic [PhaseWidth-1:0] s6_phase_q;
  logic signed [CycleWidth-1:0] s6_cycles_q;

  always_ff @(posedge lane_clk) begin
    k2_q <= k1;
    s2_wait_q <= s1_wait;
    s2_rewind_q <= s1_rewind;
    s2_fill_q <= s1_fill;
    s2_arm_q <= s1_arm_q;
    s2_boc_q <= ctx_boc_i;
    s2_disc_q <= ctx_disc_i;
    k3_q <= k2;
    s3_arm_q <= s2_arm_q;
    s3_disc_q <= s2_disc_q;
    s3_lead_q <= ctx_start_i;
    k4_q <= k3_q;
    s4_arm_q <= s3_arm_q;
    s4_disc_q <= s3_disc_q;
    s4_lead_q <= s3_lead_q;
    k5_q <= k4;
    s5_last_q <= s4_last;
    s5_commit_q <= s4_commit;
    s5_disc_q <= s4_disc_q;
    s5_upd_q <= ctx_upd_i;
    s5_lead_q <= s4_lead_q;
    s5_acc_q <= s4_acc;
    s5_phase_q <= s4_phase;
    s5_cycles_q <= s4_cycles;
    k6_q <= k5;
    s6_commit_q <= s5_commit_q;
    s6_upd_q <= s5_upd;
    s6_phase_q <= s5_phase_q;
    s6_cycles_q <= s5_cycles_q;
  end

  // Stage 5: dump and commit
  assign dump_slot_o   = stage_slot_i[5];
  assign commit_done_o = p5_q.valid && s5_commit_q;
  assign commit_slot_o = stage_slot_i[5];

  olt_lane_out #(
      .LaneIndex(LaneIndex)
  ) u_out (
      .clk_i          (lane_clk),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .s1_meas_i      (s1_meas_q),
      .s1_merge_i     (merge),
      .s1_act_i       (p1.act),
      .s1_slot_i      (stage_slot_i[1]),
      .s1_count_i     (frame_line_i[1].count[LatencyWidth-1:0]),
      .s1_dyn_i       (ctx_dyn_i),
      .s1_lock_i      (k1.lock),
      .s1_cn0_i       (k1.cn0),
      .s1_carr_gen_i  (s1_carr_gen_q),
      .s1_code_gen_i  (s1_code_gen_q),
      .s1_carr_rate_i (p1.carr_rate),
      .s1_code_rate_i (p1.code_rate),
      .s5_dump_i      (p5_q.valid && s5_last_q),
      .s5_slot_i      (stage_slot_i[5]),
      .s5_count_i     (frame_line_i[5].count),
      .s5_acc_i       (s5_acc_q),
      .s5_carr_gen_i  (p5_q.carr_gen),
      .s5_code_gen_i  (p5_q.code_gen),
      .s5_carr_rate_i (p5_q.carr_rate),
      .s5_code_rate_i (p5_q.code_rate),
      .s5_int_len_i   (s5_upd_q.int_len),
      .s5_disc_i      (s5_disc_q),
      .s5_carr_mode_i (s5_upd_q.carr_mode),
      .s5_code_mode_i (s5_upd_q.code_mode),
      .s5_cfg_select_i(s5_upd_q.cfg_select),
      .s5_commit_i    (s5_commit_q),
      .dump_valid_o   (dump_valid_o),
      .dump_o         (dump_o),
      .meas_we_o      (meas_we_o),
      .meas_entry_o   (meas_entry_o),
      .merge_valid_o  (merge_valid_o),
      .latency_valid_o(latency_valid_o),
      .latency_o      (latency_o)
  );

  assign meas_slot_o  = stage_slot_i[2];
  assign meas_count_o = frame_line_i[2].count;
  assign merge_slot_o = stage_slot_i[2];

  // Stage 6: context of a running pass
  always_comb begin
    dyn_wdata = '0;
    dyn_wdata.carr_phase = s6_phase_q;
    dyn_wdata.carr_rate = p6_q.carr_rate;
    dyn_wdata.carr_cycles = s6_cycles_q;
    dyn_wdata.chip = s6_chip;
    dyn_wdata.frac = s6_frac;
    dyn_wdata.code_rate = p6_q.code_rate;
    dyn_wdata.epoch = k6_q.epoch;
    dyn_wdata.sec = s6_sec;
    dyn_wdata.lock = k6_q.lock;
    dyn_wdata.cn0 = k6_q.cn0;
    dyn_wdata.dump_count = k6_q.dump_count;
    dyn_wdata.awaiting = k6_q.awaiting;
    dyn_wdata.gen_chip = s6_gen_chip;
    dyn_wdata.gen_sec = s6_gen_sec;
    dyn_wdata.gen_back = s6_gen_back;
    dyn_wdata.lfsr = s6_lfsr;
    dyn_wdata.history = s6_history;
    dyn_wdata.need = s6_need;
    dyn_wdata.rewind = k6_q.rewind;
    dyn_wdata.preroll = k6_q.preroll;
    dyn_wdata.prerolling = k6_q.prerolling;
  end

  assign start_done_o = p6_q.valid && p6_q.load;
  // A start that is late, short or both returns the channel to idle
  assign s6_refused = s6_late || s6_short;
  assign start_late_o = s6_late;
  assign start_short_o = s6_short;
  assign start_min_int_o = s6_min_int;
  assign start_slot_o = stage_slot_i[6];
  // A late start has START_AT_COUNT set and writes nothing back, while a short one without it
  // still reports S
  assign count_we_o = p6_q.valid && p6_q.load && s6_count_we;
  assign count_slot_o = stage_slot_i[6];
  assign count_o = s6_start_sig.start_count;

`ifndef SYNTHESIS
  // Reduce the frame checks to one bit each, to avoid sampling the whole frame line on every
  // evaluation. The bits are public so that Verilator keeps them as signals.
  logic meas_epoch_frame  /* verilator public_flat_rd */;
  logic start_sample  /* verilator public_flat_rd */;

  assign meas_epoch_frame = !meas_we_o || frame_line_i[2].epoch;
  assign start_sample = !(p2_q.valid && p2_q.activate) || frame_line_i[2].count == ctx_start_i;
`endif

  `OLT_ASSERT(meas_epoch_frame_a, meas_epoch_frame, clk_i, rst_ni)
  `OLT_ASSERT(start_sample_a, start_sample, lane_clk, rst_ni)
  `OLT_ASSERT_NEVER(fill_and_rewind_a, p2_q.valid && s2_fill && s2_rewind_q, lane_clk, rst_ni)

`ifndef SYNTHESIS
  olt_lane_check u_check (
      .clk_i         (lane_clk),
      .rst_ni        (rst_ni),
      .kill_i        (kill_i),
      .s1_phase_i    (ctx_dyn_i.carr_phase),
      .s1_frac_i     (ctx_dyn_i.frac),
      .s1_carr_rate_i(p1.carr_rate),
      .s1_code_rate_i(p1.code_rate),
      .s2_valid_i    (p2_q.valid),
      .s2_act_i      (p2_q.act),
      .s2_activate_i (p2_q.activate),
      .s2_slot_i     (stage_slot_i[2]),
      .s2_count_i    (frame_line_i[2].count),
      .s5_dump_i     (p5_q.valid && s5_last_q),
      .s5_slot_i     (stage_slot_i[5]),
      .s5_count_i    (frame_line_i[5].count),
      .s6_check_i    (p6_q.valid && p6_q.run && !p6_q.load),
      .s6_act_i      (p6_q.act),
      .s6_phase_i    (s6_phase_q),
      .s6_frac_i     (s6_frac)
  );
`endif

endmodule
